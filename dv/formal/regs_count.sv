// Proof harness of asg_regs_count: the counter follows a plain 32-bit adder.
module asg_regs_count_formal #(
    parameter INC_W = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire [INC_W-1:0] increment
);

  reg  [31:0] expected_reg;
  reg  [31:0] count_reg;
  reg         started_reg = 1'b0;
  wire [31:0] count_next;

  asg_regs_count #(
      .INC_W(INC_W)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (count_reg),
      .increment (increment),
      .count_next(count_next)
  );

  // COUNTER AND REFERENCE
  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n || clear) begin
      expected_reg <= 32'd0;
      count_reg    <= 32'd0;
    end else begin
      expected_reg <= expected_reg + {{(32 - INC_W) {1'b0}}, increment};
      count_reg    <= count_next;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end else begin
      assert (count_reg == expected_reg);
    end
  end

endmodule
