// Unit testbench of asg_rcache in row streaming mode against a behavioural read client.
`include "asg_defs.vh"

module tb_asg_rcache;

  localparam int MAX_WIDTH = 1024;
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
  logic [   `ASG_HEIGHT_W-1:0] par_height = '0;
  logic                        par_pix12 = 1'b0;
  logic                        par_rectify = 1'b0;
  logic                        s_coord_ready;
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
      .par_height    (par_height),
      .par_pix12     (par_pix12),
      .par_rectify   (par_rectify),
      .s_coord_valid (1'b0),
      .s_coord_ready (s_coord_ready),
      .s_coord_sx    ('0),
      .s_coord_sy    ('0),
      .s_coord_poison(1'b0),
      .s_coord_eol   (1'b0),
      .s_coord_eof   (1'b0),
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

  // PIXEL CHECKER
  always @(posedge clk) begin
    if (!rst_n) begin
      m_pix_ready <= 1'b0;
    end else begin
      if (m_pix_valid && m_pix_ready) begin
        int exp_pix;
        bit exp_poison;
        exp_pix = pixel_at(exp_x, exp_y);
        exp_poison = pixel_poisoned(exp_x, exp_y);
        if (saw_eof) begin
          $error("pixel after the end of frame");
          errors++;
        end else if (m_pix_poison !== exp_poison || (!exp_poison && m_pix_data !== 12'(exp_pix))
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
      if (cache_miss !== 1'b0 || s_coord_ready !== 1'b0) begin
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
  task automatic run_job(input int width, input int height, input bit pix12, input int stride,
                         input int unsigned addr, input int flip_word, input int flip_bits);
    longint start;
    longint cycles;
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

  // RECTIFY MODE IS HELD OFF
  task automatic run_rectify_idle();
    par_rectify = 1'b1;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (200) begin
      @(posedge clk);
      if (m_req_valid || m_pix_valid) begin
        $error("activity with par_rectify set");
        errors++;
      end
    end
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    par_rectify = 1'b0;
  endtask

  initial begin
    static int widths[4] = '{64, 65, 333, 1024};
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
    pix_ready_pct = 100;
    run_job(640, 8, 1'b0, 640, 32'h0000_0000, 0, 0);
    run_job(640, 8, 1'b1, 1280, 32'h0000_0000, 0, 0);

    // SECDED: one corrected word, then a double error past the ring wrap
    lat_min = 2;
    lat_max = 30;
    pix_ready_pct = 80;
    run_job(333, 6, 1'b0, 347, 32'h0000_0105, 47, 1);
    run_job(1024, 12, 1'b1, 2050, 32'h0000_0202, RING_WORDS + 300, 2);
    run_job(65, 8, 1'b0, 67, 32'h0000_0311, 20, 2);

    run_rectify_idle();

    // cut in mid-traffic, then a clean job
    abort_job(333, 10, 1'b1, 700, 32'h0000_0502, 1500, 1'b0);
    run_job(333, 8, 1'b1, 666, 32'h0000_0602, 0, 0);
    abort_job(1024, 8, 1'b0, 1030, 32'h0000_0701, 203, 1'b1);
    run_job(65, 8, 1'b0, 65, 32'h0000_0003, 0, 0);
    run_job(64, 8, 1'b0, 64, 32'h0000_0400, 0, 0);

    if (errors != 0) $fatal(1, "FAIL tb_asg_rcache: %0d errors", errors);
    $display("PASS tb_asg_rcache");
    $finish;
  end

endmodule
