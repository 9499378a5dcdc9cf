// Raster row streamer: row requests, ring accounting, word reads and pixel output.
`include "asg_defs.vh"

module asg_rcache_stream #(
    parameter MAX_WIDTH  = 1024,
    parameter DATA_WORDS = 2048
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          job_start,
    input  wire                          job_clear,
    input  wire                          enable,
    input  wire [       `ASG_ADDR_W-1:0] par_addr,
    input  wire [     `ASG_STRIDE_W-1:0] par_stride,
    input  wire [      `ASG_WIDTH_W-1:0] par_width,
    input  wire [     `ASG_HEIGHT_W-1:0] par_height,
    input  wire                          par_pix12,
    // row requests
    output wire                          m_req_valid,
    input  wire                          m_req_ready,
    output wire [       `ASG_ADDR_W-1:0] m_req_addr,
    output wire [  `ASG_REQ_BYTES_W-1:0] m_req_bytes,
    // data RAM
    output wire [$clog2(DATA_WORDS)-1:0] fill_addr,
    input  wire                          fill_write,
    output wire                          m_rd_valid,
    input  wire                          m_rd_ready,
    output wire [$clog2(DATA_WORDS)-1:0] m_rd_addr,
    input  wire                          s_word_valid,
    output wire                          s_word_ready,
    input  wire [   `ASG_AXI_DATA_W-1:0] s_word_data,
    input  wire                          s_word_poison,
    // pixels
    output wire                          m_pix_valid,
    input  wire                          m_pix_ready,
    output wire [        `ASG_PIX_W-1:0] m_pix_data,
    output wire                          m_pix_poison,
    output wire                          m_pix_eol,
    output wire                          m_pix_eof
);

  localparam ADDR_W = $clog2(DATA_WORDS);
  localparam FREE_W = ADDR_W + 1;
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam BYTES_W = `ASG_REQ_BYTES_W;
  localparam BYTE_W = 8;
  localparam HALF_W = 16;

  // JOB STATE
  reg                                  run_reg;
  reg                                  done_reg;

  // ROW REQUESTS
  reg                                  req_valid_reg;
  reg  [              `ASG_ADDR_W-1:0] req_addr_reg;
  reg  [              `ASG_ADDR_W-1:0] next_addr_reg;  // the row after req_addr_reg
  reg  [            `ASG_STRIDE_W-1:0] stride_reg;
  wire [            `ASG_STRIDE_W-1:0] next_low;
  wire                                 next_carry;
  wire [`ASG_ADDR_W-`ASG_STRIDE_W-1:0] req_high_next;
  reg  [            `ASG_HEIGHT_W-1:0] req_rows_reg;
  reg  [                   FREE_W-1:0] free_reg;  // ring words neither reserved nor read
  reg  [                   FREE_W-1:0] free_next;
  wire [                      X_W-1:0] width_x;
  wire [                  BYTES_W-1:0] row_bytes;
  wire [                   FREE_W-1:0] row_words;  // ring words of one row
  reg  [                  BYTES_W-1:0] row_bytes_reg;
  reg  [                   FREE_W-1:0] row_words_reg;
  wire                                 req_issue;
  wire                                 req_done;

  // RING POINTERS
  reg  [                   ADDR_W-1:0] fill_ptr_reg;
  reg  [                   ADDR_W-1:0] rd_ptr_reg;
  reg  [                   FREE_W-1:0] avail_reg;  // words landed and not yet read
  reg  [                   FREE_W-1:0] avail_next;
  wire                                 rd_go;

  // PIXEL OUTPUT
  reg  [                      X_W-1:0] x_reg;
  reg  [            `ASG_HEIGHT_W-1:0] y_reg;
  reg                                  pix_valid_reg;
  reg  [               `ASG_PIX_W-1:0] pix_data_reg;
  reg                                  pix_poison_reg;
  reg                                  pix_eol_reg;
  reg                                  pix_eof_reg;
  reg  [               `ASG_PIX_W-1:0] pix_lane;
  wire                                 pix_load;
  wire                                 last_x;
  wire                                 last_y;
  wire                                 last_in_word;

  // ROW GEOMETRY
  // The width is at most MAX_WIDTH, so its upper bits are not used. The row
  // length is kept from job_start, after which the parameters hold.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                 width_high_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign width_high_unused = ^par_width[`ASG_WIDTH_W-1:X_W];
  assign width_x = par_width[X_W-1:0];
  assign row_bytes = par_pix12 ? {{(BYTES_W - X_W - 1) {1'b0}}, width_x, 1'b0}
                               : {{(BYTES_W - X_W) {1'b0}}, width_x};
  assign row_words = {{(FREE_W - BYTES_W + 3) {1'b0}}, row_bytes[BYTES_W-1:3]}
                     + {{(FREE_W - 1) {1'b0}}, (row_bytes[2:0] != 3'd0)};

  // REQUEST ISSUE
  // A row is requested only once its whole length is reserved in the ring.
  assign req_done = (req_rows_reg == par_height);
  assign req_issue = run_reg & ~req_valid_reg & ~req_done & (free_reg >= row_words_reg);
  assign rd_go = m_rd_valid & m_rd_ready;

  always @(*) begin
    free_next = free_reg;
    if (req_issue) begin
      free_next = free_next - row_words_reg;
    end
    if (rd_go) begin
      free_next = free_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg       <= 1'b0;
      req_valid_reg <= 1'b0;
      req_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      req_rows_reg  <= {`ASG_HEIGHT_W{1'b0}};
      free_reg      <= DATA_WORDS[FREE_W-1:0];
      stride_reg    <= {`ASG_STRIDE_W{1'b0}};
      row_bytes_reg <= {BYTES_W{1'b0}};
      row_words_reg <= {FREE_W{1'b0}};
    end else if (job_start) begin
      run_reg       <= enable;
      req_valid_reg <= 1'b0;
      req_addr_reg  <= par_addr;
      req_rows_reg  <= {`ASG_HEIGHT_W{1'b0}};
      free_reg      <= DATA_WORDS[FREE_W-1:0];
      stride_reg    <= par_stride;
      row_bytes_reg <= row_bytes;
      row_words_reg <= row_words;
    end else begin
      free_reg <= free_next;
      if (req_issue) begin
        req_valid_reg <= 1'b1;
        req_rows_reg  <= req_rows_reg + 1'b1;
      end else if (m_req_valid && m_req_ready) begin
        req_valid_reg <= 1'b0;
        req_addr_reg  <= next_addr_reg;
      end
    end
  end

  // The next row address is formed a cycle ahead, with its upper bits picked
  // by the carry of the lower ones. A request is accepted at the earliest two
  // cycles after req_addr_reg last changed, so it is always up to date, and
  // the ready input only selects it.
  assign {next_carry, next_low} = {1'b0, req_addr_reg[`ASG_STRIDE_W-1:0]} + {1'b0, stride_reg};
  assign req_high_next = req_addr_reg[`ASG_ADDR_W-1:`ASG_STRIDE_W] + 1'b1;

  always @(posedge clk) begin
    next_addr_reg <= {
      next_carry ? req_high_next : req_addr_reg[`ASG_ADDR_W-1:`ASG_STRIDE_W], next_low
    };
  end

  assign m_req_valid = req_valid_reg;
  assign m_req_addr  = req_addr_reg;
  assign m_req_bytes = row_bytes_reg;

  // RING POINTERS
  // Rows sit back to back in the ring, so landing and reading both walk it
  // one word at a time in request order.
  always @(*) begin
    avail_next = avail_reg;
    if (fill_write && !rd_go) begin
      avail_next = avail_reg + 1'b1;
    end else if (!fill_write && rd_go) begin
      avail_next = avail_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      fill_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg   <= {ADDR_W{1'b0}};
      avail_reg    <= {FREE_W{1'b0}};
    end else begin
      if (fill_write) begin
        fill_ptr_reg <= fill_ptr_reg + 1'b1;
      end
      if (rd_go) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      avail_reg <= avail_next;
    end
  end

  assign fill_addr = fill_ptr_reg;
  assign m_rd_valid = run_reg & (avail_reg != {FREE_W{1'b0}});
  assign m_rd_addr = rd_ptr_reg;

  // PIXEL EXTRACTION
  assign last_x = (x_reg == width_x - 1'b1);
  assign last_y = (y_reg == par_height - 1'b1);
  assign last_in_word = last_x | (par_pix12 ? (x_reg[1:0] == 2'd3) : (x_reg[2:0] == 3'd7));
  assign pix_load = run_reg & ~done_reg & s_word_valid & (~pix_valid_reg | m_pix_ready);
  assign s_word_ready = pix_load & last_in_word;

  always @(*) begin
    if (par_pix12) begin
      pix_lane = s_word_data[x_reg[1:0]*HALF_W+:`ASG_PIX_W];
    end else begin
      pix_lane = {{(`ASG_PIX_W - BYTE_W) {1'b0}}, s_word_data[x_reg[2:0]*BYTE_W+:BYTE_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      done_reg      <= 1'b0;
      x_reg         <= {X_W{1'b0}};
      y_reg         <= {`ASG_HEIGHT_W{1'b0}};
      pix_valid_reg <= 1'b0;
    end else begin
      if (pix_load) begin
        pix_valid_reg <= 1'b1;
        if (last_x) begin
          x_reg <= {X_W{1'b0}};
          y_reg <= y_reg + 1'b1;
          if (last_y) begin
            done_reg <= 1'b1;
          end
        end else begin
          x_reg <= x_reg + 1'b1;
        end
      end else if (m_pix_ready) begin
        pix_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pix_load) begin
      pix_data_reg   <= pix_lane;
      pix_poison_reg <= s_word_poison;
      pix_eol_reg    <= last_x;
      pix_eof_reg    <= last_x & last_y;
    end
  end

  assign m_pix_valid  = pix_valid_reg;
  assign m_pix_data   = pix_data_reg;
  assign m_pix_poison = pix_poison_reg;
  assign m_pix_eol    = pix_eol_reg;
  assign m_pix_eof    = pix_eof_reg;

endmodule
