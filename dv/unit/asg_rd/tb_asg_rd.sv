// Unit testbench of the AXI read manager.
`include "asg_defs.vh"

module tb_asg_rd;

  localparam int L_WORDS = `ASG_RCACHE_RSP_WORDS;
  localparam int R_WORDS = `ASG_RCACHE_RSP_WORDS;
  localparam int G_WORDS = `ASG_WARP_RSP_WORDS;
  localparam int JOB_CYCLES = 200000;

  logic        clk = 0;
  logic        rst_n = 0;
  logic        job_stop = 0;
  logic        job_clear = 0;

  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic [ 3:0] arqos;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

  logic [2:0] req_valid, req_ready, rsp_valid, rsp_last, rsp_credit;
  logic [31:0] req_addr [3];
  logic [12:0] req_bytes[3];
  logic [63:0] rsp_data [3];
  logic rd_idle, rd_empty, rd_resp, rd_bus_err, rd_prot_err;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  asg_rd #(
      .L_WORDS(L_WORDS),
      .R_WORDS(R_WORDS),
      .G_WORDS(G_WORDS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_stop      (job_stop),
      .job_clear     (job_clear),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arlock  (arlock),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_arqos   (arqos),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .s_req_l_valid (req_valid[0]),
      .s_req_l_ready (req_ready[0]),
      .s_req_l_addr  (req_addr[0]),
      .s_req_l_bytes (req_bytes[0]),
      .m_rsp_l_valid (rsp_valid[0]),
      .m_rsp_l_data  (rsp_data[0]),
      .m_rsp_l_last  (rsp_last[0]),
      .s_rsp_l_credit(rsp_credit[0]),
      .s_req_r_valid (req_valid[1]),
      .s_req_r_ready (req_ready[1]),
      .s_req_r_addr  (req_addr[1]),
      .s_req_r_bytes (req_bytes[1]),
      .m_rsp_r_valid (rsp_valid[1]),
      .m_rsp_r_data  (rsp_data[1]),
      .m_rsp_r_last  (rsp_last[1]),
      .s_rsp_r_credit(rsp_credit[1]),
      .s_req_g_valid (req_valid[2]),
      .s_req_g_ready (req_ready[2]),
      .s_req_g_addr  (req_addr[2]),
      .s_req_g_bytes (req_bytes[2]),
      .m_rsp_g_valid (rsp_valid[2]),
      .m_rsp_g_data  (rsp_data[2]),
      .m_rsp_g_last  (rsp_last[2]),
      .s_rsp_g_credit(rsp_credit[2]),
      .rd_idle       (rd_idle),
      .rd_empty      (rd_empty),
      .rd_resp       (rd_resp),
      .rd_bus_err    (rd_bus_err),
      .rd_prot_err   (rd_prot_err)
  );

  // MEMORY
  axi_rd_responder u_mem (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .arid     (arid),
      .araddr   (araddr),
      .arlen    (arlen),
      .arvalid  (arvalid),
      .arready  (arready),
      .rid      (rid),
      .rdata    (rdata),
      .rresp    (rresp),
      .rlast    (rlast),
      .rvalid   (rvalid),
      .rready   (rready)
  );

  // CLIENTS
  rd_client #(
      .ID   (0),
      .WORDS(L_WORDS)
  ) u_client_l (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .req_valid(req_valid[0]),
      .req_ready(req_ready[0]),
      .req_addr (req_addr[0]),
      .req_bytes(req_bytes[0]),
      .rsp_valid(rsp_valid[0]),
      .rsp_data (rsp_data[0]),
      .rsp_last (rsp_last[0]),
      .credit   (rsp_credit[0]),
      .tainted  (u_mem.early_client[0])
  );

  rd_client #(
      .ID   (1),
      .WORDS(R_WORDS)
  ) u_client_r (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .req_valid(req_valid[1]),
      .req_ready(req_ready[1]),
      .req_addr (req_addr[1]),
      .req_bytes(req_bytes[1]),
      .rsp_valid(rsp_valid[1]),
      .rsp_data (rsp_data[1]),
      .rsp_last (rsp_last[1]),
      .credit   (rsp_credit[1]),
      .tainted  (u_mem.early_client[1])
  );

  rd_client #(
      .ID   (2),
      .WORDS(G_WORDS)
  ) u_client_g (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .req_valid(req_valid[2]),
      .req_ready(req_ready[2]),
      .req_addr (req_addr[2]),
      .req_bytes(req_bytes[2]),
      .rsp_valid(rsp_valid[2]),
      .rsp_data (rsp_data[2]),
      .rsp_last (rsp_last[2]),
      .credit   (rsp_credit[2]),
      .tainted  (u_mem.early_client[2])
  );

  // MONITORS
  int     cnt_resp = 0;
  int     cnt_bus = 0;
  int     cnt_prot = 0;
  int     outstanding = 0;
  int     max_outstanding = 0;
  int     ar_after_stop = 0;
  int     errors = 0;
  longint cycle = 0;
  logic   arvalid_q = 0;
  logic   ar_hs_q = 0;
  logic   job_stop_q = 0;
  logic   rst_n_q = 1;  // no check before the first reset edge

  always @(posedge clk) begin
    cycle <= cycle + 1;
    arvalid_q <= arvalid;
    ar_hs_q <= arvalid && arready;
    job_stop_q <= job_stop;
    rst_n_q <= rst_n;
    if (rst_n) begin
      if (rd_resp) cnt_resp++;
      if (rd_bus_err) cnt_bus++;
      if (rd_prot_err) cnt_prot++;
      // The ready output is a register: it follows rst_n one edge later.
      if (rst_n_q && rready !== 1'b1) begin
        $error("RREADY low outside reset");
        errors++;
      end
      // A new AR is one raised, or one following a handshake.
      if (arvalid && (!arvalid_q || ar_hs_q) && job_stop_q) begin
        ar_after_stop++;
        $error("AR raised during job_stop");
        errors++;
      end
      // An AR taken at the clear edge belongs to the cleared job.
      if (arvalid && arready && !job_clear) begin
        case (arid)
          4'd0: u_client_l.check_ar(araddr, int'(arlen));
          4'd1: u_client_r.check_ar(araddr, int'(arlen));
          default: u_client_g.check_ar(araddr, int'(arlen));
        endcase
      end
    end else if (!rst_n_q && (arvalid !== 1'b0 || rready !== 1'b0 || req_ready !== 3'b000)) begin
      $error("ready or AR valid high in reset: ARVALID %b, RREADY %b, request ready %b", arvalid,
             rready, req_ready);
      errors++;
    end
  end

  // Padding seen inside the unit, for coverage only: the tail of a burst cut by
  // an early RLAST, and a whole burst that started while its client was padding.
  int n_pad_tail = 0;
  int n_pad_whole = 0;
  always @(posedge clk) begin
    if (rst_n && !job_clear && dut.pad_push != 3'd0) begin
      if (dut.zero_beat) n_pad_whole++;
      else n_pad_tail++;
    end
  end

  // Outstanding bursts as the memory sees them.
  always @(posedge clk) begin
    outstanding = u_mem.n_ar - u_mem.n_retired;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > 8 && !job_clear) begin
      $error("%0d bursts outstanding", outstanding);
      errors++;
    end
  end

  // TEST STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_until_idle(string what);
    int n;
    n = 0;
    while (!(rd_idle && !arvalid)) begin
      @(posedge clk);
      n++;
      if (n > JOB_CYCLES) begin
        $error("watchdog: %s", what);
        $finish;
      end
    end
  endtask

  task automatic set_clients(bit en, int quota);
    u_client_l.enable = en;
    u_client_r.enable = en;
    u_client_g.enable = en;
    u_client_l.quota  = quota;
    u_client_r.quota  = quota;
    u_client_g.quota  = quota;
  endtask

  task automatic set_preload(bit on);
    u_client_l.preload = on;
    u_client_r.preload = on;
    u_client_g.preload = on;
  endtask

  // Called in the cycle in which rst_n rises, with a request preloaded in
  // every client. The request ports are ready from the second edge after
  // reset, so each request must be held through the first edge and taken at
  // the second. Every cycle is sampled at the falling edge, clear of the
  // updates of the rising edges around it.
  task automatic check_first_cycles();
    logic [31:0] addr [3];
    logic [12:0] bytes[3];
    int          moved;
    logic [ 2:0] active;

    // first edge
    @(negedge clk);
    if (req_valid !== 3'b111 || req_ready !== 3'b000) begin
      $error("first edge after reset: valid %b, ready %b", req_valid, req_ready);
      errors++;
    end
    foreach (addr[i]) begin
      addr[i]  = req_addr[i];
      bytes[i] = req_bytes[i];
    end

    // second edge
    @(negedge clk);
    moved = 0;
    foreach (addr[i]) if (req_addr[i] !== addr[i] || req_bytes[i] !== bytes[i]) moved++;
    if (req_valid !== 3'b111 || req_ready !== 3'b111 || moved != 0 ||
        u_client_l.issued + u_client_r.issued + u_client_g.issued != 0) begin
      $error("second edge after reset: valid %b, ready %b, %0d requests changed, %0d taken",
             req_valid, req_ready, moved, u_client_l.issued + u_client_r.issued +
             u_client_g.issued);
      errors++;
    end

    // taken
    @(negedge clk);
    active = {
      dut.g_client[2].u_split.active_reg,
      dut.g_client[1].u_split.active_reg,
      dut.g_client[0].u_split.active_reg
    };
    if (u_client_l.issued != 1 || u_client_r.issued != 1 || u_client_g.issued != 1 ||
        active !== 3'b111) begin
      $error("requests not taken at the second edge after reset: issued %0d/%0d/%0d, active %b",
             u_client_l.issued, u_client_r.issued, u_client_g.issued, active);
      errors++;
    end
    @(posedge clk);
  endtask

  // Corner requests of every client: single bytes at each offset, ends on a
  // 4 KiB boundary, whole pages at both extreme offsets, and requests whose
  // last burst of 16 beats needs 17 words.
  task automatic add_corners();
    logic [31:0] base;
    logic [31:0] addr [$];
    int          bytes[$];
    base = 32'h0042_0000;
    for (int o = 0; o < 8; o++) begin
      addr.push_back(base + 32'h100 + o);
      bytes.push_back(1);
    end
    addr.push_back(base + 32'h1000 - 5);
    bytes.push_back(5);
    addr.push_back(base + 32'h1000 - 9);
    bytes.push_back(10);
    addr.push_back(base + 32'h2000);
    bytes.push_back(4096);
    addr.push_back(base + 32'h3007);
    bytes.push_back(4096);
    addr.push_back(base + 32'h5FF9);
    bytes.push_back(4096);
    for (int o = 1; o < 8; o++) begin
      addr.push_back(base + 32'h7000 + o);
      bytes.push_back(8 * 31 + 1);
      addr.push_back(base + 32'h8000 + o);
      bytes.push_back(8 * 15 + 1);
    end
    foreach (addr[k]) begin
      u_client_l.add_directed(addr[k], bytes[k]);
      u_client_r.add_directed(addr[k] + 32'h0100_0000, bytes[k]);
      u_client_g.add_directed(addr[k] + 32'h0200_0000, bytes[k]);
    end
  endtask

  task automatic end_job();
    set_clients(0, 0);
    @(posedge clk);
    job_stop <= 1'b1;
    wait_cycles(3);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    job_stop  <= 1'b0;
    u_client_l.flush();
    u_client_r.flush();
    u_client_g.flush();
    wait_cycles(2);
    forget_early();
  endtask

  function automatic void forget_early();
    for (int i = 0; i < 3; i++) begin
      u_mem.early_client[i] = 0;
      u_mem.lost_beat[i].delete();
    end
  endfunction

  // After early RLASTs: every request whose bursts were all issued returned
  // its whole word count, with zero bytes where beats were lost.
  task automatic check_framing(string name);
    if (!u_client_l.framing_whole() || !u_client_r.framing_whole() ||
        !u_client_g.framing_whole()) begin
      $display("requests due %0d/%0d/%0d, not fully issued %0d/%0d/%0d, beats left %0d/%0d/%0d",
               u_client_l.exp_q.size(), u_client_r.exp_q.size(), u_client_g.exp_q.size(),
               u_client_l.ar_q.size(), u_client_r.ar_q.size(), u_client_g.ar_q.size(),
               u_client_l.ar_left, u_client_r.ar_left, u_client_g.ar_left);
      $error("%s: a fully issued request did not return all its words", name);
      errors++;
    end
  endtask

  // Counts of the DUT against the memory's classification of every beat.
  task automatic check_counts(string name);
    int stray_pct;
    stray_pct = u_mem.stray_pct;
    u_mem.stray_pct = 0;
    wait_cycles(6);
    if (cnt_resp != u_mem.n_beats || cnt_bus != u_mem.n_bus || cnt_prot != u_mem.n_prot) begin
      $error("%s: beats %0d/%0d, bus errors %0d/%0d, protocol errors %0d/%0d (DUT/expected)", name,
             cnt_resp, u_mem.n_beats, cnt_bus, u_mem.n_bus, cnt_prot, u_mem.n_prot);
      errors++;
    end
    $display("%s: %0d beats, %0d bus errors, %0d protocol errors, at cycle %0d", name, cnt_resp,
             cnt_bus, cnt_prot, cycle);
    u_mem.stray_pct = stray_pct;
  endtask

  task automatic run_complete(string name, int quota);
    int n;
    set_clients(1, quota);
    n = 0;
    while (!(u_client_l.done() && u_client_r.done() && u_client_g.done() && rd_idle)) begin
      @(posedge clk);
      n++;
      if (n > JOB_CYCLES) begin
        $error("watchdog: %s (%0d/%0d/%0d requests left)", name, u_client_l.exp_q.size(),
               u_client_r.exp_q.size(), u_client_g.exp_q.size());
        $finish;
      end
    end
    check_credit_restored(name);
    // A client stopped by an early RLAST keeps its request, so only a
    // complete job must end empty.
    if (!rd_empty) begin
      $error("%s: rd_empty low with every word consumed and credited", name);
      errors++;
    end
    end_job();
    check_counts(name);
  endtask

  // Once every word is consumed, each credit is back at its buffer size, so
  // no burst reserved a word it did not deliver.
  task automatic check_credit_restored(string name);
    int n;
    n = 0;
    while (u_client_l.held + u_client_r.held + u_client_g.held != 0 && n < 10000) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(2);
    if (dut.credit_reg != {G_WORDS[dut.CREDIT_W-1:0], R_WORDS[dut.CREDIT_W-1:0],
                           L_WORDS[dut.CREDIT_W-1:0]}) begin
      $error("%s: credits %h at the end of the job", name, dut.credit_reg);
      errors++;
    end
  endtask

  // A stripe pass clears the clients once rd_empty is high, so nothing may
  // reach a client while it is, and every word taken must have been credited.
  int n_empty_waits = 0;
  always @(posedge clk) begin
    if (rst_n && !job_clear && rd_empty) begin
      if (rsp_valid !== 3'b000 || u_client_l.held + u_client_r.held + u_client_g.held != 0) begin
        $error("rd_empty high with a word on its way or held: valid %b, held %0d/%0d/%0d",
               rsp_valid, u_client_l.held, u_client_r.held, u_client_g.held);
        errors++;
      end
      if (dut.g_client[0].u_split.active_reg || dut.g_client[0].u_split.cand_valid_reg
          || dut.g_client[1].u_split.active_reg || dut.g_client[1].u_split.cand_valid_reg
          || dut.g_client[2].u_split.active_reg || dut.g_client[2].u_split.cand_valid_reg) begin
        $error("rd_empty high with a request or a burst held by a splitter");
        errors++;
      end
    end
    if (rst_n && !job_clear && rd_idle && !rd_empty) n_empty_waits++;
  end

  // PASS CHANGEOVERS
  // asg_rd is not cleared between the passes of a stripe job while its
  // clients are. Each pass here ends once the clients are done and rd_empty
  // is high, the clients then drop their state and the next pass starts at
  // once. A word of one pass that reached the next would arrive with no
  // request, and a lost credit would stall a later pass.
  task automatic run_passes(string name, int quota, int passes);
    for (int k = 0; k < passes; k++) begin
      int n;
      set_clients(1, quota);
      n = 0;
      while (!(u_client_l.done() && u_client_r.done() && u_client_g.done() && rd_empty)) begin
        @(posedge clk);
        n++;
        if (n > JOB_CYCLES) begin
          $error("watchdog: %s, pass %0d", name, k);
          $finish;
        end
      end
      set_clients(0, quota);
      u_client_l.flush();
      u_client_r.flush();
      u_client_g.flush();
    end
    end_job();
    check_counts(name);
  endtask

  task automatic run_stopped(string name, int quota, bit clear_early);
    set_clients(1, quota);
    wait_cycles($urandom_range(3000, 300));
    if (u_mem.early_only) begin
      while (!u_mem.early_client[0] && !u_mem.early_client[1] && !u_mem.early_client[2])
      @(posedge clk);
      wait_cycles($urandom_range(1000, 100));
    end
    set_clients(0, quota);
    job_stop <= 1'b1;
    if (clear_early) begin
      // Clear with bursts outstanding: every later beat of them is stray.
      while (arvalid) @(posedge clk);
      @(posedge clk);
      job_clear <= 1'b1;
      @(posedge clk);
      job_clear <= 1'b0;
      job_stop  <= 1'b0;
      u_client_l.flush();
      u_client_r.flush();
      u_client_g.flush();
      while (u_mem.outstanding()) @(posedge clk);
      wait_cycles(4);
      if (u_mem.n_late == 0) begin
        $error("%s: no late beat after the clear", name);
        errors++;
      end
      if (!rd_idle) begin
        $error("%s: not idle after the clear", name);
        errors++;
      end
      forget_early();
    end else begin
      wait_until_idle(name);
      if (u_mem.early_only) begin
        // The last words leave the aligners two cycles after rd_idle rises.
        wait_cycles(4);
        check_framing(name);
        check_credit_restored(name);
      end
      end_job();
    end
    check_counts(name);
  endtask

  initial begin
    int seed;
    // +seed=N overrides the simulator seed.
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    u_client_g.grid_like = 1;

    // Reset, then a request offered from the first cycle after it.
    set_preload(1);
    wait_cycles(4);
    rst_n <= 1'b1;
    set_clients(1, 3);
    check_first_cycles();
    set_preload(0);
    run_complete("first cycles after reset", 3);

    add_corners();
    u_client_g.grid_like = 0;
    run_complete("corner requests", 60);
    u_client_g.grid_like  = 1;

    // Clean traffic, with slow and fast credit return.
    u_client_l.credit_pct = 100;
    u_client_r.credit_pct = 100;
    u_client_g.credit_pct = 100;
    run_complete("clean, fast credit", 40);
    u_client_l.credit_pct = 5;
    u_client_r.credit_pct = 20;
    u_client_g.credit_pct = 10;
    run_complete("clean, slow credit", 25);
    run_passes("stripe passes, slow credit", 12, 5);
    u_client_l.credit_pct = 60;
    u_client_r.credit_pct = 60;
    u_client_g.credit_pct = 60;
    u_client_g.grid_like = 0;
    u_mem.ar_stall_pct = 60;
    u_mem.r_gap_pct = 50;
    run_complete("clean, unaligned grid, heavy back-pressure", 25);
    run_passes("stripe passes, heavy back-pressure", 12, 5);
    u_client_g.grid_like = 1;
    u_mem.ar_stall_pct = 25;
    u_mem.r_gap_pct = 25;

    // Bus errors: data still delivered.
    u_mem.fault_pct = 20;
    run_complete("SLVERR and DECERR", 30);

    // Protocol errors that keep the bursts whole, and stray beats.
    u_mem.fault_prot = 1;
    u_mem.stray_pct  = 5;
    run_complete("EXOKAY, missing RLAST, stray beats", 30);

    // Missing RLAST alone: every burst is delivered whole.
    u_mem.fault_prot   = 0;
    u_mem.stray_pct    = 0;
    u_mem.missing_only = 1;
    u_mem.fault_pct    = 20;
    run_complete("missing RLAST", 30);
    u_mem.missing_only = 0;
    u_mem.fault_prot   = 1;
    u_mem.stray_pct    = 5;

    // Early RLAST: the rest of the burst arrives as zero words, and the job
    // stops. Rare faults first, then frequent ones under a busy R channel.
    u_mem.fault_early = 1;
    u_mem.early_only  = 1;
    u_mem.fault_pct   = 2;
    run_stopped("early RLAST, stop", 200, 0);
    u_mem.fault_pct = 40;
    u_mem.r_gap_pct = 0;
    u_client_l.credit_pct = 100;
    u_client_r.credit_pct = 100;
    u_client_g.credit_pct = 100;
    repeat (4) run_stopped("frequent early RLAST, stop", 200, 0);
    u_mem.r_gap_pct = 25;
    u_client_l.credit_pct = 60;
    u_client_r.credit_pct = 60;
    u_client_g.credit_pct = 60;
    u_mem.fault_early = 0;
    u_mem.early_only = 0;
    u_mem.fault_pct = 0;
    u_mem.stray_pct = 0;
    u_mem.fault_prot = 0;

    // Stop and clear in mid-traffic.
    run_stopped("stop in mid-traffic", 60, 0);
    run_stopped("clear in mid-traffic", 60, 1);
    run_complete("clean after clear", 20);

    // Reset in mid-traffic, then a request offered from the first cycle after it.
    set_clients(1, 60);
    wait_cycles(1500);
    u_mem.r_gap_pct = 100;
    wait_cycles(4);
    check_counts("before reset");
    rst_n <= 1'b0;
    set_clients(0, 0);
    @(posedge clk);
    u_client_l.flush();
    u_client_r.flush();
    u_client_g.flush();
    wait_cycles(3);
    u_mem.r_gap_pct = 25;
    u_mem.n_beats = 0;
    u_mem.n_bus = 0;
    u_mem.n_prot = 0;
    u_mem.n_ar = 0;
    u_mem.n_retired = 0;
    cnt_resp = 0;
    cnt_bus = 0;
    cnt_prot = 0;
    set_preload(1);
    @(posedge clk);
    rst_n <= 1'b1;
    set_clients(1, 20);
    check_first_cycles();
    set_preload(0);
    run_complete("after reset in mid-traffic", 20);

    // COVERAGE OF THE FAULT CLASSES
    foreach (u_mem.n_fault[f]) $display("fault %s: %0d beats", f.name(), u_mem.n_fault[f]);
    $display("stray beats: %0d unknown ID, %0d known ID, %0d after clear", u_mem.n_stray_unknown,
             u_mem.n_stray_known, u_mem.n_late);
    $display("most bursts outstanding: %0d", max_outstanding);
    $display("padding: %0d burst tails, %0d whole bursts, %0d lost beats, %0d lost bytes checked",
             n_pad_tail, n_pad_whole, u_mem.n_lost,
             u_client_l.lost_bytes + u_client_r.lost_bytes + u_client_g.lost_bytes);
    if (n_pad_tail == 0 || n_pad_whole == 0 || u_client_l.lost_bytes + u_client_r.lost_bytes +
        u_client_g.lost_bytes == 0) begin
      $error("padding of a burst tail or of a whole burst was not reached");
      errors++;
    end
    if (u_mem.n_fault.size() != 5 || u_mem.n_stray_unknown == 0 || u_mem.n_stray_known == 0 ||
        max_outstanding != 8) begin
      $error("a fault class or the outstanding limit was not reached");
      errors++;
    end
    $display("cycles with rd_idle high and rd_empty low: %0d", n_empty_waits);
    if (n_empty_waits == 0) begin
      $error("no word was seen on its way to a client after rd_idle");
      errors++;
    end
    errors += u_client_l.errors + u_client_r.errors + u_client_g.errors;
    if (errors != 0) $error("%0d errors", errors);
    else $display("PASS tb_asg_rd");
    $finish;
  end

  // Global watchdog.
  initial begin
    #(50_000_000);
    $error("watchdog: test did not end");
    $finish;
  end

endmodule
