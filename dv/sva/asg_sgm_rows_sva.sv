// Checker of the SGM row paths: the update from the smallest neighbour term of each lane.
`include "asg_defs.vh"

module asg_sgm_rows_sva #(
    parameter LANES = 16
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             clear,
    input wire                             advance,
    input wire                             s4_real,
    input wire [  `ASG_COST_W*LANES-1:0]   s4_cost,
    input wire [       `ASG_PEN_W-1:0]     s4_p2_adapt,
    input wire                             uses_row_reg,
    input wire [(`ASG_LR_W+2)*LANES-1:0]   near_reg,
    input wire [        `ASG_LR_W-1:0]     head_min_reg,
    input wire                             head_err_reg,
    input wire [    `ASG_LR_W*LANES-1:0]   lr_next
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;

  // Lr = C + min(A, M' + P2') - M' for every lane, recomputed wide, with A the
  // smallest neighbour term. No A may fall below M', and the result must fit
  // in 254 and stay within C + P2'.
  function automatic bit update_ok(input [TERM_W*LANES-1:0] near, input [COST_W*LANES-1:0] cost,
                                   input [LR_W-1:0] prev_min, input [`ASG_PEN_W-1:0] p2,
                                   input [LR_W*LANES-1:0] lr);
    int term;
    int jump;
    int value;
    for (int l = 0; l < LANES; l++) begin
      term  = int'(near[l*TERM_W+:TERM_W]);
      jump  = int'(cost[l*COST_W+:COST_W]) + int'(p2);
      if (term < int'(prev_min)) return 1'b0;
      value = int'(cost[l*COST_W+:COST_W]) + term - int'(prev_min);
      if (jump < value) value = jump;
      if ((value > 254) || (value != int'(lr[l*LR_W+:LR_W]))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit restart_ok(input [COST_W*LANES-1:0] cost, input [LR_W*LANES-1:0] lr);
    for (int l = 0; l < LANES; l++) begin
      if (int'(lr[l*LR_W+:LR_W]) != int'(cost[l*COST_W+:COST_W])) return 1'b0;
    end
    return 1'b1;
  endfunction

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // UPDATE FROM THE ROW ABOVE
  a_row_update :
  assert property (advance && s4_real && uses_row_reg && !head_err_reg |->
                   update_ok(near_reg, s4_cost, head_min_reg, s4_p2_adapt, lr_next));
  a_row_restart :
  assert property (advance && s4_real && (!uses_row_reg || head_err_reg) |-> restart_ok(s4_cost, lr_next));

endmodule

bind asg_sgm_rpath asg_sgm_rows_sva #(.LANES(LANES)) u_rows_sva (.*);
