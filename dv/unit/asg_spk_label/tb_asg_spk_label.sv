// Unit testbench of asg_spk_label at SPK_ROWS 4 and 16.
module tb_asg_spk_label;

  localparam int WATCHDOG = 20_000_000;

  logic clk = 1'b0;
  logic done4;
  logic done16;
  int   errors4;
  int   errors16;

  always #5 clk = ~clk;

  tb_spk_label_bench #(
      .MAX_WIDTH(64),
      .SPK_ROWS (4),
      .JOBS     (60),
      .SEED     (11)
  ) u_rows4 (
      .clk   (clk),
      .done  (done4),
      .errors(errors4)
  );

  tb_spk_label_bench #(
      .MAX_WIDTH(32),
      .SPK_ROWS (16),
      .JOBS     (40),
      .SEED     (23)
  ) u_rows16 (
      .clk   (clk),
      .done  (done16),
      .errors(errors16)
  );

  initial begin
    wait (done4 && done16);
    if (errors4 + errors16 != 0) begin
      $fatal(1, "FAIL tb_asg_spk_label: %0d errors", errors4 + errors16);
    end
    $display("PASS tb_asg_spk_label");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_label did not finish");
  end

endmodule
