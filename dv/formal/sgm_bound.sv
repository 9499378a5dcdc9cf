// Proof harness of asg_sgm: Lr range without wrap and the tracked path minima.
`include "asg_defs.vh"

// ENVIRONMENT
module asg_sgm_formal_env #(
    parameter MAX_WIDTH = 16,
    parameter MAX_DISP  = 8,
    parameter LANES     = 4,
    parameter CNT_W     = 2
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
    input wire [            CNT_W-1:0] slot_reg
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
module asg_sgm_hpath_formal #(
    parameter LANES = 4,
    parameter CNT_W = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         clear,
    input wire                         advance,
    input wire [            CNT_W-1:0] last_group,
    input wire                         s4_real,
    input wire [            CNT_W-1:0] s4_group,
    input wire                         s4_first_col,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input wire [       `ASG_PEN_W-1:0] s4_p2_adapt,
    input wire [       `ASG_PEN_W-1:0] par_p1,
    input wire [  `ASG_LR_W*LANES-1:0] cur_prev_reg,
    input wire [        `ASG_LR_W-1:0] below_prev_reg,
    input wire [        `ASG_LR_W-1:0] above_lane,
    input wire [        `ASG_LR_W-1:0] path_min_reg,
    input wire [  `ASG_LR_W*LANES-1:0] lr_next
);

  localparam LR_W = `ASG_LR_W;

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

  wire update = rst_n && !clear && advance && s4_real;

  // Lr RANGE
  always @* begin
    if (update) begin
      assert (over_max == {LANES{1'b0}});
      assert (under_min == {LANES{1'b0}});
      assert (lr_next == lr_wide_low);
    end
  end

  // TRUE MINIMUM
  reg     [LR_W-1:0] run_min;
  reg     [LR_W-1:0] expect_min;
  reg                check_pending;
  reg     [LR_W-1:0] group_min;
  integer            l;

  always @* begin
    group_min = lr_next[LR_W-1:0];
    for (l = 1; l < LANES; l = l + 1)
    if (lr_next[l*LR_W+:LR_W] < group_min) group_min = lr_next[l*LR_W+:LR_W];
  end

  wire [LR_W-1:0] pixel_min = ((s4_group == 0) || (group_min < run_min)) ? group_min : run_min;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      check_pending <= 1'b0;
    end else begin
      check_pending <= update && (s4_group == last_group);
      if (update) begin
        run_min <= pixel_min;
        if (s4_group == last_group) expect_min <= pixel_min;
      end
    end
  end

  always @* begin
    if (rst_n && !clear && check_pending) assert (path_min_reg == expect_min);
  end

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
    input wire                         s3_real,
    input wire [              X_W-1:0] s3_x,
    input wire [              Y_W-1:0] s3_y,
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

  wire [LANES-1:0] under_min;
  wire [LANES-1:0] over_max;
  wire [LR_W*LANES-1:0] lr_wide_low;

  asg_sgm_formal_lr #(
      .LANES(LANES)
  ) u_spec (
      .prev_lr    (cur_prev_reg),
      .prev_below (below_prev_reg),
      .prev_above (above_prev_reg),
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

  wire update = rst_n && !clear && advance && s4_real;

  // Lr RANGE
  always @* begin
    if (update) begin
      assert (over_max == {LANES{1'b0}});
      assert (under_min == {LANES{1'b0}});
      assert (lr_next == lr_wide_low);
    end
  end

  // TRUE MINIMUM OF THE PREVIOUS ROW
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
    if (advance && s3_real) begin
      s4_x       <= s3_x;
      s4_odd_row <= s3_y[0];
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
    .CNT_W    (CNT_W)
) u_formal_env (.*);

bind asg_sgm_hpath asg_sgm_hpath_formal #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_formal (.*);

bind asg_sgm_rpath asg_sgm_rpath_formal #(
    .LANES (LANES),
    .CNT_W (CNT_W),
    .X_W   (X_W),
    .Y_W   (Y_W),
    .OFFSET(OFFSET)
) u_formal (.*);
