// Unit testbench of asg_sgm against a per-pixel model of the four path recurrences.
`timescale 1ns / 1ps
`include "asg_defs.vh"

module tb_asg_sgm;

  parameter MAX_WIDTH = 1024;
  parameter MAX_DISP = 128;
  parameter LANES = 16;

  localparam MAX_G = MAX_DISP / LANES;
  localparam PATHS = 4;
  localparam WATCHDOG = 400000;

  // PATHS: left, up, upper left, upper right
  localparam int PATH_DX[PATHS] = '{-1, 0, -1, 1};
  localparam int PATH_DY[PATHS] = '{0, -1, -1, -1};
  localparam int GRAD_LEFT = `ASG_GRAD_LEFT;
  localparam int GRAD_UP = `ASG_GRAD_UP;
  localparam int GRAD_UPLEFT = `ASG_GRAD_UPLEFT;
  localparam int GRAD_UPRIGHT = `ASG_GRAD_UPRIGHT;
  localparam int PATH_GRAD[PATHS] = '{GRAD_LEFT, GRAD_UP, GRAD_UPLEFT, GRAD_UPRIGHT};

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg job_start = 1'b0;
  reg job_clear = 1'b0;
  reg [`ASG_WIDTH_W-1:0] par_width = '0;
  reg [`ASG_HEIGHT_W-1:0] par_height = '0;
  reg [`ASG_NDISP_W-1:0] par_ndisp = '0;
  reg [`ASG_PEN_W-1:0] par_p1 = '0;
  reg [`ASG_PEN_W-1:0] par_p2 = '0;
  reg [`ASG_SHIFT_W-1:0] par_shift = '0;
  reg s_cost_valid = 1'b0;
  wire s_cost_ready;
  reg [`ASG_COST_W*LANES-1:0] s_cost_data = '0;
  reg [`ASG_GRADS_W-1:0] s_cost_grads = '0;
  reg s_cost_flag = 1'b0;
  reg s_cost_first = 1'b0;
  reg s_cost_last = 1'b0;
  reg s_cost_eol = 1'b0;
  reg s_cost_eof = 1'b0;
  wire m_sum_valid;
  reg m_sum_ready = 1'b0;
  wire [`ASG_SUM_W*LANES-1:0] m_sum_data;
  wire m_sum_flag;
  wire m_sum_first;
  wire m_sum_last;
  wire m_sum_eol;
  wire m_sum_eof;
  wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_sgm #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_ndisp     (par_ndisp),
      .par_p1        (par_p1),
      .par_p2        (par_p2),
      .par_shift     (par_shift),
      .s_cost_valid  (s_cost_valid),
      .s_cost_ready  (s_cost_ready),
      .s_cost_data   (s_cost_data),
      .s_cost_grads  (s_cost_grads),
      .s_cost_flag   (s_cost_flag),
      .s_cost_first  (s_cost_first),
      .s_cost_last   (s_cost_last),
      .s_cost_eol    (s_cost_eol),
      .s_cost_eof    (s_cost_eof),
      .m_sum_valid   (m_sum_valid),
      .m_sum_ready   (m_sum_ready),
      .m_sum_data    (m_sum_data),
      .m_sum_flag    (m_sum_flag),
      .m_sum_first   (m_sum_first),
      .m_sum_last    (m_sum_last),
      .m_sum_eol     (m_sum_eol),
      .m_sum_eof     (m_sum_eof),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // JOB AND MODEL STATE
  int width, height, ndisp, groups, p1, p2, shift;
  int gap_pct, stall_pct;
  int cost[];  // (y W + x) D + d
  int grad[];  // (y W + x) 4 + k
  bit flag_in[];
  bit restart[];  // (y W + x) 4 + path, injected uncorrectable read
  int lr[PATHS][];
  int expect_sum[];
  bit expect_flag[];
  int errors = 0;
  int cycle = 0;
  int job_number = 0;

  // stream positions
  int in_index, out_index, total_items;
  bit running = 1'b0;
  int first_in_cycle, last_out_cycle;
  int corr_seen, uncorr_seen;

  function automatic int adapt_p2(int g);
    int q;
    q = p2 / (1 + (g >> shift));
    return (q > p1) ? q : p1;
  endfunction

  // REFERENCE MODEL, ONE PIXEL AT A TIME, ALL DISPARITIES
  function automatic void run_model();
    for (int p = 0; p < PATHS; p++) lr[p] = new[width * height * ndisp];
    expect_sum  = new[width * height * ndisp];
    expect_flag = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int pix = y * width + x;
        bit flag = flag_in[pix];
        for (int d = 0; d < ndisp; d++) expect_sum[pix*ndisp+d] = 0;
        for (int p = 0; p < PATHS; p++) begin
          int px = x + PATH_DX[p];
          int py = y + PATH_DY[p];
          bit outside = (px < 0) || (px >= width) || (py < 0);
          bit fresh = outside || restart[pix*PATHS+p];
          if (!outside && restart[pix*PATHS+p]) flag = 1'b1;
          if (fresh) begin
            for (int d = 0; d < ndisp; d++) lr[p][pix*ndisp+d] = cost[pix*ndisp+d];
          end else begin
            int prev = py * width + px;
            int m = 1 << 20;
            int jump;
            for (int d = 0; d < ndisp; d++) if (lr[p][prev*ndisp+d] < m) m = lr[p][prev*ndisp+d];
            jump = m + adapt_p2(grad[pix*4+PATH_GRAD[p]]);
            for (int d = 0; d < ndisp; d++) begin
              int best = lr[p][prev*ndisp+d];
              if (d >= 1 && lr[p][prev*ndisp+d-1] + p1 < best) best = lr[p][prev*ndisp+d-1] + p1;
              if (d <= ndisp - 2 && lr[p][prev*ndisp+d+1] + p1 < best)
                best = lr[p][prev*ndisp+d+1] + p1;
              if (jump < best) best = jump;
              lr[p][pix*ndisp+d] = cost[pix*ndisp+d] + best - m;
            end
          end
          for (int d = 0; d < ndisp; d++) begin
            if (lr[p][pix*ndisp+d] > 254) begin
              $error("model Lr above 254");
            end
            expect_sum[pix*ndisp+d] += lr[p][pix*ndisp+d];
          end
        end
        expect_flag[pix] = flag;
      end
    end
  endfunction

  // STIMULUS
  // style 0: random, 1: minima near the edge between groups 0 and 1
  function automatic void make_inputs(int style);
    cost = new[width * height * ndisp];
    grad = new[width * height * 4];
    flag_in = new[width * height];
    restart = new[width * height * PATHS];
    for (int pix = 0; pix < width * height; pix++) begin
      int x = pix % width;
      int ridge = LANES - 1 + $urandom_range(0, 1);
      for (int d = 0; d < ndisp; d++) begin
        int c;
        if (style == 1) begin
          c = (d == ridge) ? $urandom_range(0, 8) : 40 + $urandom_range(0, 87);
        end else begin
          case ($urandom_range(
              0, 3
          ))
            0: c = $urandom_range(0, 127);
            1: c = $urandom_range(0, 20);
            2: c = 127;
            default: c = 60 + $urandom_range(0, 30);
          endcase
        end
        if (d > x) c = 127;
        cost[pix*ndisp+d] = c;
      end
      for (int k = 0; k < 4; k++) begin
        case ($urandom_range(
            0, 3
        ))
          0: grad[pix*4+k] = 0;
          1: grad[pix*4+k] = $urandom_range(0, 15);
          2: grad[pix*4+k] = $urandom_range(0, 255);
          default: grad[pix*4+k] = $urandom_range(0, 4095);
        endcase
      end
      flag_in[pix] = ($urandom_range(0, 9) == 0);
      for (int p = 0; p < PATHS; p++) restart[pix*PATHS+p] = 1'b0;
    end
  endfunction

  // input driver, a registered source with random gaps
  task automatic present(int index);
    int pix = index / groups;
    int g = index % groups;
    int x = pix % width;
    int y = pix / width;
    s_cost_valid <= 1'b1;
    for (int l = 0; l < LANES; l++)
      s_cost_data[l*`ASG_COST_W+:`ASG_COST_W] <= cost[pix*ndisp+g*LANES+l];
    for (int k = 0; k < 4; k++) s_cost_grads[k*`ASG_GRAD_W+:`ASG_GRAD_W] <= grad[pix*4+k];
    s_cost_flag  <= flag_in[pix];
    s_cost_first <= (g == 0);
    s_cost_last  <= (g == groups - 1);
    s_cost_eol   <= (g == groups - 1) && (x == width - 1);
    s_cost_eof   <= (g == groups - 1) && (x == width - 1) && (y == height - 1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: job %0d stuck at input %0d output %0d", job_number, in_index, out_index);
      $finish;
    end
    if (running) begin
      if (s_cost_valid && s_cost_ready) begin
        if (in_index == 0) first_in_cycle <= cycle;
        in_index <= in_index + 1;
        if (in_index + 1 < total_items && $urandom_range(0, 99) >= gap_pct) present(in_index + 1);
        else s_cost_valid <= 1'b0;
      end else if (!s_cost_valid && in_index < total_items && $urandom_range(
              0, 99
          ) >= gap_pct) begin
        present(in_index);
      end
      m_sum_ready <= ($urandom_range(0, 99) >= stall_pct);
      corr_seen   <= corr_seen + ecc_corr_cnt;
      uncorr_seen <= uncorr_seen + ecc_uncorr_cnt;
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (running && m_sum_valid && m_sum_ready) begin
      int pix, g, x, y;
      pix = out_index / groups;
      g   = out_index % groups;
      x   = pix % width;
      y   = pix / width;
      if (out_index >= total_items) begin
        $error("job %0d: extra output", job_number);
        errors++;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          int got, want;
          got  = m_sum_data[l*`ASG_SUM_W+:`ASG_SUM_W];
          want = expect_sum[pix*ndisp+g*LANES+l];
          if (got != want) begin
            if (errors < 20)
              $error(
                  "job %0d: sum x %0d y %0d d %0d got %0d want %0d",
                  job_number,
                  x,
                  y,
                  g * LANES + l,
                  got,
                  want
              );
            errors++;
          end
        end
        if (m_sum_flag !== expect_flag[pix]) begin
          $error("job %0d: flag x %0d y %0d got %0d want %0d", job_number, x, y, m_sum_flag,
                 expect_flag[pix]);
          errors++;
        end
        if ((m_sum_first !== (g == 0)) || (m_sum_last !== (g == groups - 1))
            || (m_sum_eol !== ((g == groups - 1) && (x == width - 1)))
            || (m_sum_eof !== ((g == groups - 1) && (x == width - 1) && (y == height - 1)))) begin
          $error("job %0d: markers at x %0d y %0d group %0d: %b%b%b%b", job_number, x, y, g,
                 m_sum_first, m_sum_last, m_sum_eol, m_sum_eof);
          errors++;
        end
      end
      out_index <= out_index + 1;
      last_out_cycle <= cycle;
    end
  end

  // JOB SEQUENCE
  task automatic run_job(string name, int w, int h, int d, int style, int gaps, int stalls,
                         int pen1 = -1, int pen2 = -1, int sh = -1);
    int errors_before = errors;
    job_number++;
    // small builds keep the parity of the width
    if (w > MAX_WIDTH) w = MAX_WIDTH - (w % 2);
    width = w;
    height = h;
    ndisp = d;
    groups = d / LANES;
    p1 = (pen1 >= 0) ? pen1 : $urandom_range(0, 127);
    p2 = (pen2 >= 0) ? pen2 : $urandom_range(0, 127);
    shift = (sh >= 0) ? sh : $urandom_range(0, 15);
    gap_pct = gaps;
    stall_pct = stalls;
    make_inputs(style);
  endtask

  task automatic start_job();
    run_model();
    total_items = width * height * groups;
    in_index = 0;
    out_index = 0;
    corr_seen = 0;
    uncorr_seen = 0;
    @(posedge clk);
    par_width  <= width;
    par_height <= height;
    par_ndisp  <= ndisp;
    par_p1     <= p1;
    par_p2     <= p2;
    par_shift  <= shift;
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    running   <= 1'b1;
  endtask

  task automatic finish_job(string name, int errors_before, int want_corr = 0, int want_uncorr = 0);
    while (out_index < total_items) @(posedge clk);
    repeat (20) @(posedge clk);
    running <= 1'b0;
    s_cost_valid <= 1'b0;
    m_sum_ready <= 1'b0;
    if (in_index != total_items) begin
      $error("%s: %0d of %0d inputs taken", name, in_index, total_items);
      errors++;
    end
    if ((corr_seen != want_corr) || (uncorr_seen != want_uncorr)) begin
      $error("%s: SECDED counts %0d/%0d, want %0d/%0d", name, corr_seen, uncorr_seen, want_corr,
             want_uncorr);
      errors++;
    end
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    $display(
        "%s: W %0d H %0d D %0d P1 %0d P2 %0d shift %0d: %0d items, %0d errors, %.3f cycles per pixel",
        name, width, height, ndisp, p1, p2, shift, total_items, errors - errors_before,
        real'(last_out_cycle - first_in_cycle) / real'(width * height));
  endtask

  task automatic job(string name, int w, int h, int d, int style, int gaps, int stalls,
                     int pen1 = -1, int pen2 = -1, int sh = -1);
    int errors_before = errors;
    run_job(name, w, h, d, style, gaps, stalls, pen1, pen2, sh);
    start_job();
    finish_job(name, errors_before);
  endtask

  // Cycles from the first input to the last output, against G cycles per pixel
  // plus the pipeline depth and the empty slot of an odd row.
  task automatic rate_job(string name, int w, int h, int d);
    int errors_before = errors;
    int slots, allowed;
    run_job(name, w, h, d, 0, 0, 0);
    start_job();
    finish_job(name, errors_before);
    slots   = (groups < 2) ? 2 : groups;
    allowed = (width + (width % 2)) * h * slots + 8;
    if (last_out_cycle - first_in_cycle > allowed) begin
      $error("%s: %0d cycles, limit %0d", name, last_out_cycle - first_in_cycle, allowed);
      errors++;
    end
  endtask

  // Uncorrectable and corrected path-row words. A flip armed before the job
  // lands after the given number of row writes and is seen by the next row.
  task automatic ecc_job(string name, int w, int h, int d);
    int errors_before = errors;
    int want_corr = 0, want_uncorr = 0;
    run_job(name, w, h, d, 0, 15, 15);
    // one flip per RAM instance: paths up, upper left, upper right, banks 0 and 1
    for (int n = 0; n < 6; n++) begin
      int p = 1 + (n % 3);
      int bank = n / 3;
      int row = 1 + $urandom_range(0, h - 2);
      int col = 2 * $urandom_range(1, (width - 2) / 2 - 1) + bank;
      int g = $urandom_range(0, groups - 1);
      int addr = (col / 2) * MAX_G + g;
      bit two = (n != 2) && (n != 4);
      int mask = two ? 3 : 1;
      int pix_x = col - PATH_DX[p];
      case (n)
        0: dut.u_up.g_bank[0].u_ram.arm_flip(addr, row, mask);
        1: dut.u_upleft.g_bank[0].u_ram.arm_flip(addr, row, mask);
        2: dut.u_upright.g_bank[0].u_ram.arm_flip(addr, row, mask);
        3: dut.u_up.g_bank[1].u_ram.arm_flip(addr, row, mask);
        4: dut.u_upleft.g_bank[1].u_ram.arm_flip(addr, row, mask);
        default: dut.u_upright.g_bank[1].u_ram.arm_flip(addr, row, mask);
      endcase
      if (two) begin
        restart[(row*width+pix_x)*PATHS+p] = 1'b1;
        want_uncorr++;
      end else begin
        want_corr++;
      end
      $display("%s: path %0d column %0d row %0d group %0d %s", name, p, col, row, g,
               two ? "uncorrectable" : "corrected");
    end
    start_job();
    finish_job(name, errors_before, want_corr, want_uncorr);
  endtask

  // Job clear in mid-frame with path-row reads in flight, then a full job
  // that must not see anything of the cleared one.
  task automatic abort_job(string name, int w, int h, int d);
    run_job(name, w, h, d, 0, 10, 10);
    start_job();
    while (out_index < total_items / 2 + 3) @(posedge clk);
    running <= 1'b0;
    @(posedge clk);
    s_cost_valid <= 1'b0;
    m_sum_ready <= 1'b0;
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    $display("%s: cleared after %0d of %0d items", name, out_index, total_items);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // two groups and the deferred boundary lane
    job("g2_boundary", 64, 4, 2 * LANES, 1, 0, 0, 3, 90, 2);
    job("g2_boundary_stalls", 65, 4, 2 * LANES, 1, 20, 25);
    // random jobs at D = 32 and MAX_DISP, even and odd widths
    if (32 % LANES == 0 && 32 <= MAX_DISP) begin
      job("d32_w64", 64, 5, 32, 0, 20, 25);
      job("d32_w65", 65, 5, 32, 0, 20, 25);
      job("d32_zero_grad", 65, 3, 32, 0, 5, 5, 20, 100, 0);
    end
    job("dmax_w64", 64, 4, MAX_DISP, 0, 20, 25);
    job("dmax_w65", 65, 4, MAX_DISP, 0, 30, 30);
    // the required odd width
    job("w333_g2", 333, 3, 2 * LANES, 0, 10, 10);
    job("w333_dmax", 333, 3, MAX_DISP, 0, 10, 10);
    if (3 * LANES <= MAX_DISP) job("g3_w65", 65, 4, 3 * LANES, 0, 10, 10);
    if (4 * LANES <= MAX_DISP) job("g4_w65", 65, 4, 4 * LANES, 0, 10, 10);
    job("g1_w65", 65, 4, LANES, 0, 10, 10);
    // P2 below P1 and the largest penalties
    job("p2_below_p1", 64, 3, 2 * LANES, 0, 10, 10, 100, 10, 1);
    job("pen_max", 65, 3, MAX_DISP, 0, 10, 10, 127, 127, 0);
    // rates with no gap and no back-pressure
    rate_job("rate_g2", 64, 4, 2 * LANES);
    if (8 * LANES <= MAX_DISP) rate_job("rate_g8", 64, 4, 8 * LANES);
    rate_job("rate_g1", 64, 4, LANES);
    // clear in mid-frame, then a clean job
    abort_job("abort_g2", 65, 5, 2 * LANES);
    job("after_abort", 65, 4, 2 * LANES, 0, 10, 10);
    abort_job("abort_dmax", 64, 4, MAX_DISP);
    job("after_abort_dmax", 64, 4, MAX_DISP, 0, 0, 0);
    // path-row SECDED
    ecc_job("ecc_g2", 65, 6, 2 * LANES);
    ecc_job("ecc_dmax", 64, 6, MAX_DISP);

    if (errors == 0) $display("PASS tb_asg_sgm");
    else $error("FAIL tb_asg_sgm: %0d errors", errors);
    $finish;
  end

endmodule
