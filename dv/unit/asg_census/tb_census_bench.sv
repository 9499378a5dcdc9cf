// One asg_census instance with its pixel driver, descriptor checker and behavioural census model.
`include "asg_defs.vh"

module tb_census_bench #(
    parameter int MAX_WIDTH = 1024,
    parameter int LEFT      = 1,
    parameter int SEED      = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam longint WATCHDOG = 200_000;
  localparam int LINES = 6;
  localparam int LANES = 4;
  localparam int LINE_AW = $clog2((MAX_WIDTH + LANES - 1) / LANES);

  // DUT PORTS
  logic                      rst_n = 1'b0;
  logic                      job_start = 1'b0;
  logic                      job_clear = 1'b0;
  logic [  `ASG_WIDTH_W-1:0] par_width = '0;
  logic [ `ASG_HEIGHT_W-1:0] par_height = '0;
  logic [ `ASG_THRESH_W-1:0] par_thresh = '0;
  logic                      s_pix_valid = 1'b0;
  logic                      s_pix_ready;
  logic [    `ASG_PIX_W-1:0] s_pix_data = '0;
  logic                      s_pix_poison = 1'b0;
  logic                      s_pix_eol = 1'b0;
  logic                      s_pix_eof = 1'b0;
  logic                      m_desc_valid;
  logic                      m_desc_ready = 1'b0;
  logic [ `ASG_CENSUS_W-1:0] m_desc_data;
  logic [  `ASG_GRADS_W-1:0] m_desc_grads;
  logic                      m_desc_poison;
  logic                      m_desc_eol;
  logic                      m_desc_eof;
  logic [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  logic [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  asg_census #(
      .MAX_WIDTH(MAX_WIDTH),
      .LEFT     (LEFT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_thresh    (par_thresh),
      .s_pix_valid   (s_pix_valid),
      .s_pix_ready   (s_pix_ready),
      .s_pix_data    (s_pix_data),
      .s_pix_poison  (s_pix_poison),
      .s_pix_eol     (s_pix_eol),
      .s_pix_eof     (s_pix_eof),
      .m_desc_valid  (m_desc_valid),
      .m_desc_ready  (m_desc_ready),
      .m_desc_data   (m_desc_data),
      .m_desc_grads  (m_desc_grads),
      .m_desc_poison (m_desc_poison),
      .m_desc_eol    (m_desc_eol),
      .m_desc_eof    (m_desc_eof),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // IMAGE
  int     width;
  int     height;
  int     img             [];
  bit     img_poison      [];
  // line word with a stored double error: image row and word of four columns
  int     bad_row = -1;
  int     bad_word = -1;

  // STIMULUS SETTINGS
  int     valid_pct = 100;
  int     ready_pct = 100;

  // RUN STATE
  bit     running = 1'b0;
  int     in_idx;
  int     out_idx;
  bit     saw_eof;
  int     corr_seen;
  int     uncorr_seen;
  longint cycle = 0;

  // BEHAVIOURAL MODEL
  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int pix(int x, int y);
    return img[clampi(y, 0, height-1)*width+clampi(x, 0, width-1)];
  endfunction

  // A pixel of window row yy is read from a line in every pass but its own,
  // and the pass of output row y brings row y + 3 from the input.
  function automatic bit pix_poisoned(int x, int y, int out_y);
    int cx;
    int cy;
    cx = clampi(x, 0, width - 1);
    cy = clampi(y, 0, height - 1);
    if (img_poison[cy*width+cx]) return 1'b1;
    if (cy == bad_row && cx / LANES == bad_word && cy != out_y + 3) return 1'b1;
    return 1'b0;
  endfunction

  task automatic expected(input int x, input int y, output logic [61:0] desc,
                          output logic [47:0] grads, output bit poison);
    int c;
    int k;
    c      = pix(x, y);
    k      = 0;
    poison = 1'b0;
    desc   = '0;
    for (int dy = -3; dy <= 3; dy++) begin
      for (int dx = -4; dx <= 4; dx++) begin
        if (pix_poisoned(x + dx, y + dy, y)) poison = 1'b1;
        if (dy != 0 || dx != 0) begin
          desc[k] = pix(x + dx, y + dy) > c + int'(par_thresh);
          k++;
        end
      end
    end
    grads = '0;
    if (LEFT != 0) begin
      grads[11:0]  = 12'(abs_diff(c, pix(x - 1, y)));
      grads[23:12] = 12'(abs_diff(c, pix(x - 1, y - 1)));
      grads[35:24] = 12'(abs_diff(c, pix(x, y - 1)));
      grads[47:36] = 12'(abs_diff(c, pix(x + 1, y - 1)));
    end
    if (poison) begin
      desc  = '0;
      grads = '0;
    end
  endtask

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!running) begin
      s_pix_valid <= 1'b0;
    end else begin
      int idx;
      idx = in_idx;
      if (s_pix_valid && s_pix_ready) idx++;
      in_idx = idx;
      if (idx < width * height && (s_pix_valid && !s_pix_ready || $urandom_range(
              99
          ) < valid_pct)) begin
        s_pix_valid  <= 1'b1;
        s_pix_data   <= 12'(img[idx]);
        s_pix_poison <= img_poison[idx];
        s_pix_eol    <= (idx % width == width - 1);
        s_pix_eof    <= (idx == width * height - 1);
      end else begin
        s_pix_valid <= 1'b0;
      end
    end
  end

  // CHECKER
  always @(posedge clk) begin
    if (running) begin
      if (m_desc_valid && m_desc_ready) begin
        logic [61:0] exp_desc;
        logic [47:0] exp_grads;
        bit exp_poison;
        int x;
        int y;
        x = out_idx % width;
        y = out_idx / width;
        expected(x, y, exp_desc, exp_grads, exp_poison);
        if (saw_eof) begin
          $error("bench %0d: descriptor after the end of frame", LEFT);
          errors++;
        end else if (m_desc_data !== exp_desc || m_desc_grads !== exp_grads ||
                     m_desc_poison !== exp_poison || m_desc_eol !== (x == width - 1) ||
                     m_desc_eof !== (out_idx == width * height - 1)) begin
          $error(
              "bench %0d W=%0d H=%0d pixel (%0d, %0d): desc %h grads %h poison %0d eol %0d eof %0d, expected %h %h %0d",
              LEFT, width, height, x, y, m_desc_data, m_desc_grads, m_desc_poison, m_desc_eol,
              m_desc_eof, exp_desc, exp_grads, exp_poison);
          errors++;
        end
        if (m_desc_eof) saw_eof = 1'b1;
        out_idx++;
      end
      m_desc_ready <= ($urandom_range(99) < ready_pct);
      corr_seen += int'(ecc_corr_cnt);
      uncorr_seen += int'(ecc_uncorr_cnt);
    end else begin
      m_desc_ready <= 1'b0;
    end
  end

  // INJECTION
  // Row r is the n-th write of line r mod 6, n = r / 6 + 1.
  task automatic arm_line(input int row, input int word, input logic [58:0] mask);
    int writes;
    writes = row / LINES + 1;
    case (row % LINES)
      0: dut.u_lines.g_line[0].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
      1: dut.u_lines.g_line[1].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
      2: dut.u_lines.g_line[2].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
      3: dut.u_lines.g_line[3].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
      4: dut.u_lines.g_line[4].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
      default: dut.u_lines.g_line[5].u_ram.arm_flip(word[LINE_AW-1:0], writes, mask);
    endcase
  endtask

  // Passes p = r + 1 .. min(r + 6, H + 2) each read the stored row once.
  function automatic int reads_of_row(int row);
    return ((row + 6 < height + 2) ? row + 6 : height + 2) - row;
  endfunction

  task automatic start_frame();
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    running = 1'b1;
  endtask

  // ONE FRAME
  task automatic run_frame(input int w, input int h, input int bits, input int thresh,
                           input int poison_count, input int flip_row, input int flip_word,
                           input int flip_bits, input bit full_rate);
    longint start;
    longint cycles;
    int exp_corr;
    int exp_uncorr;
    width = w;
    height = h;
    img = new[w * h];
    img_poison = new[w * h];
    foreach (img[i]) begin
      // smooth ramps with noise, so that both census outcomes are common
      img[i] = ((i % w) * 3 + (i / w) * 5 + $urandom_range(bits == 8 ? 40 : 600)) % (1 << bits);
      img_poison[i] = 1'b0;
    end
    for (int i = 0; i < poison_count; i++) img_poison[$urandom_range(w*h-1)] = 1'b1;
    bad_row = (flip_bits == 2) ? flip_row : -1;
    bad_word = (flip_bits == 2) ? flip_word : -1;
    exp_corr = (flip_bits == 1) ? reads_of_row(flip_row) : 0;
    exp_uncorr = (flip_bits == 2) ? reads_of_row(flip_row) : 0;
    if (flip_bits != 0) begin
      arm_line(flip_row, flip_word, (flip_bits == 2) ? 59'h0_0100_0000_0001 : 59'h400_0000);
    end
    par_width   = 16'(w);
    par_height  = 16'(h);
    par_thresh  = 12'(thresh);
    valid_pct   = full_rate ? 100 : 70;
    ready_pct   = full_rate ? 100 : 65;
    in_idx      = 0;
    out_idx     = 0;
    saw_eof     = 1'b0;
    corr_seen   = 0;
    uncorr_seen = 0;
    start_frame();
    start   = cycle;
    while (!saw_eof) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        $fatal(1, "bench %0d: watchdog at input %0d output %0d", LEFT, in_idx, out_idx);
      end
    end
    cycles = cycle - start;
    repeat (20) @(posedge clk);
    running = 1'b0;
    if (out_idx != w * h || in_idx != w * h) begin
      $error("bench %0d: %0d inputs and %0d outputs for %0d pixels", LEFT, in_idx, out_idx, w * h);
      errors++;
    end
    if (corr_seen != exp_corr || uncorr_seen != exp_uncorr) begin
      $error("bench %0d: SECDED counts %0d/%0d, expected %0d/%0d", LEFT, corr_seen, uncorr_seen,
             exp_corr, exp_uncorr);
      errors++;
    end
    // At full rate the frame takes its W (H + 3) column steps and a short pipeline.
    if (full_rate && cycles > longint'(w) * longint'(h + 3) + 12) begin
      $error("bench %0d: %0d cycles at full rate for W=%0d H=%0d", LEFT, cycles, w, h);
      errors++;
    end
    $display("bench %0d W=%0d H=%0d bits=%0d T=%0d poison=%0d flip=%0d@(%0d,%0d): %0d cycles",
             LEFT, w, h, bits, thresh, poison_count, flip_bits, flip_row, flip_word, cycles);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // ABORTED FRAME
  // The frame is cut by job_clear or by reset after the given number of
  // cycles; descriptors seen before the cut are still checked.
  task automatic abort_frame(input int w, input int h, input int cut, input bit by_reset);
    width = w;
    height = h;
    img = new[w * h];
    img_poison = new[w * h];
    foreach (img[i]) begin
      img[i] = $urandom_range(255);
      img_poison[i] = 1'b0;
    end
    bad_row    = -1;
    bad_word   = -1;
    par_width  = 16'(w);
    par_height = 16'(h);
    par_thresh = 12'(3);
    valid_pct  = 80;
    ready_pct  = 80;
    in_idx     = 0;
    out_idx    = 0;
    saw_eof    = 1'b0;
    start_frame();
    repeat (cut) @(posedge clk);
    running = 1'b0;
    if (by_reset) begin
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
    end else begin
      job_clear <= 1'b1;
    end
    @(posedge clk);
    rst_n     <= 1'b1;
    job_clear <= 1'b0;
    repeat (2) @(posedge clk);
    if (m_desc_valid !== 1'b0 || s_pix_ready !== 1'b0) begin
      $error("bench %0d: unit not idle after the cut", LEFT);
      errors++;
    end
    $display("bench %0d W=%0d H=%0d cut after %0d cycles by %s at output %0d", LEFT, w, h, cut,
             by_reset ? "reset" : "job_clear", out_idx);
  endtask

  // FRAME CLEARED AT AN EVENT
  // The frame is cut by job_clear in the cycle that decodes the first read of
  // the flipped word. Every decoded event, the one of the clear cycle
  // included, must reach the count outputs exactly once.
  task automatic clear_at_event_frame(input int w, input int h, input int flip_row,
                                      input int flip_word, input int flip_bits);
    int decoded_corr;
    int decoded_uncorr;
    longint start;
    width = w;
    height = h;
    img = new[w * h];
    img_poison = new[w * h];
    foreach (img[i]) begin
      img[i] = $urandom_range(255);
      img_poison[i] = 1'b0;
    end
    bad_row  = (flip_bits == 2) ? flip_row : -1;
    bad_word = (flip_bits == 2) ? flip_word : -1;
    arm_line(flip_row, flip_word, (flip_bits == 2) ? 59'h0_0100_0000_0001 : 59'h400_0000);
    par_width      = 16'(w);
    par_height     = 16'(h);
    par_thresh     = 12'(3);
    valid_pct      = 80;
    ready_pct      = 80;
    in_idx         = 0;
    out_idx        = 0;
    saw_eof        = 1'b0;
    corr_seen      = 0;
    uncorr_seen    = 0;
    decoded_corr   = 0;
    decoded_uncorr = 0;
    start_frame();
    start   = cycle;
    while (decoded_corr + decoded_uncorr == 0) begin
      @(negedge clk);
      decoded_corr += int'(dut.u_lines.corr_count);
      decoded_uncorr += int'(dut.u_lines.uncorr_count);
      if (cycle - start > WATCHDOG) begin
        $fatal(1, "bench %0d: no SECDED event at input %0d output %0d", LEFT, in_idx, out_idx);
      end
    end
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (3) @(posedge clk);
    running = 1'b0;
    if (corr_seen != decoded_corr || uncorr_seen != decoded_uncorr) begin
      $error("bench %0d: SECDED counts at a clear %0d/%0d, decoded %0d/%0d", LEFT, corr_seen,
             uncorr_seen, decoded_corr, decoded_uncorr);
      errors++;
    end
    $display("bench %0d W=%0d H=%0d cleared at the first read of word %0d of row %0d, flip=%0d",
             LEFT, w, h, flip_word, flip_row, flip_bits);
  endtask

  initial begin
    static int widths[5] = '{64, 65, 66, 67, 333};
    int seed;
    done   = 1'b0;
    errors = 0;
    // +tb_seed=N replaces the fixed seed for soak runs
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 0;
    void'($urandom(SEED + seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    if (MAX_WIDTH < 64) begin
      // proof-size build: the only width is MAX_WIDTH
      run_frame(MAX_WIDTH, 8, 8, 2, 0, 0, 0, 0, 1'b0);
      run_frame(MAX_WIDTH, 9, 12, 40, 0, 0, 0, 0, 1'b1);
      run_frame(MAX_WIDTH, 11, 8, 1, 2, 6, 3, 2, 1'b0);
      abort_frame(MAX_WIDTH, 8, 150, 1'b0);
      run_frame(MAX_WIDTH, 8, 8, 2, 0, 0, 0, 0, 1'b0);
    end else begin
      foreach (widths[i]) begin
        run_frame(widths[i], 8 + $urandom_range(5), 8, $urandom_range(6), 0, 0, 0, 0, 1'b0);
        run_frame(widths[i], 8 + $urandom_range(5), 12, $urandom_range(200), 0, 0, 0, 0, 1'b0);
      end
      run_frame(64, 8, 12, 4095, 0, 0, 0, 0, 1'b0);
      run_frame(333, 9, 8, 0, 0, 0, 0, 0, 1'b1);
      run_frame(65, 14, 12, 7, 0, 0, 0, 0, 1'b1);

      // poisoned source pixels, then line words with single and double errors
      run_frame(65, 10, 8, 3, 4, 0, 0, 0, 1'b0);
      run_frame(66, 11, 12, 3, 0, 4, 9, 1, 1'b0);
      run_frame(67, 12, 8, 2, 0, 7, 16, 2, 1'b0);
      run_frame(64, 9, 8, 2, 0, 0, 0, 2, 1'b0);
      run_frame(333, 9, 12, 5, 0, 8, 83, 2, 1'b0);
      run_frame(65, 8, 8, 1, 2, 7, 16, 2, 1'b1);

      // cut in mid-frame, then a clean frame
      abort_frame(333, 10, 2000, 1'b0);
      run_frame(333, 8, 8, 4, 0, 0, 0, 0, 1'b0);
      abort_frame(65, 10, 597, 1'b1);
      run_frame(65, 9, 12, 4, 0, 0, 0, 0, 1'b1);

      // cut in the cycle of a SECDED event, then a clean frame
      clear_at_event_frame(66, 10, 5, 12, 1);
      run_frame(66, 9, 8, 3, 0, 0, 0, 0, 1'b0);
      clear_at_event_frame(67, 11, 2, 10, 2);
      run_frame(67, 9, 8, 3, 0, 0, 0, 0, 1'b0);
    end
    done = 1'b1;
  end

endmodule
