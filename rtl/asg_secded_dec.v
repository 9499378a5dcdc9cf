// Extended Hamming SECDED decoder: corrects one flip, detects two.
`include "asg_secded.vh"

module asg_secded_dec #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W+`ASG_SECDED_CHECK_W(DATA_W)-1:0] code,
    output reg  [                            DATA_W-1:0] data,
    output wire                                          corr,
    output wire                                          uncorr
);

  localparam CHECK_W = `ASG_SECDED_CHECK_W(DATA_W);
  localparam HAM_W = CHECK_W - 1;
  localparam POSITIONS = DATA_W + HAM_W;

  wire [DATA_W-1:0] stored_data = code[DATA_W-1:0];
  wire [ HAM_W-1:0] stored_hamming = code[DATA_W+HAM_W-1:DATA_W];
  reg  [ HAM_W-1:0] syndrome;
  wire              parity_error = ^code;

  // SYNDROME
  always @(*) begin : syndrome_sum
    integer position;
    integer bit_index;
    integer data_index;
    syndrome   = stored_hamming;
    data_index = 0;
    for (position = 1; position <= POSITIONS; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        for (bit_index = 0; bit_index < HAM_W; bit_index = bit_index + 1) begin
          if (((position >> bit_index) & 1) == 1) begin
            syndrome[bit_index] = syndrome[bit_index] ^ stored_data[data_index];
          end
        end
        data_index = data_index + 1;
      end
    end
  end

  // CORRECTION
  // A syndrome past the last position cannot come from one flip, so it is
  // reported as uncorrectable together with the even-parity double case.
  wire syndrome_zero = (syndrome == {HAM_W{1'b0}});
  wire syndrome_in_range = ({{(32 - HAM_W) {1'b0}}, syndrome} <= POSITIONS);

  assign corr   = parity_error & syndrome_in_range;
  assign uncorr = (!parity_error & !syndrome_zero) | (parity_error & !syndrome_in_range);

  always @(*) begin : correction
    integer fix_position;
    integer fix_index;
    data      = stored_data;
    fix_index = 0;
    for (fix_position = 1; fix_position <= POSITIONS; fix_position = fix_position + 1) begin
      if ((fix_position & (fix_position - 1)) != 0) begin
        if (parity_error && ({{(32 - HAM_W) {1'b0}}, syndrome} == fix_position)) begin
          data[fix_index] = !stored_data[fix_index];
        end
        fix_index = fix_index + 1;
      end
    end
  end

endmodule
