// Packs the pixels of one output plane into strobed 64-bit beats and row bursts.
`include "asg_defs.vh"

module asg_wr_pack #(
    parameter PIXEL_BYTES = 2  // 2 for disparity, 1 for confidence
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     job_start,
    input wire                     job_clear,
    input wire [  `ASG_ADDR_W-1:0] par_addr,
    input wire [`ASG_STRIDE_W-1:0] par_stride,

    // accepted pixel
    input wire                     s_pix_valid,
    input wire [8*PIXEL_BYTES-1:0] s_pix_data,
    input wire                     s_pix_eol,

    // complete beat
    output wire                       m_beat_valid,
    output wire [`ASG_AXI_DATA_W-1:0] m_beat_data,
    output wire [`ASG_AXI_STRB_W-1:0] m_beat_strb,

    // complete burst, after its last beat
    output wire                   m_burst_valid,
    output wire [`ASG_ADDR_W-4:0] m_burst_beat,
    output wire [            3:0] m_burst_len
);

  localparam ADDR_W = `ASG_ADDR_W;
  localparam BEAT_W = `ASG_ADDR_W - 3;
  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam STRB_W = `ASG_AXI_STRB_W;
  localparam PAGE_LAST = 9'd511;  // last beat of a 4 KiB page

  reg  [ADDR_W-1:0] row_reg;  // start address of the current row
  reg  [       2:0] lane_reg;  // byte lane of the next pixel
  reg  [DATA_W-1:0] data_reg;
  reg  [STRB_W-1:0] strb_reg;
  reg  [BEAT_W-1:0] beat_reg;  // address of the beat being filled
  reg  [BEAT_W-1:0] first_reg;  // first beat of the open burst
  reg  [       3:0] count_reg;  // beats of the open burst already pushed

  reg  [DATA_W-1:0] data_new;
  reg  [STRB_W-1:0] strb_new;
  wire [       3:0] lane_next;
  wire              beat_done;
  wire              burst_done;
  reg  [ADDR_W-1:0] row_next_reg;  // start address of the next row

  // BYTE INSERTION
  always @(*) begin
    data_new = data_reg;
    strb_new = strb_reg;
    data_new[lane_reg*8+:8*PIXEL_BYTES] = s_pix_data;
    strb_new[lane_reg+:PIXEL_BYTES] = {PIXEL_BYTES{1'b1}};
  end

  assign lane_next = {1'b0, lane_reg} + PIXEL_BYTES[3:0];
  assign beat_done = s_pix_valid && (lane_next[3] || s_pix_eol);
  assign burst_done = beat_done && ((count_reg == 4'd15) || (beat_reg[8:0] == PAGE_LAST) || s_pix_eol);

  // POSITION
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      row_reg   <= {ADDR_W{1'b0}};
      lane_reg  <= 3'd0;
      strb_reg  <= {STRB_W{1'b0}};
      beat_reg  <= {BEAT_W{1'b0}};
      first_reg <= {BEAT_W{1'b0}};
      count_reg <= 4'd0;
    end else if (job_start) begin
      row_reg   <= par_addr;
      lane_reg  <= par_addr[2:0];
      strb_reg  <= {STRB_W{1'b0}};
      beat_reg  <= par_addr[ADDR_W-1:3];
      first_reg <= par_addr[ADDR_W-1:3];
      count_reg <= 4'd0;
    end else if (s_pix_valid) begin
      if (s_pix_eol) begin
        row_reg   <= row_next_reg;
        lane_reg  <= row_next_reg[2:0];
        strb_reg  <= {STRB_W{1'b0}};
        beat_reg  <= row_next_reg[ADDR_W-1:3];
        first_reg <= row_next_reg[ADDR_W-1:3];
        count_reg <= 4'd0;
      end else if (beat_done) begin
        lane_reg <= 3'd0;
        strb_reg <= {STRB_W{1'b0}};
        beat_reg <= beat_reg + 1'b1;
        if (burst_done) begin
          first_reg <= beat_reg + 1'b1;
          count_reg <= 4'd0;
        end else begin
          count_reg <= count_reg + 1'b1;
        end
      end else begin
        lane_reg <= lane_next[2:0];
        strb_reg <= strb_new;
      end
    end
  end

  // The next row start is formed a cycle ahead, off the pixel path. A row has
  // at least two pixels, so it is ready at every row end. The stride is taken
  // at job start, so the add starts from a register of this unit.
  reg [`ASG_STRIDE_W-1:0] stride_reg;

  always @(posedge clk) begin
    if (job_start) begin
      stride_reg <= par_stride;
    end
  end

  always @(posedge clk) begin
    row_next_reg <= row_reg + {{(ADDR_W - `ASG_STRIDE_W) {1'b0}}, stride_reg};
  end

  // Unstrobed bytes keep stale data.
  always @(posedge clk) begin
    if (s_pix_valid) begin
      data_reg <= data_new;
    end
  end

  assign m_beat_valid  = beat_done;
  assign m_beat_data   = data_new;
  assign m_beat_strb   = strb_new;
  assign m_burst_valid = burst_done;
  assign m_burst_beat  = first_reg;
  assign m_burst_len   = count_reg;

endmodule
