// Disparity selection: winner, uniqueness, subpixel offset and left-right check.
`include "asg_defs.vh"

module asg_select #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    // Register fields are wider than the validated ranges of the job size.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `ASG_WIDTH_W-1:0] par_width,
    input  wire [   `ASG_HEIGHT_W-1:0] par_height,
    input  wire [    `ASG_NDISP_W-1:0] par_ndisp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `ASG_RATIO_W-1:0] par_ratio,
    input  wire                        s_sum_valid,
    output wire                        s_sum_ready,
    input  wire [`ASG_SUM_W*LANES-1:0] s_sum_data,
    input  wire                        s_sum_flag,
    // The markers are checked against the own position count by assertions only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        s_sum_first,
    input  wire                        s_sum_last,
    input  wire                        s_sum_eol,
    input  wire                        s_sum_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        m_sel_valid,
    input  wire                        m_sel_ready,
    output wire [     `ASG_DISP_W-1:0] m_sel_disp,
    output wire [   `ASG_MARGIN_W-1:0] m_sel_margin,
    output wire                        m_sel_flag,
    output wire                        m_sel_eol,
    output wire                        m_sel_eof
);

  localparam MAX_G = MAX_DISP / LANES;
  localparam G_W = $clog2(MAX_G + 1);
  localparam GI_W = (MAX_G > 1) ? $clog2(MAX_G) : 1;
  localparam D_W = $clog2(MAX_DISP);
  localparam LANE_W = $clog2(LANES);
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam Y_W = 11;  // heights up to 2033
  localparam SUM_W = `ASG_SUM_W;
  localparam MARGIN_W = `ASG_MARGIN_W;
  localparam DISP_W = `ASG_DISP_W;
  localparam RATIO_W = `ASG_RATIO_W;
  localparam OFF_W = 5;  // offset in sixteenths, -8 to 8
  localparam QUOT_W = 4;
  localparam NUM_W = SUM_W + 6;  // 32 |num| + den
  localparam DEN_W = SUM_W + 3;  // 2 den
  localparam SPREAD_W = SUM_W + 7;  // 100 (second - best)
  localparam PART_W = SUM_W + RATIO_W / 2;  // best times half of the ratio
  localparam PRODUCT_W = SUM_W + RATIO_W;  // ratio best
  localparam SIDE_W = D_W + 3 + MARGIN_W + 1;
  localparam OUT_W = DISP_W + MARGIN_W + 3;
  localparam OUT_DEPTH = 4;

  // JOB PARAMETERS
  wire           clear;
  wire [G_W-1:0] num_groups;
  wire [  D_W:0] num_disp;
  wire [X_W-1:0] width;
  wire [Y_W-1:0] height;
  wire           advance;

  assign clear      = job_clear || job_start;
  assign num_groups = par_ndisp[LANE_W+:G_W];
  assign num_disp   = par_ndisp[D_W:0];
  assign width      = par_width[X_W-1:0];
  assign height     = par_height[Y_W-1:0];

  // INPUT POSITION
  reg  [GI_W-1:0] group_reg;
  reg  [ X_W-1:0] x_reg;
  reg  [ Y_W-1:0] y_reg;
  reg             flag_acc_reg;
  wire            take_group;
  wire            group_first;
  wire            group_last;
  wire            row_end;
  wire            frame_end;
  wire            flag_acc;

  // no transfer is taken while the unit is held in reset
  assign s_sum_ready = advance && rst_n;
  assign take_group  = s_sum_valid && s_sum_ready;
  assign group_first = (group_reg == {GI_W{1'b0}});
  assign group_last  = ({{(G_W - GI_W) {1'b0}}, group_reg} == num_groups - 1'b1);
  assign row_end     = group_last && (x_reg == width - 1'b1);
  assign frame_end   = row_end && (y_reg == height - 1'b1);
  assign flag_acc    = (!group_first && flag_acc_reg) || s_sum_flag;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      group_reg    <= {GI_W{1'b0}};
      x_reg        <= {X_W{1'b0}};
      y_reg        <= {Y_W{1'b0}};
      flag_acc_reg <= 1'b0;
    end else if (take_group) begin
      group_reg    <= group_last ? {GI_W{1'b0}} : group_reg + 1'b1;
      flag_acc_reg <= flag_acc;
      if (group_last) begin
        x_reg <= row_end ? {X_W{1'b0}} : x_reg + 1'b1;
      end
      if (row_end) begin
        y_reg <= frame_end ? {Y_W{1'b0}} : y_reg + 1'b1;
      end
    end
  end

  // INPUT REGISTER
  reg                   in_valid_reg;
  reg [SUM_W*LANES-1:0] in_data_reg;
  reg [       GI_W-1:0] in_group_reg;
  reg                   in_first_reg;
  reg                   in_last_reg;
  reg                   in_flag_reg;
  reg [        X_W-1:0] in_x_reg;
  reg                   in_row_end_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_valid_reg <= 1'b0;
    end else if (advance) begin
      in_valid_reg <= take_group;
    end
  end

  always @(posedge clk) begin
    if (take_group) begin
      in_data_reg    <= s_sum_data;
      in_group_reg   <= group_reg;
      in_first_reg   <= group_first;
      in_last_reg    <= group_last;
      in_flag_reg    <= flag_acc;
      in_x_reg       <= x_reg;
      in_row_end_reg <= row_end;
    end
  end

  // WINNER AND SECOND BEST
  wire             px_valid;
  wire [  D_W-1:0] px_dstar;
  wire [SUM_W-1:0] px_best;
  wire [SUM_W-1:0] px_second;
  wire [SUM_W-1:0] px_minus;
  wire [SUM_W-1:0] px_plus;
  wire             px_flag;

  asg_select_wta #(
      .MAX_DISP(MAX_DISP),
      .LANES   (LANES)
  ) u_wta (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .advance   (advance),
      .num_groups(num_groups),
      .in_valid  (in_valid_reg),
      .in_data   (in_data_reg),
      .in_group  (in_group_reg),
      .in_first  (in_first_reg),
      .in_last   (in_last_reg),
      .in_flag   (in_flag_reg),
      .px_valid  (px_valid),
      .px_dstar  (px_dstar),
      .px_best   (px_best),
      .px_second (px_second),
      .px_minus  (px_minus),
      .px_plus   (px_plus),
      .px_flag   (px_flag)
  );

  // UNIQUENESS AND SUBPIXEL OPERANDS
  wire [     SUM_W:0] num_signed;
  wire                num_negative;
  wire [   SUM_W-1:0] num_abs;
  wire [     SUM_W:0] curvature;
  wire [   NUM_W-1:0] dividend;
  wire [   DEN_W-1:0] divisor;
  wire                offset_zero;
  wire [   SUM_W-1:0] spread;
  wire [SPREAD_W-1:0] spread_scaled;
  wire [  PART_W-1:0] ratio_high;
  wire [  PART_W-1:0] ratio_low;
  wire [   SUM_W-1:0] spread_quarter;
  wire [MARGIN_W-1:0] margin;

  assign num_signed = {1'b0, px_minus} - {1'b0, px_plus};
  assign num_negative = num_signed[SUM_W];
  assign num_abs = num_negative ? (~num_signed[SUM_W-1:0] + 1'b1) : num_signed[SUM_W-1:0];
  assign curvature = {1'b0, px_minus} + {1'b0, px_plus} - {px_best, 1'b0};
  assign dividend = {1'b0, num_abs, 5'b00000} + {{(NUM_W - SUM_W - 2) {1'b0}}, curvature, 1'b0};
  assign divisor = {curvature, 2'b00};
  assign offset_zero   = (px_dstar == {D_W{1'b0}}) ||
                         ({1'b0, px_dstar} == num_disp - 1'b1) ||
                         (curvature == {(SUM_W + 1) {1'b0}});

  // 100 second < (100 + ratio) best is tested as 100 (second - best) < ratio best,
  // with the product split in two halves to keep the multiplier short.
  assign spread = px_second - px_best;
  assign spread_scaled = {1'b0, spread, 6'b000000} + {2'b00, spread, 5'b00000} +
                         {5'b00000, spread, 2'b00};
  assign ratio_high = {{(PART_W - SUM_W) {1'b0}}, px_best} *
                      {{(PART_W - RATIO_W / 2) {1'b0}}, par_ratio[RATIO_W-1:RATIO_W/2]};
  assign ratio_low = {{(PART_W - SUM_W) {1'b0}}, px_best} *
                     {{(PART_W - RATIO_W / 2) {1'b0}}, par_ratio[RATIO_W/2-1:0]};
  assign spread_quarter = spread >> 2;
  assign margin = (spread_quarter > 10'd63) ? 6'd63 : spread_quarter[MARGIN_W-1:0];

  reg                u1_valid_reg;
  reg [   NUM_W-1:0] u1_dividend_reg;
  reg [   DEN_W-1:0] u1_divisor_reg;
  reg [SPREAD_W-1:0] u1_spread_reg;
  reg [  PART_W-1:0] u1_ratio_high_reg;
  reg [  PART_W-1:0] u1_ratio_low_reg;
  reg                u1_negative_reg;
  reg                u1_zero_reg;
  reg [MARGIN_W-1:0] u1_margin_reg;
  reg [     D_W-1:0] u1_dstar_reg;
  reg                u1_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      u1_valid_reg <= 1'b0;
    end else if (advance) begin
      u1_valid_reg <= px_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && px_valid) begin
      u1_dividend_reg   <= dividend;
      u1_divisor_reg    <= divisor;
      u1_spread_reg     <= spread_scaled;
      u1_ratio_high_reg <= ratio_high;
      u1_ratio_low_reg  <= ratio_low;
      u1_negative_reg   <= num_negative;
      u1_zero_reg       <= offset_zero;
      u1_margin_reg     <= margin;
      u1_dstar_reg      <= px_dstar;
      u1_flag_reg       <= px_flag;
    end
  end

  // SUBPIXEL DIVIDER
  wire              u1_unique;
  wire              div_valid;
  wire [QUOT_W-1:0] div_quot;
  wire [SIDE_W-1:0] div_side;

  assign u1_unique = ({{(PRODUCT_W - SPREAD_W) {1'b0}}, u1_spread_reg} >=
                      ({u1_ratio_high_reg, {(RATIO_W / 2) {1'b0}}} +
                       {{(RATIO_W / 2) {1'b0}}, u1_ratio_low_reg}));

  asg_select_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUOT_W(QUOT_W),
      .SIDE_W(SIDE_W)
  ) u_div (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .advance(advance),
      .in_valid(u1_valid_reg),
      .in_num(u1_dividend_reg),
      .in_den(u1_divisor_reg),
      .in_side({u1_flag_reg, u1_margin_reg, u1_unique, u1_zero_reg, u1_negative_reg, u1_dstar_reg}),
      .out_valid(div_valid),
      .out_quot(div_quot),
      .out_side(div_side)
  );

  wire [     D_W-1:0] div_dstar;
  wire                div_negative;
  wire                div_zero;
  wire                div_unique;
  wire [MARGIN_W-1:0] div_margin;
  wire                div_flag;
  wire [   OFF_W-1:0] offset;

  assign {div_flag, div_margin, div_unique, div_zero, div_negative, div_dstar} = div_side;
  assign offset = div_zero ? {OFF_W{1'b0}} :
                  div_negative ? (~{1'b0, div_quot} + 1'b1) : {1'b0, div_quot};

  // RIGHT DISPARITY AND LEFT-RIGHT CHECK
  wire                res_valid;
  wire [  DISP_W-1:0] res_disp;
  wire [MARGIN_W-1:0] res_margin;
  wire                res_flag;
  wire                res_eol;
  wire                res_eof;

  asg_select_right #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES),
      .Y_W      (Y_W),
      .OFF_W    (OFF_W)
  ) u_right (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .advance   (advance),
      .num_disp  (num_disp),
      .width     (width),
      .height    (height),
      .in_valid  (in_valid_reg),
      .in_data   (in_data_reg),
      .in_group  (in_group_reg),
      .in_first  (in_first_reg),
      .in_last   (in_last_reg),
      .in_x      (in_x_reg),
      .in_row_end(in_row_end_reg),
      .lq_push   (div_valid),
      .lq_dstar  (div_dstar),
      .lq_off    (offset),
      .lq_unique (div_unique),
      .lq_margin (div_margin),
      .lq_flag   (div_flag),
      .res_valid (res_valid),
      .res_disp  (res_disp),
      .res_margin(res_margin),
      .res_flag  (res_flag),
      .res_eol   (res_eol),
      .res_eof   (res_eof)
  );

  // OUTPUT QUEUE
  // Every stage advances together while the queue has room, so a push never
  // meets a full queue.
  wire [              OUT_W-1:0] out_head;
  wire                           out_empty;
  wire                           out_full;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count_unused;

  assign advance = !out_full;

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (advance && res_valid),
      .push_data({res_eof, res_eol, res_flag, res_margin, res_disp}),
      .pop      (m_sel_valid && m_sel_ready),
      .head_data(out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count_unused)
  );

  assign m_sel_valid = !out_empty;
  assign {m_sel_eof, m_sel_eol, m_sel_flag, m_sel_margin, m_sel_disp} = out_head;

endmodule
