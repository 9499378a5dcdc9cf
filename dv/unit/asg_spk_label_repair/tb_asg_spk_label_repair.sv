// Labeller corners: uncorrectable words read by a repair.
module tb_asg_spk_label_repair;

  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic done_entry;
  logic done_lost;
  int   errors_entry;
  int   errors_lost;

  always #5 clk = ~clk;

  // damaged entry record, then a damaged parent word on the hop from it
  tb_spk_label_bench #(
      .MAX_WIDTH(64),
      .SPK_ROWS (4),
      .SEED     (5),
      .CORNER   (1)
  ) u_entry_hop (
      .clk   (clk),
      .done  (done_entry),
      .errors(errors_entry)
  );

  // lost replay, then a damaged record of the root that the repair finds
  tb_spk_label_bench #(
      .MAX_WIDTH(64),
      .SPK_ROWS (4),
      .SEED     (7),
      .CORNER   (2)
  ) u_lost_record (
      .clk   (clk),
      .done  (done_lost),
      .errors(errors_lost)
  );

  initial begin
    wait (done_entry && done_lost);
    if (errors_entry + errors_lost != 0) begin
      $fatal(1, "FAIL tb_asg_spk_label_repair: %0d errors", errors_entry + errors_lost);
    end
    $display("PASS tb_asg_spk_label_repair");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_label_repair did not finish");
  end

endmodule
