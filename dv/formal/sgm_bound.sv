// Proof harness of asg_sgm: Lr range without wrap and the tracked path minima.
`include "asg_defs.vh"

`define ASG_HOLDS(vector, condition) \
  begin \
    vector[check_index] = (condition); \
    check_index = check_index + 1; \
  end

localparam ENV_CHECKS = 56;
localparam LEFT_CHECKS = 16;
localparam LANE_CHECKS = 8;
localparam UPDATE_CHECKS = 4;
localparam GROUP_CHECKS = 2;

// SHARE OF THE CHECKS
// With ASG_FORMAL_PART set, a run asserts only the checks of its layer whose
// index falls to its part. It assumes every check as it stood one cycle
// earlier, and the checks of lower layers also in the current cycle. Each
// check is then proved from all checks at earlier cycles and from lower
// layers, which is sound by induction over time and layer, and each solver
// call stays small. Layer 0 holds the state invariants, layer 1 the Lr
// range, layer 2 the update of every lane from its Q term and layer 3 the
// minimum of the group that follows from it.
module asg_sgm_formal_share #(
    parameter CHECKS = 8,
    parameter FIRST  = 0,
    parameter LAYER  = 0
) (
    input wire              clk,
    input wire [CHECKS-1:0] ok
);

  reg [CHECKS-1:0] ok_past = {CHECKS{1'b1}};
  integer i;

  always @(posedge clk) ok_past <= ok;

  always @* begin
    for (i = 0; i < CHECKS; i = i + 1) begin
`ifdef ASG_FORMAL_PART
      if ((LAYER == `ASG_FORMAL_LAYER) && ((FIRST + i) % `ASG_FORMAL_PARTS == `ASG_FORMAL_PART)) begin
        assert (ok[i]);
      end else begin
        assume (ok_past[i]);
        if (LAYER < `ASG_FORMAL_LAYER) assume (ok[i]);
      end
`else
      assert (ok[i]);
`endif
    end
  end

endmodule

// ENVIRONMENT
module asg_sgm_formal_env #(
    parameter MAX_WIDTH = 16,
    parameter MAX_DISP  = 8,
    parameter LANES     = 4,
    parameter CNT_W     = 2,
    parameter X_W       = 5
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         job_start,
    input wire                         job_clear,
    input wire [     `ASG_WIDTH_W-1:0] par_width,
    input wire [    `ASG_HEIGHT_W-1:0] par_height,
    input wire [     `ASG_NDISP_W-1:0] par_ndisp,
    input wire [       `ASG_PEN_W-1:0] par_p1,
    input wire [       `ASG_PEN_W-1:0] par_p2,
    input wire [     `ASG_SHIFT_W-1:0] par_shift,
    input wire                         s_cost_valid,
    input wire                         s_cost_ready,
    input wire [`ASG_COST_W*LANES-1:0] s_cost_data,
    input wire [     `ASG_GRADS_W-1:0] s_cost_grads,
    input wire                         s_cost_flag,
    input wire                         m_sum_valid,
    input wire                         m_sum_ready,
    input wire                         m_sum_eol,
    input wire                         m_sum_eof,
    input wire [            CNT_W-1:0] slot_reg,
    // slot sequence and pipeline
    input wire                         active_reg,
    input wire [            CNT_W-1:0] group_count_reg,
    input wire [            CNT_W-1:0] slot_last_reg,
    input wire [              X_W-1:0] width_reg,
    input wire [              X_W-1:0] row_slots_reg,
    input wire [    `ASG_HEIGHT_W-1:0] height_reg,
    input wire [              X_W-1:0] col_last_reg,
    input wire [    `ASG_HEIGHT_W-1:0] row_last_reg,
    input wire [       `ASG_PEN_W-1:0] p1_reg,
    input wire [       `ASG_PEN_W-1:0] p2_reg,
    input wire [     `ASG_SHIFT_W-1:0] shift_reg,
    input wire [              X_W-1:0] x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] y_reg,
    input wire [              X_W-1:0] x_next_reg,
    input wire [    `ASG_HEIGHT_W-1:0] y_next_reg,
    input wire                         done_reg,
    input wire                         out_valid_reg,
    input wire                         s1_slot_reg,
    input wire                         s1_real_reg,
    input wire [              X_W-1:0] s1_x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] s1_y_reg,
    input wire [            CNT_W-1:0] s1_group_reg,
    input wire [     `ASG_GRADS_W-1:0] s1_grads_reg,
    input wire                         s2_slot_reg,
    input wire                         s2_real_reg,
    input wire [              X_W-1:0] s2_x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] s2_y_reg,
    input wire [            CNT_W-1:0] s2_group_reg,
    input wire [`ASG_COST_W*LANES-1:0] s2_cost_reg,
    input wire [      `ASG_COST_W-1:0] s2_cost_min_reg,
    input wire                         s3_slot_reg,
    input wire                         s3_real_reg,
    input wire [              X_W-1:0] s3_x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] s3_y_reg,
    input wire [            CNT_W-1:0] s3_group_reg,
    input wire [`ASG_COST_W*LANES-1:0] s3_cost_reg,
    input wire [      `ASG_COST_W-1:0] s3_cost_min_reg,
    input wire                         s4_slot_reg,
    input wire                         s4_real_reg,
    input wire [              X_W-1:0] s4_x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] s4_y_reg,
    input wire [            CNT_W-1:0] s4_group_reg,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost_reg,
    input wire [      `ASG_COST_W-1:0] s4_cost_min_reg,
    input wire                         s5_real_reg,
    input wire [              X_W-1:0] s5_x_reg,
    input wire [    `ASG_HEIGHT_W-1:0] s5_y_reg,
    input wire [            CNT_W-1:0] s5_group_reg,
    input wire [       `ASG_PEN_W-1:0] p2_left
);

  localparam MIN_WIDTH = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;

  reg first_cycle = 1'b1;
  reg job_on_reg;
  reg cost_wait_reg;
  reg [`ASG_COST_W*LANES+`ASG_GRADS_W:0] cost_past_reg;
  reg [`ASG_WIDTH_W-1:0] width_past_reg;
  reg [`ASG_HEIGHT_W-1:0] height_past_reg;
  reg [`ASG_NDISP_W-1:0] ndisp_past_reg;
  reg [`ASG_PEN_W-1:0] p1_past_reg;
  reg [`ASG_PEN_W-1:0] p2_past_reg;
  reg [`ASG_SHIFT_W-1:0] shift_past_reg;

  always @(posedge clk) begin
    first_cycle     <= 1'b0;
    cost_wait_reg   <= rst_n && s_cost_valid && !s_cost_ready;
    cost_past_reg   <= {s_cost_flag, s_cost_grads, s_cost_data};
    width_past_reg  <= par_width;
    height_past_reg <= par_height;
    ndisp_past_reg  <= par_ndisp;
    p1_past_reg     <= par_p1;
    p2_past_reg     <= par_p2;
    shift_past_reg  <= par_shift;
    if (!rst_n || job_clear) begin
      job_on_reg <= 1'b0;
    end else if (job_start) begin
      job_on_reg <= 1'b1;
    end
  end

  // JOB CONTROL AND PARAMETERS
  always @* begin
    if (first_cycle) assume (!rst_n);
    if (job_start) assume (!job_on_reg && !job_clear && rst_n);
    assume ((par_width >= MIN_WIDTH) && (par_width <= MAX_WIDTH));
    assume ((par_ndisp >= MIN_DISP) && (par_ndisp <= MAX_DISP) && (par_ndisp % LANES == 0));
    assume ((par_height >= `ASG_HEIGHT_MIN) && (par_height <= `ASG_HEIGHT_MAX));
    assume ((par_p1 <= `ASG_PEN_MAX) && (par_p2 <= `ASG_PEN_MAX));
    if (job_on_reg && !first_cycle) begin
      assume (par_width == width_past_reg);
      assume (par_height == height_past_reg);
      assume (par_ndisp == ndisp_past_reg);
      assume (par_p1 == p1_past_reg);
      assume (par_p2 == p2_past_reg);
      assume (par_shift == shift_past_reg);
    end
  end

  // COST STREAM HANDSHAKE
  // The gradients belong to the pixel, so every group of a pixel carries the same.
  reg [`ASG_GRADS_W-1:0] grads_last_reg;

  always @(posedge clk) begin
    if (s_cost_valid && s_cost_ready) grads_last_reg <= s_cost_grads;
  end

  always @* begin
    if (s_cost_valid && (slot_reg != 0)) assume (s_cost_grads == grads_last_reg);
    if (cost_wait_reg && rst_n && !job_clear) begin
      assume (s_cost_valid);
      assume ({s_cost_flag, s_cost_grads, s_cost_data} == cost_past_reg);
    end
  end

  // REACHABILITY
  always @(posedge clk) begin
    if (rst_n && !job_clear) begin
      cover (m_sum_valid && m_sum_ready && m_sum_eol);
    end
  end

  // SLOT SEQUENCE AND PIPELINE
  // Positions are {y, x, group}. The real stages form one run, which starts
  // at the first slot of the job while the pipeline fills and ends at the
  // last slot while it drains, and each stage holds the slot after the one
  // in the stage behind it.
  localparam POS_W = `ASG_HEIGHT_W + X_W + CNT_W;
  localparam COST_W = `ASG_COST_W;

  function [POS_W-1:0] follow;
    input [POS_W-1:0] pos;
    reg [`ASG_HEIGHT_W-1:0] y;
    reg [X_W-1:0] x;
    reg [CNT_W-1:0] group;
    begin
      {y, x, group} = pos;
      if (group != slot_last_reg) follow = {y, x, group + 1'b1};
      else if (x != row_slots_reg - 1'b1) follow = {y, x + 1'b1, {CNT_W{1'b0}}};
      else follow = {y + 1'b1, {X_W{1'b0}}, {CNT_W{1'b0}}};
    end
  endfunction

  function [COST_W-1:0] cost_min;
    input [COST_W*LANES-1:0] cost;
    integer l;
    begin
      cost_min = cost[COST_W-1:0];
      for (l = 1; l < LANES; l = l + 1)
      if (cost[l*COST_W+:COST_W] < cost_min) cost_min = cost[l*COST_W+:COST_W];
    end
  endfunction

  wire [POS_W-1:0] pos0 = {y_reg, x_reg, slot_reg};
  wire [POS_W-1:0] pos1 = {s1_y_reg, s1_x_reg, s1_group_reg};
  wire [POS_W-1:0] pos2 = {s2_y_reg, s2_x_reg, s2_group_reg};
  wire [POS_W-1:0] pos3 = {s3_y_reg, s3_x_reg, s3_group_reg};
  wire [POS_W-1:0] pos4 = {s4_y_reg, s4_x_reg, s4_group_reg};
  wire [POS_W-1:0] pos5 = {s5_y_reg, s5_x_reg, s5_group_reg};
  wire [POS_W-1:0] pos_last = {height_reg - 1'b1, row_slots_reg - 1'b1, slot_last_reg};
  wire [4:0] real_stages = {s5_real_reg, s4_real_reg, s3_real_reg, s2_real_reg, s1_real_reg};
  wire [5*POS_W-1:0] stage_pos = {pos5, pos4, pos3, pos2, pos1};
  integer k;

  // Checks are collected into one vector, with a fixed index each, so that a
  // run can take its own share of them (see asg_sgm_formal_share).
  wire live = rst_n && !first_cycle;
  wire running = live && active_reg;
  reg [ENV_CHECKS-1:0] env_ok;
  integer check_index;

  always @* begin
    env_ok = {ENV_CHECKS{1'b1}};
    check_index = 0;
    `ASG_HOLDS(env_ok, !live || (job_on_reg == active_reg))
    `ASG_HOLDS(env_ok, !live || ({s4_slot_reg, s3_slot_reg, s2_slot_reg, s1_slot_reg} == real_stages[3:0]))
    `ASG_HOLDS(env_ok, !live || active_reg || (real_stages == 5'd0))
    `ASG_HOLDS(env_ok, !live || active_reg || (!out_valid_reg && !done_reg && (pos0 == {POS_W{1'b0}})))
    `ASG_HOLDS(env_ok, !running || (group_count_reg == par_ndisp[CNT_W+1:2]))
    `ASG_HOLDS(env_ok, !running || (slot_last_reg == group_count_reg - 1'b1))
    `ASG_HOLDS(env_ok, !running || ((width_reg == par_width[X_W-1:0]) && (row_slots_reg == width_reg)))
    `ASG_HOLDS(env_ok, !running || (height_reg == par_height))
    `ASG_HOLDS(env_ok, !running || ((col_last_reg == row_slots_reg - 1'b1) && (row_last_reg == height_reg - 1'b1)))
    `ASG_HOLDS(env_ok, !running || ((p1_reg == par_p1) && (p2_reg == par_p2) && (shift_reg == par_shift)))
    `ASG_HOLDS(env_ok, !live || (y_next_reg == y_reg + 1'b1) || ((x_reg == 0) && (slot_reg == 0)))
    `ASG_HOLDS(env_ok, !live || (x_next_reg == x_reg + 1'b1) || (slot_reg == 0))
    `ASG_HOLDS(env_ok, !running || ((x_reg < row_slots_reg) && (y_reg < height_reg) && (slot_reg <= slot_last_reg)))
    `ASG_HOLDS(env_ok, !running || !done_reg || ((y_reg == height_reg - 1'b1) && (x_reg == 0) && (slot_reg == 0)))
    `ASG_HOLDS(env_ok, !running || done_reg || s1_real_reg || (pos0 == {POS_W{1'b0}}))
    `ASG_HOLDS(env_ok, !running || done_reg || !s1_real_reg || (pos0 == follow(pos1)))
    `ASG_HOLDS(env_ok, !running || !done_reg || !s1_real_reg || (pos1 == pos_last))
    for (k = 0; k < 5; k = k + 1) begin
      `ASG_HOLDS(env_ok, !live || !real_stages[k] || (stage_pos[k*POS_W+:CNT_W] <= slot_last_reg))
      `ASG_HOLDS(env_ok, !live || !real_stages[k] || (stage_pos[k*POS_W+CNT_W+:X_W] < row_slots_reg))
      `ASG_HOLDS(env_ok, !live || !real_stages[k] ||
                 (stage_pos[k*POS_W+CNT_W+X_W+:`ASG_HEIGHT_W] < height_reg))
    end
    for (k = 0; k < 4; k = k + 1) begin
      `ASG_HOLDS(env_ok, !live || !(real_stages[k] && real_stages[k+1]) ||
                 (stage_pos[k*POS_W+:POS_W] == follow(stage_pos[(k+1)*POS_W+:POS_W])))
      `ASG_HOLDS(env_ok, !live || !(real_stages[k] && !real_stages[k+1]) ||
                 ((stage_pos[k*POS_W+:POS_W] == {POS_W{1'b0}}) && ((real_stages >> (k + 1)) == 5'd0)))
      `ASG_HOLDS(env_ok, !live || !(!real_stages[k] && real_stages[k+1]) ||
                 (done_reg && (stage_pos[(k+1)*POS_W+:POS_W] == pos_last) &&
                  ((real_stages & ((5'd1 << (k + 1)) - 5'd1)) == 5'd0)))
    end
    `ASG_HOLDS(env_ok, !live || !s2_real_reg || (s2_cost_min_reg == cost_min(s2_cost_reg)))
    `ASG_HOLDS(env_ok, !live || !s3_real_reg || (s3_cost_min_reg == cost_min(s3_cost_reg)))
    `ASG_HOLDS(env_ok, !live || !s4_real_reg || (s4_cost_min_reg == cost_min(s4_cost_reg)))
    `ASG_HOLDS(env_ok, !live || !s1_real_reg || (grads_last_reg == s1_grads_reg))

    // adaptive P2 of the left path, equal for the groups of one pixel
    `ASG_HOLDS(env_ok, !live || !(s1_real_reg && s2_real_reg && (s1_group_reg != 0)) ||
               (u_p2_left.recip_table[u_p2_left.step] == u_p2_left.recip_reg))
    `ASG_HOLDS(env_ok, !live || !(s2_real_reg && s3_real_reg && (s2_group_reg != 0)) ||
               (u_p2_left.product[14+:7] == u_p2_left.quotient_reg))
    `ASG_HOLDS(env_ok, !live || !(s3_real_reg && s4_real_reg && (s3_group_reg != 0)) ||
               (((u_p2_left.quotient_reg < p1_reg) ? p1_reg : u_p2_left.quotient_reg) == p2_left))
    `ASG_HOLDS(env_ok, !live || !s4_real_reg || ((p2_left <= `ASG_PEN_MAX) && (p2_left >= p1_reg)))
  end

`ifdef ASG_FORMAL_LEFT
  asg_sgm_formal_share #(
      .CHECKS(ENV_CHECKS),
      .FIRST (0),
      .LAYER (0)
  ) u_env_share (
      .clk(clk),
      .ok (env_ok)
  );
`endif

endmodule

// Wide Lr of one lane: C + min(Lr', Lr'(d-1) + P1, Lr'(d+1) + P1, M' + P2') - M'.
module asg_sgm_formal_lr #(
    parameter LANES = 4
) (
    input  wire [  `ASG_LR_W*LANES-1:0] prev_lr,
    input  wire [        `ASG_LR_W-1:0] prev_below,
    input  wire [        `ASG_LR_W-1:0] prev_above,
    input  wire                         has_below,
    input  wire                         has_above,
    input  wire [`ASG_COST_W*LANES-1:0] cost,
    input  wire [        `ASG_LR_W-1:0] prev_min,
    input  wire [       `ASG_PEN_W-1:0] p1,
    input  wire [       `ASG_PEN_W-1:0] p2_adapt,
    input  wire                         restart,
    output reg  [            LANES-1:0] under_min,   // a term below M'
    output reg  [            LANES-1:0] over_max,    // Lr above 254
    output reg  [  `ASG_LR_W*LANES-1:0] lr_wide_low  // Lr, low byte
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam [11:0] NONE = 12'hFFF;

  reg [11:0] terms[0:3];
  reg [11:0] smallest;
  reg [11:0] value;
  integer l;
  integer t;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      terms[0] = {4'h0, prev_lr[l*LR_W+:LR_W]};
      if (l == 0) terms[1] = has_below ? {4'h0, prev_below} + {4'h0, p1} : NONE;
      else terms[1] = {4'h0, prev_lr[(l-1)*LR_W+:LR_W]} + {4'h0, p1};
      if (l == LANES - 1) terms[2] = has_above ? {4'h0, prev_above} + {4'h0, p1} : NONE;
      else terms[2] = {4'h0, prev_lr[(l+1)*LR_W+:LR_W]} + {4'h0, p1};
      terms[3] = {4'h0, prev_min} + {4'h0, p2_adapt};
      smallest = terms[0];
      for (t = 1; t < 4; t = t + 1) if (terms[t] < smallest) smallest = terms[t];
      under_min[l] = !restart && (smallest < {4'h0, prev_min});
      value = {5'h00, cost[l*COST_W+:COST_W]} + (restart ? 12'd0 : smallest - {4'h0, prev_min});
      over_max[l] = (value > 12'd254);
      lr_wide_low[l*LR_W+:LR_W] = value[LR_W-1:0];
    end
  end

endmodule

// HORIZONTAL PATH
// Bound into asg_sgm_hpath. The k-induction holds the stored words of the
// previous pixel, the minimum of the Q terms and the running minimum of the
// pixel to what they stand for, with the harness keeping the true minimum of
// every pixel it has seen updated.
module asg_sgm_hpath_formal #(
    parameter LANES  = 4,
    parameter CNT_W  = 2,
    parameter Q1_OUT = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         clear,
    input wire                         advance,
    input wire [            CNT_W-1:0] last_group,
    input wire [       `ASG_PEN_W-1:0] par_p1,
    input wire                         s3_real,
    input wire [            CNT_W-1:0] s3_group,
    input wire                         s4_real,
    input wire [            CNT_W-1:0] s4_group,
    input wire                         s4_first_col,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input wire [       `ASG_PEN_W-1:0] s4_p2_adapt,
    input wire [  `ASG_LR_W*LANES-1:0] prev_word_0,
    input wire [  `ASG_LR_W*LANES-1:0] prev_word_1,
    input wire [  `ASG_LR_W*LANES-1:0] s3_prev_reg,
    input wire [        `ASG_LR_W-1:0] s4_top_reg,
    input wire [        `ASG_LR_W-1:0] s4_top_below_reg,
    input wire [LANES*(`ASG_LR_W+2)-1:0] near_reg,
    input wire [LANES*(`ASG_LR_W+2)-1:0] near_cost_reg,
    input wire [          `ASG_LR_W+1:0] top_margin_reg,
    input wire                         top_margin_ok_reg,
    input wire [ Q1_OUT*(`ASG_LR_W+2)-1:0] q1_reg,
    input wire [          `ASG_LR_W+1:0] q_run_reg,
    input wire [      `ASG_COST_W-1:0] cost_min_run_reg,
    input wire [        `ASG_LR_W-1:0] path_min_reg,
    input wire [  `ASG_LR_W*LANES-1:0] lr_next
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;
  localparam [TERM_W-1:0] NONE = {TERM_W{1'b1}};

  // WORDS OF THE STAGE 4 GROUP
  // Only the neighbour terms of the stage 3 word go on to stage 4, so the
  // harness keeps its own copy of the word and of the top lane one group
  // down. The upper neighbour is lane 0 of the word that stage 3 holds.
  reg [LR_W*LANES-1:0] cur_prev_reg;
  reg [LR_W-1:0] below_prev_reg;
  wire [LR_W-1:0] above_lane = s3_prev_reg[LR_W-1:0];

  always @(posedge clk) begin
    if (advance && s3_real) begin
      cur_prev_reg   <= s3_prev_reg;
      below_prev_reg <= cur_prev_reg[(LANES-1)*LR_W+:LR_W];
    end
  end

  wire [LANES-1:0] under_min;
  wire [LANES-1:0] over_max;
  wire [LR_W*LANES-1:0] lr_wide_low;

  asg_sgm_formal_lr #(
      .LANES(LANES)
  ) u_spec (
      .prev_lr    (cur_prev_reg),
      .prev_below (below_prev_reg),
      .prev_above (above_lane),
      .has_below  (s4_group != 0),
      .has_above  (s4_group != last_group),
      .cost       (s4_cost),
      .prev_min   (path_min_reg),
      .p1         (par_p1),
      .p2_adapt   (s4_p2_adapt),
      .restart    (s4_first_col),
      .under_min  (under_min),
      .over_max   (over_max),
      .lr_wide_low(lr_wide_low)
  );

  wire valid = rst_n && !clear && s4_real;
  wire valid3 = rst_n && !clear && s3_real;
  wire update = valid && advance;

  // MINIMA OF THE WORDS
  function [LR_W-1:0] word_min;
    input [LR_W*LANES-1:0] word;
    integer l;
    begin
      word_min = word[LR_W-1:0];
      for (l = 1; l < LANES; l = l + 1)
      if (word[l*LR_W+:LR_W] < word_min) word_min = word[l*LR_W+:LR_W];
    end
  endfunction

  function [COST_W-1:0] cost_min;
    input [COST_W*LANES-1:0] cost;
    integer l;
    begin
      cost_min = cost[COST_W-1:0];
      for (l = 1; l < LANES; l = l + 1)
      if (cost[l*COST_W+:COST_W] < cost_min) cost_min = cost[l*COST_W+:COST_W];
    end
  endfunction

  function [TERM_W-1:0] smaller;
    input [TERM_W-1:0] a;
    input [TERM_W-1:0] b;
    begin
      smaller = (b < a) ? b : a;
    end
  endfunction

  // Q TERMS OF THE STAGE 4 GROUP
  // Q is C + min(Lr'(d), Lr'(d - 1) + P1, Lr'(d + 1) + P1) within the group.
  // The top lane of a group that is not the last waits for the next group.
  reg [TERM_W-1:0] lane_q;
  reg [TERM_W*LANES-1:0] lane_qs;
  reg [TERM_W*LANES-1:0] lane_near;  // neighbour terms without the upper one of the top lane
  wire [TERM_W-1:0] top_near = lane_near[(LANES-1)*TERM_W+:TERM_W];
  reg [TERM_W-1:0] group_q;
  reg [TERM_W-1:0] below;
  reg [TERM_W-1:0] above;
  integer l;

  always @* begin
    group_q = NONE;
    for (l = 0; l < LANES; l = l + 1) begin
      if (l == 0) below = (s4_group != 0) ? {2'b00, below_prev_reg} + {2'b00, par_p1} : NONE;
      else below = {2'b00, cur_prev_reg[(l-1)*LR_W+:LR_W]} + {2'b00, par_p1};
      if (l == LANES - 1) above = NONE;
      else above = {2'b00, cur_prev_reg[(l+1)*LR_W+:LR_W]} + {2'b00, par_p1};
      lane_near[l*TERM_W+:TERM_W] = smaller(smaller({2'b00, cur_prev_reg[l*LR_W+:LR_W]}, below), above);
      lane_q = {3'b000, s4_cost[l*COST_W+:COST_W]} + lane_near[l*TERM_W+:TERM_W];
      if ((l < LANES - 1) || (s4_group == last_group)) group_q = smaller(group_q, lane_q);
      lane_qs[l*TERM_W+:TERM_W] = lane_q;
    end
  end

  wire [TERM_W-1:0] top_q = {3'b000, s4_cost[(LANES-1)*COST_W+:COST_W]} + smaller(smaller(
      {2'b00, cur_prev_reg[(LANES-1)*LR_W+:LR_W]},
      {2'b00, cur_prev_reg[(LANES-2)*LR_W+:LR_W]} + {2'b00, par_p1}),
      {2'b00, above_lane} + {2'b00, par_p1});

  // TRUE MINIMUM
  reg [LR_W-1:0] run_min;  // minimum of the groups updated in this pixel
  reg [LR_W-1:0] prev_min;  // minimum of the previous pixel
  reg [TERM_W-1:0] defer_q;  // Q of the top lane of the group below
  reg [`ASG_PEN_W-1:0] group_p2;  // adaptive P2 of the group below

  wire [LR_W-1:0] group_min = word_min(lr_next);

  // Q minimum of the group from the first compare levels
  reg [TERM_W-1:0] q_group;
  integer n;

  always @* begin
    q_group = q1_reg[TERM_W-1:0];
    for (n = 1; n < Q1_OUT; n = n + 1)
    if (q1_reg[n*TERM_W+:TERM_W] < q_group) q_group = q1_reg[n*TERM_W+:TERM_W];
  end
  wire [LR_W-1:0] pixel_min = ((s4_group == 0) || (group_min < run_min)) ? group_min : run_min;

  always @(posedge clk) begin
    if (update) begin
      run_min  <= pixel_min;
      defer_q  <= top_q;
      group_p2 <= s4_p2_adapt;
      if (s4_group == last_group) prev_min <= pixel_min;
    end
  end

  wire [LR_W-1:0] prev_word_min = (word_min(prev_word_1) < word_min(prev_word_0)) ?
      word_min(prev_word_1) : word_min(prev_word_0);
  wire [TERM_W-1:0] run_rise = smaller(q_run_reg, defer_q) - {2'b00, path_min_reg};
  wire [TERM_W-1:0] run_jump = {3'b000, cost_min_run_reg} + {2'b00, group_p2};
  wire [TERM_W-1:0] run_best = (run_jump < run_rise) ? run_jump : run_rise;
  wire [TERM_W-1:0] group_defer_q = (defer_q < group_q) ? defer_q : group_q;
  wire later_group = valid && (s4_group != 0);

  // REACHABILITY
  always @* begin
    cover (update && !s4_first_col && (s4_group == last_group));
  end

  wire interior = valid && !s4_first_col;

  // CHECKS
  reg [LEFT_CHECKS-1:0] left_ok;
  reg [TERM_W-1:0] lane_rule;
  reg [TERM_W-1:0] lane_rise;
  reg [TERM_W-1:0] lane_jump;
  integer m;

  always @* begin : state_checks
    integer check_index;
    left_ok = {LEFT_CHECKS{1'b1}};
    check_index = 0;

    // the tracked minimum is the true minimum of the previous pixel
    `ASG_HOLDS(left_ok, !interior || (path_min_reg == prev_min))

    // stored words, neighbour terms, Q terms and running minima
    `ASG_HOLDS(left_ok, !valid3 || (s3_prev_reg == (s3_group[0] ? prev_word_1 : prev_word_0)))
    `ASG_HOLDS(left_ok, !valid || (cur_prev_reg == (s4_group[0] ? prev_word_1 : prev_word_0)))
    `ASG_HOLDS(left_ok, !valid || ((s4_top_reg == cur_prev_reg[(LANES-1)*LR_W+:LR_W]) &&
                                   (s4_top_below_reg == cur_prev_reg[(LANES-2)*LR_W+:LR_W])))
    `ASG_HOLDS(left_ok, !valid || ((near_reg == lane_near) && (near_cost_reg == lane_qs)))
    `ASG_HOLDS(left_ok, !valid || ((top_margin_ok_reg == (top_near > {2'b00, par_p1})) &&
                                   (top_margin_reg == top_near - {2'b00, par_p1})))
    `ASG_HOLDS(left_ok, !valid || (q_group == ((s4_group == 0) ? group_q : group_defer_q)))
    `ASG_HOLDS(left_ok, !interior || (s4_group != 0) || (path_min_reg == prev_word_min))
    `ASG_HOLDS(left_ok, !later_group || (s4_p2_adapt == group_p2))
    `ASG_HOLDS(left_ok, !later_group || (run_min == word_min(prev_word_0)))
    `ASG_HOLDS(left_ok, !later_group || !s4_first_col || ({1'b0, run_min} == {2'b00, cost_min_run_reg}))
    `ASG_HOLDS(left_ok, !later_group || s4_first_col ||
               ((q_run_reg >= {2'b00, path_min_reg}) && (defer_q >= {2'b00, path_min_reg})))
    `ASG_HOLDS(left_ok, !later_group || s4_first_col || ({2'b00, run_min} == run_best))
    `ASG_HOLDS(left_ok, !later_group || s4_first_col || (word_min(cur_prev_reg) >= path_min_reg))
    `ASG_HOLDS(left_ok, !later_group || s4_first_col || (below_prev_reg >= path_min_reg))
  end

  reg [LANE_CHECKS-1:0] lane_ok;
  reg [UPDATE_CHECKS-1:0] update_ok;

  always @* begin : lane_checks
    integer check_index;
    lane_ok = {LANE_CHECKS{1'b1}};
    check_index = 0;

    // Lr of every lane from its Q term, C + min(Q - C, M' + P2) - M'
    for (m = 0; m < LANES; m = m + 1) begin
      if ((m == LANES - 1) && (s4_group != last_group)) lane_rule = top_q;
      else lane_rule = lane_qs[m*TERM_W+:TERM_W];
      lane_rise = lane_rule - {2'b00, path_min_reg};
      lane_jump = {3'b000, s4_cost[m*COST_W+:COST_W]} + {2'b00, s4_p2_adapt};
      if (lane_jump < lane_rise) lane_rise = lane_jump;
      `ASG_HOLDS(lane_ok, !update || (s4_first_col ?
          (lr_next[m*LR_W+:LR_W] == {1'b0, s4_cost[m*COST_W+:COST_W]}) :
          ({2'b00, lr_next[m*LR_W+:LR_W]} == lane_rise)))
    end
  end

  // Minimum of the group, min(Q - M', C + P2) taken over the lanes
  reg [GROUP_CHECKS-1:0] group_ok;
  wire [TERM_W-1:0] group_rule = (s4_group == last_group) ? group_q : smaller(group_q, top_q);
  wire [TERM_W-1:0] group_rise = group_rule - {2'b00, path_min_reg};
  wire [TERM_W-1:0] group_jump = {3'b000, cost_min(s4_cost)} + {2'b00, s4_p2_adapt};
  wire [TERM_W-1:0] group_best = (group_jump < group_rise) ? group_jump : group_rise;

  always @* begin : group_checks
    integer check_index;
    group_ok = {GROUP_CHECKS{1'b1}};
    check_index = 0;
    `ASG_HOLDS(group_ok, !update || s4_first_col || ({2'b00, group_min} == group_best))
    `ASG_HOLDS(group_ok, !update || !s4_first_col || ({1'b0, group_min} == {2'b00, cost_min(s4_cost)}))
  end

  always @* begin : update_checks
    integer check_index;
    update_ok = {UPDATE_CHECKS{1'b1}};
    check_index = 0;

    // Lr range, no term below M' and no wrap
    `ASG_HOLDS(update_ok, !update || (over_max == {LANES{1'b0}}))
    `ASG_HOLDS(update_ok, !update || (under_min == {LANES{1'b0}}))
    `ASG_HOLDS(update_ok, !update || (lr_next == lr_wide_low))
  end

`ifdef ASG_FORMAL_LEFT
  asg_sgm_formal_share #(
      .CHECKS(LEFT_CHECKS),
      .FIRST (ENV_CHECKS),
      .LAYER (0)
  ) u_left_share (
      .clk(clk),
      .ok (left_ok)
  );

  asg_sgm_formal_share #(
      .CHECKS(LANE_CHECKS),
      .FIRST (0),
      .LAYER (2)
  ) u_lane_share (
      .clk(clk),
      .ok (lane_ok)
  );

  asg_sgm_formal_share #(
      .CHECKS(UPDATE_CHECKS),
      .FIRST (0),
      .LAYER (1)
  ) u_update_share (
      .clk(clk),
      .ok (update_ok)
  );

  asg_sgm_formal_share #(
      .CHECKS(GROUP_CHECKS),
      .FIRST (0),
      .LAYER (3)
  ) u_group_share (
      .clk(clk),
      .ok (group_ok)
  );
`endif

endmodule

// ROW PATHS
module asg_sgm_rpath_formal #(
    parameter LANES  = 4,
    parameter CNT_W  = 2,
    parameter X_W    = 5,
    parameter Y_W    = 16,
    parameter OFFSET = 0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         clear,
    input wire                         advance,
    input wire [            CNT_W-1:0] last_group,
    input wire                         s2_real,
    input wire [              X_W-1:0] s2_x,
    input wire [              Y_W-1:0] s2_y,
    input wire                         s3_real,
    input wire                         s4_real,
    input wire [            CNT_W-1:0] s4_group,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input wire [       `ASG_PEN_W-1:0] s4_p2_adapt,
    input wire [       `ASG_PEN_W-1:0] par_p1,
    input wire [  `ASG_LR_W*LANES-1:0] cur_prev_reg,
    input wire [        `ASG_LR_W-1:0] below_prev_reg,
    input wire [        `ASG_LR_W-1:0] above_prev_reg,
    input wire                         uses_row_reg,
    input wire [        `ASG_LR_W-1:0] head_min_reg,
    input wire                         head_err_reg,
    input wire [  `ASG_LR_W*LANES-1:0] lr_next
);

  localparam LR_W = `ASG_LR_W;

  // Only the neighbour terms of the stage 3 words go on to stage 4, so the
  // harness keeps its own copy of the words.
  reg [LR_W*LANES-1:0] s4_prev;
  reg [LR_W-1:0] s4_below;
  reg [LR_W-1:0] s4_above;

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_prev  <= cur_prev_reg;
      s4_below <= below_prev_reg;
      s4_above <= above_prev_reg;
    end
  end

  wire [LANES-1:0] under_min;
  wire [LANES-1:0] over_max;
  wire [LR_W*LANES-1:0] lr_wide_low;

  asg_sgm_formal_lr #(
      .LANES(LANES)
  ) u_spec (
      .prev_lr    (s4_prev),
      .prev_below (s4_below),
      .prev_above (s4_above),
      .has_below  (s4_group != 0),
      .has_above  (s4_group != last_group),
      .cost       (s4_cost),
      .prev_min   (head_min_reg),
      .p1         (par_p1),
      .p2_adapt   (s4_p2_adapt),
      .restart    (!uses_row_reg || head_err_reg),
      .under_min  (under_min),
      .over_max   (over_max),
      .lr_wide_low(lr_wide_low)
  );

  wire moving = rst_n && !clear && advance && s4_real;

  // REACHABILITY: an update from the row above
  always @* begin
    cover (moving && uses_row_reg);
  end

`ifdef ASG_FORMAL_ROWS
  wire update = moving;
`else
  wire update = 1'b0;
`endif

  // Lr RANGE
  always @* begin
    if (update) begin
      assert (over_max == {LANES{1'b0}});
      assert (under_min == {LANES{1'b0}});
      assert (lr_next == lr_wide_low);
    end
  end

  // TRUE MINIMUM OF THE PREVIOUS ROW
  reg     [ X_W-1:0] s3_x;
  reg                s3_odd_row;
  reg     [ X_W-1:0] s4_x;
  reg                s4_odd_row;
  reg     [LR_W-1:0] run_min;
  reg     [LR_W-1:0] row_min    [0:(2<<X_W)-1];
  reg     [LR_W-1:0] group_min;
  integer            l;

  always @* begin
    group_min = lr_next[LR_W-1:0];
    for (l = 1; l < LANES; l = l + 1)
    if (lr_next[l*LR_W+:LR_W] < group_min) group_min = lr_next[l*LR_W+:LR_W];
  end

  wire [LR_W-1:0] pixel_min = ((s4_group == 0) || (group_min < run_min)) ? group_min : run_min;
  wire [ X_W-1:0] prev_x = s4_x + OFFSET;

  always @(posedge clk) begin
    if (advance && s2_real) begin
      s3_x       <= s2_x;
      s3_odd_row <= s2_y[0];
    end
    if (advance && s3_real) begin
      s4_x       <= s3_x;
      s4_odd_row <= s3_odd_row;
    end
    if (update) begin
      run_min <= pixel_min;
      if (s4_group == last_group) row_min[{s4_odd_row, s4_x}] <= pixel_min;
    end
  end

  always @* begin
    if (update && uses_row_reg) begin
      assert (!head_err_reg);
      assert (head_min_reg == row_min[{!s4_odd_row, prev_x}]);
    end
  end

endmodule

bind asg_sgm asg_sgm_formal_env #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .LANES    (LANES),
    .CNT_W    (CNT_W),
    .X_W      (X_W)
) u_formal_env (.*);

bind asg_sgm_hpath asg_sgm_hpath_formal #(
    .LANES (LANES),
    .CNT_W (CNT_W),
    .Q1_OUT(Q1_OUT)
) u_formal (
    .*,
    .prev_word_0(prev_word_reg[0]),
    .prev_word_1(prev_word_reg[1])
);

bind asg_sgm_rpath asg_sgm_rpath_formal #(
    .LANES (LANES),
    .CNT_W (CNT_W),
    .X_W   (X_W),
    .Y_W   (Y_W),
    .OFFSET(OFFSET)
) u_formal (.*);
