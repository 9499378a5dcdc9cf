// APB4 registers, descriptor queue, completion records, interrupt and counters.
`include "asg_defs.vh"

module asg_regs #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter SPK_ROWS  = 16
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [                               11:0] s_apb_paddr,
    input  wire                                       s_apb_psel,
    input  wire                                       s_apb_penable,
    input  wire                                       s_apb_pwrite,
    input  wire [                               31:0] s_apb_pwdata,
    input  wire [                                3:0] s_apb_pstrb,
    input  wire [                                2:0] s_apb_pprot,
    output wire [                               31:0] s_apb_prdata,
    output wire                                       s_apb_pready,
    output wire                                       s_apb_pslverr,
    output wire                                       irq,
    output wire                                       job_start,
    output wire                                       job_active,
    output wire                                       job_stop,
    output wire                                       job_clear,
    output wire                                       unit_clear,
    output wire                                       halted,
    output wire [                    `ASG_ADDR_W-1:0] par_left_addr,
    output wire [                    `ASG_ADDR_W-1:0] par_right_addr,
    output wire [                    `ASG_ADDR_W-1:0] par_grid_addr,
    output wire [                    `ASG_ADDR_W-1:0] par_disp_addr,
    output wire [                    `ASG_ADDR_W-1:0] par_conf_addr,
    output wire [                  `ASG_STRIDE_W-1:0] par_left_stride,
    output wire [                  `ASG_STRIDE_W-1:0] par_right_stride,
    output wire [                  `ASG_STRIDE_W-1:0] par_grid_stride,
    output wire [                  `ASG_STRIDE_W-1:0] par_disp_stride,
    output wire [                  `ASG_STRIDE_W-1:0] par_conf_stride,
    output wire [                   `ASG_WIDTH_W-1:0] par_width,
    output wire [                   `ASG_WIDTH_W-1:0] par_src_width,
    output wire [            `ASG_STRIP_COLUMN_W-1:0] par_strip_last,
    output wire [                     `ASG_COL_W-1:0] par_core_first,
    output wire [                   `ASG_WIDTH_W-1:0] par_core_width,
    output wire [                  `ASG_HEIGHT_W-1:0] par_height,
    output wire [                   `ASG_NDISP_W-1:0] par_ndisp,
    output wire [                     `ASG_PEN_W-1:0] par_p1,
    output wire [                     `ASG_PEN_W-1:0] par_p2,
    output wire [                   `ASG_SHIFT_W-1:0] par_shift,
    output wire [                     `ASG_WIN_W-1:0] par_window,
    output wire [                  `ASG_THRESH_W-1:0] par_thresh,
    output wire [                   `ASG_RATIO_W-1:0] par_ratio,
    output wire                                       par_pix12,
    output wire                                       par_rectify,
    output wire [                `ASG_SPK_SIZE_W-1:0] par_spk_size,
    output wire [                `ASG_SPK_DIFF_W-1:0] par_spk_diff,
    input  wire                                       wr_done,
    input  wire                                       wr_pass_done,
    input  wire                                       rd_idle,
    input  wire                                       rd_empty,
    input  wire                                       wr_idle,
    input  wire                                       rd_resp,
    input  wire                                       wr_resp,
    input  wire                                       rd_bus_err,
    input  wire                                       rd_prot_err,
    input  wire                                       wr_bus_err,
    input  wire                                       wr_prot_err,
    input  wire                                       cache_miss_l,
    input  wire                                       cache_miss_r,
    input  wire                                       wr_removed,
    input  wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_corr_inc,
    input  wire [`ASG_RAM_CLASSES*`ASG_ECC_INC_W-1:0] ecc_uncorr_inc
);

  localparam CLASSES = `ASG_RAM_CLASSES;
  localparam INC_W = `ASG_ECC_INC_W;
  localparam TAG_W = `ASG_TAG_W;
  localparam QUEUE_DEPTH = 4;
  localparam COMPL_DEPTH = 8;
  localparam DESC_W = 5 * `ASG_ADDR_W + 5 * `ASG_STRIDE_W + `ASG_WIDTH_W + `ASG_HEIGHT_W +
      `ASG_NDISP_W + 2 * `ASG_PEN_W + `ASG_SHIFT_W + `ASG_WIN_W + `ASG_THRESH_W + `ASG_RATIO_W + 2 +
      `ASG_SPK_SIZE_W + `ASG_SPK_DIFF_W + `ASG_STRIPE_PASS_W + `ASG_STRIPE_MARGIN_W;
  localparam ENTRY_W = DESC_W + TAG_W;
  localparam RECORD_W = TAG_W + 4 + 1;
  localparam [15:0] BUILD_WIDTH = MAX_WIDTH[15:0];
  localparam [7:0] BUILD_DISP = MAX_DISP[7:0];
  localparam [5:0] BUILD_LANES = LANES[5:0];
  localparam [`ASG_SPK_ROWS_W-1:0] BUILD_SPK_ROWS = SPK_ROWS[`ASG_SPK_ROWS_W-1:0];
  localparam [11:0] ECC_CORR_BASE = `ASG_REG_ECC_CORR;
  localparam [11:0] ECC_UNCORR_BASE = `ASG_REG_ECC_UNCORR;
  localparam MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;
  // A build runs stripe jobs only if some margin passes the STRIPE rules
  localparam LARGEST_MARGIN = (MAX_WIDTH > 64) ? ((MAX_WIDTH - 64) / 32) * 16 : 0;
  localparam STRIPES = (LARGEST_MARGIN >= MIN_DISP + 16) ? 1 : 0;

  // Write targets, one-hot
  localparam SEL_CMD = 0;
  localparam SEL_REFUSE = 1;
  localparam SEL_IRQ_STATUS = 2;
  localparam SEL_IRQ_ENABLE = 3;
  localparam SEL_LEFT_ADDR = 4;
  localparam SEL_RIGHT_ADDR = 5;
  localparam SEL_GRID_ADDR = 6;
  localparam SEL_DISP_ADDR = 7;
  localparam SEL_CONF_ADDR = 8;
  localparam SEL_LEFT_STRIDE = 9;
  localparam SEL_RIGHT_STRIDE = 10;
  localparam SEL_GRID_STRIDE = 11;
  localparam SEL_DISP_STRIDE = 12;
  localparam SEL_CONF_STRIDE = 13;
  localparam SEL_SIZE = 14;
  localparam SEL_DISPARITY = 15;
  localparam SEL_PENALTY = 16;
  localparam SEL_MATCH = 17;
  localparam SEL_MODE = 18;
  localparam SEL_SPECKLE = 19;
  localparam SEL_STRIPE = 20;
  localparam SELECTS = 21;

  // The protection attributes carry no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB ACCESS
  // Every access completes in its access phase, pready only drops in reset
  reg pready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
    end
  end

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable && pready_reg;
  wire [11:0] addr = s_apb_paddr;
  wire [31:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // DESCRIPTOR REGISTERS
  reg [`ASG_ADDR_W-1:0] left_addr_reg;
  reg [`ASG_ADDR_W-1:0] right_addr_reg;
  reg [`ASG_ADDR_W-1:0] grid_addr_reg;
  reg [`ASG_ADDR_W-1:0] disp_addr_reg;
  reg [`ASG_ADDR_W-1:0] conf_addr_reg;
  reg [`ASG_STRIDE_W-1:0] left_stride_reg;
  reg [`ASG_STRIDE_W-1:0] right_stride_reg;
  reg [`ASG_STRIDE_W-1:0] grid_stride_reg;
  reg [`ASG_STRIDE_W-1:0] disp_stride_reg;
  reg [`ASG_STRIDE_W-1:0] conf_stride_reg;
  reg [`ASG_WIDTH_W-1:0] width_reg;
  reg [`ASG_HEIGHT_W-1:0] height_reg;
  reg [`ASG_NDISP_W-1:0] ndisp_reg;
  reg [`ASG_PEN_W-1:0] p1_reg;
  reg [`ASG_PEN_W-1:0] p2_reg;
  reg [`ASG_SHIFT_W-1:0] shift_reg;
  reg [`ASG_WIN_W-1:0] window_reg;
  reg [`ASG_THRESH_W-1:0] thresh_reg;
  reg [`ASG_RATIO_W-1:0] ratio_reg;
  reg pix12_reg;
  reg rectify_reg;
  reg [`ASG_SPK_SIZE_W-1:0] spk_size_reg;
  reg [`ASG_SPK_DIFF_W-1:0] spk_diff_reg;
  reg [`ASG_STRIPE_PASS_W-1:0] stripe_pass_reg;
  reg [`ASG_STRIPE_MARGIN_W-1:0] stripe_margin_reg;

  // CONTROL AND STATUS REGISTERS
  reg [4:0] refuse_reg;  // REFUSE[4:0]
  reg [7:0] refuse_field_reg;  // REFUSE[23:16]
  reg [`ASG_IRQ_W-1:0] irq_status_reg;
  reg [`ASG_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [TAG_W-1:0] submit_tag_reg;
  reg submit_ok_reg;
  reg [ENTRY_W-1:0] active_reg;

  // COUNTERS
  reg [31:0] cnt_done_reg;
  reg [31:0] cnt_aborted_reg;
  reg [31:0] cnt_bus_err_reg;
  reg [31:0] cnt_prot_err_reg;
  reg [31:0] cnt_cycles_reg;
  reg [31:0] cnt_misses_reg;
  reg [31:0] cnt_speckle_reg;
  reg [31:0] ecc_corr_reg[0:CLASSES-1];
  reg [31:0] ecc_uncorr_reg[0:CLASSES-1];

  // QUEUE, RECORDS AND SEQUENCER
  wire [ENTRY_W-1:0] queue_head;
  wire [2:0] queue_count;
  wire queue_empty;
  wire queue_full;
  wire [RECORD_W-1:0] record_head;
  wire [3:0] compl_count;
  wire compl_empty;
  // The completion FIFO cannot fill past its reservations, so its full flag
  // only feeds the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire compl_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire running;
  wire aborting;
  wire load;
  wire flush;
  wire record_push;
  wire [3:0] record_status;
  wire record_memerr;
  wire abort_done;
  wire error_event;
  wire halt_event;
  wire cycles_update;
  wire [31:0] cycles_value;
  wire [31:0] speckle_value;

  // REGISTER READ VIEW
  // The same view feeds prdata and the byte-strobe merge of writes
  reg [31:0] view;
  reg mapped;
  reg [SELECTS-1:0] target;
  wire [2:0] class_index = addr[4:2];
  wire class_word = (addr[1:0] == 2'b00) && (class_index < CLASSES);
  reg [31:0] ecc_corr_view;
  reg [31:0] ecc_uncorr_view;

  // ECC counter of the addressed class, zero past the last class
  always @(*) begin : ecc_view
    integer view_class;
    ecc_corr_view   = 32'd0;
    ecc_uncorr_view = 32'd0;
    for (view_class = 0; view_class < CLASSES; view_class = view_class + 1) begin
      if ({29'd0, class_index} == view_class) begin
        ecc_corr_view   = ecc_corr_reg[view_class];
        ecc_uncorr_view = ecc_uncorr_reg[view_class];
      end
    end
  end

  always @(*) begin
    view   = 32'd0;
    mapped = 1'b1;
    target = {SELECTS{1'b0}};
    case (addr)
      `ASG_REG_ID: view = `ASG_ID_VALUE;
      `ASG_REG_VERSION: view = `ASG_VERSION_VALUE;
      `ASG_REG_BUILD: view = {2'b00, BUILD_LANES, BUILD_DISP, BUILD_WIDTH};
      `ASG_REG_BUILD_SPK: view = {{(32 - `ASG_SPK_ROWS_W) {1'b0}}, BUILD_SPK_ROWS};
      `ASG_REG_CMD: target[SEL_CMD] = 1'b1;
      `ASG_REG_SUBMIT_TAG: view = {23'd0, submit_ok_reg, submit_tag_reg};
      `ASG_REG_STATUS:
      view = {20'd0, compl_count, 1'b0, queue_count, 1'b0, halted, aborting, running};
      `ASG_REG_REFUSE: begin
        view = {8'd0, refuse_field_reg, 11'd0, refuse_reg};
        target[SEL_REFUSE] = 1'b1;
      end
      `ASG_REG_COMPLETION: view = compl_empty ? 32'd0 : {1'b1, 18'd0, record_head};
      `ASG_REG_IRQ_STATUS: begin
        view = {27'd0, irq_status_reg};
        target[SEL_IRQ_STATUS] = 1'b1;
      end
      `ASG_REG_IRQ_ENABLE: begin
        view = {27'd0, irq_enable_reg};
        target[SEL_IRQ_ENABLE] = 1'b1;
      end
      `ASG_REG_LEFT_ADDR: begin
        view = left_addr_reg;
        target[SEL_LEFT_ADDR] = 1'b1;
      end
      `ASG_REG_RIGHT_ADDR: begin
        view = right_addr_reg;
        target[SEL_RIGHT_ADDR] = 1'b1;
      end
      `ASG_REG_GRID_ADDR: begin
        view = grid_addr_reg;
        target[SEL_GRID_ADDR] = 1'b1;
      end
      `ASG_REG_DISP_ADDR: begin
        view = disp_addr_reg;
        target[SEL_DISP_ADDR] = 1'b1;
      end
      `ASG_REG_CONF_ADDR: begin
        view = conf_addr_reg;
        target[SEL_CONF_ADDR] = 1'b1;
      end
      `ASG_REG_LEFT_STRIDE: begin
        view = {16'd0, left_stride_reg};
        target[SEL_LEFT_STRIDE] = 1'b1;
      end
      `ASG_REG_RIGHT_STRIDE: begin
        view = {16'd0, right_stride_reg};
        target[SEL_RIGHT_STRIDE] = 1'b1;
      end
      `ASG_REG_GRID_STRIDE: begin
        view = {16'd0, grid_stride_reg};
        target[SEL_GRID_STRIDE] = 1'b1;
      end
      `ASG_REG_DISP_STRIDE: begin
        view = {16'd0, disp_stride_reg};
        target[SEL_DISP_STRIDE] = 1'b1;
      end
      `ASG_REG_CONF_STRIDE: begin
        view = {16'd0, conf_stride_reg};
        target[SEL_CONF_STRIDE] = 1'b1;
      end
      `ASG_REG_SIZE: begin
        view = {height_reg, width_reg};
        target[SEL_SIZE] = 1'b1;
      end
      `ASG_REG_DISPARITY: begin
        view = {24'd0, ndisp_reg};
        target[SEL_DISPARITY] = 1'b1;
      end
      `ASG_REG_PENALTY: begin
        view = {12'd0, shift_reg, p2_reg, p1_reg};
        target[SEL_PENALTY] = 1'b1;
      end
      `ASG_REG_MATCH: begin
        view = {ratio_reg, 4'd0, thresh_reg, 5'd0, window_reg};
        target[SEL_MATCH] = 1'b1;
      end
      `ASG_REG_MODE: begin
        view = {30'd0, rectify_reg, pix12_reg};
        target[SEL_MODE] = 1'b1;
      end
      `ASG_REG_SPECKLE: begin
        view = {16'd0, spk_diff_reg, spk_size_reg};
        target[SEL_SPECKLE] = 1'b1;
      end
      `ASG_REG_STRIPE: begin
        view = {16'd0, stripe_margin_reg, stripe_pass_reg};
        target[SEL_STRIPE] = 1'b1;
      end
      `ASG_REG_CNT_DONE: view = cnt_done_reg;
      `ASG_REG_CNT_ABORTED: view = cnt_aborted_reg;
      `ASG_REG_CNT_BUS_ERR: view = cnt_bus_err_reg;
      `ASG_REG_CNT_PROT_ERR: view = cnt_prot_err_reg;
      `ASG_REG_CNT_CYCLES: view = cnt_cycles_reg;
      `ASG_REG_CNT_MISSES: view = cnt_misses_reg;
      `ASG_REG_CNT_SPECKLE: view = cnt_speckle_reg;
      default: begin
        if ((addr[11:5] == ECC_CORR_BASE[11:5]) && class_word) begin
          view = ecc_corr_view;
        end else if ((addr[11:5] == ECC_UNCORR_BASE[11:5]) && class_word) begin
          view = ecc_uncorr_view;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // SETUP DECODE
  // The address is decoded in the setup phase, and the access phase starts
  // from these registers. The view shows each register as it stands at the
  // start of the access phase. Reset leaves an error pending, so a transfer
  // begun in reset ends with pslverr once pready rises.
  wire               decode_error = !mapped || (s_apb_pwrite && (target == {SELECTS{1'b0}}));
  reg  [       31:0] view_reg;
  reg  [SELECTS-1:0] select_reg;
  reg                read_reg;
  reg                error_reg;
  reg                pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      view_reg   <= 32'd0;
      select_reg <= {SELECTS{1'b0}};
      read_reg   <= 1'b0;
      error_reg  <= 1'b1;
      pop_reg    <= 1'b0;
    end else if (setup) begin
      view_reg   <= view;
      select_reg <= s_apb_pwrite ? target : {SELECTS{1'b0}};
      read_reg   <= !s_apb_pwrite;
      error_reg  <= decode_error;
      pop_reg    <= !s_apb_pwrite && (addr == `ASG_REG_COMPLETION) && !compl_empty;
    end else if (access || !s_apb_psel) begin
      read_reg  <= 1'b0;
      error_reg <= 1'b0;
    end
  end

  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = error_reg && pready_reg;
  assign s_apb_prdata  = read_reg ? view_reg : 32'd0;

  // ACCESS PHASE
  // Only APB writes change the registers that take a strobed value, so the
  // view taken in the setup phase still holds the written register.
  wire [SELECTS-1:0] write_select = access ? select_reg : {SELECTS{1'b0}};
  wire [       31:0] write_value = (view_reg & ~byte_mask) | (s_apb_pwdata & byte_mask);

  // COMMANDS
  wire cmd_write = write_select[SEL_CMD] && s_apb_pstrb[0];
  wire cmd_submit = cmd_write && s_apb_pwdata[`ASG_CMD_SUBMIT];
  wire cmd_abort = cmd_write && s_apb_pwdata[`ASG_CMD_ABORT];
  wire cmd_clear_counters = cmd_write && s_apb_pwdata[`ASG_CMD_CLEAR_CNT];

  // SUBMIT ACCEPTANCE
  // A completion entry is reserved for every queued and running job, so an
  // abort always finds room for its records.
  wire bad_width;
  wire bad_height;
  wire bad_disp;
  wire bad_penalty;
  wire bad_window;
  wire bad_align;
  wire bad_stride;
  wire bad_stripe;

  asg_regs_check #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) u_check (
      .width         (width_reg),
      .height        (height_reg),
      .ndisp         (ndisp_reg),
      .p1            (p1_reg),
      .p2            (p2_reg),
      .window        (window_reg),
      .pix12         (pix12_reg),
      .rectify       (rectify_reg),
      .left_addr_lsb (left_addr_reg[0]),
      .right_addr_lsb(right_addr_reg[0]),
      .grid_addr_low (grid_addr_reg[2:0]),
      .disp_addr_lsb (disp_addr_reg[0]),
      .left_stride   (left_stride_reg),
      .right_stride  (right_stride_reg),
      .grid_stride   (grid_stride_reg),
      .disp_stride   (disp_stride_reg),
      .conf_stride   (conf_stride_reg),
      .stripe_pass   (stripe_pass_reg),
      .stripe_margin (stripe_margin_reg),
      .bad_width     (bad_width),
      .bad_height    (bad_height),
      .bad_disp      (bad_disp),
      .bad_penalty   (bad_penalty),
      .bad_window    (bad_window),
      .bad_align     (bad_align),
      .bad_stride    (bad_stride),
      .bad_stripe    (bad_stripe)
  );

  wire [7:0] refuse_fields = {
    bad_stripe, bad_stride, bad_align, bad_window, bad_penalty, bad_disp, bad_height, bad_width
  };
  wire [4:0] reserved = {1'b0, compl_count} + {2'b00, queue_count} + {4'd0, running};
  wire [4:0] refuse_reasons;

  assign refuse_reasons[`ASG_REFUSE_INVALID]    = |refuse_fields;
  assign refuse_reasons[`ASG_REFUSE_QUEUE_FULL] = queue_full;
  assign refuse_reasons[`ASG_REFUSE_COMPL_FULL] = (reserved >= COMPL_DEPTH);
  assign refuse_reasons[`ASG_REFUSE_ABORTING]   = aborting || cmd_abort;
  assign refuse_reasons[`ASG_REFUSE_HALTED]     = halted;

  wire accept = cmd_submit && (refuse_reasons == 5'd0);
  wire refuse = cmd_submit && !accept;

  wire [ENTRY_W-1:0] submit_entry = {
    left_addr_reg,
    right_addr_reg,
    grid_addr_reg,
    disp_addr_reg,
    conf_addr_reg,
    left_stride_reg,
    right_stride_reg,
    grid_stride_reg,
    disp_stride_reg,
    conf_stride_reg,
    width_reg,
    height_reg,
    ndisp_reg,
    p1_reg,
    p2_reg,
    shift_reg,
    window_reg,
    thresh_reg,
    ratio_reg,
    pix12_reg,
    rectify_reg,
    spk_size_reg,
    spk_diff_reg,
    stripe_pass_reg,
    stripe_margin_reg,
    tag_reg
  };

  asg_regs_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept),
      .push_data(submit_entry),
      .pop      (load || flush),
      .head_data(queue_head),
      .count    (queue_count),
      .empty    (queue_empty),
      .full     (queue_full)
  );

  // JOB SEQUENCER
  wire pass_last;
  wire next_ready;
  wire advance;

  asg_regs_job u_job (
      .clk          (clk),
      .rst_n        (rst_n),
      .queue_empty  (queue_empty),
      .abort_request(cmd_abort),
      .wr_done      (wr_done),
      .wr_pass_done (wr_pass_done),
      .pass_last    (pass_last),
      .next_ready   (next_ready),
      .rd_idle      (rd_idle),
      .rd_empty     (rd_empty),
      .wr_idle      (wr_idle),
      .rd_resp      (rd_resp),
      .wr_resp      (wr_resp),
      .rd_bus_err   (rd_bus_err),
      .rd_prot_err  (rd_prot_err),
      .wr_bus_err   (wr_bus_err),
      .wr_prot_err  (wr_prot_err),
      .memerr_event (|ecc_uncorr_inc),
      .wr_removed   (wr_removed),
      .job_start    (job_start),
      .job_active   (job_active),
      .job_stop     (job_stop),
      .job_clear    (job_clear),
      .unit_clear   (unit_clear),
      .advance      (advance),
      .halted       (halted),
      .aborting     (aborting),
      .running      (running),
      .load         (load),
      .flush        (flush),
      .record_push  (record_push),
      .record_status(record_status),
      .record_memerr(record_memerr),
      .abort_done   (abort_done),
      .error_event  (error_event),
      .halt_event   (halt_event),
      .cycles_update(cycles_update),
      .cycles_value (cycles_value),
      .speckle_value(speckle_value)
  );

  // ACTIVE PARAMETER SET
  wire [TAG_W-1:0] active_tag;
  wire [`ASG_ADDR_W-1:0] job_left_addr;
  wire [`ASG_ADDR_W-1:0] job_right_addr;
  wire [`ASG_ADDR_W-1:0] job_grid_addr;
  wire [`ASG_ADDR_W-1:0] job_disp_addr;
  wire [`ASG_ADDR_W-1:0] job_conf_addr;
  wire [`ASG_WIDTH_W-1:0] job_width;
  wire [`ASG_STRIPE_PASS_W-1:0] job_pass;
  wire [`ASG_STRIPE_MARGIN_W-1:0] job_margin;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {ENTRY_W{1'b0}};
    end else if (load) begin
      active_reg <= queue_head;
    end
  end

  assign {job_left_addr,
          job_right_addr,
          job_grid_addr,
          job_disp_addr,
          job_conf_addr,
          par_left_stride,
          par_right_stride,
          par_grid_stride,
          par_disp_stride,
          par_conf_stride,
          job_width,
          par_height,
          par_ndisp,
          par_p1,
          par_p2,
          par_shift,
          par_window,
          par_thresh,
          par_ratio,
          par_pix12,
          par_rectify,
          par_spk_size,
          par_spk_diff,
          job_pass,
          job_margin,
          active_tag} = active_reg;

  assign par_src_width = job_width;

  // PASS GEOMETRY
  // The head fields of the queue entry, loaded with the active set
  localparam HEAD_STRIPE_LSB = TAG_W;
  localparam HEAD_SPK_LSB = HEAD_STRIPE_LSB + `ASG_STRIPE_PASS_W + `ASG_STRIPE_MARGIN_W;
  localparam HEAD_RECTIFY = HEAD_SPK_LSB + `ASG_SPK_SIZE_W + `ASG_SPK_DIFF_W;
  localparam HEAD_PIX12 = HEAD_RECTIFY + 1;
  localparam HEAD_WIDTH_LSB = HEAD_PIX12 + 1 + `ASG_RATIO_W + `ASG_THRESH_W + `ASG_WIN_W +
      `ASG_SHIFT_W + 2 * `ASG_PEN_W + `ASG_NDISP_W + `ASG_HEIGHT_W;
  localparam HEAD_CONF_LSB = HEAD_WIDTH_LSB + `ASG_WIDTH_W + 5 * `ASG_STRIDE_W;
  localparam HEAD_DISP_LSB = HEAD_CONF_LSB + `ASG_ADDR_W;
  localparam HEAD_GRID_LSB = HEAD_DISP_LSB + `ASG_ADDR_W;
  localparam HEAD_RIGHT_LSB = HEAD_GRID_LSB + `ASG_ADDR_W;
  localparam HEAD_LEFT_LSB = HEAD_RIGHT_LSB + `ASG_ADDR_W;

  asg_regs_pass #(
      .MAX_WIDTH(MAX_WIDTH),
      .STRIPES  (STRIPES)
  ) u_pass (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (load),
      .advance        (advance),
      .head_width     (queue_head[HEAD_WIDTH_LSB+:`ASG_WIDTH_W]),
      .head_pass      (queue_head[HEAD_STRIPE_LSB+`ASG_STRIPE_MARGIN_W+:`ASG_STRIPE_PASS_W]),
      .head_margin    (queue_head[HEAD_STRIPE_LSB+:`ASG_STRIPE_MARGIN_W]),
      .head_pix12     (queue_head[HEAD_PIX12]),
      .head_left_addr (queue_head[HEAD_LEFT_LSB+:`ASG_ADDR_W]),
      .head_right_addr(queue_head[HEAD_RIGHT_LSB+:`ASG_ADDR_W]),
      .head_grid_addr (queue_head[HEAD_GRID_LSB+:`ASG_ADDR_W]),
      .head_disp_addr (queue_head[HEAD_DISP_LSB+:`ASG_ADDR_W]),
      .head_conf_addr (queue_head[HEAD_CONF_LSB+:`ASG_ADDR_W]),
      .job_width      (job_width),
      .job_pass       (job_pass),
      .job_margin     (job_margin),
      .job_pix12      (par_pix12),
      .job_rectify    (par_rectify),
      .job_left_addr  (job_left_addr),
      .job_right_addr (job_right_addr),
      .job_grid_addr  (job_grid_addr),
      .job_disp_addr  (job_disp_addr),
      .job_conf_addr  (job_conf_addr),
      .pass_width     (par_width),
      .pass_strip_last(par_strip_last),
      .pass_core_first(par_core_first),
      .pass_core_width(par_core_width),
      .pass_left_addr (par_left_addr),
      .pass_right_addr(par_right_addr),
      .pass_grid_addr (par_grid_addr),
      .pass_disp_addr (par_disp_addr),
      .pass_conf_addr (par_conf_addr),
      .pass_last      (pass_last),
      .next_ready     (next_ready)
  );

  // COMPLETION RECORDS
  // A running job records its own tag, a flushed queue entry the tag at the
  // head of the queue
  wire [   TAG_W-1:0] record_tag = flush ? queue_head[TAG_W-1:0] : active_tag;
  wire [RECORD_W-1:0] record = {record_memerr, record_status, record_tag};
  // A record pushed during the setup phase is left for the next read, because
  // the value returned was taken before it arrived.
  wire                compl_pop = access && pop_reg;

  asg_regs_queue #(
      .WIDTH(RECORD_W),
      .DEPTH(COMPL_DEPTH)
  ) u_compl (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(record),
      .pop      (compl_pop),
      .head_data(record_head),
      .count    (compl_count),
      .empty    (compl_empty),
      .full     (compl_full)
  );

  // REGISTER WRITES
  always @(posedge clk) begin
    if (!rst_n) begin
      left_addr_reg     <= {`ASG_ADDR_W{1'b0}};
      right_addr_reg    <= {`ASG_ADDR_W{1'b0}};
      grid_addr_reg     <= {`ASG_ADDR_W{1'b0}};
      disp_addr_reg     <= {`ASG_ADDR_W{1'b0}};
      conf_addr_reg     <= {`ASG_ADDR_W{1'b0}};
      left_stride_reg   <= {`ASG_STRIDE_W{1'b0}};
      right_stride_reg  <= {`ASG_STRIDE_W{1'b0}};
      grid_stride_reg   <= {`ASG_STRIDE_W{1'b0}};
      disp_stride_reg   <= {`ASG_STRIDE_W{1'b0}};
      conf_stride_reg   <= {`ASG_STRIDE_W{1'b0}};
      width_reg         <= {`ASG_WIDTH_W{1'b0}};
      height_reg        <= {`ASG_HEIGHT_W{1'b0}};
      ndisp_reg         <= {`ASG_NDISP_W{1'b0}};
      p1_reg            <= {`ASG_PEN_W{1'b0}};
      p2_reg            <= {`ASG_PEN_W{1'b0}};
      shift_reg         <= {`ASG_SHIFT_W{1'b0}};
      window_reg        <= {`ASG_WIN_W{1'b0}};
      thresh_reg        <= {`ASG_THRESH_W{1'b0}};
      ratio_reg         <= {`ASG_RATIO_W{1'b0}};
      pix12_reg         <= 1'b0;
      rectify_reg       <= 1'b0;
      spk_size_reg      <= {`ASG_SPK_SIZE_W{1'b0}};
      spk_diff_reg      <= {`ASG_SPK_DIFF_W{1'b0}};
      stripe_pass_reg   <= {`ASG_STRIPE_PASS_W{1'b0}};
      stripe_margin_reg <= {`ASG_STRIPE_MARGIN_W{1'b0}};
      irq_enable_reg    <= {`ASG_IRQ_W{1'b0}};
    end else begin
      if (write_select[SEL_LEFT_ADDR]) left_addr_reg <= write_value;
      if (write_select[SEL_RIGHT_ADDR]) right_addr_reg <= write_value;
      if (write_select[SEL_GRID_ADDR]) grid_addr_reg <= write_value;
      if (write_select[SEL_DISP_ADDR]) disp_addr_reg <= write_value;
      if (write_select[SEL_CONF_ADDR]) conf_addr_reg <= write_value;
      if (write_select[SEL_LEFT_STRIDE]) left_stride_reg <= write_value[15:0];
      if (write_select[SEL_RIGHT_STRIDE]) right_stride_reg <= write_value[15:0];
      if (write_select[SEL_GRID_STRIDE]) grid_stride_reg <= write_value[15:0];
      if (write_select[SEL_DISP_STRIDE]) disp_stride_reg <= write_value[15:0];
      if (write_select[SEL_CONF_STRIDE]) conf_stride_reg <= write_value[15:0];
      if (write_select[SEL_SIZE]) begin
        width_reg  <= write_value[15:0];
        height_reg <= write_value[31:16];
      end
      if (write_select[SEL_DISPARITY]) ndisp_reg <= write_value[7:0];
      if (write_select[SEL_PENALTY]) begin
        p1_reg    <= write_value[7:0];
        p2_reg    <= write_value[15:8];
        shift_reg <= write_value[19:16];
      end
      if (write_select[SEL_MATCH]) begin
        window_reg <= write_value[2:0];
        thresh_reg <= write_value[19:8];
        ratio_reg  <= write_value[31:24];
      end
      if (write_select[SEL_MODE]) begin
        pix12_reg   <= write_value[0];
        rectify_reg <= write_value[1];
      end
      if (write_select[SEL_SPECKLE]) begin
        spk_size_reg <= write_value[7:0];
        spk_diff_reg <= write_value[15:8];
      end
      if (write_select[SEL_STRIPE]) begin
        stripe_pass_reg   <= write_value[7:0];
        stripe_margin_reg <= write_value[15:8];
      end
      if (write_select[SEL_IRQ_ENABLE]) irq_enable_reg <= write_value[`ASG_IRQ_W-1:0];
    end
  end

  // REFUSE AND SUBMIT_TAG
  wire refuse_clear = write_select[SEL_REFUSE];

  always @(posedge clk) begin
    if (!rst_n) begin
      refuse_reg       <= 5'd0;
      refuse_field_reg <= 8'd0;
      tag_reg          <= {TAG_W{1'b0}};
      submit_tag_reg   <= {TAG_W{1'b0}};
      submit_ok_reg    <= 1'b0;
    end else begin
      if (refuse_clear) begin
        refuse_reg       <= refuse_reg & ~(s_apb_pwdata[4:0] &{5{s_apb_pstrb[0]}});
        refuse_field_reg <= refuse_field_reg & ~(s_apb_pwdata[23:16] &{8{s_apb_pstrb[2]}});
      end else if (refuse) begin
        refuse_reg       <= refuse_reg | refuse_reasons;
        refuse_field_reg <= refuse_field_reg | refuse_fields;
      end
      if (accept) begin
        tag_reg        <= tag_reg + 1'b1;
        submit_tag_reg <= tag_reg;
        submit_ok_reg  <= 1'b1;
      end else if (refuse) begin
        submit_ok_reg <= 1'b0;
      end
    end
  end

  // INTERRUPT
  // Events win over a write-one-to-clear in the same cycle
  wire [`ASG_IRQ_W-1:0] irq_events;
  wire irq_clear = write_select[SEL_IRQ_STATUS];
  wire [`ASG_IRQ_W-1:0] irq_clear_bits = irq_clear ?
      (s_apb_pwdata[`ASG_IRQ_W-1:0] & {`ASG_IRQ_W{s_apb_pstrb[0]}}) : {`ASG_IRQ_W{1'b0}};

  assign irq_events[`ASG_IRQ_COMPLETE]   = record_push;
  assign irq_events[`ASG_IRQ_ABORT_DONE] = abort_done;
  assign irq_events[`ASG_IRQ_ERROR]      = error_event;
  assign irq_events[`ASG_IRQ_ECC]        = |ecc_uncorr_inc;
  assign irq_events[`ASG_IRQ_HALT]       = halt_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`ASG_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear_bits) | irq_events;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // EVENT COUNTERS
  // CLEAR_COUNTERS wins, an increment in the same cycle is lost
  wire [           1:0] bus_errors = {1'b0, rd_bus_err} + {1'b0, wr_bus_err};
  wire [           1:0] prot_errors = {1'b0, rd_prot_err} + {1'b0, wr_prot_err};
  wire [           1:0] misses = {1'b0, cache_miss_l} + {1'b0, cache_miss_r};
  wire                  record_done = record_push && (record_status == `ASG_JOB_DONE);
  wire                  record_aborted = record_push && (record_status == `ASG_JOB_ABORTED);
  wire [          31:0] cnt_done_next;
  wire [          31:0] cnt_aborted_next;
  wire [          31:0] cnt_bus_err_next;
  wire [          31:0] cnt_prot_err_next;
  wire [          31:0] cnt_misses_next;
  wire [CLASSES*32-1:0] ecc_corr_next;
  wire [CLASSES*32-1:0] ecc_uncorr_next;

  asg_regs_count #(
      .INC_W(1)
  ) u_count_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (cnt_done_reg),
      .increment (record_done),
      .count_next(cnt_done_next)
  );

  asg_regs_count #(
      .INC_W(1)
  ) u_count_aborted (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (cnt_aborted_reg),
      .increment (record_aborted),
      .count_next(cnt_aborted_next)
  );

  asg_regs_count #(
      .INC_W(2)
  ) u_count_bus_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (cnt_bus_err_reg),
      .increment (bus_errors),
      .count_next(cnt_bus_err_next)
  );

  asg_regs_count #(
      .INC_W(2)
  ) u_count_prot_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (cnt_prot_err_reg),
      .increment (prot_errors),
      .count_next(cnt_prot_err_next)
  );

  asg_regs_count #(
      .INC_W(2)
  ) u_count_misses (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (cnt_misses_reg),
      .increment (misses),
      .count_next(cnt_misses_next)
  );

  genvar class_count;
  generate
    for (class_count = 0; class_count < CLASSES; class_count = class_count + 1) begin : g_ecc
      asg_regs_count #(
          .INC_W(INC_W)
      ) u_count_corr (
          .clk       (clk),
          .rst_n     (rst_n),
          .count     (ecc_corr_reg[class_count]),
          .increment (ecc_corr_inc[class_count*INC_W+:INC_W]),
          .count_next(ecc_corr_next[class_count*32+:32])
      );

      asg_regs_count #(
          .INC_W(INC_W)
      ) u_count_uncorr (
          .clk       (clk),
          .rst_n     (rst_n),
          .count     (ecc_uncorr_reg[class_count]),
          .increment (ecc_uncorr_inc[class_count*INC_W+:INC_W]),
          .count_next(ecc_uncorr_next[class_count*32+:32])
      );
    end
  endgenerate

  always @(posedge clk) begin : counters
    integer class_number;
    if (!rst_n || cmd_clear_counters) begin
      cnt_done_reg     <= 32'd0;
      cnt_aborted_reg  <= 32'd0;
      cnt_bus_err_reg  <= 32'd0;
      cnt_prot_err_reg <= 32'd0;
      cnt_cycles_reg   <= 32'd0;
      cnt_misses_reg   <= 32'd0;
      cnt_speckle_reg  <= 32'd0;
      for (class_number = 0; class_number < CLASSES; class_number = class_number + 1) begin
        ecc_corr_reg[class_number]   <= 32'd0;
        ecc_uncorr_reg[class_number] <= 32'd0;
      end
    end else begin
      cnt_done_reg     <= cnt_done_next;
      cnt_aborted_reg  <= cnt_aborted_next;
      cnt_bus_err_reg  <= cnt_bus_err_next;
      cnt_prot_err_reg <= cnt_prot_err_next;
      cnt_misses_reg   <= cnt_misses_next;
      if (cycles_update) begin
        cnt_cycles_reg  <= cycles_value;
        cnt_speckle_reg <= speckle_value;
      end
      for (class_number = 0; class_number < CLASSES; class_number = class_number + 1) begin
        ecc_corr_reg[class_number]   <= ecc_corr_next[class_number*32+:32];
        ecc_uncorr_reg[class_number] <= ecc_uncorr_next[class_number*32+:32];
      end
    end
  end

endmodule
