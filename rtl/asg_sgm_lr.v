// Path cost update of one group of lanes from the previous pixel on the path.
`include "asg_defs.vh"

module asg_sgm_lr #(
    parameter LANES = 16
) (
    input  wire [  `ASG_LR_W*LANES-1:0] prev_lr,     // Lr' of this group
    input  wire [        `ASG_LR_W-1:0] prev_below,  // Lr' of lane d - 1 across the group edge
    input  wire [        `ASG_LR_W-1:0] prev_above,  // Lr' of lane d + 1 across the group edge
    input  wire                         has_below,
    input  wire                         has_above,
    input  wire [`ASG_COST_W*LANES-1:0] cost,
    input  wire [        `ASG_LR_W-1:0] prev_min,    // M'
    input  wire [       `ASG_PEN_W-1:0] p1,
    input  wire [       `ASG_PEN_W-1:0] p2_adapt,
    input  wire                         restart,
    output wire [  `ASG_LR_W*LANES-1:0] lr
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;
  localparam [TERM_W-1:0] TERM_NONE = {TERM_W{1'b1}};

  // Lr = C + min(A, M' + P2') - M', with A the smallest of the three
  // neighbour terms. Where M' + P2' wins, Lr = C + P2', so M' + P2' only
  // steers the choice and every lane value is formed beside the compare.
  wire [TERM_W-1:0] jump_term = {2'b00, prev_min} + {2'b00, p2_adapt};

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [TERM_W-1:0] same_term = {2'b00, prev_lr[l*LR_W+:LR_W]};
      wire [TERM_W-1:0] below_term;
      wire [TERM_W-1:0] above_term;
      wire [TERM_W-1:0] near_min;
      wire [TERM_W-1:0] cost_term = {3'b000, cost[l*COST_W+:COST_W]};
      wire [TERM_W-1:0] near_lr = near_min + (cost_term - {2'b00, prev_min});
      wire [TERM_W-1:0] jump_lr = cost_term + {2'b00, p2_adapt};
      // Lr never exceeds 254, which the bound checker holds.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TERM_W-1:0] lane_lr = restart ? cost_term : ((near_min < jump_term) ? near_lr : jump_lr);
      /* verilator lint_on UNUSEDSIGNAL */

      // neighbours
      if (l == 0) begin : g_bottom
        assign below_term = has_below ? {2'b00, prev_below} + {2'b00, p1} : TERM_NONE;
      end else begin : g_below
        assign below_term = {2'b00, prev_lr[(l-1)*LR_W+:LR_W]} + {2'b00, p1};
      end
      if (l == LANES - 1) begin : g_top
        assign above_term = has_above ? {2'b00, prev_above} + {2'b00, p1} : TERM_NONE;
      end else begin : g_above
        assign above_term = {2'b00, prev_lr[(l+1)*LR_W+:LR_W]} + {2'b00, p1};
      end

      // smallest neighbour term
      asg_sgm_min #(
          .N     (3),
          .W     (TERM_W),
          .LEVELS(2),
          .N_OUT (1)
      ) u_min (
          .in_values ({above_term, below_term, same_term}),
          .out_values(near_min)
      );

      assign lr[l*LR_W+:LR_W] = lane_lr[LR_W-1:0];
    end
  endgenerate

endmodule
