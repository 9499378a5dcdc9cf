// Horizontal step of the warp grid and the two coordinate output queues.
`include "asg_defs.vh"

module asg_warp_interp #(
    parameter MAX_WIDTH = 1024,
    parameter COL_W     = 20
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     job_start,
    input  wire                     job_clear,
    input  wire [ `ASG_WIDTH_W-1:0] par_width,
    input  wire [`ASG_HEIGHT_W-1:0] par_height,
    // vertical sums of one grid column
    input  wire                     s_col_valid,
    output wire                     s_col_ready,
    input  wire [      4*COL_W-1:0] s_col_data,
    input  wire                     s_col_poison,
    input  wire                     s_col_last,
    // left coordinates
    output wire                     m_coord_l_valid,
    input  wire                     m_coord_l_ready,
    output wire [ `ASG_COORD_W-1:0] m_coord_l_sx,
    output wire [ `ASG_COORD_W-1:0] m_coord_l_sy,
    output wire                     m_coord_l_poison,
    output wire                     m_coord_l_eol,
    output wire                     m_coord_l_eof,
    // right coordinates
    output wire                     m_coord_r_valid,
    input  wire                     m_coord_r_ready,
    output wire [ `ASG_COORD_W-1:0] m_coord_r_sx,
    output wire [ `ASG_COORD_W-1:0] m_coord_r_sy,
    output wire                     m_coord_r_poison,
    output wire                     m_coord_r_eol,
    output wire                     m_coord_r_eof
);

  localparam FIELDS = 4;
  localparam FIELD_W = `ASG_COORD_W;
  localparam FRAC_W = 4;
  localparam COLS_W = FIELDS * COL_W;
  localparam SUM_W = COL_W + FRAC_W;  // horizontal sum before rounding
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam H_W = `ASG_HEIGHT_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = 2 * FIELD_W + 3;
  localparam DIFF_W = COL_W + 1;
  localparam [FRAC_W-1:0] FX_ONE = 4'd1;

  // PIXEL POSITION
  reg               run_reg;
  reg               done_reg;
  reg  [   X_W-1:0] x_reg;
  reg  [   H_W-1:0] y_reg;
  reg  [   X_W-1:0] width_last_reg;
  reg  [   X_W-1:0] width_before_reg;  // the pixel before the last
  reg               last_x_reg;
  reg  [   H_W-1:0] height_last_reg;
  wire [FRAC_W-1:0] fx;
  wire              last_x;
  wire              last_y;
  wire              out_room;
  wire              px_go;

  // The width never exceeds MAX_WIDTH, so its upper bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              width_high_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign width_high_unused = ^par_width[`ASG_WIDTH_W-1:X_W];

  assign fx = x_reg[FRAC_W-1:0];
  assign last_x = last_x_reg;
  assign last_y = (y_reg == height_last_reg);

  // COLUMN WINDOW
  // The left column is grid column i and the right one column i + 1, which
  // is only needed from fx = 1. The last column of a row never takes a right
  // neighbour, so nodes beyond the grid are never asked for.
  reg               left_valid_reg;
  reg               left_last_reg;
  reg               left_poison_reg;
  reg  [COLS_W-1:0] left_col_reg;
  reg               right_valid_reg;
  reg               right_last_reg;
  reg               right_poison_reg;
  reg  [COLS_W-1:0] right_col_reg;
  wire              shift;
  wire              flush;
  wire              left_kept;
  wire              left_kept_last;
  wire              right_kept;
  wire              load_left;
  wire              load_right;

  assign px_go = run_reg & ~done_reg & left_valid_reg & ((fx == {FRAC_W{1'b0}}) | right_valid_reg)
                 & out_room;
  assign shift = px_go & (fx == {FRAC_W{1'b1}}) & ~last_x;
  assign flush = px_go & last_x;
  assign left_kept = shift ? right_valid_reg : (left_valid_reg & ~flush);
  assign left_kept_last = shift ? right_last_reg : left_last_reg;
  assign right_kept = right_valid_reg & ~shift & ~flush;
  assign load_left = run_reg & s_col_valid & ~left_kept;
  assign load_right = run_reg & s_col_valid & left_kept & ~left_kept_last & ~right_kept;
  assign s_col_ready = load_left | load_right;

  // The parameters hold from job_start, so the last pixel of a row and the
  // last row are kept as registers.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg          <= 1'b0;
      width_last_reg   <= {X_W{1'b0}};
      width_before_reg <= {X_W{1'b0}};
      height_last_reg  <= {H_W{1'b0}};
    end else if (job_start) begin
      run_reg          <= 1'b1;
      width_last_reg   <= par_width[X_W-1:0] - 1'b1;
      width_before_reg <= par_width[X_W-1:0] - {{(X_W - 2) {1'b0}}, 2'd2};
      height_last_reg  <= par_height - 1'b1;
    end
  end

  // LAST PIXEL OF THE ROW
  // The compare is made for the next pixel, so the column window sees the
  // last pixel from a register.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      last_x_reg <= 1'b1;
    end else if (job_start) begin
      last_x_reg <= (par_width[X_W-1:0] == {{(X_W - 1) {1'b0}}, 1'b1});
    end else if (px_go) begin
      last_x_reg <= last_x_reg ? (width_last_reg == {X_W{1'b0}}) : (x_reg == width_before_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      done_reg         <= 1'b0;
      x_reg            <= {X_W{1'b0}};
      y_reg            <= {H_W{1'b0}};
      left_valid_reg   <= 1'b0;
      left_last_reg    <= 1'b0;
      left_poison_reg  <= 1'b0;
      right_valid_reg  <= 1'b0;
      right_last_reg   <= 1'b0;
      right_poison_reg <= 1'b0;
    end else begin
      if (px_go) begin
        if (last_x) begin
          x_reg <= {X_W{1'b0}};
          y_reg <= y_reg + 1'b1;
          if (last_y) begin
            done_reg <= 1'b1;
          end
        end else begin
          x_reg <= x_reg + 1'b1;
        end
      end

      left_valid_reg  <= left_kept | load_left;
      right_valid_reg <= right_kept | load_right;
      if (load_left) begin
        left_last_reg   <= s_col_last;
        left_poison_reg <= s_col_poison;
      end else if (shift) begin
        left_last_reg   <= right_last_reg;
        left_poison_reg <= right_poison_reg;
      end
      if (load_right) begin
        right_last_reg   <= s_col_last;
        right_poison_reg <= s_col_poison;
      end
    end
  end

  always @(posedge clk) begin
    if (load_left) begin
      left_col_reg <= s_col_data;
    end else if (shift) begin
      left_col_reg <= right_col_reg;
    end
    if (load_right) begin
      right_col_reg <= s_col_data;
    end
  end

  // HORIZONTAL STEP
  // s = (16 a + (b - a) fx + 128) >> 8, modulo 2^24 as the sum fits 24
  // signed bits. The columns arrive as V + 8, so 16 a already holds the 128.
  // The step (b - a) fx is not multiplied. step_reg holds it for the pixel at
  // x_reg, so the queues are written from registers through one adder: it is
  // 0 at fx = 0, the registered difference at fx = 1, and one difference more
  // at every pixel after that. A right column that lands while fx = 1 waits
  // sets the step itself. The differences against both columns are formed
  // side by side, so the shift only picks one of them.
  reg  [ FIELDS*DIFF_W-1:0] diff_reg;  // right column minus left column
  reg  [  FIELDS*SUM_W-1:0] step_reg;  // the difference times fx
  wire [ FIELDS*DIFF_W-1:0] diff_left;  // incoming column minus the left one
  wire [ FIELDS*DIFF_W-1:0] diff_right;  // incoming column minus the right one
  wire [  FIELDS*SUM_W-1:0] step_first;  // the step of fx = 1
  wire [  FIELDS*SUM_W-1:0] step_more;  // one difference more
  wire [FIELDS*FIELD_W-1:0] coord;
  wire                      next_fx_zero;

  assign next_fx_zero = (fx == {FRAC_W{1'b1}}) | last_x;

  always @(posedge clk) begin
    if (load_right) begin
      diff_reg <= shift ? diff_right : diff_left;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      step_reg <= {(FIELDS * SUM_W) {1'b0}};
    end else if (px_go) begin
      if (next_fx_zero) begin
        step_reg <= {(FIELDS * SUM_W) {1'b0}};
      end else if (fx == {FRAC_W{1'b0}}) begin
        step_reg <= step_first;
      end else begin
        step_reg <= step_more;
      end
    end else if (load_right && fx == FX_ONE) begin
      step_reg <= step_first;
    end
  end

  genvar f;
  generate
    for (f = 0; f < FIELDS; f = f + 1) begin : g_horizontal
      wire [ COL_W-1:0] left = left_col_reg[f*COL_W+:COL_W];
      wire [ COL_W-1:0] right = right_col_reg[f*COL_W+:COL_W];
      wire [ COL_W-1:0] incoming = s_col_data[f*COL_W+:COL_W];
      wire [DIFF_W-1:0] diff = diff_reg[f*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] diff_new = diff_left[f*DIFF_W+:DIFF_W];
      wire [DIFF_W-1:0] diff_first = load_right ? diff_new : diff;
      wire [ SUM_W-1:0] step = step_reg[f*SUM_W+:SUM_W];
      // The low byte is the rounded-off fraction.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ SUM_W-1:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */

      assign diff_left[f*DIFF_W+:DIFF_W] = {incoming[COL_W-1], incoming} - {left[COL_W-1], left};
      assign diff_right[f*DIFF_W+:DIFF_W] = {incoming[COL_W-1], incoming} - {right[COL_W-1], right};
      assign step_first[f*SUM_W+:SUM_W] = {{(SUM_W - DIFF_W) {diff_first[DIFF_W-1]}}, diff_first};
      assign step_more[f*SUM_W+:SUM_W] = step + {{(SUM_W - DIFF_W) {diff[DIFF_W-1]}}, diff};
      assign sum = {left, {FRAC_W{1'b0}}} + step;
      assign coord[f*FIELD_W+:FIELD_W] = sum[SUM_W-1:SUM_W-FIELD_W];
    end
  endgenerate

  wire                 px_poison = left_poison_reg | ((fx != {FRAC_W{1'b0}}) & right_poison_reg);
  wire                 px_eof = last_x & last_y;

  // OUTPUT QUEUES
  // A pixel goes out only when both queues have room, and each stream drains
  // its own queue, so the streams drift apart by at most OUT_DEPTH pixels.
  wire [    OUT_W-1:0] l_head;
  wire [    OUT_W-1:0] r_head;
  wire                 l_empty;
  wire                 r_empty;
  wire                 l_full;
  wire                 r_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_CNT_W-1:0] l_count;
  wire [OUT_CNT_W-1:0] r_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_room = ~l_full & ~r_full;

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_left_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear | job_start),
      .push     (px_go),
      .push_data({px_eof, last_x, px_poison, coord[FIELD_W+:FIELD_W], coord[0+:FIELD_W]}),
      .pop      (m_coord_l_ready & ~l_empty),
      .head_data(l_head),
      .empty    (l_empty),
      .full     (l_full),
      .count    (l_count)
  );

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_right_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(job_clear | job_start),
      .push(px_go),
      .push_data({px_eof, last_x, px_poison, coord[3*FIELD_W+:FIELD_W], coord[2*FIELD_W+:FIELD_W]}),
      .pop(m_coord_r_ready & ~r_empty),
      .head_data(r_head),
      .empty(r_empty),
      .full(r_full),
      .count(r_count)
  );

  assign m_coord_l_valid  = ~l_empty;
  assign m_coord_l_sx     = l_head[FIELD_W-1:0];
  assign m_coord_l_sy     = l_head[2*FIELD_W-1:FIELD_W];
  assign m_coord_l_poison = l_head[2*FIELD_W];
  assign m_coord_l_eol    = l_head[2*FIELD_W+1];
  assign m_coord_l_eof    = l_head[2*FIELD_W+2];

  assign m_coord_r_valid  = ~r_empty;
  assign m_coord_r_sx     = r_head[FIELD_W-1:0];
  assign m_coord_r_sy     = r_head[2*FIELD_W-1:FIELD_W];
  assign m_coord_r_poison = r_head[2*FIELD_W];
  assign m_coord_r_eol    = r_head[2*FIELD_W+1];
  assign m_coord_r_eof    = r_head[2*FIELD_W+2];

endmodule
