// Unit testbench of asg_rcache in both modes against a behavioural read client.
`include "asg_defs.vh"

module tb_asg_rcache #(
    parameter int MAX_WIDTH = 1024
);

  localparam int MEM_BYTES = 1 << 18;
  localparam int CREDIT_WORDS = `ASG_RCACHE_RSP_WORDS;
  localparam int RING_WORDS = 2048;
  localparam int SEED = 32'h5eed_0c4e;
  localparam longint WATCHDOG = 400_000;

  // DUT PORTS
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        job_start = 1'b0;
  logic                        job_clear = 1'b0;
  logic [     `ASG_ADDR_W-1:0] par_addr = '0;
  logic [   `ASG_STRIDE_W-1:0] par_stride = '0;
  logic [    `ASG_WIDTH_W-1:0] par_width = '0;
  logic [    `ASG_WIDTH_W-1:0] par_src_width = '0;
  logic [`ASG_STRIP_COLUMN_W-1:0] par_strip_last = '0;
  logic [   `ASG_HEIGHT_W-1:0] par_height = '0;
  logic                        par_pix12 = 1'b0;
  logic                        par_rectify = 1'b0;
  logic                        s_coord_valid = 1'b0;
  logic                        s_coord_ready;
  logic [    `ASG_COORD_W-1:0] s_coord_sx = '0;
  logic [    `ASG_COORD_W-1:0] s_coord_sy = '0;
  logic                        s_coord_poison = 1'b0;
  logic                        s_coord_eol = 1'b0;
  logic                        s_coord_eof = 1'b0;
  logic                        m_req_valid;
  logic                        m_req_ready = 1'b0;
  logic [     `ASG_ADDR_W-1:0] m_req_addr;
  logic [`ASG_REQ_BYTES_W-1:0] m_req_bytes;
  logic                        s_rsp_valid = 1'b0;
  logic [ `ASG_AXI_DATA_W-1:0] s_rsp_data = '0;
  logic                        s_rsp_last = 1'b0;
  logic                        m_rsp_credit;
  logic                        m_pix_valid;
  logic                        m_pix_ready = 1'b0;
  logic [      `ASG_PIX_W-1:0] m_pix_data;
  logic                        m_pix_poison;
  logic                        m_pix_eol;
  logic                        m_pix_eof;
  logic                        cache_miss;
  logic [  `ASG_ECC_CNT_W-1:0] ecc_corr_cnt;
  logic [  `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt;

  always #5 clk = ~clk;

  asg_rcache #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_addr      (par_addr),
      .par_stride    (par_stride),
      .par_width     (par_width),
      .par_src_width (par_src_width),
      .par_strip_last(par_strip_last),
      .par_height    (par_height),
      .par_pix12     (par_pix12),
      .par_rectify   (par_rectify),
      .s_coord_valid (s_coord_valid),
      .s_coord_ready (s_coord_ready),
      .s_coord_sx    (s_coord_sx),
      .s_coord_sy    (s_coord_sy),
      .s_coord_poison(s_coord_poison),
      .s_coord_eol   (s_coord_eol),
      .s_coord_eof   (s_coord_eof),
      .m_req_valid   (m_req_valid),
      .m_req_ready   (m_req_ready),
      .m_req_addr    (m_req_addr),
      .m_req_bytes   (m_req_bytes),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_data    (s_rsp_data),
      .s_rsp_last    (s_rsp_last),
      .m_rsp_credit  (m_rsp_credit),
      .m_pix_valid   (m_pix_valid),
      .m_pix_ready   (m_pix_ready),
      .m_pix_data    (m_pix_data),
      .m_pix_poison  (m_pix_poison),
      .m_pix_eol     (m_pix_eol),
      .m_pix_eof     (m_pix_eof),
      .cache_miss    (cache_miss),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // SOURCE MEMORY
  byte unsigned mem[MEM_BYTES];

  // MEMORY RESPONDER SETTINGS
  int lat_min = 1;
  int lat_max = 4;
  int req_ready_pct = 100;
  int rsp_gap_pct = 0;
  int pix_ready_pct = 100;

  // RESPONDER STATE
  typedef struct {
    int unsigned addr;
    int          bytes;
    longint      due;
  } req_t;

  req_t   req_q                                                                  [$];
  int     credit;
  int     rsp_word;
  longint cycle = 0;
  int     req_count;
  int     errors = 0;

  // EXPECTED PIXELS
  int     exp_x;
  int     exp_y;
  int     pix_count;
  bit     saw_eof;
  int     corr_seen;
  int     uncorr_seen;
  int     poison_word = -1;  // global word index of the word with a double error
  int     miss_seen;

  // CACHE CASES
  typedef struct {
    int unsigned addr;
    int          bytes;
  } exp_req_t;

  typedef struct {
    logic [15:0] sx;
    logic [15:0] sy;
    bit          poison;
    bit          eol;
    bit          eof;
  } coord_t;

  typedef struct {
    int value;
    bit poison;
  } exp_pix_t;

  exp_req_t exp_req    [$];
  exp_pix_t exp_pixels [$];
  coord_t   coords     [$];
  int       coord_next;
  bit       coords_on = 1'b0;  // the job has started, so coordinates may flow
  int       coord_valid_pct = 100;

  function automatic int row_bytes();
    return par_pix12 ? 2 * int'(par_width) : int'(par_width);
  endfunction

  function automatic int row_words();
    return (row_bytes() + 7) / 8;
  endfunction

  function automatic int pixel_at(int x, int y);
    int unsigned a;
    a = par_addr + y * par_stride + (par_pix12 ? 2 * x : x);
    if (par_pix12) return {mem[(a+1)%MEM_BYTES], mem[a%MEM_BYTES]} & 12'hFFF;
    return mem[a%MEM_BYTES];
  endfunction

  function automatic bit pixel_poisoned(int x, int y);
    int word;
    if (poison_word < 0) return 1'b0;
    word = y * row_words() + (par_pix12 ? x / 4 : x / 8);
    return word == poison_word;
  endfunction

  // RESPONDER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || job_clear) begin
      req_q.delete();
      credit   = CREDIT_WORDS;
      rsp_word = 0;
      s_rsp_valid <= 1'b0;
      m_req_ready <= 1'b0;
    end else begin
      // request channel
      if (m_req_valid && m_req_ready) begin
        req_t r;
        int unsigned exp_addr;
        if (par_rectify) begin
          if (req_count >= exp_req.size()) begin
            $error("request %0d beyond the %0d of the model", req_count, exp_req.size());
            errors++;
          end else if (m_req_addr !== exp_req[req_count].addr ||
                       int'(m_req_bytes) != exp_req[req_count].bytes) begin
            $error("request %0d: addr %h bytes %0d, expected %h %0d", req_count, m_req_addr,
                   m_req_bytes, exp_req[req_count].addr, exp_req[req_count].bytes);
            errors++;
          end
        end else begin
          exp_addr = par_addr + req_count * par_stride;
          if (m_req_addr !== exp_addr || int'(m_req_bytes) != row_bytes()) begin
            $error("request %0d: addr %h bytes %0d, expected %h %0d", req_count, m_req_addr,
                   m_req_bytes, exp_addr, row_bytes());
            errors++;
          end
          if (req_count >= int'(par_height)) begin
            $error("request beyond the last row");
            errors++;
          end
        end
        r.addr  = m_req_addr;
        r.bytes = int'(m_req_bytes);
        r.due   = cycle + lat_min + $urandom_range(lat_max - lat_min);
        req_q.push_back(r);
        req_count++;
      end
      m_req_ready <= ($urandom_range(99) < req_ready_pct);

      // credit returns
      if (m_rsp_credit) begin
        credit++;
        if (credit > CREDIT_WORDS) begin
          $error("credit returned beyond %0d words", CREDIT_WORDS);
          errors++;
        end
      end

      // response words, packed from the first byte of the request
      s_rsp_valid <= 1'b0;
      if (req_q.size() != 0 && req_q[0].due <= cycle && credit > 0 && $urandom_range(
              99
          ) >= rsp_gap_pct) begin
        logic [63:0] word;
        int nwords;
        nwords = (req_q[0].bytes + 7) / 8;
        for (int b = 0; b < 8; b++) begin
          int off;
          off = rsp_word * 8 + b;
          word[b*8+:8] = (off < req_q[0].bytes) ? mem[(req_q[0].addr+off)%MEM_BYTES] : 8'($urandom);
        end
        s_rsp_valid <= 1'b1;
        s_rsp_data  <= word;
        s_rsp_last  <= (rsp_word == nwords - 1);
        credit--;
        if (rsp_word == nwords - 1) begin
          rsp_word = 0;
          void'(req_q.pop_front());
        end else begin
          rsp_word++;
        end
      end
    end
  end

  // SCENARIO COUNTS
  // Stall causes and hits under four outstanding fills, taken from inside the
  // unit, so the run shows that it reached them.
  int stall_pending = 0;
  int stall_referenced = 0;
  int stall_fills = 0;
  int push_under_four = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_tag.s_tap_valid && dut.u_tag.op_miss != 0) begin
      if (dut.u_tag.fill_full) stall_fills++;
      else if (dut.u_tag.pending_reg[dut.u_tag.victim_line]) stall_pending++;
      else if (dut.u_tag.referenced[dut.u_tag.victim_line]) stall_referenced++;
    end
    if (rst_n && dut.u_tag.push && dut.u_tag.fill_full) push_under_four++;
  end

  // COORDINATE DRIVER
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s_coord_valid <= 1'b0;
    end else begin
      if (s_coord_valid && s_coord_ready) coord_next++;
      if (!s_coord_valid || s_coord_ready) begin
        if (coords_on && coord_next < coords.size() && $urandom_range(99) < coord_valid_pct)
          begin
          s_coord_valid  <= 1'b1;
          s_coord_sx     <= coords[coord_next].sx;
          s_coord_sy     <= coords[coord_next].sy;
          s_coord_poison <= coords[coord_next].poison;
          s_coord_eol    <= coords[coord_next].eol;
          s_coord_eof    <= coords[coord_next].eof;
        end else begin
          s_coord_valid <= 1'b0;
        end
      end
    end
  end

  // PIXEL CHECKER
  always @(posedge clk) begin
    if (!rst_n) begin
      m_pix_ready <= 1'b0;
    end else begin
      if (m_pix_valid && m_pix_ready) begin
        int exp_pix;
        bit exp_poison;
        if (par_rectify) begin
          exp_pix    = pix_count < exp_pixels.size() ? exp_pixels[pix_count].value : -1;
          exp_poison = pix_count < exp_pixels.size() ? exp_pixels[pix_count].poison : 1'b0;
        end else begin
          exp_pix    = pixel_at(exp_x, exp_y);
          exp_poison = pixel_poisoned(exp_x, exp_y);
        end
        if (saw_eof) begin
          $error("pixel after the end of frame");
          errors++;
        end else if (m_pix_poison !== exp_poison
                     || ((!exp_poison || par_rectify) && m_pix_data !== 12'(exp_pix))
                     || m_pix_eol !== (exp_x == int'(par_width) - 1)
                     || m_pix_eof !== (exp_x == int'(par_width) - 1 &&
                                       exp_y == int'(par_height) - 1)) begin
          $error("pixel (%0d, %0d): data %h poison %0d eol %0d eof %0d, expected %h %0d", exp_x,
                 exp_y, m_pix_data, m_pix_poison, m_pix_eol, m_pix_eof, exp_pix, exp_poison);
          errors++;
        end
        pix_count++;
        if (m_pix_eof) saw_eof = 1'b1;
        if (exp_x == int'(par_width) - 1) begin
          exp_x = 0;
          exp_y++;
        end else begin
          exp_x++;
        end
      end
      m_pix_ready <= ($urandom_range(99) < pix_ready_pct);
      corr_seen += int'(ecc_corr_cnt);
      uncorr_seen += int'(ecc_uncorr_cnt);
      miss_seen += int'(cache_miss);
      if (!par_rectify && (cache_miss !== 1'b0 || s_coord_ready !== 1'b0)) begin
        $error("cache_miss or s_coord_ready high in streaming mode");
        errors++;
      end
    end
  end

  task automatic arm_bank(input int bank, input logic [8:0] addr, input int writes,
                          input logic [71:0] mask);
    case (bank)
      0: dut.u_data.u_bank0.arm_flip(addr, writes, mask);
      1: dut.u_data.u_bank1.arm_flip(addr, writes, mask);
      2: dut.u_data.u_bank2.arm_flip(addr, writes, mask);
      default: dut.u_data.u_bank3.arm_flip(addr, writes, mask);
    endcase
  endtask

  // JOB DRIVER
  // Without rectify the source width and the prefetch limit are not used, so
  // they get values unrelated to the row.
  task automatic run_job(input int width, input int height, input bit pix12, input int stride,
                         input int unsigned addr, input int flip_word, input int flip_bits);
    longint start;
    longint cycles;
    if (width > MAX_WIDTH) begin
      $display("job W=%0d skipped above MAX_WIDTH %0d", width, MAX_WIDTH);
      return;
    end
    par_src_width  = 16'(2048 - $urandom_range(width));
    par_strip_last = 5'($urandom);
    par_width   = 16'(width);
    par_height  = 16'(height);
    par_pix12   = pix12;
    par_stride  = 16'(stride);
    par_addr    = addr;
    par_rectify = 1'b0;
    exp_x       = 0;
    exp_y       = 0;
    pix_count   = 0;
    saw_eof     = 1'b0;
    req_count   = 0;
    corr_seen   = 0;
    uncorr_seen = 0;
    poison_word = (flip_bits == 2) ? flip_word : -1;
    if (flip_bits != 0) begin
      logic [71:0] mask;
      mask = (flip_bits == 2) ? 72'h0000_0000_0100_0010 : 72'h0000_0000_0800_0000;
      // job word n lands in bank n mod 4 at address (n >> 2) mod 512
      arm_bank(flip_word % 4, 9'((flip_word >> 2) % (RING_WORDS / 4)), flip_word / RING_WORDS + 1,
               mask);
    end
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    while (!saw_eof) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        $fatal(1, "watchdog: job %0dx%0d pix12 %0d stalled at pixel (%0d, %0d)", width, height,
               pix12, exp_x, exp_y);
      end
    end
    cycles = cycle - start;
    repeat (50) @(posedge clk);
    if (pix_count != width * height || req_count != height || credit != CREDIT_WORDS) begin
      $error("job end: %0d pixels, %0d requests, credit %0d", pix_count, req_count, credit);
      errors++;
    end
    if (corr_seen != (flip_bits == 1) || uncorr_seen != (flip_bits == 2)) begin
      $error("SECDED counts corr %0d uncorr %0d for a %0d-bit flip", corr_seen, uncorr_seen,
             flip_bits);
      errors++;
    end
    $display(
        "job W=%0d H=%0d pix12=%0d stride=%0d addr=%h lat=%0d..%0d: %0d cycles, %.3f per pixel",
        width, height, pix12, stride, addr, lat_min, lat_max, cycles,
        real'(cycles) / real'(width * height));
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // ABORTED JOB
  // The job is cut by job_clear or by reset in mid-traffic; pixels seen before
  // the cut are still checked, and the next job must be exact.
  task automatic abort_job(input int width, input int height, input bit pix12, input int stride,
                           input int unsigned addr, input int cut, input bit by_reset);
    if (width > MAX_WIDTH) begin
      $display("job W=%0d skipped above MAX_WIDTH %0d", width, MAX_WIDTH);
      return;
    end
    par_src_width  = 16'(width);
    par_strip_last = 5'($urandom);
    par_width   = 16'(width);
    par_height  = 16'(height);
    par_pix12   = pix12;
    par_stride  = 16'(stride);
    par_addr    = addr;
    par_rectify = 1'b0;
    exp_x       = 0;
    exp_y       = 0;
    pix_count   = 0;
    saw_eof     = 1'b0;
    req_count   = 0;
    poison_word = -1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (cut) @(posedge clk);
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
    if (m_pix_valid !== 1'b0 || m_req_valid !== 1'b0) begin
      $error("unit not idle after the cut");
      errors++;
    end
    $display("job W=%0d H=%0d cut after %0d cycles by %s at pixel %0d", width, height, cut,
             by_reset ? "reset" : "job_clear", pix_count);
  endtask

  // CACHE JOBS
  // A case file of the model gives the job, its flips, every request, the miss
  // count, the SECDED counts and every coordinate with its expected pixel.
  int exp_misses;
  int exp_corr;
  int exp_uncorr;

  task automatic load_case(input string name);
    int fd;
    int n;
    string tag;
    int w, h, p12, addr, stride, salt, ncoord, nreq, nflip, src_w, strip_last;
    fd = $fopen({"dv/tests/cases/rcache/", name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "case %s not found", name);
    n = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d", tag, w, h, p12, addr, stride,
                salt, ncoord, nreq, exp_misses, exp_corr, exp_uncorr, nflip, src_w, strip_last);
    if (n != 15 || tag != "job") $fatal(1, "case %s: bad job line", name);
    par_src_width  = 16'(src_w);
    par_strip_last = 5'(strip_last);
    par_width   = 16'(w);
    par_height  = 16'(h);
    par_pix12   = p12[0];
    par_stride  = 16'(stride);
    par_addr    = addr;
    par_rectify = 1'b1;
    for (int i = 0; i < MEM_BYTES; i++) begin
      int unsigned v;
      v = (i + salt) * 32'd2654435761;
      mem[i] = v[23:16];
    end
    for (int i = 0; i < nflip; i++) begin
      int bank, bank_addr, writes, bits;
      n = $fscanf(fd, "%s %d %d %d %d", tag, bank, bank_addr, writes, bits);
      if (n != 5 || tag != "flip") $fatal(1, "case %s: bad flip line", name);
      arm_bank(bank, 9'(bank_addr), writes,
               bits == 2 ? 72'h0000_0000_0100_0010 : 72'h0000_0000_0800_0000);
    end
    exp_req.delete();
    for (int i = 0; i < nreq; i++) begin
      exp_req_t r;
      n = $fscanf(fd, "%s %d %d", tag, r.addr, r.bytes);
      if (n != 3 || tag != "req") $fatal(1, "case %s: bad request line", name);
      exp_req.push_back(r);
    end
    coords.delete();
    exp_pixels.delete();
    for (int i = 0; i < ncoord; i++) begin
      coord_t c;
      exp_pix_t e;
      int sx, sy, flags;
      n = $fscanf(fd, "%s %d %d %d %d", tag, sx, sy, flags, e.value);
      if (n != 5 || tag != "pix") $fatal(1, "case %s: bad pixel line", name);
      c.sx     = 16'(sx);
      c.sy     = 16'(sy);
      c.poison = flags[0];
      c.eol    = flags[1];
      c.eof    = flags[2];
      e.poison = flags[3];
      coords.push_back(c);
      exp_pixels.push_back(e);
    end
    $fclose(fd);
  endtask

  // The width of a case is known once its job line is read.
  function automatic int case_width(input string name);
    int fd;
    string tag;
    int w;
    fd = $fopen({"dv/tests/cases/rcache/", name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "case %s not found", name);
    if ($fscanf(fd, "%s %d", tag, w) != 2 || tag != "job") $fatal(1, "case %s: bad job line", name);
    $fclose(fd);
    return w;
  endfunction

  task automatic start_cache_job(input string name);
    load_case(name);
    exp_x       = 0;
    exp_y       = 0;
    pix_count   = 0;
    saw_eof     = 1'b0;
    req_count   = 0;
    corr_seen   = 0;
    uncorr_seen = 0;
    miss_seen   = 0;
    coord_next  = 0;
    poison_word = -1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    coords_on = 1'b1;
  endtask

  task automatic end_job();
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    coords.delete();
    coords_on   = 1'b0;
    par_rectify = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic run_cache_job(input string name);
    longint start;
    longint cycles;
    if (case_width(name) > MAX_WIDTH) begin
      $display("cache %-10s skipped above MAX_WIDTH %0d", name, MAX_WIDTH);
      return;
    end
    start_cache_job(name);
    start = cycle;
    while (!saw_eof) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG) begin
        $fatal(1, "watchdog: case %s stalled at pixel %0d of %0d, %0d coordinates taken", name,
               pix_count, exp_pixels.size(), coord_next);
      end
    end
    cycles = cycle - start;
    repeat (50) @(posedge clk);
    if (pix_count != exp_pixels.size() || req_count != exp_req.size() || credit != CREDIT_WORDS
        || miss_seen != exp_misses) begin
      $error("case %s end: %0d pixels, %0d requests, %0d misses, credit %0d; expected %0d %0d %0d",
             name, pix_count, req_count, miss_seen, credit, exp_pixels.size(), exp_req.size(),
             exp_misses);
      errors++;
    end
    if (corr_seen != exp_corr || uncorr_seen != exp_uncorr) begin
      $error("case %s: SECDED counts corr %0d uncorr %0d, expected %0d %0d", name, corr_seen,
             uncorr_seen, exp_corr, exp_uncorr);
      errors++;
    end
    $display("cache %-10s W=%0d of %0d H=%0d pix12=%0d lat=%0d..%0d: %0d fills, %0d cycles, %.3f per pixel",
             name, par_width, par_src_width, par_height, par_pix12, lat_min, lat_max, miss_seen,
             cycles, real'(cycles) / real'(pix_count));
    end_job();
  endtask

  // The job is cut by job_clear or by reset in mid-fill; pixels and requests
  // seen before the cut are still checked.
  task automatic abort_cache_job(input string name, input int cut, input bit by_reset);
    if (case_width(name) > MAX_WIDTH) begin
      $display("cache %-10s skipped above MAX_WIDTH %0d", name, MAX_WIDTH);
      return;
    end
    start_cache_job(name);
    repeat (cut) @(posedge clk);
    if (by_reset) begin
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
    end else begin
      job_clear <= 1'b1;
    end
    @(posedge clk);
    rst_n     <= 1'b1;
    job_clear <= 1'b0;
    coords.delete();
    coords_on = 1'b0;
    repeat (2) @(posedge clk);
    if (m_pix_valid !== 1'b0 || m_req_valid !== 1'b0) begin
      $error("unit not idle after the cut");
      errors++;
    end
    $display("cache %-10s cut after %0d cycles by %s at pixel %0d, %0d requests", name, cut,
             by_reset ? "reset" : "job_clear", pix_count, req_count);
    par_rectify = 1'b0;
  endtask

  initial begin
    static int widths[4] = '{64, 65, 333, 1024};
    static string cases[18] = '{
        "identity8", "identity12", "affine8", "affine12", "rotate12", "radial8", "scatter8",
        "scatter12", "thrash8", "outside8", "wide12", "cross8", "mid12", "mid8", "edge12",
        "edge8", "narrow12", "narrow8"
    };
    int seed;
    // +tb_seed=N replaces the fixed seed for soak runs
    if (!$value$plusargs("tb_seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    foreach (mem[i]) mem[i] = 8'($urandom);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // short latency, random stalls everywhere
    lat_min = 1;
    lat_max = 6;
    req_ready_pct = 70;
    rsp_gap_pct = 20;
    pix_ready_pct = 60;
    foreach (widths[i]) begin
      for (int p12 = 0; p12 < 2; p12++) begin
        int bytes;
        int stride;
        int unsigned addr;
        bytes  = p12 ? 2 * widths[i] : widths[i];
        stride = bytes + (p12 ? 2 * $urandom_range(40) : $urandom_range(81)) + (p12 ? 0 : 1);
        addr   = p12 ? 2 * $urandom_range(4000) + 2 : $urandom_range(8000) | 1;
        run_job(widths[i], 5 + $urandom_range(4), p12[0], stride, addr, 0, 0);
      end
    end

    // memory latency of 100 cycles and 25% back-pressure on the pixel output
    lat_min = 100;
    lat_max = 100;
    req_ready_pct = 75;
    rsp_gap_pct = 25;
    pix_ready_pct = 75;
    run_job(1024, 12, 1'b1, 2048 + 6, 32'h0000_1006, 0, 0);
    run_job(333, 10, 1'b0, 341, 32'h0000_2003, 0, 0);
    // rows on both sides of 64 KiB, where the next row address carries
    run_job(333, 10, 1'b0, 4099, 32'h0000_F003, 0, 0);
    pix_ready_pct = 100;
    run_job(640, 8, 1'b0, 640, 32'h0000_0000, 0, 0);
    run_job(640, 8, 1'b1, 1280, 32'h0000_0000, 0, 0);

    // stripe passes: the address holds the pass's column offset a bpp, and
    // rows of a 2048-pixel image cross 4 KiB
    run_job(640, 9, 1'b1, 4096 + 10, 32'h0000_0002 + 2 * 1408, 0, 0);
    run_job(1024, 8, 1'b0, 2033 + 7, 32'h0000_3003 + 704, 0, 0);
    run_job(625, 8, 1'b0, 2033, 32'h0000_0101 + 1408, 0, 0);
    run_job(256, 10, 1'b1, 4096 + 2, 32'h0000_0FFE + 2 * 1792, 0, 0);
    run_job(256, 10, 1'b0, 2048 + 3, 32'h0000_0005 + 1024, 0, 0);

    // SECDED: one corrected word, then a double error past the ring wrap
    lat_min = 2;
    lat_max = 30;
    pix_ready_pct = 80;
    run_job(333, 6, 1'b0, 347, 32'h0000_0105, 47, 1);
    run_job(1024, 12, 1'b1, 2050, 32'h0000_0202, RING_WORDS + 300, 2);
    run_job(65, 8, 1'b0, 67, 32'h0000_0311, 20, 2);

    // CACHE MODE
    // short latency, random stalls everywhere
    lat_min = 1;
    lat_max = 8;
    req_ready_pct = 70;
    rsp_gap_pct = 20;
    pix_ready_pct = 70;
    coord_valid_pct = 80;
    foreach (cases[i]) run_cache_job(cases[i]);

    // long latency, misses outstanding under hits
    lat_min = 100;
    lat_max = 250;
    req_ready_pct = 90;
    rsp_gap_pct = 25;
    pix_ready_pct = 75;
    coord_valid_pct = 100;
    run_cache_job("rotate12");
    run_cache_job("thrash8");
    pix_ready_pct = 100;
    run_cache_job("identity8");
    run_cache_job("wide12");
    run_cache_job("mid12");
    run_cache_job("narrow12");

    // cut in mid-fill, then a checked job
    lat_min = 20;
    lat_max = 60;
    abort_cache_job("scatter12", 700, 1'b0);
    run_cache_job("affine12");
    abort_cache_job("wide12", 450, 1'b1);
    run_cache_job("scatter8");

    // cut in mid-traffic, then a clean job
    abort_job(333, 10, 1'b1, 700, 32'h0000_0502, 1500, 1'b0);
    run_job(333, 8, 1'b1, 666, 32'h0000_0602, 0, 0);
    abort_job(1024, 8, 1'b0, 1030, 32'h0000_0701, 203, 1'b1);
    run_job(65, 8, 1'b0, 65, 32'h0000_0003, 0, 0);
    run_job(64, 8, 1'b0, 64, 32'h0000_0400, 0, 0);

    $display("lookup stalls: %0d on a pending victim, %0d on a used victim, %0d on four fills; %0d pushes under four fills",
             stall_pending, stall_referenced, stall_fills, push_under_four);
    if (stall_pending == 0 || stall_referenced == 0 || stall_fills == 0 || push_under_four == 0)
      begin
      $error("a cache scenario was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_asg_rcache: %0d errors", errors);
    $display("PASS tb_asg_rcache");
    $finish;
  end

endmodule
