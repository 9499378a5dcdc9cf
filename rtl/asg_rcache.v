// Per-camera source pixel cache; streams raster rows while rectification is off.
`include "asg_defs.vh"

module asg_rcache #(
    parameter MAX_WIDTH = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    input  wire [     `ASG_ADDR_W-1:0] par_addr,
    input  wire [   `ASG_STRIDE_W-1:0] par_stride,
    input  wire [    `ASG_WIDTH_W-1:0] par_width,
    input  wire [   `ASG_HEIGHT_W-1:0] par_height,
    input  wire                        par_pix12,
    input  wire                        par_rectify,
    // source coordinates
    input  wire                        s_coord_valid,
    output wire                        s_coord_ready,
    input  wire [    `ASG_COORD_W-1:0] s_coord_sx,
    input  wire [    `ASG_COORD_W-1:0] s_coord_sy,
    input  wire                        s_coord_poison,
    input  wire                        s_coord_eol,
    input  wire                        s_coord_eof,
    // read client
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [     `ASG_ADDR_W-1:0] m_req_addr,
    output wire [`ASG_REQ_BYTES_W-1:0] m_req_bytes,
    input  wire                        s_rsp_valid,
    input  wire [ `ASG_AXI_DATA_W-1:0] s_rsp_data,
    input  wire                        s_rsp_last,
    output wire                        m_rsp_credit,
    // pixels
    output wire                        m_pix_valid,
    input  wire                        m_pix_ready,
    output wire [      `ASG_PIX_W-1:0] m_pix_data,
    output wire                        m_pix_poison,
    output wire                        m_pix_eol,
    output wire                        m_pix_eof,
    output wire                        cache_miss,
    output wire [  `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [  `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam DATA_BYTES = 16384;
  localparam DATA_WORDS = DATA_BYTES / (`ASG_AXI_DATA_W / 8);
  localparam ADDR_W = $clog2(DATA_WORDS);
  localparam BANK_W = 2;
  localparam BANKS = 1 << BANK_W;
  localparam BANK_WORDS = DATA_WORDS / BANKS;
  localparam BANK_ADDR_W = ADDR_W - BANK_W;

  // DATA RAM SIDE
  wire [         ADDR_W-1:0] fill_addr;
  wire                       fill_write;
  wire                       rd_valid;
  wire                       rd_ready;
  wire [         ADDR_W-1:0] rd_addr;
  wire                       word_valid;
  wire                       word_ready;
  wire [`ASG_AXI_DATA_W-1:0] word_data;
  wire                       word_poison;

  // The quad port serves the cache mode, which is not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             quad_ready;
  wire [BANKS*`ASG_AXI_DATA_W-1:0] bank_data;
  wire [                BANKS-1:0] bank_uncorr;
  /* verilator lint_on UNUSEDSIGNAL */

  // The coordinate input belongs to the rectifying cache, which is not built
  // yet, so it is held off and its fields are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       coord_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign coord_unused = s_coord_valid ^ s_coord_poison ^ s_coord_eol ^ s_coord_eof
                        ^ (^s_coord_sx) ^ (^s_coord_sy);
  assign s_coord_ready = 1'b0;
  assign cache_miss = 1'b0;

  // Words are placed by count in request order, so the last marker is only
  // checked by the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rsp_last_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_last_unused = s_rsp_last;

  // ROW STREAMER
  asg_rcache_stream #(
      .MAX_WIDTH (MAX_WIDTH),
      .DATA_WORDS(DATA_WORDS)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (job_start),
      .job_clear    (job_clear),
      .enable       (~par_rectify),
      .par_addr     (par_addr),
      .par_stride   (par_stride),
      .par_width    (par_width),
      .par_height   (par_height),
      .par_pix12    (par_pix12),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_addr   (m_req_addr),
      .m_req_bytes  (m_req_bytes),
      .fill_addr    (fill_addr),
      .fill_write   (fill_write),
      .m_rd_valid   (rd_valid),
      .m_rd_ready   (rd_ready),
      .m_rd_addr    (rd_addr),
      .s_word_valid (word_valid),
      .s_word_ready (word_ready),
      .s_word_data  (word_data),
      .s_word_poison(word_poison),
      .m_pix_valid  (m_pix_valid),
      .m_pix_ready  (m_pix_ready),
      .m_pix_data   (m_pix_data),
      .m_pix_poison (m_pix_poison),
      .m_pix_eol    (m_pix_eol),
      .m_pix_eof    (m_pix_eof)
  );

  // DATA RAM
  // A streaming job word n sits in bank n mod 4 at address n >> 2.
  asg_rcache_data #(
      .BANK_WORDS(BANK_WORDS),
      .BANK_W    (BANK_W)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .cache_mode    (1'b0),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_data    (s_rsp_data),
      .m_rsp_credit  (m_rsp_credit),
      .fill_bank     (fill_addr[BANK_W-1:0]),
      .fill_addr     (fill_addr[ADDR_W-1:BANK_W]),
      .fill_write    (fill_write),
      .s_rd_valid    (rd_valid),
      .s_rd_ready    (rd_ready),
      .s_rd_bank     (rd_addr[BANK_W-1:0]),
      .s_rd_addr     (rd_addr[ADDR_W-1:BANK_W]),
      .m_word_valid  (word_valid),
      .m_word_ready  (word_ready),
      .m_word_data   (word_data),
      .m_word_poison (word_poison),
      .s_quad_valid  (1'b0),
      .s_quad_ready  (quad_ready),
      .s_quad_enable ({BANKS{1'b0}}),
      .s_quad_addr   ({(BANKS * BANK_ADDR_W) {1'b0}}),
      .m_bank_data   (bank_data),
      .m_bank_uncorr (bank_uncorr),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

endmodule
