// Combinational minimum tree over a fixed number of levels, odd entries pass up.
module asg_sgm_min #(
    parameter N      = 16,  // input values
    parameter W      = 8,   // bits per value
    parameter LEVELS = 4,   // compare levels
    parameter N_OUT  = 1    // ceil(N / 2^LEVELS), given by the instance
) (
    input  wire [    N*W-1:0] in_values,
    output wire [N_OUT*W-1:0] out_values
);

  // Two levels are taken at once as a minimum of four by all-pairs compares,
  // which is about half as deep as two compare-and-select levels. An odd last
  // level is a plain pair.
  localparam STEPS = LEVELS / 2;
  localparam ROW_W = N * W;

  // entries left after a number of four-way steps
  function integer count_after;
    input integer steps;
    integer step;
    begin
      count_after = N;
      for (step = 0; step < steps; step = step + 1) begin
        count_after = (count_after + 3) / 4;
      end
    end
  endfunction

  localparam PAIR_COUNT = count_after(STEPS);

  // row s holds the entries left after s four-way steps
  wire [(STEPS+1)*ROW_W-1:0] step_values;
  wire [        N_OUT*W-1:0] pair_values;

  assign step_values[ROW_W-1:0] = in_values;

  // FOUR-WAY STEPS
  genvar s;
  genvar i;
  genvar k;
  generate
    for (s = 0; s < STEPS; s = s + 1) begin : g_step
      localparam IN_COUNT = count_after(s);
      localparam OUT_COUNT = count_after(s + 1);

      for (i = 0; i < N; i = i + 1) begin : g_entry
        if (i < OUT_COUNT) begin : g_four
          wire [4*W-1:0] four;
          wire [    3:0] present;

          for (k = 0; k < 4; k = k + 1) begin : g_in
            if (4 * i + k < IN_COUNT) begin : g_used
              assign present[k]   = 1'b1;
              assign four[k*W+:W] = step_values[s*ROW_W+(4*i+k)*W+:W];
            end else begin : g_absent
              assign present[k]   = 1'b0;
              assign four[k*W+:W] = {W{1'b0}};
            end
          end

          // Only the value of the pick is needed here.
          /* verilator lint_off PINCONNECTEMPTY */
          asg_sgm_pick #(
              .CANDS(4),
              .W    (W)
          ) u_pick (
              .cand_values(four),
              .cand_used  (present),
              .wins       (),
              .min_value  (step_values[(s+1)*ROW_W+i*W+:W])
          );
          /* verilator lint_on PINCONNECTEMPTY */
        end else begin : g_unused
          assign step_values[(s+1)*ROW_W+i*W+:W] = {W{1'b0}};
        end
      end
    end
  endgenerate

  // LAST PAIR LEVEL
  // The entries past the count left by the four-way steps are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W-1:0] pair_in = step_values[STEPS*ROW_W+:ROW_W];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (i = 0; i < N_OUT; i = i + 1) begin : g_pair
      if (LEVELS % 2 == 0) begin : g_none
        assign pair_values[i*W+:W] = pair_in[i*W+:W];
      end else if (i < PAIR_COUNT / 2) begin : g_two
        wire [W-1:0] low = pair_in[2*i*W+:W];
        wire [W-1:0] high = pair_in[(2*i+1)*W+:W];
        assign pair_values[i*W+:W] = (high < low) ? high : low;
      end else if ((i == PAIR_COUNT / 2) && (PAIR_COUNT % 2 == 1)) begin : g_odd
        assign pair_values[i*W+:W] = pair_in[(PAIR_COUNT-1)*W+:W];
      end else begin : g_unused
        assign pair_values[i*W+:W] = {W{1'b0}};
      end
    end
  endgenerate

  assign out_values = pair_values;

endmodule
