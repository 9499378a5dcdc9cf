// Descriptor rules checked at SUBMIT, one flag per REFUSE field bit.
`include "asg_defs.vh"

module asg_regs_check #(
    parameter MAX_WIDTH = 1024,
    parameter MAX_DISP  = 128,
    parameter LANES     = 16
) (
    input  wire [        `ASG_WIDTH_W-1:0] width,
    input  wire [       `ASG_HEIGHT_W-1:0] height,
    input  wire [        `ASG_NDISP_W-1:0] ndisp,
    input  wire [          `ASG_PEN_W-1:0] p1,
    input  wire [          `ASG_PEN_W-1:0] p2,
    input  wire [          `ASG_WIN_W-1:0] window,
    input  wire                            pix12,
    input  wire                            rectify,
    input  wire                            left_addr_lsb,
    input  wire                            right_addr_lsb,
    input  wire [                     2:0] grid_addr_low,
    input  wire                            disp_addr_lsb,
    input  wire [       `ASG_STRIDE_W-1:0] left_stride,
    input  wire [       `ASG_STRIDE_W-1:0] right_stride,
    input  wire [       `ASG_STRIDE_W-1:0] grid_stride,
    input  wire [       `ASG_STRIDE_W-1:0] disp_stride,
    input  wire [       `ASG_STRIDE_W-1:0] conf_stride,
    input  wire [  `ASG_STRIPE_PASS_W-1:0] stripe_pass,
    input  wire [`ASG_STRIPE_MARGIN_W-1:0] stripe_margin,
    output wire                            bad_width,
    output wire                            bad_height,
    output wire                            bad_disp,
    output wire                            bad_penalty,
    output wire                            bad_window,
    output wire                            bad_align,
    output wire                            bad_stride,
    output wire                            bad_stripe
);

  localparam MIN_WIDTH = (MAX_WIDTH < 64) ? MAX_WIDTH : 64;
  localparam MIN_DISP = (MAX_DISP < 32) ? MAX_DISP : 32;
  localparam [`ASG_WIDTH_W-1:0] WIDTH_LOW = MIN_WIDTH[`ASG_WIDTH_W-1:0];
  localparam [`ASG_WIDTH_W-1:0] WIDTH_HIGH = MAX_WIDTH[`ASG_WIDTH_W-1:0];
  localparam [`ASG_NDISP_W-1:0] DISP_LOW = MIN_DISP[`ASG_NDISP_W-1:0];
  localparam [`ASG_NDISP_W-1:0] DISP_HIGH = MAX_DISP[`ASG_NDISP_W-1:0];
  localparam LANE_BITS = $clog2(LANES);
  localparam SIZE_W = 20;

  // SIZES
  // A width above MAX_WIDTH is a stripe job, up to the bypass or rectify limit
  wire [`ASG_WIDTH_W-1:0] width_limit = rectify ? `ASG_WIDTH_RECTIFY_MAX : `ASG_WIDTH_BYPASS_MAX;
  wire stripe_job = (width > WIDTH_HIGH);

  assign bad_width = (width < WIDTH_LOW) || (width > width_limit);
  assign bad_height = (height < `ASG_HEIGHT_MIN) || (height > `ASG_HEIGHT_MAX);
  assign bad_disp = (ndisp < DISP_LOW) || (ndisp > DISP_HIGH) ||
      (ndisp[LANE_BITS-1:0] != {LANE_BITS{1'b0}});
  assign bad_penalty = (p1 > `ASG_PEN_MAX) || (p2 > `ASG_PEN_MAX);
  assign bad_window = (window != 3'd1) && (window != 3'd3) && (window != 3'd5);

  // ALIGNMENT
  wire image_aligned = !pix12 || (!left_addr_lsb && !right_addr_lsb);
  wire grid_aligned = !rectify || (grid_addr_low == 3'd0);

  assign bad_align = !image_aligned || disp_addr_lsb || !grid_aligned;

  // STRIDES
  // Grid columns NX = ceil((W - 1) / 16) + 1, so a grid row holds 8 NX bytes
  wire [SIZE_W-1:0] width_bytes = {{(SIZE_W - `ASG_WIDTH_W) {1'b0}}, width};
  wire [SIZE_W-1:0] width_words = width_bytes << 1;
  wire [SIZE_W-1:0] image_row = pix12 ? width_words : width_bytes;
  wire [SIZE_W-1:0] grid_columns = ((width_bytes + 20'd14) >> 4) + 20'd1;
  wire [SIZE_W-1:0] grid_row = grid_columns << 3;

  wire left_ok = ({4'd0, left_stride} >= image_row) && !(pix12 && left_stride[0]);
  wire right_ok = ({4'd0, right_stride} >= image_row) && !(pix12 && right_stride[0]);
  wire disp_ok = ({4'd0, disp_stride} >= width_words) && !disp_stride[0];
  wire conf_ok = ({4'd0, conf_stride} >= width_bytes);
  wire grid_ok = !rectify || (({4'd0, grid_stride} >= grid_row) && (grid_stride[2:0] == 3'd0));

  assign bad_stride = !(left_ok && right_ok && disp_ok && conf_ok && grid_ok);

  // STRIPE
  // In units of 16 pixels: 16 PASS <= MAX_WIDTH, 16 MARGIN >= D + 16 and
  // 16 PASS - 32 MARGIN >= 64, the last as PASS >= 2 MARGIN + 4.
  wire [SIZE_W-1:0] pass_columns = {{(SIZE_W - `ASG_STRIPE_PASS_W - 4) {1'b0}}, stripe_pass, 4'd0};
  wire [SIZE_W-1:0] margin_columns = {
    {(SIZE_W - `ASG_STRIPE_MARGIN_W - 4) {1'b0}}, stripe_margin, 4'd0
  };
  wire [SIZE_W-1:0] margin_needed = {{(SIZE_W - `ASG_NDISP_W) {1'b0}}, ndisp} + 20'd16;
  wire [SIZE_W-1:0] pass_units = {{(SIZE_W - `ASG_STRIPE_PASS_W) {1'b0}}, stripe_pass};
  wire [SIZE_W-1:0] core_units = {
    {(SIZE_W - `ASG_STRIPE_MARGIN_W - 1) {1'b0}}, stripe_margin, 1'b0
  } + 20'd4;
  wire pass_wide = (pass_columns > {{(SIZE_W - `ASG_WIDTH_W) {1'b0}}, WIDTH_HIGH});
  wire margin_narrow = (margin_columns < margin_needed);
  wire core_narrow = (pass_units < core_units);

  assign bad_stripe = stripe_job && (pass_wide || margin_narrow || core_narrow);

endmodule
