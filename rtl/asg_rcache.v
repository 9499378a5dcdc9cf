// Per-camera source pixel unit: rectification cache, or raster row streaming without rectify.
`include "asg_defs.vh"

module asg_rcache #(
    parameter MAX_WIDTH = 1024
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           job_start,
    input  wire                           job_clear,
    input  wire [        `ASG_ADDR_W-1:0] par_addr,
    input  wire [      `ASG_STRIDE_W-1:0] par_stride,
    input  wire [       `ASG_WIDTH_W-1:0] par_width,       // pass width
    input  wire [       `ASG_WIDTH_W-1:0] par_src_width,   // whole source image
    input  wire [`ASG_STRIP_COLUMN_W-1:0] par_strip_last,  // right prefetch limit
    input  wire [      `ASG_HEIGHT_W-1:0] par_height,
    input  wire                           par_pix12,
    input  wire                           par_rectify,
    // source coordinates
    input  wire                           s_coord_valid,
    output wire                           s_coord_ready,
    input  wire [       `ASG_COORD_W-1:0] s_coord_sx,
    input  wire [       `ASG_COORD_W-1:0] s_coord_sy,
    input  wire                           s_coord_poison,
    input  wire                           s_coord_eol,
    input  wire                           s_coord_eof,
    // read client
    output wire                           m_req_valid,
    input  wire                           m_req_ready,
    output wire [        `ASG_ADDR_W-1:0] m_req_addr,
    output wire [   `ASG_REQ_BYTES_W-1:0] m_req_bytes,
    input  wire                           s_rsp_valid,
    input  wire [    `ASG_AXI_DATA_W-1:0] s_rsp_data,
    input  wire                           s_rsp_last,
    output wire                           m_rsp_credit,
    // pixels
    output wire                           m_pix_valid,
    input  wire                           m_pix_ready,
    output wire [         `ASG_PIX_W-1:0] m_pix_data,
    output wire                           m_pix_poison,
    output wire                           m_pix_eol,
    output wire                           m_pix_eof,
    output wire                           cache_miss,
    output wire [     `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [     `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam DATA_BYTES = 16384;
  localparam DATA_WORDS = DATA_BYTES / (`ASG_AXI_DATA_W / 8);
  localparam ADDR_W = $clog2(DATA_WORDS);
  localparam BANK_W = 2;
  localparam BANKS = 1 << BANK_W;
  localparam BANK_WORDS = DATA_WORDS / BANKS;
  localparam BANK_ADDR_W = ADDR_W - BANK_W;
  // Strip columns cover a 2048-pixel 12-bit source row at every build,
  // because a stripe pass addresses the whole image.
  localparam COL_W = `ASG_STRIP_COLUMN_W;
  localparam BAND_W = 9;
  localparam KEY_W = COL_W + BAND_W;
  localparam QUEUE_DEPTH = 32;
  localparam ENTRY_W = 4 * (4 + 3 + 4 + 3) + 4 + 4 + 3;

  // STREAMING SIDE
  wire [               ADDR_W-1:0] stream_fill_addr;
  wire                             stream_req_valid;
  wire [          `ASG_ADDR_W-1:0] stream_req_addr;
  wire [     `ASG_REQ_BYTES_W-1:0] stream_req_bytes;
  wire                             stream_pix_valid;
  wire [           `ASG_PIX_W-1:0] stream_pix_data;
  wire                             stream_pix_poison;
  wire                             stream_pix_eol;
  wire                             stream_pix_eof;
  wire                             rd_valid;
  wire                             rd_ready;
  wire [               ADDR_W-1:0] rd_addr;
  wire                             word_valid;
  wire                             word_ready;
  wire [      `ASG_AXI_DATA_W-1:0] word_data;
  wire                             word_poison;

  // CACHE SIDE
  wire                             tap_valid;
  wire                             tap_ready;
  wire [              4*KEY_W-1:0] tap_key;
  wire [                  4*2-1:0] tap_set;
  wire [                  4*3-1:0] tap_row;
  wire [                  4*4-1:0] tap_word;
  wire [                  4*3-1:0] tap_lane;
  wire [                      3:0] tap_used;
  wire [                      3:0] tap_demand;
  wire [                      1:0] prefetch_enable;
  wire [              2*KEY_W-1:0] prefetch_key;
  wire [                  2*2-1:0] prefetch_set;
  wire [                      3:0] tap_fx;
  wire [                      3:0] tap_fy;
  wire                             tap_poison;
  wire                             tap_eol;
  wire                             tap_eof;
  wire                             alloc_valid;
  wire [                      3:0] alloc_line;
  wire [                KEY_W-1:0] alloc_key;
  wire                             fill_full;
  wire                             fill_done;
  wire [                      3:0] fill_done_line;
  wire [               BANK_W-1:0] cache_fill_bank;
  wire [          BANK_ADDR_W-1:0] cache_fill_addr;
  wire                             look_valid;
  wire                             look_ready;
  wire [              ENTRY_W-1:0] look_data;
  wire                             release_valid;
  wire [                     15:0] release_lines;
  wire [                     15:0] line_pending;
  wire                             quad_valid;
  wire                             quad_ready;
  wire [                BANKS-1:0] quad_enable;
  wire [    BANKS*BANK_ADDR_W-1:0] quad_addr;
  wire [BANKS*`ASG_AXI_DATA_W-1:0] bank_data;
  wire [                BANKS-1:0] bank_uncorr;
  wire                             cache_req_valid;
  wire [          `ASG_ADDR_W-1:0] cache_req_addr;
  wire [     `ASG_REQ_BYTES_W-1:0] cache_req_bytes;
  wire                             cache_pix_valid;
  wire [           `ASG_PIX_W-1:0] cache_pix_data;
  wire                             cache_pix_poison;
  wire                             cache_pix_eol;
  wire                             cache_pix_eof;
  wire                             miss_event;
  reg                              cache_miss_reg;

  // DATA RAM SIDE
  wire                             fill_write;

  // Words are placed by count in request order, so the last marker is only
  // checked by the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             rsp_last_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_last_unused = s_rsp_last;

  // MODE SELECT
  // Each side stays idle in the other mode, so the outputs are picked by the
  // mode alone.
  assign m_req_valid = par_rectify ? cache_req_valid : stream_req_valid;
  assign m_req_addr = par_rectify ? cache_req_addr : stream_req_addr;
  assign m_req_bytes = par_rectify ? cache_req_bytes : stream_req_bytes;
  assign m_pix_valid = par_rectify ? cache_pix_valid : stream_pix_valid;
  assign m_pix_data = par_rectify ? cache_pix_data : stream_pix_data;
  assign m_pix_poison = par_rectify ? cache_pix_poison : stream_pix_poison;
  assign m_pix_eol = par_rectify ? cache_pix_eol : stream_pix_eol;
  assign m_pix_eof = par_rectify ? cache_pix_eof : stream_pix_eof;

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
      .m_req_valid  (stream_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_addr   (stream_req_addr),
      .m_req_bytes  (stream_req_bytes),
      .fill_addr    (stream_fill_addr),
      .fill_write   (fill_write & ~par_rectify),
      .m_rd_valid   (rd_valid),
      .m_rd_ready   (rd_ready),
      .m_rd_addr    (rd_addr),
      .s_word_valid (word_valid),
      .s_word_ready (word_ready),
      .s_word_data  (word_data),
      .s_word_poison(word_poison),
      .m_pix_valid  (stream_pix_valid),
      .m_pix_ready  (m_pix_ready),
      .m_pix_data   (stream_pix_data),
      .m_pix_poison (stream_pix_poison),
      .m_pix_eol    (stream_pix_eol),
      .m_pix_eof    (stream_pix_eof)
  );

  // TAP STAGE
  asg_rcache_tap #(
      .COL_W (COL_W),
      .BAND_W(BAND_W)
  ) u_tap (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_start),
      .job_clear        (job_clear),
      .enable           (par_rectify),
      .par_src_width    (par_src_width),
      .par_strip_last   (par_strip_last),
      .par_height       (par_height),
      .par_pix12        (par_pix12),
      .s_coord_valid    (s_coord_valid),
      .s_coord_ready    (s_coord_ready),
      .s_coord_sx       (s_coord_sx),
      .s_coord_sy       (s_coord_sy),
      .s_coord_poison   (s_coord_poison),
      .s_coord_eol      (s_coord_eol),
      .s_coord_eof      (s_coord_eof),
      .m_tap_valid      (tap_valid),
      .m_tap_ready      (tap_ready),
      .m_tap_key        (tap_key),
      .m_tap_set        (tap_set),
      .m_tap_row        (tap_row),
      .m_tap_word       (tap_word),
      .m_tap_lane       (tap_lane),
      .m_tap_used       (tap_used),
      .m_tap_demand     (tap_demand),
      .m_prefetch_enable(prefetch_enable),
      .m_prefetch_key   (prefetch_key),
      .m_prefetch_set   (prefetch_set),
      .m_tap_fx         (tap_fx),
      .m_tap_fy         (tap_fy),
      .m_tap_poison     (tap_poison),
      .m_tap_eol        (tap_eol),
      .m_tap_eof        (tap_eof)
  );

  // LOOKUP STAGE
  asg_rcache_tag #(
      .COL_W      (COL_W),
      .BAND_W     (BAND_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ENTRY_W    (ENTRY_W)
  ) u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_start),
      .job_clear        (job_clear),
      .s_tap_valid      (tap_valid),
      .s_tap_ready      (tap_ready),
      .s_tap_key        (tap_key),
      .s_tap_set        (tap_set),
      .s_tap_row        (tap_row),
      .s_tap_word       (tap_word),
      .s_tap_lane       (tap_lane),
      .s_tap_used       (tap_used),
      .s_tap_demand     (tap_demand),
      .s_prefetch_enable(prefetch_enable),
      .s_prefetch_key   (prefetch_key),
      .s_prefetch_set   (prefetch_set),
      .s_tap_fx         (tap_fx),
      .s_tap_fy         (tap_fy),
      .s_tap_poison     (tap_poison),
      .s_tap_eol        (tap_eol),
      .s_tap_eof        (tap_eof),
      .m_alloc_valid    (alloc_valid),
      .m_alloc_line     (alloc_line),
      .m_alloc_key      (alloc_key),
      .fill_full        (fill_full),
      .fill_done        (fill_done),
      .fill_done_line   (fill_done_line),
      .m_look_valid     (look_valid),
      .m_look_ready     (look_ready),
      .m_look_data      (look_data),
      .release_valid    (release_valid),
      .release_lines    (release_lines),
      .line_pending     (line_pending),
      .cache_miss       (miss_event)
  );

  // MISS EVENT
  // Registered, so that the event counter of the register block starts from a
  // flop. The clear leaves it low, because the unit clock may stop after it.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cache_miss_reg <= 1'b0;
    end else begin
      cache_miss_reg <= miss_event;
    end
  end

  assign cache_miss = cache_miss_reg;

  // FILL STAGE
  asg_rcache_fill #(
      .BANK_ADDR_W(BANK_ADDR_W),
      .COL_W(COL_W),
      .BAND_W(BAND_W)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_addr      (par_addr),
      .par_stride    (par_stride),
      .par_src_width (par_src_width),
      .par_height    (par_height),
      .par_pix12     (par_pix12),
      .s_alloc_valid (alloc_valid),
      .s_alloc_line  (alloc_line),
      .s_alloc_key   (alloc_key),
      .fill_full     (fill_full),
      .m_req_valid   (cache_req_valid),
      .m_req_ready   (m_req_ready),
      .m_req_addr    (cache_req_addr),
      .m_req_bytes   (cache_req_bytes),
      .fill_bank     (cache_fill_bank),
      .fill_addr     (cache_fill_addr),
      .fill_write    (fill_write & par_rectify),
      .fill_done     (fill_done),
      .fill_done_line(fill_done_line)
  );

  // DATA STAGE
  asg_rcache_quad #(
      .BANK_ADDR_W(BANK_ADDR_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .ENTRY_W    (ENTRY_W)
  ) u_quad (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (job_start),
      .job_clear    (job_clear),
      .par_pix12    (par_pix12),
      .s_look_valid (look_valid),
      .s_look_ready (look_ready),
      .s_look_data  (look_data),
      .line_pending (line_pending),
      .release_valid(release_valid),
      .release_lines(release_lines),
      .m_quad_valid (quad_valid),
      .m_quad_ready (quad_ready),
      .m_quad_enable(quad_enable),
      .m_quad_addr  (quad_addr),
      .s_bank_data  (bank_data),
      .s_bank_uncorr(bank_uncorr),
      .m_pix_valid  (cache_pix_valid),
      .m_pix_ready  (m_pix_ready),
      .m_pix_data   (cache_pix_data),
      .m_pix_poison (cache_pix_poison),
      .m_pix_eol    (cache_pix_eol),
      .m_pix_eof    (cache_pix_eof)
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
      .cache_mode    (par_rectify),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_data    (s_rsp_data),
      .m_rsp_credit  (m_rsp_credit),
      .fill_bank     (par_rectify ? cache_fill_bank : stream_fill_addr[BANK_W-1:0]),
      .fill_addr     (par_rectify ? cache_fill_addr : stream_fill_addr[ADDR_W-1:BANK_W]),
      .fill_write    (fill_write),
      .s_rd_valid    (rd_valid),
      .s_rd_ready    (rd_ready),
      .s_rd_bank     (rd_addr[BANK_W-1:0]),
      .s_rd_addr     (rd_addr[ADDR_W-1:BANK_W]),
      .m_word_valid  (word_valid),
      .m_word_ready  (word_ready),
      .m_word_data   (word_data),
      .m_word_poison (word_poison),
      .s_quad_valid  (quad_valid),
      .s_quad_ready  (quad_ready),
      .s_quad_enable (quad_enable),
      .s_quad_addr   (quad_addr),
      .m_bank_data   (bank_data),
      .m_bank_uncorr (bank_uncorr),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

endmodule
