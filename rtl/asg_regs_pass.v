// Pass geometry of the running job: the pass ports and the next pass of a stripe job.
`include "asg_defs.vh"

module asg_regs_pass #(
    parameter MAX_WIDTH = 1024,
    parameter STRIPES   = 1
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            load,
    input  wire                            advance,
    input  wire [        `ASG_WIDTH_W-1:0] head_width,
    input  wire [  `ASG_STRIPE_PASS_W-1:0] head_pass,
    input  wire [`ASG_STRIPE_MARGIN_W-1:0] head_margin,
    input  wire                            head_pix12,
    input  wire [         `ASG_ADDR_W-1:0] head_left_addr,
    input  wire [         `ASG_ADDR_W-1:0] head_right_addr,
    input  wire [         `ASG_ADDR_W-1:0] head_grid_addr,
    input  wire [         `ASG_ADDR_W-1:0] head_disp_addr,
    input  wire [         `ASG_ADDR_W-1:0] head_conf_addr,
    input  wire [        `ASG_WIDTH_W-1:0] job_width,
    input  wire [  `ASG_STRIPE_PASS_W-1:0] job_pass,
    input  wire [`ASG_STRIPE_MARGIN_W-1:0] job_margin,
    input  wire                            job_pix12,
    input  wire                            job_rectify,
    input  wire [         `ASG_ADDR_W-1:0] job_left_addr,
    input  wire [         `ASG_ADDR_W-1:0] job_right_addr,
    input  wire [         `ASG_ADDR_W-1:0] job_grid_addr,
    input  wire [         `ASG_ADDR_W-1:0] job_disp_addr,
    input  wire [         `ASG_ADDR_W-1:0] job_conf_addr,
    output wire [        `ASG_WIDTH_W-1:0] pass_width,
    output wire [ `ASG_STRIP_COLUMN_W-1:0] pass_strip_last,
    output wire [          `ASG_COL_W-1:0] pass_core_first,
    output wire [        `ASG_WIDTH_W-1:0] pass_core_width,
    output wire [         `ASG_ADDR_W-1:0] pass_left_addr,
    output wire [         `ASG_ADDR_W-1:0] pass_right_addr,
    output wire [         `ASG_ADDR_W-1:0] pass_grid_addr,
    output wire [         `ASG_ADDR_W-1:0] pass_disp_addr,
    output wire [         `ASG_ADDR_W-1:0] pass_conf_addr,
    output wire                            pass_last,
    output wire                            next_ready
);

  localparam COL_W = `ASG_BOUND_W;
  localparam SUM_W = COL_W + 1;
  localparam LOW_W = COL_W + 1;  // widest address offset, 2 c0 or a bpp
  localparam HIGH_W = `ASG_ADDR_W - LOW_W;
  localparam [`ASG_WIDTH_W-1:0] WIDTH_HIGH = MAX_WIDTH[`ASG_WIDTH_W-1:0];

  // Last strip column of a pass that ends before column end: ((end - 1) bpp) >> 7.
  // The low bits of the column only select bytes inside a strip.
  function [`ASG_STRIP_COLUMN_W-1:0] strip_of;
    input [COL_W-1:0] end_column;
    input pix12;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [COL_W-1:0] last_column;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      last_column = end_column - 1'b1;
      strip_of = pix12 ? last_column[10:6] : last_column[11:7];
    end
  endfunction

  // FIRST PASS
  // A job that is not a stripe job is one pass over the whole image
  wire stripe_head = (STRIPES != 0) && (head_width > WIDTH_HIGH);
  wire [COL_W-1:0] head_pass_columns = {head_pass, 4'd0};
  wire [COL_W-1:0] head_margin_columns = {head_margin, 4'd0};
  wire [COL_W-1:0] head_end = stripe_head ? head_pass_columns : head_width[COL_W-1:0];
  wire [COL_W-1:0] head_core_end = stripe_head ?
      (head_pass_columns - head_margin_columns) : head_width[COL_W-1:0];
  wire [`ASG_WIDTH_W-1:0] head_pass_width = stripe_head ?
      {{(`ASG_WIDTH_W - COL_W) {1'b0}}, head_pass_columns} : head_width;
  wire [`ASG_WIDTH_W-1:0] head_core_width = stripe_head ?
      {{(`ASG_WIDTH_W - COL_W) {1'b0}}, head_core_end} : head_width;

  // NEXT PASS
  // Three register stages from the running pass, settled well before the
  // pass can end: core start c = e - M, input start a = c - M, input end
  // min(W, a + P), core end e' - M or W for the last pass. The addresses
  // take two stages more, the offset added to the low 13 bits with the carry
  // registered and then the carry into the upper bits, as one 32-bit sum
  // behind the offset select is too long for the clock.
  wire [COL_W-1:0] pass_columns = {job_pass, 4'd0};
  wire [COL_W-1:0] margin_columns = {job_margin, 4'd0};

  reg [COL_W-1:0] core_end_reg;
  reg last_reg;
  reg [2:0] settle_reg;

  reg [COL_W-1:0] step_first_reg;
  reg [COL_W-1:0] step_start_reg;
  reg [SUM_W-1:0] step_reach_reg;

  reg [COL_W-1:0] bound_first_reg;
  reg [COL_W-1:0] bound_start_reg;
  reg [COL_W-1:0] bound_end_reg;
  reg [COL_W-1:0] bound_core_end_reg;
  reg bound_last_reg;

  reg [COL_W-1:0] next_core_end_reg;
  reg next_last_reg;
  reg [`ASG_WIDTH_W-1:0] next_width_reg;
  reg [`ASG_STRIP_COLUMN_W-1:0] next_strip_last_reg;
  reg [`ASG_COL_W-1:0] next_core_first_reg;
  reg [`ASG_WIDTH_W-1:0] next_core_width_reg;
  reg [`ASG_ADDR_W-1:0] next_left_addr_reg;
  reg [`ASG_ADDR_W-1:0] next_right_addr_reg;
  reg [`ASG_ADDR_W-1:0] next_grid_addr_reg;
  reg [`ASG_ADDR_W-1:0] next_disp_addr_reg;
  reg [`ASG_ADDR_W-1:0] next_conf_addr_reg;

  reg [LOW_W-1:0] start_offset_reg;
  reg [LOW_W-1:0] node_offset_reg;
  reg [LOW_W-1:0] core_offset_reg;

  reg [LOW_W:0] left_low_reg;
  reg [LOW_W:0] right_low_reg;
  reg [LOW_W:0] grid_low_reg;
  reg [LOW_W:0] disp_low_reg;
  reg [LOW_W:0] conf_low_reg;

  wire [SUM_W-1:0] reach = {1'b0, core_end_reg} - {1'b0, margin_columns} + {1'b0, pass_columns};
  wire reach_last = ({{(`ASG_WIDTH_W - SUM_W) {1'b0}}, step_reach_reg} >= job_width);
  wire [COL_W-1:0] job_end = job_width[COL_W-1:0];

  // Input offset in bytes of a bypass pass, zero with rectify
  wire [LOW_W-1:0] start_offset = job_pix12 ? {bound_start_reg, 1'b0} : {1'b0, bound_start_reg};
  wire [LOW_W-1:0] start_bytes = job_rectify ? {LOW_W{1'b0}} : start_offset;
  wire [LOW_W-1:0] node_bytes = {2'b00, bound_start_reg[COL_W-1:1]};
  wire [LOW_W-1:0] core_bytes = {1'b0, bound_first_reg};

  // Address sums, low part with its carry
  function [LOW_W:0] low_sum;
    input [LOW_W-1:0] base;
    input [LOW_W-1:0] offset;
    begin
      low_sum = {1'b0, base} + {1'b0, offset};
    end
  endfunction

  function [`ASG_ADDR_W-1:0] full_sum;
    input [HIGH_W-1:0] high;
    input [LOW_W:0] low;
    begin
      full_sum = {high + {{(HIGH_W - 1) {1'b0}}, low[LOW_W]}, low[LOW_W-1:0]};
    end
  endfunction

  wire [`ASG_COL_W-1:0] next_core_first =
      bound_first_reg[`ASG_COL_W-1:0] - bound_start_reg[`ASG_COL_W-1:0];
  wire [COL_W-1:0] next_width = bound_end_reg - bound_start_reg;
  wire [COL_W-1:0] next_core_width = bound_core_end_reg - bound_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_first_reg      <= {COL_W{1'b0}};
      step_start_reg      <= {COL_W{1'b0}};
      step_reach_reg      <= {SUM_W{1'b0}};
      bound_first_reg     <= {COL_W{1'b0}};
      bound_start_reg     <= {COL_W{1'b0}};
      bound_end_reg       <= {COL_W{1'b0}};
      bound_core_end_reg  <= {COL_W{1'b0}};
      bound_last_reg      <= 1'b0;
      next_core_end_reg   <= {COL_W{1'b0}};
      next_last_reg       <= 1'b0;
      next_width_reg      <= {`ASG_WIDTH_W{1'b0}};
      next_strip_last_reg <= {`ASG_STRIP_COLUMN_W{1'b0}};
      next_core_first_reg <= {`ASG_COL_W{1'b0}};
      next_core_width_reg <= {`ASG_WIDTH_W{1'b0}};
      next_left_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      next_right_addr_reg <= {`ASG_ADDR_W{1'b0}};
      next_grid_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      next_disp_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      next_conf_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      start_offset_reg    <= {LOW_W{1'b0}};
      node_offset_reg     <= {LOW_W{1'b0}};
      core_offset_reg     <= {LOW_W{1'b0}};
      left_low_reg        <= {(LOW_W + 1) {1'b0}};
      right_low_reg       <= {(LOW_W + 1) {1'b0}};
      grid_low_reg        <= {(LOW_W + 1) {1'b0}};
      disp_low_reg        <= {(LOW_W + 1) {1'b0}};
      conf_low_reg        <= {(LOW_W + 1) {1'b0}};
    end else if (STRIPES != 0) begin
      // core start and input start of the next pass, and its reach
      step_first_reg      <= core_end_reg;
      step_start_reg      <= core_end_reg - margin_columns;
      step_reach_reg      <= reach;

      // input and core ends, clipped at W in the last pass
      bound_first_reg     <= step_first_reg;
      bound_start_reg     <= step_start_reg;
      bound_end_reg       <= reach_last ? job_end : step_reach_reg[COL_W-1:0];
      bound_core_end_reg  <= reach_last ? job_end : (step_reach_reg[COL_W-1:0] - margin_columns);
      bound_last_reg      <= reach_last;

      // port values
      next_core_end_reg   <= bound_core_end_reg;
      next_last_reg       <= bound_last_reg;
      next_width_reg      <= {{(`ASG_WIDTH_W - COL_W) {1'b0}}, next_width};
      next_strip_last_reg <= strip_of(bound_end_reg, job_pix12);
      next_core_first_reg <= next_core_first;
      next_core_width_reg <= {{(`ASG_WIDTH_W - COL_W) {1'b0}}, next_core_width};

      // address offsets
      start_offset_reg    <= start_bytes;
      node_offset_reg     <= node_bytes;
      core_offset_reg     <= core_bytes;

      // address low parts, then the upper parts
      left_low_reg        <= low_sum(job_left_addr[LOW_W-1:0], start_offset_reg);
      right_low_reg       <= low_sum(job_right_addr[LOW_W-1:0], start_offset_reg);
      grid_low_reg        <= low_sum(job_grid_addr[LOW_W-1:0], node_offset_reg);
      disp_low_reg        <= low_sum(job_disp_addr[LOW_W-1:0], {core_offset_reg[LOW_W-2:0], 1'b0});
      conf_low_reg        <= low_sum(job_conf_addr[LOW_W-1:0], core_offset_reg);

      next_left_addr_reg  <= full_sum(job_left_addr[`ASG_ADDR_W-1:LOW_W], left_low_reg);
      next_right_addr_reg <= full_sum(job_right_addr[`ASG_ADDR_W-1:LOW_W], right_low_reg);
      next_grid_addr_reg  <= full_sum(job_grid_addr[`ASG_ADDR_W-1:LOW_W], grid_low_reg);
      next_disp_addr_reg  <= full_sum(job_disp_addr[`ASG_ADDR_W-1:LOW_W], disp_low_reg);
      next_conf_addr_reg  <= full_sum(job_conf_addr[`ASG_ADDR_W-1:LOW_W], conf_low_reg);
    end
  end

  // RUNNING PASS
  reg [`ASG_WIDTH_W-1:0] width_reg;
  reg [`ASG_STRIP_COLUMN_W-1:0] strip_last_reg;
  reg [`ASG_COL_W-1:0] core_first_reg;
  reg [`ASG_WIDTH_W-1:0] core_width_reg;
  reg [`ASG_ADDR_W-1:0] left_addr_reg;
  reg [`ASG_ADDR_W-1:0] right_addr_reg;
  reg [`ASG_ADDR_W-1:0] grid_addr_reg;
  reg [`ASG_ADDR_W-1:0] disp_addr_reg;
  reg [`ASG_ADDR_W-1:0] conf_addr_reg;
  wire advance_pass = advance && (STRIPES != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg      <= {`ASG_WIDTH_W{1'b0}};
      strip_last_reg <= {`ASG_STRIP_COLUMN_W{1'b0}};
      core_first_reg <= {`ASG_COL_W{1'b0}};
      core_width_reg <= {`ASG_WIDTH_W{1'b0}};
      left_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      right_addr_reg <= {`ASG_ADDR_W{1'b0}};
      grid_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      disp_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      conf_addr_reg  <= {`ASG_ADDR_W{1'b0}};
      core_end_reg   <= {COL_W{1'b0}};
      last_reg       <= 1'b1;
    end else if (load) begin
      width_reg      <= head_pass_width;
      strip_last_reg <= strip_of(head_end, head_pix12);
      core_first_reg <= {`ASG_COL_W{1'b0}};
      core_width_reg <= head_core_width;
      left_addr_reg  <= head_left_addr;
      right_addr_reg <= head_right_addr;
      grid_addr_reg  <= head_grid_addr;
      disp_addr_reg  <= head_disp_addr;
      conf_addr_reg  <= head_conf_addr;
      core_end_reg   <= head_core_end;
      last_reg       <= !stripe_head;
    end else if (advance_pass) begin
      width_reg      <= next_width_reg;
      strip_last_reg <= next_strip_last_reg;
      core_first_reg <= next_core_first_reg;
      core_width_reg <= next_core_width_reg;
      left_addr_reg  <= next_left_addr_reg;
      right_addr_reg <= next_right_addr_reg;
      grid_addr_reg  <= next_grid_addr_reg;
      disp_addr_reg  <= next_disp_addr_reg;
      conf_addr_reg  <= next_conf_addr_reg;
      core_end_reg   <= next_core_end_reg;
      last_reg       <= next_last_reg;
    end
  end

  // SETTLING
  // The next pass is ready five cycles after a pass is loaded
  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 3'd0;
    end else if (load || advance_pass) begin
      settle_reg <= 3'd5;
    end else if (settle_reg != 3'd0) begin
      settle_reg <= settle_reg - 1'b1;
    end
  end

  assign pass_width      = width_reg;
  assign pass_strip_last = strip_last_reg;
  assign pass_core_first = core_first_reg;
  assign pass_core_width = core_width_reg;
  assign pass_left_addr  = left_addr_reg;
  assign pass_right_addr = right_addr_reg;
  assign pass_grid_addr  = grid_addr_reg;
  assign pass_disp_addr  = disp_addr_reg;
  assign pass_conf_addr  = conf_addr_reg;
  assign pass_last       = last_reg || (STRIPES == 0);
  assign next_ready      = (settle_reg == 3'd0);

endmodule
