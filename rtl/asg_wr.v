// AXI4 write manager for the disparity and confidence planes.
`include "asg_defs.vh"

module asg_wr #(
    parameter MAX_WIDTH = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire job_start,
    input wire job_stop,
    input wire job_clear,

    // active parameters
    input wire [  `ASG_ADDR_W-1:0] par_disp_addr,
    input wire [  `ASG_ADDR_W-1:0] par_conf_addr,
    input wire [`ASG_STRIDE_W-1:0] par_disp_stride,
    input wire [`ASG_STRIDE_W-1:0] par_conf_stride,
    // Only the bits up to MAX_WIDTH are used, as SUBMIT refuses wider jobs.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `ASG_WIDTH_W-1:0] par_width,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    // Core columns of the pass. Only the bits up to MAX_WIDTH are used, as
    // the core lies inside the pass.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `ASG_COL_W-1:0] par_core_first,
    input wire [ `ASG_WIDTH_W-1:0] par_core_width,
    /* verilator lint_on UNUSEDSIGNAL */

    // output pixels
    input  wire                   s_out_valid,
    output wire                   s_out_ready,
    input  wire [`ASG_DISP_W-1:0] s_out_disp,
    input  wire [`ASG_CONF_W-1:0] s_out_conf,
    // The markers are checked by the bound checker against the pixel counts.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   s_out_eol,
    input  wire                   s_out_eof,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4 write address
    output wire [ `ASG_AXI_ID_W-1:0] m_axi_awid,
    output wire [   `ASG_ADDR_W-1:0] m_axi_awaddr,
    output wire [`ASG_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire [               3:0] m_axi_awqos,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,

    // AXI4 write data
    output wire [`ASG_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ASG_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,

    // AXI4 write response
    input  wire [`ASG_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,

    // status and events
    output wire wr_done,
    output wire wr_pass_done,
    output wire wr_idle,
    output wire wr_resp,
    output wire wr_bus_err,
    output wire wr_prot_err,
    output wire wr_removed
);

  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam Y_W = `ASG_HEIGHT_W;
  localparam BEAT_W = `ASG_ADDR_W - 3;
  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam STRB_W = `ASG_AXI_STRB_W;
  localparam ID_W = `ASG_AXI_ID_W;
  localparam LEN_W = 4;
  localparam PLANES = 2;
  localparam PLANE_DISP = 0;
  localparam PLANE_CONF = 1;
  localparam BEAT_DEPTH = 32;  // beats buffered per plane, two full bursts
  localparam BEAT_COUNT_W = 6;
  localparam BURST_DEPTH = 8;  // closed bursts waiting for AW per plane
  localparam BURST_COUNT_W = 4;
  localparam ORDER_DEPTH = 8;  // issued bursts waiting for their W beats
  localparam ORDER_COUNT_W = 4;
  localparam OUTST_W = 4;
  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;
  localparam BEAT_ENTRY_W = DATA_W + STRB_W;
  localparam BURST_ENTRY_W = 1 + BEAT_W + LEN_W;  // pass tag, first beat, length
  localparam ORDER_ENTRY_W = 1 + LEN_W;

  // PIXEL COUNTERS
  reg                             run_reg;  // pass started, pixels still expected
  reg                             started_reg;  // a pass started since the clear
  reg  [                 X_W-1:0] x_reg;
  reg  [                 Y_W-1:0] y_reg;
  reg  [                 X_W-1:0] x_last_reg;
  reg  [                 Y_W-1:0] y_last_reg;
  reg  [                 X_W-1:0] core_lo_reg;  // first and last core column of the pass
  reg  [                 X_W-1:0] core_hi_reg;
  wire                            pix_take;
  wire                            row_end;
  wire                            frame_end;
  wire                            in_core;
  wire                            core_ready;
  wire                            core_take;
  wire                            core_end;

  // BUFFERS
  wire [              PLANES-1:0] beat_push;
  wire [ PLANES*BEAT_ENTRY_W-1:0] beat_entry;
  wire [              PLANES-1:0] beat_pop;
  wire [ PLANES*BEAT_ENTRY_W-1:0] beat_head;
  wire [              PLANES-1:0] beat_full;
  wire [              PLANES-1:0] burst_push;
  wire [PLANES*BURST_ENTRY_W-1:0] burst_entry;
  wire [              PLANES-1:0] burst_pop;
  wire [PLANES*BURST_ENTRY_W-1:0] burst_head;
  wire [              PLANES-1:0] burst_empty;
  wire [              PLANES-1:0] burst_full;
  // Unused flags and counts. A W beat is taken only from a burst whose beats
  // are all buffered, which the FIFO checker confirms.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              PLANES-1:0] beat_empty;
  wire [ PLANES*BEAT_COUNT_W-1:0] beat_count;
  wire [PLANES*BURST_COUNT_W-1:0] burst_count;
  wire [       ORDER_COUNT_W-1:0] order_count;
  wire                            order_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pix_take = s_out_valid && s_out_ready;
  assign row_end = (x_reg == x_last_reg);
  assign frame_end = row_end && (y_reg == y_last_reg);

  // Pixels outside the core columns are accepted and dropped. The core test
  // uses registers only, so s_out_valid still meets a single gate.
  assign in_core = (x_reg >= core_lo_reg) && (x_reg <= core_hi_reg);
  assign core_ready = s_out_ready && in_core;
  assign core_take = s_out_valid && core_ready;
  assign core_end = (x_reg == core_hi_reg);

  // A pixel can close one beat and one burst of each plane.
  assign s_out_ready = run_reg && (beat_full == {PLANES{1'b0}}) && (burst_full == {PLANES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      run_reg     <= 1'b0;
      x_reg       <= {X_W{1'b0}};
      y_reg       <= {Y_W{1'b0}};
      x_last_reg  <= {X_W{1'b0}};
      y_last_reg  <= {Y_W{1'b0}};
      core_lo_reg <= {X_W{1'b0}};
      core_hi_reg <= {X_W{1'b0}};
    end else if (job_start) begin
      run_reg     <= 1'b1;
      x_reg       <= {X_W{1'b0}};
      y_reg       <= {Y_W{1'b0}};
      x_last_reg  <= par_width[X_W-1:0] - 1'b1;
      y_last_reg  <= par_height - 1'b1;
      core_lo_reg <= par_core_first[X_W-1:0];
      core_hi_reg <= par_core_first[X_W-1:0] + par_core_width[X_W-1:0] - 1'b1;
    end else if (pix_take) begin
      if (row_end) begin
        x_reg <= {X_W{1'b0}};
        y_reg <= y_reg + 1'b1;
      end else begin
        x_reg <= x_reg + 1'b1;
      end
      if (frame_end) begin
        run_reg <= 1'b0;
      end
    end
  end

  // PASS TAGS
  // Bursts carry the parity of their pass. AW takes only bursts of the oldest
  // pass still buffered, so a burst of a pass never overtakes one of the pass
  // before on the other plane. wr_pass_done waits until no burst of an older
  // pass is buffered, so at most two passes share the buffers.
  reg               pass_tag_reg;  // pass of the packers
  reg               aw_tag_reg;  // oldest pass with bursts buffered
  wire [PLANES-1:0] burst_ready;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      pass_tag_reg <= 1'b0;
      aw_tag_reg   <= 1'b0;
    end else begin
      if (job_start && started_reg) begin
        pass_tag_reg <= !pass_tag_reg;
      end
      // Every burst of the older pass is buffered before the next pass starts,
      // so none is left once no buffer head carries its tag.
      if ((aw_tag_reg != pass_tag_reg) && (burst_ready == {PLANES{1'b0}})) begin
        aw_tag_reg <= pass_tag_reg;
      end
    end
  end

  // PACKERS AND BUFFERS
  genvar p;
  generate
    for (p = 0; p < PLANES; p = p + 1) begin : g_plane
      wire [BEAT_W-1:0] burst_beat;
      wire [ LEN_W-1:0] burst_len;
      wire [DATA_W-1:0] pack_data;
      wire [STRB_W-1:0] pack_strb;

      if (p == PLANE_DISP) begin : g_disp
        asg_wr_pack #(
            .PIXEL_BYTES(2)
        ) u_pack (
            .clk          (clk),
            .rst_n        (rst_n),
            .job_start    (job_start),
            .job_clear    (job_clear),
            .par_addr     (par_disp_addr),
            .par_stride   (par_disp_stride),
            .s_pix_valid  (core_take),
            .s_pix_data   (s_out_disp),
            .s_pix_eol    (core_end),
            .m_beat_valid (beat_push[p]),
            .m_beat_data  (pack_data),
            .m_beat_strb  (pack_strb),
            .m_burst_valid(burst_push[p]),
            .m_burst_beat (burst_beat),
            .m_burst_len  (burst_len)
        );
      end else begin : g_conf
        asg_wr_pack #(
            .PIXEL_BYTES(1)
        ) u_pack (
            .clk          (clk),
            .rst_n        (rst_n),
            .job_start    (job_start),
            .job_clear    (job_clear),
            .par_addr     (par_conf_addr),
            .par_stride   (par_conf_stride),
            .s_pix_valid  (core_take),
            .s_pix_data   (s_out_conf),
            .s_pix_eol    (core_end),
            .m_beat_valid (beat_push[p]),
            .m_beat_data  (pack_data),
            .m_beat_strb  (pack_strb),
            .m_burst_valid(burst_push[p]),
            .m_burst_beat (burst_beat),
            .m_burst_len  (burst_len)
        );
      end

      assign beat_entry[p*BEAT_ENTRY_W+:BEAT_ENTRY_W] = {pack_strb, pack_data};
      assign burst_entry[p*BURST_ENTRY_W+:BURST_ENTRY_W] = {pass_tag_reg, burst_beat, burst_len};
      assign burst_ready[p] = !burst_empty[p] && (burst_head[(p+1)*BURST_ENTRY_W-1] == aw_tag_reg);

      asg_fifo #(
          .WIDTH  (BEAT_ENTRY_W),
          .DEPTH  (BEAT_DEPTH),
          .COUNT_W(BEAT_COUNT_W)
      ) u_beats (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (job_clear),
          .push     (beat_push[p]),
          .push_data(beat_entry[p*BEAT_ENTRY_W+:BEAT_ENTRY_W]),
          .pop      (beat_pop[p]),
          .head_data(beat_head[p*BEAT_ENTRY_W+:BEAT_ENTRY_W]),
          .empty    (beat_empty[p]),
          .full     (beat_full[p]),
          .count    (beat_count[p*BEAT_COUNT_W+:BEAT_COUNT_W])
      );

      asg_fifo #(
          .WIDTH  (BURST_ENTRY_W),
          .DEPTH  (BURST_DEPTH),
          .COUNT_W(BURST_COUNT_W)
      ) u_bursts (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (job_clear),
          .push     (burst_push[p]),
          .push_data(burst_entry[p*BURST_ENTRY_W+:BURST_ENTRY_W]),
          .pop      (burst_pop[p]),
          .head_data(burst_head[p*BURST_ENTRY_W+:BURST_ENTRY_W]),
          .empty    (burst_empty[p]),
          .full     (burst_full[p]),
          .count    (burst_count[p*BURST_COUNT_W+:BURST_COUNT_W])
      );
    end
  endgenerate

  // AW ARBITRATION
  reg                aw_valid_reg;
  reg                aw_plane_reg;
  reg  [ BEAT_W-1:0] aw_beat_reg;
  reg  [  LEN_W-1:0] aw_len_reg;
  reg                rr_reg;  // plane issued last
  reg  [OUTST_W-1:0] outst_reg;
  reg  [OUTST_W-1:0] outst_next;
  wire               aw_load;
  wire               aw_plane;
  wire               aw_handshake;
  wire               b_retire;

  assign aw_load  = (!aw_valid_reg || m_axi_awready) && !job_stop &&
      (outst_reg < OUTST_MAX[OUTST_W-1:0]) && (burst_ready != {PLANES{1'b0}});
  // Alternate between the planes when both have a burst waiting.
  assign aw_plane = !burst_ready[PLANE_DISP] ? PLANE_CONF[0] :
      (!burst_ready[PLANE_CONF] ? PLANE_DISP[0] : !rr_reg);
  assign burst_pop = aw_load ? ({{(PLANES - 1) {1'b0}}, 1'b1} << aw_plane) : {PLANES{1'b0}};
  assign aw_handshake = aw_valid_reg && m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_valid_reg <= 1'b0;
      rr_reg       <= PLANE_CONF[0];
    end else if (aw_load) begin
      aw_valid_reg <= 1'b1;
      rr_reg       <= aw_plane;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_plane_reg <= aw_plane;
      {aw_beat_reg, aw_len_reg} <= burst_head[aw_plane*BURST_ENTRY_W+:BURST_ENTRY_W-1];
    end
  end

  assign m_axi_awid    = {{(ID_W - 1) {1'b0}}, aw_plane_reg};
  assign m_axi_awaddr  = {aw_beat_reg, 3'b000};
  assign m_axi_awlen   = {{(`ASG_AXI_LEN_W - LEN_W) {1'b0}}, aw_len_reg};
  assign m_axi_awsize  = `ASG_AXI_SIZE_8B;
  assign m_axi_awburst = `ASG_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = `ASG_AXI_CACHE;
  assign m_axi_awprot  = `ASG_AXI_PROT;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_awvalid = aw_valid_reg;

  // Counted from the AW register load to the B response.
  always @(*) begin
    outst_next = outst_reg;
    if (aw_load && !b_retire) begin
      outst_next = outst_reg + 1'b1;
    end else if (b_retire && !aw_load) begin
      outst_next = outst_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      outst_reg <= {OUTST_W{1'b0}};
    end else begin
      outst_reg <= outst_next;
    end
  end

  // W ORDER
  // W beats start after the AW handshake, in AW order.
  wire                     order_pop;
  wire [ORDER_ENTRY_W-1:0] order_head;
  wire                     order_empty;

  asg_fifo #(
      .WIDTH  (ORDER_ENTRY_W),
      .DEPTH  (ORDER_DEPTH),
      .COUNT_W(ORDER_COUNT_W)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .push     (aw_handshake),
      .push_data({aw_plane_reg, aw_len_reg}),
      .pop      (order_pop),
      .head_data(order_head),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  // W CHANNEL
  reg               w_active_reg;
  reg               w_plane_reg;
  reg  [ LEN_W-1:0] w_len_reg;
  reg  [ LEN_W-1:0] w_cnt_reg;
  reg               w_valid_reg;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [STRB_W-1:0] w_strb_reg;
  reg               w_last_reg;
  wire              w_take;
  wire              w_end;

  // Every beat of an issued burst is already buffered.
  assign w_take = w_active_reg && (!w_valid_reg || m_axi_wready);
  assign w_end = w_take && (w_cnt_reg == w_len_reg);
  assign order_pop = (!w_active_reg || w_end) && !order_empty;
  assign beat_pop = w_take ? ({{(PLANES - 1) {1'b0}}, 1'b1} << w_plane_reg) : {PLANES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      w_active_reg <= 1'b0;
      w_plane_reg  <= 1'b0;
      w_len_reg    <= {LEN_W{1'b0}};
      w_cnt_reg    <= {LEN_W{1'b0}};
    end else if (order_pop) begin
      w_active_reg <= 1'b1;
      {w_plane_reg, w_len_reg} <= order_head;
      w_cnt_reg <= {LEN_W{1'b0}};
    end else if (w_end) begin
      w_active_reg <= 1'b0;
    end else if (w_take) begin
      w_cnt_reg <= w_cnt_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      w_valid_reg <= 1'b0;
    end else if (w_take) begin
      w_valid_reg <= 1'b1;
    end else if (m_axi_wready) begin
      w_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      {w_strb_reg, w_data_reg} <= beat_head[w_plane_reg*BEAT_ENTRY_W+:BEAT_ENTRY_W];
      w_last_reg <= (w_cnt_reg == w_len_reg);
    end
  end

  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;
  assign m_axi_wvalid = w_valid_reg;

  // B INPUT REGISTER
  reg            b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg [     1:0] b_resp_reg;

  // BREADY rises as reset ends and stays high, so every response is taken.
  reg            bready_reg;

  always @(posedge clk) begin
    bready_reg <= rst_n;
  end

  assign m_axi_bready = bready_reg;

  // Not cleared by job_clear: a response taken in the clear cycle is still
  // classified, as stray.
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid && bready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  // B CLASSIFICATION
  // Per-ID counts of issued bursts rise in the cycle after the AW handshake,
  // so a response taken at the handshake edge is stray.
  reg  [PLANES*OUTST_W-1:0] id_cnt_reg;
  reg                       aw_done_reg;
  reg                       aw_done_plane_reg;
  wire                      b_plane;
  wire                      b_stray;
  wire                      b_prot;
  wire                      b_bus;
  wire [        PLANES-1:0] id_inc;
  wire [        PLANES-1:0] id_dec;

  assign b_plane = b_id_reg[0];
  assign b_stray = (b_id_reg[ID_W-1:1] != {(ID_W - 1) {1'b0}}) ||
      (id_cnt_reg[b_plane*OUTST_W+:OUTST_W] == {OUTST_W{1'b0}});
  assign b_prot = b_stray || (b_resp_reg == `ASG_AXI_RESP_EXOKAY);
  assign b_bus = !b_prot && b_resp_reg[1];
  assign b_retire = b_valid_reg && !b_stray;

  assign id_inc = aw_done_reg ? ({{(PLANES - 1) {1'b0}}, 1'b1} << aw_done_plane_reg) :
      {PLANES{1'b0}};
  assign id_dec = b_retire ? ({{(PLANES - 1) {1'b0}}, 1'b1} << b_plane) : {PLANES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_done_reg       <= 1'b0;
      aw_done_plane_reg <= 1'b0;
    end else begin
      aw_done_reg       <= aw_handshake;
      aw_done_plane_reg <= aw_plane_reg;
    end
  end

  always @(posedge clk) begin : id_count
    integer i;
    if (!rst_n || job_clear) begin
      id_cnt_reg <= {(PLANES * OUTST_W) {1'b0}};
    end else begin
      for (i = 0; i < PLANES; i = i + 1) begin
        if (id_inc[i] && !id_dec[i]) begin
          id_cnt_reg[i*OUTST_W+:OUTST_W] <= id_cnt_reg[i*OUTST_W+:OUTST_W] + 1'b1;
        end else if (id_dec[i] && !id_inc[i]) begin
          id_cnt_reg[i*OUTST_W+:OUTST_W] <= id_cnt_reg[i*OUTST_W+:OUTST_W] - 1'b1;
        end
      end
    end
  end

  // EVENTS
  // Event pulses are not cleared by job_clear, so the counters see every response.
  reg resp_reg;
  reg bus_err_reg;
  reg prot_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_reg     <= 1'b0;
      bus_err_reg  <= 1'b0;
      prot_err_reg <= 1'b0;
    end else begin
      resp_reg     <= b_valid_reg;
      bus_err_reg  <= b_valid_reg && b_bus;
      prot_err_reg <= b_valid_reg && b_prot;
    end
  end

  assign wr_resp     = resp_reg;
  assign wr_bus_err  = bus_err_reg;
  assign wr_prot_err = prot_err_reg;

  // DONE AND IDLE
  // Done waits for the last OKAY response. An error response in the job holds
  // it low, because that job ends with an error status.
  reg  error_reg;
  reg  done_reg;
  reg  idle_reg;
  wire w_busy;
  wire w_busy_next;
  wire done_next;

  assign w_busy = w_active_reg || w_valid_reg || !order_empty;
  // An active burst still has its last beat to put in the W register, and a
  // queued burst becomes active.
  assign w_busy_next = w_active_reg || !order_empty || aw_handshake ||
      (w_valid_reg && !m_axi_wready);
  assign done_next = started_reg && !run_reg && !job_start && !error_reg &&
      (burst_empty == {PLANES{1'b1}}) && !aw_valid_reg && !w_busy && (outst_reg == {OUTST_W{1'b0}});

  // The idle flag is registered from the next state, so that it always equals
  // the idle condition of the current state. A flag one cycle late would read
  // idle in the first drain cycle after a last AW load, and the job could
  // clear with that AW still waiting.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= (outst_next == {OUTST_W{1'b0}}) && !w_busy_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      started_reg <= 1'b0;
      error_reg   <= 1'b0;
      done_reg    <= 1'b0;
    end else begin
      // An error of an earlier pass holds for the rest of the job.
      if (job_start) begin
        started_reg <= 1'b1;
      end
      if (job_start && !started_reg) begin
        error_reg <= 1'b0;
      end else if (b_valid_reg && (b_prot || b_bus)) begin
        error_reg <= 1'b1;
      end
      done_reg <= done_next;
    end
  end

  // PASS DONE
  // The last pixel of the pass closes the last beat and burst of both planes,
  // which carry their addresses, so from then on nothing reads the pass's
  // parameters.
  reg pass_done_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      pass_done_reg <= 1'b0;
    end else begin
      pass_done_reg <= started_reg && !run_reg && !job_start && (aw_tag_reg == pass_tag_reg);
    end
  end

  assign wr_pass_done = pass_done_reg;

  // REMOVED PIXELS
  reg removed_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      removed_reg <= 1'b0;
    end else begin
      removed_reg <= core_take && (s_out_disp == `ASG_DISP_INVALID) && s_out_conf[`ASG_CONF_VALID];
    end
  end

  assign wr_removed = removed_reg;

  assign wr_done = done_reg;
  assign wr_idle = idle_reg;

endmodule
