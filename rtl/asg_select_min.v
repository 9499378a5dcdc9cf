// Minimum of a group of lanes and its lowest lane index, with an optional
// register after level SPLIT of the tree.
module asg_select_min #(
    parameter LANES  = 16,
    parameter VAL_W  = 10,
    parameter SPLIT  = 0,
    parameter LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  wire                   clk,
    input  wire                   load,
    input  wire [VAL_W*LANES-1:0] in_val,
    output wire [      VAL_W-1:0] min_val,
    output wire [     LANE_W-1:0] min_lane
);

  localparam LEVELS = $clog2(LANES);

  genvar lv;
  genvar n;
  generate
    for (lv = 0; lv <= LEVELS; lv = lv + 1) begin : g_level
      localparam NODES = LANES >> lv;

      wire [ VAL_W*NODES-1:0] val;
      wire [LANE_W*NODES-1:0] lane;
      wire [ VAL_W*NODES-1:0] node_val;
      wire [LANE_W*NODES-1:0] node_lane;

      // pipeline register between levels
      if (SPLIT > 0 && lv == SPLIT) begin : g_register
        reg [ VAL_W*NODES-1:0] val_reg;
        reg [LANE_W*NODES-1:0] lane_reg;

        always @(posedge clk) begin
          if (load) begin
            val_reg  <= node_val;
            lane_reg <= node_lane;
          end
        end

        assign val  = val_reg;
        assign lane = lane_reg;
      end else begin : g_direct
        assign val  = node_val;
        assign lane = node_lane;
      end

      if (lv == 0) begin : g_leaf
        for (n = 0; n < NODES; n = n + 1) begin : g_node
          assign node_val[n*VAL_W+:VAL_W]    = in_val[n*VAL_W+:VAL_W];
          assign node_lane[n*LANE_W+:LANE_W] = n[LANE_W-1:0];
        end
      end else begin : g_inner
        for (n = 0; n < NODES; n = n + 1) begin : g_node
          wire [ VAL_W-1:0] low_val;
          wire [ VAL_W-1:0] high_val;
          wire [LANE_W-1:0] low_lane;
          wire [LANE_W-1:0] high_lane;
          wire              take_high;

          assign low_val = g_level[lv-1].val[(2*n)*VAL_W+:VAL_W];
          assign high_val = g_level[lv-1].val[(2*n+1)*VAL_W+:VAL_W];
          assign low_lane = g_level[lv-1].lane[(2*n)*LANE_W+:LANE_W];
          assign high_lane = g_level[lv-1].lane[(2*n+1)*LANE_W+:LANE_W];

          // ties keep the lower lane
          assign take_high = (high_val < low_val);
          assign node_val[n*VAL_W+:VAL_W] = take_high ? high_val : low_val;
          assign node_lane[n*LANE_W+:LANE_W] = take_high ? high_lane : low_lane;
        end
      end
    end
  endgenerate

  assign min_val  = g_level[LEVELS].val[VAL_W-1:0];
  assign min_lane = g_level[LEVELS].lane[LANE_W-1:0];

endmodule
