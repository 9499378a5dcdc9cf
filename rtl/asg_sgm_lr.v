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
    output reg  [  `ASG_LR_W*LANES-1:0] lr
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;
  localparam [TERM_W-1:0] TERM_NONE = {TERM_W{1'b1}};

  reg [TERM_W-1:0] same_term;
  reg [TERM_W-1:0] below_term;
  reg [TERM_W-1:0] above_term;
  reg [TERM_W-1:0] jump_term;
  reg [TERM_W-1:0] min_low;
  reg [TERM_W-1:0] min_high;
  reg [TERM_W-1:0] min_all;
  reg [TERM_W-1:0] rise;
  // Lr never exceeds 254, which the bound checker holds.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TERM_W-1:0] lane_lr;
  /* verilator lint_on UNUSEDSIGNAL */
  integer l;

  always @* begin
    jump_term = {2'b00, prev_min} + {2'b00, p2_adapt};
    for (l = 0; l < LANES; l = l + 1) begin
      same_term = {2'b00, prev_lr[l*LR_W+:LR_W]};

      // neighbours
      if (l == 0) begin
        below_term = has_below ? {2'b00, prev_below} + {2'b00, p1} : TERM_NONE;
      end else begin
        below_term = {2'b00, prev_lr[(l-1)*LR_W+:LR_W]} + {2'b00, p1};
      end
      if (l == LANES - 1) begin
        above_term = has_above ? {2'b00, prev_above} + {2'b00, p1} : TERM_NONE;
      end else begin
        above_term = {2'b00, prev_lr[(l+1)*LR_W+:LR_W]} + {2'b00, p1};
      end

      // smallest term, normalized by M'
      min_low          = (below_term < same_term) ? below_term : same_term;
      min_high         = (above_term < jump_term) ? above_term : jump_term;
      min_all          = (min_high < min_low) ? min_high : min_low;
      rise             = min_all - {2'b00, prev_min};
      lane_lr          = {3'b000, cost[l*COST_W+:COST_W]} + (restart ? {TERM_W{1'b0}} : rise);
      lr[l*LR_W+:LR_W] = lane_lr[LR_W-1:0];
    end
  end

endmodule
