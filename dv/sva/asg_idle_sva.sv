// RAM selects, unit clock enables and word clock enables while the engine is idle.

// Engine state shared with the RAM checkers. The RAM wrappers run on gated
// clocks that stop while the engine is idle, so their checkers sample on the
// free clock published here. Outside asg_top nothing drives it and the RAM
// checkers stay silent.
package asg_idle_pkg;
  bit clk;
  bit idle;
  int rams = 0;  // RAM checkers elaborated
  int select_samples = 0;  // RAM selects checked while idle
  int flop_arrays = 0;  // gated flop arrays elaborated
  int gate_samples = 0;  // word and read clock enables checked while idle
endpackage

module asg_idle_sva (
    input wire clk,
    input wire rst_n,
    input wire queue_empty,
    input wire running,
    input wire job_clear,
    input wire halted,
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
    input wire enable_wr
);

  default clocking cb @(posedge clk);
  endclocking

  // ENGINE IDLE
  wire idle = rst_n && queue_empty && !running && !job_clear;

  assign asg_idle_pkg::clk  = clk;
  assign asg_idle_pkg::idle = idle;

  // The AXI managers also run in the first cycle after reset, to raise their
  // registered ready outputs. The pipeline units run in that cycle and in the
  // cycle after each job_clear, when their reset registers are low.
  logic reset_tail = 1'b1;
  logic clear_tail = 1'b0;
  always @(posedge clk) begin
    reset_tail <= !rst_n;
    clear_tail <= job_clear;
  end

  // The AXI managers run for two cycles after each response valid.
  logic [1:0] rvalid_tail = 2'b00;
  logic [1:0] bvalid_tail = 2'b00;
  always @(posedge clk) begin
    rvalid_tail <= {rvalid_tail[0], m_axi_rvalid};
    bvalid_tail <= {bvalid_tail[0], m_axi_bvalid};
  end

  logic job_seen = 1'b0;  // a job has ended since reset
  always @(posedge clk) begin
    if (!rst_n) job_seen <= 1'b0;
    else if (job_clear) job_seen <= 1'b1;
  end

  // UNIT CLOCKS OFF
  wire [6:0] core_enables = {
    enable_warp, enable_rcache, enable_census, enable_cost, enable_sgm, enable_select, enable_post
  };

  a_units_off_when_idle :
  assert property (idle && !reset_tail && !clear_tail |-> core_enables == 7'd0)
  else $error("unit clock enables 0x%02x while the engine is idle", $sampled(core_enables));
  a_spk_off_when_idle :
  assert property (idle && !reset_tail && !clear_tail |-> !enable_spk)
  else $error("asg_spk clock enabled while the engine is idle");

  // asg_rd and asg_wr may run to take a response that the bus offers while
  // the engine is idle, which can only be a stray one, and run throughout a
  // halt, when they wait for reset.
  a_rd_off_when_idle :
  assert property (idle && !reset_tail && !m_axi_rvalid && rvalid_tail == 2'b00 && !halted
                   |-> !enable_rd)
  else $error("asg_rd clock enabled while the engine is idle");
  a_wr_off_when_idle :
  assert property (idle && !reset_tail && !m_axi_bvalid && bvalid_tail == 2'b00 && !halted
                   |-> !enable_wr)
  else $error("asg_wr clock enabled while the engine is idle");

  // IDLE GAPS
  // Counted in procedural code as well, for simulators that do not run the
  // action blocks of cover properties.
  localparam int GAP = 16;

  int idle_cycles = 0;
  int idle_run = 0;
  int gaps_after_reset = 0;
  int gaps_between_jobs = 0;

  c_idle : cover property (idle);
  c_gap_after_reset : cover property ((idle && !job_seen) [* GAP] ##1 !queue_empty);
  c_gap_between_jobs : cover property ((idle && job_seen) [* GAP] ##1 !queue_empty);

  always @(posedge clk) begin
    if (idle) begin
      idle_cycles++;
      idle_run++;
    end else begin
      if (idle_run >= GAP && rst_n && !queue_empty) begin
        if (job_seen) gaps_between_jobs++;
        else gaps_after_reset++;
      end
      idle_run = 0;
    end
  end

  final
    $display(
        "idle check: %0d idle cycles, %0d RAM selects checked in %0d RAMs, %0d clock enables checked in %0d flop arrays, %0d gaps after reset and %0d between jobs",
        idle_cycles,
        asg_idle_pkg::select_samples,
        asg_idle_pkg::rams,
        asg_idle_pkg::gate_samples,
        asg_idle_pkg::flop_arrays,
        gaps_after_reset,
        gaps_between_jobs
    );

endmodule

module asg_ram_idle_sva (
    input wire select
);

  initial asg_idle_pkg::rams++;

  a_ram_off_when_idle :
  assert property (@(posedge asg_idle_pkg::clk) asg_idle_pkg::idle |-> !select)
  else $error("%m: RAM selected while the engine is idle");

  always @(posedge asg_idle_pkg::clk) begin
    if (asg_idle_pkg::idle) asg_idle_pkg::select_samples++;
  end

endmodule

// The gated flop arrays exist only on the synthesis path of the RAM wrappers.
// Each word clock gate and the read register gate must be closed while idle.
module asg_ram_flops_idle_sva #(
    parameter DEPTH = 64
) (
    input wire [DEPTH-1:0] word_enable,
    input wire             read_enable
);

  initial asg_idle_pkg::flop_arrays++;

  a_word_clocks_off_when_idle :
  assert property (@(posedge asg_idle_pkg::clk) asg_idle_pkg::idle |->
                   word_enable == '0 && !read_enable)
  else
    $error(
        "%m: word clock enables 0x%0h, read clock enable %b while the engine is idle",
        word_enable,
        read_enable
    );

  always @(posedge asg_idle_pkg::clk) begin
    if (asg_idle_pkg::idle) asg_idle_pkg::gate_samples += DEPTH + 1;
  end

endmodule

bind asg_top asg_idle_sva u_idle_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_empty  (u_regs.queue_empty),
    .running      (u_regs.running),
    .job_clear    (job_clear),
    .halted       (halted),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_bvalid (m_axi_bvalid),
    .enable_rd    (u_pwr.enable_rd),
    .enable_warp  (u_pwr.enable_warp),
    .enable_rcache(u_pwr.enable_rcache),
    .enable_census(u_pwr.enable_census),
    .enable_cost  (u_pwr.enable_cost),
    .enable_sgm   (u_pwr.enable_sgm),
    .enable_select(u_pwr.enable_select),
    .enable_post  (u_pwr.enable_post),
    .enable_spk   (u_pwr.enable_spk),
    .enable_wr    (u_pwr.enable_wr)
);

bind asg_ram_1p asg_ram_idle_sva u_idle_sva (.select(en));

bind asg_ram_2p asg_ram_idle_sva u_idle_sva (.select(wen | ren));

bind asg_ram_flops asg_ram_flops_idle_sva #(
    .DEPTH(DEPTH)
) u_idle_sva (
    .word_enable(word_enable),
    .read_enable(ren)
);
