// Six census pixel lines in one-port RAMs, four pixels per word, with read-ahead queues.
`include "asg_defs.vh"

module asg_census_lines #(
    parameter MAX_WIDTH = 1024
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               job_clear,
    // column step of the column former
    input  wire                               step,
    input  wire [                        1:0] col_phase,
    input  wire [$clog2((MAX_WIDTH+3)/4)-1:0] col_word,
    input  wire                               col_last,
    input  wire                               col_prefetch,
    input  wire                               col_has_next,
    input  wire [                        5:0] need_cur,
    input  wire [                        5:0] need_next,
    input  wire                               write_en,
    input  wire [                        2:0] write_line,
    input  wire [               `ASG_PIX_W:0] in_pix,
    // pixel of the current column from each line, poison on top
    output wire [       6*(`ASG_PIX_W+1)-1:0] line_pix,
    output wire [         `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [         `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam LINES = 6;
  localparam LANES = 4;
  localparam PIX_W = `ASG_PIX_W + 1;  // pixel and its poison bit
  localparam WORD_W = LANES * PIX_W;
  localparam LINE_WORDS = (MAX_WIDTH + LANES - 1) / LANES;
  localparam ADDR_W = $clog2(LINE_WORDS);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_CNT_W = 3;
  localparam ENTRY_W = WORD_W + 1;  // word and its uncorrectable flag
  localparam [1:0] PHASE_LAST = 2'd3;
  localparam [1:0] PHASE_READ = 2'd1;

  // WRITE ASSEMBLY
  // Lanes past the current phase carry the incoming pixel, so a short last
  // word of a row is written whole without stale lanes.
  reg [PIX_W-1:0] asm_reg[0:LANES-2];
  reg [WORD_W-1:0] write_word;

  always @(*) begin : write_lanes
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < LANES - 1 && lane < col_phase) begin
        write_word[lane*PIX_W+:PIX_W] = asm_reg[lane];
      end else begin
        write_word[lane*PIX_W+:PIX_W] = in_pix;
      end
    end
  end

  always @(posedge clk) begin
    if (step && write_en && col_phase != PHASE_LAST) begin
      asm_reg[col_phase] <= in_pix;
    end
  end

  // SCHEDULE
  // Word w + 1 is read at phase 1 of word w and word 0 of the next pass at the
  // prefetch column, which is never a phase-3 column. Writes fall on phase 3
  // and on the last column, so the two never share a cycle.
  wire              word_end = col_last | (col_phase == PHASE_LAST);
  wire              rd_ahead = step & (col_phase == PHASE_READ) & col_has_next;
  wire              rd_first = step & col_prefetch;
  wire              wr_any = step & write_en & word_end;
  wire [ADDR_W-1:0] next_word = col_word + 1'b1;

  wire [ LINES-1:0] corr_line;
  wire [ LINES-1:0] uncorr_line;

  genvar l;
  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      wire                   rd_next = rd_ahead & need_cur[l];
      wire                   rd_start = rd_first & need_next[l];
      wire                   wr = wr_any & (write_line == l);
      wire                   ram_en = rd_next | rd_start | wr;
      wire [     ADDR_W-1:0] ram_addr = wr ? col_word : (rd_next ? next_word : {ADDR_W{1'b0}});
      wire [     WORD_W-1:0] ram_rdata;
      wire                   ram_rvalid;
      wire                   ram_corr;
      wire                   ram_uncorr;
      reg  [            1:0] live_reg;  // reads in flight that belong to this job
      wire                   queue_push = ram_rvalid & live_reg[1];
      wire                   queue_pop = step & need_cur[l] & word_end;
      wire [    ENTRY_W-1:0] head;
      wire                   head_uncorr = head[WORD_W];
      wire [      PIX_W-1:0] head_pix = head[col_phase*PIX_W+:PIX_W];
      // The queue never holds more than three words by the schedule.
      /* verilator lint_off UNUSEDSIGNAL */
      wire                   queue_empty;
      wire                   queue_full;
      wire [QUEUE_CNT_W-1:0] queue_count;
      /* verilator lint_on UNUSEDSIGNAL */

      asg_ram_1p #(
          .DEPTH(LINE_WORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (ram_en),
          .we    (wr),
          .addr  (ram_addr),
          .wdata (write_word),
          .rdata (ram_rdata),
          .rvalid(ram_rvalid),
          .corr  (ram_corr),
          .uncorr(ram_uncorr)
      );

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          live_reg <= 2'b00;
        end else begin
          live_reg <= {live_reg[0], rd_next | rd_start};
        end
      end

      asg_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (job_clear),
          .push     (queue_push),
          .push_data({ram_uncorr, ram_rdata}),
          .pop      (queue_pop),
          .head_data(head),
          .empty    (queue_empty),
          .full     (queue_full),
          .count    (queue_count)
      );

      assign line_pix[l*PIX_W+:PIX_W] = {head_pix[PIX_W-1] | head_uncorr, head_pix[PIX_W-2:0]};
      assign corr_line[l] = ram_rvalid & ram_corr;
      assign uncorr_line[l] = ram_rvalid & ram_uncorr;
    end
  endgenerate

  // SECDED EVENTS
  function [`ASG_ECC_CNT_W-1:0] count_ones;
    input [LINES-1:0] bits;
    integer i;
    begin
      count_ones = {`ASG_ECC_CNT_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        count_ones = count_ones + {{(`ASG_ECC_CNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // The counts load on every edge, the clear cycle included, so that a read
  // completing as the job is cleared is still counted. The clock enable unit
  // ignores them in a cycle whose edge did not reach this unit.
  wire [`ASG_ECC_CNT_W-1:0] corr_count = count_ones(corr_line);
  wire [`ASG_ECC_CNT_W-1:0] uncorr_count = count_ones(uncorr_line);
  reg  [`ASG_ECC_CNT_W-1:0] corr_cnt_reg;
  reg  [`ASG_ECC_CNT_W-1:0] uncorr_cnt_reg;

  always @(posedge clk) begin
    corr_cnt_reg   <= corr_count;
    uncorr_cnt_reg <= uncorr_count;
  end

  assign ecc_corr_cnt   = corr_cnt_reg;
  assign ecc_uncorr_cnt = uncorr_cnt_reg;

endmodule
