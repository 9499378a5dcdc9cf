// APB handshake, queue, record bookkeeping and pass sequence of asg_regs.
`include "asg_defs.vh"

module asg_regs_sva #(
    parameter MAX_WIDTH = 1024
) (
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
    input wire        unit_clear,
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
    input wire [ 3:0] record_status,
    input wire [ 7:0] record_tag,
    input wire        running,
    input wire        aborting,
    input wire        abort_done,
    input wire        rd_idle,
    input wire        wr_idle,
    input wire        rd_empty,
    input wire        cmd_abort,
    input wire        wr_done,
    input wire        pass_last,
    input wire        rd_bus_err,
    input wire        rd_prot_err,
    input wire        wr_bus_err,
    input wire        wr_prot_err,
    input wire [31:0] par_left_addr,
    input wire [31:0] par_right_addr,
    input wire [31:0] par_grid_addr,
    input wire [31:0] par_disp_addr,
    input wire [31:0] par_conf_addr,
    input wire [15:0] par_width,
    input wire [15:0] par_src_width,
    input wire [ 4:0] par_strip_last,
    input wire [10:0] par_core_first,
    input wire [15:0] par_core_width,
    input wire        par_pix12,
    input wire        par_rectify,
    input wire [31:0] job_left_addr,
    input wire [31:0] job_right_addr,
    input wire [31:0] job_grid_addr,
    input wire [31:0] job_disp_addr,
    input wire [31:0] job_conf_addr,
    input wire [15:0] job_width,
    input wire [ 7:0] job_pass,
    input wire [ 7:0] job_margin,
    input wire [15:0] par_height,
    input wire [ 7:0] par_ndisp,
    input wire [ 7:0] par_p2,
    input wire [31:0] cycles_value,
    input wire        wr_removed,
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
  // A pass after the first starts two cycles after the unit_clear that
  // ended the pass before, and no pass starts once the job has stopped.
  logic stopped;

  always @(posedge clk) begin
    if (!rst_n || job_clear) stopped <= 1'b0;
    else if (job_stop) stopped <= 1'b1;
  end

  a_pass_start_after_clear :
  assert property (disable iff (!rst_n) job_start && $past(job_active) |-> $past(unit_clear, 2));
  a_no_start_after_stop :
  assert property (disable iff (!rst_n) job_start |-> !stopped && !job_stop);
  a_clear_with_unit_clear :
  assert property (disable iff (!rst_n) job_clear |-> unit_clear);
  a_unit_clear_in_job :
  assert property (disable iff (!rst_n) unit_clear && !job_clear |-> job_active && !job_stop);
  a_unit_clear_reads_empty :
  assert property (disable iff (!rst_n) unit_clear && !job_clear |-> rd_empty ##1 rd_empty);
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
  assert property (disable iff (!rst_n) job_active && !unit_clear |=> $stable(
      {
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
        par_p2,
        par_pix12,
        par_rectify
      }
  ));

  // PASS GEOMETRY
  // Each pass is checked at its start against the pass procedure of the
  // job's W, PASS and MARGIN: input columns [a, e), core columns [c0, c1).
  int pass_count;
  int last_core_end;
  int width;
  int pass_columns;
  int margin_columns;
  int core_start;
  int input_start;
  int input_end;
  int core_end;
  int bytes;
  bit stripe;

  assign width = int'(job_width);
  assign pass_columns = 16 * int'(job_pass);
  assign margin_columns = 16 * int'(job_margin);
  assign stripe = width > MAX_WIDTH;
  assign core_start = int'(par_conf_addr - job_conf_addr);
  assign input_start = core_start - int'(par_core_first);
  assign input_end = input_start + int'(par_width);
  assign core_end = core_start + int'(par_core_width);
  assign bytes = par_pix12 ? 2 : 1;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      pass_count    <= 0;
      last_core_end <= 0;
    end else if (job_start) begin
      pass_count    <= pass_count + 1;
      last_core_end <= core_end;
    end
  end

  a_pass_source_width :
  assert property (disable iff (!rst_n) job_start |-> par_src_width == job_width);
  a_pass_addresses :
  assert property (disable iff (!rst_n) job_start |->
      par_disp_addr == job_disp_addr + 32'(2 * core_start) &&
      par_left_addr == job_left_addr + (par_rectify ? 32'd0 : 32'(bytes * input_start)) &&
      par_right_addr == job_right_addr + (par_rectify ? 32'd0 : 32'(bytes * input_start)) &&
      par_grid_addr == job_grid_addr + 32'(input_start / 2));
  a_pass_strip_last :
  assert property (disable iff (!rst_n) job_start |->
      int'(par_strip_last) == (bytes * (input_end - 1)) / 128);
  a_pass_inside :
  assert property (disable iff (!rst_n) job_start |->
      input_start >= 0 && input_start % 16 == 0 && input_start <= core_start &&
      core_start < core_end && core_end <= input_end && input_end <= width &&
      int'(par_width) <= MAX_WIDTH);
  a_single_pass :
  assert property (disable iff (!rst_n) job_start && !stripe |->
      input_start == 0 && core_start == 0 && input_end == width && core_end == width);
  a_first_pass :
  assert property (disable iff (!rst_n) job_start && stripe && pass_count == 0 |->
      input_start == 0 && core_start == 0 && input_end == pass_columns &&
      core_end == pass_columns - margin_columns);
  a_next_pass :
  assert property (disable iff (!rst_n) job_start && stripe && pass_count > 0 |->
      last_core_end < width && core_start == last_core_end &&
      input_start == core_start - margin_columns &&
      input_end == ((input_start + pass_columns < width) ? input_start + pass_columns : width) &&
      core_end == ((input_end == width) ? width : input_end - margin_columns));
  a_pass_limit :
  assert property (disable iff (!rst_n) job_start |-> pass_count < `ASG_PASSES_MAX);
  a_cores_tile :
  assert property (disable iff (!rst_n) record_push && job_clear && record_status ==
  `ASG_JOB_DONE
  |-> last_core_end == width);

  // JOB CYCLE COUNT
  // The count loaded into CNT_CYCLES is every job_active cycle before job_clear,
  // over every pass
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
    else removed_pixels <= removed_pixels + wr_removed;
  end

  a_speckle_in_job :
  assert property (disable iff (!rst_n) wr_removed |-> running);
  a_speckle_exact :
  assert property (disable iff (!rst_n) job_clear |-> speckle_value == removed_pixels + wr_removed);

  // ABORT PROGRESS
  // Once both units report idle, the abort is acknowledged within 10 cycles:
  // the status is decided three cycles after the abort, then CLEAR and one
  // aborted record per queued job.
  int idle_wait;

  always @(posedge clk) begin
    if (!rst_n || !aborting || abort_done || !rd_idle || !wr_idle) idle_wait <= 0;
    else idle_wait <= idle_wait + 1;
  end

  a_abort_ack :
  assert property (disable iff (!rst_n) idle_wait < 10);

  // END STATUS AGAINST AN ABORT
  // The order is that of the ports. asg_rd and asg_wr report a response two
  // cycles after its handshake as an error pulse or the rise of rd_idle, and
  // the last B response three cycles after as wr_done. So an abort with the
  // first error pulse of the job up to two cycles after it, or with the job's
  // end (wr_done of the last pass, past its start, and rd_idle, under
  // job_stop) up to two cycles after it or wr_done in the third cycle with
  // rd_idle in the second, came after the end and keeps it. An abort with no
  // such end is recorded as aborted, whatever arrives later. abort_age counts
  // from the first abort written while the job is active, 0 up to its cycle.
  // Before the abort the end takes wr_idle as well, as DRAIN does.
  //
  // An error pulse in the first RUN cycle comes from a response taken before
  // RUNNING rose, so it is left out. An abort in the LOAD cycle ends the job
  // aborted whatever came before it.
  int abort_age;
  bit last_started;
  bit error_in_time;
  bit done_in_time;
  bit error_seen;  // an error pulse that the job takes, at any age
  bit load_abort;
  bit rd_idle_past;
  bit active_past;
  wire in_job = job_active && !job_clear;
  wire first_run = job_start && !active_past;
  wire any_error = (rd_bus_err || rd_prot_err || wr_bus_err || wr_prot_err) && !first_run;
  wire writes_done = wr_done && pass_last && last_started;
  wire end_in_time = job_stop && writes_done && ((abort_age == 0) ? (rd_idle && wr_idle) :
      ((abort_age <= 2) ? rd_idle : ((abort_age == 3) && rd_idle_past)));

  always @(posedge clk) begin
    rd_idle_past <= rd_idle;
    active_past  <= job_active;
    if (!rst_n || job_clear) begin
      abort_age     <= 0;
      last_started  <= 1'b0;
      error_in_time <= 1'b0;
      done_in_time  <= 1'b0;
      error_seen    <= 1'b0;
      load_abort    <= 1'b0;
    end else begin
      if (abort_age > 0) abort_age <= abort_age + 1;
      else if (cmd_abort && in_job) abort_age <= 1;
      if (cmd_abort && running && !job_active) load_abort <= 1'b1;
      if (job_start && pass_last) last_started <= 1'b1;
      if (in_job && any_error) error_seen <= 1'b1;
      if (in_job && any_error && (abort_age <= 2)) error_in_time <= 1'b1;
      if (in_job && end_in_time) done_in_time <= 1'b1;
    end
  end

  a_record_decided :
  assert property (disable iff (!rst_n) record_push && job_clear |-> record_status != 4'd0);
  // Every end in time is seen by the third cycle of the abort, so an aborted
  // record of a job that took the abort while active comes later, unless a
  // drain timeout ended the job first.
  a_abort_keeps_end :
  assert property (disable iff (!rst_n)
      record_push && job_clear && record_status == `ASG_JOB_ABORTED |->
      !error_in_time && !done_in_time && (abort_age == 0 || abort_age > 3 || halted))
  else
    $error(
        "aborted record %0d cycles after the abort, error in time %b, end in time %b",
        $sampled(abort_age),
        $sampled(error_in_time),
        $sampled(done_in_time)
    );
  // The end kept is the one reached first, an error winning over an end in
  // the same cycle, and an error status needs an error pulse that the job took.
  a_error_kept :
  assert property (disable iff (!rst_n) record_push && job_clear && error_in_time |->
      record_status == `ASG_JOB_BUS_ERROR || record_status == `ASG_JOB_PROT_ERROR)
  else $error("record status %0d after an error in time", $sampled(record_status));
  a_done_kept :
  assert property (disable iff (!rst_n)
      record_push && job_clear && done_in_time && !error_in_time |->
      record_status == `ASG_JOB_DONE)
  else $error("record status %0d after the end in time", $sampled(record_status));
  a_error_status :
  assert property (disable iff (!rst_n) record_push && job_clear &&
      (record_status == `ASG_JOB_BUS_ERROR || record_status == `ASG_JOB_PROT_ERROR) |->
      error_seen)
  else $error("record status %0d with no error pulse in the job", $sampled(record_status));
  a_abort_decides :
  assert property (disable iff (!rst_n)
      record_push && job_clear && (abort_age > 0 || load_abort) && !error_in_time &&
      !done_in_time |-> record_status == `ASG_JOB_ABORTED)
  else
    $error("record status %0d after an abort with no end in time", $sampled(record_status));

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

bind asg_regs asg_regs_sva #(.MAX_WIDTH(MAX_WIDTH)) u_sva (.*);
