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
    input wire [     `ASG_COL_W-1:0] par_core_first,
    input wire [   `ASG_WIDTH_W-1:0] par_core_width,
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
  localparam BEAT_W = ADDR_W - 3;
  localparam Y_W = `ASG_HEIGHT_W;
  localparam QUEUE_DEPTH = 8;
  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;
  localparam AW_ENTRY_W = 1 + ADDR_W + 4;
  localparam BEAT_DEPTH = 32;
  localparam BURST_DEPTH = 8;
  localparam ORDER_DEPTH = 8;

  // A position in a plane is a beat of one row: {row index, row start, beat within the row}.
  localparam POS_W = Y_W + ADDR_W + 3;

  reg first_cycle = 1'b1;

  // JOB CONTROL AND PARAMETERS
  wire unit_drained = (asg_wr.outst_reg == 4'd0) && !asg_wr.w_active_reg && !asg_wr.w_valid_reg &&
      (asg_wr.u_order.count_reg == 4'd0);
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
    // The flag is a register, and unit_ok[11] proves that it equals the
    // drained state, which is assumed with it.
    if (job_clear) assume (stop_past_reg && wr_idle && unit_drained);
    assume ((par_width >= MIN_WIDTH) && (par_width <= MAX_WIDTH));
    assume ((par_core_first == 0) && (par_core_width == par_width));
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
  reg [POS_W-1:0] aw_shadow_pos;  // position of the burst in the AW register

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

  reg [11:0] axi_ok;

  always @* begin
    axi_ok = 12'hFFF;
    if (rst_n) begin
      axi_ok[0] = !aw_wait_reg ||
          (m_axi_awvalid && ({m_axi_awid, m_axi_awaddr, m_axi_awlen[3:0]} == aw_past_reg));
      axi_ok[1] = !w_wait_reg ||
          (m_axi_wvalid && ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} == w_past_reg));
      if (m_axi_awvalid) begin
        axi_ok[2] = m_axi_awid[`ASG_AXI_ID_W-1:1] == 0;
        axi_ok[3] = m_axi_awaddr[2:0] == 3'd0;
        axi_ok[4] = m_axi_awlen < `ASG_AXI_MAX_BEATS;
        axi_ok[5] = m_axi_awsize == `ASG_AXI_SIZE_8B;
        axi_ok[6] = m_axi_awburst == `ASG_AXI_BURST_INCR;
        axi_ok[7] = {1'b0, m_axi_awaddr[11:3]} + {2'b00, m_axi_awlen} <= 10'd511;
      end
      if (m_axi_wvalid) begin
        axi_ok[8] = aw_count != 0;
        axi_ok[9] = m_axi_wlast == (beat_index == w_len);
      end
      axi_ok[10] = outstanding <= OUTST_MAX;
      axi_ok[11] = aw_count <= QUEUE_DEPTH;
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
  reg row_moved;  // the packers took a new row start in the last cycle
  wire out_take = s_out_valid && s_out_ready;
  wire out_eol = (in_x == par_width - 1'b1);

  always @(posedge clk) begin
    if (first_cycle) begin
      pick_x <= pick_x_free;
      pick_y <= pick_y_free;
    end
  end

  always @(posedge clk) begin
    row_moved <= !rst_n || job_clear || job_start || (out_take && out_eol);
    if (!rst_n || job_clear || job_start) begin
      in_x      <= 0;
      in_y      <= 0;
      pick_seen <= 1'b0;
    end else if (out_take) begin
      if (out_eol) begin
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

  wire take_ok = !rst_n || !out_take || (in_y < par_height);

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
  reg [7:0] order_ok;

  always @* begin
    order_ok = 8'hFF;
    if (rst_n && w_take) begin
      order_ok[0] = job_on_reg;
      order_ok[1] = run_contiguous;
      order_ok[2] = w_beat_addr + {{(ADDR_W - 3) {1'b0}}, run_lo} == next_addr[w_plane];
      order_ok[3] = col_end <= {1'b0, row_bytes};
      order_ok[4] = next_row[w_plane] < par_height;
      order_ok[5] = !pick_in_beat || pick_data_ok;
    end
    if (rst_n && wr_done) begin
      order_ok[6] = next_row[0] == par_height;
      order_ok[7] = next_row[1] == par_height;
    end
  end

  wire [20:0] spec_ok = {take_ok, order_ok, axi_ok};

  // REACHABILITY
  always @* begin
    if (rst_n) begin
      cover (w_take && m_axi_wlast);
      cover (b_take);
      cover (wr_done);
    end
  end

`ifdef WR_FORMAL_JOB
  // One job of eight rows at fixed addresses with a stream and a bus that never
  // stall, to reach wr_done in few cycles. Each response answers the lowest ID
  // with a burst written.
  always @* begin
    if (!first_cycle) assume (rst_n);
    assume (job_start == (rst_n && !job_on_reg));
    assume (!job_stop && !job_clear);
    assume (par_height == `ASG_HEIGHT_MIN);
    assume ((par_disp_addr == 32'd4064) && (par_conf_addr == 32'd4093));
    assume ((par_disp_stride == 16'd32) && (par_conf_stride == 16'd17));
    if (job_on_reg) assume (s_out_valid);
    assume ((s_out_disp == 0) && (s_out_conf == 0));
    assume (m_axi_awready && m_axi_wready);
    assume (m_axi_bvalid == (rst_n && ((written[0] != 0) || (written[1] != 0))));
    assume (m_axi_bid == {3'd0, written[0] == 0});
  end
`else
  // ---------------------------------------------------------------------------
  // STRENGTHENING INVARIANTS
  // Every beat and burst in flight is tied to a position of its plane, and the
  // positions of each plane form one run in stream order: written bytes, the W
  // register, the beat FIFO, the packer. The bursts run the same way through
  // the responder queue, the AW register and the burst FIFO to the open burst
  // of the packer.

  // POSITION ARITHMETIC
  function automatic [2:0] pos_col(input [POS_W-1:0] pos);
    pos_col = pos[2:0];
  endfunction

  function automatic [ADDR_W-1:0] pos_row(input [POS_W-1:0] pos);
    pos_row = pos[ADDR_W+2:3];
  endfunction

  function automatic [Y_W-1:0] pos_y(input [POS_W-1:0] pos);
    pos_y = pos[POS_W-1:ADDR_W+3];
  endfunction

  function automatic [BEAT_W-1:0] pos_beat(input [POS_W-1:0] pos);
    pos_beat = pos[ADDR_W+2:6] + {{(BEAT_W - 3) {1'b0}}, pos[2:0]};
  endfunction

  // A row is a whole number of beats long at the proof build, so it spans one
  // more beat when it starts off a beat boundary.
  function automatic [2:0] rel_beats(input [2:0] lane, input [ADDR_W-1:0] bytes);
    rel_beats = bytes[5:3] + (lane != 3'd0);
  endfunction

  function automatic [POS_W-1:0] pos_next(input [POS_W-1:0] pos, input [ADDR_W-1:0] bytes,
                                          input [ADDR_W-1:0] stride_bytes);
    if (pos_col(pos) == rel_beats(pos[5:3], bytes) - 1'b1)
      pos_next = {pos_y(pos) + 1'b1, pos_row(pos) + stride_bytes, 3'd0};
    else pos_next = {pos[POS_W-1:3], pos_col(pos) + 1'b1};
  endfunction

  function automatic pos_in_row(input [POS_W-1:0] pos, input [ADDR_W-1:0] bytes);
    pos_in_row = pos_col(pos) < rel_beats(pos[5:3], bytes);
  endfunction

  // Plane addresses stay below 8 KiB plus 256 bytes a row, so they never wrap.
  function automatic pos_small(input [POS_W-1:0] pos);
    pos_small = pos_row(pos) < 32'd8192 + {8'd0, pos_y(pos), 8'd0};
  endfunction

  // PLANE GEOMETRY
  wire [ADDR_W-1:0] plane_bytes[0:1];
  wire [ADDR_W-1:0] plane_stride[0:1];
  wire [ADDR_W-1:0] pick_byte[0:1];  // byte of the pick within its row

  assign plane_bytes[0]  = {15'd0, par_width, 1'b0};
  assign plane_bytes[1]  = {16'd0, par_width};
  assign plane_stride[0] = {16'd0, par_disp_stride};
  assign plane_stride[1] = {16'd0, par_conf_stride};
  assign pick_byte[0]    = {27'd0, pick_x, 1'b0};
  assign pick_byte[1]    = {28'd0, pick_x};

  // BEAT POSITIONS
  // Beats in flight are held as {row index, lane of the row start, beat within
  // the row}, which needs no address arithmetic.
  localparam REL_W = Y_W + 6;

  function automatic [REL_W-1:0] rel_of(input [POS_W-1:0] pos);
    rel_of = {pos_y(pos), pos[5:3], pos_col(pos)};
  endfunction

  function automatic [REL_W-1:0] rel_next(input [REL_W-1:0] rel, input [ADDR_W-1:0] bytes,
                                          input [ADDR_W-1:0] stride_bytes);
    if (rel[2:0] == rel_beats(rel[5:3], bytes) - 1'b1)
      rel_next = {rel[REL_W-1:6] + 1'b1, rel[5:3] + stride_bytes[2:0], 3'd0};
    else rel_next = {rel[REL_W-1:3], rel[2:0] + 1'b1};
  endfunction

  function automatic [7:0] rel_mask(input [REL_W-1:0] rel, input [ADDR_W-1:0] bytes);
    reg first;
    reg last;
    integer b;
    begin
      first = rel[2:0] == 3'd0;
      last  = rel[2:0] == rel_beats(rel[5:3], bytes) - 1'b1;
      for (b = 0; b < 8; b = b + 1)
        rel_mask[b] = (!first || (b >= rel[5:3])) && (!last || (rel[5:3] == 0) || (b < rel[5:3]));
    end
  endfunction

  function automatic rel_in_row(input [REL_W-1:0] rel, input [ADDR_W-1:0] bytes);
    rel_in_row = (rel[2:0] < rel_beats(rel[5:3], bytes)) && (rel[REL_W-1:6] < par_height);
  endfunction

  function automatic [Y_W+2:0] rel_key(input [REL_W-1:0] rel);
    rel_key = {rel[REL_W-1:6], rel[2:0]};
  endfunction

  function automatic [5:0] rel_pick(input [REL_W-1:0] rel, input [ADDR_W-1:0] offset);
    rel_pick = {3'd0, rel[5:3]} + offset[5:0];
  endfunction

  function automatic rel_pick_in(input [REL_W-1:0] rel, input [ADDR_W-1:0] offset);
    reg [5:0] byte_in_row;
    begin
      byte_in_row = rel_pick(rel, offset);
      rel_pick_in = (rel[REL_W-1:6] == pick_y) && (byte_in_row[5:3] == rel[2:0]);
    end
  endfunction

  function automatic rel_pick_ok(input plane, input [REL_W-1:0] rel, input [ADDR_W-1:0] offset,
                                 input [`ASG_AXI_DATA_W-1:0] data);
    reg [5:0] byte_in_row;
    reg [2:0] lane;
    begin
      byte_in_row = rel_pick(rel, offset);
      lane = byte_in_row[2:0];
      if (plane) rel_pick_ok = pick_seen && (data[lane*8+:8] == pick_conf);
      else
        rel_pick_ok = pick_seen && (lane != 3'd7) && (data[lane*8+:8] == pick_disp[7:0]) &&
            (data[(lane+3'd1)*8+:8] == pick_disp[15:8]);
    end
  endfunction

  // UNIT STATE
  wire job_live = rst_n && job_on_reg;
  wire job_idle = rst_n && !job_on_reg;

  wire [31:0] pack_row[0:1];
  wire [31:0] pack_row_next[0:1];
  wire [2:0] pack_lane[0:1];
  wire [63:0] pack_data[0:1];
  wire [7:0] pack_strb[0:1];
  wire [BEAT_W-1:0] pack_beat[0:1];
  wire [BEAT_W-1:0] pack_first[0:1];
  wire [3:0] pack_count[0:1];
  wire [15:0] pack_stride[0:1];

  assign pack_row[0]      = asg_wr.g_plane[0].g_disp.u_pack.row_reg;
  assign pack_row_next[0] = asg_wr.g_plane[0].g_disp.u_pack.row_next_reg;
  assign pack_lane[0]     = asg_wr.g_plane[0].g_disp.u_pack.lane_reg;
  assign pack_data[0]     = asg_wr.g_plane[0].g_disp.u_pack.data_reg;
  assign pack_strb[0]     = asg_wr.g_plane[0].g_disp.u_pack.strb_reg;
  assign pack_beat[0]     = asg_wr.g_plane[0].g_disp.u_pack.beat_reg;
  assign pack_first[0]    = asg_wr.g_plane[0].g_disp.u_pack.first_reg;
  assign pack_count[0]    = asg_wr.g_plane[0].g_disp.u_pack.count_reg;
  assign pack_stride[0]   = asg_wr.g_plane[0].g_disp.u_pack.stride_reg;
  assign pack_row[1]      = asg_wr.g_plane[1].g_conf.u_pack.row_reg;
  assign pack_row_next[1] = asg_wr.g_plane[1].g_conf.u_pack.row_next_reg;
  assign pack_lane[1]     = asg_wr.g_plane[1].g_conf.u_pack.lane_reg;
  assign pack_data[1]     = asg_wr.g_plane[1].g_conf.u_pack.data_reg;
  assign pack_strb[1]     = asg_wr.g_plane[1].g_conf.u_pack.strb_reg;
  assign pack_beat[1]     = asg_wr.g_plane[1].g_conf.u_pack.beat_reg;
  assign pack_first[1]    = asg_wr.g_plane[1].g_conf.u_pack.first_reg;
  assign pack_count[1]    = asg_wr.g_plane[1].g_conf.u_pack.count_reg;
  assign pack_stride[1]   = asg_wr.g_plane[1].g_conf.u_pack.stride_reg;

  wire unit_run = asg_wr.run_reg;
  wire aw_valid = asg_wr.aw_valid_reg;
  wire aw_reg_plane = asg_wr.aw_plane_reg;
  wire [BEAT_W-1:0] aw_beat = asg_wr.aw_beat_reg;
  wire [3:0] aw_len = asg_wr.aw_len_reg;
  wire aw_load = asg_wr.aw_load;
  wire aw_load_plane = asg_wr.aw_plane;
  wire [3:0] unit_outst = asg_wr.outst_reg;
  wire w_active = asg_wr.w_active_reg;
  wire w_active_plane = asg_wr.w_plane_reg;
  wire [3:0] w_active_len = asg_wr.w_len_reg;
  wire [3:0] w_active_cnt = asg_wr.w_cnt_reg;
  wire w_valid = asg_wr.w_valid_reg;
  wire w_last = asg_wr.w_last_reg;
  wire w_load = asg_wr.w_take;
  wire [2:0] order_rd = asg_wr.u_order.rd_ptr_reg;
  wire [2:0] order_wr = asg_wr.u_order.wr_ptr_reg;
  wire [3:0] order_count = asg_wr.u_order.count_reg;
  wire b_valid = asg_wr.b_valid_reg;
  wire [3:0] b_id = asg_wr.b_id_reg;
  wire [1:0] b_resp = asg_wr.b_resp_reg;
  wire [7:0] id_count = asg_wr.id_cnt_reg;
  wire aw_done = asg_wr.aw_done_reg;
  wire aw_done_plane = asg_wr.aw_done_plane_reg;

  // The W burst being loaded sits behind a last beat still waiting on the bus.
  wire w_tail = w_valid && w_last;
  wire [3:0] active_offset = {3'd0, w_tail};
  wire [2:0] active_index = aw_rd_ptr + {2'd0, w_tail};
  wire [AW_ENTRY_W-1:0] active_entry = aw_queue[active_index];
  wire [3:0] order_offset = active_offset + {3'd0, w_active};

  // Positions of the W register and of the next byte due on the bus.
  reg [REL_W-1:0] w_shadow;
  wire [POS_W-1:0] due_pos[0:1];
  wire [ADDR_W-1:0] due_addr[0:1];

  assign due_addr[0] = next_addr[0];
  assign due_addr[1] = next_addr[1];
  wire [5:0] due_byte0 = {3'd0, row_start[0][2:0]} + next_col[0];
  wire [5:0] due_byte1 = {3'd0, row_start[1][2:0]} + next_col[1];
  assign due_pos[0]  = {next_row[0], row_start[0], due_byte0[5:3]};
  assign due_pos[1]  = {next_row[1], row_start[1], due_byte1[5:3]};

  // Per-ID count of queued bursts.
  reg [4:0] queued[0:1];
  integer q;
  always @* begin
    queued[0] = 5'd0;
    queued[1] = 5'd0;
    for (q = 0; q < QUEUE_DEPTH; q = q + 1) begin
      if (q < aw_count) begin
        if (aw_queue[aw_rd_ptr+q[2:0]][AW_ENTRY_W-1]) queued[1] = queued[1] + 1'b1;
        else queued[0] = queued[0] + 1'b1;
      end
    end
  end

  // GLOBAL INVARIANTS
  reg [39:0] unit_ok;
  reg [3:0] wreg_ok;

  always @* begin
    unit_ok = {40{1'b1}};
    wreg_ok = 4'hF;
    if (job_idle) begin
      unit_ok[0] = !unit_run && !asg_wr.started_reg && !asg_wr.done_reg &&
          !asg_wr.pass_tag_reg && !asg_wr.aw_tag_reg && !asg_wr.pass_done_reg;
      unit_ok[1] = (in_x == 0) && (in_y == 0) && !pick_seen;
      unit_ok[21] = (next_row[0] == 0) && (next_row[1] == 0) && (next_col[0] == 0) &&
          (next_col[1] == 0);
      unit_ok[2] = (asg_wr.g_plane[0].u_beats.count_reg == 0) &&
          (asg_wr.g_plane[1].u_beats.count_reg == 0) &&
          (asg_wr.g_plane[0].u_bursts.count_reg == 0) &&
          (asg_wr.g_plane[1].u_bursts.count_reg == 0);
      unit_ok[30] = !aw_valid && !w_active && !w_valid && (order_count == 0) && !aw_done;
      unit_ok[31] = (unit_outst == 0) && (id_count == 0) && (aw_count == 0) && (outstanding == 0);
      unit_ok[5] = (pack_strb[0] == 0) && (pack_strb[1] == 0) && (pack_count[0] == 0) &&
          (pack_count[1] == 0) && (pack_lane[0] == 0) && (pack_lane[1] == 0);
    end
    if (job_live) begin
      unit_ok[6] = asg_wr.started_reg && !asg_wr.pass_tag_reg && !asg_wr.aw_tag_reg;
      unit_ok[7] = (asg_wr.x_reg == in_x[4:0]) && (asg_wr.y_reg == in_y) &&
          (asg_wr.x_last_reg == par_width[4:0] - 1'b1) && (asg_wr.y_last_reg == par_height - 1'b1) &&
          (asg_wr.core_lo_reg == 5'd0) && (asg_wr.core_hi_reg == par_width[4:0] - 1'b1);
      unit_ok[8] = (unit_run == (in_y < par_height)) && (in_y <= par_height) &&
          (in_x < par_width) && ((in_y < par_height) || (in_x == 0));
      unit_ok[9] = pick_seen == ((pick_y < in_y) || ((pick_y == in_y) && (pick_x < in_x)));
      unit_ok[10] = !row_moved || (in_x == 0);
      // wr_done follows a cycle in which everything was drained.
      unit_ok[39] = !asg_wr.done_reg || (!unit_run &&
          (asg_wr.g_plane[0].u_bursts.count_reg == 0) &&
          (asg_wr.g_plane[1].u_bursts.count_reg == 0) && !aw_valid && !w_active && !w_valid &&
          (order_count == 0) && (unit_outst == 0));
    end
    if (rst_n) begin
      unit_ok[11] = wr_idle == unit_drained;
      // counts of bursts and responses
      unit_ok[12] = outstanding == {1'b0, aw_count} + {1'b0, written[0]} + {1'b0, written[1]};
      unit_ok[13] = {1'b0, unit_outst} == outstanding + {4'd0, aw_valid} + {4'd0, b_valid};
      unit_ok[14] = unit_outst <= OUTST_MAX;
      unit_ok[15] = !b_valid || ((b_id[3:1] == 0) && (b_resp == `ASG_AXI_RESP_OKAY));
      unit_ok[16] = {1'b0, id_count[3:0]} + {4'd0, aw_done && !aw_done_plane} ==
          {1'b0, written[0]} + queued[0] + {4'd0, b_valid && !b_id[0]};
      unit_ok[17] = {1'b0, id_count[7:4]} + {4'd0, aw_done && aw_done_plane} ==
          {1'b0, written[1]} + queued[1] + {4'd0, b_valid && b_id[0]};
      unit_ok[18] = !aw_done || ((aw_count != 0) &&
          (aw_queue[aw_wr_ptr-1'b1][AW_ENTRY_W-1] == aw_done_plane));
      unit_ok[19] = aw_wr_ptr == aw_rd_ptr + aw_count[2:0];
      // W register and the burst being loaded
      unit_ok[20] = aw_count == active_offset + {3'd0, w_active} + order_count;
      wreg_ok[0] = !w_valid || (w_shadow == rel_of(due_pos[w_plane]));
      unit_ok[22] = !w_valid || w_last || (w_active && (w_active_cnt == beat_index + 1'b1));
      unit_ok[23] = !w_tail || ((beat_index == w_len) && (!w_active || (w_active_cnt == 0)));
      unit_ok[24] = w_valid || !w_active || (w_active_cnt == beat_index);
      unit_ok[25] = w_valid || w_active || (beat_index == 0);
      unit_ok[26] = !w_active || ((active_entry[AW_ENTRY_W-1] == w_active_plane) &&
          (active_entry[3:0] == w_active_len) && (w_active_cnt <= w_active_len));
      unit_ok[27] = !w_valid || (w_last == (beat_index == w_len));
      unit_ok[28] = (aw_count == 0) ? (beat_index == 0) : (beat_index <= w_len);
      unit_ok[29] = (order_count <= ORDER_DEPTH) && (order_wr == order_rd + order_count[2:0]);
      wreg_ok[1] = !w_valid || (m_axi_wstrb == rel_mask(w_shadow, plane_bytes[w_plane]));
      wreg_ok[2] = !w_valid || (w_beat_addr[ADDR_W-1:3] == pos_beat(due_pos[w_plane]));
      wreg_ok[3] = !w_valid || (rel_in_row(w_shadow, plane_bytes[w_plane]) &&
          pos_in_row(due_pos[w_plane], plane_bytes[w_plane]));
      unit_ok[34] = !w_valid || job_on_reg;
      unit_ok[35] = (aw_count <= QUEUE_DEPTH) && (outstanding <= OUTST_MAX) &&
          (written[0] <= OUTST_MAX) && (written[1] <= OUTST_MAX);
      unit_ok[36] = (id_count[3:0] <= OUTST_MAX) && (id_count[7:4] <= OUTST_MAX);
      // BREADY is low only in the cycle after reset.
      unit_ok[37] = m_axi_bready || ((outstanding == 0) && !job_on_reg && !b_valid);
      unit_ok[38] = !asg_wr.error_reg;
    end
  end

  wire w_pick_ok = !rst_n || !w_valid || !rel_pick_in(w_shadow, pick_byte[w_plane]) ||
      rel_pick_ok(w_plane, w_shadow, pick_byte[w_plane], m_axi_wdata);

  // ORDER FIFO AGAINST THE RESPONDER QUEUE
  wire [ORDER_DEPTH-1:0] order_fifo_ok;
  genvar p;
  genvar k;
  generate
    for (k = 0; k < ORDER_DEPTH; k = k + 1) begin : g_order
      localparam [2:0] SLOT = k;
      wire [2:0] offset = SLOT - order_rd;
      wire [2:0] queue_index = aw_rd_ptr + order_offset[2:0] + offset;
      wire [AW_ENTRY_W-1:0] entry = aw_queue[queue_index];
      assign order_fifo_ok[k] = !rst_n || ({1'b0, offset} >= order_count) ||
          (asg_wr.u_order.mem_reg[k] == {entry[AW_ENTRY_W-1], entry[3:0]});
    end
  endgenerate

  // PER PLANE
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_chk
      wire [ADDR_W-1:0] bytes = plane_bytes[p];
      wire [ADDR_W-1:0] stride_bytes = plane_stride[p];
      wire [4:0] beat_rd = asg_wr.g_plane[p].u_beats.rd_ptr_reg;
      wire [4:0] beat_wr = asg_wr.g_plane[p].u_beats.wr_ptr_reg;
      wire [5:0] beat_count = asg_wr.g_plane[p].u_beats.count_reg;
      wire beat_push = asg_wr.g_plane[p].u_beats.do_push;
      wire [2:0] burst_rd = asg_wr.g_plane[p].u_bursts.rd_ptr_reg;
      wire [2:0] burst_wr = asg_wr.g_plane[p].u_bursts.wr_ptr_reg;
      wire [3:0] burst_count = asg_wr.g_plane[p].u_bursts.count_reg;
      wire burst_push = asg_wr.g_plane[p].u_bursts.do_push;
      // byte of the next pixel counted from the beat of the row start
      wire [5:0] pack_byte = {3'd0, pack_row[p][2:0]} + (p ? {1'b0, in_x[4:0]} : {in_x[4:0], 1'b0});
      wire [POS_W-1:0] pack_pos = {in_y, pack_row[p], pack_byte[5:3]};
      wire [REL_W-1:0] pack_rel = {in_y, pack_row[p][2:0], pack_byte[5:3]};
      wire [2:0] open_col = pack_byte[5:3] - pack_count[p][2:0];
      wire [POS_W-1:0] open_pos = {in_y, pack_row[p], open_col};

      // Shadow of the beat and burst FIFOs, written with their entries.
      reg [REL_W-1:0] beat_rel[0:BEAT_DEPTH-1];
      reg [POS_W-1:0] burst_pos[0:BURST_DEPTH-1];

      always @(posedge clk) begin
        if (beat_push) beat_rel[beat_wr] <= pack_rel;
        if (burst_push) burst_pos[burst_wr] <= open_pos;
      end

      wire [REL_W-1:0] load_rel = (beat_count != 0) ? beat_rel[beat_rd] : pack_rel;

      // packer
      reg [15:0] pack_ok;
      reg [2:0] lo;
      integer b;

      reg pack_pick_ok;
      reg pack_tail_ok;

      always @* begin
        pack_ok = 16'hFFFF;
        pack_pick_ok = 1'b1;
        pack_tail_ok = 1'b1;
        lo = (pack_byte[5:3] == 3'd0) ? pack_row[p][2:0] : 3'd0;
        if (rst_n) begin
          pack_ok[6] = (burst_count <= BURST_DEPTH) && (burst_wr == burst_rd + burst_count[2:0]);
          pack_ok[7] = (beat_count <= BEAT_DEPTH) && (beat_wr == beat_rd + beat_count[4:0]);
        end
        if (job_live) begin
          pack_ok[0] = (pack_beat[p] == pack_row[p][ADDR_W-1:3] + {26'd0, pack_byte[5:3]}) &&
              (pack_lane[p] == pack_byte[2:0]);
          for (b = 0; b < 8; b = b + 1)
            if (pack_strb[p][b] != ((b >= lo) && (b < pack_lane[p]))) pack_ok[1] = 1'b0;
          pack_ok[2] = !pack_count[p][3] && (pack_count[p][2:0] <= pack_byte[5:3]) &&
              (pack_first[p] == pos_beat(open_pos)) &&
              (pack_first[p][BEAT_W-1:9] == pack_beat[p][BEAT_W-1:9]);
          pack_ok[3] = row_moved || (pack_row_next[p] == pack_row[p] + stride_bytes);
          pack_ok[4] = {16'd0, pack_stride[p]} == stride_bytes;
          pack_pick_ok = !(({28'd0, pick_x} < in_x) && rel_pick_in(pack_rel, pick_byte[p])) ||
              rel_pick_ok(p, pack_rel, pick_byte[p], pack_data[p]);
          pack_ok[5] = ((p != 0) || !pack_row[p][0]) && pos_small(pack_pos);
          pack_tail_ok = (beat_count == 0) ||
              (rel_next(beat_rel[beat_wr-1'b1], bytes, stride_bytes) == pack_rel);
        end
      end


      // beat FIFO slots
      wire [5*BEAT_DEPTH-1:0] slot_ok;
      wire [BEAT_DEPTH-1:0] slot_pick_ok;
      for (k = 0; k < BEAT_DEPTH; k = k + 1) begin : g_beat
        localparam [4:0] SLOT = k;
        wire [4:0] offset = SLOT - beat_rd;
        wire valid = {1'b0, offset} < beat_count;
        wire [REL_W-1:0] rel = beat_rel[k];
        wire [REL_W-1:0] prev = beat_rel[(k+BEAT_DEPTH-1)%BEAT_DEPTH];
        wire [71:0] entry = asg_wr.g_plane[p].u_beats.mem_reg[k];
        wire live = job_live && valid;
        assign slot_ok[k*5+:5] = {
          !live || (p != 0) || !rel[3],
          !live || (entry[71:64] == rel_mask(rel, bytes)),
          !live || rel_in_row(rel, bytes),
          !live || (rel_key(rel) < rel_key(pack_rel)),
          !live || (offset == 0) || (rel == rel_next(prev, bytes, stride_bytes))
        };
        assign slot_pick_ok[k] = !live || !rel_pick_in(rel, pick_byte[p]) ||
            rel_pick_ok(p, rel, pick_byte[p], entry[63:0]);
      end

      // Bursts of this ID in issue order, beside the responder queue.
      reg [POS_W-1:0] id_pos[0:QUEUE_DEPTH-1];
      reg [3:0] id_len[0:QUEUE_DEPTH-1];
      reg [BEAT_W-1:0] id_beat[0:QUEUE_DEPTH-1];
      reg [2:0] id_wr;
      reg [2:0] id_rd;
      reg [3:0] id_count;
      wire id_push = aw_take && (m_axi_awid[0] == p);
      wire id_pop = w_end && (w_plane == p);

      always @(posedge clk) begin
        if (!rst_n) begin
          id_wr    <= 3'd0;
          id_rd    <= 3'd0;
          id_count <= 4'd0;
        end else begin
          if (id_push) begin
            id_pos[id_wr] <= aw_shadow_pos;
            id_len[id_wr] <= m_axi_awlen[3:0];
            id_beat[id_wr] <= m_axi_awaddr[ADDR_W-1:3];
            id_wr <= id_wr + 1'b1;
          end
          if (id_pop) id_rd <= id_rd + 1'b1;
          id_count <= id_count + (id_push ? 4'd1 : 4'd0) - (id_pop ? 4'd1 : 4'd0);
        end
      end

      // burst chain
      function automatic [POS_W-1:0] item_last(input [POS_W-1:0] start, input [3:0] len);
        item_last = {start[POS_W-1:3], pos_col(start) + len[2:0]};
      endfunction

      function automatic item_ok(input [POS_W-1:0] start, input [3:0] len);
        reg [BEAT_W-1:0] first;
        begin
          first = pos_beat(start);
          item_ok = ({2'd0, pos_col(start)} + {1'b0, len} < {2'd0, rel_beats(start[5:3], bytes)}) &&
              (pos_y(start) < par_height) && ({1'b0, first[8:0]} + {6'd0, len} <= 10'd511) &&
              ((p != 0) || !start[3]) && pos_small(start) &&
              (rel_key(rel_of(item_last(start, len))) < rel_key(pack_rel));
        end
      endfunction

      function automatic [POS_W-1:0] item_end(input [POS_W-1:0] start, input [3:0] len);
        item_end = pos_next(item_last(start, len), bytes, stride_bytes);
      endfunction

      function automatic [POS_W-1:0] fifo_start(input [2:0] index);
        fifo_start = burst_pos[index];
      endfunction

      function automatic [BEAT_W-1:0] fifo_first(input [2:0] index);
        reg [BEAT_W+3:0] burst_entry;
        begin
          burst_entry = asg_wr.g_plane[p].u_bursts.mem_reg[index];
          fifo_first = burst_entry[BEAT_W+3:4];
        end
      endfunction

      function automatic [3:0] fifo_len(input [2:0] index);
        reg [BEAT_W+3:0] burst_entry;
        begin
          burst_entry = asg_wr.g_plane[p].u_bursts.mem_reg[index];
          fifo_len = burst_entry[3:0];
        end
      endfunction

      wire aw_here = aw_valid && (aw_reg_plane == p);
      wire [POS_W-1:0] aw_start = aw_shadow_pos;
      wire [POS_W-1:0] after_aw = (burst_count != 0) ? fifo_start(burst_rd) : open_pos;
      wire [POS_W-1:0] after_id = aw_here ? aw_start : after_aw;
      wire head_here = (aw_count != 0) && (w_plane == p);
      wire [POS_W-1:0] id_head = id_pos[id_rd];

      // bursts of this ID ahead of the W loader
      wire tail_here = w_tail && (w_plane == p);
      wire [2:0] loaded = {2'd0, tail_here} + {2'd0, w_active && (w_active_plane == p)};
      wire [2:0] active_slot = id_rd + {2'd0, tail_here};
      wire [POS_W-1:0] active_pos = item_last(id_pos[active_slot], w_active_cnt);
      wire [POS_W-1:0] next_burst = ({1'b0, loaded} < id_count) ? id_pos[id_rd+loaded] : after_id;

      wire [QUEUE_DEPTH-1:0] queue_ok;
      wire [BURST_DEPTH-1:0] burst_ok;
      for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin : g_id
        localparam [2:0] SLOT = k;
        wire [2:0] offset = SLOT - id_rd;
        wire [2:0] prev = SLOT - 3'd1;
        assign queue_ok[k] = ({1'b0, offset} >= id_count) || (item_ok(id_pos[k], id_len[k]) &&
            (pos_beat(id_pos[k]) == id_beat[k]) &&
            ((offset == 0) || (id_pos[k] == item_end(id_pos[prev], id_len[prev]))));
      end
      for (k = 0; k < BURST_DEPTH; k = k + 1) begin : g_burst
        localparam [2:0] SLOT = k;
        wire [2:0] offset = SLOT - burst_rd;
        wire [2:0] prev = SLOT - 3'd1;
        assign burst_ok[k] = ({1'b0, offset} >= burst_count) ||
            (item_ok(fifo_start(SLOT), fifo_len(SLOT)) &&
            (fifo_first(SLOT) == pos_beat(fifo_start(SLOT))) &&
            ((offset == 0) || (fifo_start(SLOT) == item_end(fifo_start(prev), fifo_len(prev)))));
      end

      reg [6:0] link_ok;

      always @* begin
        link_ok = 7'h7F;
        if (job_live) begin
          link_ok[1] = !aw_here || (item_ok(aw_start, aw_len) && (aw_beat == pos_beat(aw_start)) &&
              (item_end(aw_start, aw_len) == after_aw));
          link_ok[2] = (burst_count == 0) ||
              (item_end(fifo_start(burst_wr - 1'b1), fifo_len(burst_wr - 1'b1)) == open_pos);
          link_ok[3] = (id_count == 0) ||
              (item_end(id_pos[id_wr-1'b1], id_len[id_wr-1'b1]) == after_id);
          if (id_count == 0) link_ok[4] = due_pos[p] == after_id;
          else if (head_here)
            link_ok[4] = item_last(id_head, beat_index) == due_pos[p];
          else link_ok[4] = id_head == due_pos[p];
          link_ok[5] = !head_here || (id_count != 0);
        end
      end

      wire active_here = w_active && (w_active_plane == p);
      wire pending_here = w_valid && (w_plane == p);

      reg [7:0] plane_ok;

      always @* begin
        plane_ok = 8'hFF;
        if (job_live) begin
          plane_ok[0] = load_rel == rel_of(active_here ? active_pos : next_burst);
          plane_ok[1] = load_rel == (pending_here ? rel_next(w_shadow, bytes, stride_bytes) :
              rel_of(due_pos[p]));
          plane_ok[2] = due_addr[p] == row_start[p] + {26'd0, next_col[p]};
          plane_ok[3] = (next_col[p] == 0) || (due_addr[p][2:0] == 3'd0);
          plane_ok[4] = {26'd0, next_col[p]} < bytes;
          plane_ok[5] = ((p != 0) || !row_start[p][0]) && pos_small(due_pos[p]);
          // the beat the W loader takes next is already buffered
          plane_ok[6] = !active_here || (beat_count != 0);
        end
      end

      wire [19:0] chain_ok = {link_ok[5], link_ok[3:1], job_live ? {queue_ok, burst_ok} : 16'hFFFF};
      wire due_ok = link_ok[4];
    end
  endgenerate

  // RESPONDER QUEUE AGAINST THE QUEUES OF EACH ID
  reg [2:0] aw_queue_slot[0:QUEUE_DEPTH-1];  // slot in the queue of its ID

  always @(posedge clk) begin
    if (rst_n && aw_take) begin
      aw_queue_slot[aw_wr_ptr] <= m_axi_awid[0] ? g_chk[1].id_wr : g_chk[0].id_wr;
    end
  end

  reg [QUEUE_DEPTH+1:0] id_link_ok;
  reg [2:0] seen[0:1];
  reg [2:0] link_index;
  reg [2:0] link_slot;
  reg [AW_ENTRY_W-1:0] link_entry;
  reg [BEAT_W-1:0] link_beat;
  reg [3:0] link_len;
  integer m;

  always @* begin
    id_link_ok = {(QUEUE_DEPTH + 2) {1'b1}};
    seen[0] = 3'd0;
    seen[1] = 3'd0;
    for (m = 0; m < QUEUE_DEPTH; m = m + 1) begin
      link_index = aw_rd_ptr + m[2:0];
      link_entry = aw_queue[link_index];
      link_slot = aw_queue_slot[link_index];
      link_beat = link_entry[AW_ENTRY_W-1] ? g_chk[1].id_beat[link_slot] : g_chk[0].id_beat[link_slot];
      link_len = link_entry[AW_ENTRY_W-1] ? g_chk[1].id_len[link_slot] : g_chk[0].id_len[link_slot];
      if (rst_n && (m < aw_count)) begin
        id_link_ok[m] = (link_slot == (link_entry[AW_ENTRY_W-1] ? g_chk[1].id_rd : g_chk[0].id_rd) +
            seen[link_entry[AW_ENTRY_W-1]]) && (link_len == link_entry[3:0]) &&
            (link_beat == link_entry[ADDR_W+3:7]) && (link_entry[6:4] == 3'd0);
        seen[link_entry[AW_ENTRY_W-1]] = seen[link_entry[AW_ENTRY_W-1]] + 1'b1;
      end
    end
    if (rst_n) begin
      id_link_ok[QUEUE_DEPTH] = ({1'b0, g_chk[0].id_count} == queued[0]) &&
          ({1'b0, g_chk[1].id_count} == queued[1]);
      id_link_ok[QUEUE_DEPTH+1] = (g_chk[0].id_wr == g_chk[0].id_rd + g_chk[0].id_count[2:0]) &&
          (g_chk[1].id_wr == g_chk[1].id_rd + g_chk[1].id_count[2:0]);
    end
  end

  // CHECK SHARES
  // The checks are split into groups in layers. With WR_FORMAL_SHARE set, a
  // run asserts its own group and assumes every group one cycle earlier and the
  // groups of lower layers in the same cycle. A check that fails first at some
  // cycle, in its lowest layer, is then caught by the run of its group, so the
  // runs together prove every group.
  localparam GROUPS = 13;
  localparam [3*GROUPS-1:0] LAYER = {
    3'd3, 3'd2, 3'd2, 3'd2, 3'd1, 3'd1, 3'd1, 3'd1, 3'd1, 3'd1, 3'd1, 3'd0, 3'd0
  };
  // groups each run assumes besides its own
  localparam [GROUPS*GROUPS-1:0] NEEDS = {
    13'b0111111111111, 13'b0011011001111, 13'b0000000001001, 13'b0000000000101,
    13'b0000011111111, 13'b0000100101011, 13'b0000100010111, 13'b0000000000011,
    13'b0000000000011, 13'b0000000000001, 13'b0000000000001, 13'b0000000000001,
    13'b0000000000000
  };
  wire [GROUPS-1:0] group_ok = {
    &spec_ok,
    w_pick_ok,
    &{g_chk[1].slot_pick_ok, g_chk[1].pack_pick_ok},
    &{g_chk[0].slot_pick_ok, g_chk[0].pack_pick_ok},
    &wreg_ok,
    &{g_chk[1].due_ok, g_chk[1].plane_ok},
    &{g_chk[0].due_ok, g_chk[0].plane_ok},
    &g_chk[1].chain_ok,
    &g_chk[0].chain_ok,
    &{g_chk[1].slot_ok, g_chk[1].pack_tail_ok},
    &{g_chk[0].slot_ok, g_chk[0].pack_tail_ok},
    &{unit_ok[39:12], order_fifo_ok, id_link_ok},
    &{unit_ok[11:0], g_chk[1].pack_ok, g_chk[0].pack_ok}
  };
  reg [GROUPS-1:0] group_held = {GROUPS{1'b1}};

  always @(posedge clk) begin
    group_held <= group_ok;
  end

  integer g;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
`ifdef WR_FORMAL_SHARE
      if (g == `WR_FORMAL_SHARE) begin
        assert (group_ok[g]);
      end else if (NEEDS[GROUPS*`WR_FORMAL_SHARE+g]) begin
        assume (group_held[g]);
        if (LAYER[3*g+:3] < LAYER[3*`WR_FORMAL_SHARE+:3]) assume (group_ok[g]);
      end
`else
      assert (group_ok[g]);
`endif
    end
  end

  // SHADOW OF THE AW AND W REGISTERS
  always @(posedge clk) begin
    if (aw_load) begin
      aw_shadow_pos <= aw_load_plane ? g_chk[1].burst_pos[asg_wr.g_plane[1].u_bursts.rd_ptr_reg] :
          g_chk[0].burst_pos[asg_wr.g_plane[0].u_bursts.rd_ptr_reg];
    end
    if (w_load) begin
      w_shadow <= w_active_plane ? g_chk[1].load_rel : g_chk[0].load_rel;
    end
  end
`endif

endmodule

bind asg_wr asg_wr_formal #(.MAX_WIDTH(MAX_WIDTH)) u_formal (.*);
