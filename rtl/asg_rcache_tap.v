// Cache tap stage: clamps the four taps of a coordinate and forms their strips and prefetch targets.
`include "asg_defs.vh"

module asg_rcache_tap #(
    parameter COL_W  = 5,
    parameter BAND_W = 9
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           job_start,
    input  wire                           job_clear,
    input  wire                           enable,
    input  wire [       `ASG_WIDTH_W-1:0] par_src_width,
    input  wire [`ASG_STRIP_COLUMN_W-1:0] par_strip_last,
    input  wire [      `ASG_HEIGHT_W-1:0] par_height,
    input  wire                           par_pix12,
    // source coordinates
    input  wire                           s_coord_valid,
    output wire                           s_coord_ready,
    input  wire [       `ASG_COORD_W-1:0] s_coord_sx,
    input  wire [       `ASG_COORD_W-1:0] s_coord_sy,
    input  wire                           s_coord_poison,
    input  wire                           s_coord_eol,
    input  wire                           s_coord_eof,
    // taps to the lookup stage
    output wire                           m_tap_valid,
    input  wire                           m_tap_ready,
    output wire [   4*(COL_W+BAND_W)-1:0] m_tap_key,          // strip of each tap, tap 0 lowest
    output wire [                4*2-1:0] m_tap_set,
    output wire [                4*3-1:0] m_tap_row,          // strip row
    output wire [                4*4-1:0] m_tap_word,         // strip word
    output wire [                4*3-1:0] m_tap_lane,         // byte of the word
    output wire [                    3:0] m_tap_used,
    output wire [                    3:0] m_tap_demand,       // used and first of its strip
    output wire [                    1:0] m_prefetch_enable,  // right, below
    output wire [   2*(COL_W+BAND_W)-1:0] m_prefetch_key,
    output wire [                2*2-1:0] m_prefetch_set,
    output wire [                    3:0] m_tap_fx,
    output wire [                    3:0] m_tap_fy,
    output wire                           m_tap_poison,
    output wire                           m_tap_eol,
    output wire                           m_tap_eof
);

  localparam KEY_W = COL_W + BAND_W;
  localparam X_W = `ASG_COL_W;  // source columns of the whole image
  localparam Y_W = 12;
  localparam WIDE_W = 18;  // signed span of clamps and byte positions
  localparam FRAC_W = 4;
  localparam INT_W = `ASG_COORD_W - FRAC_W;
  localparam COORD_FIFO_W = 2 * `ASG_COORD_W + 3;
  localparam STRIP_BYTES_LOG = 7;
  localparam STRIP_ROWS_LOG = 3;
  localparam WORD_BYTES_LOG = 3;

  // COORDINATE FIFO
  wire        [COORD_FIFO_W-1:0] coord_head;
  wire                           coord_empty;
  wire                           coord_full;
  wire                           coord_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [             1:0] coord_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [`ASG_COORD_W-1:0] head_sx;
  wire        [`ASG_COORD_W-1:0] head_sy;
  wire                           head_poison;
  wire                           head_eol;
  wire                           head_eof;

  // CLAMP STAGE
  reg                            clamp_valid_reg;
  reg         [         X_W-1:0] clamp_x0_reg;
  reg         [         X_W-1:0] clamp_x1_reg;
  reg         [         Y_W-1:0] clamp_y0_reg;
  reg         [         Y_W-1:0] clamp_y1_reg;
  reg         [             3:0] clamp_fx_reg;
  reg         [             3:0] clamp_fy_reg;
  reg                            clamp_poison_reg;
  reg                            clamp_eol_reg;
  reg                            clamp_eof_reg;
  wire                           clamp_load;
  wire                           clamp_advance;
  wire signed [      WIDE_W-1:0] ix;
  wire signed [      WIDE_W-1:0] iy;
  wire signed [      WIDE_W-1:0] x_last;
  wire signed [      WIDE_W-1:0] y_last;
  wire        [         X_W-1:0] x0;
  wire        [         X_W-1:0] x1;
  wire        [         Y_W-1:0] y0;
  wire        [         Y_W-1:0] y1;

  // STRIP STAGE
  reg                            tap_valid_reg;
  reg         [     4*KEY_W-1:0] tap_key_reg;
  reg         [         4*2-1:0] tap_set_reg;
  reg         [         4*3-1:0] tap_row_reg;
  reg         [         4*4-1:0] tap_word_reg;
  reg         [         4*3-1:0] tap_lane_reg;
  reg         [             3:0] tap_used_reg;
  reg         [             3:0] tap_demand_reg;
  reg         [             1:0] prefetch_enable_reg;
  reg         [     2*KEY_W-1:0] prefetch_key_reg;
  reg         [         2*2-1:0] prefetch_set_reg;
  reg         [             3:0] tap_fx_reg;
  reg         [             3:0] tap_fy_reg;
  reg                            tap_poison_reg;
  reg                            tap_eol_reg;
  reg                            tap_eof_reg;
  reg                            first_reg;  // no coordinate of the job has passed yet
  reg         [       KEY_W-1:0] prev_key_reg;  // strip of tap 0 of the previous coordinate
  wire                           tap_load;

  // STRIP GEOMETRY
  reg         [     4*KEY_W-1:0] key;
  reg         [         4*2-1:0] set;
  reg         [         4*3-1:0] row;
  reg         [         4*4-1:0] word;
  reg         [         4*3-1:0] lane;
  reg         [             3:0] used;
  reg         [             3:0] demand;
  reg         [             1:0] prefetch_enable;
  reg         [     2*KEY_W-1:0] prefetch_key;
  reg         [         2*2-1:0] prefetch_set;
  reg         [      WIDE_W-1:0] tap_x;
  reg         [      WIDE_W-1:0] tap_y;
  reg         [      WIDE_W-1:0] tap_byte;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [      WIDE_W-1:0] tap_col;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [      WIDE_W-1:0] tap_rowpos;
  reg         [      WIDE_W-1:0] first_byte;
  reg         [      WIDE_W-1:0] first_col;
  reg         [      WIDE_W-1:0] right_col;
  reg         [      WIDE_W-1:0] right_rowpos;
  reg         [      WIDE_W-1:0] below_limit;
  wire        [      WIDE_W-1:0] strip_last;
  wire        [      WIDE_W-1:0] height_wide;

  // COORDINATE FIFO
  // Two entries keep the ready of the coordinate port off the lookup logic.
  // The FIFO is cleared by job_start, so no coordinate is taken in that cycle.
  assign s_coord_ready = enable & ~coord_full & ~job_start;
  assign coord_pop = ~coord_empty & (~clamp_valid_reg | clamp_advance);
  assign {head_sx, head_sy, head_poison, head_eol, head_eof} = coord_head;

  asg_fifo #(
      .WIDTH(COORD_FIFO_W),
      .DEPTH(2)
  ) u_coord (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear | job_start),
      .push     (s_coord_valid & s_coord_ready),
      .push_data({s_coord_sx, s_coord_sy, s_coord_poison, s_coord_eol, s_coord_eof}),
      .pop      (coord_pop),
      .head_data(coord_head),
      .empty    (coord_empty),
      .full     (coord_full),
      .count    (coord_count)
  );

  // CLAMP
  // The integer part of a 12.4 coordinate is signed, so taps left of or above
  // the image clamp to its first column or row.
  assign ix = {{(WIDE_W - INT_W) {head_sx[`ASG_COORD_W-1]}}, head_sx[`ASG_COORD_W-1:FRAC_W]};
  assign iy = {{(WIDE_W - INT_W) {head_sy[`ASG_COORD_W-1]}}, head_sy[`ASG_COORD_W-1:FRAC_W]};
  assign x_last = $signed({{(WIDE_W - `ASG_WIDTH_W) {1'b0}}, par_src_width}) - 1;
  assign y_last = $signed({{(WIDE_W - `ASG_HEIGHT_W) {1'b0}}, par_height}) - 1;
  assign x0 = clamp_x(ix, x_last);
  assign x1 = clamp_x(ix + 1, x_last);
  assign y0 = clamp_y(iy, y_last);
  assign y1 = clamp_y(iy + 1, y_last);

  /* verilator lint_off UNUSEDSIGNAL */
  function [X_W-1:0] clamp_x;
    input signed [WIDE_W-1:0] pos;
    input signed [WIDE_W-1:0] last;
    reg [WIDE_W-1:0] value;
    begin
      if (pos < 0) begin
        value = {WIDE_W{1'b0}};
      end else if (pos > last) begin
        value = last;
      end else begin
        value = pos;
      end
      clamp_x = value[X_W-1:0];
    end
  endfunction

  function [Y_W-1:0] clamp_y;
    input signed [WIDE_W-1:0] pos;
    input signed [WIDE_W-1:0] last;
    reg [WIDE_W-1:0] value;
    begin
      if (pos < 0) begin
        value = {WIDE_W{1'b0}};
      end else if (pos > last) begin
        value = last;
      end else begin
        value = pos;
      end
      clamp_y = value[Y_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign clamp_load = coord_pop;
  assign clamp_advance = clamp_valid_reg & (~tap_valid_reg | m_tap_ready);

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      clamp_valid_reg <= 1'b0;
    end else if (clamp_load) begin
      clamp_valid_reg <= 1'b1;
    end else if (clamp_advance) begin
      clamp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (clamp_load) begin
      clamp_x0_reg     <= x0;
      clamp_x1_reg     <= x1;
      clamp_y0_reg     <= y0;
      clamp_y1_reg     <= y1;
      clamp_fx_reg     <= head_sx[FRAC_W-1:0];
      clamp_fy_reg     <= head_sy[FRAC_W-1:0];
      clamp_poison_reg <= head_poison;
      clamp_eol_reg    <= head_eol;
      clamp_eof_reg    <= head_eof;
    end
  end

  // STRIPS OF THE TAPS
  // Tap t is P00, P10, P01, P11 for t = 0 to 3: bit 0 picks x1, bit 1 picks y1.
  assign strip_last  = {{(WIDE_W - `ASG_STRIP_COLUMN_W) {1'b0}}, par_strip_last};
  assign height_wide = {{(WIDE_W - `ASG_HEIGHT_W) {1'b0}}, par_height};

  always @(*) begin : tap_strips
    integer t;
    integer s;
    key    = {(4 * KEY_W) {1'b0}};
    set    = {(4 * 2) {1'b0}};
    row    = {(4 * 3) {1'b0}};
    word   = {(4 * 4) {1'b0}};
    lane   = {(4 * 3) {1'b0}};
    used   = {1'b0, 1'b0, 1'b0, 1'b1};
    demand = 4'b0000;
    tap_x  = {WIDE_W{1'b0}};
    tap_y  = {WIDE_W{1'b0}};
    tap_byte = {WIDE_W{1'b0}};
    tap_col = {WIDE_W{1'b0}};
    tap_rowpos = {WIDE_W{1'b0}};
    for (t = 0; t < 4; t = t + 1) begin
      tap_x = {{(WIDE_W - X_W) {1'b0}}, (t % 2 == 1) ? clamp_x1_reg : clamp_x0_reg};
      tap_y = {{(WIDE_W - Y_W) {1'b0}}, (t / 2 == 1) ? clamp_y1_reg : clamp_y0_reg};
      tap_byte = par_pix12 ? (tap_x << 1) : tap_x;
      tap_col = tap_byte >> STRIP_BYTES_LOG;
      tap_rowpos = tap_y + {{(WIDE_W - 3) {1'b0}}, tap_col[2:0]};
      key[t*KEY_W+:KEY_W] = {
        tap_col[COL_W-1:0], tap_rowpos[BAND_W+STRIP_ROWS_LOG-1:STRIP_ROWS_LOG]
      };
      set[t*2+:2] = tap_col[1:0] + {tap_rowpos[STRIP_ROWS_LOG], 1'b0};
      row[t*3+:3] = tap_rowpos[STRIP_ROWS_LOG-1:0];
      word[t*4+:4] = tap_byte[STRIP_BYTES_LOG-1:WORD_BYTES_LOG];
      lane[t*3+:3] = tap_byte[WORD_BYTES_LOG-1:0];
    end
    used[1] = (clamp_fx_reg != 4'd0);
    used[2] = (clamp_fy_reg != 4'd0);
    used[3] = used[1] & used[2];

    // Each distinct strip is looked up once, by its first tap.
    for (t = 0; t < 4; t = t + 1) begin
      demand[t] = used[t];
      for (s = 0; s < t; s = s + 1) begin
        if (used[s] && key[s*KEY_W+:KEY_W] == key[t*KEY_W+:KEY_W]) begin
          demand[t] = 1'b0;
        end
      end
    end
  end

  // PREFETCH TARGETS
  // A prefetch of a strip that a tap uses never allocates, because the demand
  // step holds it already, so it is dropped here.
  always @(*) begin : prefetch_targets
    integer t;
    first_byte = par_pix12 ? ({{(WIDE_W - X_W) {1'b0}}, clamp_x0_reg} << 1)
                           : {{(WIDE_W - X_W) {1'b0}}, clamp_x0_reg};
    first_col = first_byte >> STRIP_BYTES_LOG;
    right_col = first_col + 1'b1;
    right_rowpos = {{(WIDE_W - Y_W) {1'b0}}, clamp_y0_reg}
                   + {{(WIDE_W - 3) {1'b0}}, right_col[2:0]};
    below_limit = height_wide - 1'b1 + {{(WIDE_W - 3) {1'b0}}, first_col[2:0]};
    prefetch_key[0+:KEY_W] = {
      right_col[COL_W-1:0], right_rowpos[BAND_W+STRIP_ROWS_LOG-1:STRIP_ROWS_LOG]
    };
    prefetch_key[KEY_W+:KEY_W] = {key[BAND_W+:COL_W], key[BAND_W-1:0] + 1'b1};
    prefetch_set[1:0] = right_col[1:0] + {right_rowpos[STRIP_ROWS_LOG], 1'b0};
    prefetch_set[3:2] = set[1:0] + 2'd2;
    prefetch_enable[0] = (first_reg || key[0+:KEY_W] != prev_key_reg) && (right_col <= strip_last);
    prefetch_enable[1] = (row[2:1] == 2'b11)
                    && ({{(WIDE_W - BAND_W) {1'b0}}, key[BAND_W-1:0]}
                        < (below_limit >> STRIP_ROWS_LOG));
    for (t = 1; t < 4; t = t + 1) begin
      if (used[t] && key[t*KEY_W+:KEY_W] == prefetch_key[0+:KEY_W]) begin
        prefetch_enable[0] = 1'b0;
      end
      if (used[t] && key[t*KEY_W+:KEY_W] == prefetch_key[KEY_W+:KEY_W]) begin
        prefetch_enable[1] = 1'b0;
      end
    end
  end

  // STRIP REGISTER
  assign tap_load = clamp_advance;

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      tap_valid_reg <= 1'b0;
      first_reg     <= 1'b1;
      prev_key_reg  <= {KEY_W{1'b0}};
    end else begin
      if (tap_load) begin
        tap_valid_reg <= 1'b1;
        first_reg     <= 1'b0;
        prev_key_reg  <= key[0+:KEY_W];
      end else if (m_tap_ready) begin
        tap_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tap_load) begin
      tap_key_reg         <= key;
      tap_set_reg         <= set;
      tap_row_reg         <= row;
      tap_word_reg        <= word;
      tap_lane_reg        <= lane;
      tap_used_reg        <= used;
      tap_demand_reg      <= demand;
      prefetch_enable_reg <= prefetch_enable;
      prefetch_key_reg    <= prefetch_key;
      prefetch_set_reg    <= prefetch_set;
      tap_fx_reg          <= clamp_fx_reg;
      tap_fy_reg          <= clamp_fy_reg;
      tap_poison_reg      <= clamp_poison_reg;
      tap_eol_reg         <= clamp_eol_reg;
      tap_eof_reg         <= clamp_eof_reg;
    end
  end

  assign m_tap_valid       = tap_valid_reg;
  assign m_tap_key         = tap_key_reg;
  assign m_tap_set         = tap_set_reg;
  assign m_tap_row         = tap_row_reg;
  assign m_tap_word        = tap_word_reg;
  assign m_tap_lane        = tap_lane_reg;
  assign m_tap_used        = tap_used_reg;
  assign m_tap_demand      = tap_demand_reg;
  assign m_prefetch_enable = prefetch_enable_reg;
  assign m_prefetch_key    = prefetch_key_reg;
  assign m_prefetch_set    = prefetch_set_reg;
  assign m_tap_fx          = tap_fx_reg;
  assign m_tap_fy          = tap_fy_reg;
  assign m_tap_poison      = tap_poison_reg;
  assign m_tap_eol         = tap_eol_reg;
  assign m_tap_eof         = tap_eof_reg;

endmodule
