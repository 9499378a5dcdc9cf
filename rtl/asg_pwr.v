// Unit clock enables, unit clock gates and SECDED event summing.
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
    output wire                                       unit_rst_n,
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
  // with every job_clear, so asg_rd and asg_wr see theirs as well.
  wire enable_common = !rst_n || unit_clear || job_active;

  // The AXI managers also run in the first cycle after reset, so that their
  // ready outputs, which are registers, rise as reset ends.
  reg  reset_tail_reg;

  always @(posedge clk) begin
    reset_tail_reg <= !rst_n;
  end

  wire enable_rd = enable_common || reset_tail_reg || m_axi_rvalid || (|rvalid_tail_reg) ||
      halted;
  wire enable_warp = !rst_n || unit_clear || (job_active && par_rectify);
  wire enable_rcache = enable_common;
  wire enable_census = enable_common;
  wire enable_cost = enable_common;
  wire enable_sgm = enable_common;
  wire enable_select = enable_common;
  wire enable_post = enable_common;
  wire enable_spk = !rst_n || unit_clear || (job_active && (|par_spk_size));
  wire enable_wr = enable_common || reset_tail_reg || m_axi_bvalid || (|bvalid_tail_reg) ||
      halted;

  // UNIT RESET
  // The unit_clear pulse also resets the RAM wrappers of the pipeline units,
  // so that a read still in flight at the end of a job or pass cannot deliver
  // its word into the next one after the unit clock has stopped.
  assign unit_rst_n = rst_n & ~unit_clear;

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
  // A count is taken only in a cycle whose edge reaches the unit, because a
  // stopped unit holds its rvalid and would otherwise be counted every cycle.
  function [INC_W-1:0] gated;
    input [CNT_W-1:0] count;
    input enable;
    begin
      gated = enable ? {1'b0, count} : {INC_W{1'b0}};
    end
  endfunction

  // Census, cost, post and spk register their counts on their own clock.
  // Those registers are taken while the enable of the previous cycle shows
  // that they were loaded.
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
      loaded_census_reg <= enable_census;
      loaded_cost_reg   <= enable_cost;
      loaded_post_reg   <= enable_post;
      loaded_spk_reg    <= enable_spk;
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
