// Unit testbench of asg_census: a left and a right instance, each against the behavioural model.
`include "asg_defs.vh"

module tb_asg_census;

  localparam int MAX_WIDTH = 1024;

  logic clk = 1'b0;
  logic left_done;
  logic right_done;
  logic proof_done;
  int   left_errors;
  int   right_errors;
  int   proof_errors;

  always #5 clk = ~clk;

  tb_census_bench #(
      .MAX_WIDTH(MAX_WIDTH),
      .LEFT     (1),
      .SEED     (32'h0c35_0001)
  ) u_left (
      .clk   (clk),
      .done  (left_done),
      .errors(left_errors)
  );

  tb_census_bench #(
      .MAX_WIDTH(MAX_WIDTH),
      .LEFT     (0),
      .SEED     (32'h0c35_0002)
  ) u_right (
      .clk   (clk),
      .done  (right_done),
      .errors(right_errors)
  );

  // proof-size build, width 16
  tb_census_bench #(
      .MAX_WIDTH(16),
      .LEFT     (1),
      .SEED     (32'h0c35_0003)
  ) u_proof (
      .clk   (clk),
      .done  (proof_done),
      .errors(proof_errors)
  );

  initial begin
    wait (left_done === 1'b1 && right_done === 1'b1 && proof_done === 1'b1);
    if (left_errors != 0 || right_errors != 0 || proof_errors != 0) begin
      $fatal(1, "FAIL tb_asg_census: %0d, %0d and %0d errors", left_errors, right_errors,
             proof_errors);
    end
    $display("PASS tb_asg_census");
    $finish;
  end

endmodule
