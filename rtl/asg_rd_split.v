// Splits one client read request into AXI bursts of 8-byte beats.
`include "asg_defs.vh"

module asg_rd_split #(
    parameter MAX_WORDS = 64  // client credit, at least 16 words
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // client request
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [     `ASG_ADDR_W-1:0] s_req_addr,
    input  wire [`ASG_REQ_BYTES_W-1:0] s_req_bytes,

    // next burst, taken by the arbiter
    output wire                   m_burst_valid,
    input  wire                   m_burst_ready,
    output wire [`ASG_ADDR_W-4:0] m_burst_beat,
    output wire [            3:0] m_burst_len,
    output wire [            4:0] m_burst_words,
    output wire                   m_burst_first,
    output wire                   m_burst_last,
    output wire [            2:0] m_burst_offset,
    output wire                   m_burst_extra,

    // no request and no candidate held after this edge
    output wire empty_next
);

  localparam BEAT_W = `ASG_ADDR_W - 3;  // beat address, byte address / 8
  localparam LEN_W = 4;  // beats minus one
  localparam WORDS_W = 5;  // response words of one burst, 0 to 17
  localparam OFFSET_W = 3;  // byte offset inside a beat
  localparam SPAN_W = 10;  // beat counts up to 513
  localparam PAGE_BEATS = 512;  // beats in 4 KiB
  localparam PAGE_W = 9;  // beat index inside a page
  localparam FRAME_W = BEAT_W - PAGE_W;  // page number

  // REQUEST STATE
  reg                 awake_reg;  // low in reset and in the first cycle after it
  reg                 active_reg;
  reg  [  BEAT_W-1:0] next_beat_reg;
  reg  [  SPAN_W-1:0] left_reg;  // beats of the request not yet in a burst
  reg  [  SPAN_W-1:0] page_reg;  // beats to the end of the 4 KiB page
  reg  [OFFSET_W-1:0] offset_reg;
  reg                 extra_reg;
  reg                 first_reg;

  // CANDIDATE BURST
  reg                 cand_valid_reg;
  reg  [  BEAT_W-1:0] cand_beat_reg;
  reg  [   LEN_W-1:0] cand_len_reg;
  reg  [ WORDS_W-1:0] cand_words_reg;
  reg                 cand_first_reg;
  reg                 cand_last_reg;
  reg  [OFFSET_W-1:0] cand_offset_reg;
  reg                 cand_extra_reg;

  wire                accept;
  wire                load;
  wire [        12:0] tail;  // offset of the last requested byte from the first beat
  wire                skip_first;

  // The ready comes from registers only, so the rst_n port reaches no flop of
  // a client through logic. Clients leave reset one edge after this unit.
  assign s_req_ready = awake_reg && !active_reg;
  assign accept      = s_req_valid && s_req_ready;
  assign load        = active_reg && (!cand_valid_reg || m_burst_ready);

  // When the last requested byte sits at or above the start offset in its
  // beat, the last beat of an unaligned request completes two words.
  assign tail        = {10'd0, s_req_addr[2:0]} + s_req_bytes - 1'b1;
  assign skip_first  = first_reg && (offset_reg != 3'd0);

  // BURST SIZE
  // The size is one of four cases decided by compares on the registers, and
  // every next count and address is formed for each case from the registers.
  // The chosen size then only steers multiplexers, which keeps the adders off
  // the path from the counts back to the counts.
  wire size_page = (page_reg < 10'd16) && (page_reg < left_reg);  // to the end of the page
  wire left_short = (left_reg <= 10'd16);
  wire trim;  // a last burst of 16 beats cut to 15
  wire size_left;  // to the end of the request, the last burst

  // A last burst of 16 beats can need 17 words. A client with less credit
  // gets 15 beats here and the tail in a burst of its own.
  assign trim = (MAX_WORDS < 17) && !size_page && (left_reg == 10'd16) && extra_reg && !skip_first;
  assign size_left = !size_page && left_short && !trim;

  reg  [        4:0] beats;
  reg  [WORDS_W-1:0] words;
  wire               last = size_left;

  always @(*) begin
    if (size_page) begin
      beats = page_reg[4:0];
    end else if (trim) begin
      beats = 5'd15;
    end else if (size_left) begin
      beats = left_reg[4:0];
    end else begin
      beats = 5'd16;
    end
    words = beats - {4'd0, skip_first} + {4'd0, last && extra_reg};
  end

  // NEXT COUNTS AND ADDRESS, ONE OF EACH CASE
  wire [ PAGE_W-1:0] in_page = next_beat_reg[PAGE_W-1:0];
  wire [FRAME_W-1:0] frame = next_beat_reg[BEAT_W-1:PAGE_W];
  wire [FRAME_W-1:0] frame_up = frame + 1'b1;

  wire [   PAGE_W:0] in_page_page = {1'b0, in_page} + {5'd0, page_reg[4:0]};
  wire [   PAGE_W:0] in_page_trim = {1'b0, in_page} + 10'd15;
  wire [   PAGE_W:0] in_page_left = {1'b0, in_page} + {5'd0, left_reg[4:0]};
  wire [   PAGE_W:0] in_page_full = {1'b0, in_page} + 10'd16;

  wire [ SPAN_W-1:0] left_page = left_reg - page_reg;
  wire [ SPAN_W-1:0] left_trim = left_reg - 10'd15;
  wire [ SPAN_W-1:0] left_full = left_reg - 10'd16;
  wire [ SPAN_W-1:0] page_trim = page_reg - 10'd15;
  wire [ SPAN_W-1:0] page_left = page_reg - left_reg;
  wire [ SPAN_W-1:0] page_full = page_reg - 10'd16;

  reg  [   PAGE_W:0] in_page_next;
  reg  [ SPAN_W-1:0] left_next;
  reg  [ SPAN_W-1:0] page_next;

  // A burst that reaches the end of the page starts the next one at 512 beats.
  always @(*) begin
    if (size_page) begin
      in_page_next = in_page_page;
      left_next    = left_page;
      page_next    = PAGE_BEATS[SPAN_W-1:0];
    end else if (trim) begin
      in_page_next = in_page_trim;
      left_next    = left_trim;
      page_next    = page_trim;
    end else if (size_left) begin
      in_page_next = in_page_left;
      left_next    = {SPAN_W{1'b0}};
      page_next    = (page_reg == left_reg) ? PAGE_BEATS[SPAN_W-1:0] : page_left;
    end else begin
      in_page_next = in_page_full;
      left_next    = left_full;
      page_next    = (page_reg == 10'd16) ? PAGE_BEATS[SPAN_W-1:0] : page_full;
    end
  end

  wire [BEAT_W-1:0] next_beat_next = {
    in_page_next[PAGE_W] ? frame_up : frame, in_page_next[PAGE_W-1:0]
  };

  // REQUEST REGISTERS
  always @(posedge clk) begin
    awake_reg <= rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      active_reg    <= 1'b0;
      first_reg     <= 1'b0;
      next_beat_reg <= {BEAT_W{1'b0}};
      left_reg      <= {SPAN_W{1'b0}};
      page_reg      <= {SPAN_W{1'b0}};
      offset_reg    <= {OFFSET_W{1'b0}};
      extra_reg     <= 1'b0;
    end else if (accept) begin
      active_reg    <= 1'b1;
      first_reg     <= 1'b1;
      next_beat_reg <= s_req_addr[`ASG_ADDR_W-1:3];
      left_reg      <= tail[12:3] + 1'b1;
      page_reg      <= PAGE_BEATS[SPAN_W-1:0] - {1'b0, s_req_addr[11:3]};
      offset_reg    <= s_req_addr[2:0];
      extra_reg     <= (s_req_addr[2:0] != 3'd0) && (tail[2:0] >= s_req_addr[2:0]);
    end else if (load) begin
      first_reg     <= 1'b0;
      next_beat_reg <= next_beat_next;
      left_reg      <= left_next;
      page_reg      <= page_next;
      if (last) begin
        active_reg <= 1'b0;
      end
    end
  end

  // CANDIDATE REGISTERS
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cand_valid_reg <= 1'b0;
    end else if (load) begin
      cand_valid_reg <= 1'b1;
    end else if (m_burst_ready) begin
      cand_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cand_beat_reg   <= next_beat_reg;
      cand_len_reg    <= beats[LEN_W-1:0] - 1'b1;
      cand_words_reg  <= words;
      cand_first_reg  <= first_reg;
      cand_last_reg   <= last;
      cand_offset_reg <= offset_reg;
      cand_extra_reg  <= extra_reg && last;
    end
  end

  // EMPTY FLAG
  assign empty_next = !(accept || (active_reg && !(load && last)))
                      && !(load || (cand_valid_reg && !m_burst_ready));

  assign m_burst_valid = cand_valid_reg;
  assign m_burst_beat = cand_beat_reg;
  assign m_burst_len = cand_len_reg;
  assign m_burst_words = cand_words_reg;
  assign m_burst_first = cand_first_reg;
  assign m_burst_last = cand_last_reg;
  assign m_burst_offset = cand_offset_reg;
  assign m_burst_extra = cand_extra_reg;

endmodule
