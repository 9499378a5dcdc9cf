// Cache data banks with response landing buffer, port arbitration and read word queue.
`include "asg_defs.vh"

module asg_rcache_data #(
    parameter BANK_WORDS = 512,
    parameter BANK_W     = 2,
    parameter ADDR_W     = $clog2(BANK_WORDS)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   job_clear,
    input  wire                                   cache_mode,
    // response words from the read manager
    input  wire                                   s_rsp_valid,
    input  wire [            `ASG_AXI_DATA_W-1:0] s_rsp_data,
    output wire                                   m_rsp_credit,
    // landing place of the oldest landed word, advanced by fill_write
    input  wire [                     BANK_W-1:0] fill_bank,
    input  wire [                     ADDR_W-1:0] fill_addr,
    output wire                                   fill_write,
    // streaming word reads, one bank at a time
    input  wire                                   s_rd_valid,
    output wire                                   s_rd_ready,
    input  wire [                     BANK_W-1:0] s_rd_bank,
    input  wire [                     ADDR_W-1:0] s_rd_addr,
    // streaming read words in request order
    output wire                                   m_word_valid,
    input  wire                                   m_word_ready,
    output wire [            `ASG_AXI_DATA_W-1:0] m_word_data,
    output wire                                   m_word_poison,
    // cache quad reads, up to one word per bank
    input  wire                                   s_quad_valid,
    output wire                                   s_quad_ready,
    input  wire [                (1<<BANK_W)-1:0] s_quad_enable,
    input  wire [         (1<<BANK_W)*ADDR_W-1:0] s_quad_addr,
    // bank read outputs, two cycles after the read
    output wire [(1<<BANK_W)*`ASG_AXI_DATA_W-1:0] m_bank_data,
    output wire [                (1<<BANK_W)-1:0] m_bank_uncorr,
    output wire [             `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [             `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam BANKS = 1 << BANK_W;
  localparam LAND_DEPTH = 4;
  localparam LAND_CNT_W = 3;
  localparam LAND_URGENT = 2;
  localparam WORD_DEPTH = 4;
  localparam WORD_CNT_W = 3;
  localparam EVENT_W = 3;

  // LANDING BUFFER
  wire [DATA_W-1:0] land_head;
  wire land_empty;
  wire [LAND_CNT_W-1:0] land_count;
  wire land_urgent;

  // READ WORD QUEUE
  reg [1:0] live_reg;  // streaming reads in flight that belong to this job
  wire [WORD_CNT_W-1:0] word_count;
  wire [WORD_CNT_W-1:0] word_committed;
  wire word_space;
  wire word_push;
  wire word_pop;
  wire word_empty;
  reg [DATA_W-1:0] stream_data;
  reg stream_uncorr;

  // Both queues are bounded through their counts, so the full flags are spare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire land_full;
  wire word_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // BANK PORTS
  wire rd_go;
  wire quad_go;
  wire quad_hits_fill;
  wire wr_go;
  reg [BANKS-1:0] bank_en;
  reg [BANKS-1:0] bank_we;
  reg [ADDR_W-1:0] bank_addr[0:BANKS-1];
  wire [DATA_W-1:0] bank_rdata[0:BANKS-1];
  wire [BANKS-1:0] bank_rvalid;
  wire [BANKS-1:0] bank_corr;
  wire [BANKS-1:0] bank_uncorr;
  reg [EVENT_W-1:0] corr_sum;
  reg [EVENT_W-1:0] uncorr_sum;

  // ARBITRATION
  // Landed words take a bank whenever no read wants it, and take it
  // outright from two waiting words on, so at most two words ever wait. The
  // streaming mode keeps one access per cycle over all banks.
  assign land_urgent = (land_count >= LAND_URGENT);
  assign word_committed = word_count + {{(WORD_CNT_W - 1) {1'b0}}, live_reg[0]}
                          + {{(WORD_CNT_W - 1) {1'b0}}, live_reg[1]};
  assign word_space = (word_committed < WORD_DEPTH);
  assign s_rd_ready = ~cache_mode & word_space & ~land_urgent;
  assign rd_go = s_rd_valid & s_rd_ready;
  assign quad_hits_fill = ~land_empty & s_quad_enable[fill_bank];
  assign s_quad_ready = cache_mode & ~(land_urgent & s_quad_enable[fill_bank]);
  assign quad_go = s_quad_valid & s_quad_ready;
  assign wr_go = ~land_empty & ~rd_go & ~(quad_go & quad_hits_fill);
  assign fill_write = wr_go;

  // A freed landing slot is credited to asg_rd a cycle late, so the credit
  // leaves the unit from a register. The clear drops it with the credit count
  // of asg_rd, which restarts full.
  reg credit_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      credit_reg <= 1'b0;
    end else begin
      credit_reg <= wr_go;
    end
  end

  assign m_rsp_credit = credit_reg;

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

  // BANK SELECTS
  always @(*) begin : bank_selects
    integer k;
    for (k = 0; k < BANKS; k = k + 1) begin
      bank_we[k] = wr_go & (fill_bank == k[BANK_W-1:0]);
      bank_en[k] = bank_we[k] | (rd_go & (s_rd_bank == k[BANK_W-1:0]))
                   | (quad_go & s_quad_enable[k]);
      if (bank_we[k]) begin
        bank_addr[k] = fill_addr;
      end else if (cache_mode) begin
        bank_addr[k] = s_quad_addr[k*ADDR_W+:ADDR_W];
      end else begin
        bank_addr[k] = s_rd_addr;
      end
    end
  end

  // DATA BANKS
  asg_ram_1p #(
      .DEPTH(BANK_WORDS),
      .WIDTH(DATA_W)
  ) u_bank0 (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (bank_en[0]),
      .we    (bank_we[0]),
      .addr  (bank_addr[0]),
      .wdata (land_head),
      .rdata (bank_rdata[0]),
      .rvalid(bank_rvalid[0]),
      .corr  (bank_corr[0]),
      .uncorr(bank_uncorr[0])
  );

  asg_ram_1p #(
      .DEPTH(BANK_WORDS),
      .WIDTH(DATA_W)
  ) u_bank1 (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (bank_en[1]),
      .we    (bank_we[1]),
      .addr  (bank_addr[1]),
      .wdata (land_head),
      .rdata (bank_rdata[1]),
      .rvalid(bank_rvalid[1]),
      .corr  (bank_corr[1]),
      .uncorr(bank_uncorr[1])
  );

  asg_ram_1p #(
      .DEPTH(BANK_WORDS),
      .WIDTH(DATA_W)
  ) u_bank2 (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (bank_en[2]),
      .we    (bank_we[2]),
      .addr  (bank_addr[2]),
      .wdata (land_head),
      .rdata (bank_rdata[2]),
      .rvalid(bank_rvalid[2]),
      .corr  (bank_corr[2]),
      .uncorr(bank_uncorr[2])
  );

  asg_ram_1p #(
      .DEPTH(BANK_WORDS),
      .WIDTH(DATA_W)
  ) u_bank3 (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (bank_en[3]),
      .we    (bank_we[3]),
      .addr  (bank_addr[3]),
      .wdata (land_head),
      .rdata (bank_rdata[3]),
      .rvalid(bank_rvalid[3]),
      .corr  (bank_corr[3]),
      .uncorr(bank_uncorr[3])
  );

  // BANK OUTPUTS
  // A streaming read uses one bank, so its word is the OR of the banks that
  // return one.
  always @(*) begin : bank_outputs
    integer k;
    stream_data   = {DATA_W{1'b0}};
    stream_uncorr = 1'b0;
    corr_sum      = {EVENT_W{1'b0}};
    uncorr_sum    = {EVENT_W{1'b0}};
    for (k = 0; k < BANKS; k = k + 1) begin
      stream_data   = stream_data | (bank_rdata[k] & {DATA_W{bank_rvalid[k]}});
      stream_uncorr = stream_uncorr | bank_uncorr[k];
      corr_sum      = corr_sum + {{(EVENT_W - 1) {1'b0}}, bank_corr[k]};
      uncorr_sum    = uncorr_sum + {{(EVENT_W - 1) {1'b0}}, bank_uncorr[k]};
    end
  end

  assign m_bank_data   = {bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]};
  assign m_bank_uncorr = bank_uncorr;

  // READ WORD QUEUE
  // A read issued before job_clear returns after it, so live_reg drops it.
  assign word_push     = (|bank_rvalid) & live_reg[1];
  assign word_pop      = m_word_valid & m_word_ready;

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
      .push_data({stream_uncorr, stream_data}),
      .pop      (word_pop),
      .head_data({m_word_poison, m_word_data}),
      .empty    (word_empty),
      .full     (word_full),
      .count    (word_count)
  );

  assign m_word_valid = ~word_empty;

  // SECDED EVENTS
  // Registered, so the decoders do not reach the unit's outputs. They are
  // not cleared by job_clear, because a read in flight at the clear counts.
  reg [EVENT_W-1:0] corr_count_reg;
  reg [EVENT_W-1:0] uncorr_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg   <= {EVENT_W{1'b0}};
      uncorr_count_reg <= {EVENT_W{1'b0}};
    end else begin
      corr_count_reg   <= corr_sum;
      uncorr_count_reg <= uncorr_sum;
    end
  end

  assign ecc_corr_cnt   = {{(`ASG_ECC_CNT_W - EVENT_W) {1'b0}}, corr_count_reg};
  assign ecc_uncorr_cnt = {{(`ASG_ECC_CNT_W - EVENT_W) {1'b0}}, uncorr_count_reg};

endmodule
