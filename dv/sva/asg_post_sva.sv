// Bound checker of asg_post.

module asg_post_sva #(
    parameter MAX_WIDTH = 1024,
    parameter X_W       = $clog2(MAX_WIDTH) + 1,
    parameter ADDR_W    = $clog2(MAX_WIDTH)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic [     X_W-1:0] width,
    input logic [        10:0] height,
    input logic                s_sel_valid,
    input logic                s_sel_ready,
    input logic [        15:0] s_sel_disp,
    input logic [         5:0] s_sel_margin,
    input logic                s_sel_flag,
    input logic                s_sel_eol,
    input logic                s_sel_eof,
    input logic                m_out_valid,
    input logic                m_out_ready,
    input logic [        15:0] m_out_disp,
    input logic [         7:0] m_out_conf,
    input logic                m_out_eol,
    input logic                m_out_eof,
    input logic                take_pixel,
    input logic                take_flush,
    input logic                row_end,
    input logic                frame_end,
    input logic                flush_end,
    input logic                line_ren,
    input logic [  ADDR_W-1:0] line_raddr,
    input logic                line_wen,
    input logic [2*ADDR_W-1:0] stage_x_reg,
    input logic                line_rvalid,
    input logic [         1:0] stage_valid_reg,
    input logic [         1:0] stage_first_reg,
    input logic                s4_valid_reg,
    input logic [         3:0] col_count,
    input logic                col_pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // HANDSHAKES
  // disable iff takes current values, so a rule that spans a reset or clear
  // edge also excludes it in its antecedent.
  a_out_stable :
  assert property (rst_n && !clear && m_out_valid && !m_out_ready |=> m_out_valid && $stable(
      {m_out_disp, m_out_conf, m_out_eol, m_out_eof}
  ));

  a_in_stable :
  assert property (rst_n && !clear && s_sel_valid && !s_sel_ready |=> s_sel_valid && $stable(
      {s_sel_disp, s_sel_margin, s_sel_flag, s_sel_eol, s_sel_eof}
  ));

  a_out_eof_eol :
  assert property (m_out_valid && m_out_eof |-> m_out_eol);

  // MARKERS AGAINST THE OWN POSITION COUNT
  a_eol :
  assert property (take_pixel |-> s_sel_eol == row_end);
  a_eof :
  assert property (take_pixel |-> s_sel_eof == frame_end);

  // LINE RAM
  // read data arrives exactly for the stage that asked for it, except for
  // reads still in the RAM when a job is cleared
  logic [1:0] clear_recent;

  always_ff @(posedge clk) clear_recent <= {clear_recent[0], clear || !rst_n};

  a_read_aligned :
  assert property (clear_recent == 2'b00 |->
                   line_rvalid == (stage_valid_reg[1] && !stage_first_reg[1]));

  a_read_cause :
  assert property (line_ren |-> take_pixel || take_flush);

  a_read_write_apart :
  assert property (line_ren && line_wen |-> line_raddr != stage_x_reg[ADDR_W+:ADDR_W]);

  // every word is read once per frame and column: W (H - 1) rows and the flush
  int reads;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) reads <= 0;
    else if (line_ren) reads <= (take_flush && flush_end) ? 0 : reads + 1;
  end

  a_reads_per_frame :
  assert property (take_flush && flush_end |-> reads + 1 == int'(width) * int'(height));

  // COLUMN QUEUE
  // entries are reserved at the read, so a push always finds room
  a_col_room :
  assert property (s4_valid_reg |-> col_count < 8 || col_pop);

endmodule

bind asg_post asg_post_sva #(.MAX_WIDTH(MAX_WIDTH)) u_sva (.*);
