`include "asg_defs.vh"

module tb_top #(
    parameter int MAX_WIDTH = 1024,
    parameter int MAX_DISP  = 128,
    parameter int LANES     = 16,
    parameter int SPK_ROWS  = 16
);

  localparam realtime HALF_PERIOD = 5.208ns;  // 96 MHz
  localparam logic [11:0] CNT_SPECKLE_ADDR = 12'h118;
  localparam logic [11:0] STRIPE_ADDR = 12'h080;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // DUT PORTS
  logic [11:0] s_apb_paddr;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;
  logic [ 3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic [ 3:0] m_axi_awqos;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic [ 3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic [ 3:0] m_axi_arqos;
  logic        m_axi_arvalid;
  logic        m_axi_arready;
  logic [ 3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [ 1:0] m_axi_rresp;
  logic        m_axi_rlast;
  logic        m_axi_rvalid;
  logic        m_axi_rready;
  logic        irq;

  // A synthesized netlist has its build fixed and takes no parameters.
`ifdef ASG_NETLIST
  asg_top u_dut (
`else
  asg_top #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .SPK_ROWS (SPK_ROWS),
      .LANES    (LANES)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  tb_apb_host u_apb (
      .clk    (clk),
      .paddr  (s_apb_paddr),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  tb_scoreboard #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_sb (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready)
  );

  // RUN STATE
  string  test_name = "unnamed";
  string  case_dir = ".";
  longint cycle = 0;
  longint max_cycles = 64'd50_000_000;
  longint idle_limit = 64'd100_000;   // bus silence that ends a wait for the engine
  bit     expect_activity = 0;
  int     failures = 0;
  int     line_number = 0;
  string  line_text;

  always @(posedge clk) cycle <= cycle + 1;

  // CONTROL OUTPUTS KNOWN OUT OF RESET
  wire [7:0] control_outputs = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
                                m_axi_rready, s_apb_pready, s_apb_pslverr, irq};
  int unknown_reports = 0;

  assert property (@(posedge clk) rst_n |-> !$isunknown(control_outputs))
  else begin
    if (unknown_reports < 4)
      $display("FAIL %s: control output unknown out of reset at cycle %0d: %b", test_name, cycle,
               $sampled(control_outputs));
    unknown_reports++;
    failures++;
  end

  // armed actions, fired from tick()
  bit     abort_armed = 0;
  longint abort_cycle = -1;
  int     abort_bursts = -1;
  int     abort_reads = -1;          // read bursts outstanding that fire the armed abort
  int     abort_writes = -1;         // with abort_reads, write bursts outstanding as well
  int     abort_bytes = -1;          // output bytes written that fire the armed abort
  int     abort_total = -1;          // the same, counted since the expected planes were loaded
  int     irq_reads = 0;             // read bursts outstanding when the interrupt was seen
  int     response_mark = 0;         // memory responses counted at the mark command
  bit     reset_armed = 0;
  longint reset_cycle = -1;
  int     reset_bursts = -1;
  int     reset_bytes = -1;
  int     reset_hold = 4;
  bit     reset_fired = 0;
  int     stop_check = 0;            // arm the no-new-burst check at the first error response
  longint job_cycle = 0;
  longint submit_edge = -1;          // access phase of the last SUBMIT write
  // Replayed events: an edge found in a first run of a job, as cycles after its SUBMIT, and
  // the ABORT placed at a set offset from it in later runs of the same job from reset.
  string  anchor_kind = "";
  longint anchor_delta = -1;
  int     anchor_b_count = 0;        // B responses of the first run, for anchor last_b
  longint abort_edge = -1;           // access phase of the placed ABORT
  longint abort_offset = 0;
  logic [31:0] cycles_seen = 0;      // CNT_CYCLES accepted by the last watch_job
  localparam longint RUNNING_EXTRA = 2;  // the load and clear cycles of a job
  longint cycles_short_low = -(64'sd1 <<< 40);  // RUNNING cycles minus CNT_CYCLES, as
  longint cycles_short_high = 64'sd1 <<< 40;    // bounded over every watched job so far

  function automatic void fail(string msg);
    failures++;
    $display("FAIL %s: line %0d (%s): %s", test_name, line_number, line_text, msg);
  endfunction

  function automatic int bursts();
    return u_mem.ar_count + u_mem.aw_count;
  endfunction

  // DESCRIPTOR SHADOW
  // The testbench keeps its own copy of the descriptor registers, so that the scoreboard
  // can run the pass procedure of every SUBMIT.
  logic [31:0] shadow[logic [11:0]];

  function automatic logic [31:0] shadow_value(logic [11:0] addr);
    return shadow.exists(addr) ? shadow[addr] : 32'h0;
  endfunction

  function automatic void shadow_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    if (addr == `ASG_REG_CMD && strb[0] && data[`ASG_CMD_SUBMIT]) begin
      value = shadow_value(`ASG_REG_SIZE);
      u_sb.note_submit(shadow_value(`ASG_REG_DISP_ADDR), shadow_value(`ASG_REG_CONF_ADDR),
                       int'(value[15:0]), int'(shadow_value(STRIPE_ADDR) & 32'hFF),
                       int'((shadow_value(STRIPE_ADDR) >> 8) & 32'hFF));
    end
    if (addr < `ASG_REG_LEFT_ADDR || addr > STRIPE_ADDR || addr[1:0] != 0) return;
    value = shadow_value(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    shadow[addr] = value;
  endfunction

  // APB ACCESS WITH RESPONSE CHECK
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input bit expect_err);
    bit err;
    u_apb.write(addr, data, strb, err);
    if (err != expect_err)
      fail($sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
    if (!err) shadow_write(addr, data, strb);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err);
    bit err;
    u_apb.read(addr, data, err);
    if (err != expect_err)
      fail($sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  // RESET
  // rst_n changes on a falling edge; the caller may start an APB setup phase at once.
  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    @(negedge clk);
    u_mem.clear_stats();
    u_sb.clear_writes();
    shadow.delete();
    rst_n = 1'b1;
    u_apb.start_now = 1;
    reset_fired = 1;
  endtask

  // APB IDLE CYCLES WITH RANDOM LINES
  task automatic apb_idle(int count);
    repeat (count) begin
      u_apb.idle_junk();
      tick();
    end
  endtask

  // WATCHED JOB
  // Reads CNT_CYCLES, writes SUBMIT and polls STATUS back to back (with gap idle cycles
  // between transfers), reading CNT_CYCLES on every fourth transfer, which must keep its old
  // value until RUNNING falls. The samples of STATUS.RUNNING bound the cycles from its
  // rise to its fall, and the first read of CNT_CYCLES after the fall must lie within one
  // cycle of those bounds. The difference between the two must also be the same for every
  // watched job, whatever its length, which a lost or doubled carry would break. With
  // clear_at > 0, CMD.CLEAR_COUNTERS is written once after that many polls, and the job's
  // count must still be whole.
  // COMPLETION POLL
  // Reads COMPLETION until VALID or TIMEOUT cycles, with GAP cycles between
  // reads, idle or with random lines and PSEL low, and checks the record.
  task automatic poll_record(logic [31:0] expected, logic [31:0] mask, int timeout, int gap,
                             bit random_lines);
    logic [31:0] value;
    int n = 0;
    expect_activity = 1;
    u_mem.last_activity = u_mem.cycle;
    forever begin
      reg_read(`ASG_REG_COMPLETION, value, 1'b0);
      if (value[`ASG_COMPL_VALID] || n >= timeout) break;
      if (value != 0) fail($sformatf("COMPLETION 0x%08x without VALID", value));
      if (random_lines) apb_idle(gap);
      else repeat (gap) tick();
      n += 2 + gap;
    end
    expect_activity = 0;
    if ((value & mask) != (expected & mask))
      fail($sformatf("record 0x%08x, expected 0x%08x mask 0x%08x", value, expected, mask));
  endtask

  task automatic watch_job(int timeout, int gap, int clear_at);
    logic [31:0] value;
    logic [31:0] old;
    longint last_low;
    longint first_high = -1;
    longint last_high = -1;
    longint first_low = -1;
    longint low_bound;
    longint high_bound;
    longint changed_edge = -1;
    logic [31:0] changed_value;
    int polls = 0;
    reg_read(`ASG_REG_STATUS, value, 1'b0);
    if (value[`ASG_STATUS_RUNNING] || value[6:4] != 0) begin
      fail($sformatf("watch_job needs an idle engine, STATUS 0x%08x", value));
      return;
    end
    reg_read(`ASG_REG_CNT_CYCLES, old, 1'b0);
    u_sb.forbid_after = -1;
    job_cycle = cycle;
    reg_write(`ASG_REG_CMD, 32'h1, 4'hF, 1'b0);
    // RUNNING cannot rise before the access edge of the SUBMIT write
    last_low = u_apb.sample_edge + 1;
    expect_activity = 1;
    u_mem.last_activity = u_mem.cycle;
    while (first_low < 0 && polls < timeout) begin
      apb_idle(gap);
      if (clear_at > 0 && polls == clear_at) begin
        reg_write(`ASG_REG_CMD, 32'h4, 4'hF, 1'b0);
        old = 0;
      end else if (polls % 4 == 3) begin
        reg_read(`ASG_REG_CNT_CYCLES, value, 1'b0);
        if (value != old && changed_edge < 0) begin
          changed_edge = u_apb.sample_edge;
          changed_value = value;
        end
      end else begin
        reg_read(`ASG_REG_STATUS, value, 1'b0);
        if (value[`ASG_STATUS_RUNNING]) begin
          if (first_high < 0) first_high = u_apb.sample_edge;
          last_high = u_apb.sample_edge;
        end else if (first_high < 0) last_low = u_apb.sample_edge;
        else first_low = u_apb.sample_edge;
      end
      polls++;
    end
    expect_activity = 0;
    if (first_low < 0) begin
      fail($sformatf("RUNNING %s within %0d polls", first_high < 0 ? "never rose" : "never fell",
                     timeout));
      return;
    end
    reg_read(`ASG_REG_CNT_CYCLES, value, 1'b0);
    if (changed_edge >= 0 && (changed_edge <= last_high || changed_value != value))
      fail($sformatf("CNT_CYCLES %0d after edge %0d, before RUNNING fell (high after edge %0d), expected %0d",
                     changed_value, changed_edge, last_high, old));
    // RUNNING is high for F - R cycles, with R in last_low + 1 .. first_high and F in
    // last_high + 1 .. first_low, and that is CNT_CYCLES plus the load and clear cycles
    low_bound = last_high - first_high + 1;
    high_bound = first_low - last_low - 1;
    $display("  watched job: RUNNING rose at edge %0d..%0d, fell at %0d..%0d, %0d polls, CNT_CYCLES %0d",
             last_low + 1, first_high, last_high + 1, first_low, polls, value);
    if (longint'(value) + RUNNING_EXTRA < low_bound || longint'(value) + RUNNING_EXTRA > high_bound)
      fail($sformatf("CNT_CYCLES %0d plus %0d outside %0d..%0d, the RUNNING window",
                     value, RUNNING_EXTRA, low_bound, high_bound));
    if (last_high - first_high + 1 - longint'(value) > cycles_short_low)
      cycles_short_low = last_high - first_high + 1 - longint'(value);
    if (first_low - last_low - 1 - longint'(value) < cycles_short_high)
      cycles_short_high = first_low - last_low - 1 - longint'(value);
    if (cycles_short_low > cycles_short_high)
      fail($sformatf("CNT_CYCLES %0d is not short of the RUNNING window by the same cycles as in the jobs before",
                     value));
    $display("  RUNNING cycles minus CNT_CYCLES: %0d..%0d over the watched jobs", cycles_short_low,
             cycles_short_high);
    cycles_seen = value;
  endtask

  // ONE CYCLE WITH ARMED ACTIONS
  task automatic tick();
    @(posedge clk);
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", cycle));
      finish_test();
    end
    if (expect_activity && u_mem.cycle - u_mem.last_activity > idle_limit) begin
      fail($sformatf("watchdog: no AXI handshake for %0d cycles while waiting for the engine",
                     idle_limit));
      finish_test();
    end
    if (stop_check > 0 && u_sb.forbid_after < 0 && u_mem.bus_err_sent + u_mem.prot_err_sent > 0)
      u_sb.forbid_after = u_sb.cycle + longint'(stop_check);
    if (abort_armed && ((abort_cycle >= 0 && cycle >= abort_cycle) ||
                        (abort_writes >= 0 && u_mem.rd_q.size() >= abort_reads &&
                         u_mem.writes_outstanding() >= abort_writes) ||
                        (abort_bytes >= 0 && u_sb.bytes_written >= abort_bytes) ||
                        (abort_total >= 0 && u_sb.bytes_written >= abort_total) ||
                        (abort_reads < 0 && abort_bursts >= 0 && bursts() >= abort_bursts) ||
                        (abort_reads >= 0 && abort_writes < 0 && bursts() >= abort_bursts &&
                         u_mem.rd_q.size() >= abort_reads))) begin
      abort_armed = 0;
      do_abort();
    end
    if (reset_armed && ((reset_cycle >= 0 && cycle >= reset_cycle) ||
                        (reset_bytes >= 0 && u_sb.bytes_written >= reset_bytes) ||
                        (reset_bursts >= 0 && bursts() >= reset_bursts))) begin
      reset_armed = 0;
      do_reset(reset_hold);
    end
  endtask

  // ANCHORED EVENTS
  // The edge that completed the last APB transfer, numbered as the memory numbers its
  // handshakes. A transfer returns just after that edge, which has already counted it.
  function automatic longint access_edge();
    return u_apb.edges - 1;
  endfunction

  function automatic longint anchor_seen();
    if (anchor_kind == "last_b") return u_mem.b_count == anchor_b_count ? u_mem.last_b_cycle : -1;
    return u_mem.first_err_cycle;
  endfunction

  // The ABORT goes out so that its access phase comes at the anchor plus the offset. Called
  // just after a rising edge, a write has its setup phase at the next edge and its access
  // phase at the one after, unless PREADY is low.
  task automatic abort_on_anchor(longint offset);
    longint target;
    target = submit_edge + anchor_delta + offset;
    abort_edge = -1;
    if (anchor_delta < 0 || submit_edge < 0) begin
      fail("no anchor or no SUBMIT to place the ABORT from");
      return;
    end
    if (cycle > target - 2) begin
      fail($sformatf("ABORT for edge %0d is too late at edge %0d", target, cycle));
      return;
    end
    while (cycle < target - 2) tick();
    do_abort();
    abort_edge = access_edge();
    abort_offset = offset;
    if (abort_edge != target)
      fail($sformatf("ABORT access phase at edge %0d, intended %0d", abort_edge, target));
  endtask

  // A request raised within two cycles of the access phase was decided before the engine
  // could see the abort, so the no-new-burst check starts after that.
  localparam int ABORT_GRACE = 1;  // edges after the access phase, counted from the next one

  task automatic do_abort();
    $display("  abort at cycle %0d with %0d reads and %0d writes outstanding", cycle,
             u_mem.rd_q.size(), u_mem.writes_outstanding());
    u_sb.forbid_after = -1;
    reg_write(`ASG_REG_CMD, 32'h2, 4'hF, 1'b0);
    u_sb.forbid_after = u_sb.cycle + longint'(ABORT_GRACE);
  endtask

  // FILE HELPERS
  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return int'(c) - 48;
    if (c >= "a" && c <= "f") return int'(c) - 87;
    if (c >= "A" && c <= "F") return int'(c) - 55;
    return -1;
  endfunction

  // Lines of "addr hexbytes"; kind 0 preloads memory, 1 expected output, 2 allowed reads,
  // 3 expected read bursts ("id addr beats"). Expected output may also hold "undefined
  // addr bytes" runs of its plane, written once but not compared.
  function automatic int load_file(string name, int kind);
    int fd;
    int count = 0;
    int row = -1;
    int plane = 0;
    int plane_row = 0;
    bit unchecked = 0;
    string text;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s/%s", test_name, case_dir, name);
      return -1;
    end
    while ($fgets(text, fd) > 0) begin
      logic [31:0] addr;
      int bytes;
      string hex;
      if (text.len() < 2 || text[0] == "#") continue;
      if (text.substr(0, 5) == "plane ") begin
        string word;
        word = "";
        void'($sscanf(text, "plane %d %s", plane, word));
        unchecked = word == "partial";
        plane_row = 0;
        continue;
      end
      if (kind == 1 && text.substr(0, 9) == "undefined ") begin
        if ($sscanf(text, "undefined %h %h", addr, bytes) != 2) return -1;
        u_sb.expect_undefined(plane, addr, bytes);
        continue;
      end
      if (kind == 3) begin
        logic [3:0] id;
        if ($sscanf(text, "%h %h %h", id, addr, bytes) != 3) return -1;
        u_sb.expect_ar(id, addr, bytes);
        count++;
        continue;
      end
      if (kind == 2) begin
        if ($sscanf(text, "%h %h", addr, bytes) != 2) return -1;
        u_sb.allow_read(addr, bytes);
        count++;
        continue;
      end
      if ($sscanf(text, "%h %s", addr, hex) != 2) return -1;
      row++;
      if (kind == 1) begin
        u_sb.expect_line(plane * 65536 + row, addr);
        u_sb.expect_row(plane * 65536 + plane_row, addr, hex.len() / 2);
        plane_row++;
      end
      for (int i = 0; i + 1 < hex.len(); i += 2) begin
        int hi;
        int lo;
        hi = hex_nibble(hex[i]);
        lo = hex_nibble(hex[i+1]);
        if (hi < 0 || lo < 0) return -1;
        if (kind == 0) u_mem.load_byte(addr + 32'(i / 2), 8'(hi * 16 + lo));
        else
          u_sb.expect_byte(addr + 32'(i / 2), 8'(hi * 16 + lo), plane * 65536 + row, unchecked);
        count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  // FINISH
  task automatic finish_test();
    int total;
`ifdef ASG_TB_FLIP_SITES
    if (pass_flips_left() != 0) fail($sformatf("%0d pass flips never armed", pass_flips_left()));
`endif
    total = failures + u_sb.errors + u_mem.errors;
    if (total == 0) $display("PASS %s (%0d cycles)", test_name, cycle);
    else begin
      $display("FAIL %s: %0d check(s) failed", test_name, total);
      $error("test failed");
    end
    $finish;
  endtask

  // SCRIPT INTERPRETER
  task automatic run_script();
    int fd;
    string cmd;
    fd = $fopen({case_dir, "/script.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/script.txt"});
      finish_test();
    end
    while ($fgets(line_text, fd) > 0) begin
      logic [31:0] a0, a1, a2, a3;
      string s0;
      int n;
      line_number++;
      if (line_text.len() > 0 && line_text[line_text.len()-1] == "\n")
        line_text = line_text.substr(0, line_text.len() - 2);
      if (line_text.len() == 0 || line_text[0] == "#") continue;
      a0 = 0;
      a1 = 0;
      a2 = 0;
      a3 = 0;
      s0 = "";
      void'($sscanf(line_text, "%s", cmd));

      case (cmd)
        "load": begin
          void'($sscanf(line_text, "load %s", s0));
          if (load_file(s0, 0) < 0) fail({"bad memory file ", s0});
        end
        "expect": begin
          void'($sscanf(line_text, "expect %s", s0));
          u_sb.clear();
          if (load_file(s0, 1) < 0) fail({"bad expected-output file ", s0});
        end
        "reads": begin
          void'($sscanf(line_text, "reads %s", s0));
          if (load_file(s0, 2) < 0) fail({"bad read-region file ", s0});
        end
        "ar_order": begin
          void'($sscanf(line_text, "ar_order %s", s0));
          if (load_file(s0, 3) < 0) fail({"bad read-order file ", s0});
        end
        "check_ar_order": begin
          if (u_sb.ar_order_left() != 0)
            fail($sformatf("%0d expected read bursts never issued", u_sb.ar_order_left()));
        end
        "release_rd": begin
          // release_rd CYCLES: reads held without a cycle count are answered that much later
          void'($sscanf(line_text, "release_rd %h", a0));
          $display("  %0d held read bursts released", u_mem.release_held(int'(a0)));
        end
        "wait_bytes": begin
          // wait_bytes BYTES TIMEOUT: until that many output bytes are written
          void'($sscanf(line_text, "wait_bytes %h %h", a0, a1));
          n = 0;
          expect_activity = 1;
          u_mem.last_activity = u_mem.cycle;
          while (u_sb.bytes_written < int'(a0) && n < int'(a1)) begin
            tick();
            n++;
          end
          expect_activity = 0;
          if (u_sb.bytes_written < int'(a0))
            fail($sformatf("%0d of %0d output bytes written within %0d cycles", u_sb.bytes_written,
                           a0, a1));
        end
        "check_bytes": begin
          // check_bytes BYTES: output bytes written since the expected planes were loaded
          void'($sscanf(line_text, "check_bytes %h", a0));
          if (u_sb.bytes_written != int'(a0))
            fail($sformatf("%0d output bytes written, expected %0d", u_sb.bytes_written, a0));
        end
        "check_pass": begin
          // check_pass PASS: no write burst of a later stripe pass was taken
          void'($sscanf(line_text, "check_pass %h", a0));
          if (u_sb.max_pass > int'(a0))
            fail($sformatf("a write burst of pass %0d, expected none after pass %0d",
                           u_sb.max_pass, a0));
        end
        "hold_rd": begin
          // hold_rd LO HI CYCLES: reads touching the range are answered after the last B,
          // or with CYCLES 0 after release_rd
          void'($sscanf(line_text, "hold_rd %h %h %h", a0, a1, a2));
          u_mem.add_hold_range(a0, a1, int'(a2));
        end
        "check_late": begin
          if (u_mem.late_bursts == 0) fail("no read burst was held");
          else if (u_mem.last_late_r_cycle <= u_mem.last_b_cycle)
            fail($sformatf("the held read ended at cycle %0d, before the last B at %0d",
                           u_mem.last_late_r_cycle, u_mem.last_b_cycle));
          if (irq_reads != 0)
            fail($sformatf("interrupt with %0d read bursts outstanding", irq_reads));
          $display("  last B at cycle %0d, held read back at cycle %0d", u_mem.last_b_cycle,
                   u_mem.last_late_r_cycle);
        end
        "mark": response_mark = u_mem.responses;
        "clear_writes": u_sb.clear_writes();
        "latency": begin
          void'($sscanf(line_text, "latency %h %h", a0, a1));
          u_mem.set_latency(int'(a0), int'(a1));
        end
        "b_latency": begin
          void'($sscanf(line_text, "b_latency %h %h", a0, a1));
          u_mem.set_b_latency(int'(a0), int'(a1));
        end
        "ready_low": begin
          void'($sscanf(line_text, "ready_low %h", a0));
          u_mem.ready_low_pct = int'(a0);
        end
        "gap": begin
          void'($sscanf(line_text, "gap %h", a0));
          u_mem.gap_pct = int'(a0);
        end
        "reorder": begin
          void'($sscanf(line_text, "reorder %h", a0));
          u_mem.reorder = int'(a0);
        end
        "err_range": begin
          // err_range rd|wr|rw LO HI RESP
          void'($sscanf(line_text, "err_range %s %h %h %h", s0, a0, a1, a2));
          u_mem.add_err_range(a0, a1, a2[1:0], s0 != "wr", s0 != "rd");
        end
        "fault": begin
          void'($sscanf(line_text, "fault %h %h", a0, a1));
          u_mem.set_fault(int'(a0), int'(a1));
        end
        "fault_range": begin
          // fault_range KIND LO HI: the fault takes the first burst that touches the range
          void'($sscanf(line_text, "fault_range %h %h %h", a0, a1, a2));
          u_mem.set_fault_range(int'(a0), a1, a2);
        end
        "wait_pass": begin
          // wait_pass PASS TIMEOUT: until a write burst of that stripe pass is taken
          void'($sscanf(line_text, "wait_pass %h %h", a0, a1));
          n = 0;
          expect_activity = 1;
          u_mem.last_activity = u_mem.cycle;
          while (u_sb.last_pass < int'(a0) && n < int'(a1)) begin
            tick();
            n++;
          end
          expect_activity = 0;
          if (u_sb.last_pass < int'(a0))
            fail($sformatf("no write burst of pass %0d within %0d cycles", a0, a1));
        end
        "reset": begin
          void'($sscanf(line_text, "reset %h", a0));
          do_reset(a0 == 0 ? 4 : int'(a0));
        end
        "write", "write_err": begin
          n = $sscanf(line_text, "%s %h %h %h", s0, a0, a1, a2);
          reg_write(a0[11:0], a1, n >= 4 ? a2[3:0] : 4'hF, cmd == "write_err");
        end
        "read", "read_err": begin
          logic [31:0] value;
          n = $sscanf(line_text, "%s %h %h %h", s0, a0, a1, a2);
          if (n < 4) a2 = 32'hFFFF_FFFF;
          reg_read(a0[11:0], value, cmd == "read_err");
          if (cmd == "read_err") a1 = 0;
          if ((value & a2) !== (a1 & a2))
            fail($sformatf("read 0x%03x = 0x%08x, expected 0x%08x mask 0x%08x", a0[11:0], value,
                           a1, a2));
        end
        "read_le", "read_ge": begin
          logic [31:0] value;
          void'($sscanf(line_text, "%s %h %h", s0, a0, a1));
          reg_read(a0[11:0], value, 1'b0);
          if (cmd == "read_le" ? value > a1 : value < a1)
            fail($sformatf("read 0x%03x = 0x%08x, limit 0x%08x", a0[11:0], value, a1));
        end
        "check_counter": begin
          // check_counter ADDR bus|prot|since, since: protocol errors plus every
          // response after the mark
          logic [31:0] value;
          int expected;
          void'($sscanf(line_text, "check_counter %h %s", a0, s0));
          expected = s0 == "bus" ? u_mem.bus_err_sent : u_mem.prot_err_sent;
          if (s0 == "since") expected += u_mem.responses - response_mark;
          reg_read(a0[11:0], value, 1'b0);
          if (value != 32'(expected))
            fail($sformatf("counter 0x%03x = %0d, memory side saw %0d", a0[11:0], value,
                           expected));
        end
        "submit": begin
          u_sb.forbid_after = -1;
          job_cycle = cycle;
          reg_write(`ASG_REG_CMD, 32'h1, 4'hF, 1'b0);
          submit_edge = access_edge();
        end
        "anchor": begin
          // anchor last_b | err: take the last B of the job (which must come after its last
          // R beat) or its first error response as the anchor, counted from the SUBMIT
          void'($sscanf(line_text, "anchor %s", s0));
          anchor_kind = s0;
          anchor_b_count = u_mem.b_count;
          anchor_delta = -1;
          if (s0 == "last_b" && u_mem.b_count > 0) begin
            anchor_delta = u_mem.last_b_cycle - submit_edge;
            if (u_mem.last_r_cycle >= u_mem.last_b_cycle)
              fail($sformatf("last R beat at edge %0d, not before the last B at %0d",
                             u_mem.last_r_cycle, u_mem.last_b_cycle));
          end else if (s0 == "err" && u_mem.first_err_cycle >= 0)
            anchor_delta = u_mem.first_err_cycle - submit_edge;
          if (anchor_delta < 0) fail({"no response for anchor ", s0});
          else
            $display("  anchor %s at edge %0d, %0d cycles after the SUBMIT access phase", s0,
                     submit_edge + anchor_delta, anchor_delta);
        end
        "abort_anchor": begin
          // abort_anchor [-]OFFSET: ABORT access phase at that many edges after the anchor
          longint offset;
          void'($sscanf(line_text, "abort_anchor %s", s0));
          if (s0.len() > 1 && s0[0] == "-") offset = -longint'(s0.substr(1, s0.len() - 1).atohex());
          else offset = longint'(s0.atohex());
          abort_on_anchor(offset);
        end
        "check_anchor": begin
          // check_anchor: the anchor came where the first run had it, and the ABORT at its
          // offset from it
          longint seen;
          seen = anchor_seen();
          $display("  ABORT access phase at edge %0d, %s at edge %0d, offset %0d", abort_edge,
                   anchor_kind, seen, abort_edge - seen);
          if (seen != submit_edge + anchor_delta)
            fail($sformatf("%s at edge %0d, the first run had it at %0d", anchor_kind, seen,
                           submit_edge + anchor_delta));
          else if (abort_edge - seen != abort_offset)
            fail($sformatf("ABORT %0d edges from the %s, intended %0d", abort_edge - seen,
                           anchor_kind, abort_offset));
        end
        "fault_next": begin
          // fault_next KIND N: the fault takes the N-th burst of its channel from now
          void'($sscanf(line_text, "fault_next %h %h", a0, a1));
          n = (a0 == 5 || a0 == 6 || a0 == 8 || a0 == 10) ? u_mem.aw_count : u_mem.ar_count;
          u_mem.set_fault(int'(a0), n + int'(a1));
        end
        "stray": begin
          // stray r|b ID: a response on an ID with no burst outstanding
          void'($sscanf(line_text, "stray %s %h", s0, a0));
          u_mem.send_stray(s0 == "b", a0[3:0]);
        end
        "strays_taken": begin
          // strays_taken TIMEOUT [1]: every stray accepted within TIMEOUT cycles, with 1
          // all in one cycle
          void'($sscanf(line_text, "strays_taken %h %h", a0, a1));
          n = 0;
          while (u_mem.strays_pending() > 0 && n < int'(a0)) begin
            tick();
            n++;
          end
          if (u_mem.strays_pending() > 0)
            fail($sformatf("%0d stray responses not accepted within %0d cycles",
                           u_mem.strays_pending(), a0));
          foreach (u_mem.stray_cycles[i]) begin
            $display("  stray response accepted at edge %0d", u_mem.stray_cycles[i]);
            if (a1 != 0 && u_mem.stray_cycles[i] != u_mem.stray_cycles[0])
              fail("stray responses accepted in different cycles");
          end
        end
        "abort": do_abort();
        "abort_at": begin
          // abort_at CYCLES_AFTER_LAST_SUBMIT | abort_at b BURSTS | abort_at r READS BURSTS |
          // abort_at w BYTES (output bytes written) | abort_at t BYTES (output bytes written
          // since the expected planes were loaded) | abort_at o READS WRITES (outstanding)
          n = $sscanf(line_text, "abort_at %s %h", s0, a0);
          abort_armed = 1;
          abort_cycle = -1;
          abort_bursts = -1;
          abort_reads = -1;
          abort_writes = -1;
          abort_bytes = -1;
          abort_total = -1;
          if (s0 == "b") abort_bursts = bursts() + int'(a0);
          else if (s0 == "w") abort_bytes = u_sb.bytes_written + int'(a0);
          else if (s0 == "t") abort_total = int'(a0);
          else if (s0 == "o") begin
            void'($sscanf(line_text, "abort_at o %h %h", a0, a1));
            abort_reads = int'(a0);
            abort_writes = int'(a1);
          end
          else if (s0 == "r") begin
            // abort_at r READS BURSTS: that many reads outstanding, after that many bursts
            void'($sscanf(line_text, "abort_at r %h %h", a0, a1));
            abort_reads = int'(a0);
            abort_bursts = bursts() + int'(a1);
          end else begin
            void'($sscanf(line_text, "abort_at %h", a0));
            abort_cycle = job_cycle + longint'(a0);
          end
        end
        "reset_at": begin
          // reset_at b BURSTS HOLD | reset_at c CYCLES HOLD | reset_at w BYTES HOLD
          void'($sscanf(line_text, "reset_at %s %h %h", s0, a0, a1));
          reset_armed = 1;
          reset_fired = 0;
          reset_cycle = -1;
          reset_bursts = -1;
          reset_bytes = -1;
          reset_hold = a1 == 0 ? 4 : int'(a1);
          if (s0 == "b") reset_bursts = bursts() + int'(a0);
          else if (s0 == "w") reset_bytes = u_sb.bytes_written + int'(a0);
          else reset_cycle = cycle + longint'(a0);
        end
        "wait_reset": begin
          void'($sscanf(line_text, "wait_reset %h", a0));
          n = 0;
          while (!reset_fired && n < int'(a0)) begin
            tick();
            n++;
          end
          if (!reset_fired) fail("armed reset did not happen");
        end
        "stop_check": begin
          void'($sscanf(line_text, "stop_check %h", a0));
          stop_check = int'(a0);
          u_sb.forbid_after = -1;
        end
        "start_at": begin
          // start_at CYCLE: the next command starts at a fixed cycle, for activity windows
          void'($sscanf(line_text, "start_at %h", a0));
          if (cycle > longint'(a0))
            fail($sformatf("cycle %0d already passed (now %0d)", a0, cycle));
          while (cycle < longint'(a0)) tick();
        end
        "idle": begin
          // idle N: N cycles with PSEL low and random address, data, strobes and direction
          void'($sscanf(line_text, "idle %h", a0));
          apb_idle(int'(a0));
        end
        "poll_record": begin
          // poll_record EXPECTED MASK TIMEOUT GAP: COMPLETION read until VALID, GAP idle
          // cycles with random lines between reads
          void'($sscanf(line_text, "poll_record %h %h %h %h", a0, a1, a2, a3));
          poll_record(a0, a1, int'(a2), int'(a3), 1'b1);
        end
        "watch_job": begin
          // watch_job TIMEOUT GAP CLEAR_AT, see the task
          void'($sscanf(line_text, "watch_job %h %h %h", a0, a1, a2));
          watch_job(int'(a0), int'(a1), int'(a2));
        end
        "check_cycles_offset": begin
          // check_cycles_offset: over the watched jobs RUNNING is high exactly
          // RUNNING_EXTRA cycles longer than CNT_CYCLES counts; the samples of one job
          // bound the difference to a few values, so every job narrows it
          if (cycles_short_high < RUNNING_EXTRA || cycles_short_low > RUNNING_EXTRA)
            fail($sformatf("RUNNING is high %0d..%0d cycles longer than CNT_CYCLES counts, expected %0d",
                           cycles_short_low, cycles_short_high, RUNNING_EXTRA));
        end
        "check_cycles": begin
          // check_cycles: CNT_CYCLES still holds the value that watch_job accepted
          logic [31:0] value;
          reg_read(`ASG_REG_CNT_CYCLES, value, 1'b0);
          if (value != cycles_seen)
            fail($sformatf("CNT_CYCLES %0d, the watched job ended with %0d", value, cycles_seen));
        end
        "show": begin
          logic [31:0] value;
          void'($sscanf(line_text, "show %h", a0));
          reg_read(a0[11:0], value, 1'b0);
          $display("  register 0x%03x: %0d", a0[11:0], value);
        end
        "wait": begin
          void'($sscanf(line_text, "wait %h", a0));
          repeat (int'(a0)) tick();
        end
        "idle_limit": begin
          void'($sscanf(line_text, "idle_limit %h", a0));
          idle_limit = longint'(a0);
        end
        "wait_irq": begin
          void'($sscanf(line_text, "wait_irq %h", a0));
          n = 0;
          expect_activity = 1;
          u_mem.last_activity = u_mem.cycle;
          while (!irq && n < int'(a0)) begin
            tick();
            n++;
          end
          expect_activity = 0;
          irq_reads = u_mem.rd_q.size();
          if (!irq) fail($sformatf("no interrupt within %0d cycles", a0));
        end
        "wait_status": begin
          // wait_status MASK VALUE TIMEOUT, polls STATUS
          logic [31:0] value;
          void'($sscanf(line_text, "wait_status %h %h %h", a0, a1, a2));
          n = 0;
          expect_activity = 1;
          u_mem.last_activity = u_mem.cycle;
          forever begin
            reg_read(`ASG_REG_STATUS, value, 1'b0);
            if ((value & a0) == (a1 & a0) || n >= int'(a2)) break;
            repeat (16) tick();
            n += 18;
          end
          expect_activity = 0;
          if ((value & a0) != (a1 & a0))
            fail($sformatf("STATUS 0x%08x never matched 0x%08x mask 0x%08x", value, a1, a0));
        end
        "record": begin
          // record EXPECTED MASK TIMEOUT, polls COMPLETION until VALID
          void'($sscanf(line_text, "record %h %h %h", a0, a1, a2));
          poll_record(a0, a1, int'(a2), 16, 1'b0);
        end
        "check_output": begin
          int mismatches;
          mismatches = u_sb.check_output(8);
          if (mismatches > 0) begin
            u_sb.dump({case_dir, "/seen.txt"});
            fail($sformatf("%0d output bytes differ (written bytes in seen.txt)", mismatches));
          end
          else
            $display("  output: %0d bytes match, %0d more of undefined contents written once",
                     u_sb.bytes_written - u_sb.undefined_written(), u_sb.undefined_written());
        end
        "check_partial": begin
          // check_partial: bytes written to the planes of jobs cut short match the model
          n = u_sb.check_partial(8);
          if (n > 0) fail($sformatf("%0d bytes of partial planes differ from the model", n));
          else $display("  partial planes: %0d bytes written, all as the model",
                        u_sb.bytes_written);
        end
        "check_removed": begin
          // check_removed PLANE [bound MAX]: pixels of the plane pair written as disparity
          // 0xFFFF with VALID set, each one that the model removes, against CNT_SPECKLE;
          // with bound, count <= CNT_SPECKLE <= MAX for a job cut short
          logic [31:0] value;
          int seen;
          int unexpected;
          n = $sscanf(line_text, "check_removed %h %s %h", a0, s0, a1);
          seen = u_sb.removed_written(int'(a0), unexpected, 8);
          reg_read(CNT_SPECKLE_ADDR, value, 1'b0);
          $display("  removed pixels written: %0d, CNT_SPECKLE %0d", seen, value);
          if (unexpected > 0)
            fail($sformatf("%0d pixels written as removed that the model keeps", unexpected));
          if (n >= 3 && s0 == "bound") begin
            if (value < 32'(seen) || value > a1)
              fail($sformatf("CNT_SPECKLE %0d outside %0d..%0d", value, seen, a1));
          end else if (value != 32'(seen))
            fail($sformatf("CNT_SPECKLE %0d, %0d removed pixels written", value, seen));
        end
        "check_idle": begin
          if (u_mem.outstanding() != 0 || u_sb.outstanding_w() != 0)
            fail($sformatf("bursts still outstanding: memory %0d, W %0d", u_mem.outstanding(),
                           u_sb.outstanding_w()));
        end
        "perf": begin
          // perf PIXELS LIMIT_MILLI: cycles per pixel from CNT_CYCLES
          logic [31:0] value;
          void'($sscanf(line_text, "perf %h %h", a0, a1));
          reg_read(`ASG_REG_CNT_CYCLES, value, 1'b0);
          // a limit of 0 measures only
          $display("  perf: %0d cycles, %0d pixels, %0.3f cycles per pixel (limit %0.3f)",
                   value, a0, real'(value) / real'(a0), real'(a1) / 1000.0);
          if (a1 != 0 && longint'(value) * 1000 > longint'(a0) * longint'(a1))
            fail($sformatf("%0.3f cycles per pixel over the limit %0.3f",
                           real'(value) / real'(a0), real'(a1) / 1000.0));
        end
        "flip": begin
          // flip SITE ADDR WRITES BIT [BIT]: one or two stored bits of one RAM word
`ifdef ASG_TB_FLIP_SITES
          n = $sscanf(line_text, "flip %s %h %h %h %h", s0, a0, a1, a2, a3);
          tb_flip(s0, a0, a1, int'(a2), n >= 5 ? int'(a3) : -1);
`else
          fail("SECDED injection sites are not compiled in (ASG_TB_FLIP_SITES)");
`endif
        end
        "flip_pass": begin
          // flip_pass PASS SITE ADDR WRITES BIT [BIT]: armed at the start of that pass
`ifdef ASG_TB_FLIP_SITES
          logic [31:0] a4;
          n = $sscanf(line_text, "flip_pass %h %s %h %h %h %h", a4, s0, a0, a1, a2, a3);
          pass_flip(int'(a4), s0, a0, a1, int'(a2), n >= 6 ? int'(a3) : -1);
`else
          fail("SECDED injection sites are not compiled in (ASG_TB_FLIP_SITES)");
`endif
        end
        "end": break;
        default: fail({"unknown command ", cmd});
      endcase
    end
    $fclose(fd);
  endtask

`ifdef ASG_TB_FLIP_SITES
  `include "tb_flip_sites.svh"
`endif

  // The pipeline units take their reset from registers that hold no known
  // value before the first clock edge, so the checkers bound in the engine
  // start after that edge. They are turned off only after time 0, because
  // some checkers assert their parameters in initial blocks.
  initial begin
    #(HALF_PERIOD / 2);
    $assertoff(0, u_dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut);
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_script();
    line_text = "end of script";
    repeat (4) tick();
    finish_test();
  end

endmodule
