// Census window: column shift register, edge replication, descriptor and gradients.
`include "asg_defs.vh"

module asg_census_window #(
    parameter LEFT = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_clear,
    input  wire [   `ASG_THRESH_W-1:0] par_thresh,
    // column items from the column former
    input  wire                        step,
    input  wire [7*(`ASG_PIX_W+1)-1:0] col_pixels,
    input  wire                        col_emit,
    input  wire [                 2:0] col_left,
    input  wire [                 2:0] col_right,
    input  wire                        col_eol,
    input  wire                        col_eof,
    // descriptors, one per emitting column item, two cycles later
    output wire                        m_valid,
    output wire [   `ASG_CENSUS_W-1:0] m_desc,
    output wire [    `ASG_GRADS_W-1:0] m_grads,
    output wire                        m_poison,
    output wire                        m_eol,
    output wire                        m_eof,
    output wire [                 1:0] pipe_count
);

  localparam ROWS = 7;
  localparam COLS = 9;
  localparam CENTRE_ROW = 3;
  localparam CENTRE_COL = 4;
  localparam PIX_W = `ASG_PIX_W + 1;
  localparam COL_W = ROWS * PIX_W;
  localparam SUM_W = `ASG_PIX_W + 1;

  // COLUMN SHIFT REGISTER
  // Slot 8 holds the newest column. Columns of the previous and the next
  // pass share the register, and replication picks the edge column instead.
  reg [COL_W-1:0] shift_reg[0:COLS-1];

  always @(posedge clk) begin : column_shift
    integer j;
    if (step) begin
      for (j = 0; j < COLS - 1; j = j + 1) begin
        shift_reg[j] <= shift_reg[j+1];
      end
      shift_reg[COLS-1] <= col_pixels;
    end
  end

  // STAGE 1 CONTROL
  reg       s1_valid_reg;
  reg [2:0] s1_left_reg;
  reg [2:0] s1_right_reg;
  reg       s1_eol_reg;
  reg       s1_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= step & col_emit;
    end
  end

  always @(posedge clk) begin
    if (step && col_emit) begin
      s1_left_reg  <= col_left;
      s1_right_reg <= col_right;
      s1_eol_reg   <= col_eol;
      s1_eof_reg   <= col_eof;
    end
  end

  // EDGE REPLICATION
  // col_left and col_right are the distances of the output pixel to the
  // left and right image edges, saturated at 4.
  // Slot j left of the centre is replaced when j < 4 - left, slot 5 + i
  // right of it when i >= right. A distance of 4 replaces nothing, so the
  // edge index needs only the low two bits.
  reg  [COL_W-1:0] window_next                                          [0:COLS-1];
  wire [COL_W-1:0] left_edge = shift_reg[CENTRE_COL-s1_left_reg[1:0]];
  wire [COL_W-1:0] right_edge = shift_reg[CENTRE_COL+s1_right_reg[1:0]];
  wire [      3:0] left_mask = 4'b1111 >> s1_left_reg;
  wire [      3:0] right_mask = 4'b1111 << s1_right_reg;

  always @(*) begin : edge_replicate
    integer j;
    for (j = 0; j < COLS; j = j + 1) begin
      window_next[j] = shift_reg[j];
    end
    for (j = 0; j < CENTRE_COL; j = j + 1) begin
      if (left_mask[j]) begin
        window_next[j] = left_edge;
      end
      if (right_mask[j]) begin
        window_next[CENTRE_COL+1+j] = right_edge;
      end
    end
  end

  // STAGE 2 WINDOW
  reg [COL_W-1:0] window_reg   [0:COLS-1];
  reg             s2_valid_reg;
  reg             s2_eol_reg;
  reg             s2_eof_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin : window_load
    integer j;
    if (s1_valid_reg) begin
      for (j = 0; j < COLS; j = j + 1) begin
        window_reg[j] <= window_next[j];
      end
      s2_eol_reg <= s1_eol_reg;
      s2_eof_reg <= s1_eof_reg;
    end
  end

  // CENSUS BITS
  // Bit k runs over rows from the top and columns from the left, skipping
  // the centre.
  reg  [`ASG_CENSUS_W-1:0] census;
  reg                      poison;
  wire [   `ASG_PIX_W-1:0] centre = window_reg[CENTRE_COL][CENTRE_ROW*PIX_W+:`ASG_PIX_W];
  wire [        SUM_W-1:0] bound = {1'b0, centre} + {1'b0, par_thresh};

  always @(*) begin : census_bits
    integer r;
    integer j;
    integer k;
    reg [PIX_W-1:0] pix;
    k      = 0;
    poison = 1'b0;
    census = {`ASG_CENSUS_W{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      for (j = 0; j < COLS; j = j + 1) begin
        pix    = window_reg[j][r*PIX_W+:PIX_W];
        poison = poison | pix[PIX_W-1];
        if (r != CENTRE_ROW || j != CENTRE_COL) begin
          census[k] = ({1'b0, pix[PIX_W-2:0]} > bound);
          k = k + 1;
        end
      end
    end
  end

  // PATH GRADIENTS
  function [`ASG_GRAD_W-1:0] abs_diff;
    input [`ASG_PIX_W-1:0] a;
    input [`ASG_PIX_W-1:0] b;
    begin
      abs_diff = (a > b) ? a - b : b - a;
    end
  endfunction

  wire [`ASG_GRADS_W-1:0] grads;

  generate
    if (LEFT != 0) begin : g_grads
      wire [`ASG_PIX_W-1:0] pix_left = window_reg[CENTRE_COL-1][CENTRE_ROW*PIX_W+:`ASG_PIX_W];
      wire [`ASG_PIX_W-1:0] pix_upleft = window_reg[CENTRE_COL-1][(CENTRE_ROW-1)*PIX_W+:`ASG_PIX_W];
      wire [`ASG_PIX_W-1:0] pix_up = window_reg[CENTRE_COL][(CENTRE_ROW-1)*PIX_W+:`ASG_PIX_W];
      wire [`ASG_PIX_W-1:0] pix_upright = window_reg[CENTRE_COL+1][(CENTRE_ROW-1)*PIX_W+:`ASG_PIX_W];

      assign grads = {
        abs_diff(centre, pix_upright),
        abs_diff(centre, pix_up),
        abs_diff(centre, pix_upleft),
        abs_diff(centre, pix_left)
      };
    end else begin : g_no_grads
      assign grads = {`ASG_GRADS_W{1'b0}};
    end
  endgenerate

  // OUTPUT
  // A poisoned pixel anywhere in the window zeroes the descriptor and its
  // gradients, so nothing downstream depends on damaged values.
  assign m_valid    = s2_valid_reg;
  assign m_desc     = poison ? {`ASG_CENSUS_W{1'b0}} : census;
  assign m_grads    = poison ? {`ASG_GRADS_W{1'b0}} : grads;
  assign m_poison   = poison;
  assign m_eol      = s2_eol_reg;
  assign m_eof      = s2_eof_reg;
  assign pipe_count = {1'b0, s1_valid_reg} + {1'b0, s2_valid_reg};

endmodule
