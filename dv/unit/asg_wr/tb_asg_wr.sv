// Unit testbench of the AXI write manager.
`include "asg_defs.vh"

module tb_asg_wr;

  localparam int MAX_WIDTH = 1024;
  localparam int JOB_CYCLES = 400000;

  logic        clk = 0;
  logic        rst_n = 0;
  logic        job_start = 0;
  logic        job_stop = 0;
  logic        job_clear = 0;
  logic [31:0] par_disp_addr = 0;
  logic [31:0] par_conf_addr = 0;
  logic [15:0] par_disp_stride = 0;
  logic [15:0] par_conf_stride = 0;
  logic [15:0] par_width = 0;
  logic [15:0] par_height = 0;
  logic [10:0] par_core_first = 0;
  logic [15:0] par_core_width = 0;

  logic        out_valid = 0;
  logic        out_ready;
  logic [15:0] out_disp = 0;
  logic [ 7:0] out_conf = 0;
  logic        out_eol = 0;
  logic        out_eof = 0;

  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic [ 3:0] awqos;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic wr_done, wr_pass_done, wr_idle, wr_resp, wr_bus_err, wr_prot_err, wr_removed;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  asg_wr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .job_stop       (job_stop),
      .job_clear      (job_clear),
      .par_disp_addr  (par_disp_addr),
      .par_conf_addr  (par_conf_addr),
      .par_disp_stride(par_disp_stride),
      .par_conf_stride(par_conf_stride),
      .par_width      (par_width),
      .par_height     (par_height),
      .par_core_first (par_core_first),
      .par_core_width (par_core_width),
      .s_out_valid    (out_valid),
      .s_out_ready    (out_ready),
      .s_out_disp     (out_disp),
      .s_out_conf     (out_conf),
      .s_out_eol      (out_eol),
      .s_out_eof      (out_eof),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (awlock),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awqos    (awqos),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .wr_done        (wr_done),
      .wr_pass_done   (wr_pass_done),
      .wr_idle        (wr_idle),
      .wr_resp        (wr_resp),
      .wr_bus_err     (wr_bus_err),
      .wr_prot_err    (wr_prot_err),
      .wr_removed     (wr_removed)
  );

  // MEMORY
  axi_wr_responder u_mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .awid     (awid),
      .awaddr   (awaddr),
      .awlen    (awlen),
      .awvalid  (awvalid),
      .awready  (awready),
      .wdata    (wdata),
      .wstrb    (wstrb),
      .wlast    (wlast),
      .wvalid   (wvalid),
      .wready   (wready),
      .bid      (bid),
      .bresp    (bresp),
      .bvalid   (bvalid),
      .bready   (bready)
  );

  int         errors = 0;

  // PIXEL SOURCE
  // Pixels are offered every `period` cycles, or with random gaps when
  // period is 0. Expected plane bytes are recorded as pixels are accepted.
  int         period = 2;
  int         gap_pct = 0;
  bit         src_enable = 0;
  int         src_x = 0;
  int         src_y = 0;
  int         src_sent = 0;
  int         src_wait = 0;
  bit         src_done = 0;
  logic [7:0] exp_mem          [logic [31:0]];
  int         stall_cycles = 0;

  // Removed pixels (0xFFFF with VALID) sent, and those of the cores.
  int         removed_pct = 0;
  int         exp_removed = 0;

  task automatic next_pixel();
    if ($urandom_range(99) < removed_pct) begin
      out_disp <= 16'hFFFF;
      out_conf <= 8'($urandom) | 8'h80;
    end else begin
      out_disp <= ($urandom_range(99) < 5) ? 16'hFFFF : 16'($urandom);
      out_conf <= 8'($urandom);
    end
    out_eol <= (src_x == int'(par_width) - 1);
    out_eof <= (src_x == int'(par_width) - 1) && (src_y == int'(par_height) - 1);
  endtask

  always @(posedge clk) begin
    if (out_valid && !out_ready) stall_cycles++;
    if (!rst_n || job_clear) begin
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        logic [31:0] a;
        int c;
        c = src_x - int'(par_core_first);
        if (c >= 0 && c < int'(par_core_width)) begin
          a = par_disp_addr + src_y * par_disp_stride + 2 * c;
          if (exp_mem.exists(a) || exp_mem.exists(a + 1)) begin
            $error("test fault: byte %h due twice", a);
            errors++;
          end
          exp_mem[a] = out_disp[7:0];
          exp_mem[a+1] = out_disp[15:8];
          a = par_conf_addr + src_y * par_conf_stride + c;
          exp_mem[a] = out_conf;
          if (out_disp == 16'hFFFF && out_conf[7]) exp_removed++;
        end
        src_sent++;
        if (src_x == int'(par_width) - 1) begin
          src_x = 0;
          src_y++;
        end else begin
          src_x++;
        end
        if (src_sent == int'(par_width) * int'(par_height)) src_done = 1;
        out_valid <= 1'b0;
      end
      if (src_wait > 0) src_wait--;
      if ((!out_valid || out_ready) && src_enable && !src_done) begin
        if (period > 0 ? (src_wait == 0) : ($urandom_range(99) >= gap_pct)) begin
          out_valid <= 1'b1;
          next_pixel();
          src_wait = (period > 0) ? period - 1 : 0;
        end
      end
    end
  end

  // MONITORS
  int     cnt_resp = 0;
  int     cnt_removed = 0;
  int     cnt_bus = 0;
  int     cnt_prot = 0;
  int     max_outstanding = 0;
  longint cycle = 0;
  longint last_busy_cycle = 0;
  logic   awvalid_q = 0;
  logic   aw_hs_q = 0;
  logic   job_stop_q = 0;
  logic   rst_n_q = 1;  // no check before the first reset edge

  always @(posedge clk) begin
    int outstanding;
    cycle <= cycle + 1;
    awvalid_q <= awvalid;
    aw_hs_q <= awvalid && awready;
    job_stop_q <= job_stop;
    rst_n_q <= rst_n;
    if (rst_n) begin
      if (wr_resp) cnt_resp++;
      if (wr_removed) cnt_removed++;
      if (wr_bus_err) cnt_bus++;
      if (wr_prot_err) cnt_prot++;
      if (bvalid || awvalid || wvalid || out_valid) last_busy_cycle = cycle;
      // The ready output is a register: it follows rst_n one edge later.
      if (rst_n_q && bready !== 1'b1) begin
        $error("BREADY low outside reset");
        errors++;
      end
      // A new AW is one raised, or one following a handshake.
      if (awvalid && (!awvalid_q || aw_hs_q) && job_stop_q) begin
        $error("AW raised during job_stop");
        errors++;
      end
      outstanding = u_mem.n_aw - u_mem.n_closed;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > 8) begin
        $error("%0d writes outstanding", outstanding);
        errors++;
      end
    end else if (!rst_n_q && (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0)) begin
      $error("AXI valid or ready high in reset");
      errors++;
    end
  end

  // TEST STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Random geometry: widths from 64, strides with slack, bases at any
  // alignment and often just below a 4 KiB boundary.
  task automatic configure(int width, int height);
    int slack;
    par_width <= 16'(width);
    par_height <= 16'(height);
    par_core_first <= 11'd0;
    par_core_width <= 16'(width);
    slack = ($urandom_range(99) < 30) ? 0 : $urandom_range(300);
    par_disp_stride <= 16'(2 * width + 2 * slack);
    par_conf_stride <= 16'(width + (($urandom_range(99) < 30) ? 0 : $urandom_range(300)));
    par_disp_addr <= {$urandom_range(32'h7FFF), 16'h0000} | 32'($urandom_range(16'hFFFE)) & ~32'd1;
    par_conf_addr <= {$urandom_range(32'h7FFF), 16'h0000} | 32'($urandom_range(16'hFFFF));
    if ($urandom_range(99) < 40) begin
      par_disp_addr <= 32'h1234_0000 + 32'h1000 - 2 * $urandom_range(40, 1);
      par_conf_addr <= 32'h5678_0000 + 32'h1000 - $urandom_range(80, 1);
    end
    @(posedge clk);
  endtask

  task automatic start_job();
    exp_mem.delete();
    u_mem.clear_mem();
    src_x = 0;
    src_y = 0;
    src_sent = 0;
    src_done = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start  <= 1'b0;
    src_enable <= 1'b1;
  endtask

  task automatic clear_job();
    src_enable <= 1'b0;
    job_stop   <= 1'b1;
    wait_cycles(2);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    job_stop  <= 1'b0;
    wait_cycles(2);
  endtask

  // Every byte written once with its expected value, nothing else written.
  task automatic check_memory(string name, bit complete);
    int missing;
    missing = 0;
    foreach (u_mem.writes[a]) begin
      if (!exp_mem.exists(a)) begin
        $error("%s: byte %h written outside the planes", name, a);
        errors++;
      end else if (u_mem.writes[a] != 1) begin
        $error("%s: byte %h written %0d times", name, a, u_mem.writes[a]);
        errors++;
      end else if (u_mem.mem[a] !== exp_mem[a]) begin
        $error("%s: byte %h is %h, expected %h", name, a, u_mem.mem[a], exp_mem[a]);
        errors++;
      end
    end
    if (complete) begin
      foreach (exp_mem[a]) if (!u_mem.writes.exists(a)) missing++;
      if (missing != 0) begin
        $error("%s: %0d bytes not written", name, missing);
        errors++;
      end
    end
  endtask

  task automatic check_counts(string name);
    int stray_pct;
    stray_pct = u_mem.stray_pct;
    u_mem.stray_pct = 0;
    wait_cycles(5);
    if (cnt_removed != exp_removed) begin
      $error("%s: %0d removed pixels signalled, %0d sent in the cores", name, cnt_removed,
             exp_removed);
      errors++;
    end
    if (cnt_resp != u_mem.n_resp || cnt_bus != u_mem.n_bus || cnt_prot != u_mem.n_prot) begin
      $error("%s: responses %0d/%0d, bus errors %0d/%0d, protocol errors %0d/%0d (DUT/expected)",
             name, cnt_resp, u_mem.n_resp, cnt_bus, u_mem.n_bus, cnt_prot, u_mem.n_prot);
      errors++;
    end
    $display("%s: %0d responses, %0d bus errors, %0d protocol errors, %0d stall cycles, cycle %0d",
             name, cnt_resp, cnt_bus, cnt_prot, stall_cycles, cycle);
    u_mem.stray_pct = stray_pct;
  endtask

  // A whole job. wr_done must rise after the last B and only then.
  task automatic run_complete(string name, int width, int height);
    configure(width, height);
    start_job();
    finish_job(name);
  endtask

  task automatic finish_job(string name);
    int n;
    n = 0;
    while (!wr_done) begin
      @(posedge clk);
      n++;
      if (n > JOB_CYCLES) begin
        $error("watchdog: %s, %0d pixels sent", name, src_sent);
        $finish;
      end
      if (wr_done === 1'b0 && wr_idle && src_done && !u_mem.pending() && n > 100 &&
          cycle - last_busy_cycle > 10 && cnt_bus == 0 && cnt_prot == 0) begin
        $error(
            "%s: wr_done low with every write answered (run %b, bursts empty %b, w busy %b, outstanding %0d, error %b)",
            name, dut.run_reg, dut.burst_empty, dut.w_busy, dut.outst_reg, dut.error_reg);
        errors++;
        break;
      end
    end
    if (!src_done || u_mem.pending()) begin
      $error("%s: wr_done with %0d pixels sent, writes pending %b", name, src_sent,
             u_mem.pending());
      errors++;
    end
    wait_cycles($urandom_range(20));
    if (!wr_done) begin
      $error("%s: wr_done fell before job_clear", name);
      errors++;
    end
    check_memory(name, 1);
    clear_job();
    if (wr_done) begin
      $error("%s: wr_done high after job_clear", name);
      errors++;
    end
    check_counts(name);
  endtask

  // A job ended early by an error response or a stop.
  task automatic run_stopped(string name, int width, int height, bit clear_early);
    int n;
    configure(width, height);
    start_job();
    wait_cycles(u_mem.fault_pct > 0 ? $urandom_range(6000, 3000) : $urandom_range(4000, 500));
    src_enable <= 1'b0;
    job_stop   <= 1'b1;
    // Every AW already issued gets its W beats.
    n = 0;
    while (!(wr_idle || (clear_early && u_mem.aw_q.size() == 0 && !awvalid && !wvalid))) begin
      @(posedge clk);
      n++;
      if (n > JOB_CYCLES) begin
        $error("watchdog: %s", name);
        $finish;
      end
    end
    if (clear_early && u_mem.b_q[0].size() + u_mem.b_q[1].size() == 0) begin
      $display("%s: no response pending at the clear", name);
    end
    if (wr_done) begin
      $error("%s: wr_done in a stopped job", name);
      errors++;
    end
    check_memory(name, 0);
    clear_job();
    while (u_mem.pending()) @(posedge clk);
    check_counts(name);
  endtask


  // STRIPE JOBS
  // A job of full width W is cut into passes whose cores tile [0, W). Each
  // pass takes a random margin on either side, and its pixels are counted
  // from the left end of its margin. The plane addresses of a pass are those
  // of its first core pixel in row 0, and the strides are the full planes'.
  localparam int MAX_PASSES = 8;

  int str_passes;
  int str_core_lo[MAX_PASSES];  // first core column of the job
  int str_core_w[MAX_PASSES];
  int str_margin_l[MAX_PASSES];
  int str_width[MAX_PASSES];
  int str_full_w;
  int str_height;
  int seams_in_beat = 0;
  int starts_buffered = 0;  // passes started with bursts of the pass before buffered
  int starts_outstanding = 0;  // passes started with writes outstanding
  int pass_done_late = 0;  // pass ends whose wr_pass_done waited for older bursts
  logic [31:0] str_disp_addr;
  logic [31:0] str_conf_addr;

  // Random cut points, margins up to 40 pixels, passes at most MAX_WIDTH wide.
  task automatic stripe_geometry(int full_w, int height, int passes, bit odd_cuts);
    int cuts  [$];
    int slack;
    str_full_w = full_w;
    str_height = height;
    str_passes = passes;
    cuts.delete();
    cuts.push_back(0);
    for (int k = 1; k < passes; k++) begin
      int lo, hi, c;
      lo = cuts[k-1] + 2;
      if (lo < full_w - (passes - k) * (MAX_WIDTH - 40))
        lo = full_w - (passes - k) * (MAX_WIDTH - 40);
      hi = full_w - 2 * (passes - k);
      if (hi > cuts[k-1] + MAX_WIDTH - 40) hi = cuts[k-1] + MAX_WIDTH - 40;
      c = $urandom_range(hi, lo);
      if (!odd_cuts) c = (c / 16) * 16 > lo ? (c / 16) * 16 : c;
      cuts.push_back(c);
    end
    cuts.push_back(full_w);
    for (int k = 0; k < passes; k++) begin
      int ml, mr;
      str_core_lo[k] = cuts[k];
      str_core_w[k] = cuts[k+1] - cuts[k];
      ml = (k == 0) ? 0 : $urandom_range((cuts[k] < 40) ? cuts[k] : 40);
      mr = (k == passes - 1) ? 0 :
          $urandom_range((full_w - cuts[k+1] < 40) ? full_w - cuts[k+1] : 40);
      if (ml + str_core_w[k] + mr > MAX_WIDTH) mr = 0;
      if (ml + str_core_w[k] + mr > MAX_WIDTH) ml = MAX_WIDTH - str_core_w[k];
      str_margin_l[k] = ml;
      str_width[k] = ml + str_core_w[k] + mr;
    end
    // odd strides, strides equal to the row, bases at any alignment
    slack = ($urandom_range(99) < 30) ? 0 : $urandom_range(300);
    par_disp_stride <= 16'(2 * full_w + 2 * slack);
    par_conf_stride <= 16'(full_w + (($urandom_range(99) < 30) ? 0 : $urandom_range(301)));
    str_disp_addr = {$urandom_range(32'h7FFF), 16'h0000} | 32'($urandom_range(16'hFFFE)) & ~32'd1;
    str_conf_addr = {$urandom_range(32'h7FFF), 16'h0000} | 32'($urandom_range(16'hFFFF));
    if ($urandom_range(99) < 30) begin
      str_disp_addr = 32'h1234_0000 + 32'h1000 - 2 * $urandom_range(40, 1);
      str_conf_addr = 32'h5678_0000 + 32'h1000 - $urandom_range(80, 1);
    end
    for (int k = 1; k < passes; k++) begin
      if (((str_disp_addr + 2 * cuts[k]) % 8) != 0 || ((str_conf_addr + cuts[k]) % 8) != 0) begin
        seams_in_beat++;
      end
    end
    @(posedge clk);
  endtask

  task automatic load_pass(int k);
    par_width      <= 16'(str_width[k]);
    par_height     <= 16'(str_height);
    par_core_first <= 11'(str_margin_l[k]);
    par_core_width <= 16'(str_core_w[k]);
    par_disp_addr  <= str_disp_addr + 2 * str_core_lo[k];
    par_conf_addr  <= str_conf_addr + str_core_lo[k];
  endtask

  // Parameters change between passes, so that a burst of the pass before
  // that read them would write the wrong place.
  task automatic scramble_pass();
    par_width       <= 16'($urandom);
    par_height      <= 16'($urandom);
    par_core_first  <= 11'($urandom);
    par_core_width  <= 16'($urandom);
    par_disp_addr   <= $urandom;
    par_conf_addr   <= $urandom;
    par_disp_stride <= 16'($urandom);
    par_conf_stride <= 16'($urandom);
  endtask

  // Plane bytes in the order of the passes, and within a pass in raster
  // order, must have been written in W beats of non-decreasing number.
  task automatic check_order(string name);
    int last[2];
    int bad;
    logic [15:0] disp_stride;
    logic [15:0] conf_stride;
    disp_stride = par_disp_stride;
    conf_stride = par_conf_stride;
    last = '{-1, -1};
    bad = 0;
    for (int k = 0; k < str_passes; k++) begin
      for (int y = 0; y < str_height; y++) begin
        for (int c = str_core_lo[k]; c < str_core_lo[k] + str_core_w[k]; c++) begin
          logic [31:0] a[2];
          a[0] = str_disp_addr + y * disp_stride + 2 * c;
          a[1] = str_conf_addr + y * conf_stride + c;
          for (int p = 0; p < 2; p++) begin
            if (!u_mem.beat_of.exists(a[p])) continue;
            if (u_mem.beat_of[a[p]] < last[p]) bad++;
            last[p] = u_mem.beat_of[a[p]];
          end
        end
      end
    end
    if (bad != 0) begin
      $error("%s: %0d bytes written out of pass or raster order", name, bad);
      errors++;
    end
  endtask

  // A stripe job. Each pass starts a random number of cycles after
  // wr_pass_done of the one before, often after two, while its bursts are
  // still buffered or outstanding.
  task automatic run_stripe(string name, int full_w, int height, int passes, bit odd_cuts);
    logic [15:0] disp_stride;
    logic [15:0] conf_stride;
    stripe_geometry(full_w, height, passes, odd_cuts);
    disp_stride = par_disp_stride;
    conf_stride = par_conf_stride;
    exp_mem.delete();
    u_mem.clear_mem();
    for (int k = 0; k < passes; k++) begin
      load_pass(k);
      par_disp_stride <= disp_stride;
      par_conf_stride <= conf_stride;
      @(posedge clk);
      if (k > 0) begin
        if (dut.burst_empty != 2'b11) starts_buffered++;
        if (dut.outst_reg != 0) starts_outstanding++;
      end
      src_x = 0;
      src_y = 0;
      src_sent = 0;
      src_done = 0;
      job_start <= 1'b1;
      @(posedge clk);
      job_start  <= 1'b0;
      src_enable <= 1'b1;
      wait_pass_done(name, k);
      if (!src_done) begin
        $error("%s: wr_pass_done in pass %0d with %0d pixels sent", name, k, src_sent);
        errors++;
      end
      if (dut.aw_tag_reg != dut.pass_tag_reg) begin
        $error("%s: wr_pass_done with a burst of an older pass buffered", name);
        errors++;
      end
      src_enable <= 1'b0;
      if (k < passes - 1) begin
        // The scrambled values stand for at least a cycle, because a second
        // nonblocking write in the same step is not ordered alike by every
        // simulator.
        scramble_pass();
        wait_cycles(($urandom_range(99) < 50) ? 1 : $urandom_range(40, 1));
      end
    end
    // the last pass keeps its parameters until the clear
    load_pass(passes - 1);
    par_disp_stride <= disp_stride;
    par_conf_stride <= conf_stride;
    finish_job(name);
    check_order(name);
  endtask

  // ERRORS AROUND A PASS START
  // Responses are held after pass 0 and one of them is sent as an error
  // lead cycles before pass 1 starts, so that a sweep of the lead puts the
  // error in pass 0, in the cycle of the start, and in pass 1. An error in
  // any pass holds wr_done low until the clear.
  bit     done_barred = 0;
  int     done_in_error_job = 0;
  int     error_at_start = 0;  // error responses classified in a job_start cycle
  longint err_taken_cycle = 0;
  longint pass_start_cycle = 0;

  always @(posedge clk) begin
    if (done_barred && wr_done) done_in_error_job++;
    if (bvalid && bready && bresp != 2'b00) err_taken_cycle = cycle;
    if (job_start) pass_start_cycle = cycle;
    if (job_start && dut.started_reg && dut.b_valid_reg && (dut.b_bus || dut.b_prot))
      error_at_start++;
  end

  task automatic wait_pass_done(string name, int k);
    int n;
    n = 0;
    @(posedge clk);
    while (!wr_pass_done) begin
      @(posedge clk);
      n++;
      if (n > JOB_CYCLES) begin
        $error("watchdog: %s pass %0d, %0d pixels sent", name, k, src_sent);
        $finish;
      end
    end
  endtask

  task automatic start_pass();
    src_x = 0;
    src_y = 0;
    src_sent = 0;
    src_done = 0;
    job_start <= 1'b1;
    @(posedge clk);
    job_start  <= 1'b0;
    src_enable <= 1'b1;
  endtask

  task automatic run_stripe_error(string name, int lead, int fault);
    logic [15:0] disp_stride;
    logic [15:0] conf_stride;
    int n;
    done_in_error_job = 0;
    stripe_geometry(200, 4, 2, 1);
    disp_stride = par_disp_stride;
    conf_stride = par_conf_stride;
    exp_mem.delete();
    u_mem.clear_mem();

    // pass 0, its responses still due at its end
    load_pass(0);
    par_disp_stride <= disp_stride;
    par_conf_stride <= conf_stride;
    @(posedge clk);
    start_pass();
    wait_pass_done(name, 0);
    src_enable <= 1'b0;
    u_mem.b_hold = 1;
    done_barred = 1;
    n = 0;
    while (!u_mem.response_due()) begin
      @(posedge clk);
      if (++n > JOB_CYCLES) begin
        $error("watchdog: %s, no response due", name);
        $finish;
      end
    end

    // error response and pass 1
    load_pass(1);
    par_disp_stride <= disp_stride;
    par_conf_stride <= conf_stride;
    @(posedge clk);
    u_mem.b_send_fault = fault;
    u_mem.b_send_cycle = cycle + 8;
    wait_cycles(lead);
    start_pass();
    wait_pass_done(name, 1);
    if (!src_done) begin
      $error("%s: wr_pass_done in pass 1 with %0d pixels sent", name, src_sent);
      errors++;
    end
    src_enable <= 1'b0;

    // drain, then hold a while with every write answered
    n = 0;
    while (u_mem.b_hold || u_mem.pending() || !wr_idle) begin
      @(posedge clk);
      if (++n > JOB_CYCLES) begin
        $error("watchdog: %s, writes pending", name);
        $finish;
      end
    end
    wait_cycles(50);
    done_barred = 0;
    $display("%s: error response taken %0d cycles after the start of pass 1", name,
             err_taken_cycle - pass_start_cycle);
    if (done_in_error_job != 0) begin
      $error("%s: wr_done high for %0d cycles after an error response", name, done_in_error_job);
      errors++;
    end
    check_memory(name, 1);
    check_order(name);
    clear_job();
    check_counts(name);
  endtask

  initial begin
    int seed;
    // +seed=N overrides the simulator seed.
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // job_start in the first cycle after reset
    @(posedge clk);
    configure(64, 8);
    rst_n <= 1'b1;
    start_job();
    finish_job("first cycle after reset");

    // Clean jobs, pixels every two cycles.
    period = 2;
    run_complete("64 wide, G = 2", 64, 10);
    run_complete("333 wide, G = 2", 333, 6);
    for (int i = 0; i < 4; i++) run_complete("random width, G = 2", $urandom_range(300, 64), 5);

    // One pixel per cycle, and random gaps.
    period = 1;
    run_complete("640 wide, one pixel per cycle", 640, 4);
    period  = 0;
    gap_pct = 60;
    run_complete("random gaps", $urandom_range(200, 64), 8);
    gap_pct = 0;

    // Heavy back-pressure and long latency.
    u_mem.aw_stall_pct = 70;
    u_mem.w_stall_pct = 60;
    u_mem.b_gap_pct = 60;
    period = 1;
    run_complete("heavy back-pressure", 130, 6);
    u_mem.aw_stall_pct = 25;
    u_mem.w_stall_pct = 25;
    u_mem.b_gap_pct = 25;

    // Widest rows.
    period = 2;
    run_complete("1024 wide", 1024, 3);

    // Throughput: no input stall at G = 2 with 100-cycle latency.
    u_mem.lat_min = 100;
    u_mem.lat_max = 100;
    stall_cycles  = 0;
    run_complete("throughput 64 wide", 64, 30);
    run_complete("throughput 640 wide", 640, 6);
    if (stall_cycles != 0) begin
      $error("input stalled %0d cycles at two cycles per pixel", stall_cycles);
      errors++;
    end
    u_mem.lat_min = 40;
    u_mem.lat_max = 200;


    // STRIPE JOBS
    period = 1;
    removed_pct = 10;
    for (int i = 0; i < 6; i++) begin
      run_stripe("stripe, random cuts", $urandom_range(1500, 100), $urandom_range(12, 8),
                 $urandom_range(5, 2), 1);
    end
    for (int i = 0; i < 3; i++) begin
      run_stripe("stripe, cuts on 16 columns", $urandom_range(2048, 1025), 8, $urandom_range(4, 3),
                 0);
    end
    period = 2;
    run_stripe("stripe, two cycles per pixel", 300, 10, 4, 1);
    // Slow responses keep bursts of a pass buffered when the next one starts.
    period = 1;
    u_mem.lat_min = 300;
    u_mem.lat_max = 400;
    for (int i = 0; i < 3; i++)
    run_stripe("stripe, slow responses", $urandom_range(400, 100), 8, 6, 1);
    u_mem.lat_min = 40;
    u_mem.lat_max = 200;
    u_mem.aw_stall_pct = 70;
    u_mem.w_stall_pct = 60;
    u_mem.b_gap_pct = 60;
    run_stripe("stripe, heavy back-pressure", 200, 8, 5, 1);
    u_mem.aw_stall_pct = 25;
    u_mem.w_stall_pct = 25;
    u_mem.b_gap_pct = 25;
    period = 0;
    gap_pct = 50;
    run_stripe("stripe, random gaps", 260, 9, 3, 1);
    gap_pct = 0;
    removed_pct = 0;
    $display(
        "stripe: %0d seams inside a beat, %0d passes started with bursts buffered, %0d with writes outstanding",
        seams_in_beat, starts_buffered, starts_outstanding);
    if (seams_in_beat == 0 || starts_buffered == 0 || starts_outstanding == 0) begin
      $error("a stripe case was not reached");
      errors++;
    end
    period = 2;

    // Error responses.
    u_mem.fault_pct = 10;
    run_stopped("SLVERR and DECERR", 200, 12, 0);
    u_mem.fault_prot = 1;
    u_mem.fault_pct  = 20;
    u_mem.stray_pct  = 5;
    run_stopped("EXOKAY and stray", 200, 12, 0);
    u_mem.fault_pct = 0;
    u_mem.fault_prot = 0;
    u_mem.stray_pct = 0;

    // One error response from 52 cycles before to 4 after a pass start.
    u_mem.lat_min = 300;
    u_mem.lat_max = 400;
    period = 1;
    for (int lead = 4; lead <= 14; lead++) begin
      run_stripe_error("stripe, error near a pass start", lead, lead % 3 + 1);
    end
    run_stripe_error("stripe, error in the pass before", 60, 1);
    if (error_at_start == 0) begin
      $error("no error response was classified in the cycle of a pass start");
      errors++;
    end
    u_mem.lat_min = 40;
    u_mem.lat_max = 200;
    period = 2;

    // Stop and clear in mid-traffic.
    period = 1;
    // Slow responses keep closed bursts waiting in the buffers at the stop.
    u_mem.lat_min = 300;
    u_mem.lat_max = 400;
    run_stopped("stop with bursts waiting", 400, 12, 0);
    u_mem.lat_min = 40;
    u_mem.lat_max = 200;
    run_stopped("stop in mid-traffic", 400, 12, 0);
    run_stopped("clear in mid-traffic", 400, 12, 1);
    run_complete("clean after clear", 100, 8);

    // Reset in mid-traffic, then a job from the first cycle after it.
    configure(300, 10);
    start_job();
    wait_cycles(900);
    u_mem.b_gap_pct = 100;
    wait_cycles(4);
    check_counts("before reset");
    rst_n <= 1'b0;
    src_enable <= 1'b0;
    wait_cycles(3);
    u_mem.b_gap_pct = 25;
    u_mem.n_resp = 0;
    u_mem.n_bus = 0;
    u_mem.n_prot = 0;
    u_mem.n_aw = 0;
    u_mem.n_closed = 0;
    cnt_resp = 0;
    cnt_bus = 0;
    cnt_prot = 0;
    cnt_removed = 0;
    exp_removed = 0;
    // job_start in the first cycle after reset
    configure(70, 8);
    rst_n <= 1'b1;
    start_job();
    finish_job("after reset in mid-traffic");

    // COVERAGE OF THE FAULT CLASSES
    foreach (u_mem.n_fault[f]) $display("fault %s: %0d responses", f.name(), u_mem.n_fault[f]);
    $display("stray responses: %0d unknown ID, %0d known ID, %0d after clear",
             u_mem.n_stray_unknown, u_mem.n_stray_known, u_mem.n_late);
    $display("most writes outstanding: %0d", max_outstanding);
    if (u_mem.n_fault.size() != 3 || u_mem.n_stray_unknown == 0 || u_mem.n_stray_known == 0 ||
        u_mem.n_late == 0 || max_outstanding != 8) begin
      $error("a fault class or the outstanding limit was not reached");
      errors++;
    end
    errors += u_mem.errors;
    if (errors != 0) $error("%0d errors", errors);
    else $display("PASS tb_asg_wr");
    $finish;
  end

  initial begin
    #(100_000_000);
    $error("watchdog: test did not end");
    $finish;
  end

endmodule
