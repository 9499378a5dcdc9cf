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
  localparam [TERM_W-1:0] TERM_NONE = {TERM_W{1'b1}};
  localparam Q_TERMS = LANES + 1;
  localparam Q1_LEVELS = 2;
  localparam Q1_OUT = (Q_TERMS + 3) / 4;
  localparam CANDS = Q1_OUT + 1;
  localparam INDEX_W = (MAX_G > 1) ? $clog2(MAX_G) : 1;

  // PREVIOUS PIXEL
  reg  [ WORD_W-1:0] prev_word_reg                                                [0:MAX_G-1];
  reg  [ WORD_W-1:0] s3_prev_reg;  // Lr(x-1) of the stage 3 group
  reg  [   LR_W-1:0] s4_top_reg;  // top two lanes of Lr(x-1) of the stage 4 group
  reg  [   LR_W-1:0] s4_top_below_reg;
  wire [ WORD_W-1:0] lr_next;

  wire [INDEX_W-1:0] s2_index = s2_group[INDEX_W-1:0];
  wire [INDEX_W-1:0] s4_index = s4_group[INDEX_W-1:0];
  wire [  CNT_W-1:0] last_group = group_count - 1'b1;
  wire               write_prev = advance && s4_real;

  // STAGE 2: READ AHEAD
  // At two slots a pixel, the word that stage 2 needs is the one stage 4
  // writes in the same cycle, so it is taken from the update.
  wire               prev_bypass = write_prev && (s4_index == s2_index);
  wire [ WORD_W-1:0] s2_prev = prev_bypass ? lr_next : prev_word_reg[s2_index];

  always @(posedge clk) begin
    if (advance && s2_real) begin
      s3_prev_reg <= s2_prev;
    end
  end

  // STAGE 3: Q TERMS AND NEIGHBOUR TERMS, ONE CYCLE AHEAD OF THE UPDATE
  reg     [          LR_W-1:0] same_lane;
  reg     [          LR_W-1:0] below_lane;
  reg     [          LR_W-1:0] above_lane;
  reg                          has_below;
  reg                          has_above;
  reg     [        COST_W-1:0] lane_cost;
  reg     [        TERM_W-1:0] best_term;
  reg     [        TERM_W-1:0] best_cost;
  reg     [  LANES*TERM_W-1:0] near_next;
  reg     [  LANES*TERM_W-1:0] near_cost_next;
  reg     [Q_TERMS*TERM_W-1:0] q_terms;
  integer                      l;

  // A = min(Lr', Lr'(d-1) + P1, Lr'(d+1) + P1) and C + A. The three compares
  // are made side by side, and C is added to every term beside them.
  // The result holds C + A above A.
  function [2*TERM_W-1:0] neighbour_terms;
    input [LR_W-1:0] same;
    input [LR_W-1:0] below;
    input [LR_W-1:0] above;
    input use_below;
    input use_above;
    input [COST_W-1:0] cost;
    input [`ASG_PEN_W-1:0] p1;
    reg [TERM_W-1:0] term;
    reg [TERM_W-1:0] sum;
    begin
      if (use_above && ({2'b00, above} + {2'b00, p1} < {2'b00, same}) && (!use_below || (above < below))) begin
        term = {2'b00, above} + {2'b00, p1};
        sum  = {3'b000, cost} + {2'b00, above} + {2'b00, p1};
      end else if (use_below && ({2'b00, below} + {2'b00, p1} < {2'b00, same})) begin
        term = {2'b00, below} + {2'b00, p1};
        sum  = {3'b000, cost} + {2'b00, below} + {2'b00, p1};
      end else begin
        term = {2'b00, same};
        sum  = {3'b000, cost} + {2'b00, same};
      end
      neighbour_terms = {sum, term};
    end
  endfunction

  // Lane LANES-1 needs lane 0 of the next group, which the update of the
  // previous pixel writes only one cycle earlier at two groups, so that lane
  // joins the reduction of the next group, and its neighbour term leaves out
  // the upper neighbour until stage 4.
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      same_lane = s3_prev_reg[l*LR_W+:LR_W];
      lane_cost = s3_cost[l*COST_W+:COST_W];
      if (l == 0) begin
        below_lane = s4_top_reg;
        has_below  = (s3_group != 0);
      end else begin
        below_lane = s3_prev_reg[(l-1)*LR_W+:LR_W];
        has_below  = 1'b1;
      end
      if (l == LANES - 1) begin
        above_lane = {LR_W{1'b0}};
        has_above  = 1'b0;
      end else begin
        above_lane = s3_prev_reg[(l+1)*LR_W+:LR_W];
        has_above  = 1'b1;
      end
      {best_cost, best_term} =
          neighbour_terms(same_lane, below_lane, above_lane, has_below, has_above, lane_cost, par_p1);
      near_next[l*TERM_W+:TERM_W] = best_term;
      near_cost_next[l*TERM_W+:TERM_W] = best_cost;
      q_terms[l*TERM_W+:TERM_W] = best_cost;
      if ((l == LANES - 1) && (s3_group != last_group)) begin
        q_terms[l*TERM_W+:TERM_W] = TERM_NONE;
      end
    end

    // deferred top lane of the group below
    same_lane = s4_top_reg;
    below_lane = s4_top_below_reg;
    above_lane = s3_prev_reg[LR_W-1:0];
    has_below = 1'b1;
    has_above = 1'b1;
    lane_cost = s4_cost[(LANES-1)*COST_W+:COST_W];
    {best_cost, best_term} =
        neighbour_terms(same_lane, below_lane, above_lane, has_below, has_above, lane_cost, par_p1);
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
  // The top lane keeps A - P1 as well, so that stage 4 compares the upper
  // neighbour with it before adding P1.
  reg  [LANES*TERM_W-1:0] near_reg;
  reg  [LANES*TERM_W-1:0] near_cost_reg;
  reg  [      TERM_W-1:0] top_margin_reg;  // A - P1 of the top lane
  reg                     top_margin_ok_reg;  // A above P1

  wire [      TERM_W-1:0] top_near_next = near_next[(LANES-1)*TERM_W+:TERM_W];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_top_reg <= {LR_W{1'b0}};
    end else if (advance && s3_real) begin
      s4_top_reg <= s3_prev_reg[(LANES-1)*LR_W+:LR_W];
    end
  end

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_top_below_reg  <= s3_prev_reg[(LANES-2)*LR_W+:LR_W];
      near_reg          <= near_next;
      near_cost_reg     <= near_cost_next;
      top_margin_reg    <= top_near_next - {2'b00, par_p1};
      top_margin_ok_reg <= (top_near_next > {2'b00, par_p1});
      q1_reg            <= q1_values;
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
  wire    [      TERM_W-1:0] jump_min = {3'b000, cost_min_all} + {2'b00, s4_p2_adapt};

  // M(x) = min(Q - M', Cmin + P2'). The compare is made as Q < Cmin + P2' + M'
  // for every candidate, beside the subtractions rather than after them.
  // A Q below M' fails it, as the wrapped difference would.
  wire    [      TERM_W-1:0] jump_base = {2'b00, s4_p2_adapt} + {2'b00, path_min_reg};
  wire    [      TERM_W-1:0] jump_new = jump_base + {3'b000, s4_cost_min};
  wire    [      TERM_W-1:0] jump_run = jump_base + {3'b000, cost_min_run_reg};
  wire    [      TERM_W-1:0] jump_level = cost_take ? jump_new : jump_run;

  // candidates: the tree entries, then the running Q from group 1 up
  wire    [CANDS*TERM_W-1:0] cand_values = {q_run_reg, q1_reg};
  wire    [       CANDS-1:0] cand_used = {!first_group, {Q1_OUT{1'b1}}};
  reg     [ CANDS*CANDS-1:0] cand_le;  // entry a*CANDS+b: candidate a at most b, for a < b
  reg     [       CANDS-1:0] cand_wins;
  reg     [      TERM_W-1:0] cand;
  reg     [      TERM_W-1:0] q_all;
  reg     [      TERM_W-1:0] q_rise;
  reg                        rise_below;
  integer                    a;
  integer                    b;

  // The lowest candidate wins, the first of equal ones.
  always @* begin
    cand_le = {(CANDS * CANDS) {1'b0}};
    for (a = 0; a < CANDS; a = a + 1) begin
      for (b = a + 1; b < CANDS; b = b + 1) begin
        cand_le[a*CANDS+b] = (cand_values[a*TERM_W+:TERM_W] <= cand_values[b*TERM_W+:TERM_W]);
      end
    end
    for (a = 0; a < CANDS; a = a + 1) begin
      cand_wins[a] = cand_used[a];
      for (b = 0; b < CANDS; b = b + 1) begin
        if (b < a) begin
          cand_wins[a] = cand_wins[a] && (!cand_used[b] || !cand_le[b*CANDS+a]);
        end else if (b > a) begin
          cand_wins[a] = cand_wins[a] && (!cand_used[b] || cand_le[a*CANDS+b]);
        end
      end
    end

    q_all      = {TERM_W{1'b0}};
    q_rise     = {TERM_W{1'b0}};
    rise_below = 1'b0;
    for (a = 0; a < CANDS; a = a + 1) begin
      cand = cand_values[a*TERM_W+:TERM_W];
      if (cand_wins[a]) begin
        q_all      = q_all | cand;
        q_rise     = q_rise | (cand - {2'b00, path_min_reg});
        rise_below = rise_below || ((cand >= {2'b00, path_min_reg}) && (cand < jump_level));
      end
    end
  end

  // M never exceeds 254, which the bound checker holds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] min_next = s4_first_col ? {3'b000, cost_min_all} : (rise_below ? q_rise : jump_min);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      q_run_reg        <= {TERM_W{1'b0}};
      cost_min_run_reg <= {COST_W{1'b0}};
      path_min_reg     <= {LR_W{1'b0}};
    end else if (advance && s4_real) begin
      q_run_reg        <= q_all;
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

  // TOP LANE
  // Its upper neighbour U is lane 0 of the next group, which stage 3 holds,
  // and at two groups the update of the cycle before wrote it. U is compared
  // with A - P1 and M' + P2' - P1 from registers, and every result is formed
  // beside the compares. P2' is never below P1.
  wire [LR_W-1:0] top_upper = s3_prev_reg[LR_W-1:0];
  wire [TERM_W-1:0] top_cost = {3'b000, s4_cost[(LANES-1)*COST_W+:COST_W]};
  wire [TERM_W-1:0] top_near = near_reg[(LANES-1)*TERM_W+:TERM_W];
  wire [TERM_W-1:0] top_jump = {2'b00, path_min_reg} + {2'b00, s4_p2_adapt};
  wire [TERM_W-1:0] top_jump_margin = top_jump - {2'b00, par_p1};
  wire top_take_upper = (s4_group != last_group) && top_margin_ok_reg && ({2'b00, top_upper} < top_margin_reg);
  wire top_near_wins = top_take_upper ? ({2'b00, top_upper} < top_jump_margin) : (top_near < top_jump);
  wire [TERM_W-1:0] top_upper_lr = top_cost + {2'b00, top_upper} + {2'b00, par_p1} - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_near_lr = near_cost_reg[(LANES-1)*TERM_W+:TERM_W] - {2'b00, path_min_reg};
  wire [TERM_W-1:0] top_jump_lr = top_cost + {2'b00, s4_p2_adapt};
  // Lr never exceeds 254, which the bound checker holds.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] top_lr = s4_first_col ? top_cost :
      (top_near_wins ? (top_take_upper ? top_upper_lr : top_near_lr) : top_jump_lr);
  /* verilator lint_on UNUSEDSIGNAL */

  assign lr_next = {top_lr[LR_W-1:0], lr_low};

  always @(posedge clk) begin
    if (advance && s4_real) begin
      prev_word_reg[s4_index] <= lr_next;
      lr_reg                  <= lr_next;
    end
  end

  assign lr = lr_reg;

endmodule
