// Unit testbench of asg_spk at a build width that is not a power of two.
module tb_asg_spk_w320;

  tb_asg_spk #(
      .MAX_WIDTH(320),
      .SPK_ROWS (4)
  ) u_bench ();

endmodule
