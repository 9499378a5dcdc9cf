// Adaptive P2 of one path by a reciprocal table and one multiply, three stages.
`include "asg_defs.vh"

module asg_sgm_p2 (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    load_table,    // stage 1 to 2
    input  wire                    load_product,  // stage 2 to 3
    input  wire                    load_result,   // stage 3 to 4
    input  wire [  `ASG_PEN_W-1:0] par_p1,
    // P2 is at most 127.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `ASG_PEN_W-1:0] par_p2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`ASG_SHIFT_W-1:0] par_shift,
    input  wire [ `ASG_GRAD_W-1:0] grad,
    output wire [  `ASG_PEN_W-1:0] p2_adapt
);

  localparam PEN_W = `ASG_PEN_W;
  localparam QUOT_W = 7;  // penalties are at most 127
  localparam RECIP_SHIFT = 14;  // exact for dividends and divisors up to 127 and 128
  localparam RECIP_W = RECIP_SHIFT + 1;
  localparam STEPS = 128;

  function [RECIP_W-1:0] recip_entry;
    input integer index;
    // The table entries fit in RECIP_W bits.
    /* verilator lint_off UNUSEDSIGNAL */
    integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      value       = ((1 << RECIP_SHIFT) + index) / (index + 1);
      recip_entry = value[RECIP_W-1:0];
    end
  endfunction

  // RECIPROCAL TABLE
  wire [RECIP_W-1:0] recip_table[0:STEPS-1];
  genvar i;
  generate
    for (i = 0; i < STEPS; i = i + 1) begin : g_table
      assign recip_table[i] = recip_entry(i);
    end
  endgenerate

  // STAGE 1: shifted gradient, clamped to the table
  wire [`ASG_GRAD_W-1:0] shifted = grad >> par_shift;
  wire [   QUOT_W-1:0] step = (shifted >= STEPS) ? {QUOT_W{1'b1}} : shifted[QUOT_W-1:0];
  reg  [  RECIP_W-1:0] recip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recip_reg <= {RECIP_W{1'b0}};
    end else if (load_table) begin
      recip_reg <= recip_table[step];
    end
  end

  // STAGE 2: quotient P2 / (1 + step)
  // The low product bits are the fraction, and the top bit is zero for P2 up to 127.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUOT_W+RECIP_W-1:0] product = par_p2[QUOT_W-1:0] * recip_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        QUOT_W-1:0] quotient_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quotient_reg <= {QUOT_W{1'b0}};
    end else if (load_product) begin
      quotient_reg <= product[RECIP_SHIFT+:QUOT_W];
    end
  end

  // STAGE 3: never below P1
  reg [PEN_W-1:0] p2_adapt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_adapt_reg <= {PEN_W{1'b0}};
    end else if (load_result) begin
      p2_adapt_reg <= ({1'b0, quotient_reg} < par_p1) ? par_p1 : {1'b0, quotient_reg};
    end
  end

  assign p2_adapt = p2_adapt_reg;

endmodule
