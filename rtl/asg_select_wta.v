// Winner, second best and the neighbour sums of each pixel from its group stream.
`include "asg_defs.vh"

module asg_select_wta #(
    parameter MAX_DISP = 128,
    parameter LANES    = 16,
    parameter MAX_G    = MAX_DISP / LANES,
    parameter G_W      = $clog2(MAX_G + 1),
    parameter GI_W     = (MAX_G > 1) ? $clog2(MAX_G) : 1,
    parameter D_W      = $clog2(MAX_DISP)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        advance,
    input  wire [             G_W-1:0] num_groups,
    input  wire                        in_valid,
    input  wire [`ASG_SUM_W*LANES-1:0] in_data,
    input  wire [            GI_W-1:0] in_group,
    input  wire                        in_first,
    input  wire                        in_last,
    input  wire                        in_flag,
    output wire                        px_valid,
    output wire [             D_W-1:0] px_dstar,
    output wire [      `ASG_SUM_W-1:0] px_best,
    output wire [      `ASG_SUM_W-1:0] px_second,
    output wire [      `ASG_SUM_W-1:0] px_minus,
    output wire [      `ASG_SUM_W-1:0] px_plus,
    output wire                        px_flag
);

  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam SUM_W = `ASG_SUM_W;
  localparam GROUP_W = SUM_W * LANES;
  localparam MASK_W = SUM_W + 1;  // pass-two sums with a masked code
  localparam RING_DEPTH = MAX_G + 5;  // covers the first pass latency
  localparam TREE_SPLIT = ($clog2(LANES) + 1) / 2;
  localparam RING_W = $clog2(RING_DEPTH);
  localparam [RING_W-1:0] RING_LAST = RING_DEPTH[RING_W-1:0] - 1'b1;

  // GROUP RING
  reg  [GROUP_W-1:0] ring_reg      [0:RING_DEPTH-1];
  reg  [ RING_W-1:0] ring_wr_reg;
  reg  [ RING_W-1:0] ring_base_reg;
  wire [ RING_W-1:0] ring_wr_inc;
  wire [ RING_W-1:0] pixel_base;

  assign ring_wr_inc = (ring_wr_reg == RING_LAST) ? {RING_W{1'b0}} : ring_wr_reg + 1'b1;
  assign pixel_base  = in_first ? ring_wr_reg : ring_base_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ring_wr_reg   <= {RING_W{1'b0}};
      ring_base_reg <= {RING_W{1'b0}};
    end else if (advance && in_valid) begin
      ring_wr_reg   <= ring_wr_inc;
      ring_base_reg <= pixel_base;
    end
  end

  always @(posedge clk) begin
    if (advance && in_valid) begin
      ring_reg[ring_wr_reg] <= in_data;
    end
  end

  // PASS ONE LANE MINIMUM
  wire [ SUM_W-1:0] group_min;
  wire [LANE_W-1:0] group_lane;

  asg_select_min #(
      .LANES(LANES),
      .VAL_W(SUM_W),
      .SPLIT(TREE_SPLIT)
  ) u_min_first (
      .clk     (clk),
      .load    (advance && in_valid),
      .in_val  (in_data),
      .min_val (group_min),
      .min_lane(group_lane)
  );

  reg              t1_valid_reg;
  reg [  GI_W-1:0] t1_group_reg;
  reg              t1_first_reg;
  reg              t1_last_reg;
  reg              t1_flag_reg;
  reg [RING_W-1:0] t1_base_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      t1_valid_reg <= 1'b0;
    end else if (advance) begin
      t1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && in_valid) begin
      t1_group_reg <= in_group;
      t1_first_reg <= in_first;
      t1_last_reg  <= in_last;
      t1_flag_reg  <= in_flag;
      t1_base_reg  <= pixel_base;
    end
  end

  reg              s1_valid_reg;
  reg [ SUM_W-1:0] s1_min_reg;
  reg [   D_W-1:0] s1_arg_reg;
  reg              s1_first_reg;
  reg              s1_last_reg;
  reg              s1_flag_reg;
  reg [RING_W-1:0] s1_base_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && t1_valid_reg) begin
      s1_min_reg   <= group_min;
      s1_arg_reg   <= {t1_group_reg, group_lane};
      s1_first_reg <= t1_first_reg;
      s1_last_reg  <= t1_last_reg;
      s1_flag_reg  <= t1_flag_reg;
      s1_base_reg  <= t1_base_reg;
    end
  end

  // PASS ONE RUNNING MINIMUM
  reg  [SUM_W-1:0] run_min_reg;
  reg  [  D_W-1:0] run_arg_reg;
  wire             run_take;
  wire [SUM_W-1:0] run_min_next;
  wire [  D_W-1:0] run_arg_next;

  // later groups replace the minimum only when strictly lower
  assign run_take     = s1_first_reg || (s1_min_reg < run_min_reg);
  assign run_min_next = run_take ? s1_min_reg : run_min_reg;
  assign run_arg_next = run_take ? s1_arg_reg : run_arg_reg;

  always @(posedge clk) begin
    if (advance && s1_valid_reg) begin
      run_min_reg <= run_min_next;
      run_arg_reg <= run_arg_next;
    end
  end

  reg              p1_valid_reg;
  reg [ SUM_W-1:0] p1_best_reg;
  reg [   D_W-1:0] p1_dstar_reg;
  reg              p1_flag_reg;
  reg [RING_W-1:0] p1_base_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      p1_valid_reg <= 1'b0;
    end else if (advance) begin
      p1_valid_reg <= s1_valid_reg && s1_last_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s1_valid_reg && s1_last_reg) begin
      p1_best_reg  <= run_min_next;
      p1_dstar_reg <= run_arg_next;
      p1_flag_reg  <= s1_flag_reg;
      p1_base_reg  <= s1_base_reg;
    end
  end

  // PASS TWO SEQUENCER
  // A new pixel only arrives while the previous pass is on its last group,
  // because both passes run at one group per cycle.
  reg               p2_active_reg;
  reg  [RING_W-1:0] p2_ptr_reg;
  reg  [  GI_W-1:0] p2_group_reg;
  reg  [   D_W-1:0] p2_dstar_reg;
  reg  [ SUM_W-1:0] p2_best_reg;
  reg               p2_flag_reg;
  wire              p2_last;
  wire [RING_W-1:0] p2_ptr_inc;

  assign p2_last = ({{(G_W - GI_W) {1'b0}}, p2_group_reg} == num_groups - 1'b1);
  assign p2_ptr_inc = (p2_ptr_reg == RING_LAST) ? {RING_W{1'b0}} : p2_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      p2_active_reg <= 1'b0;
      p2_ptr_reg    <= {RING_W{1'b0}};
      p2_group_reg  <= {GI_W{1'b0}};
    end else if (advance) begin
      if (p1_valid_reg) begin
        p2_active_reg <= 1'b1;
        p2_ptr_reg    <= p1_base_reg;
        p2_group_reg  <= {GI_W{1'b0}};
      end else if (p2_active_reg) begin
        p2_active_reg <= !p2_last;
        p2_ptr_reg    <= p2_ptr_inc;
        p2_group_reg  <= p2_group_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (advance && p1_valid_reg) begin
      p2_dstar_reg <= p1_dstar_reg;
      p2_best_reg  <= p1_best_reg;
      p2_flag_reg  <= p1_flag_reg;
    end
  end

  // PASS TWO NEIGHBOURHOOD OF THE WINNER
  // The lanes within one of the winner and the lanes of its two neighbours
  // are found from the sequencer state, a cycle ahead of the ring data.
  reg  [LANES-1:0] near_lanes;
  reg  [    D_W:0] lane_disp;
  wire [    D_W:0] dstar_wide;
  wire [    D_W:0] minus_disp;
  wire [    D_W:0] plus_disp;
  wire             minus_here;
  wire             plus_here;

  assign dstar_wide = {1'b0, p2_dstar_reg};
  assign minus_disp = dstar_wide - 1'b1;
  assign plus_disp  = dstar_wide + 1'b1;

  always @(*) begin : near_scan
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      lane_disp     = {1'b0, p2_group_reg, l[LANE_W-1:0]};
      near_lanes[l] = (lane_disp + 1'b1 >= dstar_wide) && (lane_disp <= plus_disp);
    end
  end

  assign minus_here = (p2_dstar_reg != {D_W{1'b0}}) &&
                      (minus_disp[D_W:LANE_W] == {{(D_W + 1 - LANE_W - GI_W) {1'b0}}, p2_group_reg});
  assign plus_here = (plus_disp[D_W:LANE_W] == {{(D_W + 1 - LANE_W - GI_W) {1'b0}}, p2_group_reg});

  // PASS TWO RING READ
  reg               s3_valid_reg;
  reg [GROUP_W-1:0] s3_data_reg;
  reg [  LANES-1:0] s3_near_reg;
  reg               s3_minus_here_reg;
  reg               s3_plus_here_reg;
  reg [ LANE_W-1:0] s3_minus_lane_reg;
  reg [ LANE_W-1:0] s3_plus_lane_reg;
  reg               s3_first_reg;
  reg               s3_last_reg;
  reg [    D_W-1:0] s3_dstar_reg;
  reg [  SUM_W-1:0] s3_best_reg;
  reg               s3_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid_reg <= 1'b0;
    end else if (advance) begin
      s3_valid_reg <= p2_active_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && p2_active_reg) begin
      if ({1'b0, p2_ptr_reg} < RING_DEPTH[RING_W:0]) begin
        s3_data_reg <= ring_reg[p2_ptr_reg];
      end else begin
        s3_data_reg <= {GROUP_W{1'b0}};
      end
      s3_near_reg       <= near_lanes;
      s3_minus_here_reg <= minus_here;
      s3_plus_here_reg  <= plus_here;
      s3_minus_lane_reg <= minus_disp[LANE_W-1:0];
      s3_plus_lane_reg  <= plus_disp[LANE_W-1:0];
      s3_first_reg      <= (p2_group_reg == {GI_W{1'b0}});
      s3_last_reg       <= p2_last;
      s3_dstar_reg      <= p2_dstar_reg;
      s3_best_reg       <= p2_best_reg;
      s3_flag_reg       <= p2_flag_reg;
    end
  end

  // PASS TWO MASK
  reg  [MASK_W*LANES-1:0] masked;
  wire [       SUM_W-1:0] minus_sum;
  wire [       SUM_W-1:0] plus_sum;

  always @(*) begin : pass_two_mask
    integer l;
    for (l = 0; l < LANES; l = l + 1) begin
      masked[l*MASK_W+:MASK_W] = s3_near_reg[l] ? {MASK_W{1'b1}} :
                                                  {1'b0, s3_data_reg[l*SUM_W+:SUM_W]};
    end
  end

  assign minus_sum = s3_data_reg[s3_minus_lane_reg*SUM_W+:SUM_W];
  assign plus_sum  = s3_data_reg[s3_plus_lane_reg*SUM_W+:SUM_W];

  wire [MASK_W-1:0] second_group_min;
  wire [LANE_W-1:0] second_group_lane_unused;

  asg_select_min #(
      .LANES(LANES),
      .VAL_W(MASK_W),
      .SPLIT(TREE_SPLIT)
  ) u_min_second (
      .clk     (clk),
      .load    (advance && s3_valid_reg),
      .in_val  (masked),
      .min_val (second_group_min),
      .min_lane(second_group_lane_unused)
  );

  reg             t3_valid_reg;
  reg             t3_first_reg;
  reg             t3_last_reg;
  reg [  D_W-1:0] t3_dstar_reg;
  reg [SUM_W-1:0] t3_best_reg;
  reg             t3_flag_reg;
  reg             t3_minus_here_reg;
  reg             t3_plus_here_reg;
  reg [SUM_W-1:0] t3_minus_reg;
  reg [SUM_W-1:0] t3_plus_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      t3_valid_reg <= 1'b0;
    end else if (advance) begin
      t3_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s3_valid_reg) begin
      t3_first_reg      <= s3_first_reg;
      t3_last_reg       <= s3_last_reg;
      t3_dstar_reg      <= s3_dstar_reg;
      t3_best_reg       <= s3_best_reg;
      t3_flag_reg       <= s3_flag_reg;
      t3_minus_here_reg <= s3_minus_here_reg;
      t3_plus_here_reg  <= s3_plus_here_reg;
      t3_minus_reg      <= minus_sum;
      t3_plus_reg       <= plus_sum;
    end
  end

  reg              s4_valid_reg;
  reg [MASK_W-1:0] s4_min_reg;
  reg              s4_first_reg;
  reg              s4_last_reg;
  reg [   D_W-1:0] s4_dstar_reg;
  reg [ SUM_W-1:0] s4_best_reg;
  reg              s4_flag_reg;
  reg [ SUM_W-1:0] s4_minus_reg;
  reg [ SUM_W-1:0] s4_plus_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_valid_reg <= 1'b0;
    end else if (advance) begin
      s4_valid_reg <= t3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && t3_valid_reg) begin
      s4_min_reg   <= second_group_min;
      s4_first_reg <= t3_first_reg;
      s4_last_reg  <= t3_last_reg;
      s4_dstar_reg <= t3_dstar_reg;
      s4_best_reg  <= t3_best_reg;
      s4_flag_reg  <= t3_flag_reg;
    end
  end

  // neighbour sums of the winner
  always @(posedge clk) begin
    if (advance && t3_valid_reg && t3_minus_here_reg) begin
      s4_minus_reg <= t3_minus_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && t3_valid_reg && t3_plus_here_reg) begin
      s4_plus_reg <= t3_plus_reg;
    end
  end

  // PASS TWO RUNNING MINIMUM
  reg  [MASK_W-1:0] run_second_reg;
  wire [MASK_W-1:0] run_second_next;

  assign run_second_next = (s4_first_reg || (s4_min_reg < run_second_reg)) ? s4_min_reg :
                           run_second_reg;

  always @(posedge clk) begin
    if (advance && s4_valid_reg) begin
      run_second_reg <= run_second_next;
    end
  end

  reg             px_valid_reg;
  reg [  D_W-1:0] px_dstar_reg;
  reg [SUM_W-1:0] px_best_reg;
  reg [SUM_W-1:0] px_second_reg;
  reg [SUM_W-1:0] px_minus_reg;
  reg [SUM_W-1:0] px_plus_reg;
  reg             px_flag_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      px_valid_reg <= 1'b0;
    end else if (advance) begin
      px_valid_reg <= s4_valid_reg && s4_last_reg;
    end
  end

  // every group keeps at least one lane outside the winner's neighbourhood
  always @(posedge clk) begin
    if (advance && s4_valid_reg && s4_last_reg) begin
      px_dstar_reg  <= s4_dstar_reg;
      px_best_reg   <= s4_best_reg;
      px_second_reg <= run_second_next[SUM_W-1:0];
      px_minus_reg  <= s4_minus_reg;
      px_plus_reg   <= s4_plus_reg;
      px_flag_reg   <= s4_flag_reg;
    end
  end

  assign px_valid  = px_valid_reg;
  assign px_dstar  = px_dstar_reg;
  assign px_best   = px_best_reg;
  assign px_second = px_second_reg;
  assign px_minus  = px_minus_reg;
  assign px_plus   = px_plus_reg;
  assign px_flag   = px_flag_reg;

endmodule
