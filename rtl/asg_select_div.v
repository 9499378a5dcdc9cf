// Pipelined restoring divider, one quotient bit per stage.
module asg_select_div #(
    parameter NUM_W  = 16,
    parameter DEN_W  = 13,
    parameter QUOT_W = 4,
    parameter SIDE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              advance,
    input  wire              in_valid,
    input  wire [ NUM_W-1:0] in_num,
    input  wire [ DEN_W-1:0] in_den,
    input  wire [SIDE_W-1:0] in_side,
    output wire              out_valid,
    output wire [QUOT_W-1:0] out_quot,
    output wire [SIDE_W-1:0] out_side
);

  localparam SHIFT_W = DEN_W + QUOT_W;
  localparam DIFF_W = ((NUM_W > SHIFT_W) ? NUM_W : SHIFT_W) + 1;

  // STAGE REGISTERS (index 0 is the divider input)
  reg  [           QUOT_W-1:0] valid_reg;
  wire [             QUOT_W:0] valid_in;
  reg  [ NUM_W*(QUOT_W-1)-1:0] rem_reg;
  reg  [ DEN_W*(QUOT_W-1)-1:0] den_reg;
  reg  [    QUOT_W*QUOT_W-1:0] quot_reg;
  reg  [    SIDE_W*QUOT_W-1:0] side_reg;

  wire [     NUM_W*QUOT_W-1:0] rem_in;
  wire [     DEN_W*QUOT_W-1:0] den_in;
  wire [QUOT_W*(QUOT_W+1)-1:0] quot_in;
  wire [SIDE_W*(QUOT_W+1)-1:0] side_in;

  assign rem_in[NUM_W-1:0]   = in_num;
  assign den_in[DEN_W-1:0]   = in_den;
  assign quot_in[QUOT_W-1:0] = {QUOT_W{1'b0}};
  assign side_in[SIDE_W-1:0] = in_side;

  assign valid_in[0]         = in_valid;

  genvar s;
  generate
    for (s = 0; s < QUOT_W; s = s + 1) begin : g_stage
      localparam BIT = QUOT_W - 1 - s;

      wire [  NUM_W-1:0] rem_cur;
      wire [  DEN_W-1:0] den_cur;
      wire [ QUOT_W-1:0] quot_cur;
      wire [SHIFT_W-1:0] den_shifted;
      wire [ DIFF_W-1:0] diff;
      wire               fits;

      assign rem_cur = rem_in[s*NUM_W+:NUM_W];
      assign den_cur = den_in[s*DEN_W+:DEN_W];
      assign quot_cur = quot_in[s*QUOT_W+:QUOT_W];
      assign den_shifted = {{QUOT_W{1'b0}}, den_cur} << BIT;
      assign diff        = {{(DIFF_W - NUM_W) {1'b0}}, rem_cur} -
                           {{(DIFF_W - SHIFT_W) {1'b0}}, den_shifted};
      assign fits = !diff[DIFF_W-1];

      // trial subtraction
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          valid_reg[s] <= 1'b0;
        end else if (advance) begin
          valid_reg[s] <= valid_in[s];
        end
      end

      always @(posedge clk) begin
        if (advance && valid_in[s]) begin
          quot_reg[s*QUOT_W+:QUOT_W] <= quot_cur | ({{(QUOT_W - 1) {1'b0}}, fits} << BIT);
          side_reg[s*SIDE_W+:SIDE_W] <= side_in[s*SIDE_W+:SIDE_W];
        end
      end

      assign valid_in[s+1] = valid_reg[s];
      if (s < QUOT_W - 1) begin : g_next
        always @(posedge clk) begin
          if (advance && valid_in[s]) begin
            rem_reg[s*NUM_W+:NUM_W] <= fits ? diff[NUM_W-1:0] : rem_cur;
            den_reg[s*DEN_W+:DEN_W] <= den_cur;
          end
        end

        assign rem_in[(s+1)*NUM_W+:NUM_W] = rem_reg[s*NUM_W+:NUM_W];
        assign den_in[(s+1)*DEN_W+:DEN_W] = den_reg[s*DEN_W+:DEN_W];
      end
      assign quot_in[(s+1)*QUOT_W+:QUOT_W] = quot_reg[s*QUOT_W+:QUOT_W];
      assign side_in[(s+1)*SIDE_W+:SIDE_W] = side_reg[s*SIDE_W+:SIDE_W];
    end
  endgenerate

  assign out_valid = valid_in[QUOT_W];
  assign out_quot  = quot_in[QUOT_W*QUOT_W+:QUOT_W];
  assign out_side  = side_in[QUOT_W*SIDE_W+:SIDE_W];

endmodule
