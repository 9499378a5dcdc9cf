// Path cost update of one group of lanes from the smallest neighbour term of each lane.
`include "asg_defs.vh"

module asg_sgm_lr #(
    parameter LANES = 16
) (
    input  wire [(`ASG_LR_W+2)*LANES-1:0] near,       // A, smallest neighbour term
    input  wire [(`ASG_LR_W+2)*LANES-1:0] near_cost,  // C + A
    input  wire [  `ASG_COST_W*LANES-1:0] cost,
    input  wire [          `ASG_LR_W-1:0] prev_min,   // M'
    input  wire [         `ASG_PEN_W-1:0] p2_adapt,
    input  wire                           restart,
    output wire [    `ASG_LR_W*LANES-1:0] lr
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;

  // Lr = C + min(A, M' + P2') - M'. Where M' + P2' wins, Lr = C + P2', so
  // M' + P2' only steers the choice and every lane value is formed beside
  // the compare. C + A comes from the stage before.
  wire [TERM_W-1:0] jump_term = {2'b00, prev_min} + {2'b00, p2_adapt};

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [TERM_W-1:0] near_min = near[l*TERM_W+:TERM_W];
      wire [TERM_W-1:0] cost_term = {3'b000, cost[l*COST_W+:COST_W]};
      wire [TERM_W-1:0] near_lr = near_cost[l*TERM_W+:TERM_W] - {2'b00, prev_min};
      wire [TERM_W-1:0] jump_lr = cost_term + {2'b00, p2_adapt};
      // Lr never exceeds 254, which the bound checker holds.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TERM_W-1:0] lane_lr = restart ? cost_term : ((near_min < jump_term) ? near_lr : jump_lr);
      /* verilator lint_on UNUSEDSIGNAL */

      assign lr[l*LR_W+:LR_W] = lane_lr[LR_W-1:0];
    end
  endgenerate

endmodule
