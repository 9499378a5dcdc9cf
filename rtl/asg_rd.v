// AXI4 read manager for the left, right and grid clients.
`include "asg_defs.vh"

module asg_rd #(
    parameter L_WORDS = `ASG_RCACHE_RSP_WORDS,
    parameter R_WORDS = `ASG_RCACHE_RSP_WORDS,
    parameter G_WORDS = `ASG_WARP_RSP_WORDS
) (
    input wire clk,
    input wire rst_n,
    input wire job_stop,
    input wire job_clear,

    // AXI4 read address
    output wire [ `ASG_AXI_ID_W-1:0] m_axi_arid,
    output wire [   `ASG_ADDR_W-1:0] m_axi_araddr,
    output wire [`ASG_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire [               3:0] m_axi_arqos,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,

    // AXI4 read data
    input  wire [  `ASG_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`ASG_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // left image client
    input  wire                        s_req_l_valid,
    output wire                        s_req_l_ready,
    input  wire [     `ASG_ADDR_W-1:0] s_req_l_addr,
    input  wire [`ASG_REQ_BYTES_W-1:0] s_req_l_bytes,
    output wire                        m_rsp_l_valid,
    output wire [ `ASG_AXI_DATA_W-1:0] m_rsp_l_data,
    output wire                        m_rsp_l_last,
    input  wire                        s_rsp_l_credit,

    // right image client
    input  wire                        s_req_r_valid,
    output wire                        s_req_r_ready,
    input  wire [     `ASG_ADDR_W-1:0] s_req_r_addr,
    input  wire [`ASG_REQ_BYTES_W-1:0] s_req_r_bytes,
    output wire                        m_rsp_r_valid,
    output wire [ `ASG_AXI_DATA_W-1:0] m_rsp_r_data,
    output wire                        m_rsp_r_last,
    input  wire                        s_rsp_r_credit,

    // grid client
    input  wire                        s_req_g_valid,
    output wire                        s_req_g_ready,
    input  wire [     `ASG_ADDR_W-1:0] s_req_g_addr,
    input  wire [`ASG_REQ_BYTES_W-1:0] s_req_g_bytes,
    output wire                        m_rsp_g_valid,
    output wire [ `ASG_AXI_DATA_W-1:0] m_rsp_g_data,
    output wire                        m_rsp_g_last,
    input  wire                        s_rsp_g_credit,

    // status and events
    output wire rd_idle,
    output wire rd_empty,
    output wire rd_resp,
    output wire rd_bus_err,
    output wire rd_prot_err
);

  localparam CLIENTS = 3;
  localparam ADDR_W = `ASG_ADDR_W;
  localparam BEAT_W = `ASG_ADDR_W - 3;
  localparam DATA_W = `ASG_AXI_DATA_W;
  localparam ID_W = `ASG_AXI_ID_W;
  localparam LEN_W = 4;
  localparam WORDS_W = 5;
  localparam MAX_WORDS = (L_WORDS > R_WORDS) ? ((L_WORDS > G_WORDS) ? L_WORDS : G_WORDS) :
                         ((R_WORDS > G_WORDS) ? R_WORDS : G_WORDS);
  localparam CREDIT_BITS = $clog2(MAX_WORDS + 1);
  localparam CREDIT_W = (CREDIT_BITS > WORDS_W) ? CREDIT_BITS : WORDS_W + 1;
  localparam OUTST_W = 4;  // 0 to 8 bursts
  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;
  localparam TRACK_DEPTH = `ASG_AXI_OUTSTANDING;
  localparam TRACK_COUNT_W = 4;
  // tracker entry: len, first, last, extra, offset
  localparam TRACK_W = LEN_W + 3 + 3;

  // CLIENT BUSES
  wire [                 CLIENTS-1:0] req_valid;
  wire [                 CLIENTS-1:0] req_ready;
  wire [          CLIENTS*ADDR_W-1:0] req_addr;
  wire [CLIENTS*`ASG_REQ_BYTES_W-1:0] req_bytes;
  wire [                 CLIENTS-1:0] rsp_valid;
  wire [          CLIENTS*DATA_W-1:0] rsp_data;
  wire [                 CLIENTS-1:0] rsp_last;
  wire [                 CLIENTS-1:0] rsp_credit;

  assign req_valid     = {s_req_g_valid, s_req_r_valid, s_req_l_valid};
  assign req_addr      = {s_req_g_addr, s_req_r_addr, s_req_l_addr};
  assign req_bytes     = {s_req_g_bytes, s_req_r_bytes, s_req_l_bytes};
  assign rsp_credit    = {s_rsp_g_credit, s_rsp_r_credit, s_rsp_l_credit};
  assign s_req_l_ready = req_ready[0];
  assign s_req_r_ready = req_ready[1];
  assign s_req_g_ready = req_ready[2];
  assign m_rsp_l_valid = rsp_valid[0];
  assign m_rsp_r_valid = rsp_valid[1];
  assign m_rsp_g_valid = rsp_valid[2];
  assign m_rsp_l_data  = rsp_data[0*DATA_W+:DATA_W];
  assign m_rsp_r_data  = rsp_data[1*DATA_W+:DATA_W];
  assign m_rsp_g_data  = rsp_data[2*DATA_W+:DATA_W];
  assign m_rsp_l_last  = rsp_last[0];
  assign m_rsp_r_last  = rsp_last[1];
  assign m_rsp_g_last  = rsp_last[2];

  // BURST CANDIDATES
  wire [              CLIENTS-1:0] cand_valid;
  wire [              CLIENTS-1:0] cand_take;
  wire [       CLIENTS*BEAT_W-1:0] cand_beat;
  wire [        CLIENTS*LEN_W-1:0] cand_len;
  wire [      CLIENTS*WORDS_W-1:0] cand_words;
  wire [              CLIENTS-1:0] cand_first;
  wire [              CLIENTS-1:0] cand_last;
  wire [            CLIENTS*3-1:0] cand_offset;
  wire [              CLIENTS-1:0] cand_extra;

  wire [              CLIENTS-1:0] split_empty_next;

  // TRACKERS
  wire [              CLIENTS-1:0] track_push;
  wire [              CLIENTS-1:0] track_pop;
  wire [      CLIENTS*TRACK_W-1:0] track_head;
  wire [              CLIENTS-1:0] track_empty;
  // Full and count are unused. A tracker is as deep as the outstanding limit,
  // so it never overflows, which the FIFO checker confirms.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              CLIENTS-1:0] track_full;
  wire [CLIENTS*TRACK_COUNT_W-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PADDING OF EARLY-RETIRED BURSTS
  wire [              CLIENTS-1:0] pad_push;
  wire [              TRACK_W-1:0] pad_push_data;
  wire [              CLIENTS-1:0] pad_pop;
  wire [      CLIENTS*TRACK_W-1:0] pad_head;
  wire [              CLIENTS-1:0] pad_empty;
  wire [              CLIENTS-1:0] pad_busy;
  wire [              CLIENTS-1:0] pad_busy_next;
  reg  [              CLIENTS-1:0] pad_valid_reg;
  reg  [        CLIENTS*LEN_W-1:0] pad_len_reg;  // pad beats left minus one
  reg  [              CLIENTS-1:0] pad_first_reg;
  reg  [              CLIENTS-1:0] pad_last_reg;
  reg  [              CLIENTS-1:0] pad_extra_reg;
  reg  [            CLIENTS*3-1:0] pad_offset_reg;
  reg  [              CLIENTS-1:0] stop_reg;  // client saw an early RLAST this job
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              CLIENTS-1:0] pad_full;
  wire [CLIENTS*TRACK_COUNT_W-1:0] pad_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ROUTED BEATS
  reg  [              CLIENTS-1:0] beat_valid_reg;
  reg  [               DATA_W-1:0] beat_data_reg;
  reg  [                      2:0] beat_offset_reg;
  reg                              beat_head_reg;
  reg                              beat_tail_reg;
  reg                              beat_extra_reg;

  // AR REGISTER AND TRACKER WRITE
  reg                              ar_valid_reg;
  reg  [                 ID_W-1:0] ar_id_reg;
  reg  [               BEAT_W-1:0] ar_beat_reg;
  reg  [                LEN_W-1:0] ar_len_reg;
  reg  [              TRACK_W-1:0] ar_track_reg;
  reg                              push_valid_reg;
  reg  [                      1:0] push_client_reg;
  reg  [              TRACK_W-1:0] push_data_reg;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      localparam WORDS = (c == 0) ? L_WORDS : ((c == 1) ? R_WORDS : G_WORDS);

      asg_rd_split #(
          .MAX_WORDS(WORDS)
      ) u_split (
          .clk           (clk),
          .rst_n         (rst_n),
          .job_clear     (job_clear),
          .s_req_valid   (req_valid[c]),
          .s_req_ready   (req_ready[c]),
          .s_req_addr    (req_addr[c*ADDR_W+:ADDR_W]),
          .s_req_bytes   (req_bytes[c*`ASG_REQ_BYTES_W+:`ASG_REQ_BYTES_W]),
          .m_burst_valid (cand_valid[c]),
          .m_burst_ready (cand_take[c]),
          .m_burst_beat  (cand_beat[c*BEAT_W+:BEAT_W]),
          .m_burst_len   (cand_len[c*LEN_W+:LEN_W]),
          .m_burst_words (cand_words[c*WORDS_W+:WORDS_W]),
          .m_burst_first (cand_first[c]),
          .m_burst_last  (cand_last[c]),
          .m_burst_offset(cand_offset[c*3+:3]),
          .m_burst_extra (cand_extra[c]),
          .empty_next    (split_empty_next[c])
      );

      asg_fifo #(
          .WIDTH  (TRACK_W),
          .DEPTH  (TRACK_DEPTH),
          .COUNT_W(TRACK_COUNT_W)
      ) u_track (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (job_clear),
          .push     (track_push[c]),
          .push_data(push_data_reg),
          .pop      (track_pop[c]),
          .head_data(track_head[c*TRACK_W+:TRACK_W]),
          .empty    (track_empty[c]),
          .full     (track_full[c]),
          .count    (track_count[c*TRACK_COUNT_W+:TRACK_COUNT_W])
      );

      // Bursts still owing beats to the client, in tracker entry format. After
      // the first early RLAST the client gets no new burst, so at most the
      // outstanding limit of entries can wait here.
      asg_fifo #(
          .WIDTH  (TRACK_W),
          .DEPTH  (TRACK_DEPTH),
          .COUNT_W(TRACK_COUNT_W)
      ) u_pad (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (job_clear),
          .push     (pad_push[c]),
          .push_data(pad_push_data),
          .pop      (pad_pop[c]),
          .head_data(pad_head[c*TRACK_W+:TRACK_W]),
          .empty    (pad_empty[c]),
          .full     (pad_full[c]),
          .count    (pad_count[c*TRACK_COUNT_W+:TRACK_COUNT_W])
      );

      // A pad beat and a routed beat never meet, because a burst that starts
      // while the client is padding is itself padded.
      wire align_valid = beat_valid_reg[c] || pad_valid_reg[c];
      wire [DATA_W-1:0] align_data = pad_valid_reg[c] ? {DATA_W{1'b0}} : beat_data_reg;
      wire [2:0] align_offset = pad_valid_reg[c] ? pad_offset_reg[c*3+:3] : beat_offset_reg;
      wire align_head = pad_valid_reg[c] ? pad_first_reg[c] : beat_head_reg;
      wire                  align_tail = pad_valid_reg[c] ?
          (pad_last_reg[c] && (pad_len_reg[c*LEN_W+:LEN_W] == {LEN_W{1'b0}})) : beat_tail_reg;
      wire align_extra = pad_valid_reg[c] ? pad_extra_reg[c] : beat_extra_reg;

      asg_rd_align u_align (
          .clk          (clk),
          .rst_n        (rst_n),
          .job_clear    (job_clear),
          .s_beat_valid (align_valid),
          .s_beat_data  (align_data),
          .s_beat_offset(align_offset),
          .s_beat_head  (align_head),
          .s_beat_tail  (align_tail),
          .s_beat_extra (align_extra),
          .m_rsp_valid  (rsp_valid[c]),
          .m_rsp_data   (rsp_data[c*DATA_W+:DATA_W]),
          .m_rsp_last   (rsp_last[c])
      );
    end
  endgenerate

  // CREDITS AND ARBITRATION
  localparam [CLIENTS*CREDIT_W-1:0] CREDIT_FULL = {
    G_WORDS[CREDIT_W-1:0], R_WORDS[CREDIT_W-1:0], L_WORDS[CREDIT_W-1:0]
  };
  reg  [CLIENTS*CREDIT_W-1:0] credit_reg;
  reg  [CLIENTS*CREDIT_W-1:0] credit_next;
  reg  [         CLIENTS-1:0] eligible;
  reg  [         CLIENTS-1:0] grant;
  reg  [                 1:0] grant_index;
  reg  [                 1:0] rr_reg;  // client granted last
  reg  [         OUTST_W-1:0] outst_reg;
  reg  [         OUTST_W-1:0] outst_next;
  wire                        ar_free;
  wire                        ar_load;
  wire                        retire;

  always @(*) begin : eligible_scan
    integer i;
    for (i = 0; i < CLIENTS; i = i + 1) begin
      eligible[i] = cand_valid[i] && !stop_reg[i] &&
          ({{(CREDIT_W - WORDS_W) {1'b0}}, cand_words[i*WORDS_W+:WORDS_W]} <=
           credit_reg[i*CREDIT_W+:CREDIT_W]);
    end
  end

  assign ar_free = !ar_valid_reg || m_axi_arready;
  assign ar_load = ar_free && !job_stop && (outst_reg < OUTST_MAX[OUTST_W-1:0]) && (eligible != 0);

  // Round robin, starting after the client granted last.
  always @(*) begin
    grant_index = 2'd0;
    case (rr_reg)
      2'd0: begin
        if (eligible[1]) grant_index = 2'd1;
        else if (eligible[2]) grant_index = 2'd2;
        else grant_index = 2'd0;
      end
      2'd1: begin
        if (eligible[2]) grant_index = 2'd2;
        else if (eligible[0]) grant_index = 2'd0;
        else grant_index = 2'd1;
      end
      default: begin
        if (eligible[0]) grant_index = 2'd0;
        else if (eligible[1]) grant_index = 2'd1;
        else grant_index = 2'd2;
      end
    endcase
    grant = {CLIENTS{1'b0}};
    if (ar_load) begin
      grant[grant_index] = 1'b1;
    end
  end

  assign cand_take = grant;

  always @(*) begin : credit_update
    integer i;
    for (i = 0; i < CLIENTS; i = i + 1) begin
      credit_next[i*CREDIT_W+:CREDIT_W] = credit_reg[i*CREDIT_W+:CREDIT_W]
          - (grant[i] ? {{(CREDIT_W - WORDS_W) {1'b0}}, cand_words[i*WORDS_W+:WORDS_W]} :
                        {CREDIT_W{1'b0}})
          + {{(CREDIT_W - 1) {1'b0}}, rsp_credit[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      credit_reg <= CREDIT_FULL;
      rr_reg     <= 2'd2;
    end else begin
      credit_reg <= credit_next;
      if (ar_load) begin
        rr_reg <= grant_index;
      end
    end
  end

  // AR REGISTER
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  // GRANTED BURST
  reg [BEAT_W-1:0] grant_beat;
  reg [ LEN_W-1:0] grant_len;
  reg              grant_first;
  reg              grant_last;
  reg              grant_extra;
  reg [       2:0] grant_offset;

  always @(*) begin : grant_select
    integer i;
    grant_beat   = {BEAT_W{1'b0}};
    grant_len    = {LEN_W{1'b0}};
    grant_first  = 1'b0;
    grant_last   = 1'b0;
    grant_extra  = 1'b0;
    grant_offset = 3'd0;
    for (i = 0; i < CLIENTS; i = i + 1) begin
      if (grant_index == i[1:0]) begin
        grant_beat   = cand_beat[i*BEAT_W+:BEAT_W];
        grant_len    = cand_len[i*LEN_W+:LEN_W];
        grant_first  = cand_first[i];
        grant_last   = cand_last[i];
        grant_extra  = cand_extra[i];
        grant_offset = cand_offset[i*3+:3];
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg    <= {{(ID_W - 2) {1'b0}}, grant_index};
      ar_beat_reg  <= grant_beat;
      ar_len_reg   <= grant_len;
      ar_track_reg <= {grant_len, grant_first, grant_last, grant_extra, grant_offset};
    end
  end

  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = {ar_beat_reg, 3'b000};
  assign m_axi_arlen   = {{(`ASG_AXI_LEN_W - LEN_W) {1'b0}}, ar_len_reg};
  assign m_axi_arsize  = `ASG_AXI_SIZE_8B;
  assign m_axi_arburst = `ASG_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = `ASG_AXI_CACHE;
  assign m_axi_arprot  = `ASG_AXI_PROT;
  assign m_axi_arqos   = 4'd0;
  assign m_axi_arvalid = ar_valid_reg;

  // TRACKER WRITE
  // The entry is written in the cycle after the AR handshake. A beat taken at
  // the handshake edge is classified before the entry exists, so it is stray,
  // as is any beat of a burst still waiting in the AR register.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= ar_valid_reg && m_axi_arready;
    end
  end

  always @(posedge clk) begin
    if (ar_valid_reg && m_axi_arready) begin
      push_client_reg <= ar_id_reg[1:0];
      push_data_reg   <= ar_track_reg;
    end
  end

  assign track_push = push_valid_reg ? ({{(CLIENTS - 1) {1'b0}}, 1'b1} << push_client_reg) :
      {CLIENTS{1'b0}};

  // OUTSTANDING COUNT
  // Counted from the AR register load to the retiring beat.
  always @(*) begin
    outst_next = outst_reg;
    if (ar_load && !retire) begin
      outst_next = outst_reg + 1'b1;
    end else if (retire && !ar_load) begin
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

  // R INPUT REGISTER
  reg              r_valid_reg;
  reg [  ID_W-1:0] r_id_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg [       1:0] r_resp_reg;
  reg              r_last_reg;

  // RREADY rises as reset ends and stays high: a burst is issued only with room
  // for every beat it brings.
  reg              rready_reg;

  always @(posedge clk) begin
    rready_reg <= rst_n;
  end

  assign m_axi_rready = rready_reg;

  // Not cleared by job_clear: a beat taken in the clear cycle is still
  // classified, as stray.
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
      r_last_reg <= m_axi_rlast;
    end
  end

  // CLASSIFICATION
  reg  [CLIENTS*LEN_W-1:0] beat_cnt_reg;  // beats received of the oldest burst
  reg  [      CLIENTS-1:0] r_sel;  // client of the beat, none for an unknown ID
  reg  [      TRACK_W-1:0] head;
  reg  [        LEN_W-1:0] head_cnt;
  reg                      head_empty;
  wire [        LEN_W-1:0] head_len;
  wire                     head_first;
  wire                     head_last;
  wire                     head_extra;
  wire [              2:0] head_offset;
  wire                     stray;
  wire                     final_beat;
  wire                     resp_exokay;
  wire                     resp_error;
  wire                     prot_err;
  wire                     bus_err;
  wire                     early;
  wire                     busy_sel;
  reg  [      CLIENTS-1:0] zero_burst_reg;  // the client's current burst is padded
  wire                     zero_sel;
  wire                     zero_beat;

  // An unknown ID selects no client and finds an empty tracker.
  always @(*) begin : head_select
    integer k;
    head       = {TRACK_W{1'b0}};
    head_cnt   = {LEN_W{1'b0}};
    head_empty = 1'b1;
    for (k = 0; k < CLIENTS; k = k + 1) begin
      r_sel[k] = (r_id_reg == k[ID_W-1:0]);
      if (r_sel[k]) begin
        head       = track_head[k*TRACK_W+:TRACK_W];
        head_cnt   = beat_cnt_reg[k*LEN_W+:LEN_W];
        head_empty = track_empty[k];
      end
    end
  end

  assign {head_len, head_first, head_last, head_extra, head_offset} = head;

  assign stray = head_empty;
  assign final_beat = (head_cnt == head_len);
  assign resp_exokay = (r_resp_reg == `ASG_AXI_RESP_EXOKAY);
  assign resp_error = r_resp_reg[1];

  // The first matching rule decides, so a beat counts once.
  assign prot_err = stray || resp_exokay || (r_last_reg != final_beat);
  assign bus_err = !prot_err && resp_error;

  assign retire = r_valid_reg && !stray && (final_beat || r_last_reg);
  assign track_pop = retire ? r_sel : {CLIENTS{1'b0}};

  // PADDED BURSTS
  // A burst whose first beat arrives while its client still owes pad beats
  // is delivered as zero beats after them, because RREADY is never held low
  // and the beats have nowhere to wait. An early RLAST leaves the rest of its
  // burst owed, and a padded burst is owed whole.
  assign early = r_valid_reg && !stray && r_last_reg && !final_beat;
  assign busy_sel = |(r_sel & pad_busy);
  assign zero_sel = |(r_sel & zero_burst_reg);
  assign zero_beat = (head_cnt == {LEN_W{1'b0}}) ? busy_sel : zero_sel;
  assign pad_push = (retire && (zero_beat || early)) ? r_sel : {CLIENTS{1'b0}};
  assign pad_push_data = zero_beat ? head :
      {head_len - head_cnt - 1'b1, 1'b0, head_last, head_extra, head_offset};

  genvar t;
  generate
    for (t = 0; t < CLIENTS; t = t + 1) begin : g_count
      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          beat_cnt_reg[t*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
        end else if (r_valid_reg && r_sel[t] && !stray) begin
          if (retire) begin
            beat_cnt_reg[t*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
          end else begin
            beat_cnt_reg[t*LEN_W+:LEN_W] <= head_cnt + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          zero_burst_reg[t] <= 1'b0;
          stop_reg[t]       <= 1'b0;
        end else if (r_valid_reg && r_sel[t] && !stray) begin
          zero_burst_reg[t] <= zero_beat && !retire;
          if (early) begin
            stop_reg[t] <= 1'b1;
          end
        end
      end

      // PAD BEATS
      // An entry is replayed as zero beats with its own flags, one per cycle.
      wire pad_done = !pad_valid_reg[t] || (pad_len_reg[t*LEN_W+:LEN_W] == {LEN_W{1'b0}});
      assign pad_pop[t] = pad_done && !pad_empty[t];
      assign pad_busy[t] = pad_valid_reg[t] || !pad_empty[t];
      assign pad_busy_next[t] = !pad_done || !pad_empty[t] || pad_push[t];

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          pad_valid_reg[t] <= 1'b0;
        end else if (pad_done) begin
          pad_valid_reg[t] <= !pad_empty[t];
        end
      end

      always @(posedge clk) begin
        if (pad_pop[t]) begin
          {pad_len_reg[t*LEN_W+:LEN_W], pad_first_reg[t], pad_last_reg[t], pad_extra_reg[t],
           pad_offset_reg[t*3+:3]} <= pad_head[t*TRACK_W+:TRACK_W];
        end else if (pad_valid_reg[t]) begin
          pad_len_reg[t*LEN_W+:LEN_W] <= pad_len_reg[t*LEN_W+:LEN_W] - 1'b1;
          pad_first_reg[t]            <= 1'b0;
        end
      end
    end
  endgenerate

  // ROUTED BEAT AND EVENT REGISTERS
  reg resp_reg;
  reg bus_err_reg;
  reg prot_err_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      beat_valid_reg <= {CLIENTS{1'b0}};
    end else if (r_valid_reg && !stray && !zero_beat) begin
      beat_valid_reg <= r_sel;
    end else begin
      beat_valid_reg <= {CLIENTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (r_valid_reg && !stray) begin
      beat_data_reg   <= r_data_reg;
      beat_offset_reg <= head_offset;
      beat_head_reg   <= head_first && (head_cnt == {LEN_W{1'b0}});
      beat_tail_reg   <= head_last && final_beat;
      beat_extra_reg  <= head_extra;
    end
  end

  // Event pulses are not cleared by job_clear, so the counters see every beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      resp_reg     <= 1'b0;
      bus_err_reg  <= 1'b0;
      prot_err_reg <= 1'b0;
    end else begin
      resp_reg     <= r_valid_reg;
      bus_err_reg  <= r_valid_reg && bus_err;
      prot_err_reg <= r_valid_reg && prot_err;
    end
  end

  assign rd_resp     = resp_reg;
  assign rd_bus_err  = bus_err_reg;
  assign rd_prot_err = prot_err_reg;

  // IDLE FLAG
  // The flag is registered from the next state, so that it always equals the
  // idle condition of the current state. A flag one cycle late would read idle
  // in the first drain cycle after a last AR load, and the job could clear
  // with that AR still waiting. Padding stays busy up to the last beat of its
  // last entry.
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= (outst_next == {OUTST_W{1'b0}}) && (pad_busy_next == {CLIENTS{1'b0}});
    end
  end

  assign rd_idle = idle_reg;

  // EMPTY FLAG
  // High when, on top of rd_idle, no splitter holds a request or a burst and
  // every client has its whole credit back, so no word is on its way to a
  // client or held in one. A pass changeover waits for it, because the
  // clients are cleared between passes and asg_rd is not: a word still in the
  // beat or realignment registers at rd_idle would reach the next pass, and
  // its credit would be lost.
  reg empty_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      empty_reg <= 1'b1;
    end else begin
      empty_reg <= (outst_next == {OUTST_W{1'b0}}) && (pad_busy_next == {CLIENTS{1'b0}})
                   && (credit_next == CREDIT_FULL) && (&split_empty_next);
    end
  end

  assign rd_empty = empty_reg;

endmodule
