// Random decision sequences for asg_spk_label_pool against a model of the pool.
`include "asg_secded.vh"

module tb_pool_bench #(
    parameter int MAX_WIDTH = 32,
    parameter int JOBS      = 24,
    parameter int SEED      = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int CW = $clog2(MAX_WIDTH);
  localparam int POOL = 2 * MAX_WIDTH + 64;
  localparam int EW = $clog2(POOL);
  localparam int STAMP_W = CW + 3;
  localparam int PEND_W = EW + STAMP_W;
  localparam int FREE_CODE_W = EW + `ASG_SECDED_CHECK_W(EW);
  localparam int PEND_CODE_W = PEND_W + `ASG_SECDED_CHECK_W(PEND_W);
  localparam int LOW = 8;
  localparam int MIN_WIDTH = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam int CLEAN = 0;
  localparam int CORRECTED = 1;
  localparam int DAMAGED = 2;

  // DUT
  logic          rst_n = 1'b0;
  logic          clear = 1'b0;
  logic [  CW:0] width = (CW + 1)'(MAX_WIDTH);
  logic          try_decide = 1'b0;
  logic          decide;
  logic          pixel = 1'b0;
  logic          want = 1'b0;
  logic          hand_v = 1'b0;
  logic [EW-1:0] hand_entry = '0;
  logic          push1_v = 1'b0;
  logic [EW-1:0] push1_entry = '0;
  logic          push2_v = 1'b0;
  logic [EW-1:0] push2_entry = '0;
  logic          grant;
  logic [EW-1:0] grant_entry;
  logic          hold;
  logic          flag_take;
  logic          flag_pend;
  logic [   1:0] corr_cnt;
  logic [   1:0] uncorr_cnt;
  logic [  EW:0] live_count;
  logic [  EW:0] free_count;
  logic [  EW:0] pend_count;

  // A slot that meets hold stays frozen until hold falls, as in the labeller.
  assign decide = try_decide && !hold;

  asg_spk_label_pool #(
      .MAX_WIDTH(MAX_WIDTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .width      (width),
      .decide     (decide),
      .pixel      (pixel),
      .want       (want),
      .hand_v     (hand_v),
      .hand_entry (hand_entry),
      .push1_v    (push1_v),
      .push1_entry(push1_entry),
      .push2_v    (push2_v),
      .push2_entry(push2_entry),
      .grant      (grant),
      .grant_entry(grant_entry),
      .hold       (hold),
      .flag_take  (flag_take),
      .flag_pend  (flag_pend),
      .corr_cnt   (corr_cnt),
      .uncorr_cnt (uncorr_cnt),
      .live_count (live_count),
      .free_count (free_count),
      .pend_count (pend_count)
  );

  // RANDOM NUMBERS
  // Own generator, so the sequence depends on the seed only.
  longint unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned span);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (span == 0) ? 0 : int'(rng_state % longint'(span));
  endfunction

  function automatic bit chance(input int pct);
    return rnd(100) < pct;
  endfunction

  // MODEL OF THE POOL
  // Written from the design note: entries from the counter first, then from
  // the free list in the order freed; pending words due two rows after their
  // push; damaged words dropped at a take or when they reach the pending
  // head, from the third labelled pixel after their push on.
  typedef struct {
    int entry;
    int status;
  } free_word_t;

  typedef struct {
    int entry;
    int stamp;
    int status;
  } pend_word_t;

  free_word_t free_list[$];
  pend_word_t pend_list[$];
  int counter;
  int pixels;
  int live;
  int free_writes;  // words written to the free list in the job
  int pend_writes;
  int regions[$];  // entries held by regions, free to hand or push

  function automatic int model_free();
    return POOL - counter + free_list.size();
  endfunction

  // Damage chosen for the words of a decision, by write order
  typedef struct {
    int free_pick;   // -1 none, 0 first free write, 1 second
    int free_flips;
    int pend_pick;
    int pend_flips;
  } damage_t;

  typedef struct {
    bit grant;
    int entry;
    bit flag_take;
    bit flag_pend;
    int corr;
    int uncorr;
  } outcome_t;

  // STATISTICS
  int stat_takes_list;
  int stat_refused_low;
  int stat_drop_one;
  int stat_drop_two;
  int stat_pend_drop;
  int stat_pend_corr;
  int stat_free_corr;
  int stat_due;
  int stat_hold;
  int stat_decisions;
  int stat_mid_clear;

  // Arms waiting for the negative edge of the first write cycle
  typedef struct {
    bit pend;
    int addr;
    longint unsigned mask;
  } arm_t;

  arm_t arms[$];
  bit arm_now;
  bit inject;  // damaged words in this job
  bit no_hold;  // hold must stay low in this job

  function automatic longint unsigned flip_mask(input int flips, input int code_w);
    longint unsigned mask = 0;
    int bit1 = rnd(code_w);
    int bit2;
    mask[bit1] = 1'b1;
    if (flips == 2) begin
      do bit2 = rnd(code_w); while (bit2 == bit1);
      mask[bit2] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int status_of(input int flips);
    return (flips == 0) ? CLEAN : (flips == 1) ? CORRECTED : DAMAGED;
  endfunction

  // One decision of the model, with the inputs the bench drives.
  function automatic outcome_t model_decide(input damage_t dmg);
    outcome_t   out;
    int         free_now = model_free();
    int         writes = 0;
    bit         leave = 1'b0;
    pend_word_t head;

    out = '{default: 0};

    // take
    out.grant = (free_now >= LOW) &&
        (counter < POOL || free_list[0].status != DAMAGED || free_list[1].status != DAMAGED);
    if (out.grant && counter < POOL) out.entry = counter;
    else if (out.grant)
      out.entry = (free_list[0].status != DAMAGED) ? free_list[0].entry : free_list[1].entry;
    if (want && free_now >= LOW && counter < POOL) begin
      counter++;
    end else if (want && free_now >= LOW) begin
      stat_takes_list++;
      if (free_list[0].status == DAMAGED) begin
        out.flag_take = 1'b1;
        out.uncorr++;
        void'(free_list.pop_front());
        stat_drop_one++;
        if (free_list[0].status == DAMAGED) begin
          out.uncorr++;
          void'(free_list.pop_front());
          stat_drop_two++;
        end else begin
          if (free_list[0].status == CORRECTED) out.corr++;
          void'(free_list.pop_front());
        end
      end else begin
        if (free_list[0].status == CORRECTED) out.corr++;
        void'(free_list.pop_front());
      end
      if (out.corr != 0) stat_free_corr++;
    end else if (want) begin
      stat_refused_low++;
    end
    if (want && out.grant) begin
      regions.push_back(out.entry);
      live++;
    end

    // due test of the pending head
    if (pixel && pend_list.size() > 0 && pixels - pend_list[0].stamp >= 3) begin
      head = pend_list[0];
      if (head.status == DAMAGED) begin
        leave = 1'b1;
        out.flag_pend = 1'b1;
        out.uncorr++;
        stat_pend_drop++;
      end else if (((pixels - head.stamp) % (1 << STAMP_W)) >= 2 * width) begin
        leave = 1'b1;
        stat_due++;
        if (head.status == CORRECTED) begin
          out.corr++;
          stat_pend_corr++;
        end
      end
      if (leave) begin
        void'(pend_list.pop_front());
        live--;
      end
    end

    // frees, hand-over first
    if (hand_v) begin
      add_free(int'(hand_entry), dmg, writes);
      live--;
    end
    if (leave && head.status != DAMAGED) add_free(head.entry, dmg, writes);

    // pushes
    writes = 0;
    if (push1_v) add_pend(int'(push1_entry), dmg, writes);
    if (push2_v) add_pend(int'(push2_entry), dmg, writes);
    if (pixel) pixels++;
    return out;
  endfunction

  function automatic void add_free(input int entry, input damage_t dmg, inout int writes);
    free_word_t word;
    word.entry  = entry;
    word.status = (dmg.free_pick == writes) ? status_of(dmg.free_flips) : CLEAN;
    if (dmg.free_pick == writes) begin
      arms.push_back('{1'b0, free_writes % POOL, flip_mask(dmg.free_flips, FREE_CODE_W)});
    end
    free_list.push_back(word);
    free_writes++;
    writes++;
  endfunction

  function automatic void add_pend(input int entry, input damage_t dmg, inout int writes);
    pend_word_t word;
    word.entry  = entry;
    word.stamp  = pixels;
    word.status = (dmg.pend_pick == writes) ? status_of(dmg.pend_flips) : CLEAN;
    if (dmg.pend_pick == writes) begin
      arms.push_back('{1'b1, pend_writes % POOL, flip_mask(dmg.pend_flips, PEND_CODE_W)});
    end
    pend_list.push_back(word);
    pend_writes++;
    writes++;
  endfunction

  function automatic void model_clear();
    free_list.delete();
    pend_list.delete();
    regions.delete();
    arms.delete();
    counter     = 0;
    pixels      = 0;
    live        = 0;
    free_writes = 0;
    pend_writes = 0;
  endfunction

  // STIMULUS SETTINGS OF A JOB
  int pixel_pct;
  int want_pct;
  int hand_pct_low;
  int hand_pct_high;
  int push_pct;
  int live_target;
  int gap_pct;
  int damage_pct;
  int double_pct;

  // Inputs of the next decision, drawn from the regions that hold entries
  function automatic int pick_region();
    int k = rnd(regions.size());
    int entry = regions[k];
    regions.delete(k);
    return entry;
  endfunction

  task automatic draw_decision();
    int hand_pct = (regions.size() > live_target) ? hand_pct_high : hand_pct_low;
    want    <= 1'b0;
    hand_v  <= 1'b0;
    push1_v <= 1'b0;
    push2_v <= 1'b0;
    if (chance(pixel_pct)) begin
      pixel <= 1'b1;
      want  <= chance(want_pct);
      if (regions.size() > 0 && chance(push_pct)) begin
        push1_v     <= 1'b1;
        push1_entry <= EW'(pick_region());
      end
      if (regions.size() > 0 && chance(push_pct)) begin
        push2_v     <= 1'b1;
        push2_entry <= EW'(pick_region());
      end
    end else begin
      pixel <= 1'b0;
    end
    if (regions.size() > 0 && chance(hand_pct)) begin
      hand_v     <= 1'b1;
      hand_entry <= EW'(pick_region());
    end
  endtask

  // DRIVER AND CHECKER
  // Each decision is drawn at the clock edge, held until it is decided, and
  // checked at the edge that ends its cycle. The outcome is checked in the
  // next cycle.
  int       to_decide;  // decisions left in the job
  int       wait_cycles;
  bit       decided_last;
  bit       expect_valid;
  outcome_t expect_out;
  int       expect_free;
  int       expect_pend;
  int       expect_live;
  bit       running = 1'b0;

  task automatic fail(input string what);
    $error("%s (MAX_WIDTH %0d, decision %0d)", what, MAX_WIDTH, stat_decisions);
    errors++;
  endtask

  always @(posedge clk) begin
    if (running && !clear) begin
      // outcome of the decision in the last cycle
      if (expect_valid) begin
        if (flag_take !== expect_out.flag_take) fail($sformatf("flag_take %b", flag_take));
        if (flag_pend !== expect_out.flag_pend) fail($sformatf("flag_pend %b", flag_pend));
        if (corr_cnt !== 2'(expect_out.corr))
          fail($sformatf("corr_cnt %0d, expected %0d", corr_cnt, expect_out.corr));
        if (uncorr_cnt !== 2'(expect_out.uncorr)) begin
          fail($sformatf("uncorr_cnt %0d, expected %0d", uncorr_cnt, expect_out.uncorr));
        end
        if (int'(free_count) != expect_free)
          fail($sformatf("free_count %0d, expected %0d", free_count, expect_free));
        if (int'(pend_count) != expect_pend)
          fail($sformatf("pend_count %0d, expected %0d", pend_count, expect_pend));
        if (int'(live_count) != expect_live)
          fail($sformatf("live_count %0d, expected %0d", live_count, expect_live));
      end else if (flag_take || flag_pend || corr_cnt != 0 || uncorr_cnt != 0) begin
        fail("outcome without a decision");
      end
      expect_valid = 1'b0;

      if (hold) begin
        stat_hold++;
        if (no_hold) fail("hold without a damaged word");
      end

      // decision of this cycle
      if (decide) begin
        damage_t  dmg;
        outcome_t out;
        dmg = '{-1, 0, -1, 0};
        if (inject && chance(damage_pct)) begin
          dmg.free_pick  = rnd(2);
          dmg.free_flips = chance(double_pct) ? 2 : 1;
        end
        if (inject && chance(damage_pct)) begin
          dmg.pend_pick  = rnd(2);
          dmg.pend_flips = chance(double_pct) ? 2 : 1;
        end
        out = model_decide(dmg);
        if (grant !== out.grant) begin
          fail($sformatf("grant %b, expected %b (FREE %0d)", grant, out.grant, expect_free));
        end else if (out.grant && grant_entry !== EW'(out.entry)) begin
          fail($sformatf("grant_entry %0d, expected %0d", grant_entry, out.entry));
        end
        expect_out   = out;
        expect_valid = 1'b1;
        expect_free  = model_free();
        expect_pend  = pend_list.size();
        expect_live  = live;
        arm_now      = 1'b1;
        stat_decisions++;
        to_decide--;
        try_decide <= 1'b0;
        decided_last = 1'b1;
      end else begin
        decided_last = 1'b0;
      end

      // next decision
      if (!try_decide || decide) begin
        if (to_decide > 0 && !decided_last) begin
          if (wait_cycles > 0) begin
            wait_cycles--;
          end else begin
            draw_decision();
            try_decide <= 1'b1;
            wait_cycles = chance(gap_pct) ? (chance(80) ? rnd(3) : rnd(40)) : 0;
          end
        end
      end
    end
  end

  // Flips are armed in the first write cycle after the decision, once the
  // writes of the decision before have landed.
  always @(negedge clk) begin
    if (arm_now && !clear) begin
      foreach (arms[k]) begin
        if (arms[k].pend) dut.u_pend.arm_flip(EW'(arms[k].addr), 1, PEND_CODE_W'(arms[k].mask));
        else dut.u_free.arm_flip(EW'(arms[k].addr), 1, FREE_CODE_W'(arms[k].mask));
      end
    end
    if (arm_now) arms.delete();
    arm_now = 1'b0;
  end

  // RAM ACCESS RULES
  // Every read address was written earlier in the job.
  bit free_written[POOL];
  bit pend_written[POOL];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      foreach (free_written[k]) free_written[k] = 1'b0;
      foreach (pend_written[k]) pend_written[k] = 1'b0;
    end else begin
      if (dut.free_ren && !free_written[dut.free_raddr_reg]) begin
        fail($sformatf("free-list read of word %0d before its write", dut.free_raddr_reg));
      end
      if (dut.pend_ren && !pend_written[dut.pend_raddr_reg]) begin
        fail($sformatf("pending read of word %0d before its write", dut.pend_raddr_reg));
      end
      if (dut.free_wen) free_written[dut.free_waddr_reg] = 1'b1;
      if (dut.pend_wen) pend_written[dut.pend_waddr_reg] = 1'b1;
    end
  end

  // JOBS
  task automatic run_job(input int kind, input int decisions);
    // kind 0: clean, 1: clean at the full rate, 2: damaged words, 3: low pool,
    // 4: most words damaged at the full rate, which drains the read-ahead
    width <= (CW + 1)'(MIN_WIDTH + rnd(MAX_WIDTH - MIN_WIDTH + 1));
    pixel_pct     = 85;
    want_pct      = 35;
    hand_pct_low  = 10;
    hand_pct_high = 60;
    push_pct      = 15;
    live_target   = 8 + rnd(MAX_WIDTH);
    gap_pct       = (kind == 1) ? 0 : 40;
    damage_pct    = (kind == 4) ? 90 : 25;
    double_pct    = (kind == 4) ? 90 : 50;
    inject        = (kind == 2 || kind == 4);
    no_hold       = !inject;
    if (kind == 4) begin
      gap_pct  = 0;
      want_pct = 70;
    end
    if (kind == 3) begin
      live_target   = POOL;
      hand_pct_low  = 3;
      hand_pct_high = 3;
      push_pct      = 4;
      want_pct      = 60;
    end
    model_clear();
    to_decide   = decisions;
    wait_cycles = 0;
    @(posedge clk);
    running <= 1'b1;
    while (to_decide > 0 || try_decide) @(posedge clk);
    // the job ends in the middle of the writes of the last decision now and then
    repeat (rnd(4)) @(posedge clk);
    running <= 1'b0;
    clear   <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    model_clear();
    expect_valid = 1'b0;
    @(posedge clk);
  endtask

  int unsigned seed_arg;

  initial begin
    done   = 1'b0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed_arg) << 20) ^ longint'(SEED);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int job = 0; job < JOBS; job++) begin
      run_job(job % 5, 600 + rnd(3000));
    end

    // every path of the pool was taken
    $display("MAX_WIDTH %0d: %0d decisions, %0d list takes, %0d refused below LOW", MAX_WIDTH,
             stat_decisions, stat_takes_list, stat_refused_low);
    $display("  dropped %0d first and %0d second free words, %0d corrected", stat_drop_one,
             stat_drop_two, stat_free_corr);
    $display("  %0d due pops, %0d pending words dropped, %0d corrected, %0d hold cycles", stat_due,
             stat_pend_drop, stat_pend_corr, stat_hold);
    if (stat_takes_list < 100 || stat_refused_low == 0 || stat_drop_one == 0 ||
        stat_drop_two == 0 || stat_free_corr == 0 || stat_due < 100 || stat_pend_drop == 0 ||
        stat_pend_corr == 0 || stat_hold == 0) begin
      fail("a case of the pool was not reached");
    end
    done = 1'b1;
  end

endmodule
