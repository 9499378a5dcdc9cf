// Right-descriptor window and Hamming distances of one lane group.
`include "asg_defs.vh"

module asg_cost_window #(
    parameter MAX_DISP   = 128,
    parameter LANES      = 16,
    parameter G_W        = (MAX_DISP / LANES > 1) ? $clog2(MAX_DISP / LANES) : 1,
    parameter LANES_LOG2 = $clog2(LANES),
    parameter ROWS       = 5,
    parameter HAM_W      = 6
) (
    input wire clk,
    input wire adv,

    // column write
    input wire                          wr_en,
    input wire [               G_W-1:0] wr_krow,
    input wire [        LANES_LOG2-1:0] wr_bank,
    input wire [              ROWS-1:0] wr_row_en,
    input wire [ROWS*`ASG_CENSUS_W-1:0] wr_data,

    // bank rows of the next group, loaded with it
    input wire                  sel_load,
    input wire [       G_W-1:0] sel_krow_a,
    input wire [       G_W-1:0] sel_krow_b,
    input wire [LANES_LOG2-1:0] sel_split,

    // rows of the job's window
    input wire [ROWS-1:0] rd_row_en,

    // group read
    input wire                          rd_valid,
    input wire [ROWS*`ASG_CENSUS_W-1:0] rd_left,

    // Hamming distances in bank order, one stage later
    output reg [LANES*ROWS*HAM_W-1:0] ham_reg
);

  localparam DESC_W = `ASG_CENSUS_W;
  localparam MAX_G = MAX_DISP / LANES;
  localparam ENTRIES = MAX_G * LANES;

  // balanced adder tree: 62 bits, then 31 sums of 2 bits, 16 of 3, 8 of 4,
  // 4 of 5, 2 of 6 and the total
  function [HAM_W-1:0] popcount;
    input [DESC_W-1:0] bits;
    reg [31*2-1:0] level1;
    reg [16*3-1:0] level2;
    reg [8*4-1:0] level3;
    reg [4*5-1:0] level4;
    reg [2*6-1:0] level5;
    integer i;
    begin
      for (i = 0; i < 31; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 15; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      level2[45+:3] = {1'b0, level1[60+:2]};
      for (i = 0; i < 8; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level4[5*i+:5] = {1'b0, level3[8*i+:4]} + {1'b0, level3[8*i+4+:4]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level5[6*i+:6] = {1'b0, level4[10*i+:5]} + {1'b0, level4[10*i+5+:5]};
      end
      popcount = level5[0+:6] + level5[6+:6];
    end
  endfunction

  // STORAGE
  // Column c sits in bank c mod LANES at bank row (c / LANES) mod G. One entry
  // row is clocked per pixel, and only in the rows of the job's window, so bank
  // rows at or beyond G and rows outside the window get no clock edge.
  wire [ENTRIES*ROWS*DESC_W-1:0] entries_flat;

  genvar v;
  genvar e;
  generate
    for (v = 0; v < ROWS; v = v + 1) begin : g_row
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        wire              entry_clk;
        reg  [DESC_W-1:0] desc_reg;

        asg_clock_gate u_gate (
            .clk (clk),
            .en  (wr_en && wr_row_en[v] && ({wr_krow, wr_bank} == e)),
            .gclk(entry_clk)
        );

        always @(posedge entry_clk) begin
          desc_reg <= wr_data[v*DESC_W+:DESC_W];
        end

        assign entries_flat[(e*ROWS+v)*DESC_W+:DESC_W] = desc_reg;
      end
    end
  endgenerate

  // READ SELECT
  // Lane l of group g needs column c - g LANES - l, which is bank
  // (c - l) mod LANES. Banks up to c mod LANES lie in bank row krow - g, the
  // others one bank row earlier, so every bank selects from two bank rows and
  // the rotation to lanes waits for the sums. The choice is decoded into a
  // one-hot select as the group loads, and the row enables are copied per bank
  // beside it, so that the read and the isolation of rows outside the window
  // start from registers of small fan-out.
  reg [LANES*MAX_G-1:0] bank_sel_reg;
  reg [ LANES*ROWS-1:0] bank_row_en_reg;

  always @(posedge clk) begin : sel_decode
    reg     [G_W-1:0] sel_row;
    integer           i;
    integer           k;
    if (sel_load) begin
      for (i = 0; i < LANES; i = i + 1) begin
        sel_row = (i[LANES_LOG2-1:0] <= sel_split) ? sel_krow_a : sel_krow_b;
        for (k = 0; k < MAX_G; k = k + 1) begin
          bank_sel_reg[i*MAX_G+k] <= (sel_row == k[G_W-1:0]);
        end
        bank_row_en_reg[i*ROWS+:ROWS] <= rd_row_en;
      end
    end
  end

  // GROUP READ
  reg [LANES*ROWS*HAM_W-1:0] ham_next;

  always @(*) begin : read_mux
    reg     [DESC_W-1:0] right_desc;
    integer              b;
    integer              r;
    integer              k;
    for (b = 0; b < LANES; b = b + 1) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        right_desc = {DESC_W{1'b0}};
        for (k = 0; k < MAX_G; k = k + 1) begin
          right_desc = right_desc | (entries_flat[((k*LANES+b)*ROWS+r)*DESC_W+:DESC_W] &
              {DESC_W{bank_sel_reg[b*MAX_G+k]}});
        end
        right_desc = right_desc & {DESC_W{bank_row_en_reg[b*ROWS+r]}};
        ham_next[(b*ROWS+r)*HAM_W+:HAM_W] = popcount(right_desc ^ rd_left[r*DESC_W+:DESC_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (adv && rd_valid) begin
      ham_reg <= ham_next;
    end
  end

endmodule
