// Unit testbench of the RAM wrappers at flop and macro sizes.
module tb_asg_ram;

  localparam WATCHDOG_CYCLES = 200000;

  reg           clk;
  reg           rst_n;

  wire    [3:0] done;
  integer       errors[0:3];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // BENCHES
  tb_asg_ram_bench #(
      .NAME ("1p_flops_64x32"),
      .PORTS(1),
      .DEPTH(64),
      .WIDTH(32),
      .SEED (11)
  ) u_1p_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_asg_ram_bench #(
      .NAME ("1p_macro_2048x64"),
      .PORTS(1),
      .DEPTH(2048),
      .WIDTH(64),
      .SEED (12)
  ) u_1p_macro (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_asg_ram_bench #(
      .NAME ("2p_flops_32x48"),
      .PORTS(2),
      .DEPTH(32),
      .WIDTH(48),
      .SEED (13)
  ) u_2p_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_asg_ram_bench #(
      .NAME ("2p_macro_512x124"),
      .PORTS(2),
      .DEPTH(512),
      .WIDTH(124),
      .SEED (14)
  ) u_2p_macro (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  // RESET, END AND WATCHDOG
  initial begin
    integer total;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (&done);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total != 0) $error("tb_asg_ram: %0d errors", total);
    else $display("PASS tb_asg_ram");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_asg_ram: watchdog expired");
    $finish;
  end

endmodule
