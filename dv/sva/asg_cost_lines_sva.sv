// Bound checker of asg_cost_lines: registered row flags against their compares.
`include "asg_defs.vh"

module asg_cost_lines_sva #(
    parameter Y_W = `ASG_HEIGHT_W
) (
    input logic           clk,
    input logic           rst_n,
    input logic           job_clear,
    input logic [Y_W-1:0] height_m1,
    input logic [    1:0] radius,
    input logic           run_reg,
    input logic [Y_W-1:0] yin_reg,
    input logic           tail_reg,
    input logic           in_row_reg,
    input logic [    4:0] clamp_reg,
    input logic [    4:0] read_window_reg,
    input logic [    4:0] in_window
);

  localparam ROWS = 5;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_clear);

  // ROW FLAGS
  // The flags are loaded from the next row count, so within a job they must
  // equal the compares of the present count with the job height.
  a_in_row :
  assert property (run_reg |-> in_row_reg == ((yin_reg <= height_m1) && !tail_reg));

  genvar v;
  generate
    for (v = 0; v < ROWS; v = v + 1) begin : g_rows
      localparam [Y_W-1:0] BACK = ROWS - 1 - v;
      wire [Y_W-1:0] above = (yin_reg < BACK) ? '0 : (yin_reg - BACK);

      a_clamp :
      assert property (run_reg |-> clamp_reg[v] == (above > height_m1));
    end
  endgenerate

  a_read_window :
  assert property (run_reg && $stable(radius) |-> read_window_reg == in_window);

endmodule

bind asg_cost_lines asg_cost_lines_sva #(.Y_W(Y_W)) u_sva (.*);
