// Labeller corner: a stale root that the decision before corrects.
module tb_asg_spk_label_stale;

  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic done;
  int   errors;

  always #5 clk = ~clk;

  tb_spk_label_bench #(
      .MAX_WIDTH(32),
      .SPK_ROWS (16),
      .SEED     (3),
      .CORNER   (0)
  ) u_stale (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

  initial begin
    wait (done);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_asg_spk_label_stale: %0d errors", errors);
    end
    $display("PASS tb_asg_spk_label_stale");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_label_stale did not finish");
  end

endmodule
