// Proof harness of asg_select: the right disparity comes from the sums of the left map.
`include "asg_defs.vh"

// ENVIRONMENT
module asg_select_formal_env #(
    parameter MAX_WIDTH = 16,
    parameter MAX_DISP  = 8,
    parameter LANES     = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_start,
    input wire                        job_clear,
    input wire [    `ASG_WIDTH_W-1:0] par_width,
    input wire [   `ASG_HEIGHT_W-1:0] par_height,
    input wire [    `ASG_NDISP_W-1:0] par_ndisp,
    input wire [    `ASG_RATIO_W-1:0] par_ratio,
    input wire                        s_sum_valid,
    input wire                        s_sum_ready,
    input wire [`ASG_SUM_W*LANES-1:0] s_sum_data,
    input wire                        s_sum_flag,
    input wire                        s_sum_first,
    input wire                        s_sum_last,
    input wire                        s_sum_eol,
    input wire                        s_sum_eof,
    input wire                        m_sel_valid,
    input wire                        m_sel_ready,
    input wire                        m_sel_eol
);

  localparam MIN_WIDTH = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;

  reg first_cycle = 1'b1;
  reg job_on_reg;
  reg sum_wait_reg;
  reg [`ASG_SUM_W*LANES+4:0] sum_past_reg;
  reg [`ASG_WIDTH_W+`ASG_HEIGHT_W+`ASG_NDISP_W+`ASG_RATIO_W-1:0] par_past_reg;
  wire [`ASG_WIDTH_W+`ASG_HEIGHT_W+`ASG_NDISP_W+`ASG_RATIO_W-1:0] par_now = {
    par_width, par_height, par_ndisp, par_ratio
  };
  wire [`ASG_SUM_W*LANES+4:0] sum_now = {
    s_sum_flag, s_sum_first, s_sum_last, s_sum_eol, s_sum_eof, s_sum_data
  };

  // group, pixel and row of the next transfer
  reg [3:0] group_reg;
  reg [`ASG_WIDTH_W-1:0] x_reg;
  reg [`ASG_HEIGHT_W-1:0] y_reg;
  wire [3:0] group_last = par_ndisp[5:2] - 1'b1;
  wire sum_take = s_sum_valid && s_sum_ready;
  wire at_last = (group_reg == group_last);
  wire at_eol = at_last && (x_reg == par_width - 1'b1);

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    sum_wait_reg <= rst_n && !job_clear && s_sum_valid && !s_sum_ready;
    sum_past_reg <= sum_now;
    par_past_reg <= par_now;
    if (!rst_n || job_clear) begin
      job_on_reg <= 1'b0;
    end else if (job_start) begin
      job_on_reg <= 1'b1;
    end
    if (!rst_n || job_clear || job_start) begin
      group_reg <= 4'd0;
      x_reg     <= 0;
      y_reg     <= 0;
    end else if (sum_take) begin
      if (at_last) begin
        group_reg <= 4'd0;
        if (x_reg == par_width - 1'b1) begin
          x_reg <= 0;
          y_reg <= y_reg + 1'b1;
        end else begin
          x_reg <= x_reg + 1'b1;
        end
      end else begin
        group_reg <= group_reg + 1'b1;
      end
    end
  end

  always @* begin
    if (first_cycle) assume (!rst_n);
    if (job_start) assume (!job_on_reg && !job_clear && rst_n);
    assume ((par_width >= MIN_WIDTH) && (par_width <= MAX_WIDTH));
    assume ((par_ndisp >= MIN_DISP) && (par_ndisp <= MAX_DISP) && (par_ndisp % LANES == 0));
    assume ((par_height >= `ASG_HEIGHT_MIN) && (par_height <= `ASG_HEIGHT_MAX));
    if (job_on_reg && !first_cycle) assume (par_now == par_past_reg);
    // the group stream of the upstream unit, markers placed by its own counts
    if (s_sum_valid) begin
      assume (job_on_reg && (y_reg < par_height));
      assume (s_sum_first == (group_reg == 4'd0));
      assume (s_sum_last == at_last);
      assume (s_sum_eol == at_eol);
      assume (s_sum_eof == (at_eol && (y_reg == par_height - 1'b1)));
    end
    if (sum_wait_reg) begin
      assume (s_sum_valid);
      assume (sum_now == sum_past_reg);
    end
  end

  // REACHABILITY
  always @* begin
    if (rst_n && !job_clear) cover (m_sel_valid && m_sel_ready);
  end

endmodule

// RIGHT DISPARITY OF ONE CHOSEN RIGHT PIXEL
// Bound into asg_select, so that the input register feeding asg_select_right
// and the running minima inside it are both in view.
module asg_select_right_formal #(
    parameter LANES = 4,
    parameter GI_W  = 1,
    parameter D_W   = 3,
    parameter X_W   = 5
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        clear,
    input wire                        advance,
    input wire [               D_W:0] num_disp,
    input wire [             X_W-1:0] width,
    input wire [            GI_W-1:0] group_reg,
    input wire [             X_W-1:0] x_reg,
    input wire                        in_valid_reg,
    input wire [`ASG_SUM_W*LANES-1:0] in_data_reg,
    input wire [            GI_W-1:0] in_group_reg,
    input wire                        in_first_reg,
    input wire                        in_last_reg,
    input wire [             X_W-1:0] in_x_reg,
    input wire                        in_row_end_reg
);

  localparam SUM_W = `ASG_SUM_W;
  localparam MAX_DISP = 1 << D_W;
  localparam [GI_W-1:0] LAST_GROUP = MAX_DISP / LANES - 1;

  reg first_cycle = 1'b1;
  wire [X_W-1:0] pick_free;  // undriven: the proof chooses the right pixel
  reg [X_W-1:0] pick_xr;
  reg [SUM_W-1:0] best_val_reg;
  reg [D_W-1:0] best_d_reg;
  reg best_valid_reg;
  reg [SUM_W-1:0] best_val;
  reg [D_W-1:0] best_d;
  reg best_valid;
  reg [D_W:0] lane_disp;
  integer l;

  wire step = rst_n && !clear && advance && in_valid_reg;

  // Lanes are visited in ascending d and a strict compare keeps the lowest d.
  always @* begin
    best_val   = best_val_reg;
    best_d     = best_d_reg;
    best_valid = best_valid_reg;
    for (l = 0; l < LANES; l = l + 1) begin
      lane_disp = in_group_reg * LANES + l;
      if (step && (lane_disp < num_disp) && ({1'b0, in_x_reg} == {1'b0, pick_xr} + lane_disp)) begin
        if ((lane_disp == 0) || (in_data_reg[l*SUM_W+:SUM_W] < best_val)) begin
          best_val = in_data_reg[l*SUM_W+:SUM_W];
          best_d   = lane_disp[D_W-1:0];
        end
        best_valid = (lane_disp == 0) ? 1'b1 : best_valid;
      end
    end
  end

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (first_cycle) pick_xr <= pick_free;
    if (!rst_n || clear) begin
      best_valid_reg <= 1'b0;
    end else begin
      best_valid_reg <= best_valid;
    end
    best_val_reg <= best_val;
    best_d_reg   <= best_d;
  end

  wire emit = u_right.emit;
  wire [X_W:0] emit_xr = u_right.emit_xr;

  always @* begin
    if (rst_n && !clear) cover (emit && (emit_xr == {1'b0, pick_xr}) && (pick_xr == 2));
    if (rst_n && !clear && emit && (emit_xr == {1'b0, pick_xr})) begin
      assert (best_valid);
      assert (u_right.upd_d[(LANES-1)*D_W+:D_W] == best_d);
    end
  end

  // GROUP LAST TAKEN BY THE RUNNING MINIMA
  reg seen_reg;
  reg [X_W-1:0] last_x_reg;
  reg [GI_W-1:0] last_group_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_reg <= 1'b0;
    end else if (step) begin
      seen_reg       <= 1'b1;
      last_x_reg     <= in_x_reg;
      last_group_reg <= in_group_reg;
    end
  end

  function [X_W+GI_W-1:0] follow;
    input [X_W-1:0] x;
    input [GI_W-1:0] group;
    begin
      if (group != LAST_GROUP) follow = {x, group + 1'b1};
      else if (x == width - 1'b1) follow = {{X_W{1'b0}}, {GI_W{1'b0}}};
      else follow = {x + 1'b1, {GI_W{1'b0}}};
    end
  endfunction

  wire [X_W+GI_W-1:0] next_pos = seen_reg ? follow(last_x_reg, last_group_reg) : {(X_W + GI_W) {1'b0}};
  wire [X_W-1:0] pick_k = last_x_reg - pick_xr;

  // INDUCTIVE STRENGTHENING
  // The groups reach the running minima in stream order, and the entry of the
  // chosen right pixel holds the minimum of the disparities taken so far.
  always @* begin
    if (rst_n && !first_cycle) begin
      assert (x_reg < width);
      assert ((u_formal_env.group_reg == group_reg) && (u_formal_env.x_reg == x_reg));
      if (seen_reg) assert (last_x_reg < width);
      if (in_valid_reg) begin
        assert ({in_x_reg, in_group_reg} == next_pos);
        assert (in_first_reg == (in_group_reg == 0));
        assert (in_last_reg == (in_group_reg == LAST_GROUP));
        assert (in_row_end_reg == (in_last_reg && (in_x_reg == width - 1'b1)));
        assert ({x_reg, group_reg} == follow(in_x_reg, in_group_reg));
      end else begin
        assert ({x_reg, group_reg} == next_pos);
      end
      if (seen_reg && (last_x_reg >= pick_xr)) assert (best_valid_reg);
      if (seen_reg && (last_x_reg >= pick_xr) && (pick_k < MAX_DISP)) begin
        assert (u_right.rm_val_reg[pick_k[D_W-1:0]*SUM_W+:SUM_W] == best_val_reg);
        assert (u_right.rm_d_reg[pick_k[D_W-1:0]*D_W+:D_W] == best_d_reg);
      end
    end
  end

endmodule

bind asg_select asg_select_formal_env #(
    .MAX_WIDTH(MAX_WIDTH),
    .MAX_DISP (MAX_DISP),
    .LANES    (LANES)
) u_formal_env (.*);

bind asg_select asg_select_right_formal #(
    .LANES(LANES),
    .GI_W (GI_W),
    .D_W  (D_W),
    .X_W  (X_W)
) u_formal (.*);
