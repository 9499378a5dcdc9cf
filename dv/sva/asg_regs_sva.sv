// APB handshake, queue and record bookkeeping of asg_regs.
`include "asg_defs.vh"

module asg_regs_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] s_apb_paddr,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire        irq,
    input wire        job_start,
    input wire        job_active,
    input wire        job_stop,
    input wire        job_clear,
    input wire        halted,
    input wire        accept,
    input wire        load,
    input wire        flush,
    input wire [ 2:0] queue_count,
    input wire        queue_empty,
    input wire        queue_full,
    input wire [ 3:0] compl_count,
    input wire        compl_empty,
    input wire        compl_full,
    input wire        compl_pop,
    input wire        record_push,
    input wire [ 7:0] record_tag,
    input wire        running,
    input wire        aborting,
    input wire        abort_done,
    input wire        rd_idle,
    input wire        wr_idle,
    input wire [31:0] par_disp_addr,
    input wire [15:0] par_width,
    input wire [15:0] par_height,
    input wire [ 7:0] par_ndisp,
    input wire [ 7:0] par_p2,
    input wire [31:0] cycles_value,
    input wire        spk_removed,
    input wire [31:0] speckle_value
);

  default clocking cb @(posedge clk);
  endclocking

  // RESET
  a_pready_low_in_reset :
  assert property (!rst_n |=> !s_apb_pready);
  a_irq_low_in_reset :
  assert property (!rst_n |=> !irq);
  a_pready_after_reset :
  assert property (disable iff (!rst_n) $past(rst_n) |-> s_apb_pready);

  // APB HANDSHAKE
  a_enable_needs_select :
  assert property (disable iff (!rst_n) s_apb_penable |-> s_apb_psel);
  a_setup_then_access :
  assert property (disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  a_access_ends :
  assert property (disable iff (!rst_n) s_apb_penable && s_apb_pready |=> !s_apb_penable);
  a_access_stable :
  assert property (disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));
  a_slverr_in_access :
  assert property (disable iff (!rst_n) s_apb_pslverr |-> s_apb_psel && s_apb_penable);
  a_prdata_idle_zero :
  assert property (disable iff (!rst_n) !(s_apb_psel && s_apb_penable && !s_apb_pwrite) |-> s_apb_prdata == 32'd0);

  // QUEUE AND COMPLETION FIFO
  a_queue_no_overflow :
  assert property (disable iff (!rst_n) !(accept && queue_full));
  a_queue_no_underflow :
  assert property (disable iff (!rst_n) !((load || flush) && queue_empty));
  a_queue_single_pop :
  assert property (disable iff (!rst_n) !(load && flush));
  a_compl_no_overflow :
  assert property (disable iff (!rst_n) !(record_push && compl_full));
  a_compl_no_underflow :
  assert property (disable iff (!rst_n) !(compl_pop && compl_empty));
  a_reservation :
  assert property (disable iff (!rst_n) {1'b0, compl_count} + {2'b0, queue_count} + {4'b0, running} <= 5'd8);

  // JOB CONTROL
  a_no_start_while_running :
  assert property (disable iff (!rst_n) job_start |-> !$past(job_active));
  a_start_then_active :
  assert property (disable iff (!rst_n) job_start |-> job_active);
  a_clear_pulse :
  assert property (disable iff (!rst_n) job_clear |=> !job_clear);
  a_clear_after_stop :
  assert property (disable iff (!rst_n) job_clear |-> job_stop);
  a_no_load_while_aborting :
  assert property (disable iff (!rst_n) load |-> !aborting && !halted);
  a_halted_sticky :
  assert property (disable iff (!rst_n) halted |=> halted);
  a_params_stable :
  assert property (disable iff (!rst_n) job_active |=> job_start || $stable(
      {par_disp_addr, par_width, par_height, par_ndisp, par_p2}
  ));

  // JOB CYCLE COUNT
  // The count loaded into CNT_CYCLES is every job_active cycle before job_clear
  int unsigned active_cycles;

  always @(posedge clk) begin
    if (!rst_n || job_clear) active_cycles <= 0;
    else if (job_active) active_cycles <= active_cycles + 1;
  end

  a_cycles_exact :
  assert property (disable iff (!rst_n) job_clear |-> cycles_value == active_cycles);

  // JOB SPECKLE COUNT
  // Removed pixels arrive only while a job runs, and the count loaded into
  // CNT_SPECKLE at job_clear is every one of them, that cycle included
  int unsigned removed_pixels;

  always @(posedge clk) begin
    if (!rst_n || job_clear) removed_pixels <= 0;
    else removed_pixels <= removed_pixels + spk_removed;
  end

  a_speckle_in_job :
  assert property (disable iff (!rst_n) spk_removed |-> running);
  a_speckle_exact :
  assert property (disable iff (!rst_n) job_clear |-> speckle_value == removed_pixels + spk_removed);

  // ABORT PROGRESS
  // Once both units report idle, the abort is acknowledged within 8 cycles.
  int idle_wait;

  always @(posedge clk) begin
    if (!rst_n || !aborting || abort_done || !rd_idle || !wr_idle) idle_wait <= 0;
    else idle_wait <= idle_wait + 1;
  end

  a_abort_ack :
  assert property (disable iff (!rst_n) idle_wait < 8);

  // ONE RECORD PER ACCEPTED JOB, IN ACCEPTANCE ORDER
  // Jobs accepted and not yet recorded are exactly the queued and the
  // running ones, and tags are handed out and recorded in sequence.
  int unsigned accepted_jobs;
  int unsigned recorded_jobs;
  int unsigned read_records;

  wire completion_read = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
      (s_apb_paddr == `ASG_REG_COMPLETION) && s_apb_prdata[31];

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted_jobs <= 0;
      recorded_jobs <= 0;
      read_records  <= 0;
    end else begin
      accepted_jobs <= accepted_jobs + accept;
      recorded_jobs <= recorded_jobs + record_push;
      read_records  <= read_records + completion_read;
    end
  end

  a_outstanding_jobs :
  assert property (disable iff (!rst_n) accepted_jobs - recorded_jobs == queue_count + running);
  a_record_order :
  assert property (disable iff (!rst_n) record_push |-> record_tag == recorded_jobs[7:0]);
  a_unread_records :
  assert property (disable iff (!rst_n) recorded_jobs - read_records == compl_count);
  a_completion_order :
  assert property (disable iff (!rst_n) completion_read |-> s_apb_prdata[7:0] == read_records[7:0]);

endmodule

bind asg_regs asg_regs_sva u_sva (.*);
