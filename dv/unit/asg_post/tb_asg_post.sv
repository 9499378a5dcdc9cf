// Unit testbench of asg_post against a behavioural median and confidence model.
module tb_asg_post;

  parameter int MAX_WIDTH = 1024;

  localparam int WATCHDOG = 4_000_000;
  localparam int LINE_CODE_W = 47;  // 40 data and 7 check bits

  // DUT SIGNALS
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        job_start = 1'b0;
  logic        job_clear = 1'b0;
  logic [15:0] par_width = '0;
  logic [15:0] par_height = '0;
  logic        s_sel_valid = 1'b0;
  logic        s_sel_ready;
  logic [15:0] s_sel_disp = '0;
  logic [ 5:0] s_sel_margin = '0;
  logic        s_sel_flag = 1'b0;
  logic        s_sel_eol = 1'b0;
  logic        s_sel_eof = 1'b0;
  logic        m_out_valid;
  logic        m_out_ready = 1'b0;
  logic [15:0] m_out_disp;
  logic [ 7:0] m_out_conf;
  logic        m_out_eol;
  logic        m_out_eof;
  logic [ 3:0] ecc_corr_cnt;
  logic [ 3:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_post #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .s_sel_valid   (s_sel_valid),
      .s_sel_ready   (s_sel_ready),
      .s_sel_disp    (s_sel_disp),
      .s_sel_margin  (s_sel_margin),
      .s_sel_flag    (s_sel_flag),
      .s_sel_eol     (s_sel_eol),
      .s_sel_eof     (s_sel_eof),
      .m_out_valid   (m_out_valid),
      .m_out_ready   (m_out_ready),
      .m_out_disp    (m_out_disp),
      .m_out_conf    (m_out_conf),
      .m_out_eol     (m_out_eol),
      .m_out_eof     (m_out_eof),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // JOB STATE
  typedef struct {
    logic [15:0] disp;
    logic [7:0]  conf;
    logic        eol;
    logic        eof;
  } pixel_t;

  int     job_w;
  int     job_h;
  int     valid_pct;
  int     ready_pct;
  int     plane                                                 [];  // y * W + x
  int     margins                                               [];
  bit     flags                                                 [];
  pixel_t expected                                              [$               ];
  int     drive_limit = -1;  // pixels left to drive, -1 for all
  int     errors = 0;
  int     checked = 0;
  int     corr_seen = 0;
  int     uncorr_seen = 0;
  longint cycle = 0;

  // injected line fault: the word of column fault_x written in row fault_row
  int     fault_x;
  int     fault_row;
  bit     fault_double;
  bit     fault_armed;

  always @(posedge clk) cycle <= cycle + 1;

  // INPUT PLANE
  task automatic make_plane();
    int invalid_pct;
    plane = new[job_w * job_h];
    margins = new[job_w * job_h];
    flags = new[job_w * job_h];
    invalid_pct = $urandom_range(10, 70);
    for (int i = 0; i < job_w * job_h; i++) begin
      int kind;
      kind = $urandom_range(99);
      if (kind < invalid_pct) plane[i] = 16'hFFFF;
      else if (kind < invalid_pct + 10) plane[i] = $urandom_range(16'hFFFE, 16'hFFF0);
      else if (kind < invalid_pct + 20) plane[i] = $urandom_range(3);
      else plane[i] = $urandom_range(2040);
      margins[i] = $urandom_range(63);
      flags[i]   = ($urandom_range(99) < 3);
    end
  endtask

  // REFERENCE MODEL
  // A double error in the word of column x written in row r makes pixels
  // (x, r-1) and (x, r) invalid and flagged for output row r, and pixel (x, r)
  // for output row r + 1, because the damaged word is written back.
  function automatic bit damaged(int out_row, int row, int x);
    if (!fault_armed || !fault_double || x != fault_x) return 0;
    if (out_row == fault_row) return (row == fault_row) || (row == fault_row - 1);
    if (out_row == fault_row + 1) return (row == fault_row);
    return 0;
  endfunction

  task automatic model_job();
    expected.delete();
    for (int y = 0; y < job_h; y++) begin
      for (int x = 0; x < job_w; x++) begin
        pixel_t p;
        int     window [9];
        int     n;
        bit     flag;
        int     margin;
        n    = 0;
        flag = 0;
        for (int v = -1; v <= 1; v++) begin
          for (int u = -1; u <= 1; u++) begin
            int yy;
            int xx;
            yy = (y + v < 0) ? 0 : (y + v > job_h - 1) ? job_h - 1 : y + v;
            xx = (x + u < 0) ? 0 : (x + u > job_w - 1) ? job_w - 1 : x + u;
            if (damaged(y, yy, xx)) begin
              window[n] = 16'hFFFF;
              flag = 1;
            end else begin
              window[n] = plane[yy*job_w+xx];
              flag |= flags[yy*job_w+xx];
            end
            n++;
          end
        end
        window.sort();
        margin = margins[y*job_w+x];
        if (fault_armed && fault_double && x == fault_x && y == fault_row) margin = 0;
        p.disp = 16'(window[4]);
        p.conf = {window[4] != 16'hFFFF, flag, 6'(margin)};
        p.eol  = (x == job_w - 1);
        p.eof  = p.eol && (y == job_h - 1);
        expected.push_back(p);
      end
    end
  endtask

  // DRIVER
  task automatic drive_job();
    for (int y = 0; y < job_h; y++) begin
      for (int x = 0; x < job_w; x++) begin
        if (drive_limit == 0) begin
          s_sel_valid <= 1'b0;
          return;
        end
        if (drive_limit > 0) drive_limit--;
        while ($urandom_range(
            99
        ) >= valid_pct) begin
          s_sel_valid <= 1'b0;
          @(posedge clk);
        end
        s_sel_valid  <= 1'b1;
        s_sel_disp   <= 16'(plane[y*job_w+x]);
        s_sel_margin <= 6'(margins[y*job_w+x]);
        s_sel_flag   <= flags[y*job_w+x];
        s_sel_eol    <= (x == job_w - 1);
        s_sel_eof    <= (x == job_w - 1) && (y == job_h - 1);
        @(posedge clk);
        while (!s_sel_ready) @(posedge clk);
      end
    end
    s_sel_valid <= 1'b0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    pixel_t p;
    if (rst_n) m_out_ready <= ($urandom_range(99) < ready_pct);
    if (rst_n) begin
      corr_seen += int'(ecc_corr_cnt);
      uncorr_seen += int'(ecc_uncorr_cnt);
    end
    if (rst_n && m_out_valid && m_out_ready) begin
      if (expected.size() == 0) begin
        $error("unexpected output pixel disp=%h", m_out_disp);
        errors++;
      end else begin
        p = expected.pop_front();
        if (m_out_disp !== p.disp || m_out_conf !== p.conf || m_out_eol !== p.eol ||
            m_out_eof !== p.eof) begin
          if (errors < 20) begin
            $error(
                "pixel %0d (x %0d, y %0d): got disp=%h conf=%h eol=%b eof=%b, expected %h %h %b %b",
                checked, checked % job_w, checked / job_w, m_out_disp, m_out_conf, m_out_eol,
                m_out_eof, p.disp, p.conf, p.eol, p.eof);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  // JOB RUNNER
  task automatic start_job(int job_w, int job_h);
    par_width  <= 16'(job_w);
    par_height <= 16'(job_h);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // one flipped bit, or two different ones
  function automatic logic [LINE_CODE_W-1:0] flip_mask(bit two_bits);
    int bit_a;
    int bit_b;
    flip_mask = '0;
    bit_a = $urandom_range(LINE_CODE_W - 1);
    bit_b = (bit_a + $urandom_range(1, LINE_CODE_W - 1)) % LINE_CODE_W;
    flip_mask[bit_a] = 1'b1;
    if (two_bits) flip_mask[bit_b] = 1'b1;
  endfunction

  task automatic run_job(int w, int h, int vpct, int rpct, int fault, output longint cycles);
    longint start;
    job_w = w;
    job_h = h;
    valid_pct = vpct;
    ready_pct = rpct;
    make_plane();
    fault_armed = (fault != 0);
    fault_double = (fault == 2);
    fault_x = $urandom_range(w - 1);
    fault_row = $urandom_range(h - 1);
    model_job();
    corr_seen   = 0;
    uncorr_seen = 0;
    start_job(w, h);
    if (fault_armed) begin
      dut.u_lines.arm_flip(fault_x, fault_row + 1, flip_mask(fault_double));
    end
    start = cycle;
    drive_job();
    while (expected.size() != 0) @(posedge clk);
    cycles = cycle - start;
    repeat (5) @(posedge clk);
    if (corr_seen != ((fault == 1) ? 1 : 0) || uncorr_seen != ((fault == 2) ? 1 : 0)) begin
      $error("SECDED counts: corrected %0d, uncorrectable %0d, fault kind %0d", corr_seen,
             uncorr_seen, fault);
      errors++;
    end
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    $display("job W=%0d H=%0d valid=%0d%% ready=%0d%% fault=%0d at (%0d, %0d): %0d cycles", w, h,
             vpct, rpct, fault, fault_x, fault_row, cycles);
  endtask

  // Drives part of a job, then ends it with job_clear (or reset). Pixels that
  // leave before the cut must match, and nothing may leave after it.
  task automatic abort_job(int w, bit use_reset);
    job_w = w;
    job_h = 8;
    valid_pct = 90;
    ready_pct = 60;
    make_plane();
    fault_armed = 0;
    model_job();
    start_job(w, job_h);
    drive_limit = $urandom_range(w, 4 * w);
    drive_job();
    drive_limit = -1;
    if (use_reset) rst_n <= 1'b0;
    else job_clear <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    job_clear <= 1'b0;
    #1;
    expected.delete();
    repeat (100) begin
      @(posedge clk);
      if (m_out_valid) begin
        $error("output after the job was cleared");
        errors++;
      end
    end
    $display("job W=%0d cut by %s", w, use_reset ? "reset" : "job_clear");
  endtask

  // Cuts a job with job_clear in the cycle that decodes the flipped line word.
  // Pixels that leave before the cut must match, and the event of the clear
  // cycle must still be counted, once.
  task automatic clear_at_event_job(int w, int fault);
    job_w = w;
    job_h = 8;
    valid_pct = 90;
    ready_pct = 60;
    make_plane();
    fault_armed = 1;
    fault_double = (fault == 2);
    fault_x = $urandom_range(w - 1);
    fault_row = $urandom_range(job_h - 1);
    model_job();
    corr_seen   = 0;
    uncorr_seen = 0;
    start_job(w, job_h);
    dut.u_lines.arm_flip(fault_x, fault_row + 1, flip_mask(fault_double));
    fork
      begin
        fork
          drive_job();
        join_none
        do @(negedge clk); while (!(dut.line_corr || dut.line_uncorr));
        job_clear <= 1'b1;
        @(posedge clk);
        disable fork;
      end
    join
    job_clear   <= 1'b0;
    s_sel_valid <= 1'b0;
    #1;
    expected.delete();
    repeat (10) @(posedge clk);
    if (corr_seen != ((fault == 1) ? 1 : 0) || uncorr_seen != ((fault == 2) ? 1 : 0)) begin
      $error("SECDED counts at a clear: corrected %0d, uncorrectable %0d, fault kind %0d",
             corr_seen, uncorr_seen, fault);
      errors++;
    end
    $display("job W=%0d cleared as the flipped word at (%0d, %0d) was read, fault=%0d", w, fault_x,
             fault_row, fault);
  endtask

  initial begin
    longint cycles;
    int w_even = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
    int w_odd = (MAX_WIDTH < 65) ? MAX_WIDTH - 1 : 65;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_job(w_even, 8, 100, 100, 0, cycles);
    run_job(w_odd, 8, 70, 75, 0, cycles);
    run_job(w_even, 9, 100, 40, 0, cycles);
    run_job(w_odd, 12, 50, 100, 0, cycles);
    for (int i = 0; i < 12; i++) begin
      int w;
      int h;
      w = $urandom_range(0, 1) ? w_even : w_odd;
      h = $urandom_range(8, 12);
      run_job(w, h, $urandom_range(30, 100), $urandom_range(30, 100), i % 3, cycles);
    end
    run_job(w_odd, 8, 100, 100, 2, cycles);

    // a job cut short by job_clear or by reset, then a clean job
    abort_job(w_odd, 0);
    run_job(w_odd, 8, 80, 80, 0, cycles);
    abort_job(w_even, 1);
    run_job(w_even, 8, 80, 80, 1, cycles);

    // a job cleared in the cycle of a SECDED event, then a clean job
    clear_at_event_job(w_odd, 1);
    run_job(w_odd, 8, 80, 80, 0, cycles);
    clear_at_event_job(w_even, 2);
    run_job(w_even, 8, 80, 80, 2, cycles);

    // one pixel per cycle with a free output
    run_job(MAX_WIDTH, 8, 100, 100, 0, cycles);
    $display("throughput: %0.3f cycles per pixel at width %0d",
             real'(cycles) / real'(MAX_WIDTH * 8), MAX_WIDTH);

    if (errors != 0) begin
      $error("%0d mismatches in %0d pixels", errors, checked);
      $fatal(1, "FAIL tb_asg_post");
    end
    $display("checked %0d pixels", checked);
    $display("PASS tb_asg_post");
    $finish;
  end

  initial begin
    #(longint'(WATCHDOG) * 10);
    $fatal(1, "watchdog: tb_asg_post did not finish");
  end

endmodule
