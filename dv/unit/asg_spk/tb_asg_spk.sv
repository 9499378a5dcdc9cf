// Unit testbench of asg_spk against frames and outputs of the reference model.
`include "asg_defs.vh"

module tb_asg_spk;

  parameter int MAX_WIDTH = 1024;
  parameter int SPK_ROWS = 16;

  localparam int HELD = SPK_ROWS + 4;
  localparam int COL_W = $clog2(MAX_WIDTH);
  localparam int STORE_CODE_W = 30;  // 24 data and 6 check bits
  localparam int MARK_CODE_W = 6;  // 2 data and 4 check bits
  localparam int JOB_CYCLES_PER_PIXEL = 40;  // watchdog of one job

  // DUT SIGNALS
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      job_start = 1'b0;
  logic                      job_clear = 1'b0;
  logic [              15:0] par_width = '0;
  logic [              15:0] par_height = '0;
  logic [               7:0] par_spk_size = '0;
  logic [               7:0] par_spk_diff = '0;
  logic                      s_in_valid = 1'b0;
  logic                      s_in_ready;
  logic [              15:0] s_in_disp = '0;
  logic [               7:0] s_in_conf = '0;
  logic                      s_in_eol = 1'b0;
  logic                      s_in_eof = 1'b0;
  logic                      m_out_valid;
  logic                      m_out_ready = 1'b0;
  logic [              15:0] m_out_disp;
  logic [               7:0] m_out_conf;
  logic                      m_out_eol;
  logic                      m_out_eof;
  logic [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  logic [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_spk #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_spk_size  (par_spk_size),
      .par_spk_diff  (par_spk_diff),
      .s_in_valid    (s_in_valid),
      .s_in_ready    (s_in_ready),
      .s_in_disp     (s_in_disp),
      .s_in_conf     (s_in_conf),
      .s_in_eol      (s_in_eol),
      .s_in_eof      (s_in_eof),
      .m_out_valid   (m_out_valid),
      .m_out_ready   (m_out_ready),
      .m_out_disp    (m_out_disp),
      .m_out_conf    (m_out_conf),
      .m_out_eol     (m_out_eol),
      .m_out_eof     (m_out_eof),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // CASE DATA
  string case_dir;
  int    width;
  int    height;
  int    spk_size;
  int    spk_diff;
  int    removed_expected;
  int    in_disp          [$];
  int    in_conf          [$];
  int    out_disp         [$];
  int    out_conf         [$];
  int    errors = 0;
  int    jobs = 0;

  task automatic read_plane(input string path, output int header[6], ref int disp[$],
                            ref int conf[$]);
    int fd, n, d, c;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%x %x %x %x %x %x", header[0], header[1], header[2], header[3], header[4],
                header[5]);
    if (n != 6) $fatal(1, "bad header in %s", path);
    disp.delete();
    conf.delete();
    while ($fscanf(
        fd, "%x %x", d, c
    ) == 2) begin
      disp.push_back(d);
      conf.push_back(c);
    end
    $fclose(fd);
    if (disp.size() != header[0] * header[1]) begin
      $fatal(1, "%s holds %0d pixels, header says %0dx%0d", path, disp.size(), header[0],
             header[1]);
    end
  endtask

  task automatic load_case(input string name);
    int in_header [6];
    int out_header[6];
    read_plane({case_dir, "/", name, "/input.txt"}, in_header, in_disp, in_conf);
    read_plane({case_dir, "/", name, "/expect.txt"}, out_header, out_disp, out_conf);
    if (in_header != out_header) $fatal(1, "%s: input and expected headers differ", name);
    if (in_header[4] != SPK_ROWS) begin
      $fatal(1, "%s is made for SPK_ROWS %0d, the build has %0d", name, in_header[4], SPK_ROWS);
    end
    width            = in_header[0];
    height           = in_header[1];
    spk_size         = in_header[2];
    spk_diff         = in_header[3];
    removed_expected = in_header[5];
  endtask

  // STREAM DRIVERS
  int gap_pct;  // chance of an idle input cycle
  int stall_pct;  // chance of output back-pressure
  int paced;  // input offered every second cycle exactly
  int stop_after;  // input pixels before an abort, or -1
  int sent;
  int received;
  int removed_seen;
  int corr_seen;
  int uncorr_seen;
  int busy_in_bypass;
  int first_in_cycle;
  int last_in_cycle;
  int cycle = 0;
  bit checking = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // The input side runs on the clock edge like the DUT, so a handshake is
  // seen with the values before the edge.
  bit driving = 1'b0;
  int in_limit;

  always @(posedge clk) begin
    if (!driving) begin
      s_in_valid <= 1'b0;
    end else begin
      if (s_in_valid && s_in_ready) begin
        if (sent == 0) first_in_cycle <= cycle;
        last_in_cycle <= cycle;
        sent <= sent + 1;
      end
      if (!s_in_valid || s_in_ready) begin
        automatic int next = sent + (s_in_valid ? 1 : 0);
        automatic bit idle = paced ? (s_in_valid && s_in_ready) : ($urandom_range(99) < gap_pct);
        if (next >= in_limit || idle) begin
          s_in_valid <= 1'b0;
        end else begin
          s_in_valid <= 1'b1;
          s_in_disp  <= 16'(in_disp[next]);
          s_in_conf  <= 8'(in_conf[next]);
          s_in_eol   <= (next % width) == width - 1;
          s_in_eof   <= next == width * height - 1;
        end
      end
    end
  end

  // Output checks run on every edge of a job.
  always @(posedge clk) begin
    if (checking) begin
      m_out_ready <= ($urandom_range(99) >= stall_pct);
      corr_seen   <= corr_seen + ecc_corr_cnt;
      uncorr_seen <= uncorr_seen + ecc_uncorr_cnt;
      if (dut.u_rows.em_valid_reg[1] && dut.u_rows.em_removed) removed_seen <= removed_seen + 1;
      if (par_spk_size == 0 && (dut.u_rows.ram_busy || dut.u_label.ram_busy)) busy_in_bypass <= busy_in_bypass + 1;
      if (m_out_valid && m_out_ready) begin
        if (received >= width * height) begin
          $error("pixel %0d after the end of the frame", received);
          errors++;
        end else if (m_out_disp !== 16'(out_disp[received]) ||
                     m_out_conf !== 8'(out_conf[received]) ||
                     m_out_eol !== ((received % width) == width - 1) ||
                     m_out_eof !== (received == width * height - 1)) begin
          if (errors < 20) begin
            $error("pixel (%0d, %0d): got %h %h eol %b eof %b, expected %h %h", received % width,
                   received / width, m_out_disp, m_out_conf, m_out_eol, m_out_eof,
                   16'(out_disp[received]), 8'(out_conf[received]));
          end
          errors++;
        end
        received <= received + 1;
      end
    end else begin
      m_out_ready <= 1'b0;
    end
  end

  // One job: parameters, start, the whole stream, clear. Returns once the
  // expected frame has left or the job was aborted.
  task automatic run_job(input string name, input int expect_corr, input int expect_uncorr);
    int limit;
    par_width    <= width;
    par_height   <= height;
    par_spk_size <= spk_size;
    par_spk_diff <= spk_diff;
    @(posedge clk);
    received       = 0;
    removed_seen   = 0;
    corr_seen      = 0;
    uncorr_seen    = 0;
    busy_in_bypass = 0;
    checking       = 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    limit = cycle + JOB_CYCLES_PER_PIXEL * width * height + 20000;
    sent = 0;
    in_limit = (stop_after >= 0) ? stop_after : width * height;
    driving = 1'b1;
    while ((stop_after < 0 && received < width * height && cycle < limit) ||
           (stop_after >= 0 && sent < stop_after && cycle < limit)) begin
      @(posedge clk);
    end
    driving = 1'b0;
    if (stop_after < 0) begin
      if (received != width * height) begin
        $error("%s: %0d of %0d pixels left before the watchdog", name, received, width * height);
        errors++;
      end
      // a quiet tail: no pixel after the frame, counts settle
      repeat (4 * width + 20) @(posedge clk);
      if (removed_seen != removed_expected) begin
        $error("%s: %0d removed pixels, the model removes %0d", name, removed_seen,
               removed_expected);
        errors++;
      end
      if (corr_seen != expect_corr || uncorr_seen != expect_uncorr) begin
        $error("%s: SECDED counts %0d corrected, %0d uncorrectable, expected %0d, %0d", name,
               corr_seen, uncorr_seen, expect_corr, expect_uncorr);
        errors++;
      end
    end
    if (busy_in_bypass != 0) begin
      $error("%s: RAM selected in %0d cycles of a bypass job", name, busy_in_bypass);
      errors++;
    end
    checking = 1'b0;
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (2) @(posedge clk);
    jobs++;
  endtask

  // SECDED INJECTION
  // A flip armed for the next write of a slot of the first SPK_HELD rows
  // lands on that pixel's own word. The expected stream follows the rules of
  // the interface specification: an uncorrectable store word leaves as 0xFFFF
  // with MEMERR alone, an uncorrectable mark as the pixel came with MEMERR.
  task automatic arm_store(input int pixel, input bit double_flip);
    int x = pixel % width;
    int y = pixel / width;
    logic [STORE_CODE_W-1:0] mask = double_flip ? STORE_CODE_W'(3) << (x % 20) :
                                                  STORE_CODE_W'(1) << (y % STORE_CODE_W);
    case (y)
      0: dut.u_rows.g_bank[0].u_store.arm_flip(COL_W'(x), 1, mask);
      1: dut.u_rows.g_bank[1].u_store.arm_flip(COL_W'(x), 1, mask);
      2: dut.u_rows.g_bank[2].u_store.arm_flip(COL_W'(x), 1, mask);
      3: dut.u_rows.g_bank[3].u_store.arm_flip(COL_W'(x), 1, mask);
      default: $fatal(1, "store injection row %0d not wired", y);
    endcase
  endtask

  task automatic arm_mark(input int pixel, input bit double_flip);
    int x = pixel % width;
    int y = pixel / width;
    logic [MARK_CODE_W-1:0] mask = double_flip ? MARK_CODE_W'(5) : MARK_CODE_W'(1) << (x % 6);
    case (y)
      0: dut.u_rows.g_bank[0].u_mark.arm_flip(COL_W'(x), 1, mask);
      1: dut.u_rows.g_bank[1].u_mark.arm_flip(COL_W'(x), 1, mask);
      2: dut.u_rows.g_bank[2].u_mark.arm_flip(COL_W'(x), 1, mask);
      3: dut.u_rows.g_bank[3].u_mark.arm_flip(COL_W'(x), 1, mask);
      default: $fatal(1, "mark injection row %0d not wired", y);
    endcase
  endtask

  function automatic bit was_removed(int pixel);
    return out_disp[pixel] == 16'hFFFF && in_disp[pixel] != 16'hFFFF;
  endfunction

  // Picks a pixel of rows 0 to 3 that the model removes (want_removed) or
  // keeps, or -1.
  function automatic int pick_pixel(bit want_removed);
    int candidates[$];
    for (int p = 0; p < width * 4 && p < width * height; p++) begin
      if (was_removed(p) == want_removed && in_disp[p] != 16'hFFFF) candidates.push_back(p);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic run_injection(input string name);
    int pixel;
    int saved_disp;
    int saved_conf;
    int saved_removed;

    // store, single flip: corrected and counted
    pixel = pick_pixel($urandom_range(1));
    if (pixel < 0) pixel = 0;
    arm_store(pixel, 1'b0);
    run_job({name, " store single"}, 1, 0);

    // store, double flip: 0xFFFF with MEMERR alone
    pixel = pick_pixel(1'b1);
    if (pixel < 0) pixel = pick_pixel(1'b0);
    if (pixel >= 0) begin
      saved_disp = out_disp[pixel];
      saved_conf = out_conf[pixel];
      saved_removed = removed_expected;
      if (was_removed(pixel)) removed_expected--;
      out_disp[pixel] = 16'hFFFF;
      out_conf[pixel] = 8'h40;
      arm_store(pixel, 1'b1);
      run_job({name, " store double"}, 0, 1);
      out_disp[pixel]  = saved_disp;
      out_conf[pixel]  = saved_conf;
      removed_expected = saved_removed;
    end

    // mark of a kept pixel, single then double flip
    pixel = pick_pixel(1'b0);
    if (pixel >= 0) begin
      arm_mark(pixel, 1'b0);
      run_job({name, " mark single"}, 1, 0);
      saved_conf = out_conf[pixel];
      out_conf[pixel] = out_conf[pixel] | 8'h40;
      arm_mark(pixel, 1'b1);
      run_job({name, " mark double"}, 0, 1);
      out_conf[pixel] = saved_conf;
    end

    // mark of a removed pixel: the walker rewrites the word before it is read
    pixel = pick_pixel(1'b1);
    if (pixel >= 0) begin
      arm_mark(pixel, 1'b1);
      run_job({name, " mark double overwritten"}, 0, 0);
    end
  endtask

  // ABORT AND RESET IN MID-FRAME
  task automatic run_abort(input string name, input bit by_reset);
    stop_after = width * height / 2 + $urandom_range(width);
    fork
      run_job({name, by_reset ? " reset" : " abort"}, 0, 0);
      begin
        wait (sent == stop_after);
        if (by_reset) begin
          checking = 1'b0;
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
        end
      end
    join
    stop_after = -1;
    // nothing may leave after the clear or reset
    repeat (50) begin
      @(posedge clk);
      if (m_out_valid) begin
        $error("%s: output valid after the job was dropped", name);
        errors++;
        break;
      end
    end
  endtask

  // MAIN
  initial begin
    int fd, seed;
    string name;
    string names[$];

    if (!$value$plusargs("cases=%s", case_dir)) $fatal(1, "no +cases=DIR given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen({case_dir, "/list.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/list.txt", case_dir);
    while ($fscanf(fd, "%s", name) == 1) names.push_back(name);
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "no cases in %s/list.txt", case_dir);

    stop_after = -1;
    paced = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    foreach (names[i]) begin
      load_case(names[i]);
      gap_pct   = $urandom_range(60);
      stall_pct = $urandom_range(60);
      run_job(names[i], 0, 0);
      $display("case %s %0dx%0d size %0d diff %0d removed %0d: %0d errors", names[i], width,
               height, spk_size, spk_diff, removed_expected, errors);
    end

    // rate: one pixel offered every second cycle, no back-pressure
    load_case(names[0]);
    paced = 1;
    stall_pct = 0;
    run_job({names[0], " paced"}, 0, 0);
    paced = 0;
    $display("paced input of %s: %0d cycles for %0d pixels", names[0],
             last_in_cycle - first_in_cycle, width * height);
    if (spk_size != 0 && last_in_cycle - first_in_cycle > 2 * (width * height - 1) + width) begin
      $error("paced input stalled: %0d cycles for %0d pixels", last_in_cycle - first_in_cycle,
             width * height);
      errors++;
    end

    // errors, aborts and resets on the last case with the filter on
    for (int i = names.size() - 1; i >= 0; i--) begin
      name = names[i];
      load_case(name);
      if (spk_size != 0 && height >= 4) break;
    end
    gap_pct   = 20;
    stall_pct = 20;
    run_injection(name);
    run_abort(name, 1'b0);
    run_job({name, " after abort"}, 0, 0);
    run_abort(name, 1'b1);
    run_job({name, " after reset"}, 0, 0);

    if (errors != 0) begin
      $fatal(1, "FAIL tb_asg_spk: %0d errors in %0d jobs", errors, jobs);
    end
    $display("PASS tb_asg_spk: %0d jobs", jobs);
    $finish;
  end

endmodule
