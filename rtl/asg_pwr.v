// Unit resets, clock enables and clock gates, and SECDED event summing.
`include "asg_defs.vh"

module asg_pwr (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       job_active,
    input  wire                                       unit_clear,
    input  wire                                       halted,
    input  wire                                       par_rectify,
    input  wire [                `ASG_SPK_SIZE_W-1:0] par_spk_size,
    input  wire                                       m_axi_rvalid,
    input  wire                                       m_axi_bvalid,
    output wire                                       gclk_rd,
    output wire                                       gclk_warp,
    output wire                                       gclk_rcache_l,
    output wire                                       gclk_rcache_r,
    output wire                                       gclk_census,
    output wire                                       gclk_cost,
    output wire                                       gclk_sgm,
    output wire                                       gclk_select,
    output wire                                       gclk_post,
    output wire                                       gclk_spk,
    output wire                                       gclk_wr,
    output wire                                       warp_rst_n,
    output wire                                       rcache_l_rst_n,
    output wire                                       rcache_r_rst_n,
    output wire                                       census_l_rst_n,
    output wire                                       census_r_rst_n,
    output wire                                       cost_rst_n,
    output wire                                       sgm_rst_n,
    output wire                                       select_rst_n,
    output wire                                       post_rst_n,
    output wire                                       spk_rst_n,
    input  wire [                 `ASG_ECC_CNT_W-1:0] rcache_l_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] rcache_l_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] rcache_r_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] rcache_r_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] census_l_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] census_l_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] census_r_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] census_r_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] cost_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] cost_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] sgm_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] sgm_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] warp_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] warp_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] post_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] post_uncorr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] spk_corr_cnt,
    input  wire [                 `ASG_ECC_CNT_W-1:0] spk_uncorr_cnt,
    output wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_corr_inc,
    output wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_uncorr_inc
);

  localparam CNT_W = `ASG_ECC_CNT_W;
  localparam INC_W = `ASG_ECC_INC_W;

  // UNIT RESETS
  // One register a unit instance, so that each unit's reset tree starts from
  // a flop at its own boundary and not from the rst_n port through a gate.
  // Each is low in the cycle after rst_n low or unit_clear high.
  reg warp_rst_n_reg;
  reg rcache_l_rst_n_reg;
  reg rcache_r_rst_n_reg;
  reg census_l_rst_n_reg;
  reg census_r_rst_n_reg;
  reg cost_rst_n_reg;
  reg sgm_rst_n_reg;
  reg select_rst_n_reg;
  reg post_rst_n_reg;
  reg spk_rst_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      warp_rst_n_reg     <= 1'b0;
      rcache_l_rst_n_reg <= 1'b0;
      rcache_r_rst_n_reg <= 1'b0;
      census_l_rst_n_reg <= 1'b0;
      census_r_rst_n_reg <= 1'b0;
      cost_rst_n_reg     <= 1'b0;
      sgm_rst_n_reg      <= 1'b0;
      select_rst_n_reg   <= 1'b0;
      post_rst_n_reg     <= 1'b0;
      spk_rst_n_reg      <= 1'b0;
    end else begin
      warp_rst_n_reg     <= !unit_clear;
      rcache_l_rst_n_reg <= !unit_clear;
      rcache_r_rst_n_reg <= !unit_clear;
      census_l_rst_n_reg <= !unit_clear;
      census_r_rst_n_reg <= !unit_clear;
      cost_rst_n_reg     <= !unit_clear;
      sgm_rst_n_reg      <= !unit_clear;
      select_rst_n_reg   <= !unit_clear;
      post_rst_n_reg     <= !unit_clear;
      spk_rst_n_reg      <= !unit_clear;
    end
  end

  assign warp_rst_n     = warp_rst_n_reg;
  assign rcache_l_rst_n = rcache_l_rst_n_reg;
  assign rcache_r_rst_n = rcache_r_rst_n_reg;
  assign census_l_rst_n = census_l_rst_n_reg;
  assign census_r_rst_n = census_r_rst_n_reg;
  assign cost_rst_n     = cost_rst_n_reg;
  assign sgm_rst_n      = sgm_rst_n_reg;
  assign select_rst_n   = select_rst_n_reg;
  assign post_rst_n     = post_rst_n_reg;
  assign spk_rst_n      = spk_rst_n_reg;

  wire warp_in_reset = !warp_rst_n_reg;
  wire rcache_in_reset = !rcache_l_rst_n_reg || !rcache_r_rst_n_reg;
  wire census_in_reset = !census_l_rst_n_reg || !census_r_rst_n_reg;
  wire cost_in_reset = !cost_rst_n_reg;
  wire sgm_in_reset = !sgm_rst_n_reg;
  wire select_in_reset = !select_rst_n_reg;
  wire post_in_reset = !post_rst_n_reg;
  wire spk_in_reset = !spk_rst_n_reg;

  // RESPONSE TAILS
  // asg_rd and asg_wr classify a response two edges after its handshake and
  // clear their event registers on the edge after that, so their clocks run
  // for two cycles after each valid. With a shorter tail an event register
  // would stay set on the stopped clock and asg_regs would count it in every
  // cycle.
  reg [1:0] rvalid_tail_reg;
  reg [1:0] bvalid_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_tail_reg <= 2'b00;
      bvalid_tail_reg <= 2'b00;
    end else begin
      rvalid_tail_reg <= {rvalid_tail_reg[0], m_axi_rvalid};
      bvalid_tail_reg <= {bvalid_tail_reg[0], m_axi_bvalid};
    end
  end

  // CLOCK ENABLES
  // Every enable is forced on in reset and in the unit_clear cycle, so that
  // each gated unit sees its synchronous reset and clear. unit_clear pulses
  // with every job_clear, so asg_rd and asg_wr see theirs as well. A pipeline
  // unit also runs in the cycle in which its reset register is low.
  wire enable_common = !rst_n || unit_clear || job_active;

  // The AXI managers also run in the first cycle after reset, so that their
  // ready outputs, which are registers, rise as reset ends.
  reg  reset_tail_reg;

  always @(posedge clk) begin
    reset_tail_reg <= !rst_n;
  end

  wire enable_rd = enable_common || reset_tail_reg || m_axi_rvalid || (|rvalid_tail_reg) ||
      halted;
  wire enable_warp = !rst_n || unit_clear || warp_in_reset || (job_active && par_rectify);
  wire enable_rcache = enable_common || rcache_in_reset;
  wire enable_census = enable_common || census_in_reset;
  wire enable_cost = enable_common || cost_in_reset;
  wire enable_sgm = enable_common || sgm_in_reset;
  wire enable_select = enable_common || select_in_reset;
  wire enable_post = enable_common || post_in_reset;
  wire enable_spk = !rst_n || unit_clear || spk_in_reset || (job_active && (|par_spk_size));
  wire enable_wr = enable_common || reset_tail_reg || m_axi_bvalid || (|bvalid_tail_reg) ||
      halted;

  // CLOCK GATES
  asg_clock_gate u_gate_rd (
      .clk (clk),
      .en  (enable_rd),
      .gclk(gclk_rd)
  );

  asg_clock_gate u_gate_warp (
      .clk (clk),
      .en  (enable_warp),
      .gclk(gclk_warp)
  );

  asg_clock_gate u_gate_rcache_l (
      .clk (clk),
      .en  (enable_rcache),
      .gclk(gclk_rcache_l)
  );

  asg_clock_gate u_gate_rcache_r (
      .clk (clk),
      .en  (enable_rcache),
      .gclk(gclk_rcache_r)
  );

  asg_clock_gate u_gate_census (
      .clk (clk),
      .en  (enable_census),
      .gclk(gclk_census)
  );

  asg_clock_gate u_gate_cost (
      .clk (clk),
      .en  (enable_cost),
      .gclk(gclk_cost)
  );

  asg_clock_gate u_gate_sgm (
      .clk (clk),
      .en  (enable_sgm),
      .gclk(gclk_sgm)
  );

  asg_clock_gate u_gate_select (
      .clk (clk),
      .en  (enable_select),
      .gclk(gclk_select)
  );

  asg_clock_gate u_gate_post (
      .clk (clk),
      .en  (enable_post),
      .gclk(gclk_post)
  );

  asg_clock_gate u_gate_spk (
      .clk (clk),
      .en  (enable_spk),
      .gclk(gclk_spk)
  );

  asg_clock_gate u_gate_wr (
      .clk (clk),
      .en  (enable_wr),
      .gclk(gclk_wr)
  );

  // SECDED EVENT SUMS
  // rcache, sgm and warp register their counts with a reset, and the last
  // edge before their clock stops is a unit reset edge, so those registers
  // read 0 while stopped. They are taken while the unit enable is high.
  function [INC_W-1:0] gated;
    input [CNT_W-1:0] count;
    input enable;
    begin
      gated = enable ? {1'b0, count} : {INC_W{1'b0}};
    end
  endfunction

  // Census, cost, post and spk load their count registers on every edge of
  // their clock, the first three without a reset. A count is taken only when
  // the edge that loaded it ran outside the unit reset. A word that a RAM
  // wrapper decodes in the reset cycle after a clear belongs to a read that
  // the clear cut, and no class counts it.
  reg loaded_census_reg;
  reg loaded_cost_reg;
  reg loaded_post_reg;
  reg loaded_spk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_census_reg <= 1'b0;
      loaded_cost_reg   <= 1'b0;
      loaded_post_reg   <= 1'b0;
      loaded_spk_reg    <= 1'b0;
    end else begin
      loaded_census_reg <= enable_census && !census_in_reset;
      loaded_cost_reg   <= enable_cost && !cost_in_reset;
      loaded_post_reg   <= enable_post && !post_in_reset;
      loaded_spk_reg    <= enable_spk && !spk_in_reset;
    end
  end

  wire [INC_W-1:0] cache_corr_sum = gated(
      rcache_l_corr_cnt, enable_rcache
  ) + gated(
      rcache_r_corr_cnt, enable_rcache
  );
  wire [INC_W-1:0] pixline_corr_sum = gated(
      census_l_corr_cnt, loaded_census_reg
  ) + gated(
      census_r_corr_cnt, loaded_census_reg
  );
  wire [INC_W-1:0] desc_corr_sum = gated(cost_corr_cnt, loaded_cost_reg);
  wire [INC_W-1:0] path_corr_sum = gated(sgm_corr_cnt, enable_sgm);
  wire [INC_W-1:0] grid_corr_sum = gated(warp_corr_cnt, enable_warp);
  wire [INC_W-1:0] median_corr_sum = gated(post_corr_cnt, loaded_post_reg);
  wire [INC_W-1:0] speckle_corr_sum = gated(spk_corr_cnt, loaded_spk_reg);

  wire [INC_W-1:0] cache_uncorr_sum = gated(
      rcache_l_uncorr_cnt, enable_rcache
  ) + gated(
      rcache_r_uncorr_cnt, enable_rcache
  );
  wire [INC_W-1:0] pixline_uncorr_sum = gated(
      census_l_uncorr_cnt, loaded_census_reg
  ) + gated(
      census_r_uncorr_cnt, loaded_census_reg
  );
  wire [INC_W-1:0] desc_uncorr_sum = gated(cost_uncorr_cnt, loaded_cost_reg);
  wire [INC_W-1:0] path_uncorr_sum = gated(sgm_uncorr_cnt, enable_sgm);
  wire [INC_W-1:0] grid_uncorr_sum = gated(warp_uncorr_cnt, enable_warp);
  wire [INC_W-1:0] median_uncorr_sum = gated(post_uncorr_cnt, loaded_post_reg);
  wire [INC_W-1:0] speckle_uncorr_sum = gated(spk_uncorr_cnt, loaded_spk_reg);

  // SECDED EVENT OUTPUTS
  // Registered, so that no unit count reaches the counter adds of asg_regs
  // in the cycle it leaves its unit
  reg [`ASG_RAM_CLASSES*INC_W-1:0] corr_inc_reg;
  reg [`ASG_RAM_CLASSES*INC_W-1:0] uncorr_inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_inc_reg   <= {(`ASG_RAM_CLASSES * INC_W) {1'b0}};
      uncorr_inc_reg <= {(`ASG_RAM_CLASSES * INC_W) {1'b0}};
    end else begin
      corr_inc_reg[`ASG_RAM_CLASS_CACHE*INC_W+:INC_W]     <= cache_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_PIXLINE*INC_W+:INC_W]   <= pixline_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_DESC*INC_W+:INC_W]      <= desc_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_PATH*INC_W+:INC_W]      <= path_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_GRID*INC_W+:INC_W]      <= grid_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_MEDIAN*INC_W+:INC_W]    <= median_corr_sum;
      corr_inc_reg[`ASG_RAM_CLASS_SPECKLE*INC_W+:INC_W]   <= speckle_corr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_CACHE*INC_W+:INC_W]   <= cache_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_PIXLINE*INC_W+:INC_W] <= pixline_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_DESC*INC_W+:INC_W]    <= desc_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_PATH*INC_W+:INC_W]    <= path_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_GRID*INC_W+:INC_W]    <= grid_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_MEDIAN*INC_W+:INC_W]  <= median_uncorr_sum;
      uncorr_inc_reg[`ASG_RAM_CLASS_SPECKLE*INC_W+:INC_W] <= speckle_uncorr_sum;
    end
  end

  assign ecc_corr_inc   = corr_inc_reg;
  assign ecc_uncorr_inc = uncorr_inc_reg;

endmodule
