// Unit testbench of the RAM wrappers at flop and macro sizes and of the gated flop array.
module tb_asg_ram;

  localparam WATCHDOG_CYCLES = 200000;

  reg           clk;
  reg           rst_n;

  wire    [7:0] done;
  integer       errors[0:7];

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

  // GATED FLOP ARRAYS, AT THE SHAPES OF THE FLOP-MAPPED RAMS
  tb_asg_ram_flops_bench #(
      .NAME ("flops_1p_64x59"),
      .PORTS(1),
      .DEPTH(64),
      .WIDTH(59),
      .SEED (15)
  ) u_flops_1p_64x59 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_asg_ram_flops_bench #(
      .NAME ("flops_1p_51x72"),
      .PORTS(1),
      .DEPTH(51),
      .WIDTH(72),
      .SEED (16)
  ) u_flops_1p_51x72 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_asg_ram_flops_bench #(
      .NAME ("flops_2p_16x47"),
      .PORTS(2),
      .DEPTH(16),
      .WIDTH(47),
      .SEED (17)
  ) u_flops_2p_16x47 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_asg_ram_flops_bench #(
      .NAME ("flops_2p_6x72"),
      .PORTS(2),
      .DEPTH(6),
      .WIDTH(72),
      .SEED (18)
  ) u_flops_2p_6x72 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[7]),
      .errors(errors[7])
  );

  // RESET, END AND WATCHDOG
  initial begin
    integer total;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (&done);
    total = 0;
    for (int i = 0; i < 8; i++) total += errors[i];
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
