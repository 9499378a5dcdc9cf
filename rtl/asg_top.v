// Stereo depth engine top level: unit instances and wiring only.
`include "asg_defs.vh"

module asg_top #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter SPK_ROWS  = 16
) (
    input  wire        clk,
    input  wire        rst_n,

    // APB4 completer
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // AXI4 manager, write address
    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,

    // AXI4 manager, write data
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,

    // AXI4 manager, write response
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,

    // AXI4 manager, read address
    output wire [ 3:0] m_axi_arid,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire [ 3:0] m_axi_arqos,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,

    // AXI4 manager, read data
    input  wire [ 3:0] m_axi_rid,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,

    output wire        irq
);

  localparam ECC_INC_BUS_W = `ASG_RAM_CLASSES * `ASG_ECC_INC_W;

  // JOB CONTROL
  wire                         job_start;
  wire                         job_active;
  wire                         job_stop;
  wire                         job_clear;
  wire                         unit_clear;
  wire                         halted;
  wire [      `ASG_ADDR_W-1:0] par_left_addr;
  wire [      `ASG_ADDR_W-1:0] par_right_addr;
  wire [      `ASG_ADDR_W-1:0] par_grid_addr;
  wire [      `ASG_ADDR_W-1:0] par_disp_addr;
  wire [      `ASG_ADDR_W-1:0] par_conf_addr;
  wire [    `ASG_STRIDE_W-1:0] par_left_stride;
  wire [    `ASG_STRIDE_W-1:0] par_right_stride;
  wire [    `ASG_STRIDE_W-1:0] par_grid_stride;
  wire [    `ASG_STRIDE_W-1:0] par_disp_stride;
  wire [    `ASG_STRIDE_W-1:0] par_conf_stride;
  wire [     `ASG_WIDTH_W-1:0] par_width;
  wire [     `ASG_WIDTH_W-1:0] par_src_width;
  wire [`ASG_STRIP_COLUMN_W-1:0] par_strip_last;
  wire [       `ASG_COL_W-1:0] par_core_first;
  wire [     `ASG_WIDTH_W-1:0] par_core_width;
  wire [    `ASG_HEIGHT_W-1:0] par_height;
  wire [     `ASG_NDISP_W-1:0] par_ndisp;
  wire [       `ASG_PEN_W-1:0] par_p1;
  wire [       `ASG_PEN_W-1:0] par_p2;
  wire [     `ASG_SHIFT_W-1:0] par_shift;
  wire [       `ASG_WIN_W-1:0] par_window;
  wire [    `ASG_THRESH_W-1:0] par_thresh;
  wire [     `ASG_RATIO_W-1:0] par_ratio;
  wire                         par_pix12;
  wire                         par_rectify;
  wire [  `ASG_SPK_SIZE_W-1:0] par_spk_size;
  wire [  `ASG_SPK_DIFF_W-1:0] par_spk_diff;

  // UNIT REPORTS
  wire                         wr_done;
  wire                         wr_pass_done;
  wire                         rd_idle;
  wire                         rd_empty;
  wire                         wr_idle;
  wire                         rd_resp;
  wire                         wr_resp;
  wire                         rd_bus_err;
  wire                         rd_prot_err;
  wire                         wr_bus_err;
  wire                         wr_prot_err;
  wire                         cache_miss_l;
  wire                         cache_miss_r;
  wire                         wr_removed;
  wire [    ECC_INC_BUS_W-1:0] ecc_corr_inc;
  wire [    ECC_INC_BUS_W-1:0] ecc_uncorr_inc;

  // GATED CLOCKS
  wire                         gclk_rd;
  wire                         gclk_warp;
  wire                         gclk_rcache_l;
  wire                         gclk_rcache_r;
  wire                         gclk_census;
  wire                         gclk_cost;
  wire                         gclk_sgm;
  wire                         gclk_select;
  wire                         gclk_post;
  wire                         gclk_spk;
  wire                         gclk_wr;

  // UNIT RESETS
  wire                         warp_rst_n;
  wire                         rcache_l_rst_n;
  wire                         rcache_r_rst_n;
  wire                         census_l_rst_n;
  wire                         census_r_rst_n;
  wire                         cost_rst_n;
  wire                         sgm_rst_n;
  wire                         select_rst_n;
  wire                         post_rst_n;
  wire                         spk_rst_n;

  // SECDED EVENTS
  wire [  `ASG_ECC_CNT_W-1:0]  rcache_l_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  rcache_l_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  rcache_r_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  rcache_r_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  census_l_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  census_l_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  census_r_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  census_r_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  cost_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  cost_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  sgm_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  sgm_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  post_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  post_uncorr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  spk_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  spk_uncorr_cnt;

  // READ CLIENTS
  wire                         req_l_valid;
  wire                         req_l_ready;
  wire [      `ASG_ADDR_W-1:0] req_l_addr;
  wire [ `ASG_REQ_BYTES_W-1:0] req_l_bytes;
  wire                         rsp_l_valid;
  wire [  `ASG_AXI_DATA_W-1:0] rsp_l_data;
  wire                         rsp_l_last;
  wire                         rsp_l_credit;
  wire                         req_r_valid;
  wire                         req_r_ready;
  wire [      `ASG_ADDR_W-1:0] req_r_addr;
  wire [ `ASG_REQ_BYTES_W-1:0] req_r_bytes;
  wire                         rsp_r_valid;
  wire [  `ASG_AXI_DATA_W-1:0] rsp_r_data;
  wire                         rsp_r_last;
  wire                         rsp_r_credit;
  wire                         req_g_valid;
  wire                         req_g_ready;
  wire [      `ASG_ADDR_W-1:0] req_g_addr;
  wire [ `ASG_REQ_BYTES_W-1:0] req_g_bytes;
  wire                         rsp_g_valid;
  wire [  `ASG_AXI_DATA_W-1:0] rsp_g_data;
  wire                         rsp_g_last;
  wire                         rsp_g_credit;

  // COORDINATE STREAMS
  wire                         coord_l_valid;
  wire                         coord_l_ready;
  wire [   `ASG_COORD_W-1:0]   coord_l_sx;
  wire [   `ASG_COORD_W-1:0]   coord_l_sy;
  wire                         coord_l_poison;
  wire                         coord_l_eol;
  wire                         coord_l_eof;
  wire                         coord_r_valid;
  wire                         coord_r_ready;
  wire [   `ASG_COORD_W-1:0]   coord_r_sx;
  wire [   `ASG_COORD_W-1:0]   coord_r_sy;
  wire                         coord_r_poison;
  wire                         coord_r_eol;
  wire                         coord_r_eof;
  wire [  `ASG_ECC_CNT_W-1:0]  warp_corr_cnt;
  wire [  `ASG_ECC_CNT_W-1:0]  warp_uncorr_cnt;

  // PIXEL STREAMS
  wire                         pix_l_valid;
  wire                         pix_l_ready;
  wire [     `ASG_PIX_W-1:0]   pix_l_data;
  wire                         pix_l_poison;
  wire                         pix_l_eol;
  wire                         pix_l_eof;
  wire                         pix_r_valid;
  wire                         pix_r_ready;
  wire [     `ASG_PIX_W-1:0]   pix_r_data;
  wire                         pix_r_poison;
  wire                         pix_r_eol;
  wire                         pix_r_eof;

  // DESCRIPTOR STREAMS
  wire                         dl_valid;
  wire                         dl_ready;
  wire [  `ASG_CENSUS_W-1:0]   dl_data;
  wire [   `ASG_GRADS_W-1:0]   dl_grads;
  wire                         dl_poison;
  wire                         dl_eol;
  wire                         dl_eof;
  wire                         dr_valid;
  wire                         dr_ready;
  wire [  `ASG_CENSUS_W-1:0]   dr_data;
  // The right census emits no gradients; its zero bus is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   `ASG_GRADS_W-1:0]   dr_grads;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         dr_poison;
  wire                         dr_eol;
  wire                         dr_eof;

  // GROUP STREAMS
  wire                         cost_valid;
  wire                         cost_ready;
  wire [`ASG_COST_W*LANES-1:0] cost_data;
  wire [   `ASG_GRADS_W-1:0]   cost_grads;
  wire                         cost_flag;
  wire                         cost_first;
  wire                         cost_last;
  wire                         cost_eol;
  wire                         cost_eof;
  wire                         sum_valid;
  wire                         sum_ready;
  wire [ `ASG_SUM_W*LANES-1:0] sum_data;
  wire                         sum_flag;
  wire                         sum_first;
  wire                         sum_last;
  wire                         sum_eol;
  wire                         sum_eof;

  // PIXEL RESULT STREAMS
  wire                         sel_valid;
  wire                         sel_ready;
  wire [    `ASG_DISP_W-1:0]   sel_disp;
  wire [  `ASG_MARGIN_W-1:0]   sel_margin;
  wire                         sel_flag;
  wire                         sel_eol;
  wire                         sel_eof;
  wire                         post_valid;
  wire                         post_ready;
  wire [    `ASG_DISP_W-1:0]   post_disp;
  wire [    `ASG_CONF_W-1:0]   post_conf;
  wire                         post_eol;
  wire                         post_eof;
  wire                         out_valid;
  wire                         out_ready;
  wire [    `ASG_DISP_W-1:0]   out_disp;
  wire [    `ASG_CONF_W-1:0]   out_conf;
  wire                         out_eol;
  wire                         out_eof;

  // REGISTERS AND JOB CONTROL
  asg_regs #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES),
      .SPK_ROWS (SPK_ROWS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .job_start       (job_start),
      .job_active      (job_active),
      .job_stop        (job_stop),
      .job_clear       (job_clear),
      .unit_clear      (unit_clear),
      .halted          (halted),
      .par_left_addr   (par_left_addr),
      .par_right_addr  (par_right_addr),
      .par_grid_addr   (par_grid_addr),
      .par_disp_addr   (par_disp_addr),
      .par_conf_addr   (par_conf_addr),
      .par_left_stride (par_left_stride),
      .par_right_stride(par_right_stride),
      .par_grid_stride (par_grid_stride),
      .par_disp_stride (par_disp_stride),
      .par_conf_stride (par_conf_stride),
      .par_width       (par_width),
      .par_src_width   (par_src_width),
      .par_strip_last  (par_strip_last),
      .par_core_first  (par_core_first),
      .par_core_width  (par_core_width),
      .par_height      (par_height),
      .par_ndisp       (par_ndisp),
      .par_p1          (par_p1),
      .par_p2          (par_p2),
      .par_shift       (par_shift),
      .par_window      (par_window),
      .par_thresh      (par_thresh),
      .par_ratio       (par_ratio),
      .par_pix12       (par_pix12),
      .par_rectify     (par_rectify),
      .par_spk_size    (par_spk_size),
      .par_spk_diff    (par_spk_diff),
      .wr_done         (wr_done),
      .wr_pass_done    (wr_pass_done),
      .rd_idle         (rd_idle),
      .rd_empty        (rd_empty),
      .wr_idle         (wr_idle),
      .rd_resp         (rd_resp),
      .wr_resp         (wr_resp),
      .rd_bus_err      (rd_bus_err),
      .rd_prot_err     (rd_prot_err),
      .wr_bus_err      (wr_bus_err),
      .wr_prot_err     (wr_prot_err),
      .cache_miss_l    (cache_miss_l),
      .cache_miss_r    (cache_miss_r),
      .wr_removed      (wr_removed),
      .ecc_corr_inc    (ecc_corr_inc),
      .ecc_uncorr_inc  (ecc_uncorr_inc)
  );

  // CLOCK ENABLES AND SECDED EVENTS
  asg_pwr u_pwr (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_active         (job_active),
      .unit_clear         (unit_clear),
      .halted             (halted),
      .par_rectify        (par_rectify),
      .par_spk_size       (par_spk_size),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_bvalid       (m_axi_bvalid),
      .gclk_rd            (gclk_rd),
      .gclk_warp          (gclk_warp),
      .gclk_rcache_l      (gclk_rcache_l),
      .gclk_rcache_r      (gclk_rcache_r),
      .gclk_census        (gclk_census),
      .gclk_cost          (gclk_cost),
      .gclk_sgm           (gclk_sgm),
      .gclk_select        (gclk_select),
      .gclk_post          (gclk_post),
      .gclk_spk           (gclk_spk),
      .gclk_wr            (gclk_wr),
      .warp_rst_n         (warp_rst_n),
      .rcache_l_rst_n     (rcache_l_rst_n),
      .rcache_r_rst_n     (rcache_r_rst_n),
      .census_l_rst_n     (census_l_rst_n),
      .census_r_rst_n     (census_r_rst_n),
      .cost_rst_n         (cost_rst_n),
      .sgm_rst_n          (sgm_rst_n),
      .select_rst_n       (select_rst_n),
      .post_rst_n         (post_rst_n),
      .spk_rst_n          (spk_rst_n),
      .rcache_l_corr_cnt  (rcache_l_corr_cnt),
      .rcache_l_uncorr_cnt(rcache_l_uncorr_cnt),
      .rcache_r_corr_cnt  (rcache_r_corr_cnt),
      .rcache_r_uncorr_cnt(rcache_r_uncorr_cnt),
      .census_l_corr_cnt  (census_l_corr_cnt),
      .census_l_uncorr_cnt(census_l_uncorr_cnt),
      .census_r_corr_cnt  (census_r_corr_cnt),
      .census_r_uncorr_cnt(census_r_uncorr_cnt),
      .cost_corr_cnt      (cost_corr_cnt),
      .cost_uncorr_cnt    (cost_uncorr_cnt),
      .sgm_corr_cnt       (sgm_corr_cnt),
      .sgm_uncorr_cnt     (sgm_uncorr_cnt),
      .warp_corr_cnt      (warp_corr_cnt),
      .warp_uncorr_cnt    (warp_uncorr_cnt),
      .post_corr_cnt      (post_corr_cnt),
      .post_uncorr_cnt    (post_uncorr_cnt),
      .spk_corr_cnt       (spk_corr_cnt),
      .spk_uncorr_cnt     (spk_uncorr_cnt),
      .ecc_corr_inc       (ecc_corr_inc),
      .ecc_uncorr_inc     (ecc_uncorr_inc)
  );

  // AXI READ MANAGER
  asg_rd #(
      .L_WORDS(`ASG_RCACHE_RSP_WORDS),
      .R_WORDS(`ASG_RCACHE_RSP_WORDS),
      .G_WORDS(`ASG_WARP_RSP_WORDS)
  ) u_rd (
      .clk            (gclk_rd),
      .rst_n          (rst_n),
      .job_stop       (job_stop),
      .job_clear      (job_clear),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .s_req_l_valid  (req_l_valid),
      .s_req_l_ready  (req_l_ready),
      .s_req_l_addr   (req_l_addr),
      .s_req_l_bytes  (req_l_bytes),
      .m_rsp_l_valid  (rsp_l_valid),
      .m_rsp_l_data   (rsp_l_data),
      .m_rsp_l_last   (rsp_l_last),
      .s_rsp_l_credit (rsp_l_credit),
      .s_req_r_valid  (req_r_valid),
      .s_req_r_ready  (req_r_ready),
      .s_req_r_addr   (req_r_addr),
      .s_req_r_bytes  (req_r_bytes),
      .m_rsp_r_valid  (rsp_r_valid),
      .m_rsp_r_data   (rsp_r_data),
      .m_rsp_r_last   (rsp_r_last),
      .s_rsp_r_credit (rsp_r_credit),
      .s_req_g_valid  (req_g_valid),
      .s_req_g_ready  (req_g_ready),
      .s_req_g_addr   (req_g_addr),
      .s_req_g_bytes  (req_g_bytes),
      .m_rsp_g_valid  (rsp_g_valid),
      .m_rsp_g_data   (rsp_g_data),
      .m_rsp_g_last   (rsp_g_last),
      .s_rsp_g_credit (rsp_g_credit),
      .rd_idle        (rd_idle),
      .rd_empty       (rd_empty),
      .rd_resp        (rd_resp),
      .rd_bus_err     (rd_bus_err),
      .rd_prot_err    (rd_prot_err)
  );

  // WARP GRID
  asg_warp #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_warp (
      .clk             (gclk_warp),
      .rst_n           (warp_rst_n),
      .job_start       (job_start),
      .job_clear       (unit_clear),
      .par_grid_addr   (par_grid_addr),
      .par_grid_stride (par_grid_stride),
      .par_width       (par_width),
      .par_height      (par_height),
      .m_req_valid     (req_g_valid),
      .m_req_ready     (req_g_ready),
      .m_req_addr      (req_g_addr),
      .m_req_bytes     (req_g_bytes),
      .s_rsp_valid     (rsp_g_valid),
      .s_rsp_data      (rsp_g_data),
      .s_rsp_last      (rsp_g_last),
      .m_rsp_credit    (rsp_g_credit),
      .m_coord_l_valid (coord_l_valid),
      .m_coord_l_ready (coord_l_ready),
      .m_coord_l_sx    (coord_l_sx),
      .m_coord_l_sy    (coord_l_sy),
      .m_coord_l_poison(coord_l_poison),
      .m_coord_l_eol   (coord_l_eol),
      .m_coord_l_eof   (coord_l_eof),
      .m_coord_r_valid (coord_r_valid),
      .m_coord_r_ready (coord_r_ready),
      .m_coord_r_sx    (coord_r_sx),
      .m_coord_r_sy    (coord_r_sy),
      .m_coord_r_poison(coord_r_poison),
      .m_coord_r_eol   (coord_r_eol),
      .m_coord_r_eof   (coord_r_eof),
      .ecc_corr_cnt    (warp_corr_cnt),
      .ecc_uncorr_cnt  (warp_uncorr_cnt)
  );

  // RECTIFICATION CACHES
  asg_rcache #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_rcache_l (
      .clk           (gclk_rcache_l),
      .rst_n         (rcache_l_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_addr      (par_left_addr),
      .par_stride    (par_left_stride),
      .par_width     (par_width),
      .par_src_width (par_src_width),
      .par_strip_last(par_strip_last),
      .par_height    (par_height),
      .par_pix12     (par_pix12),
      .par_rectify   (par_rectify),
      .s_coord_valid (coord_l_valid),
      .s_coord_ready (coord_l_ready),
      .s_coord_sx    (coord_l_sx),
      .s_coord_sy    (coord_l_sy),
      .s_coord_poison(coord_l_poison),
      .s_coord_eol   (coord_l_eol),
      .s_coord_eof   (coord_l_eof),
      .m_req_valid   (req_l_valid),
      .m_req_ready   (req_l_ready),
      .m_req_addr    (req_l_addr),
      .m_req_bytes   (req_l_bytes),
      .s_rsp_valid   (rsp_l_valid),
      .s_rsp_data    (rsp_l_data),
      .s_rsp_last    (rsp_l_last),
      .m_rsp_credit  (rsp_l_credit),
      .m_pix_valid   (pix_l_valid),
      .m_pix_ready   (pix_l_ready),
      .m_pix_data    (pix_l_data),
      .m_pix_poison  (pix_l_poison),
      .m_pix_eol     (pix_l_eol),
      .m_pix_eof     (pix_l_eof),
      .cache_miss    (cache_miss_l),
      .ecc_corr_cnt  (rcache_l_corr_cnt),
      .ecc_uncorr_cnt(rcache_l_uncorr_cnt)
  );

  asg_rcache #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_rcache_r (
      .clk           (gclk_rcache_r),
      .rst_n         (rcache_r_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_addr      (par_right_addr),
      .par_stride    (par_right_stride),
      .par_width     (par_width),
      .par_src_width (par_src_width),
      .par_strip_last(par_strip_last),
      .par_height    (par_height),
      .par_pix12     (par_pix12),
      .par_rectify   (par_rectify),
      .s_coord_valid (coord_r_valid),
      .s_coord_ready (coord_r_ready),
      .s_coord_sx    (coord_r_sx),
      .s_coord_sy    (coord_r_sy),
      .s_coord_poison(coord_r_poison),
      .s_coord_eol   (coord_r_eol),
      .s_coord_eof   (coord_r_eof),
      .m_req_valid   (req_r_valid),
      .m_req_ready   (req_r_ready),
      .m_req_addr    (req_r_addr),
      .m_req_bytes   (req_r_bytes),
      .s_rsp_valid   (rsp_r_valid),
      .s_rsp_data    (rsp_r_data),
      .s_rsp_last    (rsp_r_last),
      .m_rsp_credit  (rsp_r_credit),
      .m_pix_valid   (pix_r_valid),
      .m_pix_ready   (pix_r_ready),
      .m_pix_data    (pix_r_data),
      .m_pix_poison  (pix_r_poison),
      .m_pix_eol     (pix_r_eol),
      .m_pix_eof     (pix_r_eof),
      .cache_miss    (cache_miss_r),
      .ecc_corr_cnt  (rcache_r_corr_cnt),
      .ecc_uncorr_cnt(rcache_r_uncorr_cnt)
  );

  // CENSUS
  asg_census #(
      .MAX_WIDTH(MAX_WIDTH),
      .LEFT     (1)
  ) u_census_l (
      .clk           (gclk_census),
      .rst_n         (census_l_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_thresh    (par_thresh),
      .s_pix_valid   (pix_l_valid),
      .s_pix_ready   (pix_l_ready),
      .s_pix_data    (pix_l_data),
      .s_pix_poison  (pix_l_poison),
      .s_pix_eol     (pix_l_eol),
      .s_pix_eof     (pix_l_eof),
      .m_desc_valid  (dl_valid),
      .m_desc_ready  (dl_ready),
      .m_desc_data   (dl_data),
      .m_desc_grads  (dl_grads),
      .m_desc_poison (dl_poison),
      .m_desc_eol    (dl_eol),
      .m_desc_eof    (dl_eof),
      .ecc_corr_cnt  (census_l_corr_cnt),
      .ecc_uncorr_cnt(census_l_uncorr_cnt)
  );

  asg_census #(
      .MAX_WIDTH(MAX_WIDTH),
      .LEFT     (0)
  ) u_census_r (
      .clk           (gclk_census),
      .rst_n         (census_r_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_thresh    (par_thresh),
      .s_pix_valid   (pix_r_valid),
      .s_pix_ready   (pix_r_ready),
      .s_pix_data    (pix_r_data),
      .s_pix_poison  (pix_r_poison),
      .s_pix_eol     (pix_r_eol),
      .s_pix_eof     (pix_r_eof),
      .m_desc_valid  (dr_valid),
      .m_desc_ready  (dr_ready),
      .m_desc_data   (dr_data),
      .m_desc_grads  (dr_grads),
      .m_desc_poison (dr_poison),
      .m_desc_eol    (dr_eol),
      .m_desc_eof    (dr_eof),
      .ecc_corr_cnt  (census_r_corr_cnt),
      .ecc_uncorr_cnt(census_r_uncorr_cnt)
  );

  // MATCHING COST
  asg_cost #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) u_cost (
      .clk           (gclk_cost),
      .rst_n         (cost_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_ndisp     (par_ndisp),
      .par_window    (par_window),
      .s_dl_valid    (dl_valid),
      .s_dl_ready    (dl_ready),
      .s_dl_data     (dl_data),
      .s_dl_grads    (dl_grads),
      .s_dl_poison   (dl_poison),
      .s_dl_eol      (dl_eol),
      .s_dl_eof      (dl_eof),
      .s_dr_valid    (dr_valid),
      .s_dr_ready    (dr_ready),
      .s_dr_data     (dr_data),
      .s_dr_poison   (dr_poison),
      .s_dr_eol      (dr_eol),
      .s_dr_eof      (dr_eof),
      .m_cost_valid  (cost_valid),
      .m_cost_ready  (cost_ready),
      .m_cost_data   (cost_data),
      .m_cost_grads  (cost_grads),
      .m_cost_flag   (cost_flag),
      .m_cost_first  (cost_first),
      .m_cost_last   (cost_last),
      .m_cost_eol    (cost_eol),
      .m_cost_eof    (cost_eof),
      .ecc_corr_cnt  (cost_corr_cnt),
      .ecc_uncorr_cnt(cost_uncorr_cnt)
  );

  // SEMI-GLOBAL MATCHING
  asg_sgm #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) u_sgm (
      .clk           (gclk_sgm),
      .rst_n         (sgm_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_ndisp     (par_ndisp),
      .par_p1        (par_p1),
      .par_p2        (par_p2),
      .par_shift     (par_shift),
      .s_cost_valid  (cost_valid),
      .s_cost_ready  (cost_ready),
      .s_cost_data   (cost_data),
      .s_cost_grads  (cost_grads),
      .s_cost_flag   (cost_flag),
      .s_cost_first  (cost_first),
      .s_cost_last   (cost_last),
      .s_cost_eol    (cost_eol),
      .s_cost_eof    (cost_eof),
      .m_sum_valid   (sum_valid),
      .m_sum_ready   (sum_ready),
      .m_sum_data    (sum_data),
      .m_sum_flag    (sum_flag),
      .m_sum_first   (sum_first),
      .m_sum_last    (sum_last),
      .m_sum_eol     (sum_eol),
      .m_sum_eof     (sum_eof),
      .ecc_corr_cnt  (sgm_corr_cnt),
      .ecc_uncorr_cnt(sgm_uncorr_cnt)
  );

  // WINNER SELECTION
  asg_select #(
      .MAX_WIDTH(MAX_WIDTH),
      .MAX_DISP (MAX_DISP),
      .LANES    (LANES)
  ) u_select (
      .clk         (gclk_select),
      .rst_n       (select_rst_n),
      .job_start   (job_start),
      .job_clear   (unit_clear),
      .par_width   (par_width),
      .par_height  (par_height),
      .par_ndisp   (par_ndisp),
      .par_ratio   (par_ratio),
      .s_sum_valid (sum_valid),
      .s_sum_ready (sum_ready),
      .s_sum_data  (sum_data),
      .s_sum_flag  (sum_flag),
      .s_sum_first (sum_first),
      .s_sum_last  (sum_last),
      .s_sum_eol   (sum_eol),
      .s_sum_eof   (sum_eof),
      .m_sel_valid (sel_valid),
      .m_sel_ready (sel_ready),
      .m_sel_disp  (sel_disp),
      .m_sel_margin(sel_margin),
      .m_sel_flag  (sel_flag),
      .m_sel_eol   (sel_eol),
      .m_sel_eof   (sel_eof)
  );

  // MEDIAN AND CONFIDENCE
  asg_post #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_post (
      .clk           (gclk_post),
      .rst_n         (post_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .s_sel_valid   (sel_valid),
      .s_sel_ready   (sel_ready),
      .s_sel_disp    (sel_disp),
      .s_sel_margin  (sel_margin),
      .s_sel_flag    (sel_flag),
      .s_sel_eol     (sel_eol),
      .s_sel_eof     (sel_eof),
      .m_out_valid   (post_valid),
      .m_out_ready   (post_ready),
      .m_out_disp    (post_disp),
      .m_out_conf    (post_conf),
      .m_out_eol     (post_eol),
      .m_out_eof     (post_eof),
      .ecc_corr_cnt  (post_corr_cnt),
      .ecc_uncorr_cnt(post_uncorr_cnt)
  );

  // SPECKLE FILTER
  asg_spk #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) u_spk (
      .clk           (gclk_spk),
      .rst_n         (spk_rst_n),
      .job_start     (job_start),
      .job_clear     (unit_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_spk_size  (par_spk_size),
      .par_spk_diff  (par_spk_diff),
      .s_in_valid    (post_valid),
      .s_in_ready    (post_ready),
      .s_in_disp     (post_disp),
      .s_in_conf     (post_conf),
      .s_in_eol      (post_eol),
      .s_in_eof      (post_eof),
      .m_out_valid   (out_valid),
      .m_out_ready   (out_ready),
      .m_out_disp    (out_disp),
      .m_out_conf    (out_conf),
      .m_out_eol     (out_eol),
      .m_out_eof     (out_eof),
      .ecc_corr_cnt  (spk_corr_cnt),
      .ecc_uncorr_cnt(spk_uncorr_cnt)
  );

  // AXI WRITE MANAGER
  asg_wr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_wr (
      .clk            (gclk_wr),
      .rst_n          (rst_n),
      .job_start      (job_start),
      .job_stop       (job_stop),
      .job_clear      (job_clear),
      .par_disp_addr  (par_disp_addr),
      .par_conf_addr  (par_conf_addr),
      .par_disp_stride(par_disp_stride),
      .par_conf_stride(par_conf_stride),
      .par_width      (par_width),
      .par_height     (par_height),
      .par_core_first (par_core_first),
      .par_core_width (par_core_width),
      .s_out_valid    (out_valid),
      .s_out_ready    (out_ready),
      .s_out_disp     (out_disp),
      .s_out_conf     (out_conf),
      .s_out_eol      (out_eol),
      .s_out_eof      (out_eof),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .wr_done        (wr_done),
      .wr_pass_done   (wr_pass_done),
      .wr_idle        (wr_idle),
      .wr_resp        (wr_resp),
      .wr_bus_err     (wr_bus_err),
      .wr_prot_err    (wr_prot_err),
      .wr_removed     (wr_removed)
  );

endmodule
