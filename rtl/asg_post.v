// Median filter and confidence byte over the checked disparity plane.
`include "asg_defs.vh"

module asg_post #(
    parameter MAX_WIDTH = 1024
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
    input  wire                      s_sel_valid,
    output wire                      s_sel_ready,
    input  wire [   `ASG_DISP_W-1:0] s_sel_disp,
    input  wire [ `ASG_MARGIN_W-1:0] s_sel_margin,
    input  wire                      s_sel_flag,
    // The markers are checked against the own position count by assertions only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_sel_eol,
    input  wire                      s_sel_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      m_out_valid,
    input  wire                      m_out_ready,
    output wire [   `ASG_DISP_W-1:0] m_out_disp,
    output wire [   `ASG_CONF_W-1:0] m_out_conf,
    output wire                      m_out_eol,
    output wire                      m_out_eof,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam ADDR_W = $clog2(MAX_WIDTH);
  localparam Y_W = 11;  // heights up to 2033
  localparam DISP_W = `ASG_DISP_W;
  localparam MARGIN_W = `ASG_MARGIN_W;
  localparam COL_W = 3 * DISP_W + 1 + MARGIN_W;  // sorted column, flag, margin
  localparam COL_DEPTH = 8;
  localparam COL_CNT_W = $clog2(COL_DEPTH + 1);

  // LINE WORD FIELDS
  localparam UPPER_LSB = 0;  // disparity of row y-1
  localparam CENTRE_LSB = DISP_W;  // disparity of row y
  localparam UPPER_FLAG = 2 * DISP_W;
  localparam CENTRE_FLAG = 2 * DISP_W + 1;
  localparam MARGIN_LSB = 2 * DISP_W + 2;  // margin of row y
  localparam LINE_W = 2 * DISP_W + 2 + MARGIN_W;

  // JOB PARAMETERS
  wire           clear;
  wire [X_W-1:0] width;
  wire [Y_W-1:0] height;

  assign clear  = job_clear || job_start;
  assign width  = par_width[X_W-1:0];
  assign height = par_height[Y_W-1:0];

  // INPUT POSITION AND FLUSH
  reg  [      X_W-1:0] x_reg;
  reg  [      Y_W-1:0] y_reg;
  reg                  flushing_reg;
  reg  [      X_W-1:0] flush_x_reg;
  wire                 room;
  wire                 take_pixel;
  wire                 take_flush;
  wire                 row_end;
  wire                 frame_end;
  wire                 flush_end;
  wire [COL_CNT_W-1:0] col_count;
  wire [          2:0] inflight;
  wire [  COL_CNT_W:0] reserved;

  // Each accepted pixel or flush step reserves one column queue entry, so the
  // pipeline up to the queue never stalls and no RAM read is repeated.
  assign reserved    = {1'b0, col_count} + {{(COL_CNT_W - 2) {1'b0}}, inflight};
  assign room        = (reserved < COL_DEPTH);
  assign s_sel_ready = room && !flushing_reg && rst_n;
  assign take_pixel  = s_sel_valid && s_sel_ready;
  assign take_flush  = flushing_reg && room;
  assign row_end     = (x_reg == width - 1'b1);
  assign frame_end   = row_end && (y_reg == height - 1'b1);
  assign flush_end   = (flush_x_reg == width - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      x_reg        <= {X_W{1'b0}};
      y_reg        <= {Y_W{1'b0}};
      flushing_reg <= 1'b0;
      flush_x_reg  <= {X_W{1'b0}};
    end else begin
      if (take_pixel) begin
        x_reg <= row_end ? {X_W{1'b0}} : x_reg + 1'b1;
        if (row_end) begin
          y_reg <= frame_end ? {Y_W{1'b0}} : y_reg + 1'b1;
        end
      end
      if (take_pixel && frame_end) begin
        flushing_reg <= 1'b1;
      end else if (take_flush && flush_end) begin
        flushing_reg <= 1'b0;
      end
      if (take_flush) begin
        flush_x_reg <= flush_end ? {X_W{1'b0}} : flush_x_reg + 1'b1;
      end
    end
  end

  // LINE READ
  wire              line_ren;
  wire [ADDR_W-1:0] line_raddr;
  wire              first_row;

  assign first_row  = (y_reg == {Y_W{1'b0}});
  assign line_ren   = take_flush || (take_pixel && !first_row);
  assign line_raddr = take_flush ? flush_x_reg[ADDR_W-1:0] : x_reg[ADDR_W-1:0];

  // READ DELAY STAGES
  // Stage 2 lines up with the read data of the pixel accepted two cycles before.
  reg [           1:0] stage_valid_reg;
  reg [           1:0] stage_flush_reg;
  reg [           1:0] stage_first_reg;
  reg [  2*ADDR_W-1:0] stage_x_reg;
  reg [  2*DISP_W-1:0] stage_disp_reg;
  reg [           1:0] stage_flag_reg;
  reg [2*MARGIN_W-1:0] stage_margin_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid_reg <= 2'b00;
    end else begin
      stage_valid_reg <= {stage_valid_reg[0], take_pixel || take_flush};
    end
  end

  always @(posedge clk) begin
    if (take_pixel || take_flush) begin
      stage_flush_reg[0]             <= take_flush;
      stage_first_reg[0]             <= first_row && !take_flush;
      stage_x_reg[ADDR_W-1:0]        <= line_raddr;
      stage_disp_reg[DISP_W-1:0]     <= s_sel_disp;
      stage_flag_reg[0]              <= s_sel_flag;
      stage_margin_reg[MARGIN_W-1:0] <= s_sel_margin;
    end
    if (stage_valid_reg[0]) begin
      stage_flush_reg[1]                   <= stage_flush_reg[0];
      stage_first_reg[1]                   <= stage_first_reg[0];
      stage_x_reg[ADDR_W+:ADDR_W]          <= stage_x_reg[ADDR_W-1:0];
      stage_disp_reg[DISP_W+:DISP_W]       <= stage_disp_reg[DISP_W-1:0];
      stage_flag_reg[1]                    <= stage_flag_reg[0];
      stage_margin_reg[MARGIN_W+:MARGIN_W] <= stage_margin_reg[MARGIN_W-1:0];
    end
  end

  // LINE RAM
  wire [LINE_W-1:0] line_rdata;
  // Read data timing is checked by the bound assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              line_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              line_corr;
  wire              line_uncorr;
  wire              line_wen;
  wire [LINE_W-1:0] line_wdata;

  asg_ram_2p #(
      .DEPTH(MAX_WIDTH),
      .WIDTH(LINE_W)
  ) u_lines (
      .clk   (clk),
      .rst_n (rst_n),
      .wen   (line_wen),
      .waddr (stage_x_reg[ADDR_W+:ADDR_W]),
      .wdata (line_wdata),
      .ren   (line_ren),
      .raddr (line_raddr),
      .rdata (line_rdata),
      .rvalid(line_rvalid),
      .corr  (line_corr),
      .uncorr(line_uncorr)
  );

  // SECDED EVENT COUNTS
  // The flags load on every edge, the clear cycle included, so that a read
  // completing as the job is cleared is still counted. The clock enable unit
  // ignores them in a cycle whose edge did not reach this unit.
  reg line_corr_reg;
  reg line_uncorr_reg;

  always @(posedge clk) begin
    line_corr_reg   <= line_corr;
    line_uncorr_reg <= line_uncorr;
  end

  assign ecc_corr_cnt   = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, line_corr_reg};
  assign ecc_uncorr_cnt = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, line_uncorr_reg};

  // COLUMN FORMATION
  // An uncorrectable word reads as invalid, flagged disparities and a zero
  // margin. They are written back that way for the next row.
  wire                s2_valid;
  wire                s2_flush;
  wire                s2_first;
  wire [  DISP_W-1:0] s2_disp;
  wire                s2_flag;
  wire [MARGIN_W-1:0] s2_margin;
  wire [  DISP_W-1:0] word_upper;
  wire [  DISP_W-1:0] word_centre;
  wire                word_upper_flag;
  wire                word_centre_flag;
  wire [MARGIN_W-1:0] word_margin;
  wire [  DISP_W-1:0] col_top;
  wire [  DISP_W-1:0] col_mid;
  wire [  DISP_W-1:0] col_bottom;
  wire                col_flag;
  wire [MARGIN_W-1:0] col_margin;

  assign s2_valid = stage_valid_reg[1];
  assign s2_flush = stage_flush_reg[1];
  assign s2_first = stage_first_reg[1];
  assign s2_disp = stage_disp_reg[DISP_W+:DISP_W];
  assign s2_flag = stage_flag_reg[1];
  assign s2_margin = stage_margin_reg[MARGIN_W+:MARGIN_W];

  assign word_upper = line_uncorr ? `ASG_DISP_INVALID : line_rdata[UPPER_LSB+:DISP_W];
  assign word_centre = line_uncorr ? `ASG_DISP_INVALID : line_rdata[CENTRE_LSB+:DISP_W];
  assign word_upper_flag = line_uncorr || line_rdata[UPPER_FLAG];
  assign word_centre_flag = line_uncorr || line_rdata[CENTRE_FLAG];
  assign word_margin = line_uncorr ? {MARGIN_W{1'b0}} : line_rdata[MARGIN_LSB+:MARGIN_W];

  // the flush replicates the last row below itself
  assign col_top = word_upper;
  assign col_mid = word_centre;
  assign col_bottom = s2_flush ? word_centre : s2_disp;
  assign col_flag = word_upper_flag || word_centre_flag || (!s2_flush && s2_flag);
  assign col_margin = word_margin;

  // the first row stands in for the row above it
  assign line_wen = s2_valid && !s2_flush;
  assign line_wdata = s2_first ? {s2_margin, s2_flag, s2_flag, s2_disp, s2_disp} :
                                 {s2_margin, s2_flag, word_centre_flag, s2_disp, word_centre};

  reg                s3_valid_reg;
  reg [  DISP_W-1:0] s3_top_reg;
  reg [  DISP_W-1:0] s3_mid_reg;
  reg [  DISP_W-1:0] s3_bottom_reg;
  reg                s3_flag_reg;
  reg [MARGIN_W-1:0] s3_margin_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid && !s2_first;
    end
  end

  always @(posedge clk) begin
    if (s2_valid && !s2_first) begin
      s3_top_reg    <= col_top;
      s3_mid_reg    <= col_mid;
      s3_bottom_reg <= col_bottom;
      s3_flag_reg   <= col_flag;
      s3_margin_reg <= col_margin;
    end
  end

  // COLUMN SORT
  // Three compare-exchange steps, the first two before the register.
  wire [DISP_W-1:0] sort_a_low;
  wire [DISP_W-1:0] sort_a_high;
  wire [DISP_W-1:0] sort_b_low;
  wire [DISP_W-1:0] sort_b_high;
  wire [DISP_W-1:0] sort_low;
  wire [DISP_W-1:0] sort_mid;

  assign sort_a_low  = (s3_top_reg < s3_mid_reg) ? s3_top_reg : s3_mid_reg;
  assign sort_a_high = (s3_top_reg < s3_mid_reg) ? s3_mid_reg : s3_top_reg;
  assign sort_b_low  = (sort_a_high < s3_bottom_reg) ? sort_a_high : s3_bottom_reg;
  assign sort_b_high = (sort_a_high < s3_bottom_reg) ? s3_bottom_reg : sort_a_high;

  reg                s4_valid_reg;
  reg [  DISP_W-1:0] s4_a_low_reg;
  reg [  DISP_W-1:0] s4_b_low_reg;
  reg [  DISP_W-1:0] s4_high_reg;
  reg                s4_flag_reg;
  reg [MARGIN_W-1:0] s4_margin_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_a_low_reg  <= sort_a_low;
      s4_b_low_reg  <= sort_b_low;
      s4_high_reg   <= sort_b_high;
      s4_flag_reg   <= s3_flag_reg;
      s4_margin_reg <= s3_margin_reg;
    end
  end

  assign sort_low = (s4_a_low_reg < s4_b_low_reg) ? s4_a_low_reg : s4_b_low_reg;
  assign sort_mid = (s4_a_low_reg < s4_b_low_reg) ? s4_b_low_reg : s4_a_low_reg;

  // COLUMN QUEUE
  wire [COL_W-1:0] col_head;
  wire             col_empty;
  wire             col_full_unused;
  wire             col_pop;

  assign inflight = {2'b00, stage_valid_reg[0]} + {2'b00, stage_valid_reg[1]} +
                    {2'b00, s3_valid_reg} + {2'b00, s4_valid_reg};

  asg_fifo #(
      .WIDTH(COL_W),
      .DEPTH(COL_DEPTH)
  ) u_col_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (s4_valid_reg),
      .push_data({s4_margin_reg, s4_flag_reg, s4_high_reg, sort_mid, sort_low}),
      .pop      (col_pop),
      .head_data(col_head),
      .empty    (col_empty),
      .full     (col_full_unused),
      .count    (col_count)
  );

  // WINDOW AND MEDIAN
  asg_post_median #(
      .MAX_WIDTH(MAX_WIDTH),
      .Y_W      (Y_W)
  ) u_median (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .width      (width),
      .height     (height),
      .col_empty  (col_empty),
      .col_head   (col_head),
      .col_pop    (col_pop),
      .m_out_valid(m_out_valid),
      .m_out_ready(m_out_ready),
      .m_out_disp (m_out_disp),
      .m_out_conf (m_out_conf),
      .m_out_eol  (m_out_eol),
      .m_out_eof  (m_out_eof)
  );

endmodule
