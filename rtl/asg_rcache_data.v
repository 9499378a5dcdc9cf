// Cache data RAM with response landing buffer, port arbitration and read word queue.
`include "asg_defs.vh"

module asg_rcache_data #(
    parameter DATA_WORDS = 2048
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          job_clear,
    // response words from the read manager
    input  wire                          s_rsp_valid,
    input  wire [   `ASG_AXI_DATA_W-1:0] s_rsp_data,
    output wire                          m_rsp_credit,
    // landing address, advanced by fill_write
    input  wire [$clog2(DATA_WORDS)-1:0] fill_addr,
    output wire                          fill_write,
    // word reads
    input  wire                          s_rd_valid,
    output wire                          s_rd_ready,
    input  wire [$clog2(DATA_WORDS)-1:0] s_rd_addr,
    // read words in request order
    output wire                          m_word_valid,
    input  wire                          m_word_ready,
    output wire [   `ASG_AXI_DATA_W-1:0] m_word_data,
    output wire                          m_word_poison,
    output wire [    `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [    `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam ADDR_W = $clog2(DATA_WORDS);
  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam LAND_DEPTH = 4;
  localparam LAND_CNT_W = 3;
  localparam LAND_URGENT = 2;
  localparam WORD_DEPTH = 4;
  localparam WORD_CNT_W = 3;

  // LANDING BUFFER
  wire [    DATA_W-1:0] land_head;
  wire                  land_empty;
  wire [LAND_CNT_W-1:0] land_count;
  wire                  land_urgent;

  // READ WORD QUEUE
  reg  [           1:0] live_reg;  // reads in flight that belong to this job
  wire [WORD_CNT_W-1:0] word_count;
  wire [WORD_CNT_W-1:0] word_committed;
  wire                  word_space;
  wire                  word_push;
  wire                  word_pop;
  wire                  word_empty;

  // Both queues are bounded through their counts, so the full flags are spare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  land_full;
  wire                  word_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM PORT
  wire                  rd_go;
  wire                  wr_go;
  wire                  ram_en;
  wire [    ADDR_W-1:0] ram_addr;
  wire [    DATA_W-1:0] ram_rdata;
  wire                  ram_rvalid;
  wire                  ram_corr;
  wire                  ram_uncorr;

  // ARBITRATION
  // Landed words take the port whenever no read wants it, and take it
  // outright from two waiting words on, so at most two words ever wait.
  assign land_urgent = (land_count >= LAND_URGENT);
  assign word_committed = word_count + {{(WORD_CNT_W - 1) {1'b0}}, live_reg[0]}
                          + {{(WORD_CNT_W - 1) {1'b0}}, live_reg[1]};
  assign word_space = (word_committed < WORD_DEPTH);
  assign s_rd_ready = word_space & ~land_urgent;
  assign rd_go = s_rd_valid & s_rd_ready;
  assign wr_go = ~land_empty & ~rd_go;
  assign ram_en = rd_go | wr_go;
  assign ram_addr = wr_go ? fill_addr : s_rd_addr;
  assign fill_write = wr_go;
  assign m_rsp_credit = wr_go;

  asg_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .push     (s_rsp_valid),
      .push_data(s_rsp_data),
      .pop      (wr_go),
      .head_data(land_head),
      .empty    (land_empty),
      .full     (land_full),
      .count    (land_count)
  );

  asg_ram_1p #(
      .DEPTH(DATA_WORDS),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (ram_en),
      .we    (wr_go),
      .addr  (ram_addr),
      .wdata (land_head),
      .rdata (ram_rdata),
      .rvalid(ram_rvalid),
      .corr  (ram_corr),
      .uncorr(ram_uncorr)
  );

  // READ WORD QUEUE
  // A read issued before job_clear returns after it, so live_reg drops it.
  assign word_push = ram_rvalid & live_reg[1];
  assign word_pop  = m_word_valid & m_word_ready;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      live_reg <= 2'b00;
    end else begin
      live_reg <= {live_reg[0], rd_go};
    end
  end

  asg_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .push     (word_push),
      .push_data({ram_uncorr, ram_rdata}),
      .pop      (word_pop),
      .head_data({m_word_poison, m_word_data}),
      .empty    (word_empty),
      .full     (word_full),
      .count    (word_count)
  );

  assign m_word_valid   = ~word_empty;

  // SECDED EVENTS
  assign ecc_corr_cnt   = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, ram_rvalid & ram_corr};
  assign ecc_uncorr_cnt = {{(`ASG_ECC_CNT_W - 1) {1'b0}}, ram_rvalid & ram_uncorr};

endmodule
