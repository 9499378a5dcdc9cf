// Next value of a 32-bit event counter, with the upper bytes incremented ahead.
module asg_regs_count #(
    parameter INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     31:0] count,
    input  wire [INC_W-1:0] increment,
    output wire [     31:0] count_next
);

  localparam BYTE_W = 8;
  localparam BYTES = 32 / BYTE_W;

  // LOW BYTE
  wire [BYTE_W:0] low_sum = {1'b0, count[BYTE_W-1:0]} + {{(BYTE_W + 1 - INC_W) {1'b0}}, increment};

  assign count_next[BYTE_W-1:0] = low_sum[BYTE_W-1:0];

  // UPPER BYTES
  // The incremented value and the all-ones flag of every upper byte are
  // registered from the count, so a carry out of the low byte only selects.
  // They lag a change of their byte by one cycle. This is safe while the
  // increment is narrower than a byte, because the low byte then never
  // carries in two cycles in a row.
  wire [BYTES-1:1] carry;

  assign carry[1] = low_sum[BYTE_W];

  genvar b;
  generate
    for (b = 1; b < BYTES; b = b + 1) begin : g_byte
      wire [BYTE_W-1:0] current = count[b*BYTE_W+:BYTE_W];
      reg  [BYTE_W-1:0] plus_one_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          plus_one_reg <= {{(BYTE_W - 1) {1'b0}}, 1'b1};
        end else begin
          plus_one_reg <= current + 1'b1;
        end
      end

      assign count_next[b*BYTE_W+:BYTE_W] = carry[b] ? plus_one_reg : current;

      // Carry into the next byte
      if (b + 1 < BYTES) begin : g_carry
        reg full_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            full_reg <= 1'b0;
          end else begin
            full_reg <= &current;
          end
        end

        assign carry[b+1] = carry[b] && full_reg;
      end
    end
  endgenerate

endmodule
