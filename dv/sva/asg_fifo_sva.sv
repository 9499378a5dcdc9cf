// Checker of the flop FIFO: no push when full, no pop when empty.
module asg_fifo_sva #(
    parameter DEPTH   = 8,
    parameter COUNT_W = 4
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               push,
    input wire               pop,
    input wire               empty,
    input wire               full,
    input wire [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear); a_no_overflow :
  assert property (!(push && full));
  a_no_underflow :
  assert property (!(pop && empty));
  a_count_range :
  assert property (count <= DEPTH);
  a_flags :
  assert property ((empty == (count == 0)) && (full == (count == DEPTH)));

endmodule

bind asg_fifo asg_fifo_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
