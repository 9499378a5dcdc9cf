// Bound checkers of asg_select and its right-disparity and winner stages.

module asg_select_sva #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter MAX_G     = MAX_DISP / LANES,
    parameter G_W       = $clog2(MAX_G + 1),
    parameter GI_W      = (MAX_G > 1) ? $clog2(MAX_G) : 1,
    parameter X_W       = $clog2(MAX_WIDTH) + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic                s_sum_valid,
    input logic                s_sum_ready,
    input logic [10*LANES-1:0] s_sum_data,
    input logic                s_sum_flag,
    input logic                s_sum_first,
    input logic                s_sum_last,
    input logic                s_sum_eol,
    input logic                s_sum_eof,
    input logic                m_sel_valid,
    input logic                m_sel_ready,
    input logic [        15:0] m_sel_disp,
    input logic [         5:0] m_sel_margin,
    input logic                m_sel_flag,
    input logic                m_sel_eol,
    input logic                m_sel_eof,
    input logic                take_group,
    input logic                group_first,
    input logic                group_last,
    input logic                row_end,
    input logic                frame_end,
    input logic [10*LANES-1:0] in_data_reg,
    input logic [    GI_W-1:0] group_reg,
    input logic [    GI_W-1:0] in_group_reg,
    input logic [     X_W-1:0] x_reg,
    input logic [     X_W-1:0] in_x_reg,
    input logic                advance,
    input logic                u1_valid_reg,
    input logic                u1_zero_reg,
    input logic [        15:0] u1_dividend_reg,
    input logic [        12:0] u1_divisor_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // HANDSHAKES
  // disable iff takes current values, so a rule that spans a reset or clear
  // edge also excludes it in its antecedent.
  a_out_stable :
  assert property (rst_n && !clear && m_sel_valid && !m_sel_ready |=> m_sel_valid && $stable(
      {m_sel_disp, m_sel_margin, m_sel_flag, m_sel_eol, m_sel_eof}
  ));

  a_in_stable :
  assert property (rst_n && !clear && s_sum_valid && !s_sum_ready |=> s_sum_valid && $stable(
      {s_sum_data, s_sum_flag, s_sum_first, s_sum_last, s_sum_eol, s_sum_eof}
  ));

  // MARKERS AGAINST THE OWN POSITION COUNT
  a_first :
  assert property (take_group |-> s_sum_first == group_first);
  a_last :
  assert property (take_group |-> s_sum_last == group_last);
  a_eol :
  assert property (take_group && s_sum_last |-> s_sum_eol == row_end);
  a_eof :
  assert property (take_group && s_sum_last |-> s_sum_eof == frame_end);

  // the group register holds exactly the accepted sums and their position
  a_in_data :
  assert property (take_group |=> in_data_reg == $past(
      s_sum_data
  ) && in_group_reg == $past(
      group_reg
  ) && in_x_reg == $past(
      x_reg
  ));

  // the subpixel quotient fits the divider stages (at most 8 for a true minimum)
  a_quot_range :
  assert property (advance && u1_valid_reg && !u1_zero_reg |->
                   20'(u1_dividend_reg) <= 20'({u1_divisor_reg, 3'b000}) + 20'(u1_divisor_reg[12:1]));

endmodule

module asg_select_right_sva #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter MAX_G     = MAX_DISP / LANES,
    parameter GI_W      = (MAX_G > 1) ? $clog2(MAX_G) : 1,
    parameter D_W       = $clog2(MAX_DISP),
    parameter X_W       = $clog2(MAX_WIDTH) + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic                            advance,
    input logic                            rm_step,
    input logic [                   D_W:0] num_disp,
    input logic [            10*LANES-1:0] in_data,
    input logic [                GI_W-1:0] in_group,
    input logic                            in_row_end,
    input logic [                 X_W-1:0] in_x,
    input logic [            10*LANES-1:0] old_val,
    input logic [            10*LANES-1:0] upd_val,
    input logic [           D_W*LANES-1:0] upd_d,
    input logic [         10*MAX_DISP-1:0] rm_val_reg,
    input logic [        D_W*MAX_DISP-1:0] rm_d_reg,
    input logic                            emit,
    input logic [                   X_W:0] emit_xr,
    input logic [                   D_W:0] flush_count,
    input logic                            lq_do_push,
    input logic                            lq_do_pop,
    input logic [$clog2(MAX_DISP+8+1)-1:0] lq_count_reg,
    input logic [                 D_W+1:0] credit_reg,
    input logic [                 D_W+1:0] credit_inc,
    input logic                            ra_valid_reg,
    input logic [                 X_W+1:0] ra_xr,
    input logic                            ra_use_flush,
    input logic                            rb_valid_reg,
    input logic                            rb_outside_reg,
    input logic                            rb_use_flush_reg,
    input logic [                 D_W-1:0] rb_flush_index_reg,
    input logic [                   D_W:0] rb_hist_index_reg,
    input logic [  $clog2(MAX_DISP+8)-1:0] lq_wr_reg,
    input logic [  $clog2(MAX_DISP+8)-1:0] lq_rd_reg
);

  localparam LQ_DEPTH = MAX_DISP + 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // LEFT-RIGHT CHECK USES THE LEFT SUMS
  // Entry k of group g, lane l (k = g LANES + l) is right pixel in_x - k at
  // disparity k. Whenever the entry takes this cycle's disparity, its value
  // must be the sum just received for left pixel in_x, lane l.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire  [D_W-1:0] lane_disp = D_W'(in_group) * D_W'(LANES) + D_W'(l);
      logic [D_W-1:0] lane_disp_q;

      always_ff @(posedge clk) lane_disp_q <= lane_disp;

      // entries of negative right pixels hold no meaning yet
      wire right_inside = ({1'b0, in_x} >= (X_W + 1)'(lane_disp));

      a_left_sum :
      assert property (rm_step && right_inside && (upd_d[l*D_W+:D_W] == lane_disp) |->
                       upd_val[l*10+:10] == in_data[l*10+:10]);

      a_min_kept :
      assert property (rm_step && right_inside && (upd_d[l*D_W+:D_W] != lane_disp) |->
                       upd_val[l*10+:10] == old_val[l*10+:10] &&
                       (old_val[l*10+:10] <= in_data[l*10+:10]));

      // Entries of right pixels left of the image start unwritten and compare
      // as X in a four-state simulator, so the entry is matched with ===.
      a_entry_written :
      assert property (rm_step |=> rm_val_reg[lane_disp_q*10+:10] === $past(
          upd_val[l*10+:10]
      ) && rm_d_reg[lane_disp_q*D_W+:D_W] === $past(
          upd_d[l*D_W+:D_W]
      ));
    end
  endgenerate

  // RIGHT DISPARITY IS THE LOWEST d THAT MINIMIZES S(xr + d, d)
  // Every right pixel keeps the minimum over the sums received so far, and
  // the entry that closes must match it with this cycle's last lane folded in.
  logic [    9:0] right_val[0:MAX_WIDTH-1];
  logic [D_W-1:0] right_d  [0:MAX_WIDTH-1];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      automatic int d = int'(in_group) * LANES + k;
      automatic int xr = int'(in_x) - d;
      if (rm_step && (d < int'(num_disp)) && (xr >= 0)) begin
        if ((d == 0) || (in_data[k*10+:10] < right_val[xr])) begin
          right_val[xr] <= in_data[k*10+:10];
          right_d[xr]   <= D_W'(d);
        end
      end
    end
  end

  wire [9:0] closing_sum = in_data[(LANES-1)*10+:10];

  a_right_argmin :
  assert property (emit |-> upd_d[(LANES-1)*D_W+:D_W] ==
                   ((closing_sum < right_val[emit_xr[X_W-1:0]]) ? D_W'(num_disp - 1'b1) :
                                                                 right_d[emit_xr[X_W-1:0]]));

  // LEFT QUEUE AND CREDITS
  a_lq_no_overflow :
  assert property (lq_do_push |-> lq_count_reg < LQ_DEPTH || lq_do_pop);
  a_lq_no_underflow :
  assert property (lq_do_pop |-> lq_count_reg != 0);
  a_credit_bound :
  assert property (credit_reg <= MAX_DISP + 2 * LANES);

  // HISTORY AND FLUSH ARRAYS ARE READ BEFORE THEY ARE REUSED
  logic [  X_W:0] hist_tag   [0:(1<<(D_W+1))-1];
  logic [X_W+1:0] rb_xr;
  int             flush_left;

  always_ff @(posedge clk) begin
    if (emit) hist_tag[emit_xr[D_W:0]] <= emit_xr;
    if (advance && ra_valid_reg) rb_xr <= ra_xr;
  end

  a_hist_partner :
  assert property (advance && rb_valid_reg && !rb_outside_reg && !rb_use_flush_reg |->
                   hist_tag[rb_hist_index_reg] == rb_xr[X_W:0]);

  // a flush read takes an entry that the last row end wrote
  a_flush_partner :
  assert property (advance && rb_valid_reg && !rb_outside_reg && rb_use_flush_reg |->
                   rb_flush_index_reg < num_disp - 1'b1);

  // pops still owed to the last flushed row
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flush_left <= 0;
    end else if (rm_step && in_row_end) begin
      flush_left <= int'(credit_reg) + int'(credit_inc) - int'(lq_do_pop);
    end else if (lq_do_pop && flush_left > 0) begin
      flush_left <= flush_left - 1;
    end
  end

  a_flush_done :
  assert property (rm_step && in_row_end |-> flush_left == 0);

  // an entry in the address stage reads the flush array in the next cycle
  a_flush_pipe :
  assert property (rm_step && in_row_end |-> !(ra_valid_reg && ra_use_flush));

  // LEFT RESULT QUEUE
  // Both pointers wrap at the last entry of a queue that is not a power of two.
  a_lq_pointers :
  assert property (lq_wr_reg < LQ_DEPTH && lq_rd_reg < LQ_DEPTH);

endmodule

module asg_select_wta_sva #(
    parameter MAX_DISP = 128,
    parameter LANES    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic advance,
    input logic p1_valid_reg,
    input logic p2_active_reg,
    input logic p2_last,
    input logic px_valid,
    input logic [10:0] run_second_next,
    input logic s4_valid_reg,
    input logic s4_last_reg,
    input logic [$clog2(MAX_DISP/LANES+5)-1:0] ring_wr_reg,
    input logic [$clog2(MAX_DISP/LANES+5)-1:0] p2_ptr_reg
);

  localparam RING_DEPTH = MAX_DISP / LANES + 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // a new second pass only starts when the previous one is on its last group
  a_pass_two_free :
  assert property (advance && p1_valid_reg |-> !p2_active_reg || p2_last);

  // the second best always comes from an unmasked lane
  a_second_unmasked :
  assert property (s4_valid_reg && s4_last_reg |-> !run_second_next[10]);

  // GROUP RING
  // Both pointers wrap at the last entry of a ring that is not a power of two.
  a_ring_pointers :
  assert property (ring_wr_reg < RING_DEPTH && p2_ptr_reg < RING_DEPTH);

endmodule

bind asg_select asg_select_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .LANES    (LANES)
) u_sva (.*);

bind asg_select_right asg_select_right_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .LANES    (LANES)
) u_sva (.*);

bind asg_select_wta asg_select_wta_sva #(
    .MAX_DISP(MAX_DISP),
    .LANES   (LANES)
) u_sva (.*);
