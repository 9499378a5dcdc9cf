// Horizontal 3x3 window over sorted columns, median network and output queue.
`include "asg_defs.vh"

module asg_post_median #(
    parameter MAX_WIDTH = 1024,
    parameter X_W       = $clog2(MAX_WIDTH) + 1,
    parameter Y_W       = 11,
    parameter COL_W     = 3 * `ASG_DISP_W + 1 + `ASG_MARGIN_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire [        X_W-1:0] width,
    input  wire [        Y_W-1:0] height,
    input  wire                   col_empty,
    input  wire [      COL_W-1:0] col_head,
    output wire                   col_pop,
    output wire                   m_out_valid,
    input  wire                   m_out_ready,
    output wire [`ASG_DISP_W-1:0] m_out_disp,
    output wire [`ASG_CONF_W-1:0] m_out_conf,
    output wire                   m_out_eol,
    output wire                   m_out_eof
);

  localparam DISP_W = `ASG_DISP_W;
  localparam MARGIN_W = `ASG_MARGIN_W;
  localparam CONF_W = `ASG_CONF_W;
  localparam OUT_W = DISP_W + CONF_W + 2;
  localparam OUT_DEPTH = 4;

  // column fields: low, mid, high, flag, margin
  localparam LOW_LSB = 0;
  localparam MID_LSB = DISP_W;
  localparam HIGH_LSB = 2 * DISP_W;
  localparam FLAG_BIT = 3 * DISP_W;
  localparam MARGIN_LSB = 3 * DISP_W + 1;

  wire advance;

  // COMPARE AND SELECT
  function automatic [DISP_W-1:0] min2;
    input [DISP_W-1:0] a;
    input [DISP_W-1:0] b;
    begin
      min2 = (a < b) ? a : b;
    end
  endfunction

  function automatic [DISP_W-1:0] max2;
    input [DISP_W-1:0] a;
    input [DISP_W-1:0] b;
    begin
      max2 = (a < b) ? b : a;
    end
  endfunction


  // WINDOW STEP
  // A row takes one priming step (column 0 twice, no output), W - 1 steps that
  // each take a column, and a last step that repeats column W - 1.
  reg  [ COL_W-1:0] centre_reg;
  reg  [DISP_W-1:0] pair_low_reg;  // max of the two lows
  reg  [DISP_W-1:0] pair_mid_min_reg;
  reg  [DISP_W-1:0] pair_mid_max_reg;
  reg  [DISP_W-1:0] pair_high_reg;  // min of the two highs
  reg               pair_flag_reg;
  reg               primed_reg;
  reg  [   X_W-1:0] out_x_reg;
  reg  [   Y_W-1:0] out_y_reg;
  reg               out_row_end_reg;  // out_x_reg is W - 1
  wire              tail_step;
  wire              prime_step;
  wire              shift_step;
  wire              emit;
  wire [ COL_W-1:0] right_col;
  wire              out_row_end;
  wire              out_frame_end;

  assign out_row_end   = out_row_end_reg;
  assign out_frame_end = out_row_end && (out_y_reg == height - 1'b1);
  assign prime_step    = advance && !primed_reg && !col_empty;
  assign tail_step     = advance && primed_reg && out_row_end;
  assign shift_step    = advance && primed_reg && !out_row_end && !col_empty;
  assign emit          = tail_step || shift_step;
  assign col_pop       = prime_step || shift_step;
  assign right_col     = tail_step ? centre_reg : col_head;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      primed_reg <= 1'b0;
      out_x_reg <= {X_W{1'b0}};
      out_y_reg <= {Y_W{1'b0}};
      out_row_end_reg <= 1'b0;
    end else begin
      if (prime_step) begin
        primed_reg <= 1'b1;
      end else if (tail_step) begin
        primed_reg <= 1'b0;
      end
      if (emit) begin
        out_x_reg <= out_row_end ? {X_W{1'b0}} : out_x_reg + 1'b1;
        out_row_end_reg <= !out_row_end && (out_x_reg + {{(X_W - 2) {1'b0}}, 2'd2} == width);
        if (out_row_end) begin
          out_y_reg <= out_frame_end ? {Y_W{1'b0}} : out_y_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (prime_step) begin
      centre_reg       <= col_head;
      pair_low_reg     <= col_head[LOW_LSB+:DISP_W];
      pair_mid_min_reg <= col_head[MID_LSB+:DISP_W];
      pair_mid_max_reg <= col_head[MID_LSB+:DISP_W];
      pair_high_reg    <= col_head[HIGH_LSB+:DISP_W];
      pair_flag_reg    <= col_head[FLAG_BIT];
    end else if (shift_step) begin
      centre_reg       <= col_head;
      pair_low_reg     <= max2(centre_reg[LOW_LSB+:DISP_W], col_head[LOW_LSB+:DISP_W]);
      pair_mid_min_reg <= min2(centre_reg[MID_LSB+:DISP_W], col_head[MID_LSB+:DISP_W]);
      pair_mid_max_reg <= max2(centre_reg[MID_LSB+:DISP_W], col_head[MID_LSB+:DISP_W]);
      pair_high_reg    <= min2(centre_reg[HIGH_LSB+:DISP_W], col_head[HIGH_LSB+:DISP_W]);
      pair_flag_reg    <= centre_reg[FLAG_BIT] || col_head[FLAG_BIT];
    end
  end

  // MEDIAN, STAGE 1
  // With each column sorted, the median of nine is the median of the highest
  // low, the middle mid and the lowest high. The left and centre columns are
  // combined when they are loaded, so only the right column is late.

  wire [DISP_W-1:0] low_max;
  wire [DISP_W-1:0] mid_upper;  // the median of the mids is max(min pair, this)
  wire [DISP_W-1:0] high_min;
  wire              window_flag;

  assign low_max     = max2(pair_low_reg, right_col[LOW_LSB+:DISP_W]);
  assign mid_upper   = min2(pair_mid_max_reg, right_col[MID_LSB+:DISP_W]);
  assign high_min    = min2(pair_high_reg, right_col[HIGH_LSB+:DISP_W]);
  assign window_flag = pair_flag_reg || right_col[FLAG_BIT];

  reg                m1_valid_reg;
  reg [  DISP_W-1:0] m1_low_reg;
  reg [  DISP_W-1:0] m1_mid_lower_reg;
  reg [  DISP_W-1:0] m1_mid_upper_reg;
  reg [  DISP_W-1:0] m1_high_reg;
  reg                m1_flag_reg;
  reg [MARGIN_W-1:0] m1_margin_reg;
  reg                m1_eol_reg;
  reg                m1_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m1_valid_reg <= 1'b0;
    end else if (advance) begin
      m1_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      m1_low_reg    <= low_max;
      m1_mid_lower_reg <= pair_mid_min_reg;
      m1_mid_upper_reg <= mid_upper;
      m1_high_reg   <= high_min;
      m1_flag_reg   <= window_flag;
      m1_margin_reg <= centre_reg[MARGIN_LSB+:MARGIN_W];
      m1_eol_reg    <= out_row_end;
      m1_eof_reg    <= out_frame_end;
    end
  end

  // MEDIAN, STAGE 2
  // The median is invalid when two of the three candidates are, because
  // 0xFFFF is the largest value.
  wire low_invalid;
  wire [DISP_W-1:0] mid_med;
  wire mid_invalid;
  wire high_invalid;

  assign low_invalid = (m1_low_reg == `ASG_DISP_INVALID);
  assign mid_med = max2(m1_mid_lower_reg, m1_mid_upper_reg);
  assign mid_invalid  = (m1_mid_lower_reg == `ASG_DISP_INVALID) ||
                        (m1_mid_upper_reg == `ASG_DISP_INVALID);
  assign high_invalid = (m1_high_reg == `ASG_DISP_INVALID);

  reg                m2_valid_reg;
  reg [  DISP_W-1:0] m2_pair_low_reg;
  reg [  DISP_W-1:0] m2_pair_high_reg;
  reg [  DISP_W-1:0] m2_high_reg;
  reg                m2_good_reg;
  reg                m2_flag_reg;
  reg [MARGIN_W-1:0] m2_margin_reg;
  reg                m2_eol_reg;
  reg                m2_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      m2_valid_reg <= 1'b0;
    end else if (advance) begin
      m2_valid_reg <= m1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && m1_valid_reg) begin
      m2_pair_low_reg <= min2(m1_low_reg, mid_med);
      m2_pair_high_reg <= max2(m1_low_reg, mid_med);
      m2_high_reg <= m1_high_reg;
      m2_good_reg      <= !((low_invalid && mid_invalid) || (low_invalid && high_invalid) ||
                            (mid_invalid && high_invalid));
      m2_flag_reg <= m1_flag_reg;
      m2_margin_reg <= m1_margin_reg;
      m2_eol_reg <= m1_eol_reg;
      m2_eof_reg <= m1_eof_reg;
    end
  end

  // MEDIAN, STAGE 3
  wire [DISP_W-1:0] median;
  wire [CONF_W-1:0] conf;

  assign median = max2(m2_pair_low_reg, min2(m2_pair_high_reg, m2_high_reg));
  assign conf   = {m2_good_reg, m2_flag_reg, m2_margin_reg};

  // OUTPUT QUEUE
  wire [                  OUT_W-1:0] out_head;
  wire                               out_empty;
  wire                               out_full;
  wire [$clog2(OUT_DEPTH + 1) - 1:0] out_count_unused;

  assign advance = !out_full;

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (advance && m2_valid_reg),
      .push_data({m2_eof_reg, m2_eol_reg, conf, median}),
      .pop      (m_out_valid && m_out_ready),
      .head_data(out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count_unused)
  );

  assign m_out_valid = !out_empty;
  assign {m_out_eof, m_out_eol, m_out_conf, m_out_disp} = out_head;

endmodule
