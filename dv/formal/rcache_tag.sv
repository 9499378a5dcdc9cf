// Proof harness of asg_rcache_tag: every valid line holds a strip of its own set.

module asg_rcache_tag_formal #(
    parameter COL_W  = 5,
    parameter BAND_W = 9
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [                 3:0] s_tap_demand,
    input wire [4*(COL_W+BAND_W)-1:0] s_tap_key,
    input wire [             4*2-1:0] s_tap_set,
    input wire [                 1:0] s_prefetch_enable,
    input wire [2*(COL_W+BAND_W)-1:0] s_prefetch_key,
    input wire [             2*2-1:0] s_prefetch_set,
    input wire [                15:0] valid_reg,
    input wire [    COL_W+BAND_W-1:0] key_reg           [0:15]
);

  localparam KEY_W = COL_W + BAND_W;

  reg first_cycle = 1'b1;

  always @(posedge clk) first_cycle <= 1'b0;

  // Strip (c, b) lies in set (c + 2 b) mod 4, as the tap stage forms it.
  function [1:0] key_set;
    input [KEY_W-1:0] key;
    begin
      key_set = key[BAND_W+:2] + {key[0], 1'b0};
    end
  endfunction

  // ENVIRONMENT
  always @* begin : environment
    integer t;
    if (first_cycle) assume (!rst_n);
    for (t = 0; t < 4; t = t + 1) begin
      if (s_tap_demand[t]) assume (s_tap_set[t*2+:2] == key_set(s_tap_key[t*KEY_W+:KEY_W]));
    end
    for (t = 0; t < 2; t = t + 1) begin
      if (s_prefetch_enable[t]) begin
        assume (s_prefetch_set[t*2+:2] == key_set(s_prefetch_key[t*KEY_W+:KEY_W]));
      end
    end
  end

  // LINES IN THEIR SETS
  always @* begin : lines_in_sets
    integer l;
    if (!first_cycle) begin
      for (l = 0; l < 16; l = l + 1) begin
        if (valid_reg[l]) assert (key_set(key_reg[l]) == l[3:2]);
      end
    end
  end

endmodule

bind asg_rcache_tag asg_rcache_tag_formal #(
    .COL_W (COL_W),
    .BAND_W(BAND_W)
) u_formal (.*);
