// Labeller outputs: link writes, region hand-over, flags and the count of rows labelled.
module asg_spk_label_out #(
    parameter SW        = 15,
    parameter Y_W       = 11,
    parameter ROW_CNT_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // writes of the last decision, valid in the cycle after it
    input wire            event_new,
    input wire [     2:0] exec_link_v,
    input wire [3*SW-1:0] exec_link_addr,
    input wire [3*SW-1:0] exec_link_data,
    input wire            reg_push,
    input wire [4*SW+9:0] reg_data,
    input wire [     2:0] exec_flag_v,
    input wire [3*SW-1:0] exec_flag_slot,
    input wire            row_end,
    input wire [ Y_W+1:0] rows_total,

    output wire                 link_wen,
    output wire [       SW-1:0] link_waddr,
    output wire [       SW-1:0] link_wdata,
    output wire                 reg_valid,
    input  wire                 reg_ready,
    output wire [       SW-1:0] reg_root,
    output wire [       SW-1:0] reg_tail_a,
    output wire [       SW-1:0] reg_head_b,
    output wire [       SW-1:0] reg_tail_b,
    output wire                 reg_has_b,
    output wire [          8:0] reg_area,
    output wire                 flag_valid,
    input  wire                 flag_ready,
    output wire [       SW-1:0] flag_slot,
    output wire [ROW_CNT_W-1:0] rows_labelled,
    output wire                 label_done,

    // the next slot must wait
    output wire link_hold,
    output wire reg_hold,
    output wire flag_hold,
    output wire mark_full
);

  localparam REG_DEPTH = 4;
  localparam FLAG_DEPTH = 8;
  localparam MARK_DEPTH = 4;
  // Counts of regions and flags, compared with a row's mark by the sign of the
  // difference. A count may trail a mark by a full queue and its pending
  // entries (11 flags), and lead the head mark by what the rows behind it
  // produce before the marks fill (at most three flags a slot over four rows
  // of 2^CW slots, less than 2^(SW+2) with SW >= CW + 3). Both stay within half
  // the range at SW + 3 bits.
  localparam CNT_W = SW + 3;
  localparam MARK_W = 2 * CNT_W + 1;  // {last, flags, regions}
  localparam MARK_REG = 0;
  localparam MARK_FLAG = CNT_W;
  localparam MARK_LAST = 2 * CNT_W;
  localparam FLAG_N = 3;  // flags of one decision: the pixel, the one above, the entry's
  localparam FLAG_N_W = 2;

  // LINK WRITES
  // Up to three links a decision leave one a cycle. A decision with three
  // freezes the next slot, so the third write never meets the next decision's.
  reg     [     1:0] link_pend_v_reg;
  reg     [2*SW-1:0] link_pend_addr_reg;
  reg     [2*SW-1:0] link_pend_data_reg;
  reg                link_now_v;
  reg     [  SW-1:0] link_now_addr;
  reg     [  SW-1:0] link_now_data;
  reg     [     1:0] link_rest_v;
  reg     [2*SW-1:0] link_rest_addr;
  reg     [2*SW-1:0] link_rest_data;
  integer            l;

  always @(*) begin
    link_now_v = 1'b0;
    link_now_addr = {SW{1'b0}};
    link_now_data = {SW{1'b0}};
    link_rest_v = 2'b00;
    link_rest_addr = {2 * SW{1'b0}};
    link_rest_data = {2 * SW{1'b0}};
    if (event_new) begin
      for (l = 2; l >= 0; l = l - 1) begin
        if (exec_link_v[l]) begin
          link_rest_v = {link_rest_v[0], link_now_v};
          link_rest_addr = {link_rest_addr[SW-1:0], link_now_addr};
          link_rest_data = {link_rest_data[SW-1:0], link_now_data};
          link_now_v = 1'b1;
          link_now_addr = exec_link_addr[l*SW+:SW];
          link_now_data = exec_link_data[l*SW+:SW];
        end
      end
    end else begin
      link_now_v = link_pend_v_reg[0];
      link_now_addr = link_pend_addr_reg[SW-1:0];
      link_now_data = link_pend_data_reg[SW-1:0];
      link_rest_v = {1'b0, link_pend_v_reg[1]};
      link_rest_addr = {{SW{1'b0}}, link_pend_addr_reg[2*SW-1:SW]};
      link_rest_data = {{SW{1'b0}}, link_pend_data_reg[2*SW-1:SW]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      link_pend_v_reg <= 2'b00;
    end else begin
      link_pend_v_reg <= link_rest_v;
    end
  end

  always @(posedge clk) begin
    link_pend_addr_reg <= link_rest_addr;
    link_pend_data_reg <= link_rest_data;
  end

  assign link_wen   = link_now_v;
  assign link_waddr = link_now_addr;
  assign link_wdata = link_now_data;

  assign link_hold  = event_new && (exec_link_v == 3'b111);

  // REGION HAND-OVER
  wire [ 4*SW+9:0] reg_head;
  wire             reg_empty;
  wire             reg_full_unused;
  wire [      2:0] reg_count;
  wire             reg_pop = reg_valid && reg_ready;
  reg  [CNT_W-1:0] reg_pushed_reg;
  reg  [CNT_W-1:0] reg_popped_reg;

  asg_fifo #(
      .WIDTH(4 * SW + 10),
      .DEPTH(REG_DEPTH)
  ) u_regions (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (reg_push),
      .push_data(reg_data),
      .pop      (reg_pop),
      .head_data(reg_head),
      .empty    (reg_empty),
      .full     (reg_full_unused),
      .count    (reg_count)
  );

  assign reg_valid  = !reg_empty;
  assign reg_root   = reg_head[0+:SW];
  assign reg_tail_a = reg_head[SW+:SW];
  assign reg_head_b = reg_head[2*SW+:SW];
  assign reg_tail_b = reg_head[3*SW+:SW];
  assign reg_has_b  = reg_head[4*SW];
  assign reg_area   = reg_head[4*SW+1+:9];

  assign reg_hold   = ({1'b0, reg_count} + {3'b000, reg_push}) >= REG_DEPTH[3:0];

  // FLAGS
  // A decision flags up to three pixels. Flags are rare, so the pipeline
  // freezes while they enter the queue one a cycle.
  reg     [   FLAG_N-1:0] flag_pend_v_reg;
  reg     [FLAG_N*SW-1:0] flag_pend_slot_reg;
  wire    [   FLAG_N-1:0] flag_src_v = event_new ? exec_flag_v : flag_pend_v_reg;
  wire    [FLAG_N*SW-1:0] flag_src_slot = event_new ? exec_flag_slot : flag_pend_slot_reg;
  reg     [          1:0] flag_pick;
  wire                    flag_fifo_full;
  wire                    flag_push = (flag_src_v != {FLAG_N{1'b0}}) && !flag_fifo_full;
  wire                    flag_empty;
  // The flag queue is bounded by the freeze on pending flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [          3:0] flag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    flag_pop = flag_valid && flag_ready;
  reg     [    CNT_W-1:0] flag_loaded_reg;
  reg     [    CNT_W-1:0] flag_taken_reg;
  reg     [ FLAG_N_W-1:0] flag_load_n;
  integer                 fl;

  always @(*) begin
    flag_pick   = 2'd0;
    flag_load_n = {FLAG_N_W{1'b0}};
    for (fl = FLAG_N - 1; fl >= 0; fl = fl - 1) begin
      if (flag_src_v[fl]) flag_pick = fl[1:0];
      if (event_new && exec_flag_v[fl]) flag_load_n = flag_load_n + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      flag_pend_v_reg <= {FLAG_N{1'b0}};
    end else begin
      flag_pend_v_reg <= flag_push ? (flag_src_v & ~({{(FLAG_N - 1) {1'b0}}, 1'b1} << flag_pick)) :
          flag_src_v;
    end
  end

  always @(posedge clk) begin
    flag_pend_slot_reg <= flag_src_slot;
  end

  // The pick only names one of the three flags.
  reg [SW-1:0] flag_push_slot;

  always @(*) begin
    case (flag_pick)
      2'd1: flag_push_slot = flag_src_slot[SW+:SW];
      2'd2: flag_push_slot = flag_src_slot[2*SW+:SW];
      default: flag_push_slot = flag_src_slot[0+:SW];
    endcase
  end

  asg_fifo #(
      .WIDTH(SW),
      .DEPTH(FLAG_DEPTH)
  ) u_flags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (flag_push),
      .push_data(flag_push_slot),
      .pop      (flag_pop),
      .head_data(flag_slot),
      .empty    (flag_empty),
      .full     (flag_fifo_full),
      .count    (flag_count)
  );

  assign flag_valid = !flag_empty;

  assign flag_hold  = (flag_pend_v_reg != {FLAG_N{1'b0}}) ||
      (event_new && exec_flag_v != {FLAG_N{1'b0}});

  // ROWS LABELLED
  // A row counts once its last pixel is decided and every region and flag it
  // produced has been taken.
  wire [MARK_W-1:0] mark_head;
  wire mark_empty;
  wire [2:0] mark_count_unused;
  reg row_end_reg;
  reg row_drain_reg;
  reg [ROW_CNT_W-1:0] rows_labelled_reg;
  reg label_done_reg;
  reg [Y_W+1:0] exec_y_reg;
  // A mark is reached when the difference is not negative.
  wire [CNT_W-1:0] reg_ahead = reg_popped_reg - mark_head[MARK_REG+:CNT_W];
  wire [CNT_W-1:0] flag_ahead = flag_taken_reg - mark_head[MARK_FLAG+:CNT_W];
  wire mark_ok = !mark_empty && !reg_ahead[CNT_W-1] && !flag_ahead[CNT_W-1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      row_end_reg   <= 1'b0;
      row_drain_reg <= 1'b0;
      exec_y_reg    <= {(Y_W + 2) {1'b0}};
    end else begin
      row_end_reg <= row_end;
      if (row_end) begin
        row_drain_reg <= (exec_y_reg == rows_total - 1'b1);
        exec_y_reg    <= exec_y_reg + 1'b1;
      end
    end
  end

  // Marks are taken in the cycle after the decision, when its hand-over and
  // flags are counted.
  asg_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_marks (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .push(row_end_reg),
      .push_data({
        row_drain_reg,
        flag_loaded_reg + {{(CNT_W - FLAG_N_W) {1'b0}}, flag_load_n},
        reg_pushed_reg + {{(CNT_W - 1) {1'b0}}, reg_push}
      }),
      .pop(mark_ok),
      .head_data(mark_head),
      .empty(mark_empty),
      .full(mark_full),
      .count(mark_count_unused)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reg_pushed_reg    <= {CNT_W{1'b0}};
      reg_popped_reg    <= {CNT_W{1'b0}};
      flag_loaded_reg   <= {CNT_W{1'b0}};
      flag_taken_reg    <= {CNT_W{1'b0}};
      rows_labelled_reg <= {ROW_CNT_W{1'b0}};
      label_done_reg    <= 1'b0;
    end else begin
      reg_pushed_reg  <= reg_pushed_reg + {{(CNT_W - 1) {1'b0}}, reg_push};
      reg_popped_reg  <= reg_popped_reg + {{(CNT_W - 1) {1'b0}}, reg_pop};
      flag_loaded_reg <= flag_loaded_reg + {{(CNT_W - FLAG_N_W) {1'b0}}, flag_load_n};
      flag_taken_reg  <= flag_taken_reg + {{(CNT_W - 1) {1'b0}}, flag_pop};
      if (mark_ok) begin
        if (mark_head[MARK_LAST]) begin
          label_done_reg <= 1'b1;
        end else begin
          rows_labelled_reg <= rows_labelled_reg + 1'b1;
        end
      end
    end
  end

  assign rows_labelled = rows_labelled_reg;
  assign label_done    = label_done_reg;

endmodule
