// Warp-grid interpolator: grid row ring, column reads and the vertical step.
`include "asg_defs.vh"

module asg_warp #(
    parameter MAX_WIDTH = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    input  wire [     `ASG_ADDR_W-1:0] par_grid_addr,
    input  wire [   `ASG_STRIDE_W-1:0] par_grid_stride,
    input  wire [    `ASG_WIDTH_W-1:0] par_width,
    input  wire [   `ASG_HEIGHT_W-1:0] par_height,
    // grid row requests
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [     `ASG_ADDR_W-1:0] m_req_addr,
    output wire [`ASG_REQ_BYTES_W-1:0] m_req_bytes,
    input  wire                        s_rsp_valid,
    input  wire [ `ASG_AXI_DATA_W-1:0] s_rsp_data,
    input  wire                        s_rsp_last,
    output wire                        m_rsp_credit,
    // left coordinates
    output wire                        m_coord_l_valid,
    input  wire                        m_coord_l_ready,
    output wire [    `ASG_COORD_W-1:0] m_coord_l_sx,
    output wire [    `ASG_COORD_W-1:0] m_coord_l_sy,
    output wire                        m_coord_l_poison,
    output wire                        m_coord_l_eol,
    output wire                        m_coord_l_eof,
    // right coordinates
    output wire                        m_coord_r_valid,
    input  wire                        m_coord_r_ready,
    output wire [    `ASG_COORD_W-1:0] m_coord_r_sx,
    output wire [    `ASG_COORD_W-1:0] m_coord_r_sy,
    output wire                        m_coord_r_poison,
    output wire                        m_coord_r_eol,
    output wire                        m_coord_r_eof,
    output wire [  `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [  `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam NODE_W = `ASG_AXI_DATA_W;
  localparam FIELD_W = `ASG_COORD_W;
  localparam FIELDS = 4;
  localparam FRAC_W = 4;
  localparam COL_W = FIELD_W + FRAC_W;  // vertical sum, signed
  localparam COLS_W = FIELDS * COL_W;
  localparam MAX_NX = (MAX_WIDTH + 14) / 16 + 1;
  localparam RING_ROWS = 3;
  localparam RING_WORDS = RING_ROWS * MAX_NX;
  localparam RAM_AW = $clog2(RING_WORDS);
  localparam NX_W = $clog2(MAX_NX + 1);
  localparam H_W = `ASG_HEIGHT_W;
  localparam BAND_W = H_W - FRAC_W;
  localparam ROW_W = BAND_W + 1;  // grid rows, up to ceil((H - 1) / 16) + 1
  localparam BYTES_W = `ASG_REQ_BYTES_W;
  localparam COL_DEPTH = 5;  // the queue head and four FIFO entries
  localparam [FRAC_W-1:0] ROUND_HALF = 4'd8;  // the 128 of the horizontal step, over 16
  localparam DIFF_W = FIELD_W + 1;  // lower minus upper node
  localparam HIGH_W = COL_W - 2;  // product by fy[3:2], weight 4
  localparam COMMIT_W = $clog2(COL_DEPTH + 1);
  localparam TAG_W = FRAC_W + 3;
  localparam LAST_BASE = (RING_ROWS - 1) * MAX_NX;
  localparam [RAM_AW-1:0] SLOT_STEP = MAX_NX[RAM_AW-1:0];
  localparam [RAM_AW-1:0] SLOT_LAST = LAST_BASE[RAM_AW-1:0];

  // JOB STATE
  reg                      run_reg;
  reg  [         NX_W-1:0] nx_reg;
  reg  [        ROW_W-1:0] ny_reg;
  reg  [`ASG_STRIDE_W-1:0] stride_reg;
  reg  [          H_W-1:0] height_last_reg;
  wire [         NX_W-1:0] nx_calc;
  wire [        ROW_W-1:0] ny_calc;

  // GRID GEOMETRY
  // The parameters hold from job_start, so the stride and the last row are
  // copied there and the address and row checks start from a register.
  // Node counts are ceil((n - 1) / 16) + 1. The width never exceeds
  // MAX_WIDTH, so only the low bits of the rounded width are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `ASG_WIDTH_W-1:0] width_round;
  wire [`ASG_HEIGHT_W-1:0] height_round;
  /* verilator lint_on UNUSEDSIGNAL */
  assign width_round  = par_width + 16'd14;
  assign height_round = par_height + 16'd14;
  assign nx_calc      = width_round[NX_W+FRAC_W-1:FRAC_W] + 1'b1;
  assign ny_calc      = {1'b0, height_round[H_W-1:FRAC_W]} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg         <= 1'b0;
      nx_reg          <= {NX_W{1'b0}};
      ny_reg          <= {ROW_W{1'b0}};
      stride_reg      <= {`ASG_STRIDE_W{1'b0}};
      height_last_reg <= {H_W{1'b0}};
    end else if (job_start) begin
      run_reg         <= 1'b1;
      nx_reg          <= nx_calc;
      ny_reg          <= ny_calc;
      stride_reg      <= par_grid_stride;
      height_last_reg <= par_height - 1'b1;
    end
  end

  function [RAM_AW-1:0] next_slot;
    input [RAM_AW-1:0] base;
    begin
      next_slot = (base == SLOT_LAST) ? {RAM_AW{1'b0}} : base + SLOT_STEP;
    end
  endfunction

  // READ POSITION
  reg  [   H_W-1:0] rd_y_reg;
  reg  [   H_W-1:0] rd_y_plus_reg;  // rd_y_reg + 1, a cycle late
  reg  [  NX_W-1:0] rd_col_reg;
  reg               rd_bottom_reg;  // next read is node (i, j + 1)
  reg               rd_done_reg;
  reg  [RAM_AW-1:0] rd_top_base_reg;
  reg  [RAM_AW-1:0] rd_bottom_base_reg;
  wire [BAND_W-1:0] rd_band;
  wire [FRAC_W-1:0] rd_fy;

  assign rd_band = rd_y_reg[H_W-1:FRAC_W];
  assign rd_fy   = rd_y_reg[FRAC_W-1:0];

  // ROW REQUESTS
  // Row r goes to ring slot r mod 3, which is free once the reads have left
  // band r - 3.
  reg                    req_valid_reg;
  reg  [`ASG_ADDR_W-1:0] req_addr_reg;
  reg  [`ASG_ADDR_W-1:0] next_addr_reg;  // the row after req_addr_reg
  reg  [      ROW_W-1:0] req_rows_reg;
  wire [      ROW_W-1:0] free_rows;
  wire                   req_issue;

  assign free_rows = {1'b0, rd_band} + RING_ROWS[ROW_W-1:0];
  assign req_issue = run_reg & ~req_valid_reg & (req_rows_reg != ny_reg) & (req_rows_reg < free_rows);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      req_valid_reg <= 1'b0;
      req_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      req_rows_reg  <= {ROW_W{1'b0}};
    end else if (job_start) begin
      req_valid_reg <= 1'b0;
      req_addr_reg  <= par_grid_addr;
      req_rows_reg  <= {ROW_W{1'b0}};
    end else if (req_issue) begin
      req_valid_reg <= 1'b1;
      req_rows_reg  <= req_rows_reg + 1'b1;
    end else if (m_req_valid && m_req_ready) begin
      req_valid_reg <= 1'b0;
      req_addr_reg  <= next_addr_reg;
    end
  end

  // The next row address is formed a cycle ahead. A request is accepted no
  // earlier than two cycles after req_addr_reg last changed, so it is always
  // current, and the ready input only selects it.
  always @(posedge clk) begin
    next_addr_reg <= req_addr_reg + {{(`ASG_ADDR_W - `ASG_STRIDE_W) {1'b0}}, stride_reg};
  end

  assign m_req_valid = req_valid_reg;
  assign m_req_addr  = req_addr_reg;
  assign m_req_bytes = {{(BYTES_W - NX_W - 3) {1'b0}}, nx_reg, 3'b000};

  // RESPONSE LANDING
  // Response words are registered and written in the next cycle. A write
  // always takes the port, so no word waits and the credit goes back with it.
  reg               rsp_valid_reg;
  reg  [NODE_W-1:0] rsp_data_reg;
  reg               rsp_last_reg;
  reg  [  NX_W-1:0] wr_col_reg;
  reg  [RAM_AW-1:0] wr_base_reg;
  reg  [ ROW_W-1:0] landed_reg;  // grid rows written whole
  wire              wr_go;
  wire [RAM_AW-1:0] wr_addr;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rsp_valid) begin
      rsp_data_reg <= s_rsp_data;
      rsp_last_reg <= s_rsp_last;
    end
  end

  assign wr_go   = rsp_valid_reg;
  assign wr_addr = wr_base_reg + {{(RAM_AW - NX_W) {1'b0}}, wr_col_reg};

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      wr_col_reg  <= {NX_W{1'b0}};
      wr_base_reg <= {RAM_AW{1'b0}};
      landed_reg  <= {ROW_W{1'b0}};
    end else if (wr_go) begin
      if (rsp_last_reg) begin
        wr_col_reg  <= {NX_W{1'b0}};
        wr_base_reg <= next_slot(wr_base_reg);
        landed_reg  <= landed_reg + 1'b1;
      end else begin
        wr_col_reg <= wr_col_reg + 1'b1;
      end
    end
  end

  assign m_rsp_credit = wr_go;

  // COLUMN READS
  // Each column of an output row reads node (i, j) and, unless fy is zero,
  // node (i, j + 1). A column takes its queue entry with its first read.
  reg  [COMMIT_W-1:0] committed_reg;  // queue entries held or reserved
  reg  [COMMIT_W-1:0] committed_next;
  wire                rows_ready;
  wire                col_room;
  wire                rd_go;
  wire                rd_reserve;
  wire                rd_col_end;
  wire                rd_last_col;
  wire                rd_last_row;
  wire [  RAM_AW-1:0] rd_addr;
  wire                col_pop;

  assign rows_ready = (landed_reg > {1'b0, rd_band}) &
                      ((rd_fy == {FRAC_W{1'b0}}) | (landed_reg > {1'b0, rd_band} + 1'b1));
  assign col_room = rd_bottom_reg | (committed_reg != COL_DEPTH[COMMIT_W-1:0]);
  assign rd_go = run_reg & ~rd_done_reg & ~wr_go & rows_ready & col_room;
  assign rd_reserve = rd_go & ~rd_bottom_reg;
  assign rd_col_end = rd_bottom_reg | (rd_fy == {FRAC_W{1'b0}});
  assign rd_last_col = (rd_col_reg == nx_reg - 1'b1);
  assign rd_last_row = (rd_y_reg == height_last_reg);
  assign rd_addr = (rd_bottom_reg ? rd_bottom_base_reg : rd_top_base_reg) +
                   {{(RAM_AW - NX_W) {1'b0}}, rd_col_reg};

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      rd_y_reg           <= {H_W{1'b0}};
      rd_col_reg         <= {NX_W{1'b0}};
      rd_bottom_reg      <= 1'b0;
      rd_done_reg        <= 1'b0;
      rd_top_base_reg    <= {RAM_AW{1'b0}};
      rd_bottom_base_reg <= SLOT_STEP;
    end else if (rd_go) begin
      if (!rd_col_end) begin
        rd_bottom_reg <= 1'b1;
      end else begin
        rd_bottom_reg <= 1'b0;
        if (!rd_last_col) begin
          rd_col_reg <= rd_col_reg + 1'b1;
        end else begin
          rd_col_reg <= {NX_W{1'b0}};
          if (rd_last_row) begin
            rd_done_reg <= 1'b1;
          end else begin
            rd_y_reg <= rd_y_plus_reg;
            if (rd_fy == {FRAC_W{1'b1}}) begin
              rd_top_base_reg    <= rd_bottom_base_reg;
              rd_bottom_base_reg <= next_slot(rd_bottom_base_reg);
            end
          end
        end
      end
    end
  end

  // Rows end at least two reads apart, because a row has two columns or
  // more, so the increment may trail rd_y_reg by a cycle. It is kept off the
  // read enable, which would otherwise ripple through it.
  always @(posedge clk) begin
    rd_y_plus_reg <= rd_y_reg + 1'b1;
  end

  always @(*) begin
    committed_next = committed_reg;
    if (rd_reserve && !col_pop) begin
      committed_next = committed_reg + 1'b1;
    end else if (!rd_reserve && col_pop) begin
      committed_next = committed_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      committed_reg <= {COMMIT_W{1'b0}};
    end else begin
      committed_reg <= committed_next;
    end
  end

  // GRID RING
  wire              ram_en;
  wire [RAM_AW-1:0] ram_addr;
  wire [NODE_W-1:0] ram_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              ram_rvalid;  // the read tags carry the valid
  /* verilator lint_on UNUSEDSIGNAL */
  wire              ram_corr;
  wire              ram_uncorr;

  assign ram_en   = wr_go | rd_go;
  assign ram_addr = wr_go ? wr_addr : rd_addr;

  asg_ram_1p #(
      .DEPTH(RING_WORDS),
      .WIDTH(NODE_W)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (ram_en),
      .we    (wr_go),
      .addr  (ram_addr),
      .wdata (rsp_data_reg),
      .rdata (ram_rdata),
      .rvalid(ram_rvalid),
      .corr  (ram_corr),
      .uncorr(ram_uncorr)
  );

  // SECDED EVENTS
  // Registered, so the decoder does not reach the unit's outputs. They are
  // not cleared by job_clear, because a read in flight at the clear counts.
  reg ecc_corr_reg;
  reg ecc_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
    end else begin
      ecc_corr_reg   <= ram_corr;
      ecc_uncorr_reg <= ram_uncorr;
    end
  end

  assign ecc_corr_cnt   = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, ecc_corr_reg};
  assign ecc_uncorr_cnt = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, ecc_uncorr_reg};

  // READ TAGS
  // {column end, bottom node, last column, fy}, two cycles to the read
  // data. The tags own the valid, so a read still in flight at
  // job_clear lands nowhere.
  reg               tag_pending_reg;
  reg               tag_valid_reg;
  reg  [ TAG_W-1:0] tag_pending_data_reg;
  reg  [ TAG_W-1:0] tag_data_reg;
  wire              tag_col_end;
  wire              tag_bottom;
  wire              tag_last;
  wire [FRAC_W-1:0] tag_fy;

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      tag_pending_reg <= 1'b0;
      tag_valid_reg   <= 1'b0;
    end else begin
      tag_pending_reg <= rd_go;
      tag_valid_reg   <= tag_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_go) begin
      tag_pending_data_reg <= {rd_col_end, rd_bottom_reg, rd_last_col, rd_fy};
    end
    if (tag_pending_reg) begin
      tag_data_reg <= tag_pending_data_reg;
    end
  end

  assign {tag_col_end, tag_bottom, tag_last, tag_fy} = tag_data_reg;

  // VERTICAL STEP
  // An uncorrectable node reads as zero and poisons its column. The sum is
  // taken as 16 N(i, j) + 8 + (N(i, j + 1) - N(i, j)) fy in three stages:
  // the two nodes are registered as they leave the decoder, then the
  // difference times the low and the high half of fy, then one sum of three
  // writes the queue. The halves split the multiplier between the last two
  // stages and keep the fy fan-out off the queue write. The third stage
  // costs one cycle of read latency, which the column queue hides. With
  // fy = 0 the lower node is the upper one and its weight is 0.
  reg                top_poison_reg;
  reg  [ NODE_W-1:0] top_data_reg;
  reg                vs_valid_reg;
  reg  [ NODE_W-1:0] vs_upper_reg;
  reg  [ NODE_W-1:0] vs_lower_reg;
  reg  [ FRAC_W-1:0] vs_fy_reg;
  reg                vs_poison_reg;
  reg                vs_last_reg;
  reg                sum_valid_reg;
  reg  [ NODE_W-1:0] sum_upper_reg;
  reg  [ COLS_W-1:0] sum_low_reg;  // (lower - upper) fy[1:0]
  reg  [FIELDS*HIGH_W-1:0] sum_high_reg;  // (lower - upper) fy[3:2]
  reg                sum_poison_reg;
  reg                sum_last_reg;
  wire [ NODE_W-1:0] node;
  wire               node_top;
  wire               node_take;
  wire [ COLS_W-1:0] node_low;
  wire [FIELDS*HIGH_W-1:0] node_high;
  wire [ COLS_W-1:0] col_sum;

  assign node      = ram_uncorr ? {NODE_W{1'b0}} : ram_rdata;
  assign node_top  = tag_valid_reg & ~tag_bottom;
  assign node_take = tag_valid_reg & tag_col_end;

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      top_poison_reg <= 1'b0;
      vs_valid_reg   <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      vs_valid_reg  <= node_take;
      sum_valid_reg <= vs_valid_reg;
      if (node_top) begin
        top_poison_reg <= ram_uncorr;
      end
    end
  end

  always @(posedge clk) begin
    if (node_top) begin
      top_data_reg <= node;
    end
    if (node_take) begin
      vs_upper_reg  <= tag_bottom ? top_data_reg : node;
      vs_lower_reg  <= node;
      vs_fy_reg     <= tag_fy;
      vs_poison_reg <= ram_uncorr | (tag_bottom & top_poison_reg);
      vs_last_reg   <= tag_last;
    end
    if (vs_valid_reg) begin
      sum_upper_reg  <= vs_upper_reg;
      sum_low_reg    <= node_low;
      sum_high_reg   <= node_high;
      sum_poison_reg <= vs_poison_reg;
      sum_last_reg   <= vs_last_reg;
    end
  end

  // Arithmetic modulo 2^20 is exact because the weighted sum of two signed
  // 16-bit nodes with weights adding to 16 always fits 20 signed bits. The
  // queue holds V + 8, which puts the rounding constant of the horizontal
  // step into its sum at no cost, because 16 (V + 8) = 16 V + 128.
  genvar f;
  generate
    for (f = 0; f < FIELDS; f = f + 1) begin : g_vertical
      wire [FIELD_W-1:0] upper = vs_upper_reg[f*FIELD_W+:FIELD_W];
      wire [FIELD_W-1:0] lower = vs_lower_reg[f*FIELD_W+:FIELD_W];
      wire [ DIFF_W-1:0] diff = {lower[FIELD_W-1], lower} - {upper[FIELD_W-1], upper};
      wire [  COL_W-1:0] diff_wide = {{(COL_W - DIFF_W) {diff[DIFF_W-1]}}, diff};
      wire [  COL_W-1:0] low_weight = {{(COL_W - 2) {1'b0}}, vs_fy_reg[1:0]};
      wire [ HIGH_W-1:0] high_weight = {{(HIGH_W - 2) {1'b0}}, vs_fy_reg[3:2]};
      wire [FIELD_W-1:0] base = sum_upper_reg[f*FIELD_W+:FIELD_W];
      wire [  COL_W-1:0] base_weighted = {base, ROUND_HALF};  // 16 upper + 8
      wire [  COL_W-1:0] low = sum_low_reg[f*COL_W+:COL_W];
      wire [  COL_W-1:0] high = {sum_high_reg[f*HIGH_W+:HIGH_W], 2'b00};
      assign node_low[f*COL_W+:COL_W] = diff_wide * low_weight;
      assign node_high[f*HIGH_W+:HIGH_W] = diff_wide[HIGH_W-1:0] * high_weight;
      assign col_sum[f*COL_W+:COL_W] = base_weighted + low + high;
    end
  endgenerate

  // COLUMN QUEUE
  // The queue has a head register of its own, so the horizontal step starts
  // from a flop and not from the read multiplexer. A sum goes straight to the
  // head when the FIFO behind it is empty, so the head adds no latency. The
  // reservation count covers the head and the FIFO, so the full flag of the
  // FIFO is not needed.
  localparam QUEUE_W = COLS_W + 2;
  localparam FIFO_DEPTH = COL_DEPTH - 1;
  localparam FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  reg                   head_valid_reg;
  reg  [   QUEUE_W-1:0] head_data_reg;  // {last, poison, sums}
  wire [   QUEUE_W-1:0] col_data;
  wire [   QUEUE_W-1:0] col_head;
  wire                  col_empty;
  wire                  head_free;
  wire                  head_from_fifo;
  wire                  head_from_sum;
  wire                  fifo_push;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  col_full;
  wire [FIFO_CNT_W-1:0] col_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign col_data       = {sum_last_reg, sum_poison_reg, col_sum};
  assign head_free      = ~head_valid_reg | col_pop;
  assign head_from_fifo = head_free & ~col_empty;
  assign head_from_sum  = head_free & col_empty & sum_valid_reg;
  assign fifo_push      = sum_valid_reg & ~head_from_sum;

  asg_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(FIFO_DEPTH)
  ) u_col_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear | job_start),
      .push     (fifo_push),
      .push_data(col_data),
      .pop      (head_from_fifo),
      .head_data(col_head),
      .empty    (col_empty),
      .full     (col_full),
      .count    (col_count)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      head_valid_reg <= 1'b0;
    end else if (head_free) begin
      head_valid_reg <= head_from_fifo | head_from_sum;
    end
  end

  always @(posedge clk) begin
    if (head_from_fifo) begin
      head_data_reg <= col_head;
    end else if (head_from_sum) begin
      head_data_reg <= col_data;
    end
  end

  // HORIZONTAL STEP AND OUTPUT
  asg_warp_interp #(
      .MAX_WIDTH(MAX_WIDTH),
      .COL_W    (COL_W)
  ) u_interp (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_clear       (job_clear),
      .par_width       (par_width),
      .par_height      (par_height),
      .s_col_valid     (head_valid_reg),
      .s_col_ready     (col_pop),
      .s_col_data      (head_data_reg[COLS_W-1:0]),
      .s_col_poison    (head_data_reg[COLS_W]),
      .s_col_last      (head_data_reg[COLS_W+1]),
      .m_coord_l_valid (m_coord_l_valid),
      .m_coord_l_ready (m_coord_l_ready),
      .m_coord_l_sx    (m_coord_l_sx),
      .m_coord_l_sy    (m_coord_l_sy),
      .m_coord_l_poison(m_coord_l_poison),
      .m_coord_l_eol   (m_coord_l_eol),
      .m_coord_l_eof   (m_coord_l_eof),
      .m_coord_r_valid (m_coord_r_valid),
      .m_coord_r_ready (m_coord_r_ready),
      .m_coord_r_sx    (m_coord_r_sx),
      .m_coord_r_sy    (m_coord_r_sy),
      .m_coord_r_poison(m_coord_r_poison),
      .m_coord_r_eol   (m_coord_r_eol),
      .m_coord_r_eof   (m_coord_r_eof)
  );

endmodule
