// Cache data stage: lookup queue, quad reads from the four banks and bilinear interpolation.
`include "asg_defs.vh"

module asg_rcache_quad #(
    parameter BANK_ADDR_W = 9,
    parameter QUEUE_DEPTH = 32,
    parameter ENTRY_W     = 67
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         job_start,
    input  wire                         job_clear,
    input  wire                         par_pix12,
    // lookup queue
    input  wire                         s_look_valid,
    output wire                         s_look_ready,
    input  wire [          ENTRY_W-1:0] s_look_data,
    input  wire [                 15:0] line_pending,
    output wire                         release_valid,
    output wire [                 15:0] release_lines,
    // quad reads
    output wire                         m_quad_valid,
    input  wire                         m_quad_ready,
    output wire [                  3:0] m_quad_enable,
    output wire [    4*BANK_ADDR_W-1:0] m_quad_addr,
    input  wire [4*`ASG_AXI_DATA_W-1:0] s_bank_data,
    input  wire [                  3:0] s_bank_uncorr,
    // pixels
    output wire                         m_pix_valid,
    input  wire                         m_pix_ready,
    output wire [       `ASG_PIX_W-1:0] m_pix_data,
    output wire                         m_pix_poison,
    output wire                         m_pix_eol,
    output wire                         m_pix_eof
);

  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam PIX_W = `ASG_PIX_W;
  localparam TAP_W = 4 + 3 + 4 + 3;
  localparam QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam QUEUE_PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam integer QUEUE_LAST = QUEUE_DEPTH - 1;
  localparam OUT_DEPTH = 8;
  localparam OUT_CNT_W = 4;
  localparam OUT_W = PIX_W + 3;
  localparam STAGES = 4;
  localparam HALF_W = 16;
  localparam WEIGHT_W = 5;
  localparam SUM_W = PIX_W + 5;
  localparam [WEIGHT_W+SUM_W-1:0] ROUND = 128;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 16;

  // LOOKUP QUEUE
  reg [ENTRY_W-1:0] queue_mem_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr_reg;
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr_reg;
  reg [QUEUE_CNT_W-1:0] queue_count_reg;
  wire [ENTRY_W-1:0] head;
  wire queue_empty;
  wire queue_full;
  wire queue_push;
  wire [3:0] head_fx;
  wire [3:0] head_fy;
  wire head_poison;
  wire head_eol;
  wire head_eof;
  wire [4*TAP_W-1:0] head_taps;
  reg [3:0] head_used;
  reg [7:0] head_bank;  // bank of each tap
  reg [11:0] head_lane;
  reg [3:0] quad_enable;
  reg [4*BANK_ADDR_W-1:0] quad_addr;
  reg [15:0] head_lines;
  reg [3:0] tap_line;
  reg [2:0] tap_row;
  reg [3:0] tap_word;
  reg [1:0] tap_bank;
  wire issue;

  // READ PIPELINE
  reg [STAGES-1:0] stage_valid_reg;
  reg [7:0] bank_reg;
  reg [11:0] lane_reg;
  reg [3:0] used_reg;
  reg [4*4-1:0] bank_hot_reg;  // bank of each used tap, one-hot
  reg [4*8-1:0] lane_hot_reg;  // byte lane of each tap, one-hot
  reg [3:0] fx_reg[0:3];
  reg [3:0] fy_reg[0:3];
  reg [2:0] flags_reg[0:3];  // poison, eol, eof
  reg [3:0] bad;
  reg [4*PIX_W-1:0] tap_value;
  reg [DATA_W+HALF_W-1:0] tap_data;  // word padded for the last byte lane
  // A 12-bit pixel takes 12 bits of its halfword.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HALF_W-1:0] tap_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4*PIX_W-1:0] value_reg;
  reg [SUM_W-1:0] row_sum_reg[0:1];
  wire [SUM_W-1:0] row_sum[0:1];
  wire [WEIGHT_W-1:0] low_weight;
  wire [WEIGHT_W-1:0] high_weight;
  // The sum is rounded and shifted, so its low byte and top bits are spare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHT_W+SUM_W-1:0] pix_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PIX_W-1:0] pix_value;
  wire [OUT_CNT_W-1:0] in_flight;

  // OUTPUT QUEUE
  wire [OUT_W-1:0] out_head;
  wire out_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_CNT_W-1:0] out_count;
  wire out_room;

  // LOOKUP QUEUE
  // The free entry at the write pointer takes the data in every cycle, and the
  // push only moves the pointer and the count. This keeps the tag compare,
  // which decides the push, off the enables of the entries.
  assign queue_push  = s_look_valid & ~queue_full;
  assign queue_empty = (queue_count_reg == {QUEUE_CNT_W{1'b0}});
  assign queue_full  = (queue_count_reg == QUEUE_DEPTH[QUEUE_CNT_W-1:0]);
  assign head        = queue_mem_reg[queue_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      queue_wr_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_rd_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg  <= {QUEUE_CNT_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_ptr_reg <= (queue_wr_ptr_reg == QUEUE_LAST[QUEUE_PTR_W-1:0]) ? {QUEUE_PTR_W{1'b0}}
                                                                              : queue_wr_ptr_reg + 1'b1;
      end
      if (issue) begin
        queue_rd_ptr_reg <= (queue_rd_ptr_reg == QUEUE_LAST[QUEUE_PTR_W-1:0]) ? {QUEUE_PTR_W{1'b0}}
                                                                              : queue_rd_ptr_reg + 1'b1;
      end
      if (queue_push && !issue) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (issue && !queue_push) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!queue_full) begin
      queue_mem_reg[queue_wr_ptr_reg] <= s_look_data;
    end
  end

  assign s_look_ready = ~queue_full;
  assign {head_fx, head_fy, head_poison, head_eol, head_eof, head_taps} = head;

  // QUAD OF THE HEAD
  // Taps that share a bank share the word, so every bank is read at most once.
  always @(*) begin : head_quad
    integer t;
    head_used   = {head_fx != 4'd0 && head_fy != 4'd0, head_fy != 4'd0, head_fx != 4'd0, 1'b1};
    head_bank   = 8'd0;
    head_lane   = 12'd0;
    quad_enable = 4'd0;
    quad_addr   = {(4 * BANK_ADDR_W) {1'b0}};
    head_lines  = 16'd0;
    for (t = 0; t < 4; t = t + 1) begin
      {tap_line, tap_row, tap_word, head_lane[t*3+:3]} = head_taps[t*TAP_W+:TAP_W];
      tap_bank = {tap_row[0], tap_word[0]};
      head_bank[t*2+:2] = tap_bank;
      if (head_used[t]) begin
        quad_enable[tap_bank]                        = 1'b1;
        quad_addr[tap_bank*BANK_ADDR_W+:BANK_ADDR_W] = {tap_line, tap_row[2:1], tap_word[3:1]};
        head_lines[tap_line]                         = 1'b1;
      end
    end
  end

  // A read goes only when its result has a place in the output queue, so no
  // read is ever repeated.
  assign in_flight = {{(OUT_CNT_W - 1) {1'b0}}, stage_valid_reg[0]}
                     + {{(OUT_CNT_W - 1) {1'b0}}, stage_valid_reg[1]}
                     + {{(OUT_CNT_W - 1) {1'b0}}, stage_valid_reg[2]}
                     + {{(OUT_CNT_W - 1) {1'b0}}, stage_valid_reg[3]};
  assign out_room = (out_count + in_flight < OUT_DEPTH);
  assign m_quad_valid = ~queue_empty & ((head_lines & line_pending) == 16'd0) & out_room;
  assign m_quad_enable = quad_enable;
  assign m_quad_addr = quad_addr;
  assign issue = m_quad_valid & m_quad_ready;
  assign release_valid = issue;
  assign release_lines = head_lines;

  // READ PIPELINE
  // Stages 0 and 1 wait for the banks, stage 2 holds the tap values and stage
  // 3 the two row sums.
  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue};
    end
  end

  always @(posedge clk) begin : read_stages
    integer t;
    bank_reg     <= head_bank;
    lane_reg     <= head_lane;
    used_reg     <= head_used;
    fx_reg[0]    <= head_fx;
    fy_reg[0]    <= head_fy;
    flags_reg[0] <= {head_poison, head_eol, head_eof};
    for (t = 0; t < 4; t = t + 1) begin
      bank_hot_reg[t*4+:4] <= {3'b000, used_reg[t]} << bank_reg[t*2+:2];
      lane_hot_reg[t*8+:8] <= 8'b0000_0001 << lane_reg[t*3+:3];
    end
    for (t = 1; t < STAGES; t = t + 1) begin
      fx_reg[t]    <= fx_reg[t-1];
      fy_reg[t]    <= fy_reg[t-1];
      flags_reg[t] <= flags_reg[t-1];
    end
    flags_reg[2][2] <= flags_reg[1][2] | (|bad);
  end

  // TAP VALUES
  // A tap of zero weight was not read and a tap from an uncorrectable word
  // counts as 0, so both are forced to 0 before the sum. The selects are
  // one-hot, so the bank and lane muxes are AND-OR trees behind the decoder.
  always @(*) begin : tap_values
    integer t;
    integer b;
    tap_value = {(4 * PIX_W) {1'b0}};
    bad       = 4'd0;
    tap_data  = {(DATA_W + HALF_W) {1'b0}};
    tap_half  = {HALF_W{1'b0}};
    for (t = 0; t < 4; t = t + 1) begin
      tap_data = {(DATA_W + HALF_W) {1'b0}};
      for (b = 0; b < 4; b = b + 1) begin
        tap_data = tap_data | ({{HALF_W{1'b0}}, s_bank_data[b*DATA_W+:DATA_W]}
                               & {(DATA_W + HALF_W) {bank_hot_reg[t*4+b]}});
      end
      tap_half = {HALF_W{1'b0}};
      for (b = 0; b < 8; b = b + 1) begin
        tap_half = tap_half | (tap_data[b*8+:HALF_W] & {HALF_W{lane_hot_reg[t*8+b]}});
      end
      bad[t] = |(bank_hot_reg[t*4+:4] & s_bank_uncorr);
      if (!bad[t]) begin
        tap_value[t*PIX_W+:PIX_W] = par_pix12 ? tap_half[PIX_W-1:0] : {4'd0, tap_half[7:0]};
      end
    end
  end

  always @(posedge clk) begin
    value_reg <= tap_value;
  end

  // BILINEAR SUM
  // Horizontal pairs first, then the vertical pair with rounding.
  assign row_sum[0] = weight_sum(fx_reg[2], value_reg[0*PIX_W+:PIX_W], value_reg[1*PIX_W+:PIX_W]);
  assign row_sum[1] = weight_sum(fx_reg[2], value_reg[2*PIX_W+:PIX_W], value_reg[3*PIX_W+:PIX_W]);

  function [SUM_W-1:0] weight_sum;
    input [3:0] frac;
    input [PIX_W-1:0] low;
    input [PIX_W-1:0] high;
    reg [WEIGHT_W-1:0] frac_low;
    begin
      frac_low   = WEIGHT_ONE - {1'b0, frac};
      weight_sum = frac_low * low + {1'b0, frac} * high;
    end
  endfunction

  always @(posedge clk) begin
    row_sum_reg[0] <= row_sum[0];
    row_sum_reg[1] <= row_sum[1];
  end

  assign low_weight = WEIGHT_ONE - {1'b0, fy_reg[3]};
  assign high_weight = {1'b0, fy_reg[3]};
  assign pix_sum = {{SUM_W{1'b0}}, low_weight} * {{WEIGHT_W{1'b0}}, row_sum_reg[0]}
                   + {{SUM_W{1'b0}}, high_weight} * {{WEIGHT_W{1'b0}}, row_sum_reg[1]} + ROUND;
  assign pix_value = pix_sum[PIX_W+7:8];

  // OUTPUT QUEUE
  asg_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear | job_start),
      .push     (stage_valid_reg[3]),
      .push_data({pix_value, flags_reg[3]}),
      .pop      (m_pix_valid & m_pix_ready),
      .head_data(out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign m_pix_valid = ~out_empty;
  assign {m_pix_data, m_pix_poison, m_pix_eol, m_pix_eof} = out_head;

endmodule
