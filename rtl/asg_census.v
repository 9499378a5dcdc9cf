// 9x7 census transform of one camera, with the path gradients of the left camera.
`include "asg_defs.vh"

module asg_census #(
    parameter MAX_WIDTH = 1024,
    parameter LEFT      = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_start,
    input  wire                      job_clear,
    input  wire [  `ASG_WIDTH_W-1:0] par_width,
    input  wire [ `ASG_HEIGHT_W-1:0] par_height,
    input  wire [ `ASG_THRESH_W-1:0] par_thresh,
    // pixels
    input  wire                      s_pix_valid,
    output wire                      s_pix_ready,
    input  wire [    `ASG_PIX_W-1:0] s_pix_data,
    input  wire                      s_pix_poison,
    input  wire                      s_pix_eol,
    input  wire                      s_pix_eof,
    // descriptors
    output wire                      m_desc_valid,
    input  wire                      m_desc_ready,
    output wire [ `ASG_CENSUS_W-1:0] m_desc_data,
    output wire [  `ASG_GRADS_W-1:0] m_desc_grads,
    output wire                      m_desc_poison,
    output wire                      m_desc_eol,
    output wire                      m_desc_eof,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam H_W = `ASG_HEIGHT_W;
  localparam PIX_W = `ASG_PIX_W + 1;
  localparam ROWS = 7;
  localparam LINES = 6;
  localparam LINE_WORDS = (MAX_WIDTH + 3) / 4;
  localparam WORD_AW = $clog2(LINE_WORDS);
  localparam SRC_W = 3;
  localparam SRC_BUS_W = ROWS * SRC_W;
  localparam [SRC_W-1:0] SRC_INPUT = 3'd6;
  localparam [SRC_W-1:0] SRC_NONE = 3'd7;
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = 3;
  localparam OUT_W = `ASG_CENSUS_W + `ASG_GRADS_W + 3;
  localparam [X_W-1:0] EDGE_COLS = 4;

  // PASS SOURCES
  // Pass p forms the columns of rows p-6 to p, clamped into the image, and
  // emits the output row p-3. Row r lives in line r mod 6 once written. Passes
  // H to H+2 replay the bottom row from its line, and pass H+3 only pushes the
  // last four outputs out of the window. The height enters only through the
  // distance H + 5 - p, so every compare is against a small constant.
  function [SRC_BUS_W-1:0] pass_sources;
    input [H_W-1:0] pass;
    input [2:0] pass_mod6;
    input [H_W:0] left;  // H + 5 - pass, or 0 past that
    integer k;
    reg [3:0] line;
    begin
      for (k = 0; k < ROWS; k = k + 1) begin
        if (left < 3) begin
          pass_sources[k*SRC_W+:SRC_W] = SRC_NONE;
        end else if ({1'b0, pass} < LINES[H_W:0] - k[H_W:0]) begin
          pass_sources[k*SRC_W+:SRC_W] = (pass == {H_W{1'b0}}) ? SRC_INPUT : 3'd0;
        end else if (left < k[H_W:0]) begin
          line = {1'b0, pass_mod6} + left[3:0];
          line = (line >= 4'd6) ? line - 4'd6 : line;
          pass_sources[k*SRC_W+:SRC_W] = line[2:0];
        end else if (k == ROWS - 1) begin
          pass_sources[k*SRC_W+:SRC_W] = SRC_INPUT;
        end else begin
          line = {1'b0, pass_mod6} + k[3:0];
          line = (line >= 4'd6) ? line - 4'd6 : line;
          pass_sources[k*SRC_W+:SRC_W] = line[2:0];
        end
      end
    end
  endfunction

  function [LINES-1:0] lines_needed;
    input [SRC_BUS_W-1:0] sources;
    integer k;
    begin
      lines_needed = {LINES{1'b0}};
      for (k = 0; k < ROWS; k = k + 1) begin
        if (sources[k*SRC_W+:SRC_W] < LINES) begin
          lines_needed[sources[k*SRC_W+:SRC_W]] = 1'b1;
        end
      end
    end
  endfunction

  // The width is at most MAX_WIDTH and the pixel markers are checked by the
  // bound assertions, so these inputs are partly unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire input_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign input_unused = (^par_width[`ASG_WIDTH_W-1:X_W]) ^ s_pix_eol ^ s_pix_eof;

  // JOB PARAMETERS
  // Copied at job_start, so that no path of a running job starts at the
  // parameter ports. The copies are used from the cycle after job_start on.
  wire [X_W-1:0] width_x = par_width[X_W-1:0];
  wire [X_W-1:0] prefetch_back = (width_x[1:0] == 2'd2) ? EDGE_COLS : EDGE_COLS - 1'b1;
  wire [H_W:0] height_tail = {1'b0, par_height} + 3;
  wire [H_W:0] height_bottom = {1'b0, par_height} + 5;
  reg [H_W-1:0] height_reg;
  reg [H_W:0] tail_reg;  // H + 3
  reg [X_W-1:0] last_x_reg;
  reg [X_W-1:0] prefetch_x_reg;
  reg [`ASG_THRESH_W-1:0] thresh_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      height_reg     <= {H_W{1'b0}};
      tail_reg       <= {(H_W + 1) {1'b1}};  // never a pass count
      last_x_reg     <= {X_W{1'b0}};
      prefetch_x_reg <= {X_W{1'b0}};
      thresh_reg     <= {`ASG_THRESH_W{1'b0}};
    end else if (job_start) begin
      height_reg     <= par_height;
      tail_reg       <= height_tail;
      last_x_reg     <= width_x - 1'b1;
      prefetch_x_reg <= width_x - prefetch_back;
      thresh_reg     <= par_thresh;
    end
  end

  // COLUMN FORMER STATE
  reg run_reg;
  reg [H_W-1:0] pass_reg;
  reg [2:0] pass_mod6_reg;
  reg [X_W-1:0] col_reg;
  reg [SRC_BUS_W-1:0] src_reg;
  reg [SRC_BUS_W-1:0] src_next_reg;  // sources of the following pass
  reg input_pass_reg;  // the pass takes input pixels

  wire [X_W-1:0] last_x = last_x_reg;
  wire [X_W-3:0] last_word = last_x[X_W-1:2];
  reg [SRC_BUS_W-1:0] src_ahead_reg;  // sources of the pass after next
  wire [2:0] mod6_plus1 = (pass_mod6_reg == 3'd5) ? 3'd0 : pass_mod6_reg + 1'b1;
  reg tail_pass_reg;  // pass H+3
  reg [H_W-1:0] pass_plus1_reg;
  wire input_pass = input_pass_reg;
  wire tail_pass = tail_pass_reg;
  wire col_last = tail_pass ? (col_reg == EDGE_COLS - 1'b1) : (col_reg == last_x);
  wire col_early = (col_reg < EDGE_COLS);
  wire [H_W-1:0] row_of_item = col_early ? pass_reg - 1'b1 : pass_reg;

  // OUTPUT SPACE
  // A column step is taken only while the output queue has room for every
  // item in the window pipeline, so a stall stops the column former before
  // any RAM access and nothing in flight is dropped.
  wire [OUT_CNT_W-1:0] out_count;
  wire [1:0] pipe_count;
  wire [OUT_CNT_W-1:0] out_committed = out_count + {1'b0, pipe_count};
  wire space_ok = (out_committed < OUT_DEPTH);
  wire step = run_reg & space_ok & (~input_pass | s_pix_valid);

  assign s_pix_ready = run_reg & space_ok & input_pass;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg       <= 1'b0;
      pass_reg      <= {H_W{1'b0}};
      pass_mod6_reg <= 3'd0;
      col_reg       <= {X_W{1'b0}};
      src_reg       <= {SRC_BUS_W{1'b1}};
      src_next_reg  <= {SRC_BUS_W{1'b1}};
    end else if (job_start) begin
      run_reg       <= 1'b1;
      pass_reg      <= {H_W{1'b0}};
      pass_mod6_reg <= 3'd0;
      col_reg       <= {X_W{1'b0}};
      src_reg       <= pass_sources({H_W{1'b0}}, 3'd0, height_bottom);
      src_next_reg  <= pass_sources({{(H_W - 1) {1'b0}}, 1'b1}, 3'd1, height_bottom - 1'b1);
    end else if (step) begin
      if (col_last) begin
        col_reg       <= {X_W{1'b0}};
        pass_reg      <= pass_plus1_reg;
        pass_mod6_reg <= mod6_plus1;
        src_reg       <= src_next_reg;
        src_next_reg  <= src_ahead_reg;
        if (tail_pass) begin
          run_reg <= 1'b0;
        end
      end else begin
        col_reg <= col_reg + 1'b1;
      end
    end
  end

  // INPUT PASS FLAG
  // Loaded with the pass count rather than compared after it, so that the
  // ready output and the line address do not wait for the height compare.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      input_pass_reg <= 1'b0;
    end else if (job_start) begin
      input_pass_reg <= (par_height != {`ASG_HEIGHT_W{1'b0}});
    end else if (step && col_last) begin
      input_pass_reg <= (pass_plus1_reg < height_reg);
    end
  end

  // NEXT PASS, FORMED AHEAD
  // The next pass count, the sources of the pass after next and the tail flag
  // are registered from the pass count, which holds for a whole row. They lag
  // a new pass by one cycle, while the column count is 0 and col_last is low
  // either way. The pass after next and its distance to H + 5 are counted
  // along with the pass count, so the sources start from counters of their own.
  reg [H_W-1:0] ahead_pass_reg;  // pass count + 2
  reg [H_W:0] ahead_left_reg;  // H + 3 - pass count, down to 0
  wire [2:0] mod6_plus2 = (pass_mod6_reg >= 3'd4) ? pass_mod6_reg - 3'd4 : pass_mod6_reg + 3'd2;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ahead_pass_reg <= {{(H_W - 2) {1'b0}}, 2'd2};
      ahead_left_reg <= {(H_W + 1) {1'b0}};
    end else if (job_start) begin
      ahead_pass_reg <= {{(H_W - 2) {1'b0}}, 2'd2};
      ahead_left_reg <= height_tail;
    end else if (step && col_last) begin
      ahead_pass_reg <= ahead_pass_reg + 1'b1;
      if (ahead_left_reg != {(H_W + 1) {1'b0}}) begin
        ahead_left_reg <= ahead_left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pass_reg  <= 1'b0;
      pass_plus1_reg <= {{(H_W - 1) {1'b0}}, 1'b1};
      src_ahead_reg  <= {SRC_BUS_W{1'b1}};
    end else begin
      pass_plus1_reg <= pass_reg + 1'b1;
      tail_pass_reg  <= ({1'b0, pass_reg} == tail_reg);
      src_ahead_reg  <= pass_sources(ahead_pass_reg, mod6_plus2, ahead_left_reg);
    end
  end

  // LINES
  wire [LINES*PIX_W-1:0] line_pix;
  wire [      PIX_W-1:0] in_pix = {s_pix_poison, s_pix_data};

  asg_census_lines #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_lines (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .step          (step),
      .col_phase     (col_reg[1:0]),
      .col_word      (col_reg[WORD_AW+1:2]),
      .col_last      (col_last),
      .col_prefetch  (col_reg == prefetch_x_reg),
      .col_has_next  (col_reg[X_W-1:2] < last_word),
      .need_cur      (lines_needed(src_reg)),
      .need_next     (lines_needed(src_next_reg)),
      .write_en      (input_pass),
      .write_line    (pass_mod6_reg),
      .in_pix        (in_pix),
      .line_pix      (line_pix),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // COLUMN VECTOR
  reg [ROWS*PIX_W-1:0] col_pixels;

  always @(*) begin : column_select
    integer k;
    reg [SRC_W-1:0] src;
    for (k = 0; k < ROWS; k = k + 1) begin
      src = src_reg[k*SRC_W+:SRC_W];
      case (src)
        3'd0: col_pixels[k*PIX_W+:PIX_W] = line_pix[0*PIX_W+:PIX_W];
        3'd1: col_pixels[k*PIX_W+:PIX_W] = line_pix[1*PIX_W+:PIX_W];
        3'd2: col_pixels[k*PIX_W+:PIX_W] = line_pix[2*PIX_W+:PIX_W];
        3'd3: col_pixels[k*PIX_W+:PIX_W] = line_pix[3*PIX_W+:PIX_W];
        3'd4: col_pixels[k*PIX_W+:PIX_W] = line_pix[4*PIX_W+:PIX_W];
        3'd5: col_pixels[k*PIX_W+:PIX_W] = line_pix[5*PIX_W+:PIX_W];
        SRC_INPUT: col_pixels[k*PIX_W+:PIX_W] = in_pix;
        default: col_pixels[k*PIX_W+:PIX_W] = {PIX_W{1'b0}};
      endcase
    end
  end

  // OUTPUT POSITION
  // The item of column c emits output x = c - 4 of this pass, or for c < 4
  // output x = W - 4 + c of the previous pass.
  wire       col_emit = (row_of_item >= 3) && ({1'b0, row_of_item} < tail_reg)
                        && !(col_early && pass_reg == {H_W{1'b0}});
  wire [X_W-1:0] left_dist = col_reg - EDGE_COLS;
  wire [2:0] col_left = (!col_early && left_dist < EDGE_COLS) ? left_dist[2:0] : 3'd4;
  wire [2:0] col_right = col_early ? 3'd3 - col_reg[2:0] : 3'd4;
  wire col_eol = (col_reg == EDGE_COLS - 1'b1);
  wire col_eof = col_eol & tail_pass;

  // WINDOW
  wire win_valid;
  wire [`ASG_CENSUS_W-1:0] win_desc;
  wire [`ASG_GRADS_W-1:0] win_grads;
  wire win_poison;
  wire win_eol;
  wire win_eof;

  asg_census_window #(
      .LEFT(LEFT)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_clear (job_clear),
      .par_thresh(thresh_reg),
      .step      (step),
      .col_pixels(col_pixels),
      .col_emit  (col_emit),
      .col_left  (col_left),
      .col_right (col_right),
      .col_eol   (col_eol),
      .col_eof   (col_eof),
      .m_valid   (win_valid),
      .m_desc    (win_desc),
      .m_grads   (win_grads),
      .m_poison  (win_poison),
      .m_eol     (win_eol),
      .m_eof     (win_eof),
      .pipe_count(pipe_count)
  );

  // OUTPUT QUEUE
  wire out_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;  // bounded through out_committed
  /* verilator lint_on UNUSEDSIGNAL */

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .push     (win_valid),
      .push_data({win_eof, win_eol, win_poison, win_grads, win_desc}),
      .pop      (m_desc_valid & m_desc_ready),
      .head_data({m_desc_eof, m_desc_eol, m_desc_poison, m_desc_grads, m_desc_data}),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign m_desc_valid = ~out_empty;

endmodule
