// Unit testbench of asg_cost against a behavioural model of the cost formulas.
`timescale 1ns / 1ps
`include "asg_defs.vh"

module tb_asg_cost #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16
);

  localparam DESC_W = `ASG_CENSUS_W;
  localparam GRADS_W = `ASG_GRADS_W;
  localparam COST_W = `ASG_COST_W;
  localparam TB_MAX_W = 200;
  localparam TB_MAX_H = 12;
  localparam WATCHDOG = 200000;  // cycles for the whole run

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      job_start;
  logic                      job_clear;
  logic [  `ASG_WIDTH_W-1:0] par_width;
  logic [ `ASG_HEIGHT_W-1:0] par_height;
  logic [  `ASG_NDISP_W-1:0] par_ndisp;
  logic [    `ASG_WIN_W-1:0] par_window;

  logic                      s_dl_valid;
  logic                      s_dl_ready;
  logic [        DESC_W-1:0] s_dl_data;
  logic [       GRADS_W-1:0] s_dl_grads;
  logic                      s_dl_poison;
  logic                      s_dl_eol;
  logic                      s_dl_eof;
  logic                      s_dr_valid;
  logic                      s_dr_ready;
  logic [        DESC_W-1:0] s_dr_data;
  logic                      s_dr_poison;
  logic                      s_dr_eol;
  logic                      s_dr_eof;

  logic                      m_cost_valid;
  logic                      m_cost_ready;
  logic [  LANES*COST_W-1:0] m_cost_data;
  logic [       GRADS_W-1:0] m_cost_grads;
  logic                      m_cost_flag;
  logic                      m_cost_first;
  logic                      m_cost_last;
  logic                      m_cost_eol;
  logic                      m_cost_eof;
  logic [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  logic [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_cost #(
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
      .par_window    (par_window),
      .s_dl_valid    (s_dl_valid),
      .s_dl_ready    (s_dl_ready),
      .s_dl_data     (s_dl_data),
      .s_dl_grads    (s_dl_grads),
      .s_dl_poison   (s_dl_poison),
      .s_dl_eol      (s_dl_eol),
      .s_dl_eof      (s_dl_eof),
      .s_dr_valid    (s_dr_valid),
      .s_dr_ready    (s_dr_ready),
      .s_dr_data     (s_dr_data),
      .s_dr_poison   (s_dr_poison),
      .s_dr_eol      (s_dr_eol),
      .s_dr_eof      (s_dr_eof),
      .m_cost_valid  (m_cost_valid),
      .m_cost_ready  (m_cost_ready),
      .m_cost_data   (m_cost_data),
      .m_cost_grads  (m_cost_grads),
      .m_cost_flag   (m_cost_flag),
      .m_cost_first  (m_cost_first),
      .m_cost_last   (m_cost_last),
      .m_cost_eol    (m_cost_eol),
      .m_cost_eof    (m_cost_eof),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // JOB IMAGE
  int                 width;
  int                 height;
  int                 ndisp;
  int                 window;
  int                 left_gap;  // percent of cycles without valid
  int                 right_gap;
  int                 stall;  // percent of cycles without ready
  logic [ DESC_W-1:0] left_desc                                    [TB_MAX_H][TB_MAX_W];
  logic [ DESC_W-1:0] right_desc                                   [TB_MAX_H][TB_MAX_W];
  logic [GRADS_W-1:0] left_grads                                   [TB_MAX_H][TB_MAX_W];
  logic               left_poison                                  [TB_MAX_H][TB_MAX_W];
  logic               right_poison                                 [TB_MAX_H][TB_MAX_W];
  int                 errors;
  int                 checked;

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int ones(logic [DESC_W-1:0] bits);
    int count = 0;
    for (int i = 0; i < DESC_W; i++) count += bits[i];
    return count;
  endfunction

  // SECDED injection: words with a double flip, per camera, row and column
  logic bad_left[TB_MAX_H][TB_MAX_W];
  logic bad_right[TB_MAX_H][TB_MAX_W];
  int expect_corr;
  int expect_uncorr;
  int seen_corr;
  int seen_uncorr;
  int base_corr;
  int base_uncorr;

  // A descriptor of row r is live for output row r - 2 and read from its
  // line for every other output row.
  function automatic logic [DESC_W-1:0] used_left(int y, int r, int c);
    return (bad_left[r][c] && r != y + 2) ? '0 : left_desc[r][c];
  endfunction

  function automatic logic [DESC_W-1:0] used_right(int y, int r, int c);
    return (bad_right[r][c] && r != y + 2) ? '0 : right_desc[r][c];
  endfunction

  // matching cost of the specification
  function automatic int hamming(int x, int y, int r, int d);
    if (x < d) return 62;
    return ones(used_left(y, r, x) ^ used_right(y, r, x - d));
  endfunction

  function automatic int model_cost(int x, int y, int d);
    int radius = (window - 1) / 2;
    int shift = (window == 1) ? 0 : ((window == 3) ? 2 : 3);
    int box = 0;
    if (d > x) return 127;
    for (int u = -radius; u <= radius; u++)
    for (int v = -radius; v <= radius; v++)
    box += hamming(clamp(x + u, 0, width - 1), y, clamp(y + v, 0, height - 1), d);
    box = box >>> shift;
    return (box > 127) ? 127 : box;
  endfunction

  function automatic logic model_flag(int x, int y);
    int   radius = (window - 1) / 2;
    logic flag = 1'b0;
    for (int u = -radius; u <= radius; u++) begin
      for (int v = -radius; v <= radius; v++) begin
        int column = clamp(x + u, 0, width - 1);
        int row = clamp(y + v, 0, height - 1);
        flag |= left_poison[row][column] | (bad_left[row][column] && row != y + 2);
        for (int d = 0; d <= x && d < ndisp; d++) begin
          if (column >= d) begin
            flag |= right_poison[row][column-d] | (bad_right[row][column-d] && row != y + 2);
          end
        end
      end
    end
    return flag;
  endfunction

  function automatic logic [GRADS_W-1:0] model_grads(int x, int y);
    return bad_left[y][x] ? '0 : left_grads[y][x];
  endfunction

  // line reads of row r in one job: every output row whose window holds r,
  // except the one that takes r live
  function automatic int reads_of_row(int r);
    int radius = (window - 1) / 2;
    int count = 0;
    for (int y = 0; y < height; y++) begin
      logic used = 1'b0;
      for (int v = -radius; v <= radius; v++) begin
        if (clamp(y + v, 0, height - 1) == r && r != y + 2) used = 1'b1;
      end
      count += used;
    end
    return count;
  endfunction

  task automatic make_image(int shift_true, int poison_rate);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        left_desc[y][x]    = DESC_W'({$urandom(), $urandom()});
        left_grads[y][x]   = GRADS_W'({$urandom(), $urandom()});
        left_poison[y][x]  = ($urandom_range(999) < poison_rate);
        right_poison[y][x] = ($urandom_range(999) < poison_rate);
      end
    end
    // the right image matches the left one at a fixed shift with a few flips
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (x + shift_true < width) begin
          int flips = $urandom_range(6);
          right_desc[y][x] = left_desc[y][x+shift_true];
          for (int f = 0; f < flips; f++) begin
            int flip_bit = $urandom_range(DESC_W - 1);
            right_desc[y][x][flip_bit] = ~right_desc[y][x][flip_bit];
          end
        end else begin
          right_desc[y][x] = DESC_W'({$urandom(), $urandom()});
        end
      end
    end
  endtask

  // DRIVERS
  // JOB START
  task automatic start_job();
    par_width  <= 16'(width);
    par_height <= 16'(height);
    par_ndisp  <= 8'(ndisp);
    par_window <= 3'(window);
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic random_ready();
    forever begin
      m_cost_ready <= ($urandom_range(99) >= 30);
      @(posedge clk);
    end
  endtask

  task automatic drive_left();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        while ($urandom_range(
            99
        ) < left_gap) begin
          s_dl_valid <= 1'b0;
          @(posedge clk);
        end
        s_dl_valid  <= 1'b1;
        s_dl_data   <= left_desc[y][x];
        s_dl_grads  <= left_grads[y][x];
        s_dl_poison <= left_poison[y][x];
        s_dl_eol    <= (x == width - 1);
        s_dl_eof    <= (x == width - 1) && (y == height - 1);
        @(negedge clk);
        while (!s_dl_ready) @(negedge clk);
        @(posedge clk);
      end
    end
    s_dl_valid <= 1'b0;
  endtask

  task automatic drive_right();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        while ($urandom_range(
            99
        ) < right_gap) begin
          s_dr_valid <= 1'b0;
          @(posedge clk);
        end
        s_dr_valid  <= 1'b1;
        s_dr_data   <= right_desc[y][x];
        s_dr_poison <= right_poison[y][x];
        s_dr_eol    <= (x == width - 1);
        s_dr_eof    <= (x == width - 1) && (y == height - 1);
        @(negedge clk);
        while (!s_dr_ready) @(negedge clk);
        @(posedge clk);
      end
    end
    s_dr_valid <= 1'b0;
  endtask

  // MONITOR
  task automatic check_output();
    int groups = ndisp / LANES;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        logic flag = model_flag(x, y);
        for (int g = 0; g < groups; g++) begin
          forever begin
            m_cost_ready <= ($urandom_range(99) >= stall);
            @(negedge clk);
            if (m_cost_valid && m_cost_ready) break;
            @(posedge clk);
          end
          for (int l = 0; l < LANES; l++) begin
            int expected = model_cost(x, y, g * LANES + l);
            int got = int'(m_cost_data[l*COST_W+:COST_W]);
            if (got != expected) begin
              errors++;
              if (errors < 20)
                $error(
                    "cost (%0d,%0d) d=%0d: got %0d expected %0d", x, y, g * LANES + l, got, expected
                );
            end
          end
          if (m_cost_grads !== model_grads(
                  x, y
              ) || m_cost_flag !== flag || m_cost_first !== (g == 0) || m_cost_last !==
                  (g == groups - 1) || m_cost_eol !== ((x == width - 1) && (g == groups - 1)) ||
                  m_cost_eof !== ((x == width - 1) && (y == height - 1) && (g == groups - 1))) begin
            errors++;
            if (errors < 20)
              $error(
                  "side band (%0d,%0d) g=%0d: flag %0b/%0b first %0b last %0b eol %0b eof %0b grads %0s",
                  x,
                  y,
                  g,
                  m_cost_flag,
                  flag,
                  m_cost_first,
                  m_cost_last,
                  m_cost_eol,
                  m_cost_eof,
                  (m_cost_grads === model_grads(
                      x, y
                  )) ? "ok" : "bad"
              );
          end
          checked++;
          @(posedge clk);
        end
      end
    end
    m_cost_ready <= 1'b0;
  endtask

  // SECDED events of the line reads
  always @(posedge clk) begin
    if (rst_n && (ecc_corr_cnt != 0 || ecc_uncorr_cnt != 0) && $test$plusargs("tb_debug"))
      $display("%0t SECDED event corr %0d uncorr %0d", $time, ecc_corr_cnt, ecc_uncorr_cnt);
    if (rst_n) begin
      seen_corr   <= seen_corr + ecc_corr_cnt;
      seen_uncorr <= seen_uncorr + ecc_uncorr_cnt;
    end
  end

  int cycle = 0;
  int job_cycles;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: run not finished after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  // fault injection into the line RAMs of the unit
  localparam TB_MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;
  localparam TB_USE_2P = (TB_MIN_DISP / LANES) < 2;
  localparam [127:0] DOUBLE_FLIP = (128'd1 << 3) | (128'd1 << 40);
  localparam [127:0] SINGLE_FLIP = (128'd1 << 10);

  generate
    if (TB_USE_2P) begin : g_inject
      task automatic flip(int right, int line, int column, int writes, logic [127:0] mask);
        case ({
          right[0], line[1:0]
        })
          3'd0: dut.u_lines.g_line[0].g_2p.u_left.arm_flip(column, writes, mask);
          3'd1: dut.u_lines.g_line[1].g_2p.u_left.arm_flip(column, writes, mask);
          3'd2: dut.u_lines.g_line[2].g_2p.u_left.arm_flip(column, writes, mask);
          3'd3: dut.u_lines.g_line[3].g_2p.u_left.arm_flip(column, writes, mask);
          3'd4: dut.u_lines.g_line[0].g_2p.u_right.arm_flip(column, writes, mask);
          3'd5: dut.u_lines.g_line[1].g_2p.u_right.arm_flip(column, writes, mask);
          3'd6: dut.u_lines.g_line[2].g_2p.u_right.arm_flip(column, writes, mask);
          default: dut.u_lines.g_line[3].g_2p.u_right.arm_flip(column, writes, mask);
        endcase
      endtask
    end else begin : g_inject
      task automatic flip(int right, int line, int column, int writes, logic [127:0] mask);
        case ({
          right[0], line[1:0]
        })
          3'd0: dut.u_lines.g_line[0].g_1p.u_left.arm_flip(column, writes, mask);
          3'd1: dut.u_lines.g_line[1].g_1p.u_left.arm_flip(column, writes, mask);
          3'd2: dut.u_lines.g_line[2].g_1p.u_left.arm_flip(column, writes, mask);
          3'd3: dut.u_lines.g_line[3].g_1p.u_left.arm_flip(column, writes, mask);
          3'd4: dut.u_lines.g_line[0].g_1p.u_right.arm_flip(column, writes, mask);
          3'd5: dut.u_lines.g_line[1].g_1p.u_right.arm_flip(column, writes, mask);
          3'd6: dut.u_lines.g_line[2].g_1p.u_right.arm_flip(column, writes, mask);
          default: dut.u_lines.g_line[3].g_1p.u_right.arm_flip(column, writes, mask);
        endcase
      endtask
    end
  endgenerate

  // One double and one single flip per camera, in different lines, each
  // armed for the write of a chosen row of this job.
  task automatic inject_errors();
    for (int right = 0; right < 2; right++) begin
      int row_double = $urandom_range(height - 1);
      int row_single = $urandom_range(height - 1);
      int column_double = $urandom_range(width - 1);
      int column_single = $urandom_range(width - 1);
      while ((row_single % 4) == (row_double % 4)) row_single = $urandom_range(height - 1);
      g_inject.flip(right, row_double % 4, column_double, row_double / 4 + 1, DOUBLE_FLIP);
      g_inject.flip(right, row_single % 4, column_single, row_single / 4 + 1, SINGLE_FLIP);
      if (right != 0) bad_right[row_double][column_double] = 1'b1;
      else bad_left[row_double][column_double] = 1'b1;
      if ($test$plusargs("tb_debug"))
        $display(
            "flip camera %0d: double row %0d column %0d reads %0d, single row %0d column %0d reads %0d",
            right,
            row_double,
            column_double,
            reads_of_row(
                row_double
            ),
            row_single,
            column_single,
            reads_of_row(
                row_single
            )
        );
      expect_uncorr += reads_of_row(row_double);
      expect_corr += reads_of_row(row_single);
    end
  endtask

  task automatic run_job(int job_width, int job_height, int job_disp, int job_window, int gap,
                         int back_pressure, int inject);
    width     = job_width;
    height    = job_height;
    ndisp     = job_disp;
    window    = job_window;
    left_gap  = gap;
    right_gap = gap / 2;
    stall     = back_pressure;
    make_image($urandom_range(ndisp - 1), 8);
    for (int y = 0; y < TB_MAX_H; y++) begin
      for (int x = 0; x < TB_MAX_W; x++) begin
        bad_left[y][x]  = 1'b0;
        bad_right[y][x] = 1'b0;
      end
    end
    expect_corr   = 0;
    expect_uncorr = 0;
    if (inject != 0) inject_errors();
    base_corr   = seen_corr;
    base_uncorr = seen_uncorr;
    start_job();
    job_cycles = cycle;
    fork
      drive_left();
      drive_right();
      check_output();
    join
    job_cycles = cycle - job_cycles;
    repeat (20) begin
      @(posedge clk);
      if (m_cost_valid) begin
        $error("cost transfer after the end of the job");
        errors++;
      end
    end
    if (seen_corr - base_corr != expect_corr || seen_uncorr - base_uncorr != expect_uncorr) begin
      $error("SECDED counts: corrected %0d expected %0d, uncorrectable %0d expected %0d",
             seen_corr - base_corr, expect_corr, seen_uncorr - base_uncorr, expect_uncorr);
      errors++;
    end
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    $display("job W=%0d H=%0d D=%0d window=%0d gap=%0d stall=%0d", width, height, ndisp, window,
             gap, back_pressure);
    $display("    %0d cycles for %0d groups, %0d corrected and %0d uncorrectable reads, %0d errors",
             job_cycles, width * height * ndisp / LANES, expect_corr, expect_uncorr, errors);
  endtask

  // A job broken off by job_clear (use_reset = 0) or by rst_n in mid-frame.
  // The costs before the break are not checked, and the next job must be
  // exact.
  task automatic break_job(int job_width, int job_height, int job_disp, int job_window,
                           int use_reset);
    int break_cycle = $urandom_range(3000, 300);
    width     = job_width;
    height    = job_height;
    ndisp     = job_disp;
    window    = job_window;
    left_gap  = 20;
    right_gap = 10;
    make_image($urandom_range(ndisp - 1), 8);
    start_job();
    fork
      begin
        fork
          drive_left();
          drive_right();
          random_ready();
        join_none
        repeat (break_cycle) @(posedge clk);
        disable fork;
      end
    join
    s_dl_valid   <= 1'b0;
    s_dr_valid   <= 1'b0;
    m_cost_ready <= 1'b0;
    if (use_reset != 0) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      job_clear <= 1'b1;
      @(posedge clk);
      job_clear <= 1'b0;
    end
    repeat (10) begin
      @(posedge clk);
      if (m_cost_valid || s_dl_ready || s_dr_ready) begin
        $error("unit not idle after the break");
        errors++;
      end
    end
    $display("job W=%0d H=%0d D=%0d window=%0d broken off by %0s after %0d cycles", width, height,
             ndisp, window, (use_reset != 0) ? "reset" : "job_clear", break_cycle);
  endtask

  // A job cleared in the cycle that decodes its first line read with a SECDED
  // error. Every decoded event, the one of the clear cycle included, must
  // reach the count outputs exactly once. Only one flip is armed, so none is
  // left armed for the next job.
  task automatic clear_at_event_job(int job_width, int job_height, int job_disp, int job_window,
                                    int right, int double_flip);
    int decoded_corr = 0;
    int decoded_uncorr = 0;
    int event_cycle;
    int row;
    width     = job_width;
    height    = job_height;
    ndisp     = job_disp;
    window    = job_window;
    left_gap  = 20;
    right_gap = 10;
    make_image($urandom_range(ndisp - 1), 8);
    row = $urandom_range(height - 1);
    g_inject.flip(right, row % 4, $urandom_range(width - 1), row / 4 + 1,
                  (double_flip != 0) ? DOUBLE_FLIP : SINGLE_FLIP);
    base_corr   = seen_corr;
    base_uncorr = seen_uncorr;
    start_job();
    fork
      begin
        fork
          drive_left();
          drive_right();
          random_ready();
        join_none
        while (decoded_corr + decoded_uncorr == 0) begin
          @(negedge clk);
          decoded_corr += int'(dut.u_lines.corr_sum);
          decoded_uncorr += int'(dut.u_lines.uncorr_sum);
        end
        event_cycle = cycle;
        job_clear <= 1'b1;
        @(posedge clk);
        disable fork;
      end
    join
    job_clear    <= 1'b0;
    s_dl_valid   <= 1'b0;
    s_dr_valid   <= 1'b0;
    m_cost_ready <= 1'b0;
    repeat (10) @(posedge clk);
    if (seen_corr - base_corr != decoded_corr || seen_uncorr - base_uncorr != decoded_uncorr) begin
      $error("SECDED counts at a clear: corrected %0d decoded %0d, uncorrectable %0d decoded %0d",
             seen_corr - base_corr, decoded_corr, seen_uncorr - base_uncorr, decoded_uncorr);
      errors++;
    end
    $display("job W=%0d H=%0d D=%0d window=%0d cleared at cycle %0d with %0d and %0d decoded",
             width, height, ndisp, window, event_cycle, decoded_corr, decoded_uncorr);
  endtask

  initial begin
    rst_n        = 1'b0;
    job_start    = 1'b0;
    job_clear    = 1'b0;
    par_width    = '0;
    par_height   = '0;
    par_ndisp    = '0;
    par_window   = '0;
    s_dl_valid   = 1'b0;
    s_dr_valid   = 1'b0;
    s_dl_data    = '0;
    s_dl_grads   = '0;
    s_dl_poison  = 1'b0;
    s_dl_eol     = 1'b0;
    s_dl_eof     = 1'b0;
    s_dr_data    = '0;
    s_dr_poison  = 1'b0;
    s_dr_eol     = 1'b0;
    s_dr_eof     = 1'b0;
    m_cost_ready = 1'b0;
    errors       = 0;
    checked      = 0;
    seen_corr    = 0;
    seen_uncorr  = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_job(64, 8, 32, 1, 20, 20, 0);
    run_job(65, 9, MAX_DISP, 1, 30, 30, 0);
    run_job(65, 8, 32, 3, 10, 40, 0);
    run_job(64, 8, MAX_DISP, 3, 40, 10, 0);
    run_job(65, 10, 32, 5, 0, 0, 0);
    run_job(65, 8, MAX_DISP, 5, 25, 25, 0);
    run_job(64, 8, 2 * LANES, 5, 50, 60, 0);
    run_job(65, 11, 32, 1, 20, 20, 1);
    run_job(64, 12, MAX_DISP, 3, 20, 20, 1);
    run_job(65, 12, 32, 5, 10, 30, 1);
    run_job(65, 9, MAX_DISP, 5, 30, 10, 1);
    run_job(200, 8, MAX_DISP, 3, 10, 10, 1);
    break_job(65, 10, 32, 5, 0);
    run_job(64, 8, 32, 3, 20, 20, 0);
    break_job(64, 9, MAX_DISP, 3, 1);
    run_job(65, 8, MAX_DISP, 5, 20, 20, 0);
    clear_at_event_job(65, 10, 32, 5, 0, 0);
    run_job(64, 8, MAX_DISP, 3, 20, 20, 1);
    clear_at_event_job(64, 9, MAX_DISP, 3, 1, 1);
    run_job(65, 8, 32, 1, 20, 20, 1);

    if (errors != 0) begin
      $error("FAIL tb_asg_cost: %0d errors", errors);
    end else begin
      $display("PASS tb_asg_cost");
    end
    $finish;
  end

endmodule
