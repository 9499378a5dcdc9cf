// Directed unit testbench of asg_regs: registers, job flow, passes, abort, errors, counters.
`include "asg_defs.vh"

module tb_asg_regs #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter SPK_ROWS  = 20
);

  localparam CLASSES = 7;
  localparam WATCHDOG_CYCLES = 400000;
  localparam AUTO_DELAY = 20;

  // EXPECTED CONSTANTS
  localparam [31:0] BUILD_EXPECTED = {2'b00, 6'(LANES), 8'(MAX_DISP), 16'(MAX_WIDTH)};
  localparam [31:0] BUILD_SPK_EXPECTED = 32'(SPK_ROWS);
  localparam [31:0] REFUSE_INVALID = 32'h1;
  localparam [31:0] REFUSE_QUEUE_FULL = 32'h2;
  localparam [31:0] REFUSE_COMPL_FULL = 32'h4;
  localparam [31:0] REFUSE_ABORTING = 32'h8;
  localparam [31:0] REFUSE_HALTED = 32'h10;
  localparam [31:0] REFUSE_WIDTH = 32'h1 << 16;
  localparam [31:0] REFUSE_HEIGHT = 32'h1 << 17;
  localparam [31:0] REFUSE_DISP = 32'h1 << 18;
  localparam [31:0] REFUSE_PENALTY = 32'h1 << 19;
  localparam [31:0] REFUSE_WINDOW = 32'h1 << 20;
  localparam [31:0] REFUSE_ALIGN = 32'h1 << 21;
  localparam [31:0] REFUSE_STRIDE = 32'h1 << 22;
  localparam [31:0] REFUSE_STRIPE = 32'h1 << 23;
  localparam MIN_WIDTH = 64;
  localparam [3:0] DONE = 4'd1;
  localparam [3:0] ABORTED = 4'd2;
  localparam [3:0] BUS_ERROR = 4'd3;
  localparam [3:0] PROT_ERROR = 4'd4;

  reg            clk;
  reg            rst_n;
  reg     [11:0] paddr;
  reg            psel;
  reg            penable;
  reg            pwrite;
  reg     [31:0] pwdata;
  reg     [ 3:0] pstrb;
  wire    [31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           irq;
  wire           job_start;
  wire           job_active;
  wire           job_stop;
  wire           job_clear;
  wire           unit_clear;
  wire           halted;

  wire    [31:0] par_left_addr;
  wire    [31:0] par_right_addr;
  wire    [31:0] par_grid_addr;
  wire    [31:0] par_disp_addr;
  wire    [31:0] par_conf_addr;
  wire    [15:0] par_left_stride;
  wire    [15:0] par_right_stride;
  wire    [15:0] par_grid_stride;
  wire    [15:0] par_disp_stride;
  wire    [15:0] par_conf_stride;
  wire    [15:0] par_width;
  wire    [15:0] par_src_width;
  wire    [ 4:0] par_strip_last;
  wire    [10:0] par_core_first;
  wire    [15:0] par_core_width;
  wire    [15:0] par_height;
  wire    [ 7:0] par_ndisp;
  wire    [ 7:0] par_p1;
  wire    [ 7:0] par_p2;
  wire    [ 3:0] par_shift;
  wire    [ 2:0] par_window;
  wire    [11:0] par_thresh;
  wire    [ 7:0] par_ratio;
  wire           par_pix12;
  wire           par_rectify;
  wire    [ 7:0] par_spk_size;
  wire    [ 7:0] par_spk_diff;

  reg            wr_done_force;
  reg            wr_done_auto;
  reg            wr_done_hold;
  reg            rd_idle;
  reg            rd_empty;
  reg            wr_idle;
  reg            rd_resp;
  reg            wr_resp;
  reg            rd_bus_err;
  reg            rd_prot_err;
  reg            wr_bus_err;
  reg            wr_prot_err;
  reg            cache_miss_l;
  reg            cache_miss_r;
  reg            wr_removed;
  reg     [34:0] ecc_corr_inc;
  reg     [34:0] ecc_uncorr_inc;

  integer        errors;
  integer        auto_complete;
  integer        next_tag;

  // DUT
  asg_regs #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES),
      .SPK_ROWS (SPK_ROWS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_paddr     (paddr),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (3'b000),
      .s_apb_prdata    (prdata),
      .s_apb_pready    (pready),
      .s_apb_pslverr   (pslverr),
      .irq             (irq),
      .job_start       (job_start),
      .job_active      (job_active),
      .job_stop        (job_stop),
      .job_clear       (job_clear),
      .unit_clear      (unit_clear),
      .halted          (halted),
      .par_left_addr   (par_left_addr),
      .par_right_addr  (par_right_addr),
      .par_grid_addr   (par_grid_addr),
      .par_disp_addr   (par_disp_addr),
      .par_conf_addr   (par_conf_addr),
      .par_left_stride (par_left_stride),
      .par_right_stride(par_right_stride),
      .par_grid_stride (par_grid_stride),
      .par_disp_stride (par_disp_stride),
      .par_conf_stride (par_conf_stride),
      .par_width       (par_width),
      .par_src_width   (par_src_width),
      .par_strip_last  (par_strip_last),
      .par_core_first  (par_core_first),
      .par_core_width  (par_core_width),
      .par_height      (par_height),
      .par_ndisp       (par_ndisp),
      .par_p1          (par_p1),
      .par_p2          (par_p2),
      .par_shift       (par_shift),
      .par_window      (par_window),
      .par_thresh      (par_thresh),
      .par_ratio       (par_ratio),
      .par_pix12       (par_pix12),
      .par_rectify     (par_rectify),
      .par_spk_size    (par_spk_size),
      .par_spk_diff    (par_spk_diff),
      .wr_done         (wr_done_force | wr_done_auto | wr_done_hold),
      .wr_pass_done    (wr_done_force | wr_done_auto | wr_done_hold),
      .rd_idle         (rd_idle),
      .rd_empty        (rd_empty),
      .wr_idle         (wr_idle),
      .rd_resp         (rd_resp),
      .wr_resp         (wr_resp),
      .rd_bus_err      (rd_bus_err),
      .rd_prot_err     (rd_prot_err),
      .wr_bus_err      (wr_bus_err),
      .wr_prot_err     (wr_prot_err),
      .cache_miss_l    (cache_miss_l),
      .cache_miss_r    (cache_miss_r),
      .wr_removed     (wr_removed),
      .ecc_corr_inc    (ecc_corr_inc),
      .ecc_uncorr_inc  (ecc_uncorr_inc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

  // UNIT MODEL
  // In auto mode every job ends AUTO_DELAY cycles after job_start.
  // wr_done_hold is a done flag as asg_wr drives it: raised by a test, held
  // until job_clear. cycle counts the edges since time 0.
  integer countdown;
  integer cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (job_clear) wr_done_hold <= 1'b0;
  end

  integer job_starts;
  integer job_clears;
  integer active_cycles;
  integer last_job_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_auto <= 1'b0;
      countdown    <= 0;
      job_starts   <= 0;
      job_clears   <= 0;
      active_cycles <= 0;
      last_job_cycles <= 0;
    end else begin
      if (job_start) begin
        job_starts   <= job_starts + 1;
        countdown    <= AUTO_DELAY;
        wr_done_auto <= 1'b0;
      end else if (countdown > 0) begin
        countdown <= countdown - 1;
        if (countdown == 1 && auto_complete != 0) wr_done_auto <= 1'b1;
      end
      if (job_clear) begin
        wr_done_auto <= 1'b0;
        job_clears <= job_clears + 1;
        last_job_cycles <= active_cycles;
        active_cycles <= 0;
      end else if (job_active) begin
        active_cycles <= active_cycles + 1;
      end
    end
  end

  // APB HOST
  // Phase steps. apb_setup waits for no edge, because the reset tests
  // begin a transfer at a falling edge.
  task automatic apb_setup(input [11:0] addr, input write, input [31:0] data, input [3:0] strb);
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    pstrb   = strb;
    psel    = 1'b1;
    penable = 1'b0;
  endtask

  task automatic apb_access();
    @(posedge clk);
    #1;
    penable = 1'b1;
  endtask

  task automatic apb_end();
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_transfer(input [11:0] addr, input write, input [31:0] data, input [3:0] strb,
                              output [31:0] rdata, output err);
    @(posedge clk);
    #1;
    apb_setup(addr, write, data, write ? strb : 4'h0);
    apb_access();
    @(negedge clk);
    if (pready !== 1'b1) begin
      $error("pready low in the access phase at %03h", addr);
      errors++;
    end
    rdata = prdata;
    err   = pslverr;
    apb_end();
  endtask

  // Transfers issued back to back: each setup phase follows the previous
  // access phase directly. A request is {addr, write, data, strb} and a
  // result {pslverr, prdata}.
  reg [48:0] chain_requests[$];
  reg [32:0] chain_results[$];

  task automatic chain_add(input [11:0] addr, input write, input [31:0] data = 32'd0,
                           input [3:0] strb = 4'hF);
    chain_requests.push_back({addr, write, data, write ? strb : 4'h0});
  endtask

  task automatic chain_run();
    reg [48:0] request;
    chain_results.delete();
    while (chain_requests.size() > 0) begin
      request = chain_requests.pop_front();
      @(posedge clk);
      #1;
      apb_setup(request[48:37], request[36], request[35:4], request[3:0]);
      apb_access();
      @(negedge clk);
      check(pready === 1'b1, $sformatf("pready low in a chained access at %03h", paddr));
      chain_results.push_back({pslverr, prdata});
    end
    apb_end();
  endtask

  task automatic chain_expect(input [31:0] data, input err, input string what);
    reg [32:0] result;
    result = chain_results.pop_front();
    check(result === {err, data}, $sformatf(
          "%s: pslverr %b data %08h, expected %b %08h", what, result[32], result[31:0], err, data));
  endtask

  task automatic wr(input [11:0] addr, input [31:0] data, input [3:0] strb = 4'hF,
                    input expect_err = 1'b0);
    reg [31:0] unused;
    reg        err;
    apb_transfer(addr, 1'b1, data, strb, unused, err);
    if (err !== expect_err) begin
      $error("write %03h: pslverr %b, expected %b", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input [11:0] addr, output [31:0] data, input expect_err = 1'b0);
    reg err;
    apb_transfer(addr, 1'b0, 32'd0, 4'h0, data, err);
    if (err !== expect_err) begin
      $error("read %03h: pslverr %b, expected %b", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic expect_reg(input [11:0] addr, input [31:0] expected, input string what);
    reg [31:0] value;
    rd(addr, value);
    if (value !== expected) begin
      $error("%s: %03h reads %08h, expected %08h", what, addr, value, expected);
      errors++;
    end
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // Cycles from the next edge until halted rises, at most 5,000
  task automatic quiet_until_halt(output integer cycles);
    @(posedge clk);
    #1;
    cycles = 1;
    while (!halted && cycles < 5000) begin
      @(posedge clk);
      #1;
      cycles++;
    end
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // RESET
  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    wr_done_force = 1'b0;
    wr_done_hold = 1'b0;
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    rd_resp = 1'b0;
    wr_resp = 1'b0;
    rd_bus_err = 1'b0;
    rd_prot_err = 1'b0;
    wr_bus_err = 1'b0;
    wr_prot_err = 1'b0;
    cache_miss_l = 1'b0;
    cache_miss_r = 1'b0;
    wr_removed = 1'b0;
    rd_empty = 1'b1;
    ecc_corr_inc = 35'd0;
    ecc_uncorr_inc = 35'd0;
    auto_complete = 1;
    next_tag = 0;
    repeat (3) @(posedge clk);
    check(pready === 1'b0 && irq === 1'b0, "pready or irq high in reset");
    check(!job_active && !job_start && !job_clear, "job control active in reset");
  endtask

  // Releases reset so that the next edge is the first ordinary one; the
  // caller's first APB setup phase is sampled at that edge.
  task automatic release_reset();
    #1;
    rst_n = 1'b1;
  endtask

  // DESCRIPTOR HELPERS
  task automatic program_valid();
    wr(`ASG_REG_LEFT_ADDR, 32'h1000_0000);
    wr(`ASG_REG_RIGHT_ADDR, 32'h2000_0000);
    wr(`ASG_REG_GRID_ADDR, 32'h3000_0000);
    wr(`ASG_REG_DISP_ADDR, 32'h4000_0000);
    wr(`ASG_REG_CONF_ADDR, 32'h5000_0000);
    wr(`ASG_REG_LEFT_STRIDE, 32'd64);
    wr(`ASG_REG_RIGHT_STRIDE, 32'd64);
    wr(`ASG_REG_GRID_STRIDE, 32'd40);
    wr(`ASG_REG_DISP_STRIDE, 32'd128);
    wr(`ASG_REG_CONF_STRIDE, 32'd64);
    wr(`ASG_REG_SIZE, {16'd8, 16'd64});
    wr(`ASG_REG_DISPARITY, 32'd32);
    wr(`ASG_REG_PENALTY, {12'd0, 4'd2, 8'd100, 8'd10});
    wr(`ASG_REG_MATCH, {8'd15, 4'd0, 12'd4, 5'd0, 3'd3});
    wr(`ASG_REG_MODE, 32'd0);
  endtask

  // Submit and check the outcome; a refusal must set exactly the given bits
  task automatic submit(input bit expect_accept, input [31:0] expect_refuse = 32'd0,
                        input string what = "submit");
    reg [31:0] value;
    wr(`ASG_REG_CMD, 32'h1);
    rd(`ASG_REG_SUBMIT_TAG, value);
    if (expect_accept) begin
      check(value === {23'd0, 1'b1, 8'(next_tag)}, $sformatf(
            "%s: SUBMIT_TAG %08h, expected accepted tag %0d", what, value, next_tag));
      next_tag = (next_tag + 1) % 256;
      expect_reg(`ASG_REG_REFUSE, 32'd0, what);
    end else begin
      check(value[8] === 1'b0, $sformatf("%s: SUBMIT_TAG[8] set on a refusal", what));
      expect_reg(`ASG_REG_REFUSE, expect_refuse, what);
      wr(`ASG_REG_REFUSE, 32'hFFFF_FFFF);
      expect_reg(`ASG_REG_REFUSE, 32'd0, {what, " cleared"});
    end
  endtask

  // EXPECTED RECORDS
  reg [12:0] expected_records[$];

  task automatic expect_record(input integer tag, input [3:0] status, input bit memerr = 1'b0);
    expected_records.push_back({memerr, status, 8'(tag)});
  endtask

  task automatic read_records(input string what);
    reg [31:0] value;
    reg [12:0] expected;
    integer    count;
    count = expected_records.size();
    expect_reg(`ASG_REG_STATUS + 12'h0,
               32'd0 | (count << 8) | (u_dut.running ? 1 : 0) |
               (u_dut.aborting ? 2 : 0) | (halted ? 4 : 0) | (32'(u_dut.queue_count) << 4),
               {what, " status before reading"});
    while (expected_records.size() > 0) begin
      expected = expected_records.pop_front();
      rd(`ASG_REG_COMPLETION, value);
      check(value === {1'b1, 18'd0, expected}, $sformatf(
            "%s: record %08h, expected %08h", what, value, {1'b1, 18'd0, expected}));
    end
    expect_reg(`ASG_REG_COMPLETION, 32'd0, {what, " empty FIFO"});
  endtask

  task automatic wait_engine_idle(input string what);
    integer cycles;
    cycles = 0;
    while ((u_dut.running || !u_dut.queue_empty || u_dut.aborting) && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    #1;
    check(cycles < 20000, {what, ": engine did not become idle"});
  endtask

  task automatic wait_state_drain();
    while (!job_stop) @(posedge clk);
    #1;
  endtask

  // Pulse a unit report for one cycle
  task automatic pulse(ref reg signal);
    @(posedge clk);
    #1;
    signal = 1'b1;
    @(posedge clk);
    #1;
    signal = 1'b0;
  endtask

  // TESTS
  task automatic test_first_cycle();
    reg [31:0] value;
    // Read in the first cycle after reset
    apply_reset();
    @(negedge clk);
    rst_n = 1'b1;
    apb_setup(`ASG_REG_ID, 1'b0, 32'd0, 4'h0);
    apb_access();
    @(negedge clk);
    check(pready === 1'b1 && prdata === `ASG_ID_VALUE && pslverr === 1'b0, $sformatf(
          "first-cycle read of ID: pready %b data %08h", pready, prdata));
    apb_end();

    // SUBMIT in the first cycle after reset, refused for the reset descriptor
    apply_reset();
    @(negedge clk);
    rst_n = 1'b1;
    apb_setup(`ASG_REG_CMD, 1'b1, 32'h1, 4'hF);
    apb_access();
    @(negedge clk);
    check(pready === 1'b1 && pslverr === 1'b0, "first-cycle SUBMIT not completed");
    apb_end();
    expect_reg(`ASG_REG_REFUSE,
               REFUSE_INVALID | REFUSE_WIDTH | REFUSE_HEIGHT | REFUSE_DISP | REFUSE_WINDOW,
               "first-cycle SUBMIT");
    expect_reg(`ASG_REG_SUBMIT_TAG, 32'd0, "first-cycle SUBMIT tag");

    // A valid SUBMIT right after reset is accepted with tag 0
    apply_reset();
    release_reset();
    program_valid();
    submit(1'b1, 0, "first job after reset");
    expect_record(0, DONE);
    wait_engine_idle("first job");
    read_records("first job");
  endtask

  // A transfer whose setup phase falls in reset waits for pready and ends
  // with pslverr, without effect
  task automatic test_reset_transfer();
    apply_reset();
    @(negedge clk);
    apb_setup(`ASG_REG_LEFT_ADDR, 1'b1, 32'hDEAD_BEEF, 4'hF);
    apb_access();
    rst_n = 1'b1;
    @(negedge clk);
    check(pready === 1'b0 && pslverr === 1'b0, "transfer begun in reset: no wait state");
    @(posedge clk);
    @(negedge clk);
    check(pready === 1'b1 && pslverr === 1'b1 && prdata === 32'd0, $sformatf(
          "transfer begun in reset: pready %b pslverr %b", pready, pslverr));
    apb_end();
    @(negedge clk);
    check(pslverr === 1'b0, "pslverr left high after the transfer begun in reset");
    expect_reg(`ASG_REG_LEFT_ADDR, 32'd0, "write begun in reset");
  endtask

  // Setup phases that follow an access phase directly
  task automatic test_back_to_back();
    apply_reset();
    release_reset();

    // Writes, strobes and errors next to each other
    chain_add(`ASG_REG_LEFT_ADDR, 1'b1, 32'h1234_5678);
    chain_add(`ASG_REG_LEFT_ADDR, 1'b0);
    chain_add(`ASG_REG_RIGHT_ADDR, 1'b1, 32'hAAAA_AA11, 4'h1);
    chain_add(`ASG_REG_RIGHT_ADDR, 1'b1, 32'hBBBB_22BB, 4'h2);
    chain_add(`ASG_REG_RIGHT_ADDR, 1'b1, 32'h3300_0000, 4'h8);
    chain_add(`ASG_REG_RIGHT_ADDR, 1'b0);
    chain_add(12'h0FC, 1'b0);
    chain_add(`ASG_REG_ID, 1'b1, 32'h0);
    chain_add(`ASG_REG_ID, 1'b0);
    chain_add(12'h042, 1'b1, 32'hFFFF_FFFF);
    chain_add(`ASG_REG_PENALTY, 1'b1, 32'h000F_7F7F);
    chain_add(`ASG_REG_SIZE, 1'b1, 32'h0008_0040, 4'h3);
    chain_add(`ASG_REG_PENALTY, 1'b0);
    chain_add(`ASG_REG_SIZE, 1'b0);
    chain_add(`ASG_REG_LEFT_ADDR, 1'b0);
    chain_run();
    chain_expect(32'd0, 1'b0, "chained write");
    chain_expect(32'h1234_5678, 1'b0, "read after a write");
    chain_expect(32'd0, 1'b0, "chained strobed write 0");
    chain_expect(32'd0, 1'b0, "chained strobed write 1");
    chain_expect(32'd0, 1'b0, "chained strobed write 3");
    chain_expect(32'h3300_2211, 1'b0, "chained strobed writes merged");
    chain_expect(32'd0, 1'b1, "chained unmapped read");
    chain_expect(32'd0, 1'b1, "chained read-only write");
    chain_expect(`ASG_ID_VALUE, 1'b0, "read after an error");
    chain_expect(32'd0, 1'b1, "chained unaligned write");
    chain_expect(32'd0, 1'b0, "write after an error");
    chain_expect(32'd0, 1'b0, "chained SIZE write");
    chain_expect(32'h000F_7F7F, 1'b0, "PENALTY after chained writes");
    chain_expect(32'h0000_0040, 1'b0, "SIZE after a chained strobed write");
    chain_expect(32'h1234_5678, 1'b0, "LEFT_ADDR kept by errors");

    // SUBMIT, SUBMIT_TAG, COMPLETION and IRQ_STATUS
    program_valid();
    chain_add(`ASG_REG_CMD, 1'b1, 32'h1);
    chain_add(`ASG_REG_CMD, 1'b1, 32'h1);
    chain_add(`ASG_REG_SUBMIT_TAG, 1'b0);
    chain_add(`ASG_REG_REFUSE, 1'b0);
    chain_run();
    chain_expect(32'd0, 1'b0, "chained SUBMIT 0");
    chain_expect(32'd0, 1'b0, "chained SUBMIT 1");
    chain_expect({23'd0, 1'b1, 8'd1}, 1'b0, "SUBMIT_TAG after chained SUBMITs");
    chain_expect(32'd0, 1'b0, "REFUSE after chained SUBMITs");
    next_tag = 2;
    wait_engine_idle("chained SUBMITs");

    chain_add(`ASG_REG_COMPLETION, 1'b0);
    chain_add(`ASG_REG_COMPLETION, 1'b0);
    chain_add(`ASG_REG_COMPLETION, 1'b0);
    chain_add(`ASG_REG_STATUS, 1'b0);
    chain_add(`ASG_REG_IRQ_STATUS, 1'b0);
    chain_add(`ASG_REG_IRQ_STATUS, 1'b1, 32'h1);
    chain_add(`ASG_REG_IRQ_STATUS, 1'b0);
    chain_run();
    chain_expect({1'b1, 18'd0, 1'b0, DONE, 8'd0}, 1'b0, "first chained COMPLETION read");
    chain_expect({1'b1, 18'd0, 1'b0, DONE, 8'd1}, 1'b0, "second chained COMPLETION read");
    chain_expect(32'd0, 1'b0, "chained COMPLETION read of the empty FIFO");
    chain_expect(32'd0, 1'b0, "STATUS after chained COMPLETION reads");
    chain_expect(32'h1, 1'b0, "IRQ_STATUS after the jobs");
    chain_expect(32'd0, 1'b0, "chained IRQ_STATUS clear");
    chain_expect(32'd0, 1'b0, "IRQ_STATUS after a chained clear");
  endtask

  task automatic test_reset_values();
    reg [31:0] value;
    reg [11:0] unmapped[0:15];
    integer k;
    unmapped = '{
        12'h00E,
        12'h02C,
        12'h030,
        12'h03C,
        12'h084,
        12'h0FC,
        12'h11C,
        12'h13C,
        12'h15C,
        12'h160,
        12'h17C,
        12'h200,
        12'hFFC,
        12'h041,
        12'h102,
        12'h123
    };
    apply_reset();
    release_reset();
    expect_reg(`ASG_REG_ID, `ASG_ID_VALUE, "ID");
    expect_reg(`ASG_REG_VERSION, `ASG_VERSION_VALUE, "VERSION");
    expect_reg(`ASG_REG_BUILD, BUILD_EXPECTED, "BUILD");
    expect_reg(`ASG_REG_BUILD_SPK, BUILD_SPK_EXPECTED, "BUILD_SPK");
    expect_reg(`ASG_REG_CMD, 32'd0, "CMD reads 0");
    for (int a = 12'h014; a <= 12'h028; a += 4) expect_reg(a[11:0], 32'd0, "status reset");
    for (int a = 12'h040; a <= 12'h080; a += 4) expect_reg(a[11:0], 32'd0, "descriptor reset");
    for (int a = 12'h100; a <= 12'h118; a += 4) expect_reg(a[11:0], 32'd0, "counter reset");
    for (k = 0; k < CLASSES; k++) begin
      expect_reg(12'h120 + 12'(4 * k), 32'd0, "ECC_CORR reset");
      expect_reg(12'h140 + 12'(4 * k), 32'd0, "ECC_UNCORR reset");
    end

    // Unmapped addresses: error, read 0, writes ignored
    for (int i = 0; i < 16; i++) begin
      reg [11:0] bad;
      bad = unmapped[i];
      rd(bad, value, 1'b1);
      check(value === 32'd0, $sformatf("unmapped read %03h returned %08h", bad, value));
      wr(bad, 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
  endtask

  task automatic test_access_types();
    reg [31:0] value;
    apply_reset();
    release_reset();

    // Read-only registers refuse writes and keep their value
    wr(`ASG_REG_ID, 32'h0, 4'hF, 1'b1);
    wr(`ASG_REG_VERSION, 32'h0, 4'hF, 1'b1);
    wr(`ASG_REG_BUILD, 32'h0, 4'hF, 1'b1);
    wr(`ASG_REG_BUILD_SPK, 32'h0, 4'hF, 1'b1);
    wr(`ASG_REG_SUBMIT_TAG, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr(`ASG_REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr(`ASG_REG_COMPLETION, 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int a = 12'h100; a <= 12'h118; a += 4) wr(a[11:0], 32'hFFFF_FFFF, 4'hF, 1'b1);
    for (int k = 0; k < CLASSES; k++) begin
      wr(12'h120 + 12'(4 * k), 32'hFFFF_FFFF, 4'hF, 1'b1);
      wr(12'h140 + 12'(4 * k), 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    expect_reg(`ASG_REG_ID, `ASG_ID_VALUE, "ID after write");
    expect_reg(`ASG_REG_BUILD, BUILD_EXPECTED, "BUILD after write");
    expect_reg(`ASG_REG_BUILD_SPK, BUILD_SPK_EXPECTED, "BUILD_SPK after write");
    for (int a = 12'h100; a <= 12'h118; a += 4) expect_reg(a[11:0], 32'd0, "counter after write");
    for (int k = 0; k < CLASSES; k++) begin
      expect_reg(12'h120 + 12'(4 * k), 32'd0, "ECC_CORR after write");
      expect_reg(12'h140 + 12'(4 * k), 32'd0, "ECC_UNCORR after write");
    end
    expect_reg(`ASG_REG_SUBMIT_TAG, 32'd0, "SUBMIT_TAG after write");
    expect_reg(`ASG_REG_STATUS, 32'd0, "STATUS after write");

    // Read-write registers keep only their fields
    wr(`ASG_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_IRQ_ENABLE, 32'h0000_001F, "IRQ_ENABLE fields");
    wr(`ASG_REG_IRQ_ENABLE, 32'h0);
    for (int a = 12'h040; a <= 12'h050; a += 4) begin
      wr(a[11:0], 32'hFFFF_FFFF);
      expect_reg(a[11:0], 32'hFFFF_FFFF, "address fields");
    end
    for (int a = 12'h054; a <= 12'h064; a += 4) begin
      wr(a[11:0], 32'hFFFF_FFFF);
      expect_reg(a[11:0], 32'h0000_FFFF, "stride fields");
    end
    wr(`ASG_REG_SIZE, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_SIZE, 32'hFFFF_FFFF, "SIZE fields");
    wr(`ASG_REG_DISPARITY, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_DISPARITY, 32'h0000_00FF, "DISPARITY fields");
    wr(`ASG_REG_PENALTY, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_PENALTY, 32'h000F_FFFF, "PENALTY fields");
    wr(`ASG_REG_MATCH, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_MATCH, 32'hFF0F_FF07, "MATCH fields");
    wr(`ASG_REG_MODE, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_MODE, 32'h0000_0003, "MODE fields");
    wr(`ASG_REG_SPECKLE, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_SPECKLE, 32'h0000_FFFF, "SPECKLE fields");
    wr(`ASG_REG_STRIPE, 32'hFFFF_FFFF);
    expect_reg(`ASG_REG_STRIPE, 32'h0000_FFFF, "STRIPE fields");
    wr(`ASG_REG_STRIPE, 32'hAABB_CCDD, 4'b0010);
    expect_reg(`ASG_REG_STRIPE, 32'h0000_CCFF, "STRIPE MARGIN only");
    wr(`ASG_REG_STRIPE, 32'h0000_0000);

    // Byte strobes
    wr(`ASG_REG_LEFT_ADDR, 32'h0000_0000);
    wr(`ASG_REG_LEFT_ADDR, 32'hAABB_CCDD, 4'b0101);
    expect_reg(`ASG_REG_LEFT_ADDR, 32'h00BB_00DD, "pstrb 0101");
    wr(`ASG_REG_LEFT_ADDR, 32'h1122_3344, 4'b1000);
    expect_reg(`ASG_REG_LEFT_ADDR, 32'h11BB_00DD, "pstrb 1000");
    wr(`ASG_REG_LEFT_ADDR, 32'h5566_7788, 4'b0000);
    expect_reg(`ASG_REG_LEFT_ADDR, 32'h11BB_00DD, "pstrb 0000");
    wr(`ASG_REG_MATCH, 32'h0000_0000);
    wr(`ASG_REG_MATCH, 32'hFFFF_FFFF, 4'b0100);
    expect_reg(`ASG_REG_MATCH, 32'h000F_0000, "MATCH threshold upper byte");
    wr(`ASG_REG_SIZE, 32'h0000_0000);
    wr(`ASG_REG_SIZE, 32'h1234_5678, 4'b0011);
    expect_reg(`ASG_REG_SIZE, 32'h0000_5678, "SIZE width only");
    wr(`ASG_REG_SPECKLE, 32'h0000_0000);
    wr(`ASG_REG_SPECKLE, 32'hAABB_CCDD, 4'b0010);
    expect_reg(`ASG_REG_SPECKLE, 32'h0000_CC00, "SPECKLE SPK_DIFF only");
    wr(`ASG_REG_SPECKLE, 32'h1122_3344, 4'b1101);
    expect_reg(`ASG_REG_SPECKLE, 32'h0000_CC44, "SPECKLE SPK_SIZE only");

    // CMD without the SUBMIT byte does nothing
    program_valid();
    wr(`ASG_REG_CMD, 32'h1, 4'b1110);
    expect_reg(`ASG_REG_SUBMIT_TAG, 32'd0, "CMD without byte 0");
    expect_reg(`ASG_REG_STATUS, 32'd0, "CMD without byte 0 status");

    // Write-one-to-clear honours the strobes
    wr(`ASG_REG_SIZE, 32'd0);
    submit(1'b0, REFUSE_INVALID | REFUSE_WIDTH | REFUSE_HEIGHT, "W1C setup");
    wr(`ASG_REG_CMD, 32'h1);
    wr(`ASG_REG_REFUSE, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(`ASG_REG_REFUSE, REFUSE_WIDTH | REFUSE_HEIGHT, "REFUSE W1C byte 0");
    wr(`ASG_REG_REFUSE, 32'h0001_0000, 4'b1011);
    expect_reg(`ASG_REG_REFUSE, REFUSE_WIDTH | REFUSE_HEIGHT, "REFUSE W1C without byte 2");
    wr(`ASG_REG_REFUSE, 32'h0001_0000, 4'b0100);
    expect_reg(`ASG_REG_REFUSE, REFUSE_HEIGHT, "REFUSE W1C width bit");
    wr(`ASG_REG_REFUSE, 32'hFFFF_FFFF);
  endtask

  // Each descriptor rule on its own, then restored
  task automatic refuse_case(input [11:0] addr, input [31:0] bad_value, input [31:0] good_value,
                             input [31:0] bits, input string what);
    wr(addr, bad_value);
    submit(1'b0, REFUSE_INVALID | bits, what);
    wr(addr, good_value);
  endtask

  task automatic accept_case(input [11:0] addr, input [31:0] value, input [31:0] good_value,
                             input string what);
    wr(addr, value);
    submit(1'b1, 0, what);
    expect_record(next_tag - 1, DONE);
    wr(addr, good_value);
    wait_engine_idle(what);
    read_records(what);
  endtask

  task automatic test_refusals();
    localparam [31:0] SIZE_OK = {16'd8, 16'd64};
    localparam [31:0] PEN_OK = {12'd0, 4'd2, 8'd100, 8'd10};
    localparam [31:0] MATCH_OK = {8'd15, 4'd0, 12'd4, 5'd0, 3'd3};
    apply_reset();
    release_reset();
    program_valid();

    refuse_case(`ASG_REG_SIZE, {16'd8, 16'd63}, SIZE_OK, REFUSE_WIDTH, "width 63");
    refuse_case(`ASG_REG_SIZE, {16'd8, 16'(MAX_WIDTH + 1)}, SIZE_OK, REFUSE_STRIPE | REFUSE_STRIDE,
                "width over maximum, STRIPE 0");
    refuse_case(`ASG_REG_SIZE, {16'd8, 16'd2049}, SIZE_OK,
                REFUSE_WIDTH | REFUSE_STRIPE | REFUSE_STRIDE, "width 2049");
    refuse_case(`ASG_REG_SIZE, {16'd7, 16'd64}, SIZE_OK, REFUSE_HEIGHT, "height 7");
    refuse_case(`ASG_REG_SIZE, {16'd2034, 16'd64}, SIZE_OK, REFUSE_HEIGHT, "height 2034");
    refuse_case(`ASG_REG_DISPARITY, 32'd16, 32'd32, REFUSE_DISP, "D 16");
    refuse_case(`ASG_REG_DISPARITY, 32'd40, 32'd32, REFUSE_DISP, "D 40");
    refuse_case(`ASG_REG_DISPARITY, 32'(MAX_DISP + LANES), 32'd32, REFUSE_DISP, "D over maximum");
    refuse_case(`ASG_REG_DISPARITY, 32'd0, 32'd32, REFUSE_DISP, "D 0");
    refuse_case(`ASG_REG_PENALTY, {12'd0, 4'd2, 8'd100, 8'd128}, PEN_OK, REFUSE_PENALTY, "P1 128");
    refuse_case(`ASG_REG_PENALTY, {12'd0, 4'd2, 8'd128, 8'd10}, PEN_OK, REFUSE_PENALTY, "P2 128");
    for (int w = 0; w < 8; w++) begin
      if (w != 1 && w != 3 && w != 5) begin
        refuse_case(`ASG_REG_MATCH, {8'd15, 4'd0, 12'd4, 5'd0, 3'(w)}, MATCH_OK, REFUSE_WINDOW,
                    $sformatf("window %0d", w));
      end
    end
    refuse_case(`ASG_REG_DISP_ADDR, 32'h4000_0001, 32'h4000_0000, REFUSE_ALIGN, "odd DISP_ADDR");
    refuse_case(`ASG_REG_DISP_STRIDE, 32'd127, 32'd128, REFUSE_STRIDE, "DISP_STRIDE below 2W");
    refuse_case(`ASG_REG_DISP_STRIDE, 32'd129, 32'd128, REFUSE_STRIDE, "odd DISP_STRIDE");
    refuse_case(`ASG_REG_CONF_STRIDE, 32'd63, 32'd64, REFUSE_STRIDE, "CONF_STRIDE below W");
    refuse_case(`ASG_REG_LEFT_STRIDE, 32'd63, 32'd64, REFUSE_STRIDE, "LEFT_STRIDE below W");
    refuse_case(`ASG_REG_RIGHT_STRIDE, 32'd63, 32'd64, REFUSE_STRIDE, "RIGHT_STRIDE below W");

    // Several rules at once set every applicable bit
    wr(`ASG_REG_PENALTY, {12'd0, 4'd2, 8'd200, 8'd10});
    wr(`ASG_REG_DISP_ADDR, 32'h4000_0003);
    refuse_case(`ASG_REG_DISPARITY, 32'd33, 32'd32, REFUSE_DISP | REFUSE_PENALTY | REFUSE_ALIGN,
                "three rules");
    wr(`ASG_REG_PENALTY, PEN_OK);
    wr(`ASG_REG_DISP_ADDR, 32'h4000_0000);

    // Boundaries that pass
    wr(`ASG_REG_LEFT_STRIDE, 32'(MAX_WIDTH));
    wr(`ASG_REG_RIGHT_STRIDE, 32'(MAX_WIDTH));
    wr(`ASG_REG_CONF_STRIDE, 32'(MAX_WIDTH));
    wr(`ASG_REG_DISP_STRIDE, 32'(2 * MAX_WIDTH));
    accept_case(`ASG_REG_SIZE, {16'd2033, 16'(MAX_WIDTH)}, SIZE_OK, "W max, H 2033");
    wr(`ASG_REG_LEFT_STRIDE, 32'd64);
    wr(`ASG_REG_RIGHT_STRIDE, 32'd64);
    wr(`ASG_REG_CONF_STRIDE, 32'd64);
    wr(`ASG_REG_DISP_STRIDE, 32'd128);
    accept_case(`ASG_REG_DISPARITY, 32'(MAX_DISP), 32'd32, "D max");
    accept_case(`ASG_REG_PENALTY, {12'd0, 4'd15, 8'd127, 8'd127}, PEN_OK, "P1 P2 127");
    accept_case(`ASG_REG_MATCH, {8'd255, 4'd0, 12'hFFF, 5'd0, 3'd5}, MATCH_OK, "window 5");
    accept_case(`ASG_REG_MATCH, {8'd0, 4'd0, 12'h0, 5'd0, 3'd1}, MATCH_OK, "window 1");
    accept_case(`ASG_REG_LEFT_ADDR, 32'h1000_0001, 32'h1000_0000, "odd LEFT_ADDR, 8-bit");
    accept_case(`ASG_REG_GRID_ADDR, 32'h3000_0004, 32'h3000_0000, "grid unchecked without rectify");
    accept_case(`ASG_REG_GRID_STRIDE, 32'd0, 32'd40, "grid stride unchecked without rectify");
    accept_case(`ASG_REG_LEFT_STRIDE, 32'd65, 32'd64, "odd stride, 8-bit");

    // 12-bit pixels
    wr(`ASG_REG_MODE, 32'h1);
    wr(`ASG_REG_LEFT_STRIDE, 32'd128);
    wr(`ASG_REG_RIGHT_STRIDE, 32'd128);
    accept_case(`ASG_REG_CONF_STRIDE, 32'd64, 32'd64, "12-bit");
    refuse_case(`ASG_REG_LEFT_ADDR, 32'h1000_0001, 32'h1000_0000, REFUSE_ALIGN, "12-bit odd LEFT");
    refuse_case(`ASG_REG_RIGHT_ADDR, 32'h2000_0001, 32'h2000_0000, REFUSE_ALIGN,
                "12-bit odd RIGHT");
    refuse_case(`ASG_REG_LEFT_STRIDE, 32'd127, 32'd128, REFUSE_STRIDE, "12-bit LEFT below 2W");
    refuse_case(`ASG_REG_RIGHT_STRIDE, 32'd129, 32'd128, REFUSE_STRIDE, "12-bit odd RIGHT");
    refuse_case(`ASG_REG_LEFT_STRIDE, 32'd64, 32'd128, REFUSE_STRIDE, "12-bit LEFT = W");
    wr(`ASG_REG_MODE, 32'h0);
    wr(`ASG_REG_LEFT_STRIDE, 32'd64);
    wr(`ASG_REG_RIGHT_STRIDE, 32'd64);

    // Rectify: W = 64 gives NX = 5, so the grid row is 40 bytes
    wr(`ASG_REG_MODE, 32'h2);
    accept_case(`ASG_REG_GRID_STRIDE, 32'd40, 32'd40, "rectify");
    refuse_case(`ASG_REG_GRID_ADDR, 32'h3000_0004, 32'h3000_0000, REFUSE_ALIGN, "grid addr 4");
    refuse_case(`ASG_REG_GRID_STRIDE, 32'd32, 32'd40, REFUSE_STRIDE, "grid stride 8 (NX-1)");
    refuse_case(`ASG_REG_GRID_STRIDE, 32'd44, 32'd40, REFUSE_STRIDE, "grid stride not 8k");
    wr(`ASG_REG_LEFT_STRIDE, 32'd128);
    wr(`ASG_REG_RIGHT_STRIDE, 32'd128);
    wr(`ASG_REG_CONF_STRIDE, 32'd128);
    wr(`ASG_REG_DISP_STRIDE, 32'd256);
    wr(`ASG_REG_SIZE, {16'd8, 16'd65});
    accept_case(`ASG_REG_GRID_STRIDE, 32'd40, 32'd40, "rectify W 65, NX 5");
    wr(`ASG_REG_SIZE, {16'd8, 16'd66});
    refuse_case(`ASG_REG_GRID_STRIDE, 32'd40, 32'd40, REFUSE_STRIDE, "rectify W 66, NX 6");
    accept_case(`ASG_REG_GRID_STRIDE, 32'd48, 32'd40, "rectify W 66, stride 48");
    wr(`ASG_REG_SIZE, SIZE_OK);
    wr(`ASG_REG_MODE, 32'h0);
    program_valid();

    read_records("refusals");
    wr(`ASG_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // The active set copies the descriptor at acceptance, not at the start
  task automatic test_queue_and_active_set();
    reg [31:0] value;
    reg [ 7:0] spk_size[0:4];
    reg [ 7:0] spk_diff[0:4];
    spk_size = '{8'd0, 8'd255, 8'd1, 8'd128, 8'd17};
    spk_diff = '{8'd255, 8'd0, 8'd77, 8'd1, 8'd200};
    apply_reset();
    release_reset();
    auto_complete = 0;
    program_valid();
    for (int j = 0; j < 5; j++) begin
      wr(`ASG_REG_LEFT_ADDR, 32'h1000_0000 + 32'(j * 256));
      wr(`ASG_REG_SPECKLE, {16'hFFFF, spk_diff[j], spk_size[j]});
      submit(1'b1, 0, $sformatf("queue job %0d", j));
    end
    check(job_active && par_left_addr == 32'h1000_0000, "first job not active with its set");
    expect_reg(`ASG_REG_STATUS, 32'h41, "running with four queued");
    wr(`ASG_REG_LEFT_ADDR, 32'h1000_0800);
    wr(`ASG_REG_SPECKLE, 32'h0000_5A5A);
    submit(1'b0, REFUSE_QUEUE_FULL, "fifth queued job");
    check(par_left_addr == 32'h1000_0000, "active set changed by a later write");
    expect_reg(`ASG_REG_SPECKLE, 32'h0000_5A5A, "SPECKLE register after the queued jobs");
    for (int j = 0; j < 5; j++) begin
      integer starts;
      check(par_left_addr == 32'h1000_0000 + 32'(j * 256), $sformatf("active set of job %0d", j));
      check(par_spk_size == spk_size[j] && par_spk_diff == spk_diff[j], $sformatf(
            "active SPECKLE of job %0d: %0d %0d", j, par_spk_size, par_spk_diff));
      check(
          par_width == 16'd64 && par_height == 16'd8 && par_ndisp == 8'd32 && par_p1 == 8'd10 &&
                par_p2 == 8'd100 && par_shift == 4'd2 && par_window == 3'd3 &&
                par_thresh == 12'd4 && par_ratio == 8'd15 && par_disp_stride == 16'd128,
          "active fields");
      expect_record(j, DONE);
      starts = job_starts;
      pulse(wr_done_force);
      while (job_starts == starts && j < 4) @(posedge clk);
      #1;
    end
    wait_engine_idle("queue");
    read_records("queue");
    check(job_starts == 5 && job_clears == 5, "five starts and clears");
    expect_reg(`ASG_REG_CNT_DONE, 32'd5, "CNT_DONE after queue");
  endtask

  task automatic fill_records(input integer count);
    for (int j = 0; j < count; j++) begin
      submit(1'b1, 0, "record fill");
      expect_record(next_tag - 1, DONE);
      wait_engine_idle("record fill");
    end
  endtask

  // Seven unread records, one running, then an abort: every job gets its record
  task automatic test_reservation();
    apply_reset();
    release_reset();
    program_valid();
    fill_records(7);
    expect_reg(`ASG_REG_STATUS, 32'h700, "seven unread records");
    auto_complete = 0;
    submit(1'b1, 0, "job 8");
    check(job_active, "job 8 not running");
    submit(1'b0, REFUSE_COMPL_FULL, "job 9 with eight reserved");
    wr(`ASG_REG_CMD, 32'h2);
    expect_record(7, ABORTED);
    submit(1'b0, REFUSE_ABORTING | REFUSE_COMPL_FULL, "SUBMIT while aborting");
    wait_engine_idle("reservation abort");
    expect_reg(`ASG_REG_STATUS, 32'h800, "eight unread records");
    submit(1'b0, REFUSE_COMPL_FULL, "SUBMIT with eight records");
    read_records("reservation");

    // Three unread records, a running job and four queued fill all eight
    auto_complete = 1;
    fill_records(3);
    auto_complete = 0;
    for (int j = 0; j < 5; j++) submit(1'b1, 0, "fill to eight");
    submit(1'b0, REFUSE_COMPL_FULL | REFUSE_QUEUE_FULL, "queue and records full");
    wr(`ASG_REG_CMD, 32'h2);
    for (int j = 0; j < 5; j++) expect_record(next_tag - 5 + j, ABORTED);
    wait_engine_idle("abort of five");
    read_records("abort of five");
    expect_reg(`ASG_REG_CNT_ABORTED, 32'd6, "CNT_ABORTED");
    expect_reg(`ASG_REG_CNT_DONE, 32'd10, "CNT_DONE");
  endtask

  task automatic test_abort();
    reg [31:0] value;
    integer cycles;
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;

    // Abort with nothing to do is acknowledged at once, ABORTING never rises
    wr(`ASG_REG_CMD, 32'h2);
    check(!u_dut.aborting, "idle abort raised ABORTING");
    check(u_dut.irq_status_reg[`ASG_IRQ_ABORT_DONE], "idle abort not acknowledged at once");
    expect_reg(`ASG_REG_STATUS, 32'h0, "STATUS after idle abort");
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h2, "ABORT_DONE after idle abort");
    wr(`ASG_REG_IRQ_STATUS, 32'h2);

    // Abort while running: the running job drains first, its record leads
    for (int j = 0; j < 3; j++) submit(1'b1, 0, "abort setup");
    rd_idle = 1'b0;
    wr_idle = 1'b0;
    wr(`ASG_REG_CMD, 32'h2);
    check(job_stop && u_dut.aborting, "abort did not stop the running job");
    expect_reg(`ASG_REG_STATUS, 32'h23, "running and aborting in drain");
    idle(10);
    check(job_stop && !job_clear, "job cleared before the drain ended");
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    for (int j = 0; j < 3; j++) expect_record(next_tag - 3 + j, ABORTED);
    wait_engine_idle("abort while running");
    check(job_starts == 1, "a queued job started during the abort");
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h3, "COMPLETE and ABORT_DONE");
    read_records("abort while running");
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);

    // An abort after the end was reached keeps the end status
    submit(1'b1, 0, "error before abort");
    rd_idle = 1'b0;
    pulse(rd_bus_err);
    wr(`ASG_REG_CMD, 32'h2);
    rd_idle = 1'b1;
    expect_record(next_tag - 1, BUS_ERROR);
    wait_engine_idle("abort after error");
    read_records("abort after error");

    // SUBMIT and ABORT in one write: abort, then a refused SUBMIT
    submit(1'b1, 0, "submit and abort");
    wr(`ASG_REG_CMD, 32'h3);
    rd(`ASG_REG_SUBMIT_TAG, value);
    check(value[8] == 1'b0, "SUBMIT with ABORT accepted");
    expect_reg(`ASG_REG_REFUSE, REFUSE_ABORTING, "SUBMIT with ABORT refusal");
    wr(`ASG_REG_REFUSE, 32'hFFFF_FFFF);
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("submit and abort");
    read_records("submit and abort");

    // A job aborted after wr_done but before the reads are idle is aborted.
    // rd_idle rises three cycles after the access phase, so the last read
    // response met the ports in the cycle after the abort.
    submit(1'b1, 0, "done pending");
    rd_idle = 1'b0;
    @(posedge clk);
    #1;
    wr_done_hold = 1'b1;
    idle(3);
    wr(`ASG_REG_CMD, 32'h2);
    idle(2);
    rd_idle = 1'b1;
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("abort with reads outstanding");
    read_records("abort with reads outstanding");

    // SUBMIT and ABORT back to back: the abort lands in the LOAD cycle, so
    // the job is recorded as aborted without a start
    begin
      integer starts;
      integer clears;
      starts = job_starts;
      clears = job_clears;
      @(posedge clk);
      #1;
      apb_setup(`ASG_REG_CMD, 1'b1, 32'h1, 4'hF);
      apb_access();
      @(posedge clk);
      #1;
      apb_setup(`ASG_REG_CMD, 1'b1, 32'h2, 4'hF);
      apb_access();
      @(negedge clk);
      check(u_dut.u_job.state_reg == 3'd1, "abort not in the LOAD cycle");
      apb_end();
      expect_reg(`ASG_REG_SUBMIT_TAG, {23'd0, 1'b1, 8'(next_tag)}, "back-to-back SUBMIT");
      expect_record(next_tag, ABORTED);
      next_tag++;
      wait_engine_idle("abort in LOAD");
      check(job_starts == starts && job_clears == clears + 1, "abort in LOAD started the job");
      read_records("abort in LOAD");
    end

    // After the abort new jobs run normally
    auto_complete = 1;
    submit(1'b1, 0, "after abort");
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("after abort");
    read_records("after abort");
  endtask

  task automatic test_errors();
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;
    wr(`ASG_REG_IRQ_ENABLE, 32'h4);

    // Bus error on a read; the queued job runs afterwards
    submit(1'b1, 0, "bus error job");
    submit(1'b1, 0, "job after error");
    rd_idle = 1'b0;
    pulse(rd_bus_err);
    check(job_stop, "bus error did not stop the job");
    pulse(rd_prot_err);
    pulse(wr_bus_err);
    rd_idle = 1'b1;
    expect_record(next_tag - 2, BUS_ERROR);
    while (job_starts < 2) @(posedge clk);
    #1;
    check(irq === 1'b1, "irq not raised by ERROR");
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h5, "ERROR and COMPLETE");
    wr(`ASG_REG_IRQ_STATUS, 32'h4);
    idle(2);
    check(irq === 1'b0, "irq not cleared");

    // Both classes in one cycle give a protocol error
    @(posedge clk);
    #1;
    wr_bus_err  = 1'b1;
    rd_prot_err = 1'b1;
    @(posedge clk);
    #1;
    wr_bus_err  = 1'b0;
    rd_prot_err = 1'b0;
    expect_record(next_tag - 1, PROT_ERROR);
    wait_engine_idle("prot and bus");

    // Write protocol error alone
    submit(1'b1, 0, "write prot");
    pulse(wr_prot_err);
    expect_record(next_tag - 1, PROT_ERROR);
    wait_engine_idle("write prot");

    // An error after wr_done while reads are outstanding ends the job as error
    submit(1'b1, 0, "error after wr_done");
    rd_idle = 1'b0;
    pulse(wr_done_force);
    idle(2);
    pulse(rd_bus_err);
    rd_idle = 1'b1;
    expect_record(next_tag - 1, BUS_ERROR);
    wait_engine_idle("error after wr_done");

    // Done needs the reads to be idle as well
    submit(1'b1, 0, "done after reads");
    rd_idle = 1'b0;
    pulse(wr_done_force);
    idle(5);
    check(job_stop && !job_clear, "job ended before the reads were idle");
    rd_idle = 1'b1;
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("done after reads");

    read_records("errors");
    expect_reg(`ASG_REG_CNT_BUS_ERR, 32'd4, "CNT_BUS_ERR");
    expect_reg(`ASG_REG_CNT_PROT_ERR, 32'd3, "CNT_PROT_ERR");
    wr(`ASG_REG_IRQ_ENABLE, 32'h0);
  endtask

  // RESPONSES BEFORE THE FIRST RUN CYCLE
  // A protocol error pulse in the first RUN cycle comes from a response taken
  // while the engine was idle: it is counted and the job ends done. One cycle
  // later the response met the ports in the LOAD cycle, and ends the job.
  task automatic error_after_start(input integer delay, input [3:0] status, input string what);
    fork
      begin
        do begin
          @(posedge clk);
          #1;
        end while (!job_start);
        repeat (delay) begin
          @(posedge clk);
          #1;
        end
        rd_prot_err = 1'b1;
        @(posedge clk);
        #1;
        rd_prot_err = 1'b0;
      end
    join_none
    submit(1'b1, 0, what);
    wait fork;
    expect_record(next_tag - 1, status);
    wait_engine_idle(what);
  endtask

  task automatic test_idle_response();
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 1;
    error_after_start(0, DONE, "response before the load");
    error_after_start(1, PROT_ERROR, "response in the load cycle");
    read_records("responses around the start");
    expect_reg(`ASG_REG_CNT_PROT_ERR, 32'd2, "CNT_PROT_ERR of the responses around the start");
    expect_reg(`ASG_REG_CNT_DONE, 32'd1, "CNT_DONE of the responses around the start");
  endtask

  // END STATUS IN THE ORDER OF THE PORTS
  // asg_rd and asg_wr show a response at these ports two cycles after its
  // handshake (an error pulse, the rise of rd_idle or wr_idle) and the last B
  // response three cycles after it (wr_done). The cases below place the unit
  // reports as a response at port cycle h would give them, and write ABORT
  // with its access phase at h + offset: the end reached at h keeps its
  // status for every offset from 0, and the job is aborted before.
  task automatic wait_cycle(input integer n);
    check(cycle <= n, $sformatf("cycle %0d already passed at %0d", n, cycle));
    while (cycle < n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // ABORT write whose access phase is in cycle a
  task automatic abort_in_cycle(input integer a);
    wait_cycle(a - 1);
    apb_setup(`ASG_REG_CMD, 1'b1, 32'h2, 4'hF);
    wait_cycle(a);
    penable = 1'b1;
    wait_cycle(a + 1);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // A job whose last B response meets the ports at base + last_b and whose
  // last R beat meets them at base + last_r (none outstanding when negative)
  task automatic end_order_case(input integer last_b, input integer last_r, input integer offset);
    integer base;
    integer h;
    integer a;
    string  what;
    what = $sformatf("last B %0d, last R %0d, abort at %0d", last_b, last_r, offset);
    submit(1'b1, 0, what);
    rd_idle = (last_r < 0);
    wr_idle = 1'b0;
    base = cycle + 10;
    h = base + ((last_r > last_b) ? last_r : last_b);
    a = h + offset;
    fork
      abort_in_cycle(a);
      for (int c = base; c <= base + 12; c++) begin
        wait_cycle(c);
        if (c == base + last_b + 2) wr_idle = 1'b1;
        if (c == base + last_b + 3) wr_done_hold = 1'b1;
        if (c == base + last_r + 2) rd_idle = 1'b1;
      end
    join
    expect_record(next_tag - 1, (offset >= 0) ? DONE : ABORTED);
    wait_engine_idle(what);
    wr_done_hold = 1'b0;
    read_records(what);
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
  endtask

  // An error response of the given kind (0 rd bus, 1 rd prot, 2 wr bus,
  // 3 wr prot) meets the ports at base. IRQ_STATUS.ERROR must rise in the
  // third cycle after it exactly when the error decides the status.
  task automatic error_order_case(input integer kind, input integer offset);
    integer h;
    integer a;
    bit     counts;
    string  what;
    what   = $sformatf("error %0d, abort at %0d", kind, offset);
    counts = (offset >= 0);
    submit(1'b1, 0, what);
    rd_idle = 1'b0;
    wr_idle = 1'b0;
    h = cycle + 10;
    a = h + offset;
    fork
      abort_in_cycle(a);
      begin
        wait_cycle(h + 2);
        case (kind)
          0: rd_bus_err = 1'b1;
          1: rd_prot_err = 1'b1;
          2: wr_bus_err = 1'b1;
          default: wr_prot_err = 1'b1;
        endcase
        check(!u_dut.irq_status_reg[`ASG_IRQ_ERROR], {what, ": ERROR before its cycle"});
        wait_cycle(h + 3);
        rd_bus_err  = 1'b0;
        rd_prot_err = 1'b0;
        wr_bus_err  = 1'b0;
        wr_prot_err = 1'b0;
        check(u_dut.irq_status_reg[`ASG_IRQ_ERROR] == counts, {what, ": ERROR in the third cycle"});
        wait_cycle(h + 12);
        rd_idle = 1'b1;
        wr_idle = 1'b1;
      end
    join
    expect_record(next_tag - 1, !counts ? ABORTED : ((kind % 2) ? PROT_ERROR : BUS_ERROR));
    wait_engine_idle(what);
    read_records(what);
    expect_reg(`ASG_REG_IRQ_STATUS, counts ? 32'h7 : 32'h3, {what, ": IRQ_STATUS"});
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
  endtask

  task automatic test_abort_order();
    integer done_before;
    integer aborted_before;
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;
    // Writes end the job, no read outstanding: the case of the report
    for (int offset = -6; offset <= 8; offset++) end_order_case(0, -1, offset);
    // A read still outstanding ends the job, five cycles or one after the
    // last B response, and a last B response after the last R beat
    for (int offset = -6; offset <= 6; offset++) end_order_case(0, 5, offset);
    for (int offset = -4; offset <= 4; offset++) end_order_case(0, 1, offset);
    for (int offset = -5; offset <= 4; offset++) end_order_case(3, 0, offset);
    expect_reg(`ASG_REG_CNT_DONE, 32'd9 + 32'd7 + 32'd5 + 32'd5, "CNT_DONE of the end sweeps");
    expect_reg(`ASG_REG_CNT_ABORTED, 32'd6 + 32'd6 + 32'd4 + 32'd5,
               "CNT_ABORTED of the end sweeps");
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -4; offset <= 4; offset++) error_order_case(kind, offset);
    end
    expect_reg(`ASG_REG_CNT_ABORTED, 32'd21 + 32'd16, "CNT_ABORTED of the error sweeps");
    expect_reg(`ASG_REG_CNT_BUS_ERR, 32'd18, "CNT_BUS_ERR of the error sweeps");
    expect_reg(`ASG_REG_CNT_PROT_ERR, 32'd18, "CNT_PROT_ERR of the error sweeps");
  endtask

  task automatic test_drain_timeout();
    integer quiet;
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;
    wr(`ASG_REG_IRQ_ENABLE, 32'h10);
    submit(1'b1, 0, "timeout job");
    submit(1'b1, 0, "queued behind timeout");
    submit(1'b1, 0, "second queued behind timeout");

    // A response inside the window restarts the count
    rd_idle = 1'b0;
    pulse(rd_bus_err);
    idle(4000);
    pulse(rd_resp);
    idle(4000);
    pulse(wr_resp);
    check(!halted, "halted although responses arrived");

    // 4,096 quiet cycles halt, not one less
    quiet_until_halt(quiet);
    check(quiet == 4096, $sformatf("halted after %0d quiet cycles, expected 4096", quiet));
    expect_record(next_tag - 3, BUS_ERROR);
    expect_record(next_tag - 2, ABORTED);
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("halt");
    check(job_clears == 1 && job_starts == 1, "queued jobs started after the halt");
    check(irq === 1'b1, "irq not raised by HALT");
    expect_reg(`ASG_REG_STATUS, 32'h304, "halted with three records");
    submit(1'b0, REFUSE_HALTED, "SUBMIT while halted");
    wr(`ASG_REG_CMD, 32'h2);
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h17, "HALT, ERROR, ABORT_DONE, COMPLETE");
    pulse(rd_prot_err);
    expect_reg(`ASG_REG_CNT_PROT_ERR, 32'd1, "stray response while halted");
    read_records("halt");
    rd_idle = 1'b1;

    // A timeout with wr_done reached but reads lost records an abort
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;
    submit(1'b1, 0, "timeout after wr_done");
    rd_idle = 1'b0;
    pulse(wr_done_force);
    while (!halted) @(posedge clk);
    #1;
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("timeout after wr_done");
    read_records("timeout after wr_done");
    rd_idle = 1'b1;
  endtask

  task automatic test_counters();
    integer corr_sum[CLASSES];
    integer uncorr_sum[CLASSES];
    integer misses;
    reg [31:0] value;
    apply_reset();
    release_reset();
    program_valid();
    auto_complete = 0;
    for (int k = 0; k < CLASSES; k++) begin
      corr_sum[k]   = 0;
      uncorr_sum[k] = 0;
    end
    misses = 0;

    // Cycle count from job_start to the end of the job
    submit(1'b1, 0, "cycle count");
    idle(37);
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("cycle count");
    expect_reg(`ASG_REG_CNT_CYCLES, 32'(last_job_cycles), "CNT_CYCLES");
    check(last_job_cycles > 37, "job too short");

    // Misses and SECDED increments, with an uncorrectable one inside a job
    submit(1'b1, 0, "memerr job");
    for (int c = 0; c < 200; c++) begin
      @(posedge clk);
      #1;
      cache_miss_l = $urandom % 3 == 0;
      cache_miss_r = $urandom % 4 == 0;
      misses += cache_miss_l + cache_miss_r;
      for (int k = 0; k < CLASSES; k++) begin
        ecc_corr_inc[k*5+:5]   = $urandom % 3 == 0 ? 5'($urandom % 32) : 5'd0;
        ecc_uncorr_inc[k*5+:5] = (c == 100 + k) ? 5'($urandom % 31 + 1) : 5'd0;
        corr_sum[k] += ecc_corr_inc[k*5+:5];
        uncorr_sum[k] += ecc_uncorr_inc[k*5+:5];
      end
    end
    @(posedge clk);
    #1;
    cache_miss_l   = 1'b0;
    cache_miss_r   = 1'b0;
    ecc_corr_inc   = 35'd0;
    ecc_uncorr_inc = 35'd0;
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE, 1'b1);
    wait_engine_idle("memerr job");
    expect_reg(`ASG_REG_CNT_MISSES, 32'(misses), "CNT_MISSES");
    for (int k = 0; k < CLASSES; k++) begin
      expect_reg(12'h120 + 12'(4 * k), 32'(corr_sum[k]), $sformatf("ECC_CORR[%0d]", k));
      expect_reg(12'h140 + 12'(4 * k), 32'(uncorr_sum[k]), $sformatf("ECC_UNCORR[%0d]", k));
    end
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h9, "ECC and COMPLETE");

    // The next job does not inherit MEMERR
    submit(1'b1, 0, "clean job");
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("clean job");
    read_records("counters");

    // A read returns the value before an increment in the same cycle
    @(posedge clk);
    #1;
    apb_setup(`ASG_REG_CNT_MISSES, 1'b0, 32'd0, 4'h0);
    apb_access();
    cache_miss_l = 1'b1;
    @(negedge clk);
    check(prdata == 32'(misses), "counter read not before the increment");
    apb_end();
    cache_miss_l = 1'b0;
    misses++;
    expect_reg(`ASG_REG_CNT_MISSES, 32'(misses), "CNT_MISSES after increment");

    // CLEAR_COUNTERS loses an increment in the same cycle
    @(posedge clk);
    #1;
    apb_setup(`ASG_REG_CMD, 1'b1, 32'h4, 4'hF);
    apb_access();
    cache_miss_r = 1'b1;
    ecc_corr_inc = {CLASSES{5'd3}};
    apb_end();
    cache_miss_r = 1'b0;
    ecc_corr_inc = 35'd0;
    for (int a = 12'h100; a <= 12'h118; a += 4) expect_reg(a[11:0], 32'd0, "counter cleared");
    for (int k = 0; k < CLASSES; k++) begin
      expect_reg(12'h120 + 12'(4 * k), 32'd0, "ECC_CORR cleared");
      expect_reg(12'h140 + 12'(4 * k), 32'd0, "ECC_UNCORR cleared");
    end
    expect_reg(`ASG_REG_SUBMIT_TAG, {23'd0, 1'b1, 8'(next_tag - 1)}, "tag kept by clear");
  endtask

  // Random removed-pixel pulses for a number of cycles; returns their count
  task automatic drive_removed(input integer cycles, output integer count);
    count = 0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      wr_removed = ($urandom % 3) == 0;
      count += wr_removed;
    end
    @(posedge clk);
    #1;
    wr_removed = 1'b0;
  endtask

  // Ends the drain of the running job so that the next cycle is its CLEAR
  // cycle, with a removed pixel in that cycle
  task automatic clear_with_removed();
    @(posedge clk);
    #1;
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    @(posedge clk);
    #1;
    check(job_clear === 1'b1, "CLEAR cycle not reached");
    wr_removed = 1'b1;
    @(posedge clk);
    #1;
    wr_removed = 1'b0;
  endtask

  task automatic test_speckle_counter();
    integer removed;
    integer more;
    integer last;
    apply_reset();
    release_reset();
    program_valid();
    wr(`ASG_REG_SPECKLE, 32'h0000_2008);
    auto_complete = 0;

    // Done job, the last pulse in the CLEAR cycle
    submit(1'b1, 0, "speckle done job");
    drive_removed(300, removed);
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'd0, "CNT_SPECKLE during the first job");
    drive_removed(40, more);
    removed += more;
    rd_idle = 1'b0;
    wr_idle = 1'b0;
    pulse(wr_done_force);
    drive_removed(5, more);
    removed += more;
    clear_with_removed();
    removed++;
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("speckle done job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(removed), "CNT_SPECKLE of a done job");
    check(removed > 100, "too few removed pixels");
    last = removed;

    // Aborted job: pulses while running and in the drain
    submit(1'b1, 0, "speckle aborted job");
    drive_removed(50, removed);
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(last), "CNT_SPECKLE keeps the last job while running");
    rd_idle = 1'b0;
    wr(`ASG_REG_CMD, 32'h2);
    drive_removed(20, more);
    removed += more;
    clear_with_removed();
    removed++;
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("speckle aborted job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(removed), "CNT_SPECKLE of an aborted job");

    // Failed job
    submit(1'b1, 0, "speckle failed job");
    drive_removed(30, removed);
    rd_idle = 1'b0;
    pulse(wr_bus_err);
    drive_removed(10, more);
    removed += more;
    rd_idle = 1'b1;
    expect_record(next_tag - 1, BUS_ERROR);
    wait_engine_idle("speckle failed job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(removed), "CNT_SPECKLE of a failed job");

    // A job without removed pixels loads 0
    submit(1'b1, 0, "speckle empty job");
    idle(20);
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("speckle empty job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'd0, "CNT_SPECKLE of a job without removals");

    // CLEAR_COUNTERS during a job clears the register, not the job's count
    submit(1'b1, 0, "speckle clear in job");
    drive_removed(60, removed);
    wr(`ASG_REG_CMD, 32'h4);
    drive_removed(60, more);
    removed += more;
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("speckle clear in job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(removed), "CNT_SPECKLE after a clear in the job");
    wr(`ASG_REG_CMD, 32'h4);
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'd0, "CNT_SPECKLE cleared");

    // The load in the same cycle as CLEAR_COUNTERS is lost, for CNT_CYCLES too
    submit(1'b1, 0, "speckle clear at the end");
    drive_removed(60, removed);
    rd_idle = 1'b0;
    pulse(wr_done_force);
    @(posedge clk);
    #1;
    apb_setup(`ASG_REG_CMD, 1'b1, 32'h4, 4'hF);
    rd_idle = 1'b1;
    apb_access();
    check(job_clear === 1'b1, "CLEAR_COUNTERS not in the CLEAR cycle");
    apb_end();
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("speckle clear at the end");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'd0, "CNT_SPECKLE load lost to the clear");
    expect_reg(`ASG_REG_CNT_CYCLES, 32'd0, "CNT_CYCLES load lost to the clear");
    expect_reg(`ASG_REG_CNT_DONE, 32'd0, "CNT_DONE increment lost to the clear");

    // Class 6 alone marks the record and raises ECC
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
    submit(1'b1, 0, "speckle RAM error");
    @(posedge clk);
    #1;
    ecc_corr_inc[`ASG_RAM_CLASS_SPECKLE*5+:5]   = 5'd17;
    ecc_uncorr_inc[`ASG_RAM_CLASS_SPECKLE*5+:5] = 5'd2;
    @(posedge clk);
    #1;
    ecc_corr_inc   = 35'd0;
    ecc_uncorr_inc = 35'd0;
    pulse(wr_done_force);
    expect_record(next_tag - 1, DONE, 1'b1);
    wait_engine_idle("speckle RAM error");
    expect_reg(`ASG_REG_ECC_CORR + 12'h018, 32'd17, "ECC_CORR[6]");
    expect_reg(`ASG_REG_ECC_UNCORR + 12'h018, 32'd2, "ECC_UNCORR[6]");
    for (int k = 0; k < CLASSES - 1; k++) begin
      expect_reg(12'h120 + 12'(4 * k), 32'd0, "other ECC_CORR");
      expect_reg(12'h140 + 12'(4 * k), 32'd0, "other ECC_UNCORR");
    end
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h9, "ECC and COMPLETE from class 6");
    read_records("speckle counter");
  endtask

  task automatic test_irq();
    apply_reset();
    release_reset();
    program_valid();
    wr(`ASG_REG_IRQ_ENABLE, 32'h1);
    submit(1'b1, 0, "irq job");
    check(irq === 1'b0, "irq before the record");
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("irq job");
    @(posedge clk);
    #1;
    check(irq === 1'b1, "irq not raised by COMPLETE");
    wr(`ASG_REG_IRQ_ENABLE, 32'h2);
    idle(2);
    check(irq === 1'b0, "irq raised by a disabled status bit");
    wr(`ASG_REG_IRQ_ENABLE, 32'h1);
    idle(2);
    check(irq === 1'b1, "irq lost by enable toggling");
    wr(`ASG_REG_IRQ_STATUS, 32'h1, 4'h0);
    idle(2);
    check(irq === 1'b1, "IRQ_STATUS cleared without strobes");
    wr(`ASG_REG_IRQ_STATUS, 32'h1);
    idle(1);
    check(irq === 1'b0, "irq not cleared by W1C");
    read_records("irq");
  endtask

  // STRIPE JOBS
  // Passes of the interface's procedure, as input columns [a, e) and core
  // columns [c0, c1)
  typedef struct packed {
    int a;
    int e;
    int c0;
    int c1;
  } pass_t;

  function automatic void plan_passes(input int width, input int pass_units, input int margin_units,
                                      ref pass_t plan[$]);
    int a;
    int c;
    int e;
    int pass_columns;
    int margin_columns;
    pass_columns = 16 * pass_units;
    margin_columns = 16 * margin_units;
    plan.delete();
    a = 0;
    c = 0;
    forever begin
      e = (width < a + pass_columns) ? width : a + pass_columns;
      if (e == width) begin
        plan.push_back('{a, e, c, width});
        break;
      end
      plan.push_back('{a, e, c, e - margin_columns});
      c = e - margin_columns;
      a = c - margin_columns;
      if (a + pass_columns >= width && width - a < MIN_WIDTH) a = 16 * ((width - MIN_WIDTH) >> 4);
    end
  endfunction

  // Port values seen at every job_start
  typedef struct packed {
    logic [31:0] left;
    logic [31:0] right;
    logic [31:0] grid;
    logic [31:0] disp;
    logic [31:0] conf;
    logic [15:0] width;
    logic [15:0] src_width;
    logic [4:0]  strip_last;
    logic [10:0] core_first;
    logic [15:0] core_width;
    logic [15:0] height;
    logic [7:0]  ndisp;
    logic [15:0] disp_stride;
  } seen_t;

  seen_t seen_passes[$];
  integer unit_clears;
  integer start_after_clear;  // cycles from the last unit_clear to job_start
  integer clear_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_clears <= 0;
      clear_gap   <= 0;
    end else begin
      if (unit_clear) begin
        unit_clears <= unit_clears + 1;
        clear_gap   <= 0;
      end else begin
        clear_gap <= clear_gap + 1;
      end
      if (job_start) begin
        start_after_clear <= clear_gap + 1;
        seen_passes.push_back('{
            par_left_addr,
            par_right_addr,
            par_grid_addr,
            par_disp_addr,
            par_conf_addr,
            par_width,
            par_src_width,
            par_strip_last,
            par_core_first,
            par_core_width,
            par_height,
            par_ndisp,
            par_disp_stride
        });
      end
    end
  end

  // Addresses of a stripe job
  logic [31:0] stripe_left = 32'h1000_0002;
  logic [31:0] stripe_right = 32'h2000_0106;
  logic [31:0] stripe_grid = 32'h3000_0008;
  logic [31:0] stripe_disp = 32'h4000_0016;
  logic [31:0] stripe_conf = 32'h5000_0013;

  // Descriptor of a stripe job; strides fit W
  task automatic program_stripe(input int width, input int ndisp, input int pass_units,
                                input int margin_units, input bit pix12 = 1'b0,
                                input bit rectify = 1'b0);
    int bytes;
    int nx;
    bytes = pix12 ? 2 : 1;
    nx = (width + 14) / 16 + 1;
    wr(`ASG_REG_LEFT_ADDR, stripe_left);
    wr(`ASG_REG_RIGHT_ADDR, stripe_right);
    wr(`ASG_REG_GRID_ADDR, stripe_grid);
    wr(`ASG_REG_DISP_ADDR, stripe_disp);
    wr(`ASG_REG_CONF_ADDR, stripe_conf);
    wr(`ASG_REG_LEFT_STRIDE, 32'(bytes * width + 2 * 7));
    wr(`ASG_REG_RIGHT_STRIDE, 32'(bytes * width));
    wr(`ASG_REG_GRID_STRIDE, 32'(8 * nx));
    wr(`ASG_REG_DISP_STRIDE, 32'(2 * width + 6));
    wr(`ASG_REG_CONF_STRIDE, 32'(width + 1));
    wr(`ASG_REG_SIZE, {16'd16, 16'(width)});
    wr(`ASG_REG_DISPARITY, 32'(ndisp));
    wr(`ASG_REG_PENALTY, {12'd0, 4'd2, 8'd100, 8'd10});
    wr(`ASG_REG_MATCH, {8'd15, 4'd0, 12'd4, 5'd0, 3'd3});
    wr(`ASG_REG_MODE, {30'd0, rectify, pix12});
    wr(`ASG_REG_STRIPE, {16'd0, 8'(margin_units), 8'(pass_units)});
  endtask

  // Checks the passes seen against the plan of the job's descriptor
  task automatic check_passes(input int width, input int ndisp, input int pass_units,
                              input int margin_units, input bit pix12, input bit rectify,
                              input string what);
    pass_t plan[$];
    seen_t seen;
    seen_t want;
    int bytes;
    bytes = pix12 ? 2 : 1;
    if (width > MAX_WIDTH) plan_passes(width, pass_units, margin_units, plan);
    else plan.push_back('{0, width, 0, width});
    check(seen_passes.size() == plan.size(), $sformatf(
          "%s: %0d passes, expected %0d", what, seen_passes.size(), plan.size()));
    check(plan.size() <= `ASG_PASSES_MAX, $sformatf("%s: plan of %0d passes", what, plan.size()));
    for (int k = 0; k < plan.size() && seen_passes.size() > 0; k++) begin
      seen = seen_passes.pop_front();
      want = '{
          stripe_left + (rectify ? 32'd0 : 32'(bytes * plan[k].a)),
          stripe_right + (rectify ? 32'd0 : 32'(bytes * plan[k].a)),
          stripe_grid + 32'(plan[k].a / 2),
          stripe_disp + 32'(2 * plan[k].c0),
          stripe_conf + 32'(plan[k].c0),
          16'(plan[k].e - plan[k].a),
          16'(width),
          5'((bytes * (plan[k].e - 1)) >> 7),
          11'(plan[k].c0 - plan[k].a),
          16'(plan[k].c1 - plan[k].c0),
          16'd16,
          8'(ndisp),
          16'(2 * width + 6)
      };
      check(seen == want, $sformatf(
            "%s pass %0d of [%0d, %0d) core [%0d, %0d): ports %p, expected %p", what, k,
            plan[k].a, plan[k].e, plan[k].c0, plan[k].c1, seen, want));
    end
    seen_passes.delete();
  endtask

  // Runs one accepted stripe job to its end in auto mode and checks its passes
  task automatic run_stripe(input int width, input int ndisp, input int pass_units,
                            input int margin_units, input bit pix12 = 1'b0,
                            input bit rectify = 1'b0);
    string what;
    integer clears;
    what = $sformatf("W %0d D %0d PASS %0d MARGIN %0d%s%s", width, ndisp, pass_units,
                     margin_units, pix12 ? " 12-bit" : "", rectify ? " rectified" : "");
    program_stripe(width, ndisp, pass_units, margin_units, pix12, rectify);
    seen_passes.delete();
    clears = unit_clears;
    auto_complete = 1;
    submit(1'b1, 0, what);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle(what);
    read_records(what);
    check_passes(width, ndisp, pass_units, margin_units, pix12, rectify, what);
  endtask

  // The interface's table of passes at PASS = 64 and MARGIN = (D + 32) / 16,
  // written out, for the default build
  task automatic test_stripe_table();
    int table_rows[6][8];
    pass_t plan[$];
    table_rows = '{
        '{1025, 128, 0, 1024, 864, 704, 1025, 0},
        '{1025, 32, 0, 1024, 960, 896, 1025, 0},
        '{1500, 128, 0, 1024, 864, 704, 1500, 0},
        '{1500, 32, 0, 1024, 960, 896, 1500, 0},
        '{2048, 128, 0, 1024, 864, 704, 1728, 1568},
        '{2048, 32, 0, 1024, 960, 896, 1920, 1856}
    };
    for (int r = 0; r < 6; r++) begin
      plan_passes(table_rows[r][0], 64, (table_rows[r][1] + 32) / 16, plan);
      check(plan[0].a == 0 && plan[0].e == 1024 && plan[0].c0 == 0 &&
                plan[0].c1 == table_rows[r][4] && plan[1].a == table_rows[r][5] &&
                plan[1].c0 == table_rows[r][4], $sformatf("bench plan of W %0d D %0d",
                                                          table_rows[r][0], table_rows[r][1]));
      if (table_rows[r][7] == 0) begin
        check(plan.size() == 2 && plan[1].e == table_rows[r][6] &&
                  plan[1].c1 == table_rows[r][0], "bench plan, two passes");
      end else begin
        check(plan.size() == 3 && plan[1].e == table_rows[r][6] &&
                  plan[1].c1 == table_rows[r][7] && plan[2].a == table_rows[r][7] - (table_rows[r][1] + 32) &&
                  plan[2].c0 == table_rows[r][7] && plan[2].e == 2048 && plan[2].c1 == 2048,
              "bench plan, three passes");
      end
    end
  endtask

  task automatic test_stripe_refusals();
    int width;
    int dmax;
    int margin_low;
    int pass_high;
    apply_reset();
    release_reset();
    width = MAX_WIDTH + 476;
    dmax = MAX_DISP;
    margin_low = (dmax + 16 + 15) / 16;
    pass_high = MAX_WIDTH / 16;

    // The rules hold only for W > MAX_WIDTH, STRIPE 0 is then refused
    program_stripe(MAX_WIDTH, dmax, 0, 0);
    submit(1'b1, 0, "W = MAX_WIDTH with STRIPE 0");
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("W = MAX_WIDTH");
    read_records("W = MAX_WIDTH");
    program_stripe(width, dmax, 0, 0);
    submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "stripe job with STRIPE 0");

    // Largest D at the smallest margin and the widest pass
    if (pass_high >= 2 * margin_low + 4) begin
      run_stripe(width, dmax, pass_high, margin_low);
      program_stripe(width, dmax, pass_high, margin_low - 1);
      submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "margin D + 15");
      program_stripe(width, dmax, pass_high + 1, margin_low);
      submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "pass over MAX_WIDTH");
      // Inner core of exactly 64 columns, and one strip less
      run_stripe(width, dmax, 2 * margin_low + 4, margin_low);
      program_stripe(width, dmax, 2 * margin_low + 3, margin_low);
      submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "inner core of 48 columns");
    end else begin
      // A build that accepts no stripe job at its largest D
      program_stripe(width, dmax, pass_high, margin_low);
      submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "largest D at a narrow build");
    end

    // The rules take the descriptor's D, valid or not
    program_stripe(width, 40, pass_high, 3);
    submit(1'b0, REFUSE_INVALID | REFUSE_DISP | REFUSE_STRIPE, "D 40 at MARGIN 3");
    wr(`ASG_REG_STRIPE, {16'd0, 8'd4, 8'(pass_high)});
    submit(1'b0, REFUSE_INVALID | REFUSE_DISP, "D 40 at MARGIN 4, D only");
    if (MAX_DISP < 128) begin
      program_stripe(2048, 128, pass_high, 10);
      submit(1'b0, REFUSE_INVALID | REFUSE_DISP | REFUSE_STRIPE, "D 128 at a narrow build");
    end
    wr(`ASG_REG_DISPARITY, 32'(dmax + LANES));
    wr(`ASG_REG_STRIPE, {16'd0, 8'((dmax + LANES + 16) / 16 - 1), 8'(pass_high)});
    submit(1'b0, REFUSE_INVALID | REFUSE_DISP | REFUSE_STRIPE, "D over maximum, margin short");
    wr(`ASG_REG_STRIPE, {16'd0, 8'd255, 8'd255});
    wr(`ASG_REG_DISPARITY, 32'd32);
    submit(1'b0, REFUSE_INVALID | REFUSE_STRIPE, "PASS and MARGIN 255");

    // Width limits: 2048 in bypass, 2033 with rectify, strides of the full W
    program_stripe(2048, 32, pass_high, 4);
    submit(1'b1, 0, "W 2048 bypass");
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("W 2048 bypass");
    program_stripe(2049, 32, pass_high, 4);
    submit(1'b0, REFUSE_INVALID | REFUSE_WIDTH, "W 2049 bypass");
    program_stripe(2033, 32, pass_high, 4, 1'b1, 1'b1);
    submit(1'b1, 0, "W 2033 rectified");
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("W 2033 rectified");
    program_stripe(2034, 32, pass_high, 4, 1'b0, 1'b1);
    submit(1'b0, REFUSE_INVALID | REFUSE_WIDTH, "W 2034 rectified");
    program_stripe(2048, 32, pass_high, 4, 1'b0, 1'b1);
    submit(1'b0, REFUSE_INVALID | REFUSE_WIDTH, "W 2048 rectified");
    read_records("stripe width limits");

    program_stripe(width, 32, pass_high, 4);
    wr(`ASG_REG_LEFT_STRIDE, 32'(width - 1));
    submit(1'b0, REFUSE_INVALID | REFUSE_STRIDE, "LEFT_STRIDE below W of a stripe job");
    program_stripe(width, 32, pass_high, 4);
    wr(`ASG_REG_DISP_STRIDE, 32'(2 * width - 2));
    submit(1'b0, REFUSE_INVALID | REFUSE_STRIDE, "DISP_STRIDE below 2W of a stripe job");
    program_stripe(width, 32, pass_high, 4, 1'b0, 1'b1);
    wr(`ASG_REG_GRID_STRIDE, 32'(8 * ((width + 14) / 16)));
    submit(1'b0, REFUSE_INVALID | REFUSE_STRIDE, "GRID_STRIDE of the full NX - 1");

    // REFUSE.STRIPE is write-one-to-clear in byte 2
    program_stripe(width, 32, 0, 0);
    wr(`ASG_REG_CMD, 32'h1);
    expect_reg(`ASG_REG_REFUSE, REFUSE_INVALID | REFUSE_STRIPE, "STRIPE refusal");
    wr(`ASG_REG_REFUSE, REFUSE_STRIPE, 4'b1011);
    expect_reg(`ASG_REG_REFUSE, REFUSE_INVALID | REFUSE_STRIPE, "STRIPE W1C without byte 2");
    wr(`ASG_REG_REFUSE, REFUSE_STRIPE, 4'b0100);
    expect_reg(`ASG_REG_REFUSE, REFUSE_INVALID, "STRIPE W1C");
    wr(`ASG_REG_REFUSE, 32'hFFFF_FFFF);
  endtask

  // Port values of every pass, against the bench's own plan
  task automatic test_stripe_passes();
    int widths[$];
    int disps[$];
    int pass_high;
    apply_reset();
    release_reset();
    pass_high = MAX_WIDTH / 16;
    if (MAX_WIDTH >= 1024) begin
      widths = '{1025, 1500, 2048};
      disps  = '{128, 32};
    end else begin
      widths = '{MAX_WIDTH + 44, 600, 2048};
      disps  = '{64};
    end
    foreach (disps[i]) begin
      foreach (widths[j]) begin
        run_stripe(widths[j], disps[i], pass_high, (disps[i] + 32) / 16);
        run_stripe(widths[j], disps[i], pass_high, (disps[i] + 16) / 16, 1'b1);
        run_stripe(widths[j] > 2033 ? 2033 : widths[j], disps[i], pass_high, (disps[i] + 32) / 16,
                   1'b1, 1'b1);
      end
    end
    if (MAX_WIDTH >= 1024) begin
      run_stripe(2033, 32, 40, 4, 1'b1, 1'b1);
      run_stripe(2048, 128, 40, 9);
      run_stripe(1111, 32, 26, 11);
      run_stripe(2048, 32, 12, 4);
    end
    if (MAX_WIDTH >= 1024) run_stripe(2048, 32, 10, 3);
    // A job that is not a stripe job passes its descriptor unchanged
    run_stripe(MAX_WIDTH, 32, 3, 200);
    run_stripe(MAX_WIDTH * 3 / 4 + 1, 32, 0, 0, 1'b1, 1'b1);

    // Addresses whose pass offsets carry out of bit 12 and through the upper bits
    stripe_left  = 32'h1FFF_FF02;
    stripe_right = 32'h2FFF_F106;
    stripe_grid  = 32'h3FFF_FF08;
    stripe_disp  = 32'h4FFF_F016;
    stripe_conf  = 32'h5FFF_FF13;
    run_stripe(2048, disps[0], pass_high, (disps[0] + 32) / 16);
    run_stripe(2048, disps[0], pass_high, (disps[0] + 16) / 16, 1'b1);
    run_stripe(2033, disps[0], pass_high, (disps[0] + 32) / 16, 1'b1, 1'b1);
    stripe_left  = 32'h1000_0002;
    stripe_right = 32'h2000_0106;
    stripe_grid  = 32'h3000_0008;
    stripe_disp  = 32'h4000_0016;
    stripe_conf  = 32'h5000_0013;
  endtask

  // A stripe job in manual mode: pass ends, changeovers and their waits.
  // The width gives three passes at every build.
  int manual_width;

  task automatic start_stripe_manual(input string what);
    manual_width = 2 * MAX_WIDTH - 128 + MAX_WIDTH / 4;
    if (manual_width > 2048) manual_width = 2048;
    auto_complete = 0;
    program_stripe(manual_width, 32, MAX_WIDTH / 16, 4);
    seen_passes.delete();
    submit(1'b1, 0, what);
  endtask

  task automatic end_pass();
    @(posedge clk);
    #1;
    wr_done_force = 1'b1;
    @(posedge clk);
    #1;
    wr_done_force = 1'b0;
  endtask

  task automatic test_stripe_changeover();
    integer starts;
    integer clears;
    integer cycles;
    apply_reset();
    release_reset();

    // Reads still outstanding at the pass end hold the changeover
    start_stripe_manual("late reads");
    starts = job_starts;
    clears = unit_clears;
    rd_idle  = 1'b0;
    rd_empty = 1'b0;
    end_pass();
    idle(50);
    check(unit_clears == clears && job_starts == starts && !job_stop,
          "changeover before the reads were answered");
    rd_idle = 1'b1;
    idle(10);
    check(unit_clears == clears, "changeover at rd_idle before rd_empty");
    rd_empty = 1'b1;
    cycles = 0;
    while (job_starts == starts && cycles < 20) begin
      @(posedge clk);
      cycles++;
    end
    #1;
    check(unit_clears == clears + 1 && job_clears == 0, "one unit_clear and no job_clear");
    check(start_after_clear == 2, $sformatf(
          "next pass started %0d cycles after unit_clear", start_after_clear));
    check(job_active && !job_stop, "job not running after the changeover");

    // The second pass ends at once, the last pass ends the job
    idle(5);
    end_pass();
    while (job_starts < starts + 2) @(posedge clk);
    #1;
    idle(5);
    check(!job_stop, "stopped in the last pass before its end");
    end_pass();
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("late reads");
    read_records("late reads");
    check(unit_clears == clears + 3 && job_clears == 1, "three unit_clears and one job_clear");
    check_passes(manual_width, 32, MAX_WIDTH / 16, 4, 1'b0, 1'b0, "late reads");

    // CNT_CYCLES covers every pass and changeover
    expect_reg(`ASG_REG_CNT_CYCLES, 32'(last_job_cycles), "CNT_CYCLES of a stripe job");
  endtask

  // First pass ended with reads outstanding, then the changeover taken to a
  // step: 0 waits for the reads, 1 is the unit_clear cycle and 2 the cycle
  // that shows the next pass
  task automatic reach_changeover_step(input int step);
    rd_idle  = 1'b0;
    rd_empty = 1'b0;
    end_pass();
    idle(3);
    if (step > 0) begin
      rd_idle  = 1'b1;
      rd_empty = 1'b1;
      if (step == 2) idle(1);
    end
  endtask

  // Abort and errors at every step of a changeover; no pass starts after them
  task automatic stripe_stop_at(input int step, input int kind, input string what);
    integer starts;
    integer clears;
    start_stripe_manual(what);
    starts = job_starts;
    clears = unit_clears;
    reach_changeover_step(step);
    if (kind == 0) begin
      apb_setup(`ASG_REG_CMD, 1'b1, 32'h2, 4'hF);
      apb_access();
    end else begin
      @(posedge clk);
      #1;
      if (kind == 1) rd_bus_err = 1'b1;
      else wr_prot_err = 1'b1;
    end
    check(u_dut.u_job.state_reg == 3'(step + 5), $sformatf(
          "%s: stop in state %0d", what, u_dut.u_job.state_reg));
    check((step == 1) == (unit_clear === 1'b1), $sformatf("%s: unit_clear", what));
    if (kind == 0) begin
      apb_end();
    end else begin
      @(posedge clk);
      #1;
      rd_bus_err  = 1'b0;
      wr_prot_err = 1'b0;
    end
    rd_idle  = 1'b1;
    rd_empty = 1'b1;
    expect_record(next_tag - 1, kind == 0 ? ABORTED : (kind == 1 ? BUS_ERROR : PROT_ERROR));
    wait_engine_idle(what);
    read_records(what);
    check(job_starts == starts, $sformatf("%s: a pass started after the stop", what));
    check(seen_passes.size() == 1, $sformatf("%s: %0d passes", what, seen_passes.size()));
    seen_passes.delete();
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
  endtask

  task automatic test_stripe_stops();
    integer starts;
    apply_reset();
    release_reset();
    for (int step = 0; step < 3; step++) begin
      for (int kind = 0; kind < 3; kind++) begin
        stripe_stop_at(step, kind, $sformatf("stop %0d at changeover step %0d", kind, step));
      end
    end

    // An abort during a pass after the first
    start_stripe_manual("abort in pass 2");
    starts = job_starts;
    end_pass();
    while (job_starts < starts + 1) @(posedge clk);
    idle(10);
    wr(`ASG_REG_CMD, 32'h2);
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("abort in pass 2");
    read_records("abort in pass 2");
    check(seen_passes.size() == 2, "abort in pass 2: passes");
    seen_passes.delete();

    // An error pulse in the first RUN cycle of a later pass met the ports in
    // SEAM_CLEAR, inside the job, so unlike one at the job's first RUN cycle
    // it ends the job
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
    start_stripe_manual("error at the start of pass 2");
    end_pass();
    do begin
      @(posedge clk);
      #1;
    end while (!job_start);
    check(u_dut.u_job.state_reg == 3'd2 && seen_passes.size() == 1,
          "error at the start of pass 2: not in the first RUN cycle of pass 2");
    rd_bus_err = 1'b1;
    @(posedge clk);
    #1;
    rd_bus_err = 1'b0;
    check(job_stop, "error at the start of pass 2: job not stopped");
    expect_record(next_tag - 1, BUS_ERROR);
    wait_engine_idle("error at the start of pass 2");
    read_records("error at the start of pass 2");
    expect_reg(`ASG_REG_IRQ_STATUS, 32'h5, "error at the start of pass 2: ERROR and COMPLETE");
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
    seen_passes.delete();

    // A job queued behind a stripe job starts after its last pass
    auto_complete = 1;
    program_stripe(1500, 32, MAX_WIDTH / 16, 4);
    submit(1'b1, 0, "stripe then normal, first");
    program_valid();
    submit(1'b1, 0, "stripe then normal, second");
    expect_record(next_tag - 2, DONE);
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("stripe then normal");
    read_records("stripe then normal");
    begin
      seen_t normal;
      normal = seen_passes.pop_back();
      check(normal.width == 16'd64 && normal.src_width == 16'd64 && normal.core_first == 11'd0 &&
                normal.core_width == 16'd64 && normal.disp == 32'h4000_0000 &&
                normal.strip_last == 5'd0, $sformatf("normal job after a stripe job: %p", normal));
    end
    check_passes(1500, 32, MAX_WIDTH / 16, 4, 1'b0, 1'b0, "stripe then normal");
  endtask

  // An abort in a changeover state with an error pulse 0 to 3 cycles after
  // it (the response met the ports 2 cycles before the pulse), and an abort
  // in SEAM_LOAD of the last pass while wr_done of the pass before is still
  // high, which must not make the job done.
  task automatic stripe_abort_order(input int step, input int age);
    integer a;
    string  what;
    what = $sformatf("abort at changeover step %0d, error %0d cycles after", step, age);
    start_stripe_manual(what);
    reach_changeover_step(step);
    a = cycle + 1;
    fork
      begin
        abort_in_cycle(a);
      end
      begin
        wait_cycle(a);
        check(u_dut.u_job.state_reg == 3'(step + 5), $sformatf(
              "%s: abort in state %0d", what, u_dut.u_job.state_reg));
        wait_cycle(a + age);
        wr_bus_err = 1'b1;
        wait_cycle(a + age + 1);
        wr_bus_err = 1'b0;
      end
    join
    idle(4);
    rd_idle  = 1'b1;
    rd_empty = 1'b1;
    expect_record(next_tag - 1, (age <= 2) ? BUS_ERROR : ABORTED);
    wait_engine_idle(what);
    read_records(what);
    check(seen_passes.size() == 1, $sformatf("%s: %0d passes", what, seen_passes.size()));
    seen_passes.delete();
    wr(`ASG_REG_IRQ_STATUS, 32'h1F);
  endtask

  task automatic test_stripe_abort_order();
    integer starts;
    integer a;
    apply_reset();
    release_reset();
    for (int step = 0; step < 3; step++) begin
      for (int age = 0; age < 4; age++) stripe_abort_order(step, age);
    end

    // wr_done of the second pass rises with its end and stays high
    start_stripe_manual("abort in SEAM_LOAD of the last pass");
    starts = job_starts;
    end_pass();
    while (job_starts < starts + 1) @(posedge clk);
    idle(5);
    wr_done_hold = 1'b1;
    a = cycle + 3;
    fork
      abort_in_cycle(a);
      begin
        wait_cycle(a);
        check(u_dut.u_job.state_reg == 3'd7 && u_dut.pass_last,
              "abort not in SEAM_LOAD of the last pass");
      end
    join
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("abort in SEAM_LOAD of the last pass");
    wr_done_hold = 1'b0;
    read_records("abort in SEAM_LOAD of the last pass");
    check(seen_passes.size() == 2, "abort in SEAM_LOAD: passes");
    seen_passes.delete();
  endtask

  // No read response at the end of a pass halts as a drain does
  task automatic test_stripe_timeout();
    integer quiet;
    integer starts;
    apply_reset();
    release_reset();
    wr(`ASG_REG_IRQ_ENABLE, 32'h10);
    start_stripe_manual("changeover timeout");
    program_valid();
    submit(1'b1, 0, "queued behind the changeover timeout");
    starts = job_starts;
    rd_idle  = 1'b0;
    rd_empty = 1'b0;
    end_pass();
    idle(3000);
    pulse(rd_resp);
    idle(3000);
    pulse(wr_resp);
    check(!halted, "halted in a changeover although responses arrived");
    quiet_until_halt(quiet);
    check(quiet == 4096, $sformatf("changeover halted after %0d quiet cycles, expected 4096",
                                   quiet));
    expect_record(next_tag - 2, ABORTED);
    expect_record(next_tag - 1, ABORTED);
    wait_engine_idle("changeover timeout");
    check(job_starts == starts && unit_clears == 1, "a pass started after the timeout");
    check(irq === 1'b1, "irq not raised by HALT in a changeover");
    read_records("changeover timeout");
    rd_idle  = 1'b1;
    rd_empty = 1'b1;
    seen_passes.delete();
  endtask

  // Passes that end in the first cycle that takes their end, so every
  // changeover waits for the next pass to settle
  task automatic test_stripe_short_passes();
    int widths[$];
    apply_reset();
    release_reset();
    widths = '{2 * MAX_WIDTH - 128 + MAX_WIDTH / 4, 2048};
    if (widths[0] > 2048) widths[0] = 2048;
    foreach (widths[i]) begin
      auto_complete = 0;
      program_stripe(widths[i], 32, MAX_WIDTH / 16, 4, 1'b1);
      seen_passes.delete();
      submit(1'b1, 0, "short passes");
      wr_done_force = 1'b1;
      expect_record(next_tag - 1, DONE);
      wait_engine_idle("short passes");
      wr_done_force = 1'b0;
      read_records("short passes");
      check_passes(widths[i], 32, MAX_WIDTH / 16, 4, 1'b1, 1'b0, "short passes");
    end
  endtask

  // CNT_MISSES and CNT_SPECKLE over every pass of a stripe job
  task automatic test_stripe_counters();
    integer removed;
    integer more;
    integer misses;
    integer starts;
    apply_reset();
    release_reset();
    start_stripe_manual("stripe counters");
    starts = job_starts - 1;
    misses  = 0;
    removed = 0;
    for (int k = 0; k < 3; k++) begin
      drive_removed(40, more);
      removed += more;
      repeat (30) begin
        @(posedge clk);
        #1;
        cache_miss_l = $urandom % 2;
        cache_miss_r = $urandom % 3 == 0;
        misses += cache_miss_l + cache_miss_r;
      end
      @(posedge clk);
      #1;
      cache_miss_l = 1'b0;
      cache_miss_r = 1'b0;
      end_pass();
      // removed pixels of the pass before still count in the changeover
      wr_removed = 1'b1;
      @(posedge clk);
      #1;
      wr_removed = 1'b0;
      removed++;
      if (k < 2) while (job_starts < starts + k + 2) @(posedge clk);
    end
    expect_record(next_tag - 1, DONE);
    wait_engine_idle("stripe counters");
    read_records("stripe counters");
    expect_reg(`ASG_REG_CNT_MISSES, 32'(misses), "CNT_MISSES of a stripe job");
    expect_reg(`ASG_REG_CNT_SPECKLE, 32'(removed), "CNT_SPECKLE of a stripe job");
    expect_reg(`ASG_REG_CNT_CYCLES, 32'(last_job_cycles), "CNT_CYCLES of a stripe job");
    seen_passes.delete();
  endtask

  // MAIN
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    test_first_cycle();
    test_reset_transfer();
    test_back_to_back();
    test_reset_values();
    test_access_types();
    test_refusals();
    test_queue_and_active_set();
    test_reservation();
    test_abort();
    test_errors();
    test_idle_response();
    test_abort_order();
    test_drain_timeout();
    test_counters();
    test_speckle_counter();
    test_irq();
    test_stripe_table();
    test_stripe_refusals();
    test_stripe_passes();
    test_stripe_changeover();
    test_stripe_stops();
    test_stripe_abort_order();
    test_stripe_timeout();
    test_stripe_counters();
    test_stripe_short_passes();
    if (errors != 0) $error("tb_asg_regs: %0d errors", errors);
    else $display("PASS tb_asg_regs");
    $finish;
  end

endmodule
