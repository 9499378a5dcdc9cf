// Labeller corner: a corrected read counted before an abort three cycles later.
module tb_asg_spk_label_abort;

  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic done;
  int   errors;

  always #5 clk = ~clk;

  tb_spk_label_bench #(
      .MAX_WIDTH(64),
      .SPK_ROWS (4),
      .SEED     (9),
      .CORNER   (3)
  ) u_abort (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

  initial begin
    wait (done);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_asg_spk_label_abort: %0d errors", errors);
    end
    $display("PASS tb_asg_spk_label_abort");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_label_abort did not finish");
  end

endmodule
