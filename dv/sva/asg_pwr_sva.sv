// Clock enable and unit reset rules of asg_pwr.
`include "asg_defs.vh"

module asg_pwr_sva (
    input wire clk,
    input wire rst_n,
    input wire job_active,
    input wire unit_clear,
    input wire halted,
    input wire [`ASG_SPK_SIZE_W-1:0] par_spk_size,
    input wire m_axi_rvalid,
    input wire m_axi_bvalid,
    input wire enable_rd,
    input wire enable_warp,
    input wire enable_rcache,
    input wire enable_census,
    input wire enable_cost,
    input wire enable_sgm,
    input wire enable_select,
    input wire enable_post,
    input wire enable_spk,
    input wire enable_wr,
    input wire reset_tail_reg
);

  default clocking cb @(posedge clk);
  endclocking

  wire [9:0] enables = {
    enable_rd,
    enable_warp,
    enable_rcache,
    enable_census,
    enable_cost,
    enable_sgm,
    enable_select,
    enable_post,
    enable_spk,
    enable_wr
  };
  wire [7:0] core_enables = {
    enable_warp,
    enable_rcache,
    enable_census,
    enable_cost,
    enable_sgm,
    enable_select,
    enable_post,
    enable_spk
  };

  // CYCLES AFTER RESET, CLEAR AND RESPONSES
  logic       reset_cycle = 1'b1;  // the unit resets are low
  logic [1:0] rvalid_after = 2'b00;
  logic [1:0] bvalid_after = 2'b00;

  always @(posedge clk) begin
    reset_cycle  <= !rst_n || unit_clear;
    rvalid_after <= {rvalid_after[0], m_axi_rvalid};
    bvalid_after <= {bvalid_after[0], m_axi_bvalid};
  end

  // FORCED ON
  a_on_in_reset :
  assert property (!rst_n |-> &enables);
  a_on_in_clear :
  assert property (unit_clear |-> &enables);
  a_units_on_in_unit_reset :
  assert property (reset_cycle |-> &core_enables);

  // The managers take a response on the edge after the handshake, classify
  // it on the next and clear their event registers on the one after.
  a_rd_on_after_rvalid :
  assert property (disable iff (!rst_n) m_axi_rvalid |-> enable_rd ##1 enable_rd ##1 enable_rd);
  a_wr_on_after_bvalid :
  assert property (disable iff (!rst_n) m_axi_bvalid |-> enable_wr ##1 enable_wr ##1 enable_wr);

  // OFF WHEN PARKED
  // Outside reset, clear and the unit reset cycle, and without a job, only
  // the AXI managers may run, and only to take a response or while halted.
  a_core_off_when_idle :
  assert property (disable iff (!rst_n)
      !job_active && !unit_clear && !reset_cycle |-> core_enables == 8'd0);
  a_rd_off_when_idle :
  assert property (disable iff (!rst_n)
      !job_active && !unit_clear && !m_axi_rvalid && rvalid_after == 2'b00 && !halted &&
      !reset_tail_reg |-> !enable_rd);
  a_wr_off_when_idle :
  assert property (disable iff (!rst_n)
      !job_active && !unit_clear && !m_axi_bvalid && bvalid_after == 2'b00 && !halted &&
      !reset_tail_reg |-> !enable_wr);
  // The speckle filter runs only in jobs that turn it on
  a_spk_off_when_filter_off :
  assert property (disable iff (!rst_n)
      !unit_clear && !reset_cycle && (par_spk_size == '0) |-> !enable_spk);
  a_spk_on_when_filter_on :
  assert property (disable iff (!rst_n) job_active && (par_spk_size != '0) |-> enable_spk);
  a_tail_one_cycle :
  assert property (rst_n && reset_tail_reg |=> !reset_tail_reg || !rst_n);

endmodule

// The reset pins of the pipeline units, seen from the top.
module asg_unit_reset_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       unit_clear,
    input wire       job_start,
    input wire [9:0] unit_resets,
    input wire [9:0] unit_enables
);

  default clocking cb @(posedge clk);
  endclocking

  logic past_valid = 1'b0;
  logic expected = 1'b0;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    expected   <= rst_n && !unit_clear;
  end

  // Each unit takes its reset from a register, one cycle after rst_n or unit_clear
  a_unit_reset_registered :
  assert property (past_valid |-> unit_resets == {10{expected}})
  else
    $error(
        "unit resets 0x%03x, expected every bit %b", $sampled(unit_resets), $sampled(expected)
    );
  // The reset edge reaches every unit
  a_unit_clock_in_reset :
  assert property ((~unit_resets & ~unit_enables) == 10'd0)
  else
    $error(
        "unit resets 0x%03x with clock enables 0x%03x",
        $sampled(unit_resets),
        $sampled(unit_enables)
    );
  // The unit reset ends before any pass starts
  a_no_reset_at_start :
  assert property (disable iff (!rst_n) job_start |-> &unit_resets);

endmodule

bind asg_pwr asg_pwr_sva u_sva (.*);

bind asg_top asg_unit_reset_sva u_unit_reset_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_clear  (unit_clear),
    .job_start   (job_start),
    .unit_resets ({
      u_warp.rst_n,
      u_rcache_l.rst_n,
      u_rcache_r.rst_n,
      u_census_l.rst_n,
      u_census_r.rst_n,
      u_cost.rst_n,
      u_sgm.rst_n,
      u_select.rst_n,
      u_post.rst_n,
      u_spk.rst_n
    }),
    .unit_enables({
      u_pwr.enable_warp,
      u_pwr.enable_rcache,
      u_pwr.enable_rcache,
      u_pwr.enable_census,
      u_pwr.enable_census,
      u_pwr.enable_cost,
      u_pwr.enable_sgm,
      u_pwr.enable_select,
      u_pwr.enable_post,
      u_pwr.enable_spk
    })
);
