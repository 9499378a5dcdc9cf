// Extended Hamming SECDED encoder, codeword {check, data}.
`include "asg_secded.vh"

module asg_secded_enc #(
    parameter DATA_W = 64
) (
    input  wire [                            DATA_W-1:0] data,
    output wire [DATA_W+`ASG_SECDED_CHECK_W(DATA_W)-1:0] code
);

  localparam CHECK_W = `ASG_SECDED_CHECK_W(DATA_W);
  localparam HAM_W = CHECK_W - 1;
  localparam POSITIONS = DATA_W + HAM_W;

  reg [HAM_W-1:0] hamming;

  // HAMMING BITS
  // Data bit i sits at the (i+1)-th position of 1..POSITIONS that is not a
  // power of two, and check bit j covers every position with bit j set.
  always @(*) begin : hamming_sum
    integer position;
    integer bit_index;
    integer data_index;
    hamming    = {HAM_W{1'b0}};
    data_index = 0;
    for (position = 1; position <= POSITIONS; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        for (bit_index = 0; bit_index < HAM_W; bit_index = bit_index + 1) begin
          if (((position >> bit_index) & 1) == 1) begin
            hamming[bit_index] = hamming[bit_index] ^ data[data_index];
          end
        end
        data_index = data_index + 1;
      end
    end
  end

  // OVERALL PARITY
  assign code = {^{data, hamming}, hamming, data};

endmodule
