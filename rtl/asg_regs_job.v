// Job sequencer: start, passes, end, drain, clear, abort flush and halt.
`include "asg_defs.vh"

module asg_regs_job (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        queue_empty,
    input  wire        abort_request,
    input  wire        wr_done,
    input  wire        wr_pass_done,
    input  wire        pass_last,
    input  wire        next_ready,
    input  wire        rd_idle,
    input  wire        rd_empty,
    input  wire        wr_idle,
    input  wire        rd_resp,
    input  wire        wr_resp,
    input  wire        rd_bus_err,
    input  wire        rd_prot_err,
    input  wire        wr_bus_err,
    input  wire        wr_prot_err,
    input  wire        memerr_event,
    input  wire        wr_removed,
    output wire        job_start,
    output wire        job_active,
    output wire        job_stop,
    output wire        job_clear,
    output wire        unit_clear,
    output wire        advance,
    output wire        halted,
    output wire        aborting,
    output wire        running,
    output wire        load,
    output wire        flush,
    output wire        record_push,
    output wire [ 3:0] record_status,
    output wire        record_memerr,
    output wire        abort_done,
    output wire        error_event,
    output wire        halt_event,
    output wire        cycles_update,
    output wire [31:0] cycles_value,
    output wire [31:0] speckle_value
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] IDLE = 3'd0;
  localparam [STATE_W-1:0] LOAD = 3'd1;
  localparam [STATE_W-1:0] RUN = 3'd2;
  localparam [STATE_W-1:0] DRAIN = 3'd3;
  localparam [STATE_W-1:0] CLEAR = 3'd4;
  localparam [STATE_W-1:0] SEAM = 3'd5;
  localparam [STATE_W-1:0] SEAM_CLEAR = 3'd6;
  localparam [STATE_W-1:0] SEAM_LOAD = 3'd7;

  localparam [3:0] UNDECIDED = 4'd0;
  localparam TIMEOUT = `ASG_DRAIN_TIMEOUT;
  localparam TIMER_W = $clog2(TIMEOUT + 1);
  // Cycles from an abort to its decision: wr_done rises three cycles after
  // the last B handshake.
  localparam [1:0] ABORT_DUE = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [3:0] status_reg;
  reg [3:0] status_next;
  reg started_reg;
  reg start_pulse_reg;
  reg seam_start_reg;
  reg aborting_reg;
  reg halted_reg;
  reg [1:0] abort_age_reg;
  reg last_run_reg;
  reg reads_idle_reg;
  reg job_stop_reg;
  reg job_clear_reg;
  reg unit_clear_reg;
  reg memerr_reg;
  reg [TIMER_W-1:0] quiet_cycles_reg;
  reg [31:0] job_cycles_reg;
  reg [31:0] job_speckle_reg;

  // RESPONSE EVENTS
  wire prot_error = rd_prot_err || wr_prot_err;
  wire bus_error = rd_bus_err || wr_bus_err;
  wire any_error = prot_error || bus_error;
  wire [3:0] error_status = prot_error ? `ASG_JOB_PROT_ERROR : `ASG_JOB_BUS_ERROR;
  wire units_idle = rd_idle && wr_idle;
  wire response = rd_resp || wr_resp;
  wire in_pass = (state_reg == RUN) || (state_reg == DRAIN) || (state_reg == SEAM) ||
      (state_reg == SEAM_CLEAR) || (state_reg == SEAM_LOAD);

  // DRAIN TIMEOUT
  // Counts drain cycles without any response while a burst is outstanding.
  // The wait for the reads at the end of a pass counts the same way.
  wire               drain_quiet = ((state_reg == DRAIN) && !response && !units_idle) ||
      ((state_reg == SEAM) && !response && !rd_empty);
  wire drain_timeout = drain_quiet && (quiet_cycles_reg == TIMEOUT - 1);

  // PASS ENDS
  // Only the last pass ends the job. The done flags of the pass before may
  // still be high in the start cycle of the next pass, so that cycle is
  // not looked at.
  wire seam_starting = start_pulse_reg && seam_start_reg;
  wire job_done = wr_done && pass_last && !seam_starting;
  wire pass_done = wr_pass_done && !pass_last && !seam_starting;

  // ABORT DECISION
  // An abort stops the job at once, in DRAIN, but its status waits for every
  // response that met the ports in the cycle of the ABORT access phase or
  // before. asg_rd and asg_wr take a response into their input register and
  // classify it in the next cycle, so an error pulse and the rise of rd_idle
  // come two cycles after the handshake, and wr_done, behind the outstanding
  // count, three cycles after the last B response. The abort is decided in
  // its third cycle: an error pulse up to the second decides the status, and
  // the job is done when wr_done of its last pass is high and rd_idle was
  // high the cycle before. A wr_done seen in SEAM_LOAD or in the first RUN
  // cycle of a pass may still be the pass before's, so it counts only after
  // a RUN cycle of the last pass.
  wire abort_waits = (abort_age_reg != 2'd0);
  wire abort_due = (abort_age_reg == ABORT_DUE);
  wire abort_starts = abort_request && !abort_waits && (status_reg == UNDECIDED) && in_pass;
  wire error_counts = any_error && !abort_due;
  wire writes_done = wr_done && last_run_reg;
  wire reads_done = abort_due ? reads_idle_reg : rd_idle;
  wire end_reached = reads_done && (abort_waits ? writes_done : wr_idle);

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_cycles_reg <= {TIMER_W{1'b0}};
    end else if (drain_quiet) begin
      quiet_cycles_reg <= quiet_cycles_reg + 1'b1;
    end else begin
      quiet_cycles_reg <= {TIMER_W{1'b0}};
    end
  end

  // NEXT STATE AND END STATUS
  // An error or an abort decides the status only while it is undecided, so
  // the first end reached is kept. A job left by wr_done is done only once
  // no burst is outstanding, and errors in that drain still count as its end.
  // An abort goes to DRAIN with the status undecided, and DRAIN decides it.
  wire flush_mode = aborting_reg || halted_reg;
  wire may_load = !flush_mode && !abort_request && !queue_empty;

  always @(*) begin
    state_next  = state_reg;
    status_next = status_reg;
    case (state_reg)
      IDLE: begin
        if (may_load) begin
          state_next = LOAD;
        end
      end

      LOAD: begin
        if (abort_request) begin
          state_next  = CLEAR;
          status_next = `ASG_JOB_ABORTED;
        end else begin
          state_next = RUN;
        end
      end

      RUN: begin
        if (any_error) begin
          state_next  = DRAIN;
          status_next = error_status;
        end else if (job_done || abort_request) begin
          state_next = DRAIN;
        end else if (pass_done) begin
          state_next = SEAM;
        end
      end

      // The caches are cleared between passes and asg_rd is not, so every
      // read must be answered and every word handed over first. Writes of
      // the pass before drain under the next one.
      SEAM: begin
        if (any_error) begin
          state_next  = DRAIN;
          status_next = error_status;
        end else if (abort_request) begin
          state_next = DRAIN;
        end else if (rd_empty && next_ready) begin
          state_next = SEAM_CLEAR;
        end else if (drain_timeout) begin
          state_next  = CLEAR;
          status_next = `ASG_JOB_ABORTED;
        end
      end

      SEAM_CLEAR, SEAM_LOAD: begin
        if (any_error) begin
          state_next  = DRAIN;
          status_next = error_status;
        end else if (abort_request) begin
          state_next = DRAIN;
        end else begin
          state_next = (state_reg == SEAM_CLEAR) ? SEAM_LOAD : RUN;
        end
      end

      // An error pulse in the decision cycle of an abort met the ports after
      // it, so it no longer counts, and the job waits for the decision even
      // with its units idle.
      DRAIN: begin
        if (status_reg == UNDECIDED) begin
          if (error_counts) begin
            status_next = error_status;
          end else if (end_reached) begin
            status_next = `ASG_JOB_DONE;
          end else if (abort_due) begin
            status_next = `ASG_JOB_ABORTED;
          end
        end
        if (units_idle && (status_next != UNDECIDED)) begin
          state_next = CLEAR;
        end else if (drain_timeout) begin
          state_next = CLEAR;
          if (status_reg == UNDECIDED && !any_error) begin
            status_next = `ASG_JOB_ABORTED;
          end
        end
      end

      CLEAR: begin
        state_next  = IDLE;
        status_next = UNDECIDED;
      end
    endcase
  end

  wire error_decided = (status_reg == UNDECIDED) && error_counts && in_pass;
  wire pass_start = ((state_reg == LOAD) || (state_reg == SEAM_LOAD)) && (state_next == RUN);

  // SEQUENCER REGISTERS
  wire flush_pop = (state_reg == IDLE) && flush_mode && !queue_empty;
  wire abort_ack = (state_reg == IDLE) && aborting_reg && queue_empty;
  // With nothing running or queued an abort has no record to wait for, so it
  // is acknowledged at once and ABORTING never rises.
  wire abort_now = abort_request && (state_reg == IDLE) && !aborting_reg && queue_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= IDLE;
      status_reg      <= UNDECIDED;
      started_reg     <= 1'b0;
      start_pulse_reg <= 1'b0;
      seam_start_reg  <= 1'b0;
      aborting_reg    <= 1'b0;
      halted_reg      <= 1'b0;
    end else begin
      state_reg       <= state_next;
      status_reg      <= status_next;
      start_pulse_reg <= pass_start;
      seam_start_reg  <= (state_reg == SEAM_LOAD);

      if ((state_reg == LOAD) && (state_next == RUN)) begin
        started_reg <= 1'b1;
      end else if (state_reg == CLEAR) begin
        started_reg <= 1'b0;
      end

      if (abort_request && !abort_now) begin
        aborting_reg <= 1'b1;
      end else if (abort_ack) begin
        aborting_reg <= 1'b0;
      end

      if (drain_timeout) begin
        halted_reg <= 1'b1;
      end
    end
  end

  // The age stays at the decision cycle until CLEAR. Only the status of the
  // running job waits, so a second abort changes nothing.
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_age_reg  <= 2'd0;
      last_run_reg   <= 1'b0;
      reads_idle_reg <= 1'b1;
    end else begin
      reads_idle_reg <= rd_idle;
      if (state_reg == CLEAR) begin
        abort_age_reg <= 2'd0;
        last_run_reg  <= 1'b0;
      end else begin
        if (abort_starts) begin
          abort_age_reg <= 2'd1;
        end else if (abort_waits && !abort_due) begin
          abort_age_reg <= abort_age_reg + 1'b1;
        end
        if ((state_reg == RUN) && pass_last) begin
          last_run_reg <= 1'b1;
        end
      end
    end
  end

  // UNIT CONTROL REGISTERS
  // Loaded from the next state, so each equals the decode of the current
  // state, and the paths into asg_pwr and the units start at a flop.
  always @(posedge clk) begin
    if (!rst_n) begin
      job_stop_reg   <= 1'b0;
      job_clear_reg  <= 1'b0;
      unit_clear_reg <= 1'b0;
    end else begin
      job_stop_reg   <= (state_next == DRAIN) || (state_next == CLEAR);
      job_clear_reg  <= (state_next == CLEAR);
      unit_clear_reg <= (state_next == CLEAR) || (state_next == SEAM_CLEAR);
    end
  end

  // MEMORY ERROR, CYCLE AND SPECKLE COUNTS OF THE RUNNING JOB
  wire        job_cycle = in_pass;
  wire [31:0] job_cycles_next;

  asg_regs_count #(
      .INC_W(1)
  ) u_count_cycles (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (job_cycles_reg),
      .increment (job_cycle),
      .count_next(job_cycles_next)
  );

  // A removed pixel accepted by asg_wr in the CLEAR cycle itself still counts,
  // so the job's end loads the next value of the count.
  wire [31:0] job_speckle_next;

  asg_regs_count #(
      .INC_W(1)
  ) u_count_speckle (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (job_speckle_reg),
      .increment (wr_removed),
      .count_next(job_speckle_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      memerr_reg      <= 1'b0;
      job_cycles_reg  <= 32'd0;
      job_speckle_reg <= 32'd0;
    end else if (state_reg == IDLE) begin
      memerr_reg      <= 1'b0;
      job_cycles_reg  <= 32'd0;
      job_speckle_reg <= 32'd0;
    end else begin
      memerr_reg      <= memerr_reg || memerr_event;
      job_cycles_reg  <= job_cycles_next;
      job_speckle_reg <= job_speckle_next;
    end
  end

  // OUTPUTS
  assign job_start     = start_pulse_reg;
  assign job_active    = started_reg;
  assign job_stop      = job_stop_reg;
  assign job_clear     = job_clear_reg;
  assign unit_clear    = unit_clear_reg;
  assign advance       = (state_reg == SEAM_CLEAR) && (state_next == SEAM_LOAD);
  assign halted        = halted_reg;
  assign aborting      = aborting_reg;
  assign running       = (state_reg != IDLE);
  assign load          = (state_reg == IDLE) && may_load;
  assign flush         = flush_pop;

  assign record_push   = (state_reg == CLEAR) || flush_pop;
  assign record_status = (state_reg == CLEAR) ? status_reg : `ASG_JOB_ABORTED;
  assign record_memerr = (state_reg == CLEAR) && (memerr_reg || memerr_event);
  assign abort_done    = abort_ack || abort_now;
  assign error_event   = error_decided;
  assign halt_event    = drain_timeout;
  assign cycles_update = (state_reg == CLEAR);
  assign cycles_value  = job_cycles_reg;
  assign speckle_value = job_speckle_next;

endmodule
