// Bound checkers of asg_sgm: stream rules, Lr range, path minima, bank accesses.
`include "asg_defs.vh"

// LANE MINIMUM AND Lr UPDATE WITHOUT WRAP
// Shared by the horizontal and row path checkers. The update is recomputed
// wide: no term may fall below M', and the result must fit and stay within
// C + P2. Vectors are sized for the widest build and narrower ones extend.
package asg_sgm_check_pkg;
  localparam int MAX_LANES = 32;
  localparam int LR_W = `ASG_LR_W;
  localparam int LR_MAX = 254;

  function automatic [LR_W-1:0] lane_min(input int lanes, input [LR_W*MAX_LANES-1:0] word);
    lane_min = word[LR_W-1:0];
    for (int l = 1; l < lanes; l++)
    if (word[l*LR_W+:LR_W] < lane_min) lane_min = word[l*LR_W+:LR_W];
  endfunction

  function automatic bit lr_update_ok(
      input int lanes, input [LR_W*MAX_LANES-1:0] prev, input [LR_W-1:0] below,
      input [LR_W-1:0] above, input bit has_below, input bit has_above,
      input [`ASG_COST_W*MAX_LANES-1:0] cost, input [LR_W-1:0] prev_min,
      input [`ASG_PEN_W-1:0] p1, input [`ASG_PEN_W-1:0] p2, input bit restart,
      input [LR_W*MAX_LANES-1:0] lr);
    int terms[4];
    int smallest;
    int value;
    int lane_cost;
    for (int l = 0; l < lanes; l++) begin
      lane_cost = int'(cost[l*`ASG_COST_W+:`ASG_COST_W]);
      terms[0] = int'(prev[l*LR_W+:LR_W]);
      if (l == 0) terms[1] = has_below ? int'(below) + int'(p1) : 4096;
      else terms[1] = int'(prev[(l-1)*LR_W+:LR_W]) + int'(p1);
      if (l == lanes - 1) terms[2] = has_above ? int'(above) + int'(p1) : 4096;
      else terms[2] = int'(prev[(l+1)*LR_W+:LR_W]) + int'(p1);
      terms[3] = int'(prev_min) + int'(p2);
      smallest = terms[0];
      for (int t = 1; t < 4; t++) if (terms[t] < smallest) smallest = terms[t];
      if (!restart && (smallest < int'(prev_min))) return 1'b0;
      value = lane_cost + (restart ? 0 : smallest - int'(prev_min));
      if ((value > LR_MAX) || (value > lane_cost + int'(p2))) return 1'b0;
      if (value != int'(lr[l*LR_W+:LR_W])) return 1'b0;
    end
    return 1'b1;
  endfunction
endpackage

module asg_sgm_sva #(
    parameter LANES = 16,
    parameter CNT_W = 4,
    parameter X_W   = 11,
    parameter Y_W   = 16
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_clear,
    input wire                        s_cost_valid,
    input wire                        s_cost_ready,
    input wire                        s_cost_first,
    input wire                        s_cost_last,
    input wire                        s_cost_eol,
    input wire                        s_cost_eof,
    input wire                        m_sum_valid,
    input wire                        m_sum_ready,
    input wire [`ASG_SUM_W*LANES-1:0] m_sum_data,
    input wire                        m_sum_flag,
    input wire                        m_sum_first,
    input wire                        m_sum_last,
    input wire                        m_sum_eol,
    input wire                        m_sum_eof,
    input wire [           CNT_W-1:0] slot_reg,
    input wire [             X_W-1:0] x_reg,
    input wire [             Y_W-1:0] y_reg,
    input wire [           CNT_W-1:0] group_count_reg,
    input wire [             X_W-1:0] width_reg,
    input wire [             Y_W-1:0] height_reg,
    input wire                        s5_real_reg,
    input wire [ `ASG_LR_W*LANES-1:0] lr_left,
    input wire [ `ASG_LR_W*LANES-1:0] lr_up,
    input wire [ `ASG_LR_W*LANES-1:0] lr_upleft,
    input wire [ `ASG_LR_W*LANES-1:0] lr_upright
);

  localparam LR_W = `ASG_LR_W;
  localparam [LR_W-1:0] LR_MAX = 8'd254;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // STREAMS
  // disable iff takes current values, so a rule that spans a reset or clear
  // edge also excludes it in its antecedent.
  a_sum_hold :
  assert property (rst_n && !job_clear && m_sum_valid && !m_sum_ready |=> m_sum_valid && $stable(
      {m_sum_data, m_sum_flag, m_sum_first, m_sum_last, m_sum_eol, m_sum_eof}
  ));

  wire in_last = (slot_reg == group_count_reg - 1'b1);
  wire in_eol = in_last && (x_reg == width_reg - 1'b1);

  a_cost_markers :
  assert property (s_cost_valid && s_cost_ready |-> (s_cost_first == (slot_reg == 0))
      && (s_cost_last == in_last) && (s_cost_eol == in_eol)
      && (s_cost_eof == (in_eol && (y_reg == height_reg - 1'b1))));

  // Lr RANGE
  function automatic bit below_max(input [LR_W*LANES-1:0] word);
    for (int l = 0; l < LANES; l++) if (word[l*LR_W+:LR_W] > LR_MAX) return 1'b0;
    return 1'b1;
  endfunction

  a_lr_range :
  assert property (s5_real_reg |-> below_max(
      lr_left
  ) && below_max(
      lr_up
  ) && below_max(
      lr_upleft
  ) && below_max(
      lr_upright
  ));

endmodule

// Horizontal path: the minimum carried to the next pixel is the true minimum.
module asg_sgm_hpath_sva #(
    parameter LANES = 16,
    parameter CNT_W = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       clear,
    input wire                       advance,
    input wire                       s3_real,
    input wire                       s4_real,
    input wire [          CNT_W-1:0] s4_group,
    input wire [          CNT_W-1:0] last_group,
    input wire [`ASG_LR_W*LANES-1:0] lr_next,
    input wire [      `ASG_LR_W-1:0] path_min_reg,
    input wire [`ASG_LR_W*LANES-1:0] s3_prev_reg,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input wire                       s4_first_col,
    input wire [     `ASG_PEN_W-1:0] par_p1,
    input wire [     `ASG_PEN_W-1:0] s4_p2_adapt
);

  localparam LR_W = `ASG_LR_W;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  reg  [LR_W-1:0] run_min;
  reg  [LR_W-1:0] expect_min;
  reg             check_pending;
  wire [LR_W-1:0] group_min = asg_sgm_check_pkg::lane_min(LANES, lr_next);
  wire [LR_W-1:0] pixel_min = ((s4_group == 0) || (group_min < run_min)) ? group_min : run_min;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      check_pending <= 1'b0;
    end else begin
      check_pending <= advance && s4_real && (s4_group == last_group);
      if (advance && s4_real) begin
        run_min <= pixel_min;
        if (s4_group == last_group) expect_min <= pixel_min;
      end
    end
  end

  a_true_min :
  assert property (check_pending |-> path_min_reg == expect_min);

  // WORDS OF THE STAGE 4 GROUP
  // Only the neighbour terms of the stage 3 word go on to stage 4, so the
  // update check keeps its own copy of the word and of the top lane below.
  // The upper neighbour is lane 0 of the word that stage 3 holds.
  reg [LR_W*LANES-1:0] s4_prev;
  reg [LR_W-1:0] s4_below;

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_prev  <= s3_prev_reg;
      s4_below <= s4_prev[(LANES-1)*LR_W+:LR_W];
    end
  end

  a_lr_update :
  assert property (advance && s4_real |-> asg_sgm_check_pkg::lr_update_ok(
      LANES, s4_prev, s4_below, s3_prev_reg[LR_W-1:0], s4_group != 0, s4_group != last_group, s4_cost,
      path_min_reg, par_p1, s4_p2_adapt, s4_first_col, lr_next
  ));

endmodule

// Row paths: bank ports, read-ahead occupancy, and M' against the true minimum.
module asg_sgm_rpath_sva #(
    parameter LANES  = 16,
    parameter CNT_W  = 4,
    parameter X_W    = 11,
    parameter Y_W    = 16,
    parameter OFFSET = 0,
    parameter DEPTH  = 32
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       clear,
    input wire                       advance,
    input wire [          CNT_W-1:0] group_count,
    input wire [          CNT_W-1:0] last_group,
    input wire                       s2_real,
    input wire                       s2_uses_row,
    input wire [            X_W-1:0] s2_x,
    // only the row parity is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            Y_W-1:0] s2_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [          CNT_W-1:0] s2_group,
    input wire                       s3_real,
    input wire [          CNT_W-1:0] s3_group,
    input wire                       s4_real,
    input wire [          CNT_W-1:0] s4_group,
    input wire                       uses_row_reg,
    input wire [      `ASG_LR_W-1:0] head_min_reg,
    input wire                       head_err_reg,
    input wire [`ASG_LR_W*LANES-1:0] lr_next,
    input wire [`ASG_LR_W*LANES-1:0] cur_prev_reg,
    input wire [      `ASG_LR_W-1:0] below_prev_reg,
    input wire [      `ASG_LR_W-1:0] above_prev_reg,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input wire [     `ASG_PEN_W-1:0] par_p1,
    input wire [     `ASG_PEN_W-1:0] s4_p2_adapt,
    input wire [$clog2(DEPTH)-1:0] word_rd_ptr_reg,
    input wire [$clog2(DEPTH)-1:0] cur_index,
    input wire [$clog2(DEPTH)-1:0] above_index,
    input wire [                1:0] bank_read,
    input wire [                1:0] bank_write,
    input wire                       return_valid,
    input wire                       last_valid_reg,
    input wire                       last_final_reg,
    input wire                       min_push,
    input wire [      `ASG_LR_W-1:0] min_all,
    input wire                       err_all,
    input wire [                2:0] min_wr_ptr_reg,
    input wire [                2:0] min_rd_ptr_reg
);

  localparam LR_W = `ASG_LR_W;
  localparam MIN_DEPTH = 8;
  localparam PTR_W = $clog2(DEPTH);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // ONE ACCESS PER BANK
  a_bank0_one :
  assert property (!(bank_read[0] && bank_write[0]));
  a_bank1_one :
  assert property (!(bank_read[1] && bank_write[1]));
  a_read_on_advance :
  assert property ((|bank_read) || (|bank_write) |-> advance);

  // READ-AHEAD OCCUPANCY
  int  words;
  int  minima;
  wire word_pop = advance && s2_real && s2_uses_row && (s2_group == last_group);
  wire min_pop = advance && s4_real && uses_row_reg && (s4_group == last_group);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      words  <= 0;
      minima <= 0;
    end else begin
      words  <= words + (return_valid ? 1 : 0) - (word_pop ? int'(group_count) : 0);
      minima <= minima + ((last_valid_reg && last_final_reg) ? 1 : 0) - (min_pop ? 1 : 0);
    end
  end

  a_words_bound :
  assert property (words <= DEPTH);
  a_minima_bound :
  assert property (minima <= MIN_DEPTH);
  // the words of the group and of its upper neighbour have returned
  a_words_in_time :
  assert property (s2_real && s2_uses_row |-> words >= int'(s2_group)
      + ((s2_group == last_group) ? 1 : 2));
  a_min_in_time :
  assert property (s4_real && uses_row_reg |-> minima > 0);

  // MINIMUM FIFO HEAD
  // The head register holds the oldest minimum whenever the FIFO holds one.
  // It follows the read pointer of the cycle before, so in the first cycle
  // after a clear, with the FIFO empty, it still holds the old job's head.
  reg [LR_W-1:0] fifo_min[0:MIN_DEPTH-1];
  reg fifo_err[0:MIN_DEPTH-1];

  always @(posedge clk) begin
    if (min_push) begin
      fifo_min[min_wr_ptr_reg] <= min_all;
      fifo_err[min_wr_ptr_reg] <= err_all;
    end
  end

  a_head_is_oldest :
  assert property (minima > 0 |-> (head_min_reg == fifo_min[min_rd_ptr_reg])
      && (head_err_reg == fifo_err[min_rd_ptr_reg]));

  // WINDOW INDEX
  // Both words are read at their offset from the oldest word held, below the
  // count of words held, so the window never wraps onto a stale word.
  wire [PTR_W-1:0] cur_offset = cur_index - word_rd_ptr_reg;
  wire [PTR_W-1:0] above_offset = above_index - word_rd_ptr_reg;

  a_index_held :
  assert property (s2_real && s2_uses_row |-> (int'(cur_offset) < words)
      && ((s2_group == last_group) || (int'(above_offset) < words)));

  // WORDS OF THE STAGE 4 GROUP
  // The window words move on to stage 3, where only their neighbour terms go
  // further, so the update check keeps its own copy of them.
  reg [LR_W*LANES-1:0] s4_prev;
  reg [LR_W-1:0] s4_below;
  reg [LR_W-1:0] s4_above;

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_prev  <= cur_prev_reg;
      s4_below <= below_prev_reg;
      s4_above <= above_prev_reg;
    end
  end

  // TRUE MINIMUM OF THE PREVIOUS ROW
  reg [X_W-1:0] s3_x;
  reg s3_odd_row;
  reg [X_W-1:0] s4_x;
  reg s4_odd_row;
  reg [LR_W-1:0] run_min;
  reg [LR_W-1:0] row_min[0:1][0:(1<<X_W)-1];
  wire [LR_W-1:0] group_min = asg_sgm_check_pkg::lane_min(LANES, lr_next);
  wire [LR_W-1:0] pixel_min = ((s4_group == 0) || (group_min < run_min)) ? group_min : run_min;
  wire [X_W-1:0] prev_x = X_W'(int'(s4_x) + OFFSET);

  always @(posedge clk) begin
    if (advance && s2_real) begin
      s3_x <= s2_x;
      s3_odd_row <= s2_y[0];
    end
    if (advance && s3_real) begin
      s4_x <= s3_x;
      s4_odd_row <= s3_odd_row;
    end
    if (advance && s4_real) begin
      run_min <= pixel_min;
      if (s4_group == last_group) row_min[s4_odd_row][s4_x] <= pixel_min;
    end
  end

  a_true_min :
  assert property (s4_real && uses_row_reg && !head_err_reg |-> head_min_reg == row_min[!s4_odd_row][prev_x]);

  a_lr_update :
  assert property (advance && s4_real |-> asg_sgm_check_pkg::lr_update_ok(
      LANES, s4_prev, s4_below, s4_above, s4_group != 0, s4_group != last_group,
      s4_cost, head_min_reg, par_p1, s4_p2_adapt, !uses_row_reg || head_err_reg, lr_next
  ));

endmodule

bind asg_sgm asg_sgm_sva #(
    .LANES(LANES),
    .CNT_W(CNT_W),
    .X_W  (X_W),
    .Y_W  (Y_W)
) u_sva (.*);

bind asg_sgm_hpath asg_sgm_hpath_sva #(
    .LANES(LANES),
    .CNT_W(CNT_W)
) u_sva (.*);

bind asg_sgm_rpath asg_sgm_rpath_sva #(
    .LANES (LANES),
    .CNT_W (CNT_W),
    .X_W   (X_W),
    .Y_W   (Y_W),
    .OFFSET(OFFSET),
    .DEPTH (DEPTH)
) u_sva (.*);
