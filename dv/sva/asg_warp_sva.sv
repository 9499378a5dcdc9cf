// Checkers of asg_warp: handshakes, credit, grid rows, column queue and stream markers.
`include "asg_defs.vh"

module asg_warp_sva #(
    parameter int NX_W      = 7,
    parameter int ROW_W     = 13,
    parameter int COMMIT_W  = 3,
    parameter int COL_DEPTH = 4,
    parameter int H_W       = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_start,
    input logic                        job_clear,
    input logic [    `ASG_WIDTH_W-1:0] par_width,
    input logic [   `ASG_HEIGHT_W-1:0] par_height,
    input logic                        m_req_valid,
    input logic                        m_req_ready,
    input logic [     `ASG_ADDR_W-1:0] m_req_addr,
    input logic [`ASG_REQ_BYTES_W-1:0] m_req_bytes,
    input logic                        s_rsp_valid,
    input logic                        s_rsp_last,
    input logic                        m_rsp_credit,
    input logic                        m_coord_l_valid,
    input logic                        m_coord_l_ready,
    input logic [    `ASG_COORD_W-1:0] m_coord_l_sx,
    input logic [    `ASG_COORD_W-1:0] m_coord_l_sy,
    input logic                        m_coord_l_poison,
    input logic                        m_coord_l_eol,
    input logic                        m_coord_l_eof,
    input logic                        m_coord_r_valid,
    input logic                        m_coord_r_ready,
    input logic [    `ASG_COORD_W-1:0] m_coord_r_sx,
    input logic [    `ASG_COORD_W-1:0] m_coord_r_sy,
    input logic                        m_coord_r_poison,
    input logic                        m_coord_r_eol,
    input logic                        m_coord_r_eof,
    input logic [  `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    input logic [  `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt,
    // internal state
    input logic                        run_reg,
    input logic [            NX_W-1:0] nx_reg,
    input logic [           ROW_W-1:0] ny_reg,
    input logic [           ROW_W-1:0] req_rows_reg,
    input logic [           ROW_W-1:0] landed_reg,
    input logic [        COMMIT_W-1:0] committed_reg,
    input logic                        rd_go,
    input logic                        wr_go,
    input logic                        rd_done_reg,
    input logic [             H_W-1:0] rd_y_reg,
    input logic [             H_W-1:0] rd_y_plus_reg,
    input logic                        rd_col_end,
    input logic                        rd_last_col,
    input logic                        rd_last_row,
    input logic                        tag_valid_reg,
    input logic                        ram_rvalid,
    input logic                        sum_valid_reg,
    input logic                        head_valid_reg,
    input logic                        fifo_push,
    input logic                        col_empty,
    input logic                        col_full
);

  localparam int OUT_DEPTH = 4;
  localparam int CREDIT_WORDS = `ASG_WARP_RSP_WORDS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // RESET AND IDLE
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_req_valid && !m_coord_l_valid &&
                   !m_coord_r_valid && !m_rsp_credit);
  a_idle_quiet :
  assert property (!run_reg |-> !m_req_valid && !m_coord_l_valid && !m_coord_r_valid && !rd_go
                   && !wr_go);

  // HANDSHAKES
  // A job_clear withdraws every valid, so the hold starts only outside it.
  a_req_hold :
  assert property (m_req_valid && !m_req_ready && !job_clear |=> m_req_valid && $stable(
      {m_req_addr, m_req_bytes}
  ));
  a_coord_l_hold :
  assert property (m_coord_l_valid && !m_coord_l_ready && !job_clear |=> m_coord_l_valid && $stable(
      {m_coord_l_sx, m_coord_l_sy, m_coord_l_poison, m_coord_l_eol, m_coord_l_eof}
  ));
  a_coord_r_hold :
  assert property (m_coord_r_valid && !m_coord_r_ready && !job_clear |=> m_coord_r_valid && $stable(
      {m_coord_r_sx, m_coord_r_sy, m_coord_r_poison, m_coord_r_eol, m_coord_r_eof}
  ));

  // GRID ROW REQUESTS
  a_req_bytes :
  assert property (m_req_valid |-> int'(m_req_bytes) == 8 * int'(nx_reg) && m_req_bytes <= 13'd4096
                   && m_req_addr[2:0] == 3'b000);
  a_req_rows :
  assert property (req_rows_reg <= ny_reg && landed_reg <= req_rows_reg);
  a_ring_rows :
  assert property (req_rows_reg <= landed_reg + 3);

  // CREDIT
  // Words held are those received and not yet credited back.
  int held;
  int rsp_col;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held    <= 0;
      rsp_col <= 0;
    end else begin
      held <= held + int'(s_rsp_valid) - int'(m_rsp_credit);
      if (s_rsp_valid) begin
        rsp_col <= s_rsp_last ? 0 : rsp_col + 1;
      end
    end
  end
  a_credit_after_word :
  assert property (m_rsp_credit |-> held > 0 || s_rsp_valid);
  a_credit_bound :
  assert property (held <= CREDIT_WORDS);
  a_rsp_row_end :
  assert property (s_rsp_valid |-> s_rsp_last == (rsp_col == int'(nx_reg) - 1));
  a_rsp_requested :
  assert property (s_rsp_valid |-> landed_reg < req_rows_reg);

  // RING AND COLUMN QUEUE
  a_one_access :
  assert property (!(rd_go && wr_go));
  a_no_read_after_done :
  assert property (rd_done_reg |-> !rd_go);
  a_read_tags :
  assert property (tag_valid_reg |-> ram_rvalid);
  a_commit_bound :
  assert property (int'(committed_reg) <= COL_DEPTH);
  a_queue_room :
  assert property (fifo_push |-> !col_full);
  // The head register is filled before the FIFO behind it, so the order holds.
  a_head_first :
  assert property (!head_valid_reg |-> col_empty);
  a_ecc_counts :
  assert property (ecc_corr_cnt <= 1 && ecc_uncorr_cnt <= 1 && !(ecc_corr_cnt != 0 && ecc_uncorr_cnt
                                                                 != 0));

  // STREAM MARKERS
  int l_x, l_y, r_x, r_y;
  int l_count, r_count;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      l_x <= 0;
      l_y <= 0;
      r_x <= 0;
      r_y <= 0;
      l_count <= 0;
      r_count <= 0;
    end else begin
      if (m_coord_l_valid && m_coord_l_ready) begin
        l_count <= l_count + 1;
        l_x <= m_coord_l_eol ? 0 : l_x + 1;
        l_y <= m_coord_l_eol ? l_y + 1 : l_y;
      end
      if (m_coord_r_valid && m_coord_r_ready) begin
        r_count <= r_count + 1;
        r_x <= m_coord_r_eol ? 0 : r_x + 1;
        r_y <= m_coord_r_eol ? r_y + 1 : r_y;
      end
    end
  end
  a_l_eol :
  assert property (m_coord_l_valid |-> m_coord_l_eol == (l_x == int'(par_width) - 1));
  a_l_eof :
  assert property (m_coord_l_valid |-> m_coord_l_eof == (m_coord_l_eol &&
                                                        l_y == int'(par_height) - 1));
  a_l_in_frame :
  assert property (m_coord_l_valid |-> l_y < int'(par_height));
  a_r_eol :
  assert property (m_coord_r_valid |-> m_coord_r_eol == (r_x == int'(par_width) - 1));
  a_r_eof :
  assert property (m_coord_r_valid |-> m_coord_r_eof == (m_coord_r_eol &&
                                                        r_y == int'(par_height) - 1));
  a_r_in_frame :
  assert property (m_coord_r_valid |-> r_y < int'(par_height));
  a_streams_apart :
  assert property (l_count - r_count <= OUT_DEPTH && r_count - l_count <= OUT_DEPTH);

  // ROW INCREMENT
  // The increment register trails the row by a cycle, so a row may end only
  // once it has caught up.
  a_row_increment :
  assert property (rd_go && rd_col_end && rd_last_col && !rd_last_row |->
                   rd_y_plus_reg == H_W'(rd_y_reg + 1'b1));

  // COVERAGE
  c_streams_apart :
  cover property (l_count - r_count == OUT_DEPTH);
  c_queue_full :
  cover property (int'(committed_reg) == COL_DEPTH);
  c_band_fetch :
  cover property (run_reg && req_rows_reg == landed_reg + 3);

endmodule

bind asg_warp asg_warp_sva #(
    .NX_W     (NX_W),
    .ROW_W    (ROW_W),
    .COMMIT_W (COMMIT_W),
    .COL_DEPTH(COL_DEPTH),
    .H_W      (H_W)
) u_sva (.*);

// Checker of the horizontal step: the accumulated step equals the product.
module asg_warp_interp_sva #(
    parameter int COL_W = 20,
    parameter int X_W   = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_clear,
    input logic                   px_go,
    input logic [            3:0] fx,
    input logic [4*(COL_W+4)-1:0] step_reg,
    input logic [    4*COL_W-1:0] left_col_reg,
    input logic [    4*COL_W-1:0] right_col_reg,
    input logic                   last_x,
    input logic [        X_W-1:0] x_reg,
    input logic [        X_W-1:0] width_last_reg
);

  localparam int SUM_W = COL_W + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  function automatic logic step_exact(input logic [4*SUM_W-1:0] step,
                                      input logic [4*COL_W-1:0] left,
                                      input logic [4*COL_W-1:0] right, input logic [3:0] x);
    logic exact = 1'b1;
    for (int f = 0; f < 4; f++) begin
      logic signed [SUM_W-1:0] a = SUM_W'(signed'(left[f*COL_W+:COL_W]));
      logic signed [SUM_W-1:0] b = SUM_W'(signed'(right[f*COL_W+:COL_W]));
      logic [SUM_W-1:0] product = SUM_W'((b - a) * signed'({1'b0, x}));
      exact &= (step[f*SUM_W+:SUM_W] == (x == 4'd0 ? '0 : product));
    end
    return exact;
  endfunction

  // At fx = 0 the right column may be absent, and the step must be 0.
  a_step_exact :
  assert property (px_go |-> step_exact(step_reg, left_col_reg, right_col_reg, fx));

  // The last pixel of the row is kept as a register.
  a_last_x :
  assert property (last_x == (x_reg == width_last_reg));

endmodule

bind asg_warp_interp asg_warp_interp_sva #(
    .COL_W(COL_W),
    .X_W  (X_W)
) u_sva (.*);
