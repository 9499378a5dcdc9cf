// Cache fill stage: strip row requests in allocation order and landing places of the response words.
`include "asg_defs.vh"

module asg_rcache_fill #(
    parameter BANK_ADDR_W = 9,
    parameter COL_W = 5,
    parameter BAND_W = 9
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    input  wire [     `ASG_ADDR_W-1:0] par_addr,
    input  wire [   `ASG_STRIDE_W-1:0] par_stride,
    input  wire [    `ASG_WIDTH_W-1:0] par_src_width,
    input  wire [   `ASG_HEIGHT_W-1:0] par_height,
    input  wire                        par_pix12,
    // allocations from the lookup stage
    input  wire                        s_alloc_valid,
    input  wire [                 3:0] s_alloc_line,
    input  wire [    COL_W+BAND_W-1:0] s_alloc_key,
    output wire                        fill_full,
    // row requests
    output wire                        m_req_valid,
    input  wire                        m_req_ready,
    output wire [     `ASG_ADDR_W-1:0] m_req_addr,
    output wire [`ASG_REQ_BYTES_W-1:0] m_req_bytes,
    // landing place of the next response word
    output wire [                 1:0] fill_bank,
    output wire [     BANK_ADDR_W-1:0] fill_addr,
    input  wire                        fill_write,
    output wire                        fill_done,
    output wire [                 3:0] fill_done_line
);

  localparam KEY_W = COL_W + BAND_W;
  localparam FILLS = 4;
  localparam PTR_W = 3;  // one bit over the index, so full and empty differ
  localparam WIDE_W = 18;
  localparam HALF_STRIDE_W = `ASG_STRIDE_W / 2;
  localparam BAND_PRODUCT_W = BAND_W + HALF_STRIDE_W;
  localparam STAGGER_W = 3 + `ASG_STRIDE_W;
  localparam BAND_ROWS_LOG = 3;
  localparam OFFSET_W = `ASG_STRIDE_W + BAND_ROWS_LOG;  // up to 8 STRIDE
  localparam STRIP_BYTES = 128;
  localparam STRIP_BYTES_LOG = 7;
  localparam STRIP_LOW_W = COL_W + STRIP_BYTES_LOG;  // address bits that 128 c reaches

  // FILL QUEUE
  reg  [      3:0] line_reg      [0:FILLS-1];
  reg  [KEY_W-1:0] key_reg       [0:FILLS-1];
  reg  [      2:0] last_row_reg  [0:FILLS-1];  // strip rows requested, minus one
  reg  [      2:0] first_row_reg [0:FILLS-1];  // strip row of the first row requested
  reg  [      3:0] last_word_reg [0:FILLS-1];  // words of a strip row, minus one
  reg  [PTR_W-1:0] alloc_ptr_reg;
  reg  [PTR_W-1:0] req_ptr_reg;
  reg  [PTR_W-1:0] land_ptr_reg;
  wire [PTR_W-1:0] outstanding;
  wire             req_waiting;

  // REQUEST SEQUENCE
  localparam [1:0] REQ_IDLE = 2'd0;
  localparam [1:0] REQ_MULTIPLY = 2'd1;
  localparam [1:0] REQ_ADDRESS = 2'd2;
  localparam [1:0] REQ_ROWS = 2'd3;

  reg  [                        1:0] req_state_reg;
  reg  [                        1:0] req_state_next;
  reg  [            `ASG_ADDR_W-1:0] addr_reg;
  reg  [          `ASG_STRIDE_W-1:0] stride_reg;
  reg  [            `ASG_ADDR_W-1:0] strip_addr_reg;  // ADDR + 128 c
  reg  [`ASG_ADDR_W-STRIP_LOW_W-1:0] addr_high_next_reg;
  reg  [         BAND_PRODUCT_W-1:0] band_low_reg;  // b STRIDE[7:0]
  reg  [         BAND_PRODUCT_W-1:0] band_high_reg;  // b STRIDE[15:8]
  reg  [              STAGGER_W-1:0] stagger_stride_reg;  // o STRIDE
  reg                                band_zero_reg;
  reg  [            `ASG_ADDR_W-1:0] low_sum_reg;
  reg  [            `ASG_ADDR_W-1:0] high_sum_reg;
  reg  [            `ASG_ADDR_W-1:0] first_addr_reg;
  reg                                first_pending_reg;  // the first row is not yet accepted
  reg  [               OFFSET_W-1:0] offset_reg;  // k STRIDE of the row on the port
  reg  [               OFFSET_W-1:0] offset_next_reg;  // (k + 1) STRIDE
  reg  [               OFFSET_W-1:0] row_low_reg;  // from offset_reg of the cycle before
  reg  [               OFFSET_W-1:0] row_low_next_reg;  // from offset_next_reg of the cycle before
  reg                                row_carry_reg;
  reg                                row_carry_next_reg;
  reg  [   `ASG_ADDR_W-OFFSET_W-1:0] first_high_next_reg;
  reg                                stepped_reg;  // a row was accepted in the cycle before
  reg  [                        2:0] rows_left_reg;
  reg  [       `ASG_REQ_BYTES_W-1:0] bytes_reg;
  wire                               req_accept;
  wire [            STRIP_LOW_W-1:0] strip_low;
  wire                               strip_carry;
  wire [               OFFSET_W-1:0] row_low;
  wire                               row_carry;
  wire [               OFFSET_W-1:0] row_low_next;
  wire                               row_carry_next;
  wire [               OFFSET_W-1:0] step_low;
  wire                               step_carry;
  wire [            `ASG_ADDR_W-1:0] row_addr;
  wire                               fill_requested;
  wire [                  KEY_W-1:0] setup_key;
  wire [                  COL_W-1:0] setup_col;
  wire [                 BAND_W-1:0] setup_band;
  wire [                 WIDE_W-1:0] col_wide;
  wire [                 WIDE_W-1:0] band_top;  // 8 b, the first row of the band before the stagger
  wire [                 WIDE_W-1:0] stagger;
  wire [                 WIDE_W-1:0] first_y;
  wire [                 WIDE_W-1:0] last_y;
  wire [                 WIDE_W-1:0] height_last;
  wire [                 WIDE_W-1:0] row_bytes;
  wire [                 WIDE_W-1:0] strip_start;
  wire [                 WIDE_W-1:0] strip_bytes;
  // Both counts fit their fields, so the upper bits are spare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 WIDE_W-1:0] row_count_less;
  wire [                 WIDE_W-1:0] word_count_less;
  /* verilator lint_on UNUSEDSIGNAL */

  // LANDING
  reg  [                        2:0] land_row_reg;
  reg  [                        3:0] land_word_reg;
  wire [                  PTR_W-2:0] land_index;
  wire [                        2:0] land_strip_row;
  wire                               land_row_end;
  wire                               land_fill_end;

  // FILL QUEUE
  assign outstanding = alloc_ptr_reg - land_ptr_reg;
  assign fill_full   = (outstanding == FILLS[PTR_W-1:0]);
  assign req_waiting = (req_ptr_reg != alloc_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      alloc_ptr_reg <= {PTR_W{1'b0}};
    end else if (s_alloc_valid) begin
      alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_alloc_valid) begin
      line_reg[alloc_ptr_reg[PTR_W-2:0]] <= s_alloc_line;
      key_reg[alloc_ptr_reg[PTR_W-2:0]]  <= s_alloc_key;
    end
  end

  // STRIP GEOMETRY
  // Band b of column c starts at row 8 b - (c mod 8), so the first band of a
  // staggered column starts above the image and begins at a later strip row.
  assign setup_key = key_reg[req_ptr_reg[PTR_W-2:0]];
  assign setup_col = setup_key[KEY_W-1:BAND_W];
  assign setup_band = setup_key[BAND_W-1:0];
  assign col_wide = {{(WIDE_W - COL_W) {1'b0}}, setup_col};
  assign band_top = {{(WIDE_W - BAND_W - 3) {1'b0}}, setup_band, 3'b000};
  assign stagger = {{(WIDE_W - 3) {1'b0}}, col_wide[2:0]};
  assign first_y = (band_top < stagger) ? {WIDE_W{1'b0}} : band_top - stagger;
  assign height_last = {{(WIDE_W - `ASG_HEIGHT_W) {1'b0}}, par_height} - 1'b1;
  assign last_y = (band_top + 7 - stagger > height_last) ? height_last : band_top + 7 - stagger;
  assign row_count_less = last_y - first_y;
  assign row_bytes = par_pix12 ? {{(WIDE_W - `ASG_WIDTH_W - 1) {1'b0}}, par_src_width, 1'b0}
                               : {{(WIDE_W - `ASG_WIDTH_W) {1'b0}}, par_src_width};
  assign strip_start = col_wide << STRIP_BYTES_LOG;
  assign strip_bytes = (row_bytes - strip_start > STRIP_BYTES) ? STRIP_BYTES
                                                               : row_bytes - strip_start;
  assign word_count_less = (strip_bytes - 1'b1) >> 3;

  // REQUEST SEQUENCE
  // The first row address ADDR + y STRIDE + 128 c is formed with y = 8 b - o,
  // because b and o come straight from the key and can be multiplied at
  // setup. Then ADDR + 128 c + 8 b STRIDE[7:0] and 2048 b STRIDE[15:8] - o
  // STRIDE are added, and the two sums in the next cycle. A band that starts
  // above the image has b = 0 and y = 0, so its o STRIDE is dropped from the
  // second sum, which keeps the band compare off the multiplier. The
  // first row is requested from its own register. Row k after it is the
  // first row plus k STRIDE, where k STRIDE is counted up by its own adder.
  // The address and stride are kept from job_start, after which the
  // parameters hold.
  assign req_accept = m_req_valid & m_req_ready;

  // The upper bits of a later row only take the carry of the offset, so
  // they are picked from the first row and its increment by that carry. ADDR
  // + 128 c is formed the same way.
  assign {strip_carry, strip_low} = {1'b0, addr_reg[STRIP_LOW_W-1:0]}
                                    + {1'b0, setup_col, {STRIP_BYTES_LOG{1'b0}}};
  assign {row_carry, row_low} = {1'b0, first_addr_reg[OFFSET_W-1:0]} + {1'b0, offset_reg};
  assign {row_carry_next, row_low_next} = {1'b0, first_addr_reg[OFFSET_W-1:0]}
                                          + {1'b0, offset_next_reg};
  assign fill_requested = req_accept & (rows_left_reg == 3'd0);

  always @(*) begin
    req_state_next = req_state_reg;
    case (req_state_reg)
      REQ_IDLE: begin
        if (req_waiting) begin
          req_state_next = REQ_MULTIPLY;
        end
      end
      REQ_MULTIPLY: begin
        req_state_next = REQ_ADDRESS;
      end
      REQ_ADDRESS: begin
        req_state_next = REQ_ROWS;
      end
      default: begin
        if (fill_requested) begin
          req_state_next = REQ_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      req_state_reg <= REQ_IDLE;
      req_ptr_reg   <= {PTR_W{1'b0}};
    end else begin
      req_state_reg <= req_state_next;
      if (fill_requested) begin
        req_ptr_reg <= req_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg   <= {`ASG_ADDR_W{1'b0}};
      stride_reg <= {`ASG_STRIDE_W{1'b0}};
    end else if (job_start) begin
      addr_reg   <= par_addr;
      stride_reg <= par_stride;
    end
  end

  always @(posedge clk) begin
    if (req_state_reg == REQ_IDLE && req_waiting) begin
      bytes_reg                             <= strip_bytes[`ASG_REQ_BYTES_W-1:0];
      last_row_reg[req_ptr_reg[PTR_W-2:0]]  <= row_count_less[2:0];
      first_row_reg[req_ptr_reg[PTR_W-2:0]] <= (band_top < stagger) ? stagger[2:0] : 3'd0;
      last_word_reg[req_ptr_reg[PTR_W-2:0]] <= word_count_less[3:0];
    end
    if (req_state_reg == REQ_ADDRESS) begin
      offset_reg      <= {OFFSET_W{1'b0}};
      offset_next_reg <= {{(OFFSET_W - `ASG_STRIDE_W) {1'b0}}, stride_reg};
    end else if (req_accept) begin
      offset_reg      <= offset_next_reg;
      offset_next_reg <= offset_next_reg + {{(OFFSET_W - `ASG_STRIDE_W) {1'b0}}, stride_reg};
    end
    if (req_state_reg == REQ_ADDRESS) begin
      rows_left_reg <= last_row_reg[req_ptr_reg[PTR_W-2:0]];
    end else if (req_accept) begin
      rows_left_reg <= rows_left_reg - 1'b1;
    end
  end

  // FIRST ROW ADDRESS
  // These stages load in every cycle from the fill at req_ptr_reg, whose key
  // holds until its last row is accepted, so the first row address is ready
  // when REQ_ROWS begins. Loading them without an enable also keeps synthesis
  // from sharing one adder between them and the row step.
  always @(posedge clk) begin
    strip_addr_reg <= {
      strip_carry ? addr_high_next_reg : addr_reg[`ASG_ADDR_W-1:STRIP_LOW_W], strip_low
    };
    addr_high_next_reg <= addr_reg[`ASG_ADDR_W-1:STRIP_LOW_W] + 1'b1;
    band_low_reg <= setup_band * stride_reg[HALF_STRIDE_W-1:0];
    band_high_reg <= setup_band * stride_reg[`ASG_STRIDE_W-1:HALF_STRIDE_W];
    stagger_stride_reg <= stagger[2:0] * stride_reg;
    band_zero_reg <= (setup_band == {BAND_W{1'b0}});
    low_sum_reg <= strip_addr_reg
                   + ({{(`ASG_ADDR_W - BAND_PRODUCT_W) {1'b0}}, band_low_reg} << BAND_ROWS_LOG);
    high_sum_reg <= ({{(`ASG_ADDR_W - BAND_PRODUCT_W) {1'b0}}, band_high_reg}
                     << (BAND_ROWS_LOG + HALF_STRIDE_W))
                    - {{(`ASG_ADDR_W - STAGGER_W) {1'b0}},
                       band_zero_reg ? {STAGGER_W{1'b0}} : stagger_stride_reg};
    first_addr_reg <= low_sum_reg + high_sum_reg;
  end

  // ROW ADDRESS
  // Both sums are registered in every cycle, so the request port sees no
  // adder. The one of offset_reg lags an accept by a cycle, and then the one
  // of offset_next_reg, taken before the accept, holds the same row. The upper
  // bits are picked by the registered carry.
  always @(posedge clk) begin
    row_low_reg         <= row_low;
    row_carry_reg       <= row_carry;
    row_low_next_reg    <= row_low_next;
    row_carry_next_reg  <= row_carry_next;
    first_high_next_reg <= first_addr_reg[`ASG_ADDR_W-1:OFFSET_W] + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      stepped_reg <= 1'b0;
    end else begin
      stepped_reg <= req_accept;
    end
  end

  assign step_low = stepped_reg ? row_low_next_reg : row_low_reg;
  assign step_carry = stepped_reg ? row_carry_next_reg : row_carry_reg;
  assign row_addr = {
    step_carry ? first_high_next_reg : first_addr_reg[`ASG_ADDR_W-1:OFFSET_W], step_low
  };

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      first_pending_reg <= 1'b0;
    end else if (req_state_reg == REQ_ADDRESS) begin
      first_pending_reg <= 1'b1;
    end else if (req_accept) begin
      first_pending_reg <= 1'b0;
    end
  end

  assign m_req_valid = (req_state_reg == REQ_ROWS);
  assign m_req_addr = first_pending_reg ? first_addr_reg : row_addr;
  assign m_req_bytes = bytes_reg;

  // LANDING
  // Words come back in request order, so the fill at land_ptr_reg takes them
  // strip row by strip row.
  assign land_index = land_ptr_reg[PTR_W-2:0];
  assign land_strip_row = first_row_reg[land_index] + land_row_reg;
  assign land_row_end = (land_word_reg == last_word_reg[land_index]);
  assign land_fill_end = land_row_end & (land_row_reg == last_row_reg[land_index]);
  assign fill_bank = {land_strip_row[0], land_word_reg[0]};
  assign fill_addr = {line_reg[land_index], land_strip_row[2:1], land_word_reg[3:1]};
  assign fill_done = fill_write & land_fill_end;
  assign fill_done_line = line_reg[land_index];

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      land_ptr_reg  <= {PTR_W{1'b0}};
      land_row_reg  <= 3'd0;
      land_word_reg <= 4'd0;
    end else if (fill_write) begin
      if (land_fill_end) begin
        land_ptr_reg  <= land_ptr_reg + 1'b1;
        land_row_reg  <= 3'd0;
        land_word_reg <= 4'd0;
      end else if (land_row_end) begin
        land_row_reg  <= land_row_reg + 1'b1;
        land_word_reg <= 4'd0;
      end else begin
        land_word_reg <= land_word_reg + 1'b1;
      end
    end
  end

endmodule
