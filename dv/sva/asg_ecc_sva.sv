// SECDED event path from the line RAM units to the ECC increments.
`include "asg_defs.vh"

module asg_ecc_sva (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire                                       enable_census,
    input wire                                       enable_cost,
    input wire                                       enable_post,
    input wire                                       census_rst_n,
    input wire                                       cost_rst_n,
    input wire                                       post_rst_n,
    input wire [                 `ASG_ECC_CNT_W-1:0] census_l_corr,
    input wire [                 `ASG_ECC_CNT_W-1:0] census_l_uncorr,
    input wire [                 `ASG_ECC_CNT_W-1:0] census_r_corr,
    input wire [                 `ASG_ECC_CNT_W-1:0] census_r_uncorr,
    input wire [                 `ASG_ECC_CNT_W-1:0] cost_corr,
    input wire [                 `ASG_ECC_CNT_W-1:0] cost_uncorr,
    input wire                                       post_corr,
    input wire                                       post_uncorr,
    input wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_corr_inc,
    input wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_uncorr_inc
);

  localparam INC_W = `ASG_ECC_INC_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // DECODED EVENTS
  // Census, cost and post register their counts on their own clock, and
  // asg_pwr registers the increments once more. A read decoded in a cycle
  // whose edge reaches the unit must reach the increment exactly once, two
  // cycles later, whether the job goes on, ends, is cleared or is aborted,
  // and a stopped unit must add nothing. A read decoded in the unit's reset
  // cycle after a clear was cut by the clear and adds nothing either.
  wire              census_taken = enable_census && census_rst_n;
  wire              cost_taken = enable_cost && cost_rst_n;
  wire              post_taken = enable_post && post_rst_n;
  wire  [INC_W-1:0] pixline_corr = INC_W'(census_l_corr) + INC_W'(census_r_corr);
  wire  [INC_W-1:0] pixline_uncorr = INC_W'(census_l_uncorr) + INC_W'(census_r_uncorr);
  logic [INC_W-1:0] pixline_corr_q;
  logic [INC_W-1:0] pixline_uncorr_q;
  logic [INC_W-1:0] desc_corr_q;
  logic [INC_W-1:0] desc_uncorr_q;
  logic [INC_W-1:0] median_corr_q;
  logic [INC_W-1:0] median_uncorr_q;

  always_ff @(posedge clk) begin
    pixline_corr_q   <= census_taken ? pixline_corr : '0;
    pixline_uncorr_q <= census_taken ? pixline_uncorr : '0;
    desc_corr_q      <= cost_taken ? INC_W'(cost_corr) : '0;
    desc_uncorr_q    <= cost_taken ? INC_W'(cost_uncorr) : '0;
    median_corr_q    <= post_taken ? INC_W'(post_corr) : '0;
    median_uncorr_q  <= post_taken ? INC_W'(post_uncorr) : '0;
  end

  a_pixline_corr :
  assert property (##2 ecc_corr_inc[`ASG_RAM_CLASS_PIXLINE*INC_W+:INC_W] == $past(pixline_corr_q));
  a_pixline_uncorr :
  assert property (##2 ecc_uncorr_inc[`ASG_RAM_CLASS_PIXLINE*INC_W+:INC_W] == $past(pixline_uncorr_q));
  a_desc_corr :
  assert property (##2 ecc_corr_inc[`ASG_RAM_CLASS_DESC*INC_W+:INC_W] == $past(desc_corr_q));
  a_desc_uncorr :
  assert property (##2 ecc_uncorr_inc[`ASG_RAM_CLASS_DESC*INC_W+:INC_W] == $past(desc_uncorr_q));
  a_median_corr :
  assert property (##2 ecc_corr_inc[`ASG_RAM_CLASS_MEDIAN*INC_W+:INC_W] == $past(median_corr_q));
  a_median_uncorr :
  assert property (##2 ecc_uncorr_inc[`ASG_RAM_CLASS_MEDIAN*INC_W+:INC_W] == $past(median_uncorr_q));

endmodule

bind asg_top asg_ecc_sva u_ecc_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable_census  (u_pwr.enable_census),
    .enable_cost    (u_pwr.enable_cost),
    .enable_post    (u_pwr.enable_post),
    .census_rst_n   (u_census_l.rst_n && u_census_r.rst_n),
    .cost_rst_n     (u_cost.rst_n),
    .post_rst_n     (u_post.rst_n),
    .census_l_corr  (u_census_l.u_lines.corr_count),
    .census_l_uncorr(u_census_l.u_lines.uncorr_count),
    .census_r_corr  (u_census_r.u_lines.corr_count),
    .census_r_uncorr(u_census_r.u_lines.uncorr_count),
    .cost_corr      (u_cost.u_lines.corr_sum),
    .cost_uncorr    (u_cost.u_lines.uncorr_sum),
    .post_corr      (u_post.line_corr),
    .post_uncorr    (u_post.line_uncorr),
    .ecc_corr_inc   (ecc_corr_inc),
    .ecc_uncorr_inc (ecc_uncorr_inc)
);
