// Checker of the AXI read manager.
`include "asg_defs.vh"

module asg_rd_sva #(
    parameter L_WORDS  = 64,
    parameter R_WORDS  = 64,
    parameter G_WORDS  = 16,
    parameter CREDIT_W = 7
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  job_stop,
    input wire                  job_clear,
    input wire [           3:0] m_axi_arid,
    input wire [          31:0] m_axi_araddr,
    input wire [           7:0] m_axi_arlen,
    input wire [           2:0] m_axi_arsize,
    input wire [           1:0] m_axi_arburst,
    input wire                  m_axi_arlock,
    input wire [           3:0] m_axi_arcache,
    input wire [           2:0] m_axi_arprot,
    input wire [           3:0] m_axi_arqos,
    input wire                  m_axi_arvalid,
    input wire                  m_axi_arready,
    input wire                  m_axi_rvalid,
    input wire                  m_axi_rready,
    input wire                  s_req_l_valid,
    input wire                  s_req_l_ready,
    input wire [          31:0] s_req_l_addr,
    input wire [          12:0] s_req_l_bytes,
    input wire                  m_rsp_l_valid,
    input wire                  s_rsp_l_credit,
    input wire                  s_req_r_valid,
    input wire                  s_req_r_ready,
    input wire [          31:0] s_req_r_addr,
    input wire [          12:0] s_req_r_bytes,
    input wire                  m_rsp_r_valid,
    input wire                  s_rsp_r_credit,
    input wire                  s_req_g_valid,
    input wire                  s_req_g_ready,
    input wire [          31:0] s_req_g_addr,
    input wire [          12:0] s_req_g_bytes,
    input wire                  m_rsp_g_valid,
    input wire                  s_rsp_g_credit,
    input wire                  rd_idle,
    input wire                  rd_empty,
    input wire                  rd_resp,
    input wire                  rd_bus_err,
    input wire                  rd_prot_err,
    // internal state, connected by the bind
    input wire [           3:0] outst,
    input wire                  retire,
    input wire [           2:0] grant,
    input wire [           1:0] grant_index,
    input wire [          14:0] cand_words,
    input wire [3*CREDIT_W-1:0] credit,
    input wire [           2:0] beat_valid,
    input wire [           2:0] pad_valid,
    input wire [           2:0] pad_busy,
    input wire [           2:0] stop
);

  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [43:0] ar_payload = {m_axi_arid, m_axi_araddr, m_axi_arlen};
  wire [44:0] req_l_payload = {s_req_l_addr, s_req_l_bytes};
  wire [44:0] req_r_payload = {s_req_r_addr, s_req_r_bytes};
  wire [44:0] req_g_payload = {s_req_g_addr, s_req_g_bytes};
  wire req_l_wait = s_req_l_valid && !s_req_l_ready;
  wire req_r_wait = s_req_r_valid && !s_req_r_ready;
  wire req_g_wait = s_req_g_valid && !s_req_g_ready;
  wire inactive = !rst_n || job_clear;

  // A client buffer must hold one full burst.
  initial begin
    a_words : assert (L_WORDS >= 16 && R_WORDS >= 16 && G_WORDS >= 16);
  end

  // RESET
  // The outputs are registers, so each follows the reset level one edge later.
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n |=> !m_axi_arvalid && !m_axi_rready);
  a_rready :
  assert property (disable iff (1'b0) rst_n |=> m_axi_rready);
  // The request readies come from a register of rst_n as well, so no request
  // is taken in the first cycle after reset.
  a_reset_req_ready :
  assert property (disable iff (1'b0) !rst_n |=> !s_req_l_ready && !s_req_r_ready && !s_req_g_ready);

  // AR HANDSHAKE
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_payload));

  // AR PAYLOAD
  a_ar_len :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd15);
  a_ar_align :
  assert property (m_axi_arvalid |-> m_axi_araddr[2:0] == 3'd0);
  a_ar_page :
  assert property (m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:3]} + {2'b0, m_axi_arlen}) < 10'd512);
  a_ar_id :
  assert property (m_axi_arvalid |-> m_axi_arid <= 4'd2);
  a_ar_fixed :
  assert property (m_axi_arvalid |-> m_axi_arsize == `ASG_AXI_SIZE_8B && m_axi_arburst == `ASG_AXI_BURST_INCR &&
      !m_axi_arlock && m_axi_arcache == `ASG_AXI_CACHE && m_axi_arprot == `ASG_AXI_PROT &&
      m_axi_arqos == 4'd0);

  // STOP
  a_stop_no_new_ar :
  assert property (job_stop && (!m_axi_arvalid || m_axi_arready) |=> !m_axi_arvalid);

  // OUTSTANDING BURSTS
  a_outst_max :
  assert property (outst <= OUTST_MAX);
  // The job clears on the idle flag, so the registered flag must equal the
  // drained state in every cycle, never lag it.
  a_idle :
  assert property (rd_idle == (outst == 4'd0 && pad_busy == 3'd0));
  a_retire_outst :
  assert property (disable iff (inactive) retire |-> outst != 4'd0);

  // PADDING
  // A pad beat never meets a routed beat of its client, and a client that saw
  // an early RLAST gets no further burst in the job.
  a_pad_exclusive :
  assert property ((beat_valid & pad_valid) == 3'd0);
  a_pad_stop :
  assert property (inactive || (grant & stop) == 3'd0);
  a_pad_idle :
  assert property (pad_busy == 3'd0 |-> pad_valid == 3'd0);

  // ARBITER
  // The granted client selects the burst fields, so its index names a client.
  a_grant_index :
  assert property (grant_index <= 2'd2);

  // CREDIT
  a_credit_covers :
  assert property (disable iff (inactive)
      (!grant[0] || CREDIT_W'(cand_words[4:0]) <= credit[0*CREDIT_W+:CREDIT_W]) &&
      (!grant[1] || CREDIT_W'(cand_words[9:5]) <= credit[1*CREDIT_W+:CREDIT_W]) &&
      (!grant[2] || CREDIT_W'(cand_words[14:10]) <= credit[2*CREDIT_W+:CREDIT_W]));
  a_credit_max :
  assert property (credit[0*CREDIT_W+:CREDIT_W] <= L_WORDS && credit[1*CREDIT_W+:CREDIT_W] <= R_WORDS &&
      credit[2*CREDIT_W+:CREDIT_W] <= G_WORDS);

  // Words held by each client never exceed its buffer.
  integer held_l;
  integer held_r;
  integer held_g;
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held_l <= 0;
      held_r <= 0;
      held_g <= 0;
    end else begin
      held_l <= held_l + (m_rsp_l_valid ? 1 : 0) - (s_rsp_l_credit ? 1 : 0);
      held_r <= held_r + (m_rsp_r_valid ? 1 : 0) - (s_rsp_r_credit ? 1 : 0);
      held_g <= held_g + (m_rsp_g_valid ? 1 : 0) - (s_rsp_g_credit ? 1 : 0);
    end
  end
  a_held :
  assert property (held_l >= 0 && held_l <= L_WORDS && held_r >= 0 && held_r <= R_WORDS && held_g >= 0 &&
      held_g <= G_WORDS);

  // EMPTY FLAG
  // A pass changeover clears the clients on it, so no word may be on its way
  // to a client or held by one while it is high.
  a_empty :
  assert property (rd_empty |-> rd_idle && credit == {
    G_WORDS[CREDIT_W-1:0], R_WORDS[CREDIT_W-1:0], L_WORDS[CREDIT_W-1:0]
  });
  a_empty_nothing_held :
  assert property (disable iff (inactive) rd_empty |-> held_l == 0 && held_r == 0 && held_g == 0
      && !m_rsp_l_valid && !m_rsp_r_valid && !m_rsp_g_valid && beat_valid == 3'd0);

  // CLIENT REQUESTS
  // The hold rules also exclude an attempt that starts on a clear or reset
  // cycle, because a four-state simulator evaluates disable iff on the values
  // after that edge, when the client has already dropped its request.
  a_req_l :
  assert property (s_req_l_valid |-> s_req_l_bytes >= 13'd1 && s_req_l_bytes <= 13'd4096);
  a_req_r :
  assert property (s_req_r_valid |-> s_req_r_bytes >= 13'd1 && s_req_r_bytes <= 13'd4096);
  a_req_g :
  assert property (s_req_g_valid |-> s_req_g_bytes >= 13'd1 && s_req_g_bytes <= 13'd4096);
  a_req_l_hold :
  assert property (disable iff (inactive) req_l_wait && !inactive |=> s_req_l_valid && $stable(
      req_l_payload
  ));
  a_req_r_hold :
  assert property (disable iff (inactive) req_r_wait && !inactive |=> s_req_r_valid && $stable(
      req_r_payload
  ));
  a_req_g_hold :
  assert property (disable iff (inactive) req_g_wait && !inactive |=> s_req_g_valid && $stable(
      req_g_payload
  ));

  // EVENTS
  a_one_class :
  assert property (!(rd_bus_err && rd_prot_err));
  a_class_resp :
  assert property ((rd_bus_err || rd_prot_err) |-> rd_resp);

endmodule

// Checker of one client aligner: at most one word waits behind the output.
module asg_rd_align_sva (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire pend_valid,
    input wire main_valid,
    input wire extra_valid
);

  a_no_third_word :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      !(pend_valid && main_valid && extra_valid));

endmodule

bind asg_rd asg_rd_sva #(
    .L_WORDS (L_WORDS),
    .R_WORDS (R_WORDS),
    .G_WORDS (G_WORDS),
    .CREDIT_W(CREDIT_W)
) u_sva (
    .*,
    .outst      (outst_reg),
    .retire     (retire),
    .grant      (grant),
    .grant_index(grant_index),
    .cand_words (cand_words),
    .credit     (credit_reg),
    .beat_valid (beat_valid_reg),
    .pad_valid  (pad_valid_reg),
    .pad_busy   (pad_busy),
    .stop       (stop_reg)
);

bind asg_rd_align asg_rd_align_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_clear  (job_clear),
    .pend_valid (pend_valid_reg),
    .main_valid (main_valid),
    .extra_valid(extra_valid)
);
