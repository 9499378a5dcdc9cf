// Horizontal path: previous pixel's Lr in flops and its minimum without a group loop.
`include "asg_defs.vh"

module asg_sgm_hpath #(
    parameter LANES = 16,
    parameter MAX_G = 8,
    parameter CNT_W = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         advance,
    input  wire [            CNT_W-1:0] group_count,
    input  wire [       `ASG_PEN_W-1:0] par_p1,
    // stage 2
    input  wire                         s2_real,
    // The group number is below MAX_G, so only its index bits are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            CNT_W-1:0] s2_group,
    /* verilator lint_on UNUSEDSIGNAL */
    // stage 3
    input  wire                         s3_real,
    input  wire [            CNT_W-1:0] s3_group,
    input  wire [`ASG_COST_W*LANES-1:0] s3_cost,
    // stage 4
    input  wire                         s4_real,
    input  wire [            CNT_W-1:0] s4_group,
    input  wire                         s4_first_col,
    input  wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input  wire [      `ASG_COST_W-1:0] s4_cost_min,
    input  wire [       `ASG_PEN_W-1:0] s4_p2_adapt,
    // stage 5
    output wire [  `ASG_LR_W*LANES-1:0] lr
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam WORD_W = LR_W * LANES;
  localparam TERM_W = LR_W + 2;
  localparam SUM_W = LR_W + 1;  // Lr' + P1
  localparam SUMS_W = SUM_W * LANES;
  localparam [TERM_W-1:0] TERM_NONE = {TERM_W{1'b1}};
  localparam Q_TERMS = LANES + 1;
  localparam Q1_LEVELS = 2;
  localparam Q1_OUT = (Q_TERMS + 3) / 4;
  localparam CANDS = Q1_OUT + 1;
  localparam INDEX_W = (MAX_G > 1) ? $clog2(MAX_G) : 1;

  // PREVIOUS PIXEL
  reg  [ WORD_W-1:0] prev_word_reg                                                [0:MAX_G-1];
  reg  [ WORD_W-1:0] s3_prev_reg;  // Lr(x-1) of the stage 3 group
  reg  [ SUMS_W-1:0] s3_prev_p1_reg;  // Lr(x-1) + P1 of the stage 3 group
  reg  [   LR_W-1:0] s4_top_reg;  // top lane of Lr(x-1) of the stage 4 group
  reg  [  SUM_W-1:0] s4_top_p1_reg;
  reg  [  SUM_W-1:0] s4_top_below_p1_reg;
  wire [ WORD_W-1:0] lr_next;
  wire [ SUMS_W-1:0] lr_p1_next;  // lr_next + P1

  wire [INDEX_W-1:0] s2_index = s2_group[INDEX_W-1:0];
  wire [INDEX_W-1:0] s4_index = s4_group[INDEX_W-1:0];
  wire [  CNT_W-1:0] last_group = group_count - 1'b1;
  wire               write_prev = advance && s4_real;

  // STAGE 2: READ AHEAD
  // At two slots a pixel, the word that stage 2 needs is the one stage 4
  // writes in the same cycle, so it is taken from the update.
  // Stage 3 starts from Lr' + P1 of every lane. The update forms its own
  // sums beside Lr, so that the bypass adds no adder to the loop.
  wire               prev_bypass = write_prev && (s4_index == s2_index);
  wire [ WORD_W-1:0] s2_stored = prev_word_reg[s2_index];
  wire [ WORD_W-1:0] s2_prev = prev_bypass ? lr_next : s2_stored;
  reg  [ SUMS_W-1:0] s2_stored_p1;

  always @* begin : stored_p1
    integer i;
    for (i = 0; i < LANES; i = i + 1) begin
      s2_stored_p1[i*SUM_W+:SUM_W] = {1'b0, s2_stored[i*LR_W+:LR_W]} + {1'b0, par_p1};
    end
  end

  always @(posedge clk) begin
    if (advance && s2_real) begin
      s3_prev_reg    <= s2_prev;
      s3_prev_p1_reg <= prev_bypass ? lr_p1_next : s2_stored_p1;
    end
  end

  // STAGE 3: Q TERMS AND NEIGHBOUR TERMS, ONE CYCLE AHEAD OF THE UPDATE
  reg     [          LR_W-1:0] same_lane;
  reg     [         SUM_W-1:0] below_sum;
  reg     [         SUM_W-1:0] above_sum;
  reg                          has_below;
  reg                          has_above;
  reg     [        COST_W-1:0] lane_cost;
  reg     [        TERM_W-1:0] best_term;
  reg     [        TERM_W-1:0] best_cost;
  reg     [  LANES*TERM_W-1:0] near_next;
  reg     [  LANES*TERM_W-1:0] near_cost_next;
  reg     [Q_TERMS*TERM_W-1:0] q_terms;

  // A = min(Lr', Lr'(d-1) + P1, Lr'(d+1) + P1) and C + A, from the stored
  // sums. The three compares are made side by side, and C is added to every
  // term beside them. The sums are picked by AND-OR, because a multiplexer
  // over adders lets synthesis move the adder after the select. The result
  // holds C + A above A.
  function [2*TERM_W-1:0] neighbour_terms;
    input [LR_W-1:0] same;
    input [SUM_W-1:0] below;
    input [SUM_W-1:0] above;
    input use_below;
    input use_above;
    input [COST_W-1:0] cost;
    reg take_above;
    reg take_below;
    reg take_same;
    reg [TERM_W-1:0] term;
    reg [TERM_W-1:0] sum;
    begin
      take_above = use_above && (above < {1'b0, same}) && (!use_below || (above < below));
      take_below = !take_above && use_below && (below < {1'b0, same});
      take_same  = !take_above && !take_below;
      term = ({TERM_W{take_above}} & {1'b0, above}) | ({TERM_W{take_below}} & {1'b0, below}) |
          ({TERM_W{take_same}} & {2'b00, same});
      sum = ({TERM_W{take_above}} & ({3'b000, cost} + {1'b0, above})) |
          ({TERM_W{take_below}} & ({3'b000, cost} + {1'b0, below})) |
          ({TERM_W{take_same}} & ({3'b000, cost} + {2'b00, same}));
      neighbour_terms = {sum, term};
    end
  endfunction

  // Lane LANES-1 needs lane 0 of the next group, which the update of the
  // previous pixel writes only one cycle earlier at two groups, so that lane
  // joins the reduction of the next group, and its neighbour term leaves out
  // the upper neighbour until stage 4.
  always @* begin : terms
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      same_lane = s3_prev_reg[l*LR_W+:LR_W];
      lane_cost = s3_cost[l*COST_W+:COST_W];
      if (l == 0) begin
        below_sum = s4_top_p1_reg;
        has_below = (s3_group != 0);
      end else begin
        below_sum = s3_prev_p1_reg[(l-1)*SUM_W+:SUM_W];
        has_below = 1'b1;
      end
      if (l == LANES - 1) begin
        above_sum = {SUM_W{1'b0}};
        has_above = 1'b0;
      end else begin
        above_sum = s3_prev_p1_reg[(l+1)*SUM_W+:SUM_W];
        has_above = 1'b1;
      end
      {best_cost, best_term} = neighbour_terms(same_lane, below_sum, above_sum, has_below, has_above, lane_cost);
      near_next[l*TERM_W+:TERM_W] = best_term;
      near_cost_next[l*TERM_W+:TERM_W] = best_cost;
      q_terms[l*TERM_W+:TERM_W] = best_cost;
      if ((l == LANES - 1) && (s3_group != last_group)) begin
        q_terms[l*TERM_W+:TERM_W] = TERM_NONE;
      end
    end

    // deferred top lane of the group below
    same_lane = s4_top_reg;
    below_sum = s4_top_below_p1_reg;
    above_sum = s3_prev_p1_reg[SUM_W-1:0];
    has_below = 1'b1;
    has_above = 1'b1;
    lane_cost = s4_cost[(LANES-1)*COST_W+:COST_W];
    {best_cost, best_term} = neighbour_terms(same_lane, below_sum, above_sum, has_below, has_above, lane_cost);
    q_terms[LANES*TERM_W+:TERM_W] = best_cost;
    if (s3_group == 0) begin
      q_terms[LANES*TERM_W+:TERM_W] = TERM_NONE;
    end
  end

  wire [Q1_OUT*TERM_W-1:0] q1_values;
  reg  [Q1_OUT*TERM_W-1:0] q1_reg;

  asg_sgm_min #(
      .N     (Q_TERMS),
      .W     (TERM_W),
      .LEVELS(Q1_LEVELS),
      .N_OUT (Q1_OUT)
  ) u_q1_min (
      .in_values (q_terms),
      .out_values(q1_values)
  );

  // STAGE 3 TO 4
  reg [LANES*TERM_W-1:0] near_reg;
  reg [LANES*TERM_W-1:0] near_cost_reg;
  reg [      SUMS_W-1:0] cost_p1_reg;  // C + P1 of every lane
  reg [      SUMS_W-1:0] cost_p1_next;

  always @* begin : lane_cost_p1
    integer i;
    for (i = 0; i < LANES; i = i + 1) begin
      cost_p1_next[i*SUM_W+:SUM_W] = {2'b00, s3_cost[i*COST_W+:COST_W]} + {1'b0, par_p1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_top_reg    <= {LR_W{1'b0}};
      s4_top_p1_reg <= {SUM_W{1'b0}};
    end else if (advance && s3_real) begin
      s4_top_reg    <= s3_prev_reg[(LANES-1)*LR_W+:LR_W];
      s4_top_p1_reg <= s3_prev_p1_reg[(LANES-1)*SUM_W+:SUM_W];
    end
  end

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_top_below_p1_reg <= s3_prev_p1_reg[(LANES-2)*SUM_W+:SUM_W];
      near_reg            <= near_next;
      near_cost_reg       <= near_cost_next;
      cost_p1_reg         <= cost_p1_next;
      q1_reg              <= q1_values;
    end
  end

  // STAGE 4: Q OF THE GROUP AND THE PIXEL MINIMUM
  // The rest of the Q tree, the running Q and M(x) share one level of
  // all-pairs compares. A tree of compare levels here takes most of the cycle,
  // and at two groups M(x) must be ready for group 0 of the next pixel.
  reg     [        LR_W-1:0] path_min_reg;  // M of the previous pixel
  reg     [      TERM_W-1:0] q_run_reg;
  reg     [      COST_W-1:0] cost_min_run_reg;

  wire                       first_group = (s4_group == 0);
  wire                       cost_take = first_group || (s4_cost_min < cost_min_run_reg);
  wire    [      COST_W-1:0] cost_min_all = cost_take ? s4_cost_min : cost_min_run_reg;

  // M(x) = min(Q - M', Cmin + P2'). Cmin + P2' is formed for both cost minimum
  // candidates from registers, and Q - M' of every candidate is compared with
  // it, so that M' passes one subtraction and one compare.
  wire    [      TERM_W-1:0] jump_new = {3'b000, s4_cost_min} + {2'b00, s4_p2_adapt};
  wire    [      TERM_W-1:0] jump_run = {3'b000, cost_min_run_reg} + {2'b00, s4_p2_adapt};
  wire    [      TERM_W-1:0] jump_min = cost_take ? jump_new : jump_run;

  // candidates: the tree entries, then the running Q from group 1 up
  wire    [CANDS*TERM_W-1:0] cand_values = {q_run_reg, q1_reg};
  wire    [       CANDS-1:0] cand_used = {!first_group, {Q1_OUT{1'b1}}};
  wire    [       CANDS-1:0] cand_wins;
  wire    [      TERM_W-1:0] q_pick;
  reg     [      TERM_W-1:0] q_rise;
  reg                        rise_below;

  asg_sgm_pick #(
      .CANDS(CANDS),
      .W    (TERM_W)
  ) u_q_pick (
      .cand_values(cand_values),
      .cand_used  (cand_used),
      .wins       (cand_wins),
      .min_value  (q_pick)
  );

  // Q - M' of every candidate is formed beside the compares and taken by the
  // same one-hot pick.
  always @* begin : rise
    integer a;
    reg [TERM_W-1:0] cand;
    reg [TERM_W-1:0] cand_rise;
    q_rise     = {TERM_W{1'b0}};
    rise_below = 1'b0;
    for (a = 0; a < CANDS; a = a + 1) begin
      cand = cand_values[a*TERM_W+:TERM_W];
      cand_rise = cand - {2'b00, path_min_reg};
      if (cand_wins[a]) begin
        q_rise     = q_rise | cand_rise;
        rise_below = rise_below || ((cand >= {2'b00, path_min_reg}) && (cand_rise < jump_min));
      end
    end
  end

  // M never exceeds 254, which the bound checker holds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] min_next = ({TERM_W{s4_first_col}} & {3'b000, cost_min_all}) |
      ({TERM_W{!s4_first_col && rise_below}} & q_rise) | ({TERM_W{!s4_first_col && !rise_below}} & jump_min);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      q_run_reg        <= {TERM_W{1'b0}};
      cost_min_run_reg <= {COST_W{1'b0}};
      path_min_reg     <= {LR_W{1'b0}};
    end else if (advance && s4_real) begin
      q_run_reg        <= q_pick;
      cost_min_run_reg <= cost_min_all;
      if (s4_group == last_group) begin
        path_min_reg <= min_next[LR_W-1:0];
      end
    end
  end

  // STAGE 4: UPDATE
  reg  [        WORD_W-1:0] lr_reg;
  wire [(LANES-1)*LR_W-1:0] lr_low;

  asg_sgm_lr #(
      .LANES(LANES - 1)
  ) u_lr (
      .near     (near_reg[(LANES-1)*TERM_W-1:0]),
      .near_cost(near_cost_reg[(LANES-1)*TERM_W-1:0]),
      .cost     (s4_cost[(LANES-1)*COST_W-1:0]),
      .prev_min (path_min_reg),
      .p2_adapt (s4_p2_adapt),
      .restart  (s4_first_col),
      .lr       (lr_low)
  );

  // LR + P1 OF THE LOWER LANES
  // The same choice as in the update, with P1 added to every candidate. C + P1
  // comes from a register and P1 is added to C + A ahead of M', so that no
  // adder is left after the select.
  wire [TERM_W-1:0] jump_term = {2'b00, path_min_reg} + {2'b00, s4_p2_adapt};
  genvar s;
  generate
    for (s = 0; s < LANES - 1; s = s + 1) begin : g_sum
      wire [TERM_W-1:0] near_min = near_reg[s*TERM_W+:TERM_W];
      wire [TERM_W-1:0] cost_p1 = {1'b0, cost_p1_reg[s*SUM_W+:SUM_W]};
      wire [TERM_W-1:0] near_p1 = near_cost_reg[s*TERM_W+:TERM_W] + {2'b00, par_p1} - {2'b00, path_min_reg};
      wire [TERM_W-1:0] jump_p1 = cost_p1 + {2'b00, s4_p2_adapt};
      // Lr + P1 never exceeds 509.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TERM_W-1:0] lane_p1 = s4_first_col ? cost_p1 : ((near_min < jump_term) ? near_p1 : jump_p1);
      /* verilator lint_on UNUSEDSIGNAL */

      assign lr_p1_next[s*SUM_W+:SUM_W] = lane_p1[SUM_W-1:0];
    end
  endgenerate

  // TOP LANE
  // Its upper neighbour U is lane 0 of the next group, which stage 3 holds,
  // and at two groups the update of the cycle before wrote it. U + P1 is
  // compared with A and M' + P2', and every result is formed beside the
  // compares, with and without P1.
  wire [SUM_W-1:0] top_upper_p1 = s3_prev_p1_reg[SUM_W-1:0];
  wire [TERM_W-1:0] top_cost = {3'b000, s4_cost[(LANES-1)*COST_W+:COST_W]};
  wire [TERM_W-1:0] top_cost_p1 = {1'b0, cost_p1_reg[(LANES-1)*SUM_W+:SUM_W]};
  wire [TERM_W-1:0] top_near = near_reg[(LANES-1)*TERM_W+:TERM_W];
  wire top_take_upper = (s4_group != last_group) && ({1'b0, top_upper_p1} < top_near);
  wire top_near_wins = top_take_upper ? ({1'b0, top_upper_p1} < jump_term) : (top_near < jump_term);

  // Lr never exceeds 254, which the bound checker holds, so Lr + P1 never
  // exceeds 509.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] top_upper_lr = top_cost + {1'b0, top_upper_p1} - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_near_lr = near_cost_reg[(LANES-1)*TERM_W+:TERM_W] - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_jump_lr = top_cost + {2'b00, s4_p2_adapt};
  wire [TERM_W-1:0] top_upper_p1_lr = top_cost_p1 + {1'b0, top_upper_p1} - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_near_p1_lr = near_cost_reg[(LANES-1)*TERM_W+:TERM_W] + {2'b00, par_p1} - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_jump_p1_lr = top_cost_p1 + {2'b00, s4_p2_adapt};
  /* verilator lint_on UNUSEDSIGNAL */

  // Picked by AND-OR, so that no adder moves after the select.
  wire top_pick_restart = s4_first_col;
  wire top_pick_upper = !s4_first_col && top_near_wins && top_take_upper;
  wire top_pick_near = !s4_first_col && top_near_wins && !top_take_upper;
  wire top_pick_jump = !s4_first_col && !top_near_wins;
  wire [LR_W-1:0] top_lr = ({LR_W{top_pick_restart}} & top_cost[LR_W-1:0]) |
      ({LR_W{top_pick_upper}} & top_upper_lr[LR_W-1:0]) |
      ({LR_W{top_pick_near}} & top_near_lr[LR_W-1:0]) |
      ({LR_W{top_pick_jump}} & top_jump_lr[LR_W-1:0]);
  wire [SUM_W-1:0] top_lr_p1 = ({SUM_W{top_pick_restart}} & top_cost_p1[SUM_W-1:0]) |
      ({SUM_W{top_pick_upper}} & top_upper_p1_lr[SUM_W-1:0]) |
      ({SUM_W{top_pick_near}} & top_near_p1_lr[SUM_W-1:0]) |
      ({SUM_W{top_pick_jump}} & top_jump_p1_lr[SUM_W-1:0]);

  assign lr_next = {top_lr, lr_low};
  assign lr_p1_next[(LANES-1)*SUM_W+:SUM_W] = top_lr_p1;

  always @(posedge clk) begin
    if (advance && s4_real) begin
      prev_word_reg[s4_index] <= lr_next;
      lr_reg                  <= lr_next;
    end
  end

  assign lr = lr_reg;

endmodule
