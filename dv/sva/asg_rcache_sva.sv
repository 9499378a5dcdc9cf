// Checkers of asg_rcache: client and pixel handshakes, credit, markers, streaming-mode outputs.
`include "asg_defs.vh"

module asg_rcache_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_start,
    input logic                        job_clear,
    input logic [    `ASG_WIDTH_W-1:0] par_width,
    input logic [   `ASG_HEIGHT_W-1:0] par_height,
    input logic                        par_rectify,
    input logic                        s_coord_ready,
    input logic                        m_req_valid,
    input logic                        m_req_ready,
    input logic [     `ASG_ADDR_W-1:0] m_req_addr,
    input logic [`ASG_REQ_BYTES_W-1:0] m_req_bytes,
    input logic                        s_rsp_valid,
    input logic                        s_rsp_last,
    input logic                        m_rsp_credit,
    input logic                        m_pix_valid,
    input logic                        m_pix_ready,
    input logic [      `ASG_PIX_W-1:0] m_pix_data,
    input logic                        m_pix_poison,
    input logic                        m_pix_eol,
    input logic                        m_pix_eof,
    input logic                        cache_miss,
    input logic                        fill_write,
    input logic                        rd_valid,
    input logic                        rd_ready
);

  localparam int CREDIT_WORDS = `ASG_RCACHE_RSP_WORDS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // RESET
  // disable iff takes current values, so a rule that spans the clear cycle
  // also excludes it in its antecedent.
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_req_valid && !m_pix_valid && !m_rsp_credit);

  // HANDSHAKES
  a_req_hold :
  assert property (m_req_valid && !m_req_ready && !job_clear |=> m_req_valid && $stable(
      m_req_addr
  ) && $stable(
      m_req_bytes
  ));
  a_req_bytes :
  assert property (m_req_valid |-> m_req_bytes != 0 && m_req_bytes <= 4096);
  a_pix_hold :
  assert property (m_pix_valid && !m_pix_ready && !job_clear |=> m_pix_valid && $stable(
      {m_pix_data, m_pix_poison, m_pix_eol, m_pix_eof}
  ));
  a_pix_eof_eol :
  assert property (m_pix_valid && m_pix_eof |-> m_pix_eol);
  a_rd_hold :
  assert property (rd_valid && !rd_ready && !job_clear |=> rd_valid);

  // STREAMING MODE
  a_no_coord :
  assert property (!par_rectify |-> !s_coord_ready);
  a_no_miss :
  assert property (!par_rectify |-> !cache_miss);

  // CREDIT
  // Words held by the unit are those received and not yet credited back.
  int held_words;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held_words <= 0;
    end else begin
      held_words <= held_words + int'(s_rsp_valid) - int'(m_rsp_credit);
    end
  end
  a_credit_matches :
  assert property (held_words >= 0 && held_words <= CREDIT_WORDS);
  a_credit_on_fill :
  assert property (m_rsp_credit == fill_write);

  // RESPONSE LAST MARKER
  // Every request of a streaming job has the length of one row.
  int rsp_word;
  int row_words;
  assign row_words = (int'(m_req_bytes) + 7) / 8;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      rsp_word <= 0;
    end else if (s_rsp_valid) begin
      rsp_word <= s_rsp_last ? 0 : rsp_word + 1;
    end
  end
  a_rsp_last :
  assert property (s_rsp_valid && !par_rectify |-> s_rsp_last == (rsp_word == row_words - 1));

  // PIXEL MARKERS
  int pix_x;
  int pix_y;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      pix_x <= 0;
      pix_y <= 0;
    end else if (m_pix_valid && m_pix_ready) begin
      if (m_pix_eol) begin
        pix_x <= 0;
        pix_y <= pix_y + 1;
      end else begin
        pix_x <= pix_x + 1;
      end
    end
  end
  a_pix_eol_at_width :
  assert property (m_pix_valid |-> m_pix_eol == (pix_x == int'(par_width) - 1));
  a_pix_eof_at_height :
  assert property (m_pix_valid && m_pix_eol |-> m_pix_eof == (pix_y == int'(par_height) - 1));
  a_pix_in_frame :
  assert property (m_pix_valid |-> pix_y < int'(par_height));

endmodule

// Checkers of the data RAM side: bounded landing buffer and read word queue.
module asg_rcache_data_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       job_clear,
    input logic       s_rsp_valid,
    input logic       land_empty,
    input logic [2:0] land_count,
    input logic [2:0] word_committed,
    input logic       rd_go,
    input logic       quad_go,
    input logic       wr_go,
    input logic [3:0] bank_rvalid,
    input logic [1:0] live_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear); a_land_bound :
  assert property (land_count <= 2);
  a_land_progress :
  assert property (!land_empty && !rd_go && !quad_go |-> wr_go);
  a_word_bound :
  assert property (word_committed <= 4);
  a_one_access :
  assert property (!(rd_go && wr_go));
  a_rvalid_live :
  assert property (live_reg[1] |-> $onehot(bank_rvalid));

endmodule

bind asg_rcache asg_rcache_sva u_sva (.*);
bind asg_rcache_data asg_rcache_data_sva u_sva (.*);
