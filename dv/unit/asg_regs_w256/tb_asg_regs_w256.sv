// Unit testbench of asg_regs at a build of 256 pixels and 64 disparities.
module tb_asg_regs_w256;

  tb_asg_regs #(
      .MAX_WIDTH(256),
      .MAX_DISP (64),
      .LANES    (16),
      .SPK_ROWS (16)
  ) u_bench ();

endmodule
