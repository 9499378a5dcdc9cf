// Vertical and horizontal box sums, shift and saturation of one lane group.
`include "asg_defs.vh"

module asg_cost_sum #(
    parameter MAX_DISP   = 128,
    parameter LANES      = 16,
    parameter G_W        = (MAX_DISP / LANES > 1) ? $clog2(MAX_DISP / LANES) : 1,
    parameter LANES_LOG2 = $clog2(LANES),
    parameter ROWS       = 5,
    parameter HAM_W      = 6,
    parameter VSUM_W     = 9
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire adv,

    // job constants
    input wire [       1:0] radius,
    input wire [       1:0] shift,
    input wire [VSUM_W-1:0] outside_sum,

    // group from the issue stage
    input wire                    in_valid,
    input wire [         G_W-1:0] in_group,
    input wire                    in_first,
    input wire                    in_last,
    input wire                    in_emit,
    input wire                    in_eol,
    input wire                    in_eof,
    input wire [  LANES_LOG2-1:0] in_split,
    input wire [       LANES-1:0] in_mask_col,
    input wire [       LANES-1:0] in_mask_x,
    input wire [            14:0] in_taps,
    input wire [`ASG_GRADS_W-1:0] in_grads,
    input wire                    in_flag,

    // Hamming distances, registered with the same enable
    input wire [LANES*ROWS*HAM_W-1:0] ham,

    output reg                         m_cost_valid,
    output reg [LANES*`ASG_COST_W-1:0] m_cost_data,
    output reg [     `ASG_GRADS_W-1:0] m_cost_grads,
    output reg                         m_cost_flag,
    output reg                         m_cost_first,
    output reg                         m_cost_last,
    output reg                         m_cost_eol,
    output reg                         m_cost_eof
);

  localparam COST_W = `ASG_COST_W;
  localparam GRADS_W = `ASG_GRADS_W;
  localparam MAX_G = MAX_DISP / LANES;
  localparam HIST = 4;  // earlier columns kept per group
  localparam TAPS = 5;
  localparam PAIR_W = VSUM_W + 1;
  localparam BOX_W = VSUM_W + 3;
  localparam CTRL_W = 6;

  // STAGE 1: VERTICAL SUMS
  reg                  g1_valid_reg;
  reg [       G_W-1:0] g1_group_reg;
  reg [    CTRL_W-1:0] g1_ctrl_reg;  // first, last, emit, eol, eof, flag
  reg [LANES_LOG2-1:0] g1_split_reg;
  reg [     LANES-1:0] g1_mask_col_reg;
  reg [     LANES-1:0] g1_mask_x_reg;
  reg [          14:0] g1_taps_reg;
  reg [   GRADS_W-1:0] g1_grads_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      g1_valid_reg <= 1'b0;
    end else if (adv) begin
      g1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (adv && in_valid) begin
      g1_group_reg    <= in_group;
      g1_ctrl_reg     <= {in_first, in_last, in_emit, in_eol, in_eof, in_flag};
      g1_split_reg    <= in_split;
      g1_mask_col_reg <= in_mask_col;
      g1_mask_x_reg   <= in_mask_x;
      g1_taps_reg     <= in_taps;
      g1_grads_reg    <= in_grads;
    end
  end

  reg [LANES*VSUM_W-1:0] lane_sum;

  always @(*) begin : vertical
    reg     [LANES*VSUM_W-1:0] bank_sum;
    reg     [  LANES_LOG2-1:0] bank;
    integer                    b;
    integer                    r;
    integer                    l;
    for (b = 0; b < LANES; b = b + 1) begin
      bank_sum[b*VSUM_W+:VSUM_W] = {VSUM_W{1'b0}};
      for (r = 0; r < ROWS; r = r + 1) begin
        bank_sum[b*VSUM_W+:VSUM_W] = bank_sum[b*VSUM_W+:VSUM_W] +
            {{(VSUM_W - HAM_W) {1'b0}}, ham[(b*ROWS+r)*HAM_W+:HAM_W]};
      end
    end
    // lane l of the group reads bank (c - l) mod LANES
    for (l = 0; l < LANES; l = l + 1) begin
      bank = g1_split_reg - l[LANES_LOG2-1:0];
      lane_sum[l*VSUM_W+:VSUM_W] = g1_mask_col_reg[l] ? bank_sum[bank*VSUM_W+:VSUM_W] : outside_sum;
    end
  end

  // STAGE 2: HORIZONTAL TAPS
  // The group history is read through a one-hot group select, copied per lane
  // so that the read does not wait for a decode and a wide tree.
  reg [MAX_G-1:0] group_sel;

  always @(*) begin : group_decode
    integer k;
    for (k = 0; k < MAX_G; k = k + 1) begin
      group_sel[k] = (g1_group_reg == k[G_W-1:0]);
    end
  end

  reg                    g2_valid_reg;
  reg [         G_W-1:0] g2_group_reg;
  reg [      CTRL_W-1:0] g2_ctrl_reg;
  reg [       LANES-1:0] g2_mask_x_reg;
  reg [            14:0] g2_taps_reg;
  reg [     GRADS_W-1:0] g2_grads_reg;
  reg [LANES*VSUM_W-1:0] g2_vsum_reg;
  reg [ LANES*MAX_G-1:0] g2_group_sel_reg;  // one-hot group, per lane

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      g2_valid_reg <= 1'b0;
    end else if (adv) begin
      g2_valid_reg <= g1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (adv && g1_valid_reg) begin
      g2_group_reg <= g1_group_reg;
      g2_ctrl_reg <= g1_ctrl_reg;
      g2_mask_x_reg <= g1_mask_x_reg;
      g2_taps_reg <= g1_taps_reg;
      g2_grads_reg <= g1_grads_reg;
      g2_vsum_reg <= lane_sum;
      g2_group_sel_reg <= {LANES{group_sel}};
    end
  end

  // Vertical sums of the last four columns, per group. A group's entries
  // are clocked only when that group passes, and only as deep as the window
  // needs.
  wire [MAX_G*HIST*LANES*VSUM_W-1:0] hist_flat;
  genvar g;
  genvar h;
  generate
    for (g = 0; g < MAX_G; g = g + 1) begin : g_group
      for (h = 0; h < HIST; h = h + 1) begin : g_hist
        wire                    in_depth;
        wire                    hist_clk;
        reg  [LANES*VSUM_W-1:0] vsum_reg;

        if (h < 2) begin : g_always
          assign in_depth = 1'b1;
        end else begin : g_window
          localparam [1:0] NEED = h - 1;
          assign in_depth = (radius >= NEED);
        end

        asg_clock_gate u_gate (
            .clk (clk),
            .en  (adv && g2_valid_reg && (g2_group_reg == g) && in_depth),
            .gclk(hist_clk)
        );

        if (h == 0) begin : g_first
          always @(posedge hist_clk) begin
            vsum_reg <= g2_vsum_reg;
          end
        end else begin : g_next
          always @(posedge hist_clk) begin
            vsum_reg <= hist_flat[((g*HIST+h-1)*LANES)*VSUM_W+:LANES*VSUM_W];
          end
        end

        assign hist_flat[((g*HIST+h)*LANES)*VSUM_W+:LANES*VSUM_W] = vsum_reg;
      end
    end
  endgenerate

  // Tap u of the box lies u - 2 columns off the centre. The taps are added in
  // pairs of equal distance here, and the pairs outside the window are left
  // out in the next stage.
  reg [LANES*VSUM_W-1:0] centre_tap;
  reg [LANES*PAIR_W-1:0] inner_pair;
  reg [LANES*PAIR_W-1:0] outer_pair;

  always @(*) begin : taps
    reg     [HIST*VSUM_W-1:0] lane_hist;
    reg     [TAPS*VSUM_W-1:0] tap;
    reg     [            2:0] tap_index;
    reg     [            1:0] tap_slot;
    integer                   k;
    integer                   e;
    integer                   l;
    integer                   u;
    for (l = 0; l < LANES; l = l + 1) begin
      lane_hist = {HIST * VSUM_W{1'b0}};
      for (k = 0; k < MAX_G; k = k + 1) begin
        for (e = 0; e < HIST; e = e + 1) begin
          lane_hist[e*VSUM_W+:VSUM_W] = lane_hist[e*VSUM_W+:VSUM_W] |
              (hist_flat[((k*HIST+e)*LANES+l)*VSUM_W+:VSUM_W] &
              {VSUM_W{g2_group_sel_reg[l*MAX_G+k]}});
        end
      end
      for (u = 0; u < TAPS; u = u + 1) begin
        tap_index = g2_taps_reg[3*u+:3];
        tap_slot  = tap_index[1:0] - 2'd1;
        if (tap_index == 3'd0) begin
          tap[u*VSUM_W+:VSUM_W] = g2_vsum_reg[l*VSUM_W+:VSUM_W];
        end else begin
          tap[u*VSUM_W+:VSUM_W] = lane_hist[tap_slot*VSUM_W+:VSUM_W];
        end
      end
      centre_tap[l*VSUM_W+:VSUM_W] = tap[2*VSUM_W+:VSUM_W];
      inner_pair[l*PAIR_W+:PAIR_W] = {1'b0, tap[VSUM_W+:VSUM_W]} + {1'b0, tap[3*VSUM_W+:VSUM_W]};
      outer_pair[l*PAIR_W+:PAIR_W] = {1'b0, tap[0+:VSUM_W]} + {1'b0, tap[4*VSUM_W+:VSUM_W]};
    end
  end

  // STAGE 3: BOX SUMS
  // Only groups of emitted pixels enter, and a pair register outside the
  // window holds its value.
  wire                    g2_take = adv && g2_valid_reg && g2_ctrl_reg[3];
  wire                    inner_on = (radius >= 2'd1);
  wire                    outer_on = (radius >= 2'd2);

  reg                     g3_valid_reg;
  reg  [      CTRL_W-2:0] g3_ctrl_reg;  // first, last, eol, eof, flag
  reg  [             1:0] g3_pair_on_reg;  // inner, outer
  reg  [       LANES-1:0] g3_mask_x_reg;
  reg  [     GRADS_W-1:0] g3_grads_reg;
  reg  [LANES*VSUM_W-1:0] g3_centre_reg;
  reg  [LANES*PAIR_W-1:0] g3_inner_reg;
  reg  [LANES*PAIR_W-1:0] g3_outer_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      g3_valid_reg <= 1'b0;
    end else if (adv) begin
      g3_valid_reg <= g2_valid_reg && g2_ctrl_reg[3];
    end
  end

  always @(posedge clk) begin
    if (g2_take) begin
      g3_ctrl_reg <= {g2_ctrl_reg[5:4], g2_ctrl_reg[2:0]};
      g3_mask_x_reg <= g2_mask_x_reg;
      g3_grads_reg <= g2_grads_reg;
      g3_centre_reg <= centre_tap;
      g3_pair_on_reg <= {inner_on, outer_on};
    end
  end

  always @(posedge clk) begin
    if (g2_take && inner_on) begin
      g3_inner_reg <= inner_pair;
    end
  end

  always @(posedge clk) begin
    if (g2_take && outer_on) begin
      g3_outer_reg <= outer_pair;
    end
  end

  reg [LANES*COST_W-1:0] cost;

  always @(*) begin : box_sum
    reg     [BOX_W-1:0] box;
    reg     [BOX_W-1:0] scaled;
    integer             l;
    for (l = 0; l < LANES; l = l + 1) begin
      box = {{(BOX_W - VSUM_W) {1'b0}}, g3_centre_reg[l*VSUM_W+:VSUM_W]} +
          {{(BOX_W - PAIR_W) {1'b0}}, g3_inner_reg[l*PAIR_W+:PAIR_W] & {PAIR_W{g3_pair_on_reg[1]}}} +
          {{(BOX_W - PAIR_W) {1'b0}}, g3_outer_reg[l*PAIR_W+:PAIR_W] & {PAIR_W{g3_pair_on_reg[0]}}};
      scaled = box >> shift;
      if (!g3_mask_x_reg[l] || (scaled > {{(BOX_W - COST_W) {1'b0}}, `ASG_COST_MAX})) begin
        cost[l*COST_W+:COST_W] = `ASG_COST_MAX;
      end else begin
        cost[l*COST_W+:COST_W] = scaled[COST_W-1:0];
      end
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      m_cost_valid <= 1'b0;
    end else if (adv) begin
      m_cost_valid <= g3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (adv && g3_valid_reg) begin
      m_cost_data  <= cost;
      m_cost_grads <= g3_grads_reg;
      m_cost_first <= g3_ctrl_reg[4];
      m_cost_last  <= g3_ctrl_reg[3];
      m_cost_eol   <= g3_ctrl_reg[2];
      m_cost_eof   <= g3_ctrl_reg[1];
      m_cost_flag  <= g3_ctrl_reg[0];
    end
  end

endmodule
