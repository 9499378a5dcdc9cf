// Speckle filter: the rows block, the labeller and the walker.
`include "asg_defs.vh"

module asg_spk #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16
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
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam HELD = SPK_ROWS + 4;  // rows held, one bank each
  localparam ROW_W = $clog2(HELD);
  localparam COL_W = $clog2(MAX_WIDTH);
  localparam SLOT_W = ROW_W + COL_W;
  localparam ROW_CNT_W = 11;  // rows labelled, the extra row included
  localparam CNT_W = `ASG_ECC_CNT_W;
  localparam REGION_CNT_W = SLOT_W + 2;  // regions taken, compared modulo

  // JOB CONTROL
  wire                    clear;
  wire                    label_start;

  // LABELLER
  wire                    in_offer;
  wire                    pix_ready;
  wire [   ROW_CNT_W-1:0] rows_labelled;
  wire                    label_done;
  wire                    reg_valid;
  wire                    reg_ready;
  wire [      SLOT_W-1:0] reg_root;
  wire [      SLOT_W-1:0] reg_tail_a;
  wire [      SLOT_W-1:0] reg_head_b;
  wire [      SLOT_W-1:0] reg_tail_b;
  wire                    reg_has_b;
  wire [             8:0] reg_area;
  wire                    link_wen;
  wire [      SLOT_W-1:0] link_waddr;
  wire [      SLOT_W-1:0] link_wdata;
  wire                    label_flag_valid;
  wire                    label_flag_ready;
  wire [      SLOT_W-1:0] label_flag_slot;
  wire [       CNT_W-1:0] label_corr_cnt;
  wire [       CNT_W-1:0] label_uncorr_cnt;

  // WALKER
  wire                    walk_ren;
  wire [      SLOT_W-1:0] walk_raddr;
  wire [      SLOT_W-1:0] walk_rdata;
  wire                    walk_uncorr;
  wire                    walk_mark;
  wire [      SLOT_W-1:0] walk_mark_slot;
  wire                    walk_flag_valid;
  wire                    walk_flag_ready;
  wire [      SLOT_W-1:0] walk_flag_slot;
  wire                    walk_done;
  wire [REGION_CNT_W-1:0] commit_count;
  wire [REGION_CNT_W-1:0] mark_count;

  asg_spk_rows #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_clear       (job_clear),
      .par_width       (par_width),
      .par_height      (par_height),
      .par_spk_size    (par_spk_size),
      .s_in_valid      (s_in_valid),
      .s_in_ready      (s_in_ready),
      .s_in_disp       (s_in_disp),
      .s_in_conf       (s_in_conf),
      .s_in_eol        (s_in_eol),
      .s_in_eof        (s_in_eof),
      .m_out_valid     (m_out_valid),
      .m_out_ready     (m_out_ready),
      .m_out_disp      (m_out_disp),
      .m_out_conf      (m_out_conf),
      .m_out_eol       (m_out_eol),
      .m_out_eof       (m_out_eof),
      .ecc_corr_cnt    (ecc_corr_cnt),
      .ecc_uncorr_cnt  (ecc_uncorr_cnt),
      .clear           (clear),
      .label_start     (label_start),
      .in_offer        (in_offer),
      .pix_ready       (pix_ready),
      .rows_labelled   (rows_labelled),
      .label_done      (label_done),
      .reg_valid       (reg_valid),
      .reg_ready       (reg_ready),
      .link_wen        (link_wen),
      .link_waddr      (link_waddr),
      .link_wdata      (link_wdata),
      .label_flag_valid(label_flag_valid),
      .label_flag_ready(label_flag_ready),
      .label_flag_slot (label_flag_slot),
      .label_corr_cnt  (label_corr_cnt),
      .label_uncorr_cnt(label_uncorr_cnt),
      .walk_ren        (walk_ren),
      .walk_raddr      (walk_raddr),
      .walk_rdata      (walk_rdata),
      .walk_uncorr     (walk_uncorr),
      .walk_mark       (walk_mark),
      .walk_mark_slot  (walk_mark_slot),
      .walk_flag_valid (walk_flag_valid),
      .walk_flag_ready (walk_flag_ready),
      .walk_flag_slot  (walk_flag_slot),
      .walk_done       (walk_done),
      .commit_count    (commit_count),
      .mark_count      (mark_count)
  );

  asg_spk_label #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) u_label (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (label_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_spk_size  (par_spk_size),
      .par_spk_diff  (par_spk_diff),
      .pix_valid     (in_offer),
      .pix_ready     (pix_ready),
      .pix_disp      (s_in_disp),
      .rows_labelled (rows_labelled),
      .label_done    (label_done),
      .reg_valid     (reg_valid),
      .reg_ready     (reg_ready),
      .reg_root      (reg_root),
      .reg_tail_a    (reg_tail_a),
      .reg_head_b    (reg_head_b),
      .reg_tail_b    (reg_tail_b),
      .reg_has_b     (reg_has_b),
      .reg_area      (reg_area),
      .link_wen      (link_wen),
      .link_waddr    (link_waddr),
      .link_wdata    (link_wdata),
      .flag_valid    (label_flag_valid),
      .flag_ready    (label_flag_ready),
      .flag_slot     (label_flag_slot),
      .ecc_corr_cnt  (label_corr_cnt),
      .ecc_uncorr_cnt(label_uncorr_cnt)
  );

  asg_spk_walk #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .reg_valid     (reg_valid),
      .reg_ready     (reg_ready),
      .reg_root      (reg_root),
      .reg_tail_a    (reg_tail_a),
      .reg_head_b    (reg_head_b),
      .reg_tail_b    (reg_tail_b),
      .reg_has_b     (reg_has_b),
      .reg_area      (reg_area),
      .link_write    (link_wen),
      .link_write_row(link_waddr[SLOT_W-1:COL_W]),
      .link_ren      (walk_ren),
      .link_raddr    (walk_raddr),
      .link_rdata    (walk_rdata),
      .link_uncorr   (walk_uncorr),
      .mark_wen      (walk_mark),
      .mark_waddr    (walk_mark_slot),
      .flag_valid    (walk_flag_valid),
      .flag_ready    (walk_flag_ready),
      .flag_slot     (walk_flag_slot),
      .walk_done     (walk_done),
      .commit_count  (commit_count),
      .mark_count    (mark_count)
  );

endmodule
