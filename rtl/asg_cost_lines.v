// Descriptor line buffers and slot sequencer of the matching-cost unit.
`include "asg_defs.vh"

module asg_cost_lines #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter X_W       = $clog2(MAX_WIDTH) + 1,
    parameter Y_W       = `ASG_HEIGHT_W,
    parameter G_W       = (MAX_DISP / LANES > 1) ? $clog2(MAX_DISP / LANES) : 1,
    parameter SLOT_W    = 10 * `ASG_CENSUS_W + `ASG_GRADS_W + 6 + 3 * X_W + G_W + 17
) (
    input wire clk,
    input wire rst_n,
    input wire job_start,
    input wire job_clear,

    // job constants
    input wire [X_W-1:0] width_m1,
    input wire [Y_W-1:0] height_m1,
    input wire [G_W-1:0] groups_m1,
    input wire [    1:0] radius,

    // left descriptors
    input  wire                     s_dl_valid,
    output wire                     s_dl_ready,
    input  wire [`ASG_CENSUS_W-1:0] s_dl_data,
    input  wire [ `ASG_GRADS_W-1:0] s_dl_grads,
    input  wire                     s_dl_poison,

    // right descriptors
    input  wire                     s_dr_valid,
    output wire                     s_dr_ready,
    input  wire [`ASG_CENSUS_W-1:0] s_dr_data,
    input  wire                     s_dr_poison,

    // slots to the group pipeline
    output wire              m_slot_valid,
    input  wire              m_slot_pop,
    output wire [SLOT_W-1:0] m_slot_data,

    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam DESC_W = `ASG_CENSUS_W;
  localparam GRADS_W = `ASG_GRADS_W;
  localparam ROWS = 5;
  localparam LINES = 4;
  localparam LANES_LOG2 = $clog2(LANES);
  localparam ADDR_W = $clog2(MAX_WIDTH);
  localparam LEFT_W = DESC_W + 1 + GRADS_W;  // descriptor, poison, gradients
  localparam RIGHT_W = DESC_W + 1;  // descriptor, poison
  localparam MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;
  localparam USE_2P = (MIN_DISP / LANES) < 2;  // one group per pixel needs a second port
  localparam FIFO_DEPTH = 4;
  localparam FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam META_W = 4 + 3 * X_W + G_W + 17;
  localparam HEAD_W = 4 + 2 * X_W + G_W;  // metadata formed at the slot step

  // SLOT SEQUENCER
  // A slot is one column of the input raster, of the two flush rows or of the
  // two tail columns. Slot (yin, col) computes the vertical sums of output row
  // yin - 2 at column col and emits output pixel col - 2, so the lag is fixed
  // at two rows and two columns whatever the window.
  reg               run_reg;
  reg  [   Y_W-1:0] yin_reg;
  reg  [   X_W-1:0] col_reg;
  reg               tail_reg;
  reg               tail_last_reg;
  reg  [   G_W-1:0] krow_reg;
  reg  [   Y_W-1:0] yin_next;
  reg               tail_next;
  reg               in_row_next;
  reg  [  ROWS-1:0] clamp_next;
  reg               in_row_reg;
  reg  [  ROWS-1:0] clamp_reg;  // row above the last input row
  reg  [  ROWS-1:0] read_window_reg;

  wire              in_row;
  wire              row_end;
  wire              last_row;
  wire [   Y_W-1:0] yin_step;
  wire              step_in_row;
  wire [  ROWS-1:0] step_clamp;
  wire              compute;
  wire              emit;
  wire              need_slot;
  wire [   X_W-1:0] x_emit;
  wire              eol_emit;
  wire              eof_emit;
  wire              fire;
  wire              slot_ok;
  wire              credit_ok;
  wire              conflict;

  wire [  ROWS-1:0] live_row;
  wire [  ROWS-1:0] in_window;
  wire [2*ROWS-1:0] line_of_row;
  reg  [ LINES-1:0] read_line;

  localparam [X_W-1:0] X_TWO = 2;
  localparam [Y_W-1:0] Y_TWO = 2;

  // The row flags come from registers loaded with the next row, so the ready
  // outputs do not depend on height_m1 through a compare.
  assign in_row = in_row_reg;
  assign compute = (yin_reg >= Y_TWO) && !tail_reg;
  assign emit      = tail_reg || ((yin_reg >= Y_TWO) && (col_reg >= X_TWO)) ||
      ((yin_reg > Y_TWO) && (col_reg < X_TWO));
  assign need_slot = compute || emit;

  // emitted pixel
  assign x_emit    = tail_reg ? (width_m1 - 1'b1 + {{(X_W - 1) {1'b0}}, tail_last_reg}) :
                     (col_reg >= X_TWO) ? (col_reg - X_TWO) : (width_m1 - 1'b1 + col_reg);
  assign eol_emit = (x_emit == width_m1);
  assign eof_emit = tail_reg && tail_last_reg;

  // rows of the five-row window, offsets -2 to 2 of output row yin - 2
  genvar v;
  generate
    for (v = 0; v < ROWS; v = v + 1) begin : g_rows
      localparam [Y_W-1:0] BACK = ROWS - 1 - v;
      localparam integer DISTANCE = (v >= 2) ? v - 2 : 2 - v;
      localparam [1:0] DIST = DISTANCE[1:0];
      wire [    1:0] above_line;
      wire [Y_W-1:0] above_step;
      if (v == ROWS - 1) begin : g_newest
        assign above_line = yin_reg[1:0];
        assign above_step = yin_step;
      end else begin : g_older
        assign above_line = (yin_reg < BACK) ? 2'd0 : (yin_reg[1:0] - BACK[1:0]);
        assign above_step = (yin_step < BACK) ? {Y_W{1'b0}} : (yin_step - BACK);
      end
      if (v == 2) begin : g_centre
        assign in_window[v] = 1'b1;
      end else begin : g_outer
        assign in_window[v] = (DIST <= radius);
      end
      assign step_clamp[v]       = (above_step > height_m1);
      assign line_of_row[2*v+:2] = clamp_reg[v] ? height_m1[1:0] : above_line;
      assign live_row[v]         = in_row && (v == ROWS - 1);
    end
  endgenerate

  always @(*) begin : line_reads
    integer w;
    read_line = {LINES{1'b0}};
    for (w = 0; w < ROWS; w = w + 1) begin
      if (compute && read_window_reg[w] && !live_row[w]) begin
        read_line[line_of_row[2*w+:2]] = 1'b1;
      end
    end
  end

  // READ PIPELINE AND WRITE PORT
  reg                   p1_valid_reg;
  reg                   p1_write_reg;
  reg  [           1:0] p1_line_reg;
  reg  [    ADDR_W-1:0] p1_col_reg;
  reg  [    LEFT_W-1:0] p1_left_reg;
  reg  [   RIGHT_W-1:0] p1_right_reg;
  reg  [    HEAD_W-1:0] p1_head_reg;
  reg  [    2*ROWS-1:0] p1_line_of_row_reg;
  reg  [      ROWS-1:0] p1_live_reg;
  reg                   p1_compute_reg;

  reg                   p2_valid_reg;
  reg  [    LEFT_W-1:0] p2_left_reg;
  reg  [   RIGHT_W-1:0] p2_right_reg;
  reg  [    META_W-1:0] p2_meta_reg;
  reg  [    2*ROWS-1:0] p2_line_of_row_reg;
  reg  [      ROWS-1:0] p2_live_reg;
  reg                   p2_compute_reg;

  wire [FIFO_CNT_W-1:0] fifo_count;
  wire                  fifo_empty;

  assign credit_ok = ({1'b0, fifo_count} + p1_valid_reg + p2_valid_reg) < FIFO_DEPTH;

  // A one-port line cannot take the read of this slot in the cycle that
  // writes the previous live descriptor into the same line.
  generate
    if (USE_2P) begin : g_conflict_2p
      assign conflict = 1'b0;
    end else begin : g_conflict_1p
      assign conflict = p1_write_reg && read_line[p1_line_reg];
    end
  endgenerate

  assign slot_ok     = run_reg && (!need_slot || credit_ok) && !conflict;
  assign fire        = slot_ok && (!in_row || (s_dl_valid && s_dr_valid));
  assign s_dl_ready  = slot_ok && in_row && s_dr_valid;
  assign s_dr_ready  = slot_ok && in_row && s_dl_valid;

  // ROW COUNT
  assign row_end     = fire && !tail_reg && (col_reg == width_m1);

  assign last_row    = (yin_reg == height_m1 + Y_TWO);
  assign yin_step    = yin_reg + 1'b1;
  assign step_in_row = (yin_step <= height_m1);

  // The compares for the next row are made beside the row-end decision, not
  // after it, because both start at height_m1 and the chain missed setup.
  always @(*) begin
    yin_next    = yin_reg;
    tail_next   = tail_reg;
    in_row_next = in_row_reg;
    clamp_next  = clamp_reg;
    if (job_start) begin
      yin_next    = {Y_W{1'b0}};
      tail_next   = 1'b0;
      in_row_next = 1'b1;
      clamp_next  = {ROWS{1'b0}};
    end else if (row_end) begin
      if (last_row) begin
        tail_next   = 1'b1;
        in_row_next = 1'b0;
      end else begin
        yin_next    = yin_step;
        in_row_next = step_in_row;
        clamp_next  = step_clamp;
      end
    end
  end

  // The read decode takes the window rows from a register that lags radius by
  // a cycle. Compute is low for the first two rows of a job, so the lag never
  // reaches a read.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      yin_reg         <= {Y_W{1'b0}};
      tail_reg        <= 1'b0;
      in_row_reg      <= 1'b1;
      clamp_reg       <= {ROWS{1'b0}};
      read_window_reg <= {ROWS{1'b0}};
    end else begin
      yin_reg         <= yin_next;
      tail_reg        <= tail_next;
      in_row_reg      <= in_row_next;
      clamp_reg       <= clamp_next;
      read_window_reg <= in_window;
    end
  end

  // SEQUENCER STATE
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg       <= 1'b0;
      col_reg       <= {X_W{1'b0}};
      tail_last_reg <= 1'b0;
      krow_reg      <= {G_W{1'b0}};
    end else if (job_start) begin
      run_reg       <= 1'b1;
      col_reg       <= {X_W{1'b0}};
      tail_last_reg <= 1'b0;
      krow_reg      <= {G_W{1'b0}};
    end else if (fire) begin
      if (tail_reg) begin
        tail_last_reg <= 1'b1;
        if (tail_last_reg) begin
          run_reg <= 1'b0;
        end
      end else if (col_reg == width_m1) begin
        col_reg  <= {X_W{1'b0}};
        krow_reg <= {G_W{1'b0}};
      end else begin
        col_reg <= col_reg + 1'b1;
        if (col_reg[LANES_LOG2-1:0] == {LANES_LOG2{1'b1}}) begin
          krow_reg <= (krow_reg == groups_m1) ? {G_W{1'b0}} : krow_reg + 1'b1;
        end
      end
    end
  end

  // TAP INDICES AND FLAG RANGE
  // Tap u of output pixel x reads the vertical sums of column
  // clamp(x + u, 0, W - 1), which the slot pipeline holds (x + 2) - column
  // slots back. The right flag range is [lo, hi] in right columns. They are
  // formed from the emitted pixel of the first line stage, so the slot step
  // only forms the pixel number.
  wire [HEAD_W-1:0] head = {emit, eol_emit, eof_emit, compute, x_emit, col_reg, krow_reg};
  wire [       3:0] p1_flags;
  wire [   X_W-1:0] p1_x;
  wire [   X_W-1:0] p1_col;
  wire [   G_W-1:0] p1_krow;

  assign {p1_flags, p1_x, p1_col, p1_krow} = p1_head_reg;

  localparam [X_W:0] X_ONE_WIDE = 1;
  localparam [X_W:0] X_TWO_WIDE = 2;
  wire [X_W-1:0] radius_wide = {{(X_W - 2) {1'b0}}, radius};
  wire [X_W:0] x_plus2 = {1'b0, p1_x} + X_TWO_WIDE;
  wire [X_W:0] x_plus1 = {1'b0, p1_x} + X_ONE_WIDE;
  wire [2:0] x_past = p1_x[2:0] - width_m1[2:0] + 3'd2;
  wire [2:0] tap_m2 = (p1_x < X_TWO) ? x_plus2[2:0] : 3'd4;
  wire [2:0] tap_m1 = (p1_x == {X_W{1'b0}}) ? x_plus2[2:0] : 3'd3;
  wire [2:0] tap_0 = 3'd2;
  wire [2:0] tap_p1 = (x_plus1 > {1'b0, width_m1}) ? x_past : 3'd1;
  wire [2:0] tap_p2 = (x_plus2 > {1'b0, width_m1}) ? x_past : 3'd0;
  wire [14:0] taps = {tap_p2, tap_p1, tap_0, tap_m1, tap_m2};

  wire [X_W:0] x_plus_r = {1'b0, p1_x} + {1'b0, radius_wide};
  wire [    1:0] hi_idx = (x_plus_r > {1'b0, width_m1}) ? (x_plus2[1:0] - width_m1[1:0]) :
      (2'd2 - radius);
  wire [X_W-1:0] window_lo = (p1_x < radius_wide) ? {X_W{1'b0}} : (p1_x - radius_wide);
  wire [X_W-1:0] disp_max = {{(X_W - G_W - LANES_LOG2) {1'b0}}, groups_m1, {LANES_LOG2{1'b1}}};
  wire [X_W-1:0] reach = (p1_x < disp_max) ? p1_x : disp_max;
  wire [X_W-1:0] flag_lo = (window_lo < reach) ? {X_W{1'b0}} : (window_lo - reach);

  // slot metadata: emit, eol, eof, compute, x, col, lo, krow, taps, hi index
  wire [META_W-1:0] meta = {p1_flags, p1_x, p1_col, flag_lo, p1_krow, taps, hi_idx};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      p1_valid_reg <= 1'b0;
      p1_write_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= fire && need_slot;
      p1_write_reg <= fire && in_row;
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      p1_line_reg        <= yin_reg[1:0];
      p1_col_reg         <= col_reg[ADDR_W-1:0];
      p1_left_reg        <= {s_dl_grads, s_dl_poison, s_dl_data};
      p1_right_reg       <= {s_dr_poison, s_dr_data};
      p1_head_reg        <= head;
      p1_line_of_row_reg <= line_of_row;
      p1_live_reg        <= live_row & in_window;
      p1_compute_reg     <= compute;
    end
    if (p1_valid_reg) begin
      p2_left_reg        <= p1_left_reg;
      p2_right_reg       <= p1_right_reg;
      p2_meta_reg        <= meta;
      p2_line_of_row_reg <= p1_line_of_row_reg;
      p2_live_reg        <= p1_live_reg;
      p2_compute_reg     <= p1_compute_reg;
    end
  end

  // LINE RAMS
  wire [ LINES*LEFT_W-1:0] left_rdata;
  wire [LINES*RIGHT_W-1:0] right_rdata;
  wire [        LINES-1:0] left_rvalid;
  wire [        LINES-1:0] right_rvalid;
  wire [        LINES-1:0] left_corr;
  wire [        LINES-1:0] right_corr;
  wire [        LINES-1:0] left_uncorr;
  wire [        LINES-1:0] right_uncorr;

  genvar k;
  generate
    for (k = 0; k < LINES; k = k + 1) begin : g_line
      wire line_read = fire && read_line[k];
      wire line_write = p1_write_reg && (p1_line_reg == k);

      if (USE_2P) begin : g_2p
        asg_ram_2p #(
            .DEPTH(MAX_WIDTH),
            .WIDTH(LEFT_W)
        ) u_left (
            .clk   (clk),
            .rst_n (rst_n),
            .wen   (line_write),
            .waddr (p1_col_reg),
            .wdata (p1_left_reg),
            .ren   (line_read),
            .raddr (col_reg[ADDR_W-1:0]),
            .rdata (left_rdata[k*LEFT_W+:LEFT_W]),
            .rvalid(left_rvalid[k]),
            .corr  (left_corr[k]),
            .uncorr(left_uncorr[k])
        );

        asg_ram_2p #(
            .DEPTH(MAX_WIDTH),
            .WIDTH(RIGHT_W)
        ) u_right (
            .clk   (clk),
            .rst_n (rst_n),
            .wen   (line_write),
            .waddr (p1_col_reg),
            .wdata (p1_right_reg),
            .ren   (line_read),
            .raddr (col_reg[ADDR_W-1:0]),
            .rdata (right_rdata[k*RIGHT_W+:RIGHT_W]),
            .rvalid(right_rvalid[k]),
            .corr  (right_corr[k]),
            .uncorr(right_uncorr[k])
        );
      end else begin : g_1p
        wire [ADDR_W-1:0] line_addr = line_write ? p1_col_reg : col_reg[ADDR_W-1:0];

        asg_ram_1p #(
            .DEPTH(MAX_WIDTH),
            .WIDTH(LEFT_W)
        ) u_left (
            .clk   (clk),
            .rst_n (rst_n),
            .en    (line_read || line_write),
            .we    (line_write),
            .addr  (line_addr),
            .wdata (p1_left_reg),
            .rdata (left_rdata[k*LEFT_W+:LEFT_W]),
            .rvalid(left_rvalid[k]),
            .corr  (left_corr[k]),
            .uncorr(left_uncorr[k])
        );

        asg_ram_1p #(
            .DEPTH(MAX_WIDTH),
            .WIDTH(RIGHT_W)
        ) u_right (
            .clk   (clk),
            .rst_n (rst_n),
            .en    (line_read || line_write),
            .we    (line_write),
            .addr  (line_addr),
            .wdata (p1_right_reg),
            .rdata (right_rdata[k*RIGHT_W+:RIGHT_W]),
            .rvalid(right_rvalid[k]),
            .corr  (right_corr[k]),
            .uncorr(right_uncorr[k])
        );
      end
    end
  endgenerate

  // SECDED EVENTS
  reg [`ASG_ECC_CNT_W-1:0] corr_sum;
  reg [`ASG_ECC_CNT_W-1:0] uncorr_sum;

  always @(*) begin : ecc_events
    integer n;
    corr_sum   = {`ASG_ECC_CNT_W{1'b0}};
    uncorr_sum = {`ASG_ECC_CNT_W{1'b0}};
    for (n = 0; n < LINES; n = n + 1) begin
      corr_sum = corr_sum + (left_rvalid[n] && left_corr[n]) + (right_rvalid[n] && right_corr[n]);
      uncorr_sum = uncorr_sum + (left_rvalid[n] && left_uncorr[n]) +
          (right_rvalid[n] && right_uncorr[n]);
    end
  end

  // The counts load on every edge, the clear cycle included, so that a read
  // completing as the job is cleared is still counted. The clock enable unit
  // ignores them in a cycle whose edge did not reach this unit.
  reg [`ASG_ECC_CNT_W-1:0] corr_cnt_reg;
  reg [`ASG_ECC_CNT_W-1:0] uncorr_cnt_reg;

  always @(posedge clk) begin
    corr_cnt_reg   <= corr_sum;
    uncorr_cnt_reg <= uncorr_sum;
  end

  assign ecc_corr_cnt   = corr_cnt_reg;
  assign ecc_uncorr_cnt = uncorr_cnt_reg;

  // SLOT ASSEMBLY
  // An uncorrectable line read gives an all-zero descriptor with its poison
  // set, so the flag logic treats it like a poisoned census descriptor.
  reg [ROWS*DESC_W-1:0] left_rows;
  reg [ROWS*DESC_W-1:0] right_rows;
  reg [    GRADS_W-1:0] centre_grads;
  reg                   left_poison;
  reg                   right_poison;
  reg [     LEFT_W-1:0] left_word;
  reg [    RIGHT_W-1:0] right_word;
  reg [            1:0] src;

  always @(*) begin : slot_rows
    integer r;
    left_poison  = 1'b0;
    right_poison = 1'b0;
    centre_grads = {GRADS_W{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      src = p2_line_of_row_reg[2*r+:2];
      if (p2_live_reg[r]) begin
        left_word  = p2_left_reg;
        right_word = p2_right_reg;
      end else begin
        left_word  = left_rdata[src*LEFT_W+:LEFT_W];
        right_word = right_rdata[src*RIGHT_W+:RIGHT_W];
        if (left_rvalid[src] && left_uncorr[src]) begin
          left_word = {{(LEFT_W - DESC_W - 1) {1'b0}}, 1'b1, {DESC_W{1'b0}}};
        end
        if (right_rvalid[src] && right_uncorr[src]) begin
          right_word = {1'b1, {DESC_W{1'b0}}};
        end
      end
      if (!p2_compute_reg || !(((r >= 2) ? (r - 2) : (2 - r)) <= radius)) begin
        left_word  = {LEFT_W{1'b0}};
        right_word = {RIGHT_W{1'b0}};
      end
      left_rows[r*DESC_W+:DESC_W]  = left_word[DESC_W-1:0];
      right_rows[r*DESC_W+:DESC_W] = right_word[DESC_W-1:0];
      left_poison                  = left_poison | left_word[DESC_W];
      right_poison                 = right_poison | right_word[DESC_W];
      if (r == 2) begin
        centre_grads = left_word[LEFT_W-1:DESC_W+1];
      end
    end
  end

  // SLOT FIFO
  wire [SLOT_W-1:0] slot_word = {
    left_rows, right_rows, centre_grads, left_poison, right_poison, p2_meta_reg
  };

  // The issue credit covers the FIFO level, so its full flag is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  asg_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .push     (p2_valid_reg),
      .push_data(slot_word),
      .pop      (m_slot_pop),
      .head_data(m_slot_data),
      .empty    (fifo_empty),
      .full     (),
      .count    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_slot_valid = !fifo_empty;

endmodule
