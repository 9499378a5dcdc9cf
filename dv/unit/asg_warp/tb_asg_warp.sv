// Unit testbench of asg_warp against a behavioural read client and the grid formula.
`include "asg_defs.vh"

module tb_asg_warp #(
    parameter int MAX_WIDTH = 1024
);

  localparam int MAX_NX = (MAX_WIDTH + 14) / 16 + 1;
  localparam int MEM_BYTES = 1 << 16;
  localparam int CREDIT_WORDS = `ASG_WARP_RSP_WORDS;
  localparam int BURST_WORDS = 16;
  localparam int MAX_BURSTS = 8;
  localparam int CODE_W = 72;
  localparam int SEED = 32'h0057_a4b9;
  localparam longint WATCHDOG_BASE = 20_000;

  // DUT PORTS
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        job_start = 1'b0;
  logic                        job_clear = 1'b0;
  logic [     `ASG_ADDR_W-1:0] par_grid_addr = '0;
  logic [   `ASG_STRIDE_W-1:0] par_grid_stride = '0;
  logic [    `ASG_WIDTH_W-1:0] par_width = '0;
  logic [   `ASG_HEIGHT_W-1:0] par_height = '0;
  logic                        m_req_valid;
  logic                        m_req_ready = 1'b0;
  logic [     `ASG_ADDR_W-1:0] m_req_addr;
  logic [`ASG_REQ_BYTES_W-1:0] m_req_bytes;
  logic                        s_rsp_valid = 1'b0;
  logic [ `ASG_AXI_DATA_W-1:0] s_rsp_data = '0;
  logic                        s_rsp_last = 1'b0;
  logic                        m_rsp_credit;
  logic                        m_coord_l_valid;
  logic                        m_coord_l_ready = 1'b0;
  logic [    `ASG_COORD_W-1:0] m_coord_l_sx;
  logic [    `ASG_COORD_W-1:0] m_coord_l_sy;
  logic                        m_coord_l_poison;
  logic                        m_coord_l_eol;
  logic                        m_coord_l_eof;
  logic                        m_coord_r_valid;
  logic                        m_coord_r_ready = 1'b0;
  logic [    `ASG_COORD_W-1:0] m_coord_r_sx;
  logic [    `ASG_COORD_W-1:0] m_coord_r_sy;
  logic                        m_coord_r_poison;
  logic                        m_coord_r_eol;
  logic                        m_coord_r_eof;
  logic [  `ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  logic [  `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_warp #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_clear       (job_clear),
      .par_grid_addr   (par_grid_addr),
      .par_grid_stride (par_grid_stride),
      .par_width       (par_width),
      .par_height      (par_height),
      .m_req_valid     (m_req_valid),
      .m_req_ready     (m_req_ready),
      .m_req_addr      (m_req_addr),
      .m_req_bytes     (m_req_bytes),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_data      (s_rsp_data),
      .s_rsp_last      (s_rsp_last),
      .m_rsp_credit    (m_rsp_credit),
      .m_coord_l_valid (m_coord_l_valid),
      .m_coord_l_ready (m_coord_l_ready),
      .m_coord_l_sx    (m_coord_l_sx),
      .m_coord_l_sy    (m_coord_l_sy),
      .m_coord_l_poison(m_coord_l_poison),
      .m_coord_l_eol   (m_coord_l_eol),
      .m_coord_l_eof   (m_coord_l_eof),
      .m_coord_r_valid (m_coord_r_valid),
      .m_coord_r_ready (m_coord_r_ready),
      .m_coord_r_sx    (m_coord_r_sx),
      .m_coord_r_sy    (m_coord_r_sy),
      .m_coord_r_poison(m_coord_r_poison),
      .m_coord_r_eol   (m_coord_r_eol),
      .m_coord_r_eof   (m_coord_r_eof),
      .ecc_corr_cnt    (ecc_corr_cnt),
      .ecc_uncorr_cnt  (ecc_uncorr_cnt)
  );

  // GRID MEMORY AND MODEL STATE
  byte unsigned mem[MEM_BYTES];
  int nx;
  int ny;
  int bad_i = -1;  // node whose stored word has a double error
  int bad_j = -1;

  // RESPONDER SETTINGS
  int lat_min = 1;
  int lat_max = 4;
  int req_ready_pct = 100;
  int rsp_gap_pct = 0;
  int ready_pct[2] = '{100, 100};
  bit stopping = 1'b0;

  // RESPONDER STATE
  typedef struct {
    int unsigned addr;
    int          words;
    bit          last;
    longint      due;
  } burst_t;

  burst_t pend_q      [$];
  burst_t flight_q    [$];
  int     credit;
  int     rsp_word;
  int     req_count;
  longint cycle = 0;
  int     errors = 0;

  // CHECKER STATE, index 0 left, 1 right
  int     exp_x       [2];
  int     exp_y       [2];
  int     out_count   [2];
  bit     saw_eof     [2];
  bit     seen_first  [2];
  int     bubbles     [2];
  longint first_cycle;
  int     corr_seen;
  int     uncorr_seen;

  int     heights     [3] = '{8, 17, 40};

  // GRID NODES
  function automatic logic [63:0] node_word(int i, int j);
    int unsigned a;
    logic [63:0] w;
    a = par_grid_addr + j * par_grid_stride + 8 * i;
    for (int b = 0; b < 8; b++) w[b*8+:8] = mem[(a+b)%MEM_BYTES];
    return w;
  endfunction

  function automatic int node_field(int i, int j, int field);
    logic [63:0] w;
    if (i < 0 || i >= nx || j < 0 || j >= ny) begin
      $fatal(1, "model used node (%0d, %0d) outside the %0dx%0d grid", i, j, nx, ny);
    end
    if (i == bad_i && j == bad_j) return 0;
    w = node_word(i, j);
    return int'(signed'(w[field*16+:16]));
  endfunction

  function automatic bit node_bad(int i, int j);
    return i == bad_i && j == bad_j;
  endfunction

  // REFERENCE FORMULA
  // Vertical then horizontal, weights in sixteenths, nodes of zero weight unused.
  function automatic int column_sum(int i, int j, int fy, int field);
    int a;
    a = node_field(i, j, field) * (16 - fy);
    if (fy != 0) a += node_field(i, j + 1, field) * fy;
    return a;
  endfunction

  function automatic int model_coord(int x, int y, int field);
    int i, j, fx, fy, a, b, s;
    i  = x >> 4;
    fx = x & 15;
    j  = y >> 4;
    fy = y & 15;
    a  = column_sum(i, j, fy, field);
    s  = a * (16 - fx) + 128;
    if (fx != 0) begin
      b = column_sum(i + 1, j, fy, field);
      s += b * fx;
    end
    return s >>> 8;
  endfunction

  function automatic bit model_poison(int x, int y);
    int i, j, fx, fy;
    bit p;
    i  = x >> 4;
    fx = x & 15;
    j  = y >> 4;
    fy = y & 15;
    p  = node_bad(i, j) || (fy != 0 && node_bad(i, j + 1));
    if (fx != 0) p |= node_bad(i + 1, j) || (fy != 0 && node_bad(i + 1, j + 1));
    return p;
  endfunction

  // Reads of node row j: one per output row in which it has a nonzero weight
  function automatic int node_reads(int j);
    int n = 0;
    for (int y = 0; y < int'(par_height); y++) begin
      if ((y >> 4) == j || ((y >> 4) == j - 1 && (y & 15) != 0)) n++;
    end
    return n;
  endfunction

  // READ CLIENT RESPONDER
  // Requests are split into bursts at 16 words and 4 KiB, and a burst is
  // issued only when the credit covers all its words, as the read manager does.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || job_clear) begin
      pend_q.delete();
      flight_q.delete();
      credit   = CREDIT_WORDS;
      rsp_word = 0;
      s_rsp_valid <= 1'b0;
      s_rsp_last  <= 1'b0;
      m_req_ready <= 1'b0;
    end else begin
      // requests
      if (m_req_valid && m_req_ready) begin
        int unsigned exp_addr;
        int unsigned a;
        int words;
        exp_addr = par_grid_addr + req_count * par_grid_stride;
        if (m_req_addr !== exp_addr || int'(m_req_bytes) != 8 * nx || req_count >= ny) begin
          $error("request %0d: addr %h bytes %0d, expected %h %0d of %0d rows", req_count,
                 m_req_addr, m_req_bytes, exp_addr, 8 * nx, ny);
          errors++;
        end
        a = m_req_addr;
        words = int'(m_req_bytes) / 8;
        while (words > 0) begin
          burst_t bu;
          int n;
          n = (4096 - int'(a % 4096)) / 8;
          if (n > BURST_WORDS) n = BURST_WORDS;
          if (n > words) n = words;
          bu.addr  = a;
          bu.words = n;
          bu.last  = (n == words);
          bu.due   = 0;
          pend_q.push_back(bu);
          a += 8 * n;
          words -= n;
        end
        req_count++;
      end
      m_req_ready <= !stopping && ($urandom_range(99) < req_ready_pct);

      // credit returns
      if (m_rsp_credit) begin
        credit++;
        if (credit > CREDIT_WORDS) begin
          $error("credit returned beyond %0d words", CREDIT_WORDS);
          errors++;
        end
      end

      // burst issue
      if (!stopping && pend_q.size() != 0 && flight_q.size() < MAX_BURSTS &&
          credit >= pend_q[0].words) begin
        burst_t bu;
        longint due;
        bu  = pend_q.pop_front();
        due = cycle + longint'(lat_min) + longint'($urandom_range(lat_max - lat_min));
        if (flight_q.size() != 0 && flight_q[$].due > due) due = flight_q[$].due;
        bu.due = due;
        credit -= bu.words;
        flight_q.push_back(bu);
      end

      // response words
      s_rsp_valid <= 1'b0;
      s_rsp_last  <= 1'b0;
      if (flight_q.size() != 0 && flight_q[0].due <= cycle && $urandom_range(
              99
          ) >= rsp_gap_pct) begin
        logic [63:0] word;
        for (int b = 0; b < 8; b++) begin
          word[b*8+:8] = mem[(flight_q[0].addr+8*rsp_word+b)%MEM_BYTES];
        end
        s_rsp_valid <= 1'b1;
        s_rsp_data  <= word;
        s_rsp_last  <= flight_q[0].last && (rsp_word == flight_q[0].words - 1);
        if (rsp_word == flight_q[0].words - 1) begin
          rsp_word = 0;
          void'(flight_q.pop_front());
        end else begin
          rsp_word++;
        end
      end
    end
  end

  // COORDINATE CHECKERS
  task automatic check_coord(input int s, input logic [15:0] sx, input logic [15:0] sy,
                             input logic poison, input logic eol, input logic eof);
    int x, y, exp_sx, exp_sy;
    bit exp_poison, exp_eol, exp_eof;
    x = exp_x[s];
    y = exp_y[s];
    exp_sx = model_coord(x, y, 2 * s);
    exp_sy = model_coord(x, y, 2 * s + 1);
    exp_poison = model_poison(x, y);
    exp_eol = (x == int'(par_width) - 1);
    exp_eof = exp_eol && (y == int'(par_height) - 1);
    if (saw_eof[s]) begin
      $error("stream %0d: coordinate after the end of frame", s);
      errors++;
    end else if (sx !== 16'(exp_sx) || sy !== 16'(exp_sy) || poison !== exp_poison ||
                 eol !== exp_eol || eof !== exp_eof) begin
      $error(
          "stream %0d pixel (%0d, %0d): sx %h sy %h poison %0d eol %0d eof %0d, expected %h %h %0d %0d %0d",
          s, x, y, sx, sy, poison, eol, eof, 16'(exp_sx), 16'(exp_sy), exp_poison, exp_eol,
          exp_eof);
      errors++;
    end
    out_count[s]++;
    if (eof) saw_eof[s] = 1'b1;
    if (exp_eol) begin
      exp_x[s] = 0;
      exp_y[s]++;
    end else begin
      exp_x[s]++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Bubbles count from the first transfer of output row 2, so the wait
      // for grid row 1 at the start of row 1 is left out.
      if (seen_first[0] && !saw_eof[0] && !m_coord_l_valid) bubbles[0]++;
      if (seen_first[1] && !saw_eof[1] && !m_coord_r_valid) bubbles[1]++;
      if (m_coord_l_valid && m_coord_l_ready) begin
        if (exp_y[0] >= 2) seen_first[0] = 1'b1;
        check_coord(0, m_coord_l_sx, m_coord_l_sy, m_coord_l_poison, m_coord_l_eol, m_coord_l_eof);
      end
      if (m_coord_r_valid && m_coord_r_ready) begin
        if (exp_y[1] >= 2) seen_first[1] = 1'b1;
        check_coord(1, m_coord_r_sx, m_coord_r_sy, m_coord_r_poison, m_coord_r_eol, m_coord_r_eof);
      end
      if (m_coord_l_valid && first_cycle < 0) first_cycle = cycle;
      corr_seen += int'(ecc_corr_cnt);
      uncorr_seen += int'(ecc_uncorr_cnt);
    end
    m_coord_l_ready <= rst_n && ($urandom_range(99) < ready_pct[0]);
    m_coord_r_ready <= rst_n && ($urandom_range(99) < ready_pct[1]);
  end

  // GRID SET-UP
  // kind 0 random nodes over the whole 16-bit range, 1 identity with a
  // right-camera shift, 2 smooth random warp
  task automatic load_grid(input int width, input int height, input int kind, input int stride,
                           input int unsigned addr);
    nx = (width - 1 + 15) / 16 + 1;
    ny = (height - 1 + 15) / 16 + 1;
    par_width = 16'(width);
    par_height = 16'(height);
    par_grid_stride = 16'(stride);
    par_grid_addr = addr;
    for (int j = 0; j < ny; j++) begin
      for (int b = 0; b < stride; b++) mem[(addr+j*stride+b)%MEM_BYTES] = 8'($urandom);
      for (int i = 0; i < nx; i++) begin
        logic [15:0] f [4];
        logic [63:0] w;
        case (kind)
          0: begin
            for (int k = 0; k < 4; k++) begin
              // a quarter of the fields at the ends of the range
              case ($urandom_range(
                  7
              ))
                0: f[k] = 16'h7FFF;
                1: f[k] = 16'h8000;
                default: f[k] = 16'($urandom);
              endcase
            end
          end
          1: begin
            f[0] = 16'(256 * i);
            f[1] = 16'(256 * j);
            f[2] = 16'(256 * i - 16 * 7);
            f[3] = 16'(256 * j);
          end
          default: begin
            f[0] = 16'(256 * i + $urandom_range(600) - 300);
            f[1] = 16'(256 * j + $urandom_range(600) - 300);
            f[2] = 16'(256 * i - 200 + $urandom_range(600) - 300);
            f[3] = 16'(256 * j + $urandom_range(64) - 32);
          end
        endcase
        w = {f[3], f[2], f[1], f[0]};
        for (int b = 0; b < 8; b++) mem[(addr+j*stride+8*i+b)%MEM_BYTES] = w[b*8+:8];
      end
    end
  endtask

  task automatic start_job();
    for (int s = 0; s < 2; s++) begin
      exp_x[s] = 0;
      exp_y[s] = 0;
      out_count[s] = 0;
      saw_eof[s] = 1'b0;
      seen_first[s] = 1'b0;
      bubbles[s] = 0;
    end
    req_count   = 0;
    first_cycle = -1;
    corr_seen   = 0;
    uncorr_seen = 0;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  task automatic clear_job();
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // JOB DRIVER
  // flip 0 none, 1 single-bit, 2 double-bit error in the stored node (fi, fj).
  // With job_width above width the job is a stripe pass: the grid is the
  // whole job's, and the pass starts at node first / 16 of every row.
  task automatic run_job(input string name, input int width, input int height, input int kind,
                         input int flip, input int fi, input int fj, input bit throughput,
                         input int job_width = 0, input int first = 0);
    int stride;
    int unsigned addr;
    longint start;
    longint cycles;
    longint limit;
    int exp_reads;
    int startup;
    addr = 8 * $urandom_range(4000);
    if (job_width > width) begin
      stride = 8 * ((job_width - 1 + 15) / 16 + 1) + 8 * $urandom_range(6);
      load_grid(job_width, height, kind, stride, addr);
      nx = (width - 1 + 15) / 16 + 1;
      par_width = 16'(width);
      par_grid_addr = addr + first / 2;
    end else begin
      stride = 8 * ((width - 1 + 15) / 16 + 1) + 8 * $urandom_range(6);
      load_grid(width, height, kind, stride, addr);
    end
    bad_i = (flip == 2) ? fi : -1;
    bad_j = (flip == 2) ? fj : -1;
    if (flip != 0) begin
      logic [CODE_W-1:0] mask;
      mask = (flip == 2) ? (72'h1 << 3) | (72'h1 << 41) : (72'h1 << ((fi % 2 != 0) ? 67 : 22));
      // row j sits in ring slot j mod 3 and is its (j / 3 + 1)-th write there
      dut.u_ram.arm_flip(8'((fj % 3) * MAX_NX + fi), fj / 3 + 1, mask);
    end
    start_job();
    start = cycle;
    limit = WATCHDOG_BASE + 40 * longint'(width) * longint'(height);
    while (!(saw_eof[0] && saw_eof[1])) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "watchdog: %s stalled at left (%0d, %0d), right (%0d, %0d)", name, exp_x[0],
               exp_y[0], exp_x[1], exp_y[1]);
      end
    end
    cycles = cycle - start;
    repeat (20) @(posedge clk);
    exp_reads = (flip != 0) ? node_reads(fj) : 0;
    if (out_count[0] != width * height || out_count[1] != width * height || req_count != ny ||
        credit != CREDIT_WORDS || pend_q.size() != 0 || flight_q.size() != 0) begin
      $error("%s end: %0d/%0d coordinates, %0d requests, credit %0d", name, out_count[0],
             out_count[1], req_count, credit);
      errors++;
    end
    if (corr_seen != ((flip == 1) ? exp_reads : 0) || uncorr_seen != ((flip == 2) ? exp_reads : 0))
    begin
      $error("%s: SECDED counts corr %0d uncorr %0d, expected %0d reads with a %0d-bit flip", name,
             corr_seen, uncorr_seen, exp_reads, flip);
      errors++;
    end
    // The first grid row must land before the first coordinate: its bursts
    // wait for each other's credit, a full latency each.
    startup = ((nx + BURST_WORDS - 1) / BURST_WORDS) * (lat_max + BURST_WORDS + 8) + 64;
    if (throughput && cycles > longint'(width * height) + longint'(startup)) begin
      $error("%s: %0d cycles for %0d pixels, more than %0d start-up cycles", name, cycles,
             width * height, startup);
      errors++;
    end
    if (throughput && (bubbles[0] != 0 || bubbles[1] != 0)) begin
      $error("%s: %0d/%0d cycles without a coordinate after output row 2 began", name, bubbles[0],
             bubbles[1]);
      errors++;
    end
    $display(
        "%s: W=%0d H=%0d lat %0d..%0d ready %0d/%0d%%: %0d cycles, first at %0d, %.4f per pixel, bubbles %0d/%0d, ecc %0d/%0d",
        name, width, height, lat_min, lat_max, ready_pct[0], ready_pct[1], cycles,
        first_cycle - start, real'(cycles) / real'(width * height), bubbles[0], bubbles[1],
        corr_seen, uncorr_seen);
    bad_i = -1;
    bad_j = -1;
    clear_job();
  endtask

  // A job cut short by job_clear after its reads drain, then idle checks.
  task automatic run_cut_job(input int width, input int height, input int run_cycles);
    load_grid(width, height, 0, 8 * ((width - 1 + 15) / 16 + 1), 32'h0000_0800);
    start_job();
    repeat (run_cycles) @(posedge clk);
    stopping = 1'b1;
    while (flight_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    stopping = 1'b0;
    repeat (50) begin
      @(posedge clk);
      if (m_req_valid || m_coord_l_valid || m_coord_r_valid || m_rsp_credit) begin
        $error("activity after job_clear");
        errors++;
      end
    end
    $display("cut job: W=%0d H=%0d cleared after %0d cycles, %0d/%0d coordinates checked", width,
             height, run_cycles, out_count[0], out_count[1]);
  endtask

  task automatic run_small_build();
    int sizes[2];
    sizes[0] = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
    sizes[1] = MAX_WIDTH;
    lat_min = 1;
    lat_max = 24;
    req_ready_pct = 70;
    rsp_gap_pct = 30;
    foreach (sizes[w]) begin
      foreach (heights[h]) begin
        ready_pct[0] = 30 + $urandom_range(60);
        ready_pct[1] = 30 + $urandom_range(60);
        run_job($sformatf("random %0dx%0d", sizes[w], heights[h]), sizes[w], heights[h], 0, 0, 0, 0,
                1'b0);
      end
    end
    lat_min = 100;
    lat_max = 100;
    req_ready_pct = 100;
    rsp_gap_pct = 0;
    ready_pct = '{100, 100};
    run_job("throughput identity", sizes[0], 40, 1, 0, 0, 0, 1'b1);
    run_job("throughput smooth", sizes[1], 40, 2, 0, 0, 0, 1'b1);
    lat_min = 2;
    lat_max = 40;
    rsp_gap_pct = 20;
    ready_pct = '{80, 70};
    run_job("single flip", sizes[1], 40, 2, 1, 1, 1, 1'b0);
    run_job("double flip after wrap", sizes[0], 40, 0, 2, 1, 3, 1'b0);
    run_cut_job(sizes[1], 17, 100);
    run_job("after clear", sizes[0], 17, 0, 0, 0, 0, 1'b0);

    // the last stripe pass of a 2033-pixel job
    if (MAX_WIDTH >= 256) begin
      ready_pct = '{90, 60};
      run_job("stripe pass", 2033 - 1792, 17, 1, 0, 0, 0, 1'b0, 2033, 1792);
      run_job("stripe pass", 2033 - 1792, 17, 0, 0, 0, 0, 1'b0, 2033, 1792);
    end
  endtask

  initial begin
    static int widths[4] = '{64, 65, 333, 1024};
    static int seed = SEED;
    void'($value$plusargs("tbseed=%d", seed));
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Smaller builds (the proof build among them) run their smallest and
    // largest widths only.
    if (MAX_WIDTH < 1024) begin
      run_small_build();
      if (errors != 0) $fatal(1, "FAIL tb_asg_warp: %0d errors", errors);
      $display("PASS tb_asg_warp");
      $finish;
    end

    // every size, random grid, random readiness and response gaps
    lat_min = 1;
    lat_max = 24;
    req_ready_pct = 70;
    rsp_gap_pct = 30;
    foreach (widths[w]) begin
      foreach (heights[h]) begin
        ready_pct[0] = 30 + $urandom_range(60);
        ready_pct[1] = 30 + $urandom_range(60);
        run_job($sformatf("random %0dx%0d", widths[w], heights[h]), widths[w], heights[h], 0, 0, 0,
                0, 1'b0);
      end
    end
    ready_pct = '{100, 20};
    run_job("identity, right stream slow", 333, 40, 1, 0, 0, 0, 1'b0);
    ready_pct = '{15, 95};
    run_job("smooth, left stream slow", 65, 17, 2, 0, 0, 0, 1'b0);

    // throughput: both streams always ready, 100-cycle latency, no gaps
    lat_min = 100;
    lat_max = 100;
    req_ready_pct = 100;
    rsp_gap_pct = 0;
    ready_pct = '{100, 100};
    run_job("throughput identity", 64, 40, 1, 0, 0, 0, 1'b1);
    run_job("throughput identity", 1024, 40, 1, 0, 0, 0, 1'b1);
    run_job("throughput random", 333, 40, 0, 0, 0, 0, 1'b1);
    run_job("throughput smooth", 65, 100, 2, 0, 0, 0, 1'b1);

    // at 200 cycles a grid row takes longer than an output row of width 64,
    // so only the third ring slot keeps band changes free of bubbles
    lat_min = 200;
    lat_max = 200;
    run_job("throughput 200-cycle latency", 64, 100, 2, 0, 0, 0, 1'b1);
    run_job("throughput 200-cycle latency", 1024, 40, 2, 0, 0, 0, 1'b1);

    // responses back to back, so ring writes hold the port for whole rows
    lat_min = 1;
    lat_max = 1;
    run_job("back-to-back responses", 1024, 40, 0, 0, 0, 0, 1'b1);
    run_job("back-to-back responses", 64, 40, 2, 0, 0, 0, 1'b1);

    // SECDED: one corrected node, then double errors before and after the ring wraps
    lat_min = 2;
    lat_max = 40;
    rsp_gap_pct = 20;
    ready_pct = '{80, 70};
    run_job("single flip", 333, 40, 2, 1, 7, 1, 1'b0);
    run_job("double flip", 65, 40, 0, 2, 4, 2, 1'b0);
    run_job("double flip after wrap", 1024, 40, 2, 2, 10, 3, 1'b0);

    // stripe passes: the grid of a 2033-pixel job from node a / 16 on, with
    // absolute coordinates up to the last node at x = 2032
    ready_pct = '{90, 60};
    run_job("stripe pass, middle", 1024, 17, 1, 0, 0, 0, 1'b0, 2033, 704);
    run_job("stripe pass, last", 2033 - 1408, 40, 1, 0, 0, 0, 1'b0, 2033, 1408);
    run_job("stripe pass, random nodes", 640, 17, 0, 2, 3, 1, 1'b0, 2033, 896);
    ready_pct = '{80, 70};

    // job_clear in the middle of a job, then a full job
    run_cut_job(1024, 40, 3000);
    run_cut_job(64, 17, 150);
    run_job("after clear", 64, 17, 0, 0, 0, 0, 1'b0);

    if (errors != 0) $fatal(1, "FAIL tb_asg_warp: %0d errors", errors);
    $display("PASS tb_asg_warp");
    $finish;
  end

endmodule
