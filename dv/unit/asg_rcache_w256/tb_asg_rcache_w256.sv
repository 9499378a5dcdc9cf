// Unit testbench of asg_rcache at the narrow build, with stripe passes of a 2048-pixel image.
module tb_asg_rcache_w256;

  tb_asg_rcache #(.MAX_WIDTH(256)) u_bench ();

endmodule
