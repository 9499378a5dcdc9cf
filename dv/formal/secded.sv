// Proof harness of the SECDED codec: a code word from the encoder decodes to its data.
`include "asg_secded.vh"

module asg_secded_formal #(
    parameter DATA_W = 32
) (
    input wire [DATA_W-1:0] data
);

  localparam CODE_W = DATA_W + `ASG_SECDED_CHECK_W(DATA_W);

  wire [CODE_W-1:0] code;
  wire [DATA_W-1:0] decoded;
  wire corr;
  wire uncorr;

  asg_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  asg_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code  (code),
      .data  (decoded),
      .corr  (corr),
      .uncorr(uncorr)
  );

  always @* begin
    assert (decoded == data);
    assert (!corr && !uncorr);
  end

endmodule
