// Checkers of asg_census: handshakes, stream markers, output space and the line RAM schedule.
`include "asg_defs.vh"

module asg_census_sva #(
    parameter MAX_WIDTH = 1024
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_start,
    input logic                       job_clear,
    input logic [   `ASG_WIDTH_W-1:0] par_width,
    input logic [  `ASG_HEIGHT_W-1:0] par_height,
    input logic                       s_pix_valid,
    input logic                       s_pix_ready,
    input logic [     `ASG_PIX_W-1:0] s_pix_data,
    input logic                       s_pix_poison,
    input logic                       s_pix_eol,
    input logic                       s_pix_eof,
    input logic                       m_desc_valid,
    input logic                       m_desc_ready,
    input logic [  `ASG_CENSUS_W-1:0] m_desc_data,
    input logic [   `ASG_GRADS_W-1:0] m_desc_grads,
    input logic                       m_desc_poison,
    input logic                       m_desc_eol,
    input logic                       m_desc_eof,
    input logic [                2:0] out_committed,
    input logic                       run_reg,
    input logic                       step,
    input logic [  `ASG_HEIGHT_W-1:0] pass_reg,
    input logic [                2:0] pass_mod6_reg,
    input logic [$clog2(MAX_WIDTH):0] col_reg,
    input logic                       input_pass_reg,
    input logic [  `ASG_HEIGHT_W-1:0] height_reg,
    input logic [    `ASG_HEIGHT_W:0] tail_reg,
    input logic [$clog2(MAX_WIDTH):0] last_x_reg,
    input logic [  `ASG_HEIGHT_W-1:0] ahead_pass_reg,
    input logic [    `ASG_HEIGHT_W:0] ahead_left_reg
);

  localparam int OUT_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // RESET AND IDLE
  // disable iff takes current values, so a rule that spans the clear cycle
  // also excludes it in its antecedent.
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_desc_valid && !s_pix_ready);
  a_idle_no_ready :
  assert property (!run_reg |-> !s_pix_ready);

  // The registered input flag follows the pass count.
  a_input_pass :
  assert property (run_reg |-> input_pass_reg == (pass_reg < par_height));

  // The job copies of the parameters, and the pass after next with its
  // distance to H + 5, which the row sources are formed from.
  a_param_copies :
  assert property (run_reg |-> int'(height_reg) == int'(par_height) &&
                   int'(tail_reg) == int'(par_height) + 3 &&
                   int'(last_x_reg) == (int'(par_width) - 1) % (2 * MAX_WIDTH));
  a_ahead_counts :
  assert property (run_reg |-> int'(ahead_pass_reg) == int'(pass_reg) + 2 &&
                   int'(ahead_left_reg) == ((int'(pass_reg) <= int'(par_height) + 3) ?
                                            int'(par_height) + 3 - int'(pass_reg) : 0));

  // HANDSHAKES
  a_desc_hold :
  assert property (m_desc_valid && !m_desc_ready && !job_clear |=> m_desc_valid && $stable(
      {m_desc_data, m_desc_grads, m_desc_poison, m_desc_eol, m_desc_eof}
  ));
  a_desc_eof_eol :
  assert property (m_desc_valid && m_desc_eof |-> m_desc_eol);
  a_poison_zero :
  assert property (m_desc_valid && m_desc_poison |-> m_desc_data == '0 && m_desc_grads == '0);
  a_out_space :
  assert property (int'(out_committed) <= OUT_DEPTH);

  // INPUT MARKERS
  int in_x;
  int in_y;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      in_x <= 0;
      in_y <= 0;
    end else if (s_pix_valid && s_pix_ready) begin
      if (in_x == int'(par_width) - 1) begin
        in_x <= 0;
        in_y <= in_y + 1;
      end else begin
        in_x <= in_x + 1;
      end
    end
  end
  a_pix_eol :
  assert property (s_pix_valid && s_pix_ready |-> s_pix_eol == (in_x == int'(par_width) - 1));
  a_pix_eof :
  assert property (s_pix_valid && s_pix_ready |-> s_pix_eof == (s_pix_eol &&
                                                                in_y == int'(par_height) - 1));

  // OUTPUT MARKERS
  int out_x;
  int out_y;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      out_x <= 0;
      out_y <= 0;
    end else if (m_desc_valid && m_desc_ready) begin
      if (m_desc_eol) begin
        out_x <= 0;
        out_y <= out_y + 1;
      end else begin
        out_x <= out_x + 1;
      end
    end
  end
  a_desc_eol :
  assert property (m_desc_valid |-> m_desc_eol == (out_x == int'(par_width) - 1));
  a_desc_eof :
  assert property (m_desc_valid && m_desc_eol |-> m_desc_eof == (out_y == int'(par_height) - 1));
  a_desc_in_frame :
  assert property (m_desc_valid |-> out_y < int'(par_height));

  // The output never waits on the input once the last input row is in.
  // The next pass count, the tail flag and the sources of the pass after next
  // are registered from these, so they must have held since the last cycle
  // whenever a column but the first is formed.
  a_pass_settled :
  assert property (run_reg && (col_reg != 0) |-> $stable(
      pass_reg
  ) && $stable(
      pass_mod6_reg
  ) && $stable(
      par_height
  ));

  a_flush_without_input :
  assert property (run_reg && in_y == int'(par_height) && int'(out_committed) < OUT_DEPTH |-> step);

endmodule

// Checker of the line RAM schedule: a one-port line is never read and written in one cycle.
module asg_census_lines_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       job_clear,
    input logic       rd_ahead,
    input logic       rd_first,
    input logic       wr_any,
    input logic [5:0] need_cur,
    input logic [5:0] need_next,
    input logic [2:0] write_line
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  logic [5:0] line_read_ahead;
  logic [5:0] line_read_first;
  logic [5:0] line_write;
  assign line_read_ahead = rd_ahead ? need_cur : 6'd0;
  assign line_read_first = rd_first ? need_next : 6'd0;
  assign line_write = wr_any ? (6'd1 << write_line) : 6'd0;

  a_read_write_apart :
  assert property (((line_read_ahead | line_read_first) & line_write) == 6'd0);
  a_reads_apart :
  assert property ((line_read_ahead & line_read_first) == 6'd0);
  a_write_line :
  assert property (wr_any |-> write_line < 6);

endmodule

bind asg_census asg_census_sva #(.MAX_WIDTH(MAX_WIDTH)) u_sva (.*);
bind asg_census_lines asg_census_lines_sva u_sva (.*);
