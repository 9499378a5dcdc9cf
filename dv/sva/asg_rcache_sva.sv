// Checkers of asg_rcache: handshakes, credit, markers, mode outputs and the cache invariants.
`include "asg_defs.vh"

module asg_rcache_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_start,
    input logic                        job_clear,
    input logic [    `ASG_WIDTH_W-1:0] par_width,
    input logic [   `ASG_HEIGHT_W-1:0] par_height,
    input logic                        par_rectify,
    input logic                        s_coord_valid,
    input logic                        s_coord_ready,
    input logic [    `ASG_COORD_W-1:0] s_coord_sx,
    input logic [    `ASG_COORD_W-1:0] s_coord_sy,
    input logic                        s_coord_poison,
    input logic                        s_coord_eol,
    input logic                        s_coord_eof,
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
  a_coord_hold :
  assert property (s_coord_valid && !s_coord_ready && !job_clear && !job_start |=> s_coord_valid
                   && $stable(
      {s_coord_sx, s_coord_sy, s_coord_poison, s_coord_eol, s_coord_eof}
  ));

  // STREAMING MODE
  a_no_coord :
  assert property (!par_rectify |-> !s_coord_ready);
  a_no_miss :
  assert property (!par_rectify |-> !cache_miss);

  // MISS EVENT
  // The unit clock may stop after a clear, and the counter would then take a
  // held miss in every cycle.
  a_miss_cleared :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n || job_clear |=> !cache_miss);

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
  // A fill write frees its slot, credited in the next cycle unless a clear
  // or reset comes between
  logic fill_write_q;
  always_ff @(posedge clk) begin
    fill_write_q <= rst_n && !job_clear && fill_write;
  end
  a_credit_on_fill :
  assert property (m_rsp_credit == fill_write_q);

  // RESPONSE LAST MARKER
  // Requests are remembered in order, so every response word is matched with
  // the length of its own request.
  localparam int REQ_SLOTS = 64;
  int req_words[REQ_SLOTS];
  int req_head;
  int req_tail;
  int rsp_word;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      req_head <= 0;
      req_tail <= 0;
      rsp_word <= 0;
    end else begin
      if (m_req_valid && m_req_ready) begin
        req_words[req_tail%REQ_SLOTS] <= (int'(m_req_bytes) + 7) / 8;
        req_tail <= req_tail + 1;
      end
      if (s_rsp_valid) begin
        if (s_rsp_last) begin
          rsp_word <= 0;
          req_head <= req_head + 1;
        end else begin
          rsp_word <= rsp_word + 1;
        end
      end
    end
  end
  a_rsp_requested :
  assert property (s_rsp_valid |-> req_head < req_tail);
  a_rsp_last :
  assert property (s_rsp_valid |-> s_rsp_last == (rsp_word == req_words[req_head%REQ_SLOTS] - 1));
  a_req_slots :
  assert property (req_tail - req_head <= REQ_SLOTS);

  // CACHE MODE PIXELS
  // Every pixel comes from one accepted coordinate, in order.
  int coords_in;
  int pixels_out;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      coords_in  <= 0;
      pixels_out <= 0;
    end else begin
      coords_in  <= coords_in + int'(s_coord_valid && s_coord_ready);
      pixels_out <= pixels_out + int'(m_pix_valid && m_pix_ready);
    end
  end
  a_pixel_has_coord :
  assert property (par_rectify && m_pix_valid |-> pixels_out < coords_in);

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

// Checkers of the row streamer: row addresses.
module asg_rcache_stream_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     job_start,
    input logic                     job_clear,
    input logic [  `ASG_ADDR_W-1:0] par_addr,
    input logic [`ASG_STRIDE_W-1:0] par_stride,
    input logic                     m_req_valid,
    input logic                     m_req_ready,
    input logic [  `ASG_ADDR_W-1:0] m_req_addr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // ROW ADDRESSES
  // The next address is formed a cycle ahead, so every row must still be
  // exactly one stride past the one before.
  a_first_row :
  assert property (job_start |=> m_req_addr == par_addr);
  a_next_row :
  assert property (m_req_valid && m_req_ready && !job_start |=> m_req_addr == $past(
      m_req_addr
  ) + `ASG_ADDR_W'($past(
      par_stride
  )));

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
    input logic [1:0] live_reg,
    input logic       cache_mode,
    input logic [3:0] bank_we,
    input logic [1:0] s_rd_bank,
    input logic [3:0] s_quad_enable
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

  // BANK ACCESS
  // A bank takes one access per cycle: the landing write, a streaming read or
  // its word of a quad read.
  for (genvar k = 0; k < 4; k++) begin : g_bank
    a_one_bank_access :
    assert property (bank_we[k] |-> !(quad_go && s_quad_enable[k]) && !(rd_go && s_rd_bank == k));
  end
  a_mode_reads :
  assert property ((cache_mode ? !rd_go : !quad_go));
  a_quad_not_empty :
  assert property (quad_go |-> s_quad_enable != 4'd0);

endmodule

// Checkers of the lookup stage: victims, references, age order and tags.
module asg_rcache_tag_sva #(
    parameter int KEY_W = 13
) (
    input logic             clk,
    input logic             rst_n,
    input logic             job_clear,
    input logic             s_tap_valid,
    input logic             s_tap_ready,
    input logic [      3:0] s_tap_demand,
    input logic             alloc_go,
    input logic [      3:0] victim_line,
    input logic [     15:0] pending_reg,
    input logic [     15:0] referenced,
    input logic [     15:0] valid_reg,
    input logic             fill_full,
    input logic             push,
    input logic             m_look_ready,
    input logic [     15:0] use_lines,
    input logic             release_valid,
    input logic [     15:0] release_lines,
    input logic [      1:0] age_reg      [0:15],
    input logic [KEY_W-1:0] key_reg      [0:15]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // ALLOCATION
  a_victim_idle :
  assert property (alloc_go |-> !pending_reg[victim_line] && !referenced[victim_line]);
  a_fill_limit :
  assert property (alloc_go |-> !fill_full);
  a_push_room :
  assert property (push |-> m_look_ready);
  a_tap_demand :
  assert property (s_tap_valid |-> s_tap_demand[0]);
  a_pending_valid :
  assert property ((pending_reg & ~valid_reg) == 16'd0);

  // REFERENCES
  for (genvar l = 0; l < 16; l++) begin : g_line
    a_ref_no_underflow :
    assert property (release_valid && release_lines[l] |-> referenced[l]);
    a_release_filled :
    assert property (release_valid && release_lines[l] |-> !pending_reg[l]);
  end

  // AGE ORDER AND TAGS
  // The ages of a set are a permutation, and a set never holds a strip twice.
  for (genvar s = 0; s < 4; s++) begin : g_set
    a_age_permutation :
    assert property ((4'b0001 << age_reg[4*s]) | (4'b0001 << age_reg[4*s+1])
                     | (4'b0001 << age_reg[4*s+2]) | (4'b0001 << age_reg[4*s+3]) == 4'b1111);
    for (genvar i = 0; i < 4; i++) begin : g_way
      for (genvar j = i + 1; j < 4; j++) begin : g_other
        a_tag_unique :
        assert property (valid_reg[4*s+i] && valid_reg[4*s+j] |-> key_reg[4*s+i] != key_reg[4*s+j]);
      end
    end
  end

endmodule

// Checkers of the fill stage: outstanding fills, requests and landing.
module asg_rcache_fill_sva #(
    parameter int COL_W  = 5,
    parameter int BAND_W = 9
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     job_clear,
    input logic [              2:0] outstanding,
    input logic [              2:0] alloc_ptr_reg,
    input logic [              2:0] req_ptr_reg,
    input logic [              2:0] land_ptr_reg,
    input logic                     s_alloc_valid,
    input logic                     fill_full,
    input logic                     fill_write,
    input logic                     m_req_valid,
    input logic                     m_req_ready,
    input logic [  `ASG_ADDR_W-1:0] m_req_addr,
    input logic [  `ASG_ADDR_W-1:0] par_addr,
    input logic [`ASG_STRIDE_W-1:0] par_stride,
    input logic [              1:0] req_state_reg,
    input logic [       BAND_W-1:0] setup_band,
    input logic [        COL_W-1:0] setup_col,
    input logic [              2:0] rows_left_reg
);

  localparam logic [1:0] REQ_ADDRESS = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // ROW ADDRESSES
  // The pipelined sums must give ADDR + y STRIDE + 128 c for the first row
  // and one stride more for every row after it.
  int first_y;
  assign first_y = (8 * int'(setup_band) < int'(setup_col) % 8) ? 0
                   : 8 * int'(setup_band) - int'(setup_col) % 8;
  a_first_row :
  assert property (req_state_reg == REQ_ADDRESS |=> m_req_addr == par_addr
                   + `ASG_ADDR_W'(first_y) * `ASG_ADDR_W'(par_stride)
                   + (`ASG_ADDR_W'(setup_col) << 7));
  a_next_row :
  assert property (m_req_valid && m_req_ready && rows_left_reg != 3'd0 |=> m_req_addr == $past(
      m_req_addr
  ) + `ASG_ADDR_W'($past(
      par_stride
  )));

  a_outstanding_bound :
  assert property (outstanding <= 3'd4);
  a_alloc_room :
  assert property (s_alloc_valid |-> !fill_full);
  a_req_after_alloc :
  assert property (req_ptr_reg - land_ptr_reg <= outstanding);
  a_req_outstanding :
  assert property (m_req_valid |-> req_ptr_reg != alloc_ptr_reg);
  a_land_outstanding :
  assert property (fill_write |-> outstanding != 3'd0);

endmodule

// Checkers of the data stage: lookup queue, read issue and output queue.
module asg_rcache_quad_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        job_clear,
    input logic        s_look_valid,
    input logic        queue_full,
    input logic        issue,
    input logic [15:0] head_lines,
    input logic [15:0] line_pending,
    input logic [ 3:0] stage_valid_reg,
    input logic        out_full,
    input logic [ 3:0] out_count,
    input logic [ 3:0] in_flight
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear); a_queue_no_overflow :
  assert property (s_look_valid |-> !queue_full);
  a_issue_filled :
  assert property (issue |-> (head_lines & line_pending) == 16'd0);
  a_out_no_overflow :
  assert property (stage_valid_reg[3] |-> !out_full);
  a_out_bound :
  assert property (out_count + in_flight <= 4'd8);

endmodule

bind asg_rcache asg_rcache_sva u_sva (.*);
bind asg_rcache_data asg_rcache_data_sva u_sva (.*);
bind asg_rcache_tag asg_rcache_tag_sva #(.KEY_W(COL_W + BAND_W)) u_sva (.*);
bind asg_rcache_stream asg_rcache_stream_sva u_sva (.*);
bind asg_rcache_fill asg_rcache_fill_sva #(
    .COL_W (COL_W),
    .BAND_W(BAND_W)
) u_sva (.*);
bind asg_rcache_quad asg_rcache_quad_sva u_sva (.*);
bind asg_rcache_quad asg_fifo_sva #(
    .DEPTH  (QUEUE_DEPTH),
    .COUNT_W(QUEUE_CNT_W)
) u_queue_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(job_clear | job_start),
    .push (s_look_valid),
    .pop  (issue),
    .empty(queue_empty),
    .full (queue_full),
    .count(queue_count_reg)
);
