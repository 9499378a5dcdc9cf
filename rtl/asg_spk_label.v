// Speckle labeller: zig-zag region labelling, completion and list building.
`include "asg_defs.vh"
`include "asg_spk_label.vh"

module asg_spk_label #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter HELD      = SPK_ROWS + 4,
    parameter CW        = $clog2(MAX_WIDTH),
    parameter RW        = $clog2(HELD),
    parameter SLOT_W    = RW + CW,
    parameter ROW_CNT_W = 11,
    parameter POOL      = `ASG_SPK_POOL(MAX_WIDTH),
    parameter POOL_LOW  = 8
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
    input  wire [               7:0] par_spk_diff,
    input  wire                      pix_valid,
    output wire                      pix_ready,
    input  wire [   `ASG_DISP_W-1:0] pix_disp,
    output wire [     ROW_CNT_W-1:0] rows_labelled,
    output wire                      label_done,
    output wire                      reg_valid,
    input  wire                      reg_ready,
    output wire [        SLOT_W-1:0] reg_root,
    output wire [        SLOT_W-1:0] reg_tail_a,
    output wire [        SLOT_W-1:0] reg_head_b,
    output wire [        SLOT_W-1:0] reg_tail_b,
    output wire                      reg_has_b,
    output wire [               8:0] reg_area,
    output wire                      link_wen,
    output wire [        SLOT_W-1:0] link_waddr,
    output wire [        SLOT_W-1:0] link_wdata,
    output wire                      flag_valid,
    input  wire                      flag_ready,
    output wire [        SLOT_W-1:0] flag_slot,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam SW = SLOT_W;
  localparam X_W = CW + 1;
  localparam Y_W = 11;  // heights up to 2033
  localparam EW = $clog2(POOL);
  // Row lines and root lists are addressed {row mod 3, column}, so each row
  // takes a power-of-two block of words at every width.
  localparam LINE_WORDS = 3 << CW;
  localparam GAP_SLOTS = 7;  // empty slots before a row, so it reads the whole row above
  localparam REC_W = `ASG_SPK_REC_W(CW, SW);
  localparam UP_W = `ASG_SPK_UP_W(EW);
  localparam ENT_W = `ASG_SPK_ENT_W(EW);
  localparam T_W = `ASG_SPK_TOKEN_W(CW, SW, EW);
  localparam EV_W = `ASG_SPK_EVENT_W(CW, SW, EW);

  `include "asg_spk_label_fields.vh"

  // JOB PARAMETERS
  wire           clear;
  wire [X_W-1:0] width;
  wire [Y_W-1:0] height;
  reg            active_reg;
  reg            phase_reg;  // 0 in the first cycle of a slot

  assign clear  = job_clear || job_start;
  assign width  = par_width[X_W-1:0];
  assign height = par_height[Y_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      active_reg <= 1'b0;
      phase_reg  <= 1'b0;
    end else if (job_start) begin
      active_reg <= 1'b1;
      phase_reg  <= 1'b0;
    end else if (active_reg) begin
      phase_reg <= !phase_reg;
    end
  end

  wire           ram_rst_n = rst_n && !clear;

  // INPUT TO THE ROW LINES
  reg  [X_W-1:0] in_x_reg;
  reg  [Y_W-1:0] in_y_reg;
  reg  [    1:0] in_buf_reg;  // row modulo 3
  reg  [Y_W+1:0] front_y_reg;
  wire           take_in;
  wire           in_row_end;

  // A row line is free once the front has read all of the row it held.
  assign pix_ready = rst_n && !clear && active_reg && phase_reg && (in_y_reg < height) &&
      ({2'b00, in_y_reg} <= front_y_reg + {{Y_W{1'b0}}, 2'd2});
  assign take_in = pix_valid && pix_ready;
  assign in_row_end = (in_x_reg == width - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_x_reg   <= {X_W{1'b0}};
      in_y_reg   <= {Y_W{1'b0}};
      in_buf_reg <= 2'd0;
    end else if (take_in) begin
      in_x_reg <= in_row_end ? {X_W{1'b0}} : in_x_reg + 1'b1;
      if (in_row_end) begin
        in_y_reg   <= in_y_reg + 1'b1;
        in_buf_reg <= (in_buf_reg == 2'd2) ? 2'd0 : in_buf_reg + 1'b1;
      end
    end
  end

  // SLOTS
  // A slot is two cycles. Every RAM port of the pipeline has a fixed cycle in
  // it, and the whole pipeline freezes in slot units, so no read is repeated.
  wire go;
  reg  run_b_reg;
  wire slot_a = go;
  wire slot_b = run_b_reg && phase_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      run_b_reg <= 1'b0;
    end else begin
      run_b_reg <= slot_a;
    end
  end

  // FRONT
  reg [X_W-1:0] front_i_reg;
  reg front_on_reg;
  reg [2:0] front_gap_reg;
  reg [1:0] front_buf_reg;  // row modulo 3
  reg [1:0] front_list_reg;  // row - 2 modulo 3
  reg [T_W-1:0] front_token_reg;
  wire [Y_W+1:0] rows_total = {2'b00, height} + {{Y_W{1'b0}}, 2'd2};
  wire front_done = (front_y_reg >= rows_total);
  wire front_lab = (front_y_reg < {2'b00, height});
  wire front_ready = front_lab ? ({2'b00, in_y_reg} > front_y_reg) : 1'b1;
  wire           front_issue = slot_a && !front_done && (front_on_reg ||
                                                         (front_gap_reg == 3'd0 && front_ready));
  wire front_last = (front_i_reg == width - 1'b1);
  // The top bit of the column count is zero for every width up to MAX_WIDTH.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W-1:0] front_x = front_y_reg[0] ? (width - 1'b1 - front_i_reg) : front_i_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW-1:0] front_col = front_x[CW-1:0];
  wire front_line = front_issue && front_lab;
  wire front_up = front_line && (front_y_reg != {(Y_W + 2) {1'b0}});
  wire front_list = front_issue && (front_y_reg >= {{Y_W{1'b0}}, 2'd2});
  reg [T_W-1:0] token;

  always @(*) begin
    token = {T_W{1'b0}};
    token[T_V] = front_issue;
    token[T_LAB] = front_lab;
    token[T_FIRST] = (front_i_reg == {X_W{1'b0}});
    token[T_LAST] = front_last;
    token[T_X+:CW] = front_col;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      front_y_reg    <= {(Y_W + 2) {1'b0}};
      front_i_reg    <= {X_W{1'b0}};
      front_on_reg   <= 1'b0;
      front_gap_reg  <= 3'd0;
      front_buf_reg  <= 2'd0;
      front_list_reg <= 2'd1;
    end else if (slot_a) begin
      if (front_issue) begin
        front_on_reg <= !front_last;
        front_i_reg  <= front_last ? {X_W{1'b0}} : front_i_reg + 1'b1;
        if (front_last) begin
          front_y_reg    <= front_y_reg + 1'b1;
          front_gap_reg  <= GAP_SLOTS[2:0];
          front_buf_reg  <= (front_buf_reg == 2'd2) ? 2'd0 : front_buf_reg + 1'b1;
          front_list_reg <= (front_list_reg == 2'd2) ? 2'd0 : front_list_reg + 1'b1;
        end
      end else if (front_gap_reg != 3'd0) begin
        front_gap_reg <= front_gap_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_a) begin
      front_token_reg <= token;
    end
    if (!rst_n || clear) begin
      front_token_reg[T_V] <= 1'b0;
    end
  end

  // ROW LINES
  wire        line_en = take_in || front_line;
  wire [15:0] line_rdata;
  wire        line_rvalid;
  wire        line_corr;
  wire        line_uncorr;

  asg_ram_1p #(
      .DEPTH(LINE_WORDS),
      .WIDTH(16)
  ) u_lines (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .en    (line_en),
      .we    (take_in),
      .addr  (take_in ? {in_buf_reg, in_x_reg[CW-1:0]} : {front_buf_reg, front_col}),
      .wdata (pix_disp),
      .rdata (line_rdata),
      .rvalid(line_rvalid),
      .corr  (line_corr),
      .uncorr(line_uncorr)
  );

  // DECISION OUTPUTS
  wire             event_new;
  wire [     EW:0] parent_first;
  wire [     EW:0] fields_first;
  wire [ EV_W-1:0] event_out;
  wire [      2:0] exec_link_v;
  wire [ 3*SW-1:0] exec_link_addr;
  wire [ 3*SW-1:0] exec_link_data;
  wire             up_wen;
  wire [   CW-1:0] up_waddr;
  wire [ UP_W-1:0] up_wdata;
  wire             list_wen;
  wire [   CW-1:0] list_waddr;
  wire [      1:0] list_wrow;
  wire [ENT_W-1:0] list_wdata;
  wire             reg_push;
  wire [ 4*SW+9:0] reg_data;
  wire [      2:0] exec_flag_v;
  wire [ 3*SW-1:0] exec_flag_slot;
  wire [      3:0] exec_corr;
  wire [      3:0] exec_uncorr;
  wire             row_end;
  reg              event_late_reg;  // second write cycle of the last decision
  reg              up_late_reg;
  reg              list_late_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      event_late_reg <= 1'b0;
      up_late_reg    <= 1'b0;
      list_late_reg  <= 1'b0;
    end else begin
      event_late_reg <= event_new;
      up_late_reg    <= up_wen;
      list_late_reg  <= list_wen;
    end
  end

  // ROW-ABOVE LINE
  wire [UP_W-1:0] up_rdata;
  wire            up_rvalid;
  wire            up_corr;
  wire            up_uncorr;
  wire            up_write = up_late_reg;

  asg_ram_1p #(
      .DEPTH(MAX_WIDTH),
      .WIDTH(UP_W)
  ) u_up (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .en    (front_up || up_write),
      .we    (up_write),
      .addr  (up_write ? up_waddr : front_col),
      .wdata (up_wdata),
      .rdata (up_rdata),
      .rvalid(up_rvalid),
      .corr  (up_corr),
      .uncorr(up_uncorr)
  );

  // ROOT LISTS
  wire [ENT_W-1:0] list_rdata;
  wire             list_rvalid;
  wire             list_corr;
  wire             list_uncorr;
  wire             list_write = list_late_reg;

  asg_ram_1p #(
      .DEPTH(LINE_WORDS),
      .WIDTH(ENT_W)
  ) u_list (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .en    (front_list || list_write),
      .we    (list_write),
      .addr  (list_write ? {list_wrow, list_waddr} : {front_list_reg, front_col}),
      .wdata (list_wdata),
      .rdata (list_rdata),
      .rvalid(list_rvalid),
      .corr  (list_corr),
      .uncorr(list_uncorr)
  );

  // HISTORY OF WRITES
  reg [EV_W-1:0] hist2_reg;
  reg [EV_W-1:0] hist3_reg;
  reg [EV_W-1:0] hist4_reg;

  // Only the write valid bits of an event are reset.
  integer h;

  always @(posedge clk) begin
    if (slot_b) begin
      hist2_reg <= event_out;
      hist3_reg <= hist2_reg;
      hist4_reg <= hist3_reg;
    end
    if (!rst_n || clear) begin
      for (h = 0; h < 2; h = h + 1) begin
        hist2_reg[EV_PW1+h*PW_W] <= 1'b0;
        hist3_reg[EV_PW1+h*PW_W] <= 1'b0;
        hist4_reg[EV_PW1+h*PW_W] <= 1'b0;
      end
      for (h = 0; h < 3; h = h + 1) begin
        hist2_reg[EV_FW1+h*FW_W] <= 1'b0;
        hist3_reg[EV_FW1+h*FW_W] <= 1'b0;
        hist4_reg[EV_FW1+h*FW_W] <= 1'b0;
      end
      hist2_reg[EV_PREC_V] <= 1'b0;
      hist3_reg[EV_PREC_V] <= 1'b0;
      hist4_reg[EV_PREC_V] <= 1'b0;
    end
  end

  wire [4*EV_W-1:0] history = {hist4_reg, hist3_reg, hist2_reg, event_out};

  // REPAIR REQUESTS
  wire [   T_W-1:0] stage6;
  wire [   T_W-1:0] stage6_next;
  wire [   T_W-1:0] stage5;
  wire              fix_busy;
  wire              fix_parent_ren;
  wire [    EW-1:0] fix_parent_raddr;
  wire              fix_fields_ren;
  wire [    EW-1:0] fix_fields_raddr;
  wire              fix_load;
  wire [   T_W-1:0] fix_token;
  wire              fix_tomb_up;
  wire              fix_run_kept;
  wire              fix_tomb_v;
  wire [    EW-1:0] fix_tomb_entry;
  wire [       1:0] fix_flag_v;
  wire [       1:0] fix_corr;
  wire [       1:0] fix_uncorr;
  wire              run_open;
  wire [    EW-1:0] run_root;

  // WRITE ADDRESSES OF THE POOL RAMS
  // Each write port takes its address from a register of its own, loaded
  // with the first write at the decision and with the later ones from the
  // event. The addresses come from no read in their cycle, so the register
  // adds no cycle.
  wire [    EW-1:0] pw1_data = event_out[EV_PW1+1+EW+:EW];
  wire [  PW_W-1:0] pw2 = event_out[EV_PW2+:PW_W];
  wire [ REC_W-1:0] fw1_data = event_out[EV_FW1+1+EW+:REC_W];
  wire [  FW_W-1:0] fw2 = event_out[EV_FW2+:FW_W];
  wire [  FW_W-1:0] fw3 = event_out[EV_FW3+:FW_W];
  reg               parent_wen_reg;
  reg  [    EW-1:0] parent_waddr_reg;
  reg               fields_wen_reg;
  reg  [    EW-1:0] fields_waddr_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      parent_wen_reg <= 1'b0;
      fields_wen_reg <= 1'b0;
    end else if (slot_b) begin
      parent_wen_reg <= parent_first[0];
      fields_wen_reg <= fields_first[0];
    end else begin
      parent_wen_reg <= event_new && pw2[0];
      fields_wen_reg <= (event_new && fw2[0]) || (event_late_reg && fw3[0]);
    end
  end

  always @(posedge clk) begin
    if (slot_b) begin
      parent_waddr_reg <= parent_first[EW:1];
      fields_waddr_reg <= fields_first[EW:1];
    end else begin
      parent_waddr_reg <= pw2[EW:1];
      fields_waddr_reg <= event_new ? fw2[EW:1] : fw3[EW:1];
    end
  end

  // PARENT RAM
  wire          hop1_ren;
  wire [EW-1:0] hop1_raddr;
  wire          hop2_ren;
  wire [EW-1:0] hop2_raddr;
  wire [EW-1:0] parent_rdata;
  wire          parent_rvalid;
  wire          parent_corr;
  wire          parent_uncorr;
  reg  [   1:0] parent_tag_reg;  // hop 2 reads in flight, oldest in bit 1
  reg  [   1:0] parent_fix_reg;  // repair reads in flight
  wire          parent_wen = parent_wen_reg;
  wire [EW-1:0] parent_waddr = parent_waddr_reg;
  wire [EW-1:0] parent_wdata = event_new ? pw1_data : pw2[2*EW:EW+1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      parent_tag_reg <= 2'b00;
      parent_fix_reg <= 2'b00;
    end else begin
      parent_tag_reg <= {parent_tag_reg[0], hop2_ren};
      parent_fix_reg <= {parent_fix_reg[0], fix_parent_ren};
    end
  end

  asg_ram_2p #(
      .DEPTH(POOL),
      .WIDTH(EW)
  ) u_parent (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .wen   (parent_wen),
      .waddr (parent_waddr),
      .wdata (parent_wdata),
      .ren   (hop1_ren || hop2_ren || fix_parent_ren),
      .raddr (fix_parent_ren ? fix_parent_raddr : (hop1_ren ? hop1_raddr : hop2_raddr)),
      .rdata (parent_rdata),
      .rvalid(parent_rvalid),
      .corr  (parent_corr),
      .uncorr(parent_uncorr)
  );

  // FIELDS RAM
  wire ent_ren;
  wire [EW-1:0] ent_raddr;
  wire rec_ren;
  wire [EW-1:0] rec_raddr;
  wire [REC_W-1:0] fields_rdata;
  wire fields_rvalid;
  wire fields_corr;
  wire fields_uncorr;
  reg [1:0] fields_tag_reg;  // root record reads in flight, oldest in bit 1
  reg [1:0] fields_fix_reg;  // repair reads in flight
  wire fields_wen = fields_wen_reg;
  wire [EW-1:0] fields_waddr = fields_waddr_reg;
  wire [REC_W-1:0] fields_wdata = event_new ? fw1_data :
      (event_late_reg ? fw2[EW+REC_W:EW+1] : fw3[EW+REC_W:EW+1]);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fields_tag_reg <= 2'b00;
      fields_fix_reg <= 2'b00;
    end else begin
      fields_tag_reg <= {fields_tag_reg[0], rec_ren};
      fields_fix_reg <= {fields_fix_reg[0], fix_fields_ren};
    end
  end

  asg_ram_2p #(
      .DEPTH(POOL),
      .WIDTH(REC_W)
  ) u_fields (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .wen   (fields_wen),
      .waddr (fields_waddr),
      .wdata (fields_wdata),
      .ren   (ent_ren || rec_ren || fix_fields_ren),
      .raddr (fix_fields_ren ? fix_fields_raddr : (rec_ren ? rec_raddr : ent_raddr)),
      .rdata (fields_rdata),
      .rvalid(fields_rvalid),
      .corr  (fields_corr),
      .uncorr(fields_uncorr)
  );

  // REPAIR
  asg_spk_label_fix #(
      .CW(CW),
      .SW(SW),
      .EW(EW)
  ) u_fix (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .check        (active_reg && !phase_reg && stage6[T_V]),
      .decided      (slot_b && stage6[T_V]),
      .stage6       (stage6_next),
      .run_open     (run_open),
      .run_root     (run_root),
      .busy         (fix_busy),
      .parent_ren   (fix_parent_ren),
      .parent_raddr (fix_parent_raddr),
      .parent_rvalid(parent_rvalid && parent_fix_reg[1]),
      .parent_rdata (parent_rdata),
      .parent_corr  (parent_corr),
      .parent_uncorr(parent_uncorr),
      .fields_ren   (fix_fields_ren),
      .fields_raddr (fix_fields_raddr),
      .fields_rvalid(fields_rvalid && fields_fix_reg[1]),
      .fields_rdata (fields_rdata),
      .fields_corr  (fields_corr),
      .fields_uncorr(fields_uncorr),
      .token_load   (fix_load),
      .token        (fix_token),
      .tomb_up      (fix_tomb_up),
      .run_kept     (fix_run_kept),
      .tomb_v       (fix_tomb_v),
      .tomb_entry   (fix_tomb_entry),
      .flag_v       (fix_flag_v),
      .corr_cnt     (fix_corr),
      .uncorr_cnt   (fix_uncorr)
  );

  // LOOKUP PIPELINE

  asg_spk_label_look #(
      .CW(CW),
      .SW(SW),
      .EW(EW)
  ) u_look (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .slot_a       (slot_a),
      .slot_b       (slot_b),
      .diff         (par_spk_diff),
      .front_token  (front_token_reg),
      .line_rvalid  (line_rvalid),
      .line_rdata   (line_rdata),
      .line_corr    (line_corr),
      .line_uncorr  (line_uncorr),
      .up_rvalid    (up_rvalid),
      .up_rdata     (up_rdata),
      .up_corr      (up_corr),
      .up_uncorr    (up_uncorr),
      .list_rvalid  (list_rvalid),
      .list_rdata   (list_rdata),
      .list_corr    (list_corr),
      .list_uncorr  (list_uncorr),
      .hop1_ren     (hop1_ren),
      .hop1_raddr   (hop1_raddr),
      .hop2_ren     (hop2_ren),
      .hop2_raddr   (hop2_raddr),
      .hop1_rvalid  (parent_rvalid && !parent_tag_reg[1] && !parent_fix_reg[1]),
      .hop2_rvalid  (parent_rvalid && parent_tag_reg[1]),
      .parent_rdata (parent_rdata),
      .parent_corr  (parent_corr),
      .parent_uncorr(parent_uncorr),
      .ent_ren      (ent_ren),
      .ent_raddr    (ent_raddr),
      .rec_ren      (rec_ren),
      .rec_raddr    (rec_raddr),
      .ent_rvalid   (fields_rvalid && !fields_tag_reg[1] && !fields_fix_reg[1]),
      .rec_rvalid   (fields_rvalid && fields_tag_reg[1]),
      .fields_rdata (fields_rdata),
      .fields_corr  (fields_corr),
      .fields_uncorr(fields_uncorr),
      .event_new    (event_new),
      .history      (history),
      .fix_load     (fix_load),
      .fix_token    (fix_token),
      .stage6       (stage6),
      .stage6_next  (stage6_next),
      .stage5       (stage5)
  );

  // DECISION
  wire          decide = slot_b && stage6[T_V];
  wire          grant;
  wire [EW-1:0] grant_entry;
  wire          want;
  wire          hand_v;
  wire [EW-1:0] hand_entry;
  wire          push1_v;
  wire [EW-1:0] push1_entry;
  wire          push2_v;
  wire [EW-1:0] push2_entry;

  asg_spk_label_exec #(
      .CW      (CW),
      .RW      (RW),
      .SW      (SW),
      .EW      (EW),
      .HELD    (HELD),
      .SPK_ROWS(SPK_ROWS)
  ) u_exec (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .slot_a        (slot_a),
      .slot_b        (slot_b),
      .size          (par_spk_size),
      .diff          (par_spk_diff),
      .stage6        (stage6),
      .stage6_next   (stage6_next),
      .stage5        (stage5),
      .fix_tomb_up   (fix_tomb_up),
      .fix_run_kept  (fix_run_kept),
      .fix_tomb_v    (fix_tomb_v),
      .fix_tomb_entry(fix_tomb_entry),
      .fix_flag_v    (fix_flag_v),
      .run_open      (run_open),
      .run_root      (run_root),
      .grant         (grant),
      .grant_entry   (grant_entry),
      .want          (want),
      .hand_v        (hand_v),
      .hand_entry    (hand_entry),
      .push1_v       (push1_v),
      .push1_entry   (push1_entry),
      .push2_v       (push2_v),
      .push2_entry   (push2_entry),
      .row_end       (row_end),
      .event_new     (event_new),
      .parent_first  (parent_first),
      .fields_first  (fields_first),
      .event_out     (event_out),
      .link_v        (exec_link_v),
      .link_addr     (exec_link_addr),
      .link_data     (exec_link_data),
      .up_wen        (up_wen),
      .up_waddr      (up_waddr),
      .up_wdata      (up_wdata),
      .list_wen      (list_wen),
      .list_waddr    (list_waddr),
      .list_wrow     (list_wrow),
      .list_wdata    (list_wdata),
      .reg_push      (reg_push),
      .reg_data      (reg_data),
      .flag_v        (exec_flag_v),
      .flag_slot     (exec_flag_slot),
      .corr_cnt      (exec_corr),
      .uncorr_cnt    (exec_uncorr)
  );

  // POOL
  wire        pool_flag_take;
  wire        pool_flag_pend;
  wire [ 1:0] pool_corr;
  wire [ 1:0] pool_uncorr;
  wire        pool_hold;
  // counts for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EW:0] pool_live;
  wire [EW:0] pool_free;
  wire [EW:0] pool_pend;
  /* verilator lint_on UNUSEDSIGNAL */

  asg_spk_label_pool #(
      .MAX_WIDTH(MAX_WIDTH),
      .CW       (CW),
      .POOL     (POOL),
      .EW       (EW),
      .POOL_LOW (POOL_LOW)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .width      (width),
      .decide     (decide),
      .pixel      (decide && stage6[T_LAB]),
      .want       (want),
      .hand_v     (hand_v),
      .hand_entry (hand_entry),
      .push1_v    (push1_v),
      .push1_entry(push1_entry),
      .push2_v    (push2_v),
      .push2_entry(push2_entry),
      .grant      (grant),
      .grant_entry(grant_entry),
      .flag_take  (pool_flag_take),
      .flag_pend  (pool_flag_pend),
      .corr_cnt   (pool_corr),
      .uncorr_cnt (pool_uncorr),
      .hold       (pool_hold),
      .live_count (pool_live),
      .free_count (pool_free),
      .pend_count (pool_pend)
  );

  // A free-list or pending word dropped at the decision flags the pixel
  // decided, as a damaged row-line word does.
  wire [2:0] flag_v = exec_flag_v | {2'b00, pool_flag_take || pool_flag_pend};

  // OUTPUTS
  wire link_hold;
  wire reg_hold;
  wire flag_hold;
  wire mark_full;

  asg_spk_label_out #(
      .SW       (SW),
      .Y_W      (Y_W),
      .ROW_CNT_W(ROW_CNT_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .event_new     (event_new),
      .exec_link_v   (exec_link_v),
      .exec_link_addr(exec_link_addr),
      .exec_link_data(exec_link_data),
      .reg_push      (reg_push),
      .reg_data      (reg_data),
      .exec_flag_v   (flag_v),
      .exec_flag_slot(exec_flag_slot),
      .row_end       (row_end),
      .rows_total    (rows_total),
      .link_wen      (link_wen),
      .link_waddr    (link_waddr),
      .link_wdata    (link_wdata),
      .reg_valid     (reg_valid),
      .reg_ready     (reg_ready),
      .reg_root      (reg_root),
      .reg_tail_a    (reg_tail_a),
      .reg_head_b    (reg_head_b),
      .reg_tail_b    (reg_tail_b),
      .reg_has_b     (reg_has_b),
      .reg_area      (reg_area),
      .flag_valid    (flag_valid),
      .flag_ready    (flag_ready),
      .flag_slot     (flag_slot),
      .rows_labelled (rows_labelled),
      .label_done    (label_done),
      .link_hold     (link_hold),
      .reg_hold      (reg_hold),
      .flag_hold     (flag_hold),
      .mark_full     (mark_full)
  );

  // FREEZE
  // A repair's kept region is written in the third cycle after its decision.
  wire w3_hold = event_new && fw3[0];
  wire frozen = link_hold || w3_hold || reg_hold || flag_hold || mark_full || fix_busy ||
      pool_hold || label_done;

  assign go = active_reg && !phase_reg && !frozen;

  // SECDED EVENT COUNTS
  // Every row-line, row-above and root-list read is used, so these count on
  // return, and a read that completes just before an abort is counted. The
  // parent and fields reads count at the decision, as a window may replace
  // them. The counts are not cleared with a job, so a read that completes in
  // the cycle of the clear still counts.
  localparam STREAM_CNT_W = 2;  // up to three reads a cycle

  reg [STREAM_CNT_W-1:0] stream_corr_reg;
  reg [STREAM_CNT_W-1:0] stream_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_corr_reg   <= {STREAM_CNT_W{1'b0}};
      stream_uncorr_reg <= {STREAM_CNT_W{1'b0}};
    end else begin
      stream_corr_reg   <= {1'b0, line_corr} + {1'b0, up_corr} + {1'b0, list_corr};
      stream_uncorr_reg <= {1'b0, line_uncorr} + {1'b0, up_uncorr} + {1'b0, list_uncorr};
    end
  end

  assign ecc_corr_cnt = exec_corr + {2'b00, fix_corr} + {2'b00, stream_corr_reg} +
      {2'b00, pool_corr};
  assign ecc_uncorr_cnt = exec_uncorr + {2'b00, fix_uncorr} + {2'b00, stream_uncorr_reg} +
      {2'b00, pool_uncorr};

  // RAM SELECT SUMMARY
  // For the bound checkers only, so it is no port and costs no timing. Every
  // read is made in a running slot or by a repair, so the slot and repair
  // cycles with the writes cover every select without the read enables' long
  // paths from the RAM outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // The pool writes its lists in the two cycles after a decision and reads
  // ahead until four words per list are held or in flight. Nothing else
  // moves its lists, so its selects end four cycles after the last decision.
  reg [3:0] decided_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      decided_reg <= 4'd0;
    end else begin
      decided_reg <= {decided_reg[2:0], decide};
    end
  end

  assign ram_busy = slot_a || slot_b || fix_busy || take_in || parent_wen || fields_wen ||
      up_write || list_write || (decided_reg != 4'd0);

endmodule
