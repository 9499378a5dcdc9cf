// Latch-based clock gate: enable captured while clk is low.
module asg_clock_gate (
    input  wire clk,
    input  wire en,
    output wire gclk
);

  reg en_latch;

  // Intended latch of the clock gate: transparent in the low phase so that en
  // cannot glitch gclk while clk is high.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      en_latch = en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;

endmodule
