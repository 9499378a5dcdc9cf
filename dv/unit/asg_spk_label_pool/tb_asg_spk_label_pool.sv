// Unit testbench of asg_spk_label_pool at the proof build's width and at 64.
module tb_asg_spk_label_pool;

  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic done16;
  logic done64;
  int   errors16;
  int   errors64;

  always #5 clk = ~clk;

  tb_pool_bench #(
      .MAX_WIDTH(16),
      .JOBS     (30),
      .SEED     (5)
  ) u_w16 (
      .clk   (clk),
      .done  (done16),
      .errors(errors16)
  );

  tb_pool_bench #(
      .MAX_WIDTH(64),
      .JOBS     (30),
      .SEED     (17)
  ) u_w64 (
      .clk   (clk),
      .done  (done64),
      .errors(errors64)
  );

  initial begin
    wait (done16 && done64);
    if (errors16 + errors64 != 0) begin
      $fatal(1, "FAIL tb_asg_spk_label_pool: %0d errors", errors16 + errors64);
    end
    $display("PASS tb_asg_spk_label_pool");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_label_pool did not finish");
  end

endmodule
