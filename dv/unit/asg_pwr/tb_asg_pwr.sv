// Unit testbench of asg_pwr against a model of its unit resets, clock enables and ECC sums.
`timescale 1ns / 1ps
`include "asg_defs.vh"

module tb_asg_pwr;

  localparam CNT_W = `ASG_ECC_CNT_W;
  localparam INC_W = `ASG_ECC_INC_W;
  localparam CLASSES = `ASG_RAM_CLASSES;
  localparam JOBS = 400;
  localparam WATCHDOG = 200000;  // cycles for the whole run

  // SOURCES OF ECC COUNTS
  localparam RCACHE_L = 0;
  localparam RCACHE_R = 1;
  localparam CENSUS_L = 2;
  localparam CENSUS_R = 3;
  localparam COST = 4;
  localparam SGM = 5;
  localparam WARP = 6;
  localparam POST = 7;
  localparam SPK = 8;
  localparam SOURCES = 9;

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           job_active;
  logic                           unit_clear;
  logic                           halted;
  logic                           par_rectify;
  logic [  `ASG_SPK_SIZE_W-1:0]   par_spk_size;
  logic                           m_axi_rvalid;
  logic                           m_axi_bvalid;
  logic [            CNT_W-1:0]   corr_cnt     [SOURCES];
  logic [            CNT_W-1:0]   uncorr_cnt   [SOURCES];

  wire                            gclk_rd;
  wire                            gclk_warp;
  wire                            gclk_rcache_l;
  wire                            gclk_rcache_r;
  wire                            gclk_census;
  wire                            gclk_cost;
  wire                            gclk_sgm;
  wire                            gclk_select;
  wire                            gclk_post;
  wire                            gclk_spk;
  wire                            gclk_wr;
  wire  [                    9:0] unit_resets;
  wire  [CLASSES*INC_W-1:0]       ecc_corr_inc;
  wire  [CLASSES*INC_W-1:0]       ecc_uncorr_inc;

  always #5 clk = ~clk;

  asg_pwr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_active         (job_active),
      .unit_clear         (unit_clear),
      .halted             (halted),
      .par_rectify        (par_rectify),
      .par_spk_size       (par_spk_size),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_bvalid       (m_axi_bvalid),
      .gclk_rd            (gclk_rd),
      .gclk_warp          (gclk_warp),
      .gclk_rcache_l      (gclk_rcache_l),
      .gclk_rcache_r      (gclk_rcache_r),
      .gclk_census        (gclk_census),
      .gclk_cost          (gclk_cost),
      .gclk_sgm           (gclk_sgm),
      .gclk_select        (gclk_select),
      .gclk_post          (gclk_post),
      .gclk_spk           (gclk_spk),
      .gclk_wr            (gclk_wr),
      .warp_rst_n         (unit_resets[9]),
      .rcache_l_rst_n     (unit_resets[8]),
      .rcache_r_rst_n     (unit_resets[7]),
      .census_l_rst_n     (unit_resets[6]),
      .census_r_rst_n     (unit_resets[5]),
      .cost_rst_n         (unit_resets[4]),
      .sgm_rst_n          (unit_resets[3]),
      .select_rst_n       (unit_resets[2]),
      .post_rst_n         (unit_resets[1]),
      .spk_rst_n          (unit_resets[0]),
      .rcache_l_corr_cnt  (corr_cnt[RCACHE_L]),
      .rcache_l_uncorr_cnt(uncorr_cnt[RCACHE_L]),
      .rcache_r_corr_cnt  (corr_cnt[RCACHE_R]),
      .rcache_r_uncorr_cnt(uncorr_cnt[RCACHE_R]),
      .census_l_corr_cnt  (corr_cnt[CENSUS_L]),
      .census_l_uncorr_cnt(uncorr_cnt[CENSUS_L]),
      .census_r_corr_cnt  (corr_cnt[CENSUS_R]),
      .census_r_uncorr_cnt(uncorr_cnt[CENSUS_R]),
      .cost_corr_cnt      (corr_cnt[COST]),
      .cost_uncorr_cnt    (uncorr_cnt[COST]),
      .sgm_corr_cnt       (corr_cnt[SGM]),
      .sgm_uncorr_cnt     (uncorr_cnt[SGM]),
      .warp_corr_cnt      (corr_cnt[WARP]),
      .warp_uncorr_cnt    (uncorr_cnt[WARP]),
      .post_corr_cnt      (corr_cnt[POST]),
      .post_uncorr_cnt    (uncorr_cnt[POST]),
      .spk_corr_cnt       (corr_cnt[SPK]),
      .spk_uncorr_cnt     (uncorr_cnt[SPK]),
      .ecc_corr_inc       (ecc_corr_inc),
      .ecc_uncorr_inc     (ecc_uncorr_inc)
  );

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog expired");
    $finish;
  end

  // MODEL
  // Registers of the model, updated at each edge from the inputs of the
  // cycle that the edge ends. Until the first edge with rst_n low the model
  // is unknown and nothing is checked.
  logic       known = 1'b0;
  logic       reset_cycle;  // unit resets low
  logic       reset_tail;  // first cycle after rst_n low
  logic [1:0] rvalid_after;
  logic [1:0] bvalid_after;
  logic       loaded_census;
  logic       loaded_cost;
  logic       loaded_post;
  logic       loaded_spk;
  logic [CLASSES*INC_W-1:0] expected_corr;
  logic [CLASSES*INC_W-1:0] expected_uncorr;

  function automatic logic [10:0] enables();
    logic forced;
    logic core;
    forced = !rst_n || unit_clear;
    core = forced || reset_cycle;
    // rd, warp, rcache L, rcache R, census, cost, sgm, select, post, spk, wr
    return {
      forced || job_active || reset_tail || halted || m_axi_rvalid || (rvalid_after != 2'b00),
      core || (job_active && par_rectify),
      core || job_active,
      core || job_active,
      core || job_active,
      core || job_active,
      core || job_active,
      core || job_active,
      core || job_active,
      core || (job_active && (par_spk_size != '0)),
      forced || job_active || reset_tail || halted || m_axi_bvalid || (bvalid_after != 2'b00)
    };
  endfunction

  function automatic logic [INC_W-1:0] taken(input logic [CNT_W-1:0] count, input logic take);
    return take ? INC_W'(count) : '0;
  endfunction

  function automatic logic [CLASSES*INC_W-1:0] class_sums(input logic [CNT_W-1:0] counts[SOURCES],
                                                           input logic [10:0] enable);
    logic [CLASSES*INC_W-1:0] sums;
    sums = '0;
    sums[`ASG_RAM_CLASS_CACHE*INC_W+:INC_W] = taken(counts[RCACHE_L], enable[8]) +
        taken(counts[RCACHE_R], enable[8]);
    sums[`ASG_RAM_CLASS_PIXLINE*INC_W+:INC_W] = taken(counts[CENSUS_L], loaded_census) +
        taken(counts[CENSUS_R], loaded_census);
    sums[`ASG_RAM_CLASS_DESC*INC_W+:INC_W] = taken(counts[COST], loaded_cost);
    sums[`ASG_RAM_CLASS_PATH*INC_W+:INC_W] = taken(counts[SGM], enable[4]);
    sums[`ASG_RAM_CLASS_GRID*INC_W+:INC_W] = taken(counts[WARP], enable[9]);
    sums[`ASG_RAM_CLASS_MEDIAN*INC_W+:INC_W] = taken(counts[POST], loaded_post);
    sums[`ASG_RAM_CLASS_SPECKLE*INC_W+:INC_W] = taken(counts[SPK], loaded_spk);
    return sums;
  endfunction

  // CHECKS
  // Inputs change 1 ns after each edge. The unit resets and the increments
  // are checked just before the edge, the gated clocks in their high phase.
  integer errors = 0;
  integer checked = 0;
  integer cut_reads = 0;  // census, cost, post or spk counts held in a unit reset cycle

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", checked, what);
  endtask

  logic [10:0] expected_enables;
  wire  [10:0] gclks = {
    gclk_rd,
    gclk_warp,
    gclk_rcache_l,
    gclk_rcache_r,
    gclk_census,
    gclk_cost,
    gclk_sgm,
    gclk_select,
    gclk_post,
    gclk_spk,
    gclk_wr
  };

  always @(posedge clk) begin
    logic [10:0] enable;
    enable = enables();
    if (known) begin
      checked++;
      if (unit_resets !== {10{!reset_cycle}})
        fail($sformatf("unit resets %010b, expected all %b", unit_resets, !reset_cycle));
      if (ecc_corr_inc !== expected_corr || ecc_uncorr_inc !== expected_uncorr)
        fail($sformatf("ECC increments %h %h, expected %h %h", ecc_corr_inc, ecc_uncorr_inc,
                       expected_corr, expected_uncorr));
      if (reset_cycle && ((corr_cnt[CENSUS_L] | corr_cnt[CENSUS_R] | corr_cnt[COST] |
                           corr_cnt[POST] | corr_cnt[SPK]) != '0))
        cut_reads++;
    end
    expected_enables <= enable;
    expected_corr    <= rst_n ? class_sums(corr_cnt, enable) : '0;
    expected_uncorr  <= rst_n ? class_sums(uncorr_cnt, enable) : '0;
    loaded_census    <= rst_n && enable[6] && !reset_cycle;
    loaded_cost      <= rst_n && enable[5] && !reset_cycle;
    loaded_post      <= rst_n && enable[2] && !reset_cycle;
    loaded_spk       <= rst_n && enable[1] && !reset_cycle;
    rvalid_after     <= rst_n ? {rvalid_after[0], m_axi_rvalid} : 2'b00;
    bvalid_after     <= rst_n ? {bvalid_after[0], m_axi_bvalid} : 2'b00;
    reset_cycle      <= !rst_n || unit_clear;
    reset_tail       <= !rst_n;
    if (!rst_n) known <= 1'b1;
  end

  always @(posedge clk) begin
    #2;
    if (known && checked > 0 && gclks !== expected_enables)
      fail($sformatf("gated clocks %011b in the high phase, expected %011b", gclks,
                     expected_enables));
  end

  // STIMULUS
  // Engine-like control: jobs with changeovers, a clear with job_active low
  // (an abort in LOAD), halts, resets of two to four cycles in or between
  // jobs, responses in and out of jobs, and random counts in every cycle.
  task automatic cycle_inputs(input logic active, input logic clear);
    @(posedge clk);
    #1;
    job_active   = active;
    unit_clear   = clear;
    m_axi_rvalid = ($urandom_range(99) < (active ? 30 : 5));
    m_axi_bvalid = ($urandom_range(99) < (active ? 30 : 5));
    for (int s = 0; s < SOURCES; s++) begin
      corr_cnt[s]   = ($urandom_range(1) != 0) ? CNT_W'($urandom) : '0;
      uncorr_cnt[s] = ($urandom_range(3) == 0) ? CNT_W'($urandom) : '0;
    end
  endtask

  task automatic reset_for(input int cycles);
    @(posedge clk);
    #1;
    rst_n  = 1'b0;
    halted = 1'b0;
    repeat (cycles) cycle_inputs($urandom_range(1), $urandom_range(1));
    @(posedge clk);
    #1;
    rst_n      = 1'b1;
    job_active = 1'b0;
    unit_clear = 1'b0;
  endtask

  task automatic run_job();
    int passes;
    par_rectify  = $urandom_range(1);
    par_spk_size = ($urandom_range(1) != 0) ? $urandom_range(255) : 0;
    repeat ($urandom_range(2)) cycle_inputs(1'b0, 1'b0);
    // abort in LOAD: cleared without a start
    if ($urandom_range(9) == 0) begin
      cycle_inputs(1'b0, 1'b1);
      return;
    end
    passes = 1 + $urandom_range(2);
    for (int p = 0; p < passes; p++) begin
      repeat (3 + $urandom_range(30)) begin
        if ($urandom_range(299) == 0) begin
          reset_for(2 + $urandom_range(2));
          return;
        end
        cycle_inputs(1'b1, 1'b0);
      end
      if (p < passes - 1) begin
        cycle_inputs(1'b1, 1'b1);
        cycle_inputs(1'b1, 1'b0);
      end
    end
    cycle_inputs(1'b1, 1'b1);
    if ($urandom_range(19) == 0) halted = 1'b1;
  endtask

  initial begin
    rst_n        = 1'b0;
    job_active   = 1'b0;
    unit_clear   = 1'b0;
    halted       = 1'b0;
    par_rectify  = 1'b0;
    par_spk_size = '0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      corr_cnt[s]   = '0;
      uncorr_cnt[s] = '0;
    end
    reset_for(3);

    // a halted engine starts no job and only takes responses until reset
    for (int j = 0; j < JOBS; j++) begin
      if (halted) begin
        repeat (5 + $urandom_range(20)) cycle_inputs(1'b0, 1'b0);
        reset_for(2 + $urandom_range(2));
      end
      run_job();
      repeat ($urandom_range(12)) cycle_inputs(1'b0, 1'b0);
      if ($urandom_range(49) == 0) reset_for(2 + $urandom_range(2));
    end
    repeat (4) cycle_inputs(1'b0, 1'b0);

    // The run must have held counts in unit reset cycles, which no class takes
    if (cut_reads < 50) fail($sformatf("only %0d unit reset cycles with counts", cut_reads));
    $display("    %0d cycles checked, %0d unit reset cycles with counts", checked, cut_reads);
    if (errors != 0) begin
      $error("FAIL tb_asg_pwr: %0d errors", errors);
    end else begin
      $display("PASS tb_asg_pwr");
    end
    $finish;
  end

endmodule
