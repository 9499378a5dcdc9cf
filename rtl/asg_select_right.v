// Right disparity by running diagonal minima, and the left-right check.
`include "asg_defs.vh"

module asg_select_right #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter MAX_G     = MAX_DISP / LANES,
    parameter GI_W      = (MAX_G > 1) ? $clog2(MAX_G) : 1,
    parameter D_W       = $clog2(MAX_DISP),
    parameter X_W       = $clog2(MAX_WIDTH) + 1,
    parameter Y_W       = 11,
    parameter OFF_W     = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        advance,
    input  wire [               D_W:0] num_disp,
    input  wire [             X_W-1:0] width,
    input  wire [             Y_W-1:0] height,
    // group stream
    input  wire                        in_valid,
    input  wire [`ASG_SUM_W*LANES-1:0] in_data,
    input  wire [            GI_W-1:0] in_group,
    input  wire                        in_first,
    input  wire                        in_last,
    input  wire [             X_W-1:0] in_x,
    input  wire                        in_row_end,
    // left results in raster order
    input  wire                        lq_push,
    input  wire [             D_W-1:0] lq_dstar,
    input  wire [           OFF_W-1:0] lq_off,
    input  wire                        lq_unique,
    input  wire [   `ASG_MARGIN_W-1:0] lq_margin,
    input  wire                        lq_flag,
    // checked pixels
    output wire                        res_valid,
    output wire [     `ASG_DISP_W-1:0] res_disp,
    output wire [   `ASG_MARGIN_W-1:0] res_margin,
    output wire                        res_flag,
    output wire                        res_eol,
    output wire                        res_eof
);

  localparam SUM_W = `ASG_SUM_W;
  localparam LANE_W = $clog2(LANES);
  localparam MARGIN_W = `ASG_MARGIN_W;
  localparam DISP_W = `ASG_DISP_W;
  localparam H_DEPTH = 1 << (D_W + 1);  // final right disparities by xr
  localparam H_W = D_W + 1;
  localparam LQ_DEPTH = MAX_DISP + 8;  // left results awaiting their partner
  localparam LQ_PTR_W = $clog2(LQ_DEPTH);
  localparam LQ_CNT_W = $clog2(LQ_DEPTH + 1);
  localparam LQ_W = D_W + OFF_W + 1 + MARGIN_W + 1;
  localparam [LQ_PTR_W-1:0] LQ_LAST = LQ_DEPTH[LQ_PTR_W-1:0] - 1'b1;
  localparam CREDIT_W = D_W + 2;
  localparam XS_W = X_W + 2;  // signed right coordinates

  // RUNNING MINIMA, SLICE READ
  // Entry k holds the minimum over d so far for right pixel x - k. Group 0
  // shifts every entry by one pixel in the same cycle as its own update.
  reg [SUM_W*MAX_DISP-1:0] rm_val_reg;
  reg [  D_W*MAX_DISP-1:0] rm_d_reg;
  reg [   SUM_W*LANES-1:0] old_val;
  reg [     D_W*LANES-1:0] old_d;
  reg [   SUM_W*LANES-1:0] upd_val;
  reg [     D_W*LANES-1:0] upd_d;
  reg [           D_W-1:0] cand_d;
  reg                      take;

  always @(*) begin : slice_read
    integer l;
    integer g;
    old_val = {SUM_W * LANES{1'b0}};
    old_d   = {D_W * LANES{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      if (in_first) begin
        if (l > 0) begin
          old_val[l*SUM_W+:SUM_W] = rm_val_reg[(l-1)*SUM_W+:SUM_W];
          old_d[l*D_W+:D_W]       = rm_d_reg[(l-1)*D_W+:D_W];
        end
      end else begin
        for (g = 1; g < MAX_G; g = g + 1) begin
          if ({{(32 - GI_W) {1'b0}}, in_group} == g) begin
            old_val[l*SUM_W+:SUM_W] = rm_val_reg[(g*LANES+l)*SUM_W+:SUM_W];
            old_d[l*D_W+:D_W]       = rm_d_reg[(g*LANES+l)*D_W+:D_W];
          end
        end
      end
    end
  end

  // RUNNING MINIMA, COMPARE
  // d rises with every update of an entry, so a strict compare keeps the lowest d.
  always @(*) begin : minimum_compare
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      cand_d = {in_group, l[LANE_W-1:0]};
      take = (in_first && (l == 0)) || (in_data[l*SUM_W+:SUM_W] < old_val[l*SUM_W+:SUM_W]);
      upd_val[l*SUM_W+:SUM_W] = take ? in_data[l*SUM_W+:SUM_W] : old_val[l*SUM_W+:SUM_W];
      upd_d[l*D_W+:D_W] = take ? cand_d : old_d[l*D_W+:D_W];
    end
  end

  // RUNNING MINIMA, WRITE
  wire rm_step;

  assign rm_step = advance && in_valid;

  genvar k;
  generate
    for (k = 0; k < MAX_DISP; k = k + 1) begin : g_entry
      localparam SLICE = k / LANES;
      localparam LANE = k % LANES;

      wire in_slice;

      assign in_slice = ({{(32 - GI_W) {1'b0}}, in_group} == SLICE);

      if (k == 0) begin : g_head
        always @(posedge clk) begin
          if (rm_step && in_slice) begin
            rm_d_reg[D_W-1:0]     <= upd_d[D_W-1:0];
            rm_val_reg[SUM_W-1:0] <= upd_val[SUM_W-1:0];
          end
        end
      end else begin : g_body
        wire             active;
        wire             shift;
        wire [  D_W-1:0] shift_d;
        wire [  D_W-1:0] d_next;
        wire [SUM_W-1:0] shift_val;

        assign active = (k < num_disp);
        assign shift = in_first;
        assign shift_d = rm_d_reg[(k-1)*D_W+:D_W];
        assign shift_val = rm_val_reg[(k-1)*SUM_W+:SUM_W];
        assign d_next    = in_slice ? upd_d[LANE*D_W+:D_W] : shift ? shift_d : rm_d_reg[k*D_W+:D_W];

        always @(posedge clk) begin
          if (rm_step && active && (in_slice || shift)) begin
            rm_d_reg[k*D_W+:D_W]       <= d_next;
            rm_val_reg[k*SUM_W+:SUM_W] <= in_slice ? upd_val[LANE*SUM_W+:SUM_W] : shift_val;
          end
        end
      end
    end
  endgenerate

  // FINAL RIGHT DISPARITIES
  // Lane LANES-1 of the last group closes entry D-1, which is right pixel x-D+1.
  // At the row end the open entries are copied whole to the flush array.
  reg  [D_W-1:0] hist_reg    [ 0:H_DEPTH-1];
  reg  [D_W-1:0] flush_reg   [0:MAX_DISP-1];
  wire [  X_W:0] emit_xr;
  wire           emit;
  wire [  D_W:0] flush_count;
  wire [  X_W:0] width_wide;

  assign width_wide = {1'b0, width};
  assign emit_xr = {1'b0, in_x} - {{(X_W - D_W) {1'b0}}, num_disp} + 1'b1;
  assign emit = rm_step && in_last && !emit_xr[X_W];
  assign flush_count = (width_wide < {{(X_W - D_W) {1'b0}}, num_disp}) ? width[D_W:0] :
                       num_disp - 1'b1;

  always @(posedge clk) begin
    if (emit) begin
      hist_reg[emit_xr[H_W-1:0]] <= upd_d[(LANES-1)*D_W+:D_W];
    end
  end

  // The copy is taken from the registers in the cycle after the last update,
  // before any change by the next row can reach them.
  reg snapshot_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      snapshot_reg <= 1'b0;
    end else begin
      snapshot_reg <= rm_step && in_row_end;
    end
  end

  // A job reads at most num_disp - 1 entries. The last entry has the same
  // write as the others, so that no entry is left without a driver.
  generate
    for (k = 0; k < MAX_DISP; k = k + 1) begin : g_flush
      always @(posedge clk) begin
        if (snapshot_reg && (k < num_disp - 1'b1)) begin
          flush_reg[k] <= rm_d_reg[k*D_W+:D_W];
        end
      end
    end
  endgenerate

  // LEFT QUEUE
  reg  [    LQ_W-1:0] lq_mem_reg   [0:LQ_DEPTH-1];
  reg  [LQ_PTR_W-1:0] lq_wr_reg;
  reg  [LQ_PTR_W-1:0] lq_rd_reg;
  reg  [LQ_CNT_W-1:0] lq_count_reg;
  reg  [CREDIT_W-1:0] credit_reg;
  wire                lq_do_push;
  wire                lq_do_pop;
  wire [CREDIT_W-1:0] credit_inc;

  assign lq_do_push = advance && lq_push;
  assign lq_do_pop  = advance && (credit_reg != {CREDIT_W{1'b0}}) &&
                      (lq_count_reg != {LQ_CNT_W{1'b0}});
  assign credit_inc = {{(CREDIT_W - 1) {1'b0}}, emit} +
                      ((rm_step && in_row_end) ? {{(CREDIT_W - D_W - 1) {1'b0}}, flush_count} :
                                                 {CREDIT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      lq_wr_reg    <= {LQ_PTR_W{1'b0}};
      lq_rd_reg    <= {LQ_PTR_W{1'b0}};
      lq_count_reg <= {LQ_CNT_W{1'b0}};
      credit_reg   <= {CREDIT_W{1'b0}};
    end else begin
      if (lq_do_push) begin
        lq_wr_reg <= (lq_wr_reg == LQ_LAST) ? {LQ_PTR_W{1'b0}} : lq_wr_reg + 1'b1;
      end
      if (lq_do_pop) begin
        lq_rd_reg <= (lq_rd_reg == LQ_LAST) ? {LQ_PTR_W{1'b0}} : lq_rd_reg + 1'b1;
      end
      lq_count_reg <= lq_count_reg + {{(LQ_CNT_W - 1) {1'b0}}, lq_do_push} -
                      {{(LQ_CNT_W - 1) {1'b0}}, lq_do_pop};
      credit_reg <= credit_reg + credit_inc - {{(CREDIT_W - 1) {1'b0}}, lq_do_pop};
    end
  end

  always @(posedge clk) begin
    if (lq_do_push) begin
      lq_mem_reg[lq_wr_reg] <= {lq_flag, lq_margin, lq_unique, lq_off, lq_dstar};
    end
  end

  // RESOLVE, POP
  reg  [X_W-1:0] res_x_reg;
  reg  [Y_W-1:0] res_y_reg;
  wire           res_row_end;
  wire           res_frame_end;

  assign res_row_end   = (res_x_reg == width - 1'b1);
  assign res_frame_end = res_row_end && (res_y_reg == height - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      res_x_reg <= {X_W{1'b0}};
      res_y_reg <= {Y_W{1'b0}};
    end else if (lq_do_pop) begin
      res_x_reg <= res_row_end ? {X_W{1'b0}} : res_x_reg + 1'b1;
      if (res_row_end) begin
        res_y_reg <= res_frame_end ? {Y_W{1'b0}} : res_y_reg + 1'b1;
      end
    end
  end

  reg            ra_valid_reg;
  reg [LQ_W-1:0] ra_entry_reg;
  reg [ X_W-1:0] ra_x_reg;
  reg            ra_eol_reg;
  reg            ra_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ra_valid_reg <= 1'b0;
    end else if (advance) begin
      ra_valid_reg <= lq_do_pop;
    end
  end

  always @(posedge clk) begin
    if (lq_do_pop) begin
      if ({1'b0, lq_rd_reg} < LQ_DEPTH[LQ_PTR_W:0]) begin
        ra_entry_reg <= lq_mem_reg[lq_rd_reg];
      end else begin
        ra_entry_reg <= {LQ_W{1'b0}};
      end
      ra_x_reg   <= res_x_reg;
      ra_eol_reg <= res_row_end;
      ra_eof_reg <= res_frame_end;
    end
  end

  // RESOLVE, PARTNER ADDRESS
  wire [ D_W-1:0] ra_dstar;
  wire [XS_W-1:0] ra_xr;
  wire [XS_W-1:0] ra_xr_reach;
  wire            ra_use_flush;
  wire [ D_W-1:0] ra_flush_index;

  assign ra_dstar       = ra_entry_reg[D_W-1:0];
  assign ra_xr          = {2'b00, ra_x_reg} - {{(XS_W - D_W) {1'b0}}, ra_dstar};
  assign ra_xr_reach    = ra_xr + {{(XS_W - D_W - 1) {1'b0}}, num_disp};
  assign ra_use_flush   = (ra_xr_reach > {1'b0, width_wide});
  assign ra_flush_index = width[D_W-1:0] - 1'b1 - ra_xr[D_W-1:0];

  reg            rb_valid_reg;
  reg [LQ_W-1:0] rb_entry_reg;
  reg            rb_outside_reg;
  reg            rb_use_flush_reg;
  reg [ D_W-1:0] rb_flush_index_reg;
  reg [ H_W-1:0] rb_hist_index_reg;
  reg            rb_eol_reg;
  reg            rb_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rb_valid_reg <= 1'b0;
    end else if (advance) begin
      rb_valid_reg <= ra_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && ra_valid_reg) begin
      rb_entry_reg       <= ra_entry_reg;
      rb_outside_reg     <= ra_xr[XS_W-1];
      rb_use_flush_reg   <= ra_use_flush;
      rb_flush_index_reg <= ra_flush_index;
      rb_hist_index_reg  <= ra_xr[H_W-1:0];
      rb_eol_reg         <= ra_eol_reg;
      rb_eof_reg         <= ra_eof_reg;
    end
  end

  // RESOLVE, CHECK
  wire [     D_W-1:0] rb_dstar;
  wire [   OFF_W-1:0] rb_off;
  wire                rb_unique;
  wire [MARGIN_W-1:0] rb_margin;
  wire                rb_flag;
  wire [     D_W-1:0] partner;
  wire [       D_W:0] partner_diff;
  wire                partner_near;
  wire                rb_good;
  wire [  DISP_W-1:0] rb_disp;

  assign {rb_flag, rb_margin, rb_unique, rb_off, rb_dstar} = rb_entry_reg;
  assign partner = rb_use_flush_reg ? flush_reg[rb_flush_index_reg] : hist_reg[rb_hist_index_reg];
  assign partner_diff = {1'b0, rb_dstar} - {1'b0, partner};
  assign partner_near = (partner_diff == {(D_W + 1) {1'b0}}) ||
                        (partner_diff == {{D_W{1'b0}}, 1'b1}) ||
                        (partner_diff == {(D_W + 1) {1'b1}});
  assign rb_good = !rb_outside_reg && partner_near && rb_unique;
  assign rb_disp = rb_good ? ({{(DISP_W - D_W - 4) {1'b0}}, rb_dstar, 4'b0000} +
                              {{(DISP_W - OFF_W) {rb_off[OFF_W-1]}}, rb_off}) :
                             `ASG_DISP_INVALID;

  reg                res_valid_reg;
  reg [  DISP_W-1:0] res_disp_reg;
  reg [MARGIN_W-1:0] res_margin_reg;
  reg                res_flag_reg;
  reg                res_eol_reg;
  reg                res_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      res_valid_reg <= 1'b0;
    end else if (advance) begin
      res_valid_reg <= rb_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && rb_valid_reg) begin
      res_disp_reg   <= rb_disp;
      res_margin_reg <= rb_margin;
      res_flag_reg   <= rb_flag;
      res_eol_reg    <= rb_eol_reg;
      res_eof_reg    <= rb_eof_reg;
    end
  end

  assign res_valid  = res_valid_reg;
  assign res_disp   = res_disp_reg;
  assign res_margin = res_margin_reg;
  assign res_flag   = res_flag_reg;
  assign res_eol    = res_eol_reg;
  assign res_eof    = res_eof_reg;

endmodule
