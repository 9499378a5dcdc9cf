// Checker of asg_rcache_tag: every valid line holds a strip of its own set.

module asg_rcache_tag_set_sva #(
    parameter int COL_W  = 5,
    parameter int BAND_W = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            15:0] valid_reg,
    input logic [COL_W+BAND_W-1:0] key_reg  [0:15]
);

  // Strip (c, b) lies in set (c + 2 b) mod 4.
  function automatic logic [1:0] key_set(input logic [COL_W+BAND_W-1:0] key);
    logic [COL_W+BAND_W+1:0] wide;
    wide = {2'b00, key};
    return wide[BAND_W+:2] + {key[0], 1'b0};
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LINES IN THEIR SETS
  for (genvar l = 0; l < 16; l++) begin : g_line
    a_line_in_set :
    assert property (valid_reg[l] |-> key_set(key_reg[l]) == l[3:2]);
  end

endmodule

bind asg_rcache_tag asg_rcache_tag_set_sva #(
    .COL_W (COL_W),
    .BAND_W(BAND_W)
) u_set_sva (.*);
