// Speckle filter rows: delay store, removed marks, links and raster-order emission.
`include "asg_defs.vh"

module asg_spk_rows #(
    parameter MAX_WIDTH    = 1024,
    parameter SPK_ROWS     = 16,
    parameter HELD         = SPK_ROWS + 4,       // rows held, one bank each
    parameter ROW_W        = $clog2(HELD),
    parameter COL_W        = $clog2(MAX_WIDTH),
    parameter SLOT_W       = ROW_W + COL_W,
    parameter ROW_CNT_W    = 11,                 // rows labelled, the extra row included
    parameter REGION_CNT_W = SLOT_W + 2          // regions taken, compared modulo
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_start,
    input  wire                      job_clear,
    // Register fields are wider than the validated ranges of width and height.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `ASG_WIDTH_W-1:0] par_width,
    input  wire [ `ASG_HEIGHT_W-1:0] par_height,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               7:0] par_spk_size,
    input  wire                      s_in_valid,
    output wire                      s_in_ready,
    input  wire [   `ASG_DISP_W-1:0] s_in_disp,
    input  wire [   `ASG_CONF_W-1:0] s_in_conf,
    input  wire                      s_in_eol,
    input  wire                      s_in_eof,
    output wire                      m_out_valid,
    input  wire                      m_out_ready,
    output wire [   `ASG_DISP_W-1:0] m_out_disp,
    output wire [   `ASG_CONF_W-1:0] m_out_conf,
    output wire                      m_out_eol,
    output wire                      m_out_eof,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt,
    // job control of the labeller and walker
    output wire                      clear,
    output wire                      label_start,
    // labeller
    output wire                      in_offer,
    input  wire                      pix_ready,
    input  wire [     ROW_CNT_W-1:0] rows_labelled,
    input  wire                      label_done,
    input  wire                      reg_valid,
    input  wire                      reg_ready,
    input  wire                      link_wen,
    input  wire [        SLOT_W-1:0] link_waddr,
    input  wire [        SLOT_W-1:0] link_wdata,
    input  wire                      label_flag_valid,
    output wire                      label_flag_ready,
    input  wire [        SLOT_W-1:0] label_flag_slot,
    input  wire [`ASG_ECC_CNT_W-1:0] label_corr_cnt,
    input  wire [`ASG_ECC_CNT_W-1:0] label_uncorr_cnt,
    // walker
    input  wire                      walk_ren,
    input  wire [        SLOT_W-1:0] walk_raddr,
    output wire [        SLOT_W-1:0] walk_rdata,
    output wire                      walk_uncorr,
    input  wire                      walk_mark,
    input  wire [        SLOT_W-1:0] walk_mark_slot,
    input  wire                      walk_flag_valid,
    output wire                      walk_flag_ready,
    input  wire [        SLOT_W-1:0] walk_flag_slot,
    input  wire                      walk_done,
    input  wire [  REGION_CNT_W-1:0] commit_count,
    input  wire [  REGION_CNT_W-1:0] mark_count
);

  localparam X_W = COL_W + 1;
  localparam Y_W = 11;  // heights up to 2033
  localparam DISP_W = `ASG_DISP_W;
  localparam CONF_W = `ASG_CONF_W;
  localparam STORE_W = DISP_W + CONF_W;
  localparam MARK_W = 2;  // removed, and a zero pad bit
  localparam CNT_W = `ASG_ECC_CNT_W;
  localparam BARRIER_DEPTH = 4;
  localparam BARRIER_CNT_W = $clog2(BARRIER_DEPTH + 1);
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = DISP_W + CONF_W + 2;
  localparam integer LAST_BANK = HELD - 1;
  localparam integer LEAVE_ROWS = SPK_ROWS + 2;  // rows labelled before a row may leave
  localparam [ROW_W-1:0] BANK_LAST = LAST_BANK[ROW_W-1:0];
  localparam [Y_W-1:0] HELD_ROWS = HELD[Y_W-1:0];
  localparam [ROW_CNT_W-1:0] LEAVE_LAG = LEAVE_ROWS[ROW_CNT_W-1:0];
  localparam [CONF_W-1:0] MEMERR = 8'h40;

  // JOB PARAMETERS
  // The size is copied at job_start, so that no path of a running job starts
  // at the parameter ports. The bypass select stays on its port, because the
  // unit clock does not run in a bypass job.
  wire           bypass;
  wire [X_W-1:0] width;
  wire [Y_W-1:0] height;
  reg  [X_W-1:0] last_x_reg;
  reg  [Y_W-1:0] last_y_reg;
  reg  [Y_W-1:0] height_reg;

  assign clear  = job_clear || job_start;
  assign bypass = (par_spk_size == 8'd0);
  assign width  = par_width[X_W-1:0];
  assign height = par_height[Y_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_x_reg <= {X_W{1'b0}};
      last_y_reg <= {Y_W{1'b0}};
      height_reg <= {Y_W{1'b0}};
    end else if (job_start) begin
      last_x_reg <= width - 1'b1;
      last_y_reg <= height - 1'b1;
      height_reg <= height;
    end
  end

  // The labeller sees no job in bypass, so that it selects no RAM even where
  // the unit clock runs.
  assign label_start = job_start && !bypass;

  // INPUT POSITION
  reg  [  X_W-1:0] in_x_reg;
  reg  [  Y_W-1:0] in_y_reg;
  reg  [ROW_W-1:0] in_bank_reg;
  reg  [  X_W-1:0] em_x_reg;
  reg  [  Y_W-1:0] em_y_reg;
  reg  [ROW_W-1:0] em_bank_reg;
  wire [  Y_W-1:0] row_gap;
  wire             in_open;
  wire             slot_free;
  wire             take_in;
  wire             in_row_end;

  // A slot is free once the pixel held there, SPK_HELD rows up, has been read
  // for emission.
  assign row_gap    = in_y_reg - em_y_reg;
  assign in_open    = (in_y_reg < height_reg);
  assign slot_free  = (row_gap < HELD_ROWS) || ((row_gap == HELD_ROWS) && (in_x_reg < em_x_reg));
  assign in_offer   = !bypass && s_in_valid && in_open && slot_free;
  assign take_in    = in_offer && pix_ready;
  assign in_row_end = (in_x_reg == last_x_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_x_reg    <= {X_W{1'b0}};
      in_y_reg    <= {Y_W{1'b0}};
      in_bank_reg <= {ROW_W{1'b0}};
    end else if (take_in) begin
      in_x_reg <= in_row_end ? {X_W{1'b0}} : in_x_reg + 1'b1;
      if (in_row_end) begin
        in_y_reg    <= in_y_reg + 1'b1;
        in_bank_reg <= (in_bank_reg == BANK_LAST) ? {ROW_W{1'b0}} : in_bank_reg + 1'b1;
      end
    end
  end

  // FLAG WRITES
  // A flagged pixel gets MEMERR in its delay-store word by a read and a
  // write-back. Its row is neither the input row nor the emission row, so the
  // bank is free. Walker flags go first.
  localparam FLAG_IDLE = 2'd0;
  localparam FLAG_WAIT = 2'd1;
  localparam FLAG_WRITE = 2'd2;

  reg  [        1:0] flag_state_reg;
  reg  [ SLOT_W-1:0] flag_slot_reg;
  wire               flag_take;
  wire [ SLOT_W-1:0] flag_take_slot;
  wire               flags_idle;
  wire               flag_read;
  wire               flag_write;
  wire [  ROW_W-1:0] flag_bank;
  wire [STORE_W-1:0] flag_rdata;
  wire               flag_uncorr;
  wire [STORE_W-1:0] flag_wdata;

  assign walk_flag_ready = (flag_state_reg == FLAG_IDLE);
  assign label_flag_ready = (flag_state_reg == FLAG_IDLE) && !walk_flag_valid;
  assign flag_take = (walk_flag_valid || label_flag_valid) && (flag_state_reg == FLAG_IDLE);
  assign flag_take_slot = walk_flag_valid ? walk_flag_slot : label_flag_slot;
  assign flags_idle = (flag_state_reg == FLAG_IDLE) && !walk_flag_valid;
  assign flag_read = flag_take;
  assign flag_write = (flag_state_reg == FLAG_WRITE);
  assign flag_bank = flag_take ? flag_take_slot[SLOT_W-1:COL_W] : flag_slot_reg[SLOT_W-1:COL_W];
  assign flag_wdata       = flag_uncorr ? {MEMERR, `ASG_DISP_INVALID} :
                                          {flag_rdata[STORE_W-1:DISP_W] | MEMERR, flag_rdata[DISP_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      flag_state_reg <= FLAG_IDLE;
    end else begin
      case (flag_state_reg)
        FLAG_IDLE: if (flag_take) flag_state_reg <= FLAG_WAIT;
        FLAG_WAIT: flag_state_reg <= FLAG_WRITE;
        default:   flag_state_reg <= FLAG_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (flag_take) begin
      flag_slot_reg <= flag_take_slot;
    end
  end

  // REGION BARRIER
  // Each time rows_labelled reaches k >= SPK_ROWS + 2, the count of regions
  // taken by the walker is queued. At the head, once the walker has ended that
  // many walks, the count of FIFO entries committed is latched. Row
  // k - SPK_ROWS - 2 may leave once marking has taken that many entries and
  // no flag write-back is pending.
  reg  [    ROW_CNT_W-1:0] rows_seen_reg;
  reg  [ REGION_CNT_W-1:0] regions_taken_reg;
  reg  [ REGION_CNT_W-1:0] walks_done_reg;
  reg                      latched_reg;
  reg  [ REGION_CNT_W-1:0] target_reg;
  reg  [          Y_W-1:0] rows_released_reg;
  reg                      release_all_reg;
  wire                     region_take;
  wire [ REGION_CNT_W-1:0] regions_taken_now;
  wire                     barrier_push;
  wire                     barrier_latch;
  wire                     barrier_pop;
  wire [ REGION_CNT_W-1:0] barrier_head;
  wire [ REGION_CNT_W-1:0] walks_gap;
  wire [ REGION_CNT_W-1:0] marks_gap;
  wire                     barrier_empty;
  // The queue holds at most four rows by the store size.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     barrier_full;
  wire [BARRIER_CNT_W-1:0] barrier_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign region_take       = reg_valid && reg_ready;
  assign regions_taken_now = regions_taken_reg + {{(REGION_CNT_W - 1) {1'b0}}, region_take};
  assign barrier_push      = (rows_labelled != rows_seen_reg) && (rows_labelled >= LEAVE_LAG);
  assign walks_gap         = walks_done_reg - barrier_head;
  assign marks_gap         = mark_count - target_reg;
  assign barrier_latch     = !barrier_empty && !latched_reg && !walks_gap[REGION_CNT_W-1];
  assign barrier_pop       = latched_reg && !marks_gap[REGION_CNT_W-1] && flags_idle;

  asg_fifo #(
      .WIDTH(REGION_CNT_W),
      .DEPTH(BARRIER_DEPTH)
  ) u_barrier (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (barrier_push),
      .push_data(regions_taken_now),
      .pop      (barrier_pop),
      .head_data(barrier_head),
      .empty    (barrier_empty),
      .full     (barrier_full),
      .count    (barrier_count)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rows_seen_reg     <= {ROW_CNT_W{1'b0}};
      regions_taken_reg <= {REGION_CNT_W{1'b0}};
      walks_done_reg    <= {REGION_CNT_W{1'b0}};
      latched_reg       <= 1'b0;
      rows_released_reg <= {Y_W{1'b0}};
      release_all_reg   <= 1'b0;
    end else begin
      rows_seen_reg     <= rows_labelled;
      regions_taken_reg <= regions_taken_now;
      if (walk_done) begin
        walks_done_reg <= walks_done_reg + 1'b1;
      end
      if (barrier_latch) begin
        latched_reg <= 1'b1;
      end else if (barrier_pop) begin
        latched_reg <= 1'b0;
      end
      if (barrier_pop) begin
        rows_released_reg <= rows_released_reg + 1'b1;
      end
      if (label_done && !reg_valid && (walks_done_reg == regions_taken_reg) &&
          (mark_count == commit_count) && flags_idle) begin
        release_all_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (barrier_latch) begin
      target_reg <= commit_count;
    end
  end

  // EMISSION
  reg  [          1:0] em_valid_reg;
  reg  [          1:0] em_eol_reg;
  reg  [          1:0] em_eof_reg;
  reg  [  2*ROW_W-1:0] em_bank_pipe_reg;
  wire                 em_open;
  wire                 em_allowed;
  wire                 em_yield;
  wire                 em_read;
  wire                 em_row_end;
  wire                 em_frame_end;
  wire [OUT_CNT_W-1:0] out_count;
  wire [  OUT_CNT_W:0] out_reserved;
  wire                 out_room;

  // Emission yields the bank to an input pixel waiting for the same bank,
  // which is then SPK_HELD rows below it and behind it in the row.
  assign em_open = (em_y_reg < height_reg);
  assign em_allowed = em_open && ((em_y_reg < rows_released_reg) || release_all_reg);
  assign em_yield = in_offer && (in_bank_reg == em_bank_reg);
  assign out_reserved = {1'b0, out_count} + {{(OUT_CNT_W - 1) {1'b0}}, em_valid_reg[0]} +
                        {{(OUT_CNT_W - 1) {1'b0}}, em_valid_reg[1]};
  assign out_room = (out_reserved < OUT_DEPTH);
  assign em_read = em_allowed && out_room && !em_yield;
  assign em_row_end = (em_x_reg == last_x_reg);
  assign em_frame_end = em_row_end && (em_y_reg == last_y_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      em_x_reg     <= {X_W{1'b0}};
      em_y_reg     <= {Y_W{1'b0}};
      em_bank_reg  <= {ROW_W{1'b0}};
      em_valid_reg <= 2'b00;
    end else begin
      if (em_read) begin
        em_x_reg <= em_row_end ? {X_W{1'b0}} : em_x_reg + 1'b1;
        if (em_row_end) begin
          em_y_reg    <= em_y_reg + 1'b1;
          em_bank_reg <= (em_bank_reg == BANK_LAST) ? {ROW_W{1'b0}} : em_bank_reg + 1'b1;
        end
      end
      em_valid_reg <= {em_valid_reg[0], em_read};
    end
  end

  always @(posedge clk) begin
    if (em_read) begin
      em_eol_reg[0]               <= em_row_end;
      em_eof_reg[0]               <= em_frame_end;
      em_bank_pipe_reg[ROW_W-1:0] <= em_bank_reg;
    end
    if (em_valid_reg[0]) begin
      em_eol_reg[1]                  <= em_eol_reg[0];
      em_eof_reg[1]                  <= em_eof_reg[0];
      em_bank_pipe_reg[ROW_W+:ROW_W] <= em_bank_pipe_reg[ROW_W-1:0];
    end
  end

  // LINK READ RETURN
  reg [2*ROW_W-1:0] walk_bank_pipe_reg;

  always @(posedge clk) begin
    walk_bank_pipe_reg <= {walk_bank_pipe_reg[ROW_W-1:0], walk_raddr[SLOT_W-1:COL_W]};
  end

  // BANKS
  // Each held row has its own delay-store, mark and link RAM, so the input,
  // emission, walker, labeller and flag accesses of one cycle meet in one
  // bank only where the bank checker reports a fault.
  wire [HELD*STORE_W-1:0] store_rdata_all;
  wire [        HELD-1:0] store_corr_all;
  wire [        HELD-1:0] store_uncorr_all;
  wire [        HELD-1:0] mark_rdata_all;
  wire [        HELD-1:0] mark_corr_all;
  wire [        HELD-1:0] mark_uncorr_all;
  wire [ HELD*SLOT_W-1:0] link_rdata_all;
  wire [        HELD-1:0] link_corr_all;
  wire [        HELD-1:0] link_uncorr_all;
  wire [     STORE_W-1:0] in_word;

  assign in_word = {s_in_conf, s_in_disp};

  genvar bank;
  generate
    for (bank = 0; bank < HELD; bank = bank + 1) begin : g_bank
      // delay store
      wire store_in = take_in && (in_bank_reg == bank);
      wire store_em = em_read && (em_bank_reg == bank);
      wire store_flag_read = flag_read && (flag_bank == bank);
      wire store_flag_write = flag_write && (flag_slot_reg[SLOT_W-1:COL_W] == bank);
      wire store_en = store_in || store_em || store_flag_read || store_flag_write;
      wire store_we = store_in || store_flag_write;
      wire [ COL_W-1:0] store_addr = store_in ? in_x_reg[COL_W-1:0] :
                                     store_em ? em_x_reg[COL_W-1:0] :
                                     store_flag_read ? flag_take_slot[COL_W-1:0] :
                                                       flag_slot_reg[COL_W-1:0];
      // The data select leaves out take_in, whose slot check is late.
      wire [STORE_W-1:0] store_wdata = store_flag_write ? flag_wdata : in_word;
      // Read timing is checked by the bound assertions only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire store_rvalid;
      /* verilator lint_on UNUSEDSIGNAL */

      asg_ram_1p #(
          .DEPTH(MAX_WIDTH),
          .WIDTH(STORE_W)
      ) u_store (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (store_en),
          .we    (store_we),
          .addr  (store_addr),
          .wdata (store_wdata),
          .rdata (store_rdata_all[bank*STORE_W+:STORE_W]),
          .rvalid(store_rvalid),
          .corr  (store_corr_all[bank]),
          .uncorr(store_uncorr_all[bank])
      );

      // removed marks
      wire mark_in = take_in && (in_bank_reg == bank);
      wire mark_em = em_read && (em_bank_reg == bank);
      wire mark_walk = walk_mark && (walk_mark_slot[SLOT_W-1:COL_W] == bank);
      wire mark_en = mark_in || mark_em || mark_walk;
      wire mark_we = mark_in || mark_walk;
      wire [ COL_W-1:0] mark_addr = mark_in ? in_x_reg[COL_W-1:0] :
                                    mark_em ? em_x_reg[COL_W-1:0] :
                                              walk_mark_slot[COL_W-1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire mark_rvalid;
      wire [MARK_W-1:0] mark_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // The word is padded with a zero bit, so that a bank of 1024 words
      // stores 6 bits a word and maps to a macro instead of 4,096 flops.
      asg_ram_1p #(
          .DEPTH(MAX_WIDTH),
          .WIDTH(MARK_W)
      ) u_mark (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (mark_en),
          .we    (mark_we),
          .addr  (mark_addr),
          .wdata ({1'b0, mark_walk}),
          .rdata (mark_rdata),
          .rvalid(mark_rvalid),
          .corr  (mark_corr_all[bank]),
          .uncorr(mark_uncorr_all[bank])
      );

      assign mark_rdata_all[bank] = mark_rdata[0];

      // links
      wire             link_write = link_wen && (link_waddr[SLOT_W-1:COL_W] == bank);
      wire             link_read = walk_ren && (walk_raddr[SLOT_W-1:COL_W] == bank);
      wire             link_en = link_write || link_read;
      wire [COL_W-1:0] link_addr = link_write ? link_waddr[COL_W-1:0] : walk_raddr[COL_W-1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire             link_rvalid;
      /* verilator lint_on UNUSEDSIGNAL */

      asg_ram_1p #(
          .DEPTH(MAX_WIDTH),
          .WIDTH(SLOT_W)
      ) u_link (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (link_en),
          .we    (link_write),
          .addr  (link_addr),
          .wdata (link_wdata),
          .rdata (link_rdata_all[bank*SLOT_W+:SLOT_W]),
          .rvalid(link_rvalid),
          .corr  (link_corr_all[bank]),
          .uncorr(link_uncorr_all[bank])
      );
    end
  endgenerate

  // READ DATA SELECTION
  // The bank of each read is carried for two cycles to pick its word.
  wire    [  ROW_W-1:0] em_bank2;
  wire    [  ROW_W-1:0] walk_bank2;
  wire    [  ROW_W-1:0] flag_bank2;
  reg     [STORE_W-1:0] em_word;
  reg                   em_store_uncorr;
  reg                   em_mark;
  reg                   em_mark_uncorr;
  reg     [ SLOT_W-1:0] walk_word;
  reg                   walk_word_uncorr;
  reg     [STORE_W-1:0] flag_word;
  reg                   flag_word_uncorr;
  integer               select;

  assign em_bank2   = em_bank_pipe_reg[ROW_W+:ROW_W];
  assign walk_bank2 = walk_bank_pipe_reg[ROW_W+:ROW_W];
  assign flag_bank2 = flag_slot_reg[SLOT_W-1:COL_W];

  always @(*) begin
    em_word          = {STORE_W{1'b0}};
    em_store_uncorr  = 1'b0;
    em_mark          = 1'b0;
    em_mark_uncorr   = 1'b0;
    walk_word        = {SLOT_W{1'b0}};
    walk_word_uncorr = 1'b0;
    flag_word        = {STORE_W{1'b0}};
    flag_word_uncorr = 1'b0;
    for (select = 0; select < HELD; select = select + 1) begin
      if (em_bank2 == select[ROW_W-1:0]) begin
        em_word         = store_rdata_all[select*STORE_W+:STORE_W];
        em_store_uncorr = store_uncorr_all[select];
        em_mark         = mark_rdata_all[select];
        em_mark_uncorr  = mark_uncorr_all[select];
      end
      if (walk_bank2 == select[ROW_W-1:0]) begin
        walk_word        = link_rdata_all[select*SLOT_W+:SLOT_W];
        walk_word_uncorr = link_uncorr_all[select];
      end
      if (flag_bank2 == select[ROW_W-1:0]) begin
        flag_word        = store_rdata_all[select*STORE_W+:STORE_W];
        flag_word_uncorr = store_uncorr_all[select];
      end
    end
  end

  assign walk_rdata  = walk_word;
  assign walk_uncorr = walk_word_uncorr;
  assign flag_rdata  = flag_word;
  assign flag_uncorr = flag_word_uncorr;

  // OUTPUT WORD
  // An uncorrectable store word leaves as 0xFFFF with MEMERR alone. An
  // uncorrectable mark leaves the pixel as it came, with MEMERR. A marked
  // pixel came in valid, so an invalid disparity in its word is the one a
  // flag write-back left after an uncorrectable read, and the pixel is not
  // written as removed.
  wire              em_removed;
  wire              em_word_valid;
  wire [DISP_W-1:0] em_disp;
  wire [CONF_W-1:0] em_conf;

  assign em_word_valid = (em_word[DISP_W-1:0] != `ASG_DISP_INVALID);
  assign em_removed = em_mark && !em_mark_uncorr && !em_store_uncorr && em_word_valid;
  assign em_disp = (em_store_uncorr || em_removed) ? `ASG_DISP_INVALID : em_word[DISP_W-1:0];
  assign em_conf         = em_store_uncorr ? MEMERR :
                           em_mark_uncorr ? (em_word[STORE_W-1:DISP_W] | MEMERR) :
                                            em_word[STORE_W-1:DISP_W];

  // OUTPUT QUEUE
  // Each read reserves an entry, so back-pressure never repeats a RAM read.
  wire [OUT_W-1:0] out_head;
  wire             out_empty;
  wire             out_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_pop = !bypass && m_out_ready && !out_empty;

  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (em_valid_reg[1]),
      .push_data({em_eof_reg[1], em_eol_reg[1], em_conf, em_disp}),
      .pop      (out_pop),
      .head_data(out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  // STREAM SELECTION
  // With SPK_SIZE = 0 the stream passes by combinationally.
  assign s_in_ready  = bypass ? m_out_ready : (in_open && slot_free && pix_ready);
  assign m_out_valid = bypass ? s_in_valid : !out_empty;
  assign m_out_disp  = bypass ? s_in_disp : out_head[DISP_W-1:0];
  assign m_out_conf  = bypass ? s_in_conf : out_head[DISP_W+:CONF_W];
  assign m_out_eol   = bypass ? s_in_eol : out_head[DISP_W+CONF_W];
  assign m_out_eof   = bypass ? s_in_eof : out_head[DISP_W+CONF_W+1];

  // REMOVED PIXEL PULSE AND SECDED EVENT COUNTS
  // Loaded on every edge like the counts of the other units; asg_pwr takes
  // them only after an edge that reached this unit. The counts are reset but
  // not cleared with a job, so a read that completes as the job is cleared
  // still counts.
  function [CNT_W-1:0] ones;
    input [HELD-1:0] bits;
    integer i;
    begin
      ones = {CNT_W{1'b0}};
      for (i = 0; i < HELD; i = i + 1) begin
        ones = ones + {{(CNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  reg [CNT_W-1:0] corr_cnt_reg;
  reg [CNT_W-1:0] uncorr_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_cnt_reg   <= {CNT_W{1'b0}};
      uncorr_cnt_reg <= {CNT_W{1'b0}};
    end else begin
      corr_cnt_reg <= ones(
          store_corr_all
      ) + ones(
          mark_corr_all
      ) + ones(
          link_corr_all
      ) + label_corr_cnt;
      uncorr_cnt_reg <= ones(
          store_uncorr_all
      ) + ones(
          mark_uncorr_all
      ) + ones(
          link_uncorr_all
      ) + label_uncorr_cnt;
    end
  end

  assign ecc_corr_cnt   = corr_cnt_reg;
  assign ecc_uncorr_cnt = uncorr_cnt_reg;

  // RAM SELECT SUMMARY
  // For the bound checkers only: every request of the rows block. The
  // labeller keeps a summary of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_busy = take_in || em_read || flag_read || flag_write || walk_mark || link_wen ||
                    walk_ren;

endmodule
