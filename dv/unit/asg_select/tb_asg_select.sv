// Unit testbench of asg_select against a behavioural model of the selection rules.
module tb_asg_select;

  parameter int MAX_WIDTH = 1024;
  parameter int MAX_DISP = 128;
  parameter int LANES = 16;

  localparam int SUM_W = 10;
  localparam int SUM_MAX = 1016;
  localparam int WATCHDOG = 2_000_000;

  // DUT SIGNALS
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   job_start = 1'b0;
  logic                   job_clear = 1'b0;
  logic [           15:0] par_width = '0;
  logic [           15:0] par_height = '0;
  logic [            7:0] par_ndisp = '0;
  logic [            7:0] par_ratio = '0;
  logic                   s_sum_valid = 1'b0;
  logic                   s_sum_ready;
  logic [SUM_W*LANES-1:0] s_sum_data = '0;
  logic                   s_sum_flag = 1'b0;
  logic                   s_sum_first = 1'b0;
  logic                   s_sum_last = 1'b0;
  logic                   s_sum_eol = 1'b0;
  logic                   s_sum_eof = 1'b0;
  logic                   m_sel_valid;
  logic                   m_sel_ready = 1'b0;
  logic [           15:0] m_sel_disp;
  logic [            5:0] m_sel_margin;
  logic                   m_sel_flag;
  logic                   m_sel_eol;
  logic                   m_sel_eof;

  always #5 clk = ~clk;

  asg_select #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .job_clear   (job_clear),
      .par_width   (par_width),
      .par_height  (par_height),
      .par_ndisp   (par_ndisp),
      .par_ratio   (par_ratio),
      .s_sum_valid (s_sum_valid),
      .s_sum_ready (s_sum_ready),
      .s_sum_data  (s_sum_data),
      .s_sum_flag  (s_sum_flag),
      .s_sum_first (s_sum_first),
      .s_sum_last  (s_sum_last),
      .s_sum_eol   (s_sum_eol),
      .s_sum_eof   (s_sum_eof),
      .m_sel_valid (m_sel_valid),
      .m_sel_ready (m_sel_ready),
      .m_sel_disp  (m_sel_disp),
      .m_sel_margin(m_sel_margin),
      .m_sel_flag  (m_sel_flag),
      .m_sel_eol   (m_sel_eol),
      .m_sel_eof   (m_sel_eof)
  );

  // JOB STATE
  typedef struct {
    logic [15:0] disp;
    logic [5:0]  margin;
    logic        flag;
    logic        eol;
    logic        eof;
  } pixel_t;

  int     job_w;
  int     job_h;
  int     job_d;
  int     job_ratio;
  int     valid_pct;
  int     ready_pct;
  int     sums                                                  [];  // (y * W + x) * D + d
  bit     flags                                                 [];  // (y * W + x) * G + g
  pixel_t expected                                              [$                         ];
  int     drive_limit = -1;  // groups left to drive, -1 for all
  int     errors = 0;
  int     checked = 0;
  int     valid_seen = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int sum_at(int y, int x, int d);
    return sums[(y*job_w+x)*job_d+d];
  endfunction

  function automatic int clip_sum(int v);
    if (v < 0) return 0;
    if (v > SUM_MAX) return SUM_MAX;
    return v;
  endfunction

  // SUM GENERATION
  // Rows follow a piecewise constant true disparity so that the left-right
  // check passes often, with random, flat, tied and saturated pixels mixed in.
  task automatic make_sums();
    int g = job_d / LANES;
    sums  = new[job_w * job_h * job_d];
    flags = new[job_w * job_h * g];
    for (int y = 0; y < job_h; y++) begin
      int truth = $urandom_range(job_d - 1);
      int row_base = $urandom_range(150);
      int row_slope = $urandom_range(4, 60);
      for (int x = 0; x < job_w; x++) begin
        int kind;
        int base;
        int slope;
        int centre;
        kind = $urandom_range(99);
        if ((y % 2 == 0) && ($urandom_range(99) < 90)) kind = kind % 55;
        base  = row_base + $urandom_range(8);
        slope = ($urandom_range(99) < 80) ? row_slope : $urandom_range(1, 60);
        if ($urandom_range(99) < 8) truth = $urandom_range(job_d - 1);
        centre = truth;
        if ($urandom_range(99) < 10) centre = 0;
        if ($urandom_range(99) < 10) centre = job_d - 1;
        for (int d = 0; d < job_d; d++) begin
          int v;
          int gap = (d > centre) ? d - centre : centre - d;
          if (kind < 55) begin
            v = base + slope * gap + $urandom_range(3);
          end else if (kind < 65) begin
            v = $urandom_range(SUM_MAX);
          end else if (kind < 72) begin
            v = base;  // flat
          end else if (kind < 80) begin
            v = base + ((gap < 2) ? 0 : slope + $urandom_range(2));  // tied plateau
          end else if (kind < 88) begin
            v = SUM_MAX - $urandom_range(12);  // near saturation
          end else if (kind < 94) begin
            v = base + $urandom_range(1) + ((gap == 0) ? 0 : 1);  // shallow
          end else begin
            v = base + slope * ((gap + 1) / 2);  // pairwise ties
          end
          sums[(y*job_w+x)*job_d+d] = clip_sum(v);
        end
        for (int gi = 0; gi < g; gi++) flags[(y*job_w+x)*g+gi] = ($urandom_range(99) < 4);
      end
    end
  endtask

  // REFERENCE MODEL
  task automatic model_job();
    int g = job_d / LANES;
    expected.delete();
    for (int y = 0; y < job_h; y++) begin
      int dstar[];
      int right[];
      dstar = new[job_w];
      right = new[job_w];
      for (int xr = 0; xr < job_w; xr++) begin
        int lim = (job_d - 1 < job_w - 1 - xr) ? job_d - 1 : job_w - 1 - xr;
        int bd = 0;
        for (int d = 1; d <= lim; d++) if (sum_at(y, xr + d, d) < sum_at(y, xr + bd, bd)) bd = d;
        right[xr] = bd;
      end
      for (int x = 0; x < job_w; x++) begin
        pixel_t p;
        int best, second, ds, off, unique_ok, good;
        ds = 0;
        for (int d = 1; d < job_d; d++) if (sum_at(y, x, d) < sum_at(y, x, ds)) ds = d;
        best   = sum_at(y, x, ds);
        second = 1 << 20;
        for (int d = 0; d < job_d; d++) begin
          if ((d - ds >= 2 || ds - d >= 2) && sum_at(y, x, d) < second) second = sum_at(y, x, d);
        end
        unique_ok = !(100 * second < (100 + job_ratio) * best);
        off = 0;
        if (ds > 0 && ds < job_d - 1) begin
          int sm = sum_at(y, x, ds - 1);
          int sp = sum_at(y, x, ds + 1);
          int num = sm - sp;
          int den = 2 * (sm + sp - 2 * best);
          if (den != 0) begin
            int q = (32 * ((num < 0) ? -num : num) + den) / (2 * den);
            off = (num < 0) ? -q : q;
          end
        end
        good = (x - ds >= 0) && unique_ok;
        if (good) begin
          int dr = right[x-ds];
          good = (ds - dr <= 1) && (dr - ds <= 1);
        end
        p.disp   = good ? 16'(16 * ds + off) : 16'hFFFF;
        p.margin = ((second - best) >> 2 > 63) ? 6'd63 : 6'((second - best) >> 2);
        p.flag   = 1'b0;
        for (int gi = 0; gi < g; gi++) p.flag |= flags[(y*job_w+x)*g+gi];
        p.eol = (x == job_w - 1);
        p.eof = p.eol && (y == job_h - 1);
        expected.push_back(p);
      end
    end
  endtask

  // DRIVER
  task automatic drive_job();
    int g = job_d / LANES;
    for (int y = 0; y < job_h; y++) begin
      for (int x = 0; x < job_w; x++) begin
        for (int gi = 0; gi < g; gi++) begin
          if (drive_limit == 0) begin
            s_sum_valid <= 1'b0;
            return;
          end
          if (drive_limit > 0) drive_limit--;
          while ($urandom_range(
              99
          ) >= valid_pct) begin
            s_sum_valid <= 1'b0;
            @(posedge clk);
          end
          s_sum_valid <= 1'b1;
          for (int l = 0; l < LANES; l++) begin
            s_sum_data[l*SUM_W+:SUM_W] <= SUM_W'(sum_at(y, x, gi * LANES + l));
          end
          s_sum_flag  <= flags[(y*job_w+x)*g+gi];
          s_sum_first <= (gi == 0);
          s_sum_last  <= (gi == g - 1);
          s_sum_eol   <= (gi == g - 1) && (x == job_w - 1);
          s_sum_eof   <= (gi == g - 1) && (x == job_w - 1) && (y == job_h - 1);
          @(posedge clk);
          while (!s_sum_ready) @(posedge clk);
        end
      end
    end
    s_sum_valid <= 1'b0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    pixel_t p;
    if (rst_n) m_sel_ready <= ($urandom_range(99) < ready_pct);
    if (rst_n && m_sel_valid && m_sel_ready) begin
      if (expected.size() == 0) begin
        $error("unexpected output pixel disp=%h", m_sel_disp);
        errors++;
      end else begin
        p = expected.pop_front();
        if (m_sel_disp !== p.disp || m_sel_margin !== p.margin || m_sel_flag !== p.flag ||
            m_sel_eol !== p.eol || m_sel_eof !== p.eof) begin
          if (errors < 20) begin
            $error(
                "pixel %0d: got disp=%h margin=%0d flag=%b eol=%b eof=%b, expected %h %0d %b %b %b",
                checked, m_sel_disp, m_sel_margin, m_sel_flag, m_sel_eol, m_sel_eof, p.disp,
                p.margin, p.flag, p.eol, p.eof);
          end
          errors++;
        end
        if (p.disp != 16'hFFFF) valid_seen++;
        checked++;
      end
    end
  end

  // JOB RUNNER
  task automatic run_job(int w, int h, int d, int vpct, int rpct, output longint cycles);
    longint start;
    int     valid_before;
    valid_before = valid_seen;
    job_w = w;
    job_h = h;
    job_d = d;
    case ($urandom_range(
        4
    ))
      0, 1:    job_ratio = 0;
      2, 3:    job_ratio = $urandom_range(1, 50);
      default: job_ratio = $urandom_range(51, 255);
    endcase
    valid_pct = vpct;
    ready_pct = rpct;
    make_sums();
    model_job();
    par_width  <= 16'(w);
    par_height <= 16'(h);
    par_ndisp  <= 8'(d);
    par_ratio  <= 8'(job_ratio);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    drive_job();
    while (expected.size() != 0) @(posedge clk);
    cycles = cycle - start;
    repeat (5) @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    $display(
        "job W=%0d H=%0d D=%0d ratio=%0d valid=%0d%% ready=%0d%%: %0d cycles, %0d valid pixels", w,
        h, d, job_ratio, vpct, rpct, cycles, valid_seen - valid_before);
  endtask

  task automatic measure_rate(int d, real bound);
    longint cycles;
    real    per_pixel;
    run_job(640, 4, d, 100, 100, cycles);
    per_pixel = real'(cycles) / real'(640 * 4);
    $display("throughput at D = %0d, G = %0d: %0.3f cycles per pixel", d, d / LANES, per_pixel);
    if (bound > 0.0 && per_pixel > bound) begin
      $error("throughput %0.3f cycles per pixel exceeds %0.1f", per_pixel, bound);
      errors++;
    end
  endtask

  // Drives part of a job, then ends it with job_clear (or reset). Pixels that
  // leave before the cut must match, and nothing may leave after it.
  task automatic abort_job(int w, int d, bit use_reset);
    job_w = w;
    job_h = 3;
    job_d = d;
    job_ratio = 0;
    valid_pct = 90;
    ready_pct = 70;
    make_sums();
    model_job();
    par_width  <= 16'(w);
    par_height <= 16'(job_h);
    par_ndisp  <= 8'(d);
    par_ratio  <= 8'(job_ratio);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    drive_limit = $urandom_range(w * (d / LANES), 2 * w * (d / LANES));
    drive_job();
    drive_limit = -1;
    if (use_reset) rst_n <= 1'b0;
    else job_clear <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    job_clear <= 1'b0;
    #1;
    expected.delete();
    repeat (3 * MAX_DISP) begin
      @(posedge clk);
      if (m_sel_valid) begin
        $error("output after the job was cleared");
        errors++;
      end
    end
    $display("job W=%0d D=%0d cut by %s", w, d, use_reset ? "reset" : "job_clear");
  endtask

  initial begin
    longint cycles;
    int d_small = (MAX_DISP < 32) ? MAX_DISP : 32;
    int w_even = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
    int w_odd = (MAX_WIDTH < 65) ? MAX_WIDTH - 1 : 65;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // widths 64 and 65 at both ends of the disparity range
    run_job(w_even, 4, d_small, 100, 100, cycles);
    run_job(w_odd, 4, d_small, 70, 75, cycles);
    run_job(w_even, 3, MAX_DISP, 60, 70, cycles);
    run_job(w_odd, 3, MAX_DISP, 100, 60, cycles);
    run_job(w_odd, 3, MAX_DISP, 90, 100, cycles);
    for (int i = 0; i < 6; i++) begin
      int d;
      int w;
      d = LANES * $urandom_range(d_small / LANES, MAX_DISP / LANES);
      w = $urandom_range(0, 1) ? w_even : w_odd;
      run_job(w, 2, d, $urandom_range(30, 100), $urandom_range(30, 100), cycles);
    end

    // a job cut short by job_clear or by reset, then a clean job
    abort_job(w_odd, d_small, 0);
    run_job(w_odd, 3, d_small, 80, 80, cycles);
    abort_job(w_even, MAX_DISP, 1);
    run_job(w_even, 3, MAX_DISP, 80, 80, cycles);

    // throughput on 640-pixel rows without gaps or back-pressure
    if (MAX_WIDTH >= 640) begin
      if (LANES >= d_small) measure_rate(LANES, 0.0);
      if (2 * LANES >= d_small && 2 * LANES <= MAX_DISP) measure_rate(2 * LANES, 2.3);
      if (MAX_DISP == 128 && LANES == 16) measure_rate(128, 8.5);
    end

    if (errors != 0) begin
      $error("%0d mismatches in %0d pixels", errors, checked);
      $fatal(1, "FAIL tb_asg_select");
    end
    $display("checked %0d pixels, %0d valid", checked, valid_seen);
    $display("PASS tb_asg_select");
    $finish;
  end

  initial begin
    #(longint'(WATCHDOG) * 10);
    $fatal(1, "watchdog: tb_asg_select did not finish");
  end

endmodule
