// Four-path semi-global matching over one group of lanes per cycle.
`include "asg_defs.vh"

module asg_sgm #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         job_start,
    input  wire                         job_clear,
    // Widths above MAX_WIDTH are refused at submission.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `ASG_WIDTH_W-1:0] par_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `ASG_HEIGHT_W-1:0] par_height,
    input  wire [     `ASG_NDISP_W-1:0] par_ndisp,
    input  wire [       `ASG_PEN_W-1:0] par_p1,
    input  wire [       `ASG_PEN_W-1:0] par_p2,
    input  wire [     `ASG_SHIFT_W-1:0] par_shift,
    // costs
    input  wire                         s_cost_valid,
    output wire                         s_cost_ready,
    input  wire [`ASG_COST_W*LANES-1:0] s_cost_data,
    input  wire [     `ASG_GRADS_W-1:0] s_cost_grads,
    input  wire                         s_cost_flag,
    // The unit counts its own slots, and the bound checker holds the markers to them.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         s_cost_first,
    input  wire                         s_cost_last,
    input  wire                         s_cost_eol,
    input  wire                         s_cost_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    // path sums
    output wire                         m_sum_valid,
    input  wire                         m_sum_ready,
    output wire [ `ASG_SUM_W*LANES-1:0] m_sum_data,
    output wire                         m_sum_flag,
    output wire                         m_sum_first,
    output wire                         m_sum_last,
    output wire                         m_sum_eol,
    output wire                         m_sum_eof,
    // path-row RAM reads with a SECDED outcome this cycle
    output wire [   `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [   `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam MAX_G = MAX_DISP / LANES;
  localparam MAX_SLOTS = (MAX_G < 2) ? 2 : MAX_G;  // slots per pixel
  localparam CNT_W = $clog2(MAX_SLOTS + 1);
  localparam LANE_SHIFT = $clog2(LANES);
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam Y_W = `ASG_HEIGHT_W;
  localparam COST_W = `ASG_COST_W;
  localparam LR_W = `ASG_LR_W;
  localparam SUM_W = `ASG_SUM_W;
  localparam GRAD_W = `ASG_GRAD_W;
  localparam CMIN1_OUT = LANES / 4;
  localparam CMIN2_LEVELS = LANE_SHIFT - 2;
  localparam VERT_DEPTH = (4 * MAX_SLOTS > 12) ? 4 * MAX_SLOTS : 12;
  localparam DIAG_DEPTH = (3 * MAX_SLOTS > 16) ? 3 * MAX_SLOTS : 16;
  localparam [CNT_W:0] NEAR_GROUPS = 4;  // fewest groups for diagonals two pixels ahead
  localparam [CNT_W:0] VERT_NEAR_GROUPS = 3;  // fewest groups for the vertical path three pixels ahead

  // JOB CONSTANTS
  reg                     active_reg;
  reg  [       CNT_W-1:0] group_count_reg;
  reg  [       CNT_W-1:0] slot_last_reg;  // last slot of a pixel, 1 at one group
  reg  [         X_W-1:0] width_reg;
  reg  [         X_W-1:0] row_slots_reg;
  reg  [         Y_W-1:0] height_reg;
  reg  [         X_W-1:0] col_last_reg;  // row_slots - 1
  reg  [         Y_W-1:0] row_last_reg;  // height - 1
  reg  [             2:0] vert_ahead_reg;
  reg  [             2:0] diag_ahead_reg;
  reg  [  `ASG_PEN_W-1:0] p1_reg;
  reg  [  `ASG_PEN_W-1:0] p2_reg;
  reg  [`ASG_SHIFT_W-1:0] shift_reg;

  // D is a multiple of LANES and at most MAX_DISP, so the low and high bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ASG_NDISP_W-1:0] ndisp_groups = par_ndisp >> LANE_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       CNT_W-1:0] start_groups = ndisp_groups[CNT_W-1:0];
  wire [         X_W-1:0] start_width = par_width[X_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      active_reg      <= 1'b0;
      group_count_reg <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      slot_last_reg   <= {{(CNT_W - 1) {1'b0}}, 1'b1};
      width_reg       <= {X_W{1'b0}};
      row_slots_reg   <= {X_W{1'b0}};
      height_reg      <= {Y_W{1'b0}};
      col_last_reg    <= {X_W{1'b0}};
      row_last_reg    <= {Y_W{1'b0}};
      vert_ahead_reg  <= 3'd5;
      diag_ahead_reg  <= 3'd4;
      p1_reg          <= {`ASG_PEN_W{1'b0}};
      p2_reg          <= {`ASG_PEN_W{1'b0}};
      shift_reg       <= {`ASG_SHIFT_W{1'b0}};
    end else if (job_start) begin
      p1_reg          <= par_p1;
      p2_reg          <= par_p2;
      shift_reg       <= par_shift;
      active_reg      <= 1'b1;
      group_count_reg <= start_groups;
      slot_last_reg   <= (start_groups < 2) ? {{(CNT_W - 1) {1'b0}}, 1'b1} : start_groups - 1'b1;
      width_reg       <= start_width;
      row_slots_reg   <= start_width + {{(X_W - 1) {1'b0}}, start_width[0]};
      height_reg      <= par_height;
      col_last_reg    <= start_width + {{(X_W - 1) {1'b0}}, start_width[0]} - 1'b1;
      row_last_reg    <= par_height - 1'b1;
      // A path reads k pixels ahead only where the words of a pixel return
      // before stage 2 selects them and its last word before the update of
      // group 0. The step keeps the read in the bank not being written.
      vert_ahead_reg  <= ({1'b0, start_groups} >= VERT_NEAR_GROUPS) ? 3'd3 : 3'd5;
      diag_ahead_reg  <= ({1'b0, start_groups} >= NEAR_GROUPS) ? 3'd2 : 3'd4;
    end
  end

  // SLOT SEQUENCE: GROUPS, A BUBBLE AT ONE GROUP, AN EMPTY PIXEL AFTER AN ODD ROW
  reg  [  X_W-1:0] x_reg;
  reg  [  Y_W-1:0] y_reg;
  reg  [  X_W-1:0] x_next_reg;  // x + 1, a cycle after x moves
  reg  [  Y_W-1:0] y_next_reg;  // y + 1, a cycle after y moves
  reg  [CNT_W-1:0] slot_reg;
  reg              done_reg;
  reg              out_valid_reg;

  wire             slot_open = active_reg && !done_reg;
  wire             slot_real = slot_open && (x_reg != width_reg) && (slot_reg < group_count_reg);
  wire             out_free = !out_valid_reg || m_sum_ready;
  wire             advance = active_reg && out_free && (!slot_real || s_cost_valid);

  assign s_cost_ready = slot_real && out_free;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      x_reg    <= {X_W{1'b0}};
      y_reg    <= {Y_W{1'b0}};
      slot_reg <= {CNT_W{1'b0}};
      done_reg <= 1'b0;
    end else if (advance && slot_open) begin
      if (slot_reg == slot_last_reg) begin
        slot_reg <= {CNT_W{1'b0}};
        if (x_reg == col_last_reg) begin
          x_reg <= {X_W{1'b0}};
          if (y_reg == row_last_reg) begin
            done_reg <= 1'b1;
          end else begin
            y_reg <= y_next_reg;
          end
        end else begin
          x_reg <= x_next_reg;
        end
      end else begin
        slot_reg <= slot_reg + 1'b1;
      end
    end
  end

  // The column and row counts are incremented apart from the slot logic, so
  // that the carry chains do not follow advance. A pixel takes at least two
  // slots, so each sum is ready by the next step of its count.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      x_next_reg <= {{(X_W - 1) {1'b0}}, 1'b1};
      y_next_reg <= {{(Y_W - 1) {1'b0}}, 1'b1};
    end else begin
      x_next_reg <= x_reg + 1'b1;
      y_next_reg <= y_reg + 1'b1;
    end
  end

  // STAGE 1: INPUT
  reg                    s1_slot_reg;
  reg                    s1_real_reg;
  reg [         X_W-1:0] s1_x_reg;
  reg [         Y_W-1:0] s1_y_reg;
  reg [       CNT_W-1:0] s1_group_reg;
  reg                    s1_flag_reg;
  reg [COST_W*LANES-1:0] s1_cost_reg;
  reg [`ASG_GRADS_W-1:0] s1_grads_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_slot_reg <= 1'b0;
      s1_real_reg <= 1'b0;
    end else if (advance) begin
      s1_slot_reg <= slot_open;
      s1_real_reg <= slot_real;
    end
  end

  always @(posedge clk) begin
    if (advance && slot_open) begin
      s1_x_reg     <= x_reg;
      s1_y_reg     <= y_reg;
      s1_group_reg <= slot_reg;
    end
    if (advance && slot_real) begin
      s1_flag_reg  <= s_cost_flag;
      s1_cost_reg  <= s_cost_data;
      s1_grads_reg <= s_cost_grads;
    end
  end

  // STAGE 2
  reg                         s2_slot_reg;
  reg                         s2_real_reg;
  reg  [             X_W-1:0] s2_x_reg;
  reg  [             Y_W-1:0] s2_y_reg;
  reg  [           CNT_W-1:0] s2_group_reg;
  reg                         s2_flag_reg;
  reg  [    COST_W*LANES-1:0] s2_cost_reg;
  reg  [COST_W*CMIN1_OUT-1:0] s2_cost_min_reg;

  wire [COST_W*CMIN1_OUT-1:0] s1_cost_min;

  asg_sgm_min #(
      .N     (LANES),
      .W     (COST_W),
      .LEVELS(2),
      .N_OUT (CMIN1_OUT)
  ) u_cost_min1 (
      .in_values (s1_cost_reg),
      .out_values(s1_cost_min)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s2_slot_reg <= 1'b0;
      s2_real_reg <= 1'b0;
    end else if (advance) begin
      s2_slot_reg <= s1_slot_reg;
      s2_real_reg <= s1_real_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s1_slot_reg) begin
      s2_x_reg     <= s1_x_reg;
      s2_y_reg     <= s1_y_reg;
      s2_group_reg <= s1_group_reg;
    end
    if (advance && s1_real_reg) begin
      s2_flag_reg     <= s1_flag_reg;
      s2_cost_reg     <= s1_cost_reg;
      s2_cost_min_reg <= s1_cost_min;
    end
  end

  // STAGE 3
  reg                     s3_slot_reg;
  reg                     s3_real_reg;
  reg  [         X_W-1:0] s3_x_reg;
  reg  [         Y_W-1:0] s3_y_reg;
  reg  [       CNT_W-1:0] s3_group_reg;
  reg                     s3_flag_reg;
  reg  [COST_W*LANES-1:0] s3_cost_reg;
  reg  [      COST_W-1:0] s3_cost_min_reg;

  wire [      COST_W-1:0] s2_cost_min_all;

  asg_sgm_min #(
      .N     (CMIN1_OUT),
      .W     (COST_W),
      .LEVELS(CMIN2_LEVELS),
      .N_OUT (1)
  ) u_cost_min2 (
      .in_values (s2_cost_min_reg),
      .out_values(s2_cost_min_all)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s3_slot_reg <= 1'b0;
      s3_real_reg <= 1'b0;
    end else if (advance) begin
      s3_slot_reg <= s2_slot_reg;
      s3_real_reg <= s2_real_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s2_slot_reg) begin
      s3_x_reg     <= s2_x_reg;
      s3_y_reg     <= s2_y_reg;
      s3_group_reg <= s2_group_reg;
    end
    if (advance && s2_real_reg) begin
      s3_flag_reg     <= s2_flag_reg;
      s3_cost_reg     <= s2_cost_reg;
      s3_cost_min_reg <= s2_cost_min_all;
    end
  end

  // STAGE 4
  reg                    s4_slot_reg;
  reg                    s4_real_reg;
  reg [         X_W-1:0] s4_x_reg;
  reg [         Y_W-1:0] s4_y_reg;
  reg [       CNT_W-1:0] s4_group_reg;
  reg                    s4_flag_reg;
  reg [COST_W*LANES-1:0] s4_cost_reg;
  reg [      COST_W-1:0] s4_cost_min_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s4_slot_reg <= 1'b0;
      s4_real_reg <= 1'b0;
    end else if (advance) begin
      s4_slot_reg <= s3_slot_reg;
      s4_real_reg <= s3_real_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s3_slot_reg) begin
      s4_x_reg     <= s3_x_reg;
      s4_y_reg     <= s3_y_reg;
      s4_group_reg <= s3_group_reg;
    end
    if (advance && s3_real_reg) begin
      s4_flag_reg     <= s3_flag_reg;
      s4_cost_reg     <= s3_cost_reg;
      s4_cost_min_reg <= s3_cost_min_reg;
    end
  end

  // ADAPTIVE P2, STAGES 1 TO 4
  wire [`ASG_PEN_W-1:0] p2_left;
  wire [`ASG_PEN_W-1:0] p2_up;
  wire [`ASG_PEN_W-1:0] p2_upleft;
  wire [`ASG_PEN_W-1:0] p2_upright;

  asg_sgm_p2 u_p2_left (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_table  (advance && s1_real_reg),
      .load_product(advance && s2_real_reg),
      .load_result (advance && s3_real_reg),
      .par_p1      (p1_reg),
      .par_p2      (p2_reg),
      .par_shift   (shift_reg),
      .grad        (s1_grads_reg[`ASG_GRAD_LEFT*GRAD_W+:GRAD_W]),
      .p2_adapt    (p2_left)
  );

  asg_sgm_p2 u_p2_up (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_table  (advance && s1_real_reg),
      .load_product(advance && s2_real_reg),
      .load_result (advance && s3_real_reg),
      .par_p1      (p1_reg),
      .par_p2      (p2_reg),
      .par_shift   (shift_reg),
      .grad        (s1_grads_reg[`ASG_GRAD_UP*GRAD_W+:GRAD_W]),
      .p2_adapt    (p2_up)
  );

  asg_sgm_p2 u_p2_upleft (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_table  (advance && s1_real_reg),
      .load_product(advance && s2_real_reg),
      .load_result (advance && s3_real_reg),
      .par_p1      (p1_reg),
      .par_p2      (p2_reg),
      .par_shift   (shift_reg),
      .grad        (s1_grads_reg[`ASG_GRAD_UPLEFT*GRAD_W+:GRAD_W]),
      .p2_adapt    (p2_upleft)
  );

  asg_sgm_p2 u_p2_upright (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_table  (advance && s1_real_reg),
      .load_product(advance && s2_real_reg),
      .load_result (advance && s3_real_reg),
      .par_p1      (p1_reg),
      .par_p2      (p2_reg),
      .par_shift   (shift_reg),
      .grad        (s1_grads_reg[`ASG_GRAD_UPRIGHT*GRAD_W+:GRAD_W]),
      .p2_adapt    (p2_upright)
  );

  // PATHS, STAGES 3 TO 5
  wire [LR_W*LANES-1:0] lr_left;
  wire [LR_W*LANES-1:0] lr_up;
  wire [LR_W*LANES-1:0] lr_upleft;
  wire [LR_W*LANES-1:0] lr_upright;
  wire                  error_up;
  wire                  error_upleft;
  wire                  error_upright;
  wire [           2:0] corr_path;
  wire [           2:0] uncorr_path;

  reg                   s5_real_reg;
  reg  [       X_W-1:0] s5_x_reg;
  reg  [       Y_W-1:0] s5_y_reg;
  reg  [     CNT_W-1:0] s5_group_reg;
  reg                   s5_flag_reg;

  asg_sgm_hpath #(
      .LANES(LANES),
      .MAX_G(MAX_G),
      .CNT_W(CNT_W)
  ) u_left (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_clear),
      .advance     (advance),
      .group_count (group_count_reg),
      .par_p1      (p1_reg),
      .s2_real     (s2_real_reg),
      .s2_group    (s2_group_reg),
      .s3_real     (s3_real_reg),
      .s3_group    (s3_group_reg),
      .s3_cost     (s3_cost_reg),
      .s4_real     (s4_real_reg),
      .s4_group    (s4_group_reg),
      .s4_first_col(s4_x_reg == 0),
      .s4_cost     (s4_cost_reg),
      .s4_cost_min (s4_cost_min_reg),
      .s4_p2_adapt (p2_left),
      .lr          (lr_left)
  );

  asg_sgm_rpath #(
      .MAX_WIDTH(MAX_WIDTH),
      .LANES    (LANES),
      .MAX_G    (MAX_G),
      .CNT_W    (CNT_W),
      .X_W      (X_W),
      .Y_W      (Y_W),
      .OFFSET   (0),
      .DEPTH    (VERT_DEPTH)
  ) u_up (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .advance    (advance),
      .group_count(group_count_reg),
      .width      (width_reg),
      .height     (height_reg),
      .row_slots  (row_slots_reg),
      .ahead      (vert_ahead_reg),
      .par_p1     (p1_reg),
      .s2_real    (s2_real_reg),
      .s2_x       (s2_x_reg),
      .s2_y       (s2_y_reg),
      .s2_group   (s2_group_reg),
      .s3_slot    (s3_slot_reg),
      .s3_real    (s3_real_reg),
      .s3_x       (s3_x_reg),
      .s3_y       (s3_y_reg),
      .s3_group   (s3_group_reg),
      .s3_cost    (s3_cost_reg),
      .s4_slot    (s4_slot_reg),
      .s4_real    (s4_real_reg),
      .s4_x       (s4_x_reg),
      .s4_y       (s4_y_reg),
      .s4_group   (s4_group_reg),
      .s4_cost    (s4_cost_reg),
      .s4_p2_adapt(p2_up),
      .s4_error   (error_up),
      .s5_group   (s5_group_reg),
      .lr         (lr_up),
      .ecc_corr   (corr_path[0]),
      .ecc_uncorr (uncorr_path[0])
  );

  asg_sgm_rpath #(
      .MAX_WIDTH(MAX_WIDTH),
      .LANES    (LANES),
      .MAX_G    (MAX_G),
      .CNT_W    (CNT_W),
      .X_W      (X_W),
      .Y_W      (Y_W),
      .OFFSET   (-1),
      .DEPTH    (DIAG_DEPTH)
  ) u_upleft (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .advance    (advance),
      .group_count(group_count_reg),
      .width      (width_reg),
      .height     (height_reg),
      .row_slots  (row_slots_reg),
      .ahead      (diag_ahead_reg),
      .par_p1     (p1_reg),
      .s2_real    (s2_real_reg),
      .s2_x       (s2_x_reg),
      .s2_y       (s2_y_reg),
      .s2_group   (s2_group_reg),
      .s3_slot    (s3_slot_reg),
      .s3_real    (s3_real_reg),
      .s3_x       (s3_x_reg),
      .s3_y       (s3_y_reg),
      .s3_group   (s3_group_reg),
      .s3_cost    (s3_cost_reg),
      .s4_slot    (s4_slot_reg),
      .s4_real    (s4_real_reg),
      .s4_x       (s4_x_reg),
      .s4_y       (s4_y_reg),
      .s4_group   (s4_group_reg),
      .s4_cost    (s4_cost_reg),
      .s4_p2_adapt(p2_upleft),
      .s4_error   (error_upleft),
      .s5_group   (s5_group_reg),
      .lr         (lr_upleft),
      .ecc_corr   (corr_path[1]),
      .ecc_uncorr (uncorr_path[1])
  );

  asg_sgm_rpath #(
      .MAX_WIDTH(MAX_WIDTH),
      .LANES    (LANES),
      .MAX_G    (MAX_G),
      .CNT_W    (CNT_W),
      .X_W      (X_W),
      .Y_W      (Y_W),
      .OFFSET   (1),
      .DEPTH    (DIAG_DEPTH)
  ) u_upright (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .advance    (advance),
      .group_count(group_count_reg),
      .width      (width_reg),
      .height     (height_reg),
      .row_slots  (row_slots_reg),
      .ahead      (diag_ahead_reg),
      .par_p1     (p1_reg),
      .s2_real    (s2_real_reg),
      .s2_x       (s2_x_reg),
      .s2_y       (s2_y_reg),
      .s2_group   (s2_group_reg),
      .s3_slot    (s3_slot_reg),
      .s3_real    (s3_real_reg),
      .s3_x       (s3_x_reg),
      .s3_y       (s3_y_reg),
      .s3_group   (s3_group_reg),
      .s3_cost    (s3_cost_reg),
      .s4_slot    (s4_slot_reg),
      .s4_real    (s4_real_reg),
      .s4_x       (s4_x_reg),
      .s4_y       (s4_y_reg),
      .s4_group   (s4_group_reg),
      .s4_cost    (s4_cost_reg),
      .s4_p2_adapt(p2_upright),
      .s4_error   (error_upright),
      .s5_group   (s5_group_reg),
      .lr         (lr_upright),
      .ecc_corr   (corr_path[2]),
      .ecc_uncorr (uncorr_path[2])
  );

  wire [1:0] corr_count = {1'b0, corr_path[0]} + {1'b0, corr_path[1]} + {1'b0, corr_path[2]};
  wire [1:0] uncorr_count = {1'b0, uncorr_path[0]} + {1'b0, uncorr_path[1]} + {1'b0, uncorr_path[2]};

  // The outcome leaves the decoders late in the cycle, so the counts are
  // registered and reach the event counters one cycle after the read.
  reg  [1:0] corr_count_reg;
  reg  [1:0] uncorr_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg   <= 2'd0;
      uncorr_count_reg <= 2'd0;
    end else begin
      corr_count_reg   <= corr_count;
      uncorr_count_reg <= uncorr_count;
    end
  end

  assign ecc_corr_cnt   = {{(`ASG_ECC_CNT_W - 2) {1'b0}}, corr_count_reg};
  assign ecc_uncorr_cnt = {{(`ASG_ECC_CNT_W - 2) {1'b0}}, uncorr_count_reg};

  // STAGE 5
  wire s4_error = error_up || error_upleft || error_upright;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s5_real_reg <= 1'b0;
    end else if (advance) begin
      s5_real_reg <= s4_real_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s4_slot_reg) begin
      s5_x_reg     <= s4_x_reg;
      s5_y_reg     <= s4_y_reg;
      s5_group_reg <= s4_group_reg;
    end
    if (advance && s4_real_reg) begin
      s5_flag_reg <= s4_flag_reg || s4_error;
    end
  end

  // PATH SUMS
  reg [SUM_W*LANES-1:0] sum_next;

  always @* begin : path_sums
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      sum_next[l*SUM_W+:SUM_W] = {2'b00, lr_left[l*LR_W+:LR_W]} + {2'b00, lr_up[l*LR_W+:LR_W]}
          + {2'b00, lr_upleft[l*LR_W+:LR_W]} + {2'b00, lr_upright[l*LR_W+:LR_W]};
    end
  end

  reg  [SUM_W*LANES-1:0] sum_data_reg;
  reg                    sum_flag_reg;
  reg                    sum_first_reg;
  reg                    sum_last_reg;
  reg                    sum_eol_reg;
  reg                    sum_eof_reg;

  wire                   s5_last = (s5_group_reg == group_count_reg - 1'b1);
  wire                   s5_eol = s5_last && (s5_x_reg == width_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      out_valid_reg <= 1'b0;
    end else if (advance) begin
      out_valid_reg <= s5_real_reg;
    end else if (m_sum_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance && s5_real_reg) begin
      sum_data_reg  <= sum_next;
      sum_flag_reg  <= s5_flag_reg;
      sum_first_reg <= (s5_group_reg == 0);
      sum_last_reg  <= s5_last;
      sum_eol_reg   <= s5_eol;
      sum_eof_reg   <= s5_eol && (s5_y_reg == row_last_reg);
    end
  end

  assign m_sum_valid = out_valid_reg;
  assign m_sum_data  = sum_data_reg;
  assign m_sum_flag  = sum_flag_reg;
  assign m_sum_first = sum_first_reg;
  assign m_sum_last  = sum_last_reg;
  assign m_sum_eol   = sum_eol_reg;
  assign m_sum_eof   = sum_eof_reg;

endmodule
