// Proof harness of asg_wr: every output byte written once, in order, with its pixel.
`include "asg_defs.vh"

module asg_wr_formal #(
    parameter MAX_WIDTH = 16
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       job_start,
    input wire                       job_stop,
    input wire                       job_clear,
    input wire [    `ASG_ADDR_W-1:0] par_disp_addr,
    input wire [    `ASG_ADDR_W-1:0] par_conf_addr,
    input wire [  `ASG_STRIDE_W-1:0] par_disp_stride,
    input wire [  `ASG_STRIDE_W-1:0] par_conf_stride,
    input wire [   `ASG_WIDTH_W-1:0] par_width,
    input wire [  `ASG_HEIGHT_W-1:0] par_height,
    input wire                       s_out_valid,
    input wire                       s_out_ready,
    input wire [    `ASG_DISP_W-1:0] s_out_disp,
    input wire [    `ASG_CONF_W-1:0] s_out_conf,
    input wire [  `ASG_AXI_ID_W-1:0] m_axi_awid,
    input wire [    `ASG_ADDR_W-1:0] m_axi_awaddr,
    input wire [ `ASG_AXI_LEN_W-1:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [`ASG_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`ASG_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire [  `ASG_AXI_ID_W-1:0] m_axi_bid,
    input wire [                1:0] m_axi_bresp,
    input wire                       m_axi_bvalid,
    input wire                       m_axi_bready,
    input wire                       wr_done,
    input wire                       wr_idle
);

  localparam MIN_WIDTH = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam ADDR_W = `ASG_ADDR_W;
  localparam QUEUE_DEPTH = 8;
  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;
  localparam AW_ENTRY_W = 1 + ADDR_W + 4;

  reg first_cycle = 1'b1;

  // JOB CONTROL AND PARAMETERS
  reg job_on_reg;
  reg stop_past_reg;
  reg [2*ADDR_W+2*`ASG_STRIDE_W+`ASG_WIDTH_W+`ASG_HEIGHT_W-1:0] par_past_reg;
  wire [2*ADDR_W+2*`ASG_STRIDE_W+`ASG_WIDTH_W+`ASG_HEIGHT_W-1:0] par_now = {
    par_disp_addr, par_conf_addr, par_disp_stride, par_conf_stride, par_width, par_height
  };

  always @(posedge clk) begin
    first_cycle   <= 1'b0;
    par_past_reg  <= par_now;
    stop_past_reg <= job_stop;
    if (!rst_n || job_clear) begin
      job_on_reg <= 1'b0;
    end else if (job_start) begin
      job_on_reg <= 1'b1;
    end
  end

  always @* begin
    if (first_cycle) assume (!rst_n);
    if (job_start) assume (rst_n && !job_on_reg && !job_clear && !job_stop);
    if (!job_on_reg) assume (!job_stop);
    if (job_on_reg && stop_past_reg && !job_clear) assume (job_stop);
    // The job sequencer clears only after the drain has found the unit idle.
    if (job_clear) assume (stop_past_reg && wr_idle);
    assume ((par_width >= MIN_WIDTH) && (par_width <= MAX_WIDTH));
    assume ((par_height >= `ASG_HEIGHT_MIN) && (par_height <= `ASG_HEIGHT_MAX));
    assume (!par_disp_addr[0] && !par_disp_stride[0]);
    assume (par_disp_stride >= 2 * par_width);
    assume (par_conf_stride >= par_width);
    // Planes start in the first 8 KiB with strides below 256 bytes, which keeps
    // the address arithmetic small and still crosses 4 KiB boundaries.
    assume ((par_disp_addr < 32'd8192) && (par_conf_addr < 32'd8192));
    assume ((par_disp_stride < 16'd256) && (par_conf_stride < 16'd256));
    if (job_on_reg && !first_cycle) assume (par_now == par_past_reg);
  end

  // PIXEL STREAM HANDSHAKE
  reg out_wait_reg;
  reg [`ASG_DISP_W+`ASG_CONF_W-1:0] out_past_reg;

  always @(posedge clk) begin
    out_wait_reg <= rst_n && !job_clear && s_out_valid && !s_out_ready;
    out_past_reg <= {s_out_disp, s_out_conf};
  end

  always @* begin
    if (out_wait_reg) begin
      assume (s_out_valid);
      assume ({s_out_disp, s_out_conf} == out_past_reg);
    end
  end

  // AXI RESPONDER
  // AW entries in issue order, the W side reading the oldest one.
  reg [AW_ENTRY_W-1:0] aw_queue[0:QUEUE_DEPTH-1];
  reg [2:0] aw_wr_ptr;
  reg [2:0] aw_rd_ptr;
  reg [3:0] aw_count;
  reg [3:0] beat_index;
  reg [3:0] written[0:1];  // bursts with every W beat taken, per ID
  reg [4:0] outstanding;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire [AW_ENTRY_W-1:0] w_entry = aw_queue[aw_rd_ptr];
  wire w_plane = w_entry[AW_ENTRY_W-1];
  wire [ADDR_W-1:0] w_burst_addr = w_entry[ADDR_W+3:4];
  wire [3:0] w_len = w_entry[3:0];
  wire [ADDR_W-1:0] w_beat_addr = w_burst_addr + {beat_index, 3'b000};
  wire w_end = w_take && m_axi_wlast;

  always @* begin
    if (!rst_n) assume (!m_axi_bvalid);
    if (m_axi_bvalid) begin
      assume (m_axi_bid[`ASG_AXI_ID_W-1:1] == 0);
      assume (written[m_axi_bid[0]] != 0);
      assume (m_axi_bresp == `ASG_AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wr_ptr   <= 3'd0;
      aw_rd_ptr   <= 3'd0;
      aw_count    <= 4'd0;
      beat_index  <= 4'd0;
      written[0]  <= 4'd0;
      written[1]  <= 4'd0;
      outstanding <= 5'd0;
    end else begin
      if (aw_take) begin
        aw_queue[aw_wr_ptr] <= {m_axi_awid[0], m_axi_awaddr, m_axi_awlen[3:0]};
        aw_wr_ptr <= aw_wr_ptr + 1'b1;
      end
      if (w_end) aw_rd_ptr <= aw_rd_ptr + 1'b1;
      aw_count <= aw_count + (aw_take ? 4'd1 : 4'd0) - (w_end ? 4'd1 : 4'd0);
      if (w_take) beat_index <= m_axi_wlast ? 4'd0 : beat_index + 1'b1;
      outstanding <= outstanding + (aw_take ? 5'd1 : 5'd0) - (b_take ? 5'd1 : 5'd0);
      if (w_end && !(b_take && (m_axi_bid[0] == w_plane))) begin
        written[w_plane] <= written[w_plane] + 1'b1;
      end
      if (b_take && !(w_end && (m_axi_bid[0] == w_plane))) begin
        written[m_axi_bid[0]] <= written[m_axi_bid[0]] - 1'b1;
      end
    end
  end

  // AXI RULES ON THE MANAGER SIDE
  reg aw_wait_reg;
  reg w_wait_reg;
  reg [AW_ENTRY_W+`ASG_AXI_ID_W-2:0] aw_past_reg;
  reg [`ASG_AXI_DATA_W+`ASG_AXI_STRB_W:0] w_past_reg;

  always @(posedge clk) begin
    aw_wait_reg <= rst_n && m_axi_awvalid && !m_axi_awready;
    w_wait_reg  <= rst_n && m_axi_wvalid && !m_axi_wready;
    aw_past_reg <= {m_axi_awid, m_axi_awaddr, m_axi_awlen[3:0]};
    w_past_reg  <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  end

  always @* begin
    if (rst_n) begin
      if (aw_wait_reg)
        assert (m_axi_awvalid && ({m_axi_awid, m_axi_awaddr, m_axi_awlen[3:0]} == aw_past_reg));
      if (w_wait_reg)
        assert (m_axi_wvalid && ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_past_reg));
      if (m_axi_awvalid) begin
        assert (m_axi_awid[`ASG_AXI_ID_W-1:1] == 0);
        assert (m_axi_awaddr[2:0] == 3'd0);
        assert (m_axi_awlen < `ASG_AXI_MAX_BEATS);
        assert (m_axi_awsize == `ASG_AXI_SIZE_8B);
        assert (m_axi_awburst == `ASG_AXI_BURST_INCR);
        assert ({1'b0, m_axi_awaddr[11:3]} + {2'b00, m_axi_awlen} <= 10'd511);
      end
      if (m_axi_wvalid) begin
        assert (aw_count != 0);
        assert (m_axi_wlast == (beat_index == w_len));
      end
      assert (outstanding <= OUTST_MAX);
      assert (aw_count <= QUEUE_DEPTH);
    end
  end

  // ACCEPTED PIXELS AND ONE PIXEL OF CHOICE
  // The pick is loaded from an undriven (free) wire in the first cycle and then held.
  wire [3:0] pick_x_free;
  wire [`ASG_HEIGHT_W-1:0] pick_y_free;
  reg [3:0] pick_x;
  reg [`ASG_HEIGHT_W-1:0] pick_y;
  reg [`ASG_WIDTH_W-1:0] in_x;
  reg [`ASG_HEIGHT_W-1:0] in_y;
  reg pick_seen;
  reg [`ASG_DISP_W-1:0] pick_disp;
  reg [`ASG_CONF_W-1:0] pick_conf;
  wire out_take = s_out_valid && s_out_ready;

  always @(posedge clk) begin
    if (first_cycle) begin
      pick_x <= pick_x_free;
      pick_y <= pick_y_free;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      in_x      <= 0;
      in_y      <= 0;
      pick_seen <= 1'b0;
    end else if (out_take) begin
      if (in_x == par_width - 1'b1) begin
        in_x <= 0;
        in_y <= in_y + 1'b1;
      end else begin
        in_x <= in_x + 1'b1;
      end
      if ((in_x == pick_x) && (in_y == pick_y)) begin
        pick_seen <= 1'b1;
        pick_disp <= s_out_disp;
        pick_conf <= s_out_conf;
      end
    end
  end

  always @* begin
    if (rst_n && out_take) assert (in_y < par_height);
  end

  // EXPECTED NEXT BYTE OF EACH PLANE
  // A beat carries one contiguous run of strobes inside one row, which must
  // start at the next byte of the plane in raster order.
  reg [ADDR_W-1:0] row_start[0:1];
  reg [ADDR_W-1:0] next_addr[0:1];
  reg [5:0] next_col[0:1];  // byte within the row
  reg [`ASG_HEIGHT_W-1:0] next_row[0:1];

  reg [2:0] run_lo;
  reg [2:0] run_hi;
  reg [3:0] run_bytes;
  reg run_contiguous;
  reg [5:0] pick_col;
  reg [6:0] pick_offset;
  reg [3:0] pick_lane;
  integer i;

  wire [5:0] row_bytes = w_plane ? par_width[5:0] : {par_width[4:0], 1'b0};
  wire [`ASG_STRIDE_W-1:0] stride = w_plane ? par_conf_stride : par_disp_stride;
  wire [5:0] col_now = next_col[w_plane];
  wire [6:0] col_end = {1'b0, col_now} + {3'b000, run_bytes};
  wire row_done = (col_end == {1'b0, row_bytes});
  wire [ADDR_W-1:0] start_next = row_start[w_plane] + {{(ADDR_W - `ASG_STRIDE_W) {1'b0}}, stride};

  always @* begin
    run_lo = 3'd0;
    run_hi = 3'd0;
    for (i = 7; i >= 0; i = i - 1) if (m_axi_wstrb[i]) run_lo = i;
    for (i = 0; i < 8; i = i + 1) if (m_axi_wstrb[i]) run_hi = i;
    run_bytes = {1'b0, run_hi} - {1'b0, run_lo} + 4'd1;
    run_contiguous = (m_axi_wstrb != 8'h00);
    for (i = 0; i < 8; i = i + 1) begin
      if ((i >= run_lo) && (i <= run_hi) && !m_axi_wstrb[i]) run_contiguous = 1'b0;
    end
    pick_col = w_plane ? {2'b00, pick_x} : {1'b0, pick_x, 1'b0};
    pick_offset = {1'b0, pick_col} - {1'b0, col_now};
    pick_lane = {1'b0, run_lo} + pick_offset[3:0];
  end

  wire pick_in_beat = (next_row[w_plane] == pick_y) && (pick_col >= col_now) && ({1'b0, pick_col} < col_end);
  wire [7:0] pick_byte0 = m_axi_wdata[pick_lane[2:0]*8+:8];
  wire [7:0] pick_byte1 = m_axi_wdata[(pick_lane[2:0]+3'd1)*8+:8];
  wire pick_data_ok = pick_seen && (w_plane ? (pick_byte0 == pick_conf) :
      ((pick_byte0 == pick_disp[7:0]) && (pick_byte1 == pick_disp[15:8]) && (pick_lane < 4'd7)));

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      next_row[0] <= 0;
      next_row[1] <= 0;
      next_col[0] <= 0;
      next_col[1] <= 0;
    end else if (job_start) begin
      row_start[0] <= par_disp_addr;
      row_start[1] <= par_conf_addr;
      next_addr[0] <= par_disp_addr;
      next_addr[1] <= par_conf_addr;
      next_row[0]  <= 0;
      next_row[1]  <= 0;
      next_col[0]  <= 0;
      next_col[1]  <= 0;
    end else if (w_take) begin
      if (row_done) begin
        row_start[w_plane] <= start_next;
        next_addr[w_plane] <= start_next;
        next_col[w_plane]  <= 6'd0;
        next_row[w_plane]  <= next_row[w_plane] + 1'b1;
      end else begin
        next_addr[w_plane] <= next_addr[w_plane] + {{(ADDR_W - 4) {1'b0}}, run_bytes};
        next_col[w_plane]  <= col_end[5:0];
      end
    end
  end

  // WRITE ONCE, IN ORDER
  always @* begin
    if (rst_n && w_take) begin
      assert (job_on_reg);
      assert (run_contiguous);
      assert (w_beat_addr + {{(ADDR_W - 3) {1'b0}}, run_lo} == next_addr[w_plane]);
      assert (col_end <= {1'b0, row_bytes});
      assert (next_row[w_plane] < par_height);
      if (pick_in_beat) assert (pick_data_ok);
    end
    if (rst_n && wr_done) begin
      assert (next_row[0] == par_height);
      assert (next_row[1] == par_height);
    end
  end

  // REACHABILITY
  always @* begin
    if (rst_n) begin
      cover (w_take && m_axi_wlast);
      cover (b_take);
    end
  end

endmodule

bind asg_wr asg_wr_formal #(.MAX_WIDTH(MAX_WIDTH)) u_formal (.*);
