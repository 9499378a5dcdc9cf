// Bound checker of asg_cost: handshakes, markers and group order.
`include "asg_defs.vh"

module asg_cost_sva #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16,
    parameter G_W       = (MAX_DISP / LANES > 1) ? $clog2(MAX_DISP / LANES) : 1,
    parameter X_W       = $clog2(MAX_WIDTH) + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_start,
    input logic                         job_clear,
    input logic [     `ASG_WIDTH_W-1:0] par_width,
    input logic [    `ASG_HEIGHT_W-1:0] par_height,
    input logic [     `ASG_NDISP_W-1:0] par_ndisp,
    input logic [       `ASG_WIN_W-1:0] par_window,
    input logic                         s_dl_valid,
    input logic                         s_dl_ready,
    input logic [    `ASG_CENSUS_W-1:0] s_dl_data,
    input logic [     `ASG_GRADS_W-1:0] s_dl_grads,
    input logic                         s_dl_poison,
    input logic                         s_dl_eol,
    input logic                         s_dl_eof,
    input logic                         s_dr_valid,
    input logic                         s_dr_ready,
    input logic [    `ASG_CENSUS_W-1:0] s_dr_data,
    input logic                         s_dr_poison,
    input logic                         s_dr_eol,
    input logic                         s_dr_eof,
    input logic                         m_cost_valid,
    input logic                         m_cost_ready,
    input logic [LANES*`ASG_COST_W-1:0] m_cost_data,
    input logic [     `ASG_GRADS_W-1:0] m_cost_grads,
    input logic                         m_cost_flag,
    input logic                         m_cost_first,
    input logic                         m_cost_last,
    input logic                         m_cost_eol,
    input logic                         m_cost_eof,
    input logic [   `ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    input logic [   `ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt,
    input logic                         g0_valid_reg,
    input logic [              G_W-1:0] g0_group_reg,
    input logic                         slot_pop,
    input logic [              G_W-1:0] slot_krow,
    input logic [              G_W-1:0] groups_m1_reg,
    input logic [              G_W-1:0] krow_b_reg,
    input logic [         MAX_DISP-1:0] bank_sel_reg,
    input logic [              X_W-1:0] g0_col_reg,
    input logic [                 14:0] g0_taps_reg,
    input logic [                  1:0] g0_hi_idx_reg
);

  localparam LANES_LOG2 = $clog2(LANES);
  localparam MAX_G = MAX_DISP / LANES;

  default clocking @(posedge clk);
  endclocking
  // A job clear may drop the inputs in mid-transfer, as every unit returns
  // to idle together.
  default disable iff (!rst_n || job_clear);

  wire left_take = s_dl_valid && s_dl_ready;
  wire right_take = s_dr_valid && s_dr_ready;
  wire cost_take = m_cost_valid && m_cost_ready;

  // INPUT HANDSHAKES
  a_inputs_in_step :
  assert property (left_take == right_take);

  a_left_hold :
  assert property (s_dl_valid && !s_dl_ready && !job_clear |=> s_dl_valid && $stable(
      {s_dl_data, s_dl_grads, s_dl_poison, s_dl_eol, s_dl_eof}
  ));

  a_right_hold :
  assert property (s_dr_valid && !s_dr_ready && !job_clear |=> s_dr_valid && $stable(
      {s_dr_data, s_dr_poison, s_dr_eol, s_dr_eof}
  ));

  // OUTPUT HANDSHAKE
  a_cost_hold :
  assert property (m_cost_valid && !m_cost_ready && !job_clear |=> m_cost_valid && $stable(
      {m_cost_data, m_cost_grads, m_cost_flag, m_cost_first, m_cost_last, m_cost_eol, m_cost_eof}
  ));

  a_cost_idle_after_clear :
  assert property (job_clear |=> !m_cost_valid);

  a_ecc_bounded :
  assert property ((ecc_corr_cnt + ecc_uncorr_cnt) <= 8);

  // MARKERS
  // Columns, rows and groups are counted here from the job size, and every
  // marker must sit on exactly the transfer that the count names.
  int in_col;
  int in_row;
  int out_group;
  int out_col;
  int out_row;
  int groups;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      in_col    <= 0;
      in_row    <= 0;
      out_group <= 0;
      out_col   <= 0;
      out_row   <= 0;
      groups    <= int'(par_ndisp >> LANES_LOG2);
    end else begin
      if (left_take) begin
        if (in_col == int'(par_width) - 1) begin
          in_col <= 0;
          in_row <= in_row + 1;
        end else begin
          in_col <= in_col + 1;
        end
      end
      if (cost_take) begin
        if (out_group == groups - 1) begin
          out_group <= 0;
          if (out_col == int'(par_width) - 1) begin
            out_col <= 0;
            out_row <= out_row + 1;
          end else begin
            out_col <= out_col + 1;
          end
        end else begin
          out_group <= out_group + 1;
        end
      end
    end
  end

  a_left_eol :
  assert property (left_take |-> s_dl_eol == (in_col == int'(par_width) - 1));
  a_right_eol :
  assert property (right_take |-> s_dr_eol == (in_col == int'(par_width) - 1));
  a_left_eof :
  assert property (left_take |-> s_dl_eof == (s_dl_eol && in_row == int'(par_height) - 1));
  a_right_eof :
  assert property (right_take |-> s_dr_eof == (s_dr_eol && in_row == int'(par_height) - 1));
  a_left_rows :
  assert property (left_take |-> in_row < int'(par_height));

  a_cost_first :
  assert property (cost_take |-> m_cost_first == (out_group == 0));
  a_cost_last :
  assert property (cost_take |-> m_cost_last == (out_group == groups - 1));
  a_cost_eol :
  assert property (cost_take |-> m_cost_eol == (m_cost_last && out_col == int'(par_width) - 1));
  a_cost_eof :
  assert property (cost_take |-> m_cost_eof == (m_cost_eol && out_row == int'(par_height) - 1));
  a_cost_rows :
  assert property (cost_take |-> out_row < int'(par_height));

  // every group of one pixel carries the same gradients and flag
  logic [`ASG_GRADS_W-1:0] pixel_grads;
  logic                    pixel_flag;
  always_ff @(posedge clk) begin
    if (cost_take && m_cost_first) begin
      pixel_grads <= m_cost_grads;
      pixel_flag  <= m_cost_flag;
    end
  end

  a_cost_pixel_side :
  assert property (cost_take && !m_cost_first |->
      m_cost_grads == pixel_grads && m_cost_flag == pixel_flag);

  // WINDOW ROWS
  // The stepped bank rows equal krow - g and krow - g - 1, modulo G, and the
  // window's read select of bank b names the first for b <= c mod LANES and
  // the second for the other banks.
  logic [G_W-1:0] g0_krow_reg;
  always_ff @(posedge clk) begin
    if (slot_pop) begin
      g0_krow_reg <= slot_krow;
    end
  end

  // The sums reach 3 G - 2, which overflows G_W + 1 bits at six and seven groups of
  // eight, so they are formed in 32 bits.
  wire [31:0] rows = 32'(groups_m1_reg) + 32'd1;
  wire [31:0] row_a = (32'(g0_krow_reg) + rows - 32'(g0_group_reg)) % rows;
  wire [31:0] row_b = (32'(g0_krow_reg) + rows + rows - 32'(g0_group_reg) - 32'd1) % rows;

  logic [MAX_DISP-1:0] bank_sel_ref;
  always_comb begin
    bank_sel_ref = '0;
    for (int b = 0; b < LANES; b++) begin
      int row;
      row = (b <= int'(g0_col_reg[LANES_LOG2-1:0])) ? int'(row_a) : int'(row_b);
      bank_sel_ref[b*MAX_G+row] = 1'b1;
    end
  end

  a_window_rows :
  assert property (g0_valid_reg |-> 32'(krow_b_reg) == row_b && bank_sel_reg == bank_sel_ref);

  // FLAG HISTORY
  // Each tap names one of the five left poison entries and the high index one
  // of the three right entries.
  a_taps_in_range :
  assert property (g0_valid_reg |-> g0_taps_reg[2:0] <= 3'd4 && g0_taps_reg[5:3] <= 3'd4 &&
      g0_taps_reg[8:6] <= 3'd4 && g0_taps_reg[11:9] <= 3'd4 && g0_taps_reg[14:12] <= 3'd4);
  a_hi_idx_in_range :
  assert property (g0_valid_reg |-> g0_hi_idx_reg <= 2'd2);

  c_cost_stall :
  cover property (m_cost_valid && !m_cost_ready);
  c_cost_eof :
  cover property (cost_take && m_cost_eof);

endmodule

bind asg_cost asg_cost_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .LANES    (LANES)
) u_sva (
    .*,
    .bank_sel_reg(u_window.bank_sel_reg)
);
