`include "asg_defs.vh"

module tb_cover #(
    parameter int MAX_WIDTH = 1024,
    parameter int MAX_DISP  = 128,
    parameter int LANES     = 16,
    parameter int SPK_ROWS  = 16
) (
    input logic                        clk,
    input logic                        rst_n,

    // APB4 completer
    input logic [                11:0] s_apb_paddr,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [                31:0] s_apb_pwdata,
    input logic [                 3:0] s_apb_pstrb,
    input logic [                31:0] s_apb_prdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,

    // AXI4 manager
    input logic [                 3:0] m_axi_awid,
    input logic [                31:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [                 7:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [                 1:0] m_axi_bresp,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic [                 3:0] m_axi_arid,
    input logic [                31:0] m_axi_araddr,
    input logic [                 7:0] m_axi_arlen,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic [                 3:0] m_axi_rid,
    input logic [                 1:0] m_axi_rresp,
    input logic                        m_axi_rlast,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,

    // active job
    input logic                        job_start,
    input logic                        job_active,
    input logic                        wr_pass_done,
    input logic [   `ASG_WIDTH_W-1:0]  par_core_width,
    input logic [   `ASG_WIDTH_W-1:0]  par_src_width,
    input logic [    `ASG_ADDR_W-1:0]  par_left_addr,
    input logic [  `ASG_STRIDE_W-1:0]  par_left_stride,
    input logic [  `ASG_STRIDE_W-1:0]  par_right_stride,
    input logic [   `ASG_WIDTH_W-1:0]  par_width,
    input logic [  `ASG_HEIGHT_W-1:0]  par_height,
    input logic [   `ASG_NDISP_W-1:0]  par_ndisp,
    input logic [     `ASG_PEN_W-1:0]  par_p1,
    input logic [     `ASG_PEN_W-1:0]  par_p2,
    input logic [   `ASG_SHIFT_W-1:0]  par_shift,
    input logic [     `ASG_WIN_W-1:0]  par_window,
    input logic                        par_pix12,
    input logic                        par_rectify,
    input logic [`ASG_SPK_SIZE_W-1:0]  par_spk_size,
    input logic [`ASG_SPK_DIFF_W-1:0]  par_spk_diff,

    // path gradients into the SGM unit
    input logic                        cost_valid,
    input logic                        cost_ready,
    input logic                        cost_first,
    input logic [   `ASG_GRADS_W-1:0]  cost_grads,

    // warped source coordinates
    input logic                        coord_l_valid,
    input logic                        coord_l_ready,
    input logic [   `ASG_COORD_W-1:0]  coord_l_sx,
    input logic [   `ASG_COORD_W-1:0]  coord_l_sy,
    input logic                        coord_r_valid,
    input logic                        coord_r_ready,
    input logic [   `ASG_COORD_W-1:0]  coord_r_sx,
    input logic [   `ASG_COORD_W-1:0]  coord_r_sy
);

  localparam int MIN_WIDTH = MAX_WIDTH < 64 ? MAX_WIDTH : 64;
  localparam int MAX_GROUPS = MAX_DISP / LANES;
  localparam int OUTSTANDING = `ASG_AXI_OUTSTANDING;
  localparam int BURST_BYTES = `ASG_AXI_MAX_BEATS * `ASG_AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int TABLE_STEPS = 128;  // adaptive P2 clamps the shifted gradient here

  // gradient classes
  localparam int GRAD_ZERO = 0;
  localparam int GRAD_HIDDEN = 1;  // non-zero, but shifted to zero
  localparam int GRAD_REDUCED = 2;
  localparam int GRAD_FLOOR = 3;  // clamped to the last table step

  // JOB PARAMETERS
  covergroup cg_job with function sample (
      int width,
      bit odd_stride,
      bit unaligned,
      int window,
      bit pix12,
      bit rectify,
      int groups
  );
    row_tail: coverpoint width % 8 {
      bins whole_beats = {0}; bins partial_beat = {[1:7]};
    }
    row_bursts: coverpoint width % BURST_BYTES {
      bins whole_bursts = {0}; bins partial_burst = {[1:BURST_BYTES-1]};
    }
    width_limit: coverpoint width {
      bins minimum = {MIN_WIDTH}; bins maximum = {MAX_WIDTH};
    }
    stride: coverpoint odd_stride {bins even = {0}; bins odd = {1};}
    base: coverpoint unaligned {bins aligned = {0}; bins unaligned = {1};}
    window_size: coverpoint window {bins one = {1}; bins three = {3}; bins five = {5};}
    pixel: coverpoint pix12 {bins bits8 = {0}; bins bits12 = {1};}
    mode: coverpoint rectify {bins bypass = {0}; bins rectified = {1};}
    lane_groups: coverpoint groups {
      bins one = {1}; bins two = {2}; bins full_range = {MAX_GROUPS};
    }
    pixel_mode: cross pixel, mode;
  endgroup

  // ADAPTIVE P2
  covergroup cg_gradient with function sample (
      int left,
      int upleft,
      int up,
      int upright,
      bit adaptive
  );
    grad_left: coverpoint left {
      bins zero = {GRAD_ZERO}; bins hidden = {GRAD_HIDDEN};
      bins reduced = {GRAD_REDUCED}; bins floor = {GRAD_FLOOR};
    }
    grad_upleft: coverpoint upleft {
      bins zero = {GRAD_ZERO}; bins hidden = {GRAD_HIDDEN};
      bins reduced = {GRAD_REDUCED}; bins floor = {GRAD_FLOOR};
    }
    grad_up: coverpoint up {
      bins zero = {GRAD_ZERO}; bins hidden = {GRAD_HIDDEN};
      bins reduced = {GRAD_REDUCED}; bins floor = {GRAD_FLOOR};
    }
    grad_upright: coverpoint upright {
      bins zero = {GRAD_ZERO}; bins hidden = {GRAD_HIDDEN};
      bins reduced = {GRAD_REDUCED}; bins floor = {GRAD_FLOOR};
    }
    penalty: coverpoint adaptive {bins p2_above_p1 = {1};}
    left_penalty: cross grad_left, penalty;
  endgroup

  // AXI BURSTS AND RESPONSES
  covergroup cg_read_burst with function sample (
      int client,
      int beats,
      bit page_end,
      int outstanding
  );
    source: coverpoint client {bins left = {0}; bins right = {1}; bins grid = {2};}
    length: coverpoint beats {
      bins single = {1}; bins short = {[2:15]}; bins full = {16};
    }
    boundary: coverpoint page_end {bins page_end = {1};}
    in_flight: coverpoint outstanding {bins some = {[1:OUTSTANDING-1]}; bins limit = {OUTSTANDING};}
  endgroup

  covergroup cg_write_burst with function sample (
      int plane,
      int beats,
      bit page_end,
      int outstanding
  );
    target: coverpoint plane {bins disparity = {0}; bins confidence = {1};}
    length: coverpoint beats {
      bins single = {1}; bins short = {[2:15]}; bins full = {16};
    }
    boundary: coverpoint page_end {bins page_end = {1};}
    in_flight: coverpoint outstanding {bins some = {[1:OUTSTANDING-1]}; bins limit = {OUTSTANDING};}
  endgroup

  covergroup cg_write_beat with function sample (logic [7:0] strobe);
    strobes: coverpoint strobe {bins full = {8'hFF}; bins partial = {[8'h01:8'hFE]};}
  endgroup

  covergroup cg_response with function sample (
      bit write,
      int response,
      bit reordered,
      bit interleaved
  );
    channel: coverpoint write {bins read = {0}; bins write = {1};}
    code: coverpoint response {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    channel_code: cross channel, code;
    order: coverpoint reordered {bins across_ids = {1};}
    beats: coverpoint interleaved {bins interleaved = {1};}
  endgroup

  // COMMANDS, ABORT AND RESET
  covergroup cg_command with function sample (logic [2:0] bits);
    command: coverpoint bits {
      bins submit = {3'b001}; bins abort = {3'b010}; bins submit_abort = {3'b011};
      bins clear_counters = {3'b100};
    }
  endgroup

  covergroup cg_abort with function sample (
      int reads,
      int writes,
      bit running
  );
    reads_in_flight: coverpoint reads {
      bins none = {0}; bins some = {[1:OUTSTANDING-1]}; bins limit = {OUTSTANDING};
    }
    writes_in_flight: coverpoint writes {
      bins none = {0}; bins some = {[1:OUTSTANDING-1]}; bins limit = {OUTSTANDING};
    }
    both_at_limit: coverpoint (reads == OUTSTANDING && writes == OUTSTANDING) {bins limit = {1};}
    job: coverpoint running {bins idle = {0}; bins running = {1};}
  endgroup

  covergroup cg_reset with function sample (
      int reads,
      int writes,
      bit running
  );
    reads_in_flight: coverpoint reads {bins some = {[1:OUTSTANDING]};}
    writes_in_flight: coverpoint writes {bins some = {[1:OUTSTANDING]};}
    job: coverpoint running {bins running = {1};}
  endgroup

  covergroup cg_reset_state with function sample (
      bit rectified,
      bit aborting,
      bit both_full
  );
    rectified_job: coverpoint rectified {bins running = {1};}
    abort_drain: coverpoint aborting {bins draining = {1};}
    both_at_limit: coverpoint both_full {bins limit = {1};}
  endgroup

  // REGISTER READS
  covergroup cg_status with function sample (logic [31:0] value);
    queued: coverpoint value[`ASG_STATUS_QUEUE_MSB:`ASG_STATUS_QUEUE_LSB] {
      bins empty = {0}; bins some = {[1:3]}; bins full = {4};
    }
    records: coverpoint value[`ASG_STATUS_COMPL_MSB:`ASG_STATUS_COMPL_LSB] {
      bins empty = {0}; bins some = {[1:7]}; bins full = {8};
    }
    running: coverpoint value[`ASG_STATUS_RUNNING] {bins running = {1};}
    aborting: coverpoint value[`ASG_STATUS_ABORTING] {bins aborting = {1};}
    halted: coverpoint value[`ASG_STATUS_HALTED] {bins halted = {1};}
  endgroup

  covergroup cg_refusal with function sample (logic [31:0] value);
    invalid: coverpoint value[`ASG_REFUSE_INVALID] {bins refused = {1};}
    queue_full: coverpoint value[`ASG_REFUSE_QUEUE_FULL] {bins refused = {1};}
    compl_full: coverpoint value[`ASG_REFUSE_COMPL_FULL] {bins refused = {1};}
    aborting: coverpoint value[`ASG_REFUSE_ABORTING] {bins refused = {1};}
    halted: coverpoint value[`ASG_REFUSE_HALTED] {bins refused = {1};}
    width: coverpoint value[`ASG_REFUSE_WIDTH] {bins refused = {1};}
    height: coverpoint value[`ASG_REFUSE_HEIGHT] {bins refused = {1};}
    disparity: coverpoint value[`ASG_REFUSE_DISP] {bins refused = {1};}
    penalty: coverpoint value[`ASG_REFUSE_PENALTY] {bins refused = {1};}
    window: coverpoint value[`ASG_REFUSE_WINDOW] {bins refused = {1};}
    align: coverpoint value[`ASG_REFUSE_ALIGN] {bins refused = {1};}
    stride: coverpoint value[`ASG_REFUSE_STRIDE] {bins refused = {1};}
  endgroup

  covergroup cg_completion with function sample (logic [31:0] value);
    status: coverpoint value[`ASG_COMPL_STATUS_MSB:`ASG_COMPL_STATUS_LSB] {
      bins done = {`ASG_JOB_DONE}; bins aborted = {`ASG_JOB_ABORTED};
      bins bus_error = {`ASG_JOB_BUS_ERROR}; bins prot_error = {`ASG_JOB_PROT_ERROR};
    }
    memerr: coverpoint value[`ASG_COMPL_MEMERR] {bins clean = {0}; bins flagged = {1};}
  endgroup

  covergroup cg_interrupt with function sample (logic [31:0] value);
    complete: coverpoint value[`ASG_IRQ_COMPLETE] {bins raised = {1};}
    abort_done: coverpoint value[`ASG_IRQ_ABORT_DONE] {bins raised = {1};}
    error: coverpoint value[`ASG_IRQ_ERROR] {bins raised = {1};}
    ecc: coverpoint value[`ASG_IRQ_ECC] {bins raised = {1};}
    halt: coverpoint value[`ASG_IRQ_HALT] {bins raised = {1};}
  endgroup

  covergroup cg_secded with function sample (
      int ram_class,
      bit uncorrectable
  );
    ram: coverpoint ram_class {
      bins cache = {`ASG_RAM_CLASS_CACHE}; bins pixel_lines = {`ASG_RAM_CLASS_PIXLINE};
      bins descriptor_lines = {`ASG_RAM_CLASS_DESC}; bins path_rows = {`ASG_RAM_CLASS_PATH};
      bins grid_rows = {`ASG_RAM_CLASS_GRID}; bins median_lines = {`ASG_RAM_CLASS_MEDIAN};
    }
    error: coverpoint uncorrectable {bins single = {0}; bins double = {1};}
    class_error: cross ram, error;
  endgroup

  // PATH-ROW BANKS
  // A read and a write of one path in the same cycle, in opposite parity banks.
  // The bank assertions of the row-path checker only bite in such cycles.
  covergroup cg_path_banks with function sample (
      logic [3:0] upleft,
      logic [3:0] up,
      logic [3:0] upright
  );
    upleft_path: coverpoint upleft {bins read0_write1 = {4'b0110}; bins read1_write0 = {4'b1001};}
    up_path: coverpoint up {bins read0_write1 = {4'b0110}; bins read1_write0 = {4'b1001};}
    upright_path: coverpoint upright {
      bins read0_write1 = {4'b0110}; bins read1_write0 = {4'b1001};
    }
  endgroup

  // RECTIFICATION
  covergroup cg_rectify with function sample (
      bit left_outside,
      bit right_outside,
      bit refetch
  );
    left_source: coverpoint left_outside {bins outside = {1};}
    right_source: coverpoint right_outside {bins outside = {1};}
    cache: coverpoint refetch {bins refetch = {1};}
  endgroup

  // SPECKLE FILTER
  // The filter holds SPK_ROWS + 4 rows, so once the disparity writes of a job reach
  // its last SPK_ROWS rows, every input row has been read and the held rows drain.
  covergroup cg_speckle_job with function sample (
      int size,
      int diff,
      int height,
      bit was_on
  );
    filter: coverpoint size != 0 {bins off = {0}; bins on = {1};}
    sequence_of_jobs: coverpoint {was_on, size != 0} {
      bins on_after_off = {2'b01}; bins off_after_on = {2'b10}; bins on_after_on = {2'b11};
    }
    area_limit: coverpoint size iff (size != 0) {
      bins one = {1}; bins middle = {[2:254]}; bins most = {255};
    }
    difference: coverpoint diff iff (size != 0) {
      bins zero = {0}; bins middle = {[1:254]}; bins most = {255};
    }
    minimum_height: coverpoint height iff (size != 0) {bins eight_rows = {8};}
    rows_over_limit: coverpoint height - SPK_ROWS iff (size != 0) {
      bins below = {[$:-1]}; bins held = {[0:4]}; bins taller = {[5:$]};
    }
  endgroup

  covergroup cg_speckle_event with function sample (
      bit removal,
      bit drain_backpressure,
      bit abort_held,
      bit abort_drain,
      bit reset_held
  );
    counted: coverpoint removal {bins removal = {1};}
    drain: coverpoint drain_backpressure {bins write_backpressure = {1};}
    abort_rows_held: coverpoint abort_held {bins abort = {1};}
    abort_in_drain: coverpoint abort_drain {bins abort = {1};}
    reset_rows_held: coverpoint reset_held {bins reset = {1};}
  endgroup

  // STRIPE PASSES
  covergroup cg_stripe with function sample (
      bit seam_beat,
      bit abort_between,
      int passes,
      bit changeover_reads
  );
    seam: coverpoint seam_beat {bins inside_beat = {1};}
    abort: coverpoint abort_between {bins between_passes = {1};}
    pass_count: coverpoint passes {bins three_or_more = {[3:$]};}
    changeover: coverpoint changeover_reads {bins waiting_for_reads = {1};}
  endgroup

  cg_stripe        stripe_cover = new;
  cg_speckle_job   speckle_job_cover = new;
  cg_speckle_event speckle_event_cover = new;

  cg_job        job_cover = new;
  cg_gradient   gradient_cover = new;
  cg_read_burst read_burst_cover = new;
  cg_write_burst write_burst_cover = new;
  cg_write_beat write_beat_cover = new;
  cg_response   response_cover = new;
  cg_command    command_cover = new;
  cg_abort      abort_cover = new;
  cg_reset      reset_cover = new;
  cg_reset_state reset_state_cover = new;
  cg_status     status_cover = new;
  cg_refusal    refusal_cover = new;
  cg_completion completion_cover = new;
  cg_interrupt  interrupt_cover = new;
  cg_secded     secded_cover = new;
  cg_rectify    rectify_cover = new;
  cg_path_banks path_bank_cover = new;

  // HELPERS
  function automatic int gradient_class(int field);
    logic [`ASG_GRAD_W-1:0] grad;
    int step;
    grad = cost_grads[field*`ASG_GRAD_W+:`ASG_GRAD_W];
    step = int'(grad) >> par_shift;
    if (grad == 0) return GRAD_ZERO;
    if (step == 0) return GRAD_HIDDEN;
    if (step >= TABLE_STEPS - 1) return GRAD_FLOOR;
    return GRAD_REDUCED;
  endfunction

  function automatic bit outside_image(logic [`ASG_COORD_W-1:0] sx, logic [`ASG_COORD_W-1:0] sy);
    int x;
    int y;
    x = int'($signed(sx));
    y = int'($signed(sy));
    return x < 0 || y < 0 || x > 16 * (int'(par_width) - 1) || y > 16 * (int'(par_height) - 1);
  endfunction

  function automatic bit ends_page(logic [31:0] addr, logic [7:0] len);
    return (int'(addr % PAGE_BYTES) + 8 * (int'(len) + 1)) % PAGE_BYTES == 0;
  endfunction

  // AXI TRACKING
  int reads_out = 0;
  int writes_out = 0;
  int read_order[$];             // ARID of each read burst without a beat yet
  bit read_open[16];             // a burst of this ID has sent beats but not RLAST
  bit burst_seen[logic [31:0]];  // input plane bursts of the running job, by address

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr;

  // bank ports of the three row paths, {read, write}
  always @(posedge clk) begin
    if (rst_n)
      path_bank_cover.sample({u_sgm.u_upleft.bank_read, u_sgm.u_upleft.bank_write},
                             {u_sgm.u_up.bank_read, u_sgm.u_up.bank_write},
                             {u_sgm.u_upright.bank_read, u_sgm.u_upright.bank_write});
  end

  // an abort of a running job, until the job ends
  bit abort_pending = 0;
  always @(posedge clk) begin
    if (!rst_n || !job_active) abort_pending <= 1'b0;
    else if (apb_done && s_apb_pwrite && s_apb_paddr == `ASG_REG_CMD && s_apb_pstrb[0] &&
             s_apb_pwdata[`ASG_CMD_ABORT])
      abort_pending <= 1'b1;
  end

  always @(negedge rst_n) begin
    reset_cover.sample(reads_out, writes_out, job_active);
    reset_state_cover.sample(job_active && par_rectify, abort_pending,
                             reads_out == OUTSTANDING && writes_out == OUTSTANDING);
  end

  // AXI SAMPLING
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= 0;
      writes_out <= 0;
      read_order.delete();
      foreach (read_open[id]) read_open[id] = 0;
    end else begin
      reads_out <= reads_out + int'(ar_take) - int'(r_take && m_axi_rlast && reads_out > 0);
      writes_out <= writes_out + int'(aw_take) - int'(b_take && writes_out > 0);
      if (job_start) burst_seen.delete();

      // A rectified job that requests one input burst twice has evicted its block.
      if (ar_take) begin
        read_burst_cover.sample(int'(m_axi_arid), int'(m_axi_arlen) + 1,
                                ends_page(m_axi_araddr, m_axi_arlen), reads_out + 1);
        read_order.push_back(int'(m_axi_arid));
        if (par_rectify && m_axi_arid < 2) begin
          if (burst_seen.exists(m_axi_araddr)) rectify_cover.sample(1'b0, 1'b0, 1'b1);
          burst_seen[m_axi_araddr] = 1;
        end
      end

      if (aw_take)
        write_burst_cover.sample(int'(m_axi_awid), int'(m_axi_awlen) + 1,
                                 ends_page(m_axi_awaddr, m_axi_awlen), writes_out + 1);
      if (w_take) write_beat_cover.sample(m_axi_wstrb);

      if (r_take) begin
        bit reordered;
        bit interleaved;
        int oldest;
        reordered = 0;
        interleaved = 0;
        for (int id = 0; id < 16; id++)
          if (read_open[id] && id != int'(m_axi_rid)) interleaved = 1;
        if (!read_open[m_axi_rid]) begin
          oldest = -1;
          for (int k = 0; k < read_order.size() && oldest < 0; k++)
            if (read_order[k] == int'(m_axi_rid)) oldest = k;
          if (oldest > 0) reordered = 1;
          if (oldest >= 0) read_order.delete(oldest);
        end
        read_open[m_axi_rid] = !m_axi_rlast;
        response_cover.sample(1'b0, int'(m_axi_rresp), reordered, interleaved);
      end
      if (b_take) response_cover.sample(1'b1, int'(m_axi_bresp), 1'b0, 1'b0);
    end
  end

  // SPECKLE FILTER TRACKING
  bit          filter_was_on = 0;
  bit          filter_on = 0;
  longint      disp_bytes = 0;       // strobed bytes of the disparity plane in the job
  int          w_ids[$];             // AWID of each burst whose W beats are not all seen
  int          w_strobes[$];         // strobed bytes of W beats ahead of their AW
  bit          w_lasts[$];
  wire         drain = filter_on && job_active &&
                       disp_bytes >= 2 * longint'(par_width) *
                                      (longint'(par_height) - longint'(SPK_ROWS));
  wire         write_stall = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready);
  wire         abort_write = apb_done && s_apb_pwrite && s_apb_paddr == `ASG_REG_CMD &&
                             s_apb_pstrb[0] && s_apb_pwdata[`ASG_CMD_ABORT];

  always @(posedge clk) begin
    if (!rst_n) begin
      filter_was_on <= 1'b0;
      filter_on <= 1'b0;
      disp_bytes <= 0;
      w_ids.delete();
      w_strobes.delete();
      w_lasts.delete();
    end else begin
      longint added;
      added = 0;
      if (job_start) begin
        speckle_job_cover.sample(int'(par_spk_size), int'(par_spk_diff), int'(par_height),
                                 filter_was_on);
        filter_was_on <= par_spk_size != 0;
        filter_on <= par_spk_size != 0;
      end
      if (aw_take) w_ids.push_back(int'(m_axi_awid));
      if (w_take) begin
        w_strobes.push_back($countones(m_axi_wstrb));
        w_lasts.push_back(m_axi_wlast);
      end
      while (w_ids.size() > 0 && w_strobes.size() > 0) begin
        if (w_ids[0] == 0) added += longint'(w_strobes[0]);
        void'(w_strobes.pop_front());
        if (w_lasts.pop_front()) void'(w_ids.pop_front());
      end
      disp_bytes <= job_start ? 0 : disp_bytes + added;
      if (drain && write_stall) speckle_event_cover.sample(1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
      if (abort_write && filter_on && job_active)
        speckle_event_cover.sample(1'b0, 1'b0, !drain, drain, 1'b0);
      if (apb_done && !s_apb_pwrite && s_apb_paddr == `ASG_REG_CNT_SPECKLE && s_apb_prdata != 0)
        speckle_event_cover.sample(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    end
  end

  always @(negedge rst_n) if (filter_on && job_active)
    speckle_event_cover.sample(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);

  // STRIPE TRACKING
  // A pass is the last when the cores so far reach the source width. A beat that opens a
  // burst of a later pass where a burst of the pass before ended is a seam inside a beat.
  int          passes_started = 0;
  int          core_end = 0;              // end of the running pass's core columns
  bit          in_job = 0;
  logic [31:0] seam_aw_addr[$];           // AW of each burst whose W beats are not all seen
  int          seam_aw_beats[$];
  logic [ 7:0] seam_w_strb[$];            // W beats ahead of their AW
  int          seam_sent = 0;             // beats of the oldest AW seen
  logic [ 7:0] burst_end[logic [31:0]];   // strobes of the last beat of each burst, by address
  wire         changeover = job_active && in_job && wr_pass_done &&
                            core_end < int'(par_src_width);

  always @(posedge clk) begin
    if (!rst_n) begin
      passes_started <= 0;
      core_end <= 0;
      in_job <= 1'b0;
      seam_aw_addr.delete();
      seam_aw_beats.delete();
      seam_w_strb.delete();
      seam_sent = 0;
      burst_end.delete();
    end else begin
      if (job_start) begin
        passes_started <= in_job ? passes_started + 1 : 1;
        core_end <= (in_job ? core_end : 0) + int'(par_core_width);
        in_job <= 1'b1;
        if (in_job) stripe_cover.sample(1'b0, 1'b0, passes_started + 1, 1'b0);
        else burst_end.delete();
      end else if (!job_active) in_job <= 1'b0;

      if (changeover && abort_write) stripe_cover.sample(1'b0, 1'b1, 0, 1'b0);
      if (changeover && reads_out > 0) stripe_cover.sample(1'b0, 1'b0, 0, 1'b1);

      if (aw_take) begin
        seam_aw_addr.push_back({m_axi_awaddr[31:3], 3'b000});
        seam_aw_beats.push_back(int'(m_axi_awlen) + 1);
      end
      if (w_take) seam_w_strb.push_back(m_axi_wstrb);
      while (seam_aw_addr.size() > 0 && seam_w_strb.size() > 0) begin
        logic [31:0] beat;
        logic [ 7:0] strobe;
        beat = seam_aw_addr[0] + 32'(8 * seam_sent);
        strobe = seam_w_strb.pop_front();
        if (seam_sent == 0 && passes_started >= 2 && burst_end.exists(beat) &&
            (burst_end[beat] & strobe) == 8'h00)
          stripe_cover.sample(1'b1, 1'b0, 0, 1'b0);
        seam_sent++;
        if (seam_sent == seam_aw_beats[0]) begin
          burst_end[beat] = strobe;
          seam_sent = 0;
          void'(seam_aw_addr.pop_front());
          void'(seam_aw_beats.pop_front());
        end
      end
    end
  end

  // JOB AND DATAPATH SAMPLING
  always @(posedge clk) begin
    if (rst_n) begin
      if (job_start)
        job_cover.sample(int'(par_width), par_left_stride[0] || par_right_stride[0],
                         par_left_addr[2:0] != 0, int'(par_window), par_pix12, par_rectify,
                         int'(par_ndisp) / LANES);

      if (cost_valid && cost_ready && cost_first)
        gradient_cover.sample(gradient_class(`ASG_GRAD_LEFT), gradient_class(`ASG_GRAD_UPLEFT),
                              gradient_class(`ASG_GRAD_UP), gradient_class(`ASG_GRAD_UPRIGHT),
                              par_p2 > par_p1);

      if (coord_l_valid && coord_l_ready && outside_image(coord_l_sx, coord_l_sy))
        rectify_cover.sample(1'b1, 1'b0, 1'b0);
      if (coord_r_valid && coord_r_ready && outside_image(coord_r_sx, coord_r_sy))
        rectify_cover.sample(1'b0, 1'b1, 1'b0);
    end
  end

  // REGISTER SAMPLING
  always @(posedge clk) begin
    if (rst_n && apb_done && s_apb_pwrite) begin
      if (s_apb_paddr == `ASG_REG_CMD && s_apb_pstrb[0] && s_apb_pwdata[2:0] != 0) begin
        command_cover.sample(s_apb_pwdata[2:0]);
        if (s_apb_pwdata[`ASG_CMD_ABORT]) abort_cover.sample(reads_out, writes_out, job_active);
      end
    end

    if (rst_n && apb_done && !s_apb_pwrite) begin
      case (s_apb_paddr)
        `ASG_REG_STATUS: status_cover.sample(s_apb_prdata);
        `ASG_REG_REFUSE: refusal_cover.sample(s_apb_prdata);
        `ASG_REG_IRQ_STATUS: interrupt_cover.sample(s_apb_prdata);
        `ASG_REG_COMPLETION:
        if (s_apb_prdata[`ASG_COMPL_VALID]) completion_cover.sample(s_apb_prdata);
        default: ;
      endcase
      for (int ram = 0; ram < `ASG_RAM_CLASSES; ram++) begin
        if (s_apb_paddr == `ASG_REG_ECC_CORR + 12'(4 * ram) && s_apb_prdata != 0)
          secded_cover.sample(ram, 1'b0);
        if (s_apb_paddr == `ASG_REG_ECC_UNCORR + 12'(4 * ram) && s_apb_prdata != 0)
          secded_cover.sample(ram, 1'b1);
      end
    end
  end

endmodule

bind asg_top tb_cover #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .SPK_ROWS (SPK_ROWS),
    .LANES    (LANES)
) u_cover (.*);
