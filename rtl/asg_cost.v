// Matching-cost unit: census Hamming costs of LANES disparities per cycle.
`include "asg_defs.vh"

module asg_cost #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16
) (
    input wire clk,
    input wire rst_n,
    input wire job_start,
    input wire job_clear,

    input wire [ `ASG_WIDTH_W-1:0] par_width,
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    input wire [ `ASG_NDISP_W-1:0] par_ndisp,
    input wire [   `ASG_WIN_W-1:0] par_window,

    input  wire                     s_dl_valid,
    output wire                     s_dl_ready,
    input  wire [`ASG_CENSUS_W-1:0] s_dl_data,
    input  wire [ `ASG_GRADS_W-1:0] s_dl_grads,
    input  wire                     s_dl_poison,
    input  wire                     s_dl_eol,
    input  wire                     s_dl_eof,

    input  wire                     s_dr_valid,
    output wire                     s_dr_ready,
    input  wire [`ASG_CENSUS_W-1:0] s_dr_data,
    input  wire                     s_dr_poison,
    input  wire                     s_dr_eol,
    input  wire                     s_dr_eof,

    output wire                         m_cost_valid,
    input  wire                         m_cost_ready,
    output wire [LANES*`ASG_COST_W-1:0] m_cost_data,
    output wire [     `ASG_GRADS_W-1:0] m_cost_grads,
    output wire                         m_cost_flag,
    output wire                         m_cost_first,
    output wire                         m_cost_last,
    output wire                         m_cost_eol,
    output wire                         m_cost_eof,

    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam DESC_W = `ASG_CENSUS_W;
  localparam GRADS_W = `ASG_GRADS_W;
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam Y_W = `ASG_HEIGHT_W;
  localparam MAX_G = MAX_DISP / LANES;
  localparam G_W = (MAX_G > 1) ? $clog2(MAX_G) : 1;
  localparam LANES_LOG2 = $clog2(LANES);
  localparam ROWS = 5;
  localparam HAM_W = 6;
  localparam VSUM_W = 9;
  localparam SLOT_W = 10 * DESC_W + GRADS_W + 6 + 3 * X_W + G_W + 17;

  // The descriptor markers are checked by the bound assertions only, because
  // the unit counts columns and rows from the job size.
  wire unused_markers = s_dl_eol ^ s_dl_eof ^ s_dr_eol ^ s_dr_eof;

  // JOB CONSTANTS
  reg [X_W-1:0] width_m1_reg;
  reg [Y_W-1:0] height_m1_reg;
  reg [G_W-1:0] groups_m1_reg;
  reg [1:0] radius_reg;
  reg [1:0] shift_reg;
  reg [VSUM_W-1:0] outside_sum_reg;  // 62 per window row where x < d

  wire [`ASG_NDISP_W-1:0] groups = par_ndisp >> LANES_LOG2;

  // widths beyond MAX_WIDTH and disparities beyond MAX_DISP are refused at SUBMIT
  wire unused_par = ^{par_width[`ASG_WIDTH_W-1:X_W], par_window[0], groups[`ASG_NDISP_W-1:G_W]};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      width_m1_reg    <= {X_W{1'b0}};
      height_m1_reg   <= {Y_W{1'b0}};
      groups_m1_reg   <= {G_W{1'b0}};
      radius_reg      <= 2'd0;
      shift_reg       <= 2'd0;
      outside_sum_reg <= {VSUM_W{1'b0}};
    end else if (job_start) begin
      width_m1_reg  <= par_width[X_W-1:0] - 1'b1;
      height_m1_reg <= par_height - 1'b1;
      groups_m1_reg <= groups[G_W-1:0] - 1'b1;
      radius_reg    <= par_window[2:1];
      case (par_window[2:1])
        2'd0: begin
          shift_reg       <= 2'd0;
          outside_sum_reg <= 9'd62;
        end
        2'd1: begin
          shift_reg       <= 2'd2;
          outside_sum_reg <= 9'd186;
        end
        default: begin
          shift_reg       <= 2'd3;
          outside_sum_reg <= 9'd310;
        end
      endcase
    end
  end

  // LINE BUFFERS AND SLOTS
  wire              slot_valid;
  wire              slot_pop;
  wire [SLOT_W-1:0] slot_data;

  asg_cost_lines #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES),
      .X_W      (X_W),
      .Y_W      (Y_W),
      .G_W      (G_W),
      .SLOT_W   (SLOT_W)
  ) u_lines (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .width_m1      (width_m1_reg),
      .height_m1     (height_m1_reg),
      .groups_m1     (groups_m1_reg),
      .radius        (radius_reg),
      .s_dl_valid    (s_dl_valid),
      .s_dl_ready    (s_dl_ready),
      .s_dl_data     (s_dl_data),
      .s_dl_grads    (s_dl_grads),
      .s_dl_poison   (s_dl_poison),
      .s_dr_valid    (s_dr_valid),
      .s_dr_ready    (s_dr_ready),
      .s_dr_data     (s_dr_data),
      .s_dr_poison   (s_dr_poison),
      .m_slot_valid  (slot_valid),
      .m_slot_pop    (slot_pop),
      .m_slot_data   (slot_data),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // slot fields
  wire [ROWS*DESC_W-1:0] slot_left;
  wire [ROWS*DESC_W-1:0] slot_right;
  wire [    GRADS_W-1:0] slot_grads;
  wire                   slot_left_poison;
  wire                   slot_right_poison;
  wire                   slot_emit;
  wire                   slot_eol;
  wire                   slot_eof;
  wire                   slot_compute;
  wire [        X_W-1:0] slot_x;
  wire [        X_W-1:0] slot_col;
  wire [        X_W-1:0] slot_flag_lo;
  wire [        G_W-1:0] slot_krow;
  wire [           14:0] slot_taps;
  wire [            1:0] slot_hi_idx;

  assign {slot_left, slot_right, slot_grads, slot_left_poison, slot_right_poison,
          slot_emit, slot_eol, slot_eof, slot_compute, slot_x, slot_col, slot_flag_lo,
          slot_krow, slot_taps, slot_hi_idx} = slot_data;

  // GROUP ISSUE STAGE
  // Every stage after the slot FIFO advances together on adv, so a stall of
  // the cost stream freezes the whole group pipeline.
  wire                   adv = !m_cost_valid || m_cost_ready;

  reg                    g0_valid_reg;
  reg  [        G_W-1:0] g0_group_reg;
  reg  [ROWS*DESC_W-1:0] g0_left_reg;
  reg                    g0_emit_reg;
  reg                    g0_eol_reg;
  reg                    g0_eof_reg;
  reg  [        X_W-1:0] g0_x_reg;
  reg  [        X_W-1:0] g0_col_reg;
  reg  [        X_W-1:0] g0_flag_lo_reg;
  reg  [           14:0] g0_taps_reg;
  reg  [            1:0] g0_hi_idx_reg;

  // per-slot history: left poison of five columns, last poisoned right
  // column of three, centre gradients of three
  reg  [            4:0] left_poison_hist_reg;
  reg  [            2:0] right_seen_hist_reg;
  reg  [      3*X_W-1:0] right_last_hist_reg;
  reg  [  3*GRADS_W-1:0] grads_hist_reg;

  wire                   g0_done = !g0_valid_reg || (g0_group_reg == groups_m1_reg);
  assign slot_pop = adv && g0_done && slot_valid;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      g0_valid_reg <= 1'b0;
      g0_group_reg <= {G_W{1'b0}};
    end else if (adv) begin
      if (g0_done) begin
        g0_valid_reg <= slot_valid;
        g0_group_reg <= {G_W{1'b0}};
      end else begin
        g0_group_reg <= g0_group_reg + 1'b1;
      end
    end
  end

  wire right_seen_next = slot_compute &&
      (slot_right_poison || ((slot_col != {X_W{1'b0}}) && right_seen_hist_reg[0]));
  wire [X_W-1:0] right_last_next = slot_right_poison ? slot_col : right_last_hist_reg[X_W-1:0];

  always @(posedge clk) begin
    if (slot_pop) begin
      g0_left_reg          <= slot_left;
      g0_emit_reg          <= slot_emit;
      g0_eol_reg           <= slot_eol;
      g0_eof_reg           <= slot_eof;
      g0_x_reg             <= slot_x;
      g0_col_reg           <= slot_col;
      g0_flag_lo_reg       <= slot_flag_lo;
      g0_taps_reg          <= slot_taps;
      g0_hi_idx_reg        <= slot_hi_idx;
      left_poison_hist_reg <= {left_poison_hist_reg[3:0], slot_left_poison};
      right_seen_hist_reg  <= {right_seen_hist_reg[1:0], right_seen_next};
      right_last_hist_reg  <= {right_last_hist_reg[2*X_W-1:0], right_last_next};
      grads_hist_reg       <= {grads_hist_reg[2*GRADS_W-1:0], slot_grads};
    end
  end

  // memory-error flag of the emitted pixel
  // The tap and high indices pick their history entry by compare, so an index
  // past the last entry reads as no error rather than an unknown value.
  reg           flag_left;
  reg           flag_right;
  reg           right_seen;
  reg [X_W-1:0] right_last;

  always @(*) begin : flag
    integer u;
    integer e;
    flag_left = 1'b0;
    for (u = 0; u < 5; u = u + 1) begin
      if (((u >= 2) ? (u - 2) : (2 - u)) <= radius_reg) begin
        for (e = 0; e < 5; e = e + 1) begin
          if (g0_taps_reg[3*u+:3] == e[2:0]) begin
            flag_left = flag_left | left_poison_hist_reg[e];
          end
        end
      end
    end
    right_seen = 1'b0;
    right_last = {X_W{1'b0}};
    for (e = 0; e < 3; e = e + 1) begin
      if (g0_hi_idx_reg == e[1:0]) begin
        right_seen = right_seen_hist_reg[e];
        right_last = right_last_hist_reg[e*X_W+:X_W];
      end
    end
    flag_right = right_seen && (right_last >= g0_flag_lo_reg);
  end

  // window addressing of the next group
  // The bank rows krow - g and krow - g - 1 (mod G) step down with the group
  // number, so the lower one is kept in a register rather than subtracted. The
  // window decodes both into its read select as the next group loads. Only the
  // load waits for the output handshake, the bank rows do not.
  reg [G_W-1:0] krow_b_reg;
  wire [G_W-1:0] krow_a_next = g0_done ? slot_krow : krow_b_reg;
  wire [G_W-1:0] krow_b_next = (krow_a_next == {G_W{1'b0}}) ? groups_m1_reg : (krow_a_next - 1'b1);
  wire [LANES_LOG2-1:0] split_next = g0_done ? slot_col[LANES_LOG2-1:0] :
      g0_col_reg[LANES_LOG2-1:0];
  wire group_next = adv && (slot_valid || !g0_done);

  always @(posedge clk) begin
    if (group_next) begin
      krow_b_reg <= krow_b_next;
    end
  end

  wire [LANES_LOG2-1:0] split = g0_col_reg[LANES_LOG2-1:0];

  // lanes with d <= column and d <= x
  wire signed [X_W:0] col_reach = $signed(
      {1'b0, g0_col_reg}
  ) - $signed(
      {1'b0, {(X_W - G_W - LANES_LOG2) {1'b0}}, g0_group_reg, {LANES_LOG2{1'b0}}}
  );
  wire signed [X_W:0] x_reach = $signed(
      {1'b0, g0_x_reg}
  ) - $signed(
      {1'b0, {(X_W - G_W - LANES_LOG2) {1'b0}}, g0_group_reg, {LANES_LOG2{1'b0}}}
  );
  reg [LANES-1:0] mask_col;
  reg [LANES-1:0] mask_x;

  always @(*) begin : lane_masks
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      mask_col[l] = (col_reach >= $signed({1'b0, l[X_W-1:0]}));
      mask_x[l]   = (x_reach >= $signed({1'b0, l[X_W-1:0]}));
    end
  end

  reg [ROWS-1:0] row_en;

  always @(*) begin : rows_in_window
    integer r;
    for (r = 0; r < ROWS; r = r + 1) begin
      row_en[r] = ((r >= 2) ? (r - 2) : (2 - r)) <= radius_reg;
    end
  end

  // RIGHT WINDOW AND HAMMING DISTANCES
  wire [LANES*ROWS*HAM_W-1:0] ham;

  asg_cost_window #(
      .MAX_DISP  (MAX_DISP),
      .LANES     (LANES),
      .G_W       (G_W),
      .LANES_LOG2(LANES_LOG2),
      .ROWS      (ROWS),
      .HAM_W     (HAM_W)
  ) u_window (
      .clk       (clk),
      .adv       (adv),
      .wr_en     (slot_pop && slot_compute),
      .wr_krow   (slot_krow),
      .wr_bank   (slot_col[LANES_LOG2-1:0]),
      .wr_row_en (row_en),
      .wr_data   (slot_right),
      .sel_load  (group_next),
      .sel_krow_a(krow_a_next),
      .sel_krow_b(krow_b_next),
      .sel_split (split_next),
      .rd_valid  (g0_valid_reg),
      .rd_row_en (row_en),
      .rd_left   (g0_left_reg),
      .ham_reg   (ham)
  );

  // BOX SUMS AND OUTPUT
  asg_cost_sum #(
      .MAX_DISP  (MAX_DISP),
      .LANES     (LANES),
      .G_W       (G_W),
      .LANES_LOG2(LANES_LOG2),
      .ROWS      (ROWS),
      .HAM_W     (HAM_W),
      .VSUM_W    (VSUM_W)
  ) u_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .adv         (adv),
      .radius      (radius_reg),
      .shift       (shift_reg),
      .outside_sum (outside_sum_reg),
      .in_valid    (g0_valid_reg),
      .in_group    (g0_group_reg),
      .in_first    (g0_group_reg == {G_W{1'b0}}),
      .in_last     (g0_group_reg == groups_m1_reg),
      .in_emit     (g0_emit_reg),
      .in_eol      (g0_eol_reg && (g0_group_reg == groups_m1_reg)),
      .in_eof      (g0_eof_reg && (g0_group_reg == groups_m1_reg)),
      .in_split    (split),
      .in_mask_col (mask_col),
      .in_mask_x   (mask_x),
      .in_taps     (g0_taps_reg),
      .in_grads    (grads_hist_reg[2*GRADS_W+:GRADS_W]),
      .in_flag     (flag_left || flag_right),
      .ham         (ham),
      .m_cost_valid(m_cost_valid),
      .m_cost_data (m_cost_data),
      .m_cost_grads(m_cost_grads),
      .m_cost_flag (m_cost_flag),
      .m_cost_first(m_cost_first),
      .m_cost_last (m_cost_last),
      .m_cost_eol  (m_cost_eol),
      .m_cost_eof  (m_cost_eof)
  );

endmodule
