// Read output stage of the RAM wrappers: stored word registered, then decoded.
`include "asg_secded.vh"

module asg_ram_read #(
    parameter WIDTH  = 32,
    parameter CODE_W = WIDTH + `ASG_SECDED_CHECK_W(WIDTH)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              read,
    input  wire [CODE_W-1:0] array_code,
    output wire [ WIDTH-1:0] rdata,
    output wire              rvalid,
    output wire              corr,
    output wire              uncorr
);

  // OUTPUT REGISTER
  // The macro output arrives late in the cycle, so it is registered first and
  // decoded in the second cycle.
  reg              read_pending_reg;
  reg              rvalid_reg;
  reg [CODE_W-1:0] code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      rvalid_reg       <= 1'b0;
    end else begin
      read_pending_reg <= read;
      rvalid_reg       <= read_pending_reg;
    end
  end

  always @(posedge clk) begin
    // A read cut by reset leaves the held word in place, so rdata only moves
    // with rvalid.
    if (read_pending_reg && rst_n) begin
      code_reg <= array_code;
    end
  end

  // DECODE
  wire code_corr;
  wire code_uncorr;

  asg_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code  (code_reg),
      .data  (rdata),
      .corr  (code_corr),
      .uncorr(code_uncorr)
  );

  assign rvalid = rvalid_reg;
  assign corr   = rvalid_reg & code_corr;
  assign uncorr = rvalid_reg & code_uncorr;

endmodule
