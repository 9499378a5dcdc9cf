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
  function [W-1:0] min_of_four;
    input [4*W-1:0] values;
    input [3:0] present;
    reg [15:0] low_first;  // entry 4a+b: value a at most value b, for a < b
    reg [3:0] wins;
    reg [W-1:0] result;
    integer a;
    integer b;
    begin
      low_first = 16'd0;
      for (a = 0; a < 4; a = a + 1) begin
        for (b = a + 1; b < 4; b = b + 1) begin
          low_first[4*a+b] = (values[a*W+:W] <= values[b*W+:W]);
        end
      end

      // the lowest value wins, the first of equal ones
      for (a = 0; a < 4; a = a + 1) begin
        wins[a] = present[a];
        for (b = 0; b < 4; b = b + 1) begin
          if ((b < a) && present[b]) begin
            wins[a] = wins[a] && !low_first[4*b+a];
          end else if ((b > a) && present[b]) begin
            wins[a] = wins[a] && low_first[4*a+b];
          end
        end
      end

      result = {W{1'b0}};
      for (a = 0; a < 4; a = a + 1) begin
        if (wins[a]) begin
          result = result | values[a*W+:W];
        end
      end
      min_of_four = result;
    end
  endfunction

  reg     [N*W-1:0] level_values;
  reg     [4*W-1:0] four;
  reg     [    3:0] present;
  integer           count;
  integer           level;
  integer           i;
  integer           k;

  always @* begin
    level_values = in_values;
    count = N;
    four = {(4 * W) {1'b0}};
    present = 4'b0000;

    // FOUR-WAY STEPS
    for (level = 0; level + 1 < LEVELS; level = level + 2) begin
      for (i = 0; i < N; i = i + 1) begin
        if (i < (count + 3) / 4) begin
          for (k = 0; k < 4; k = k + 1) begin
            present[k]   = (4 * i + k < count);
            four[k*W+:W] = present[k] ? level_values[(4*i+k)*W+:W] : {W{1'b0}};
          end
          level_values[i*W+:W] = min_of_four(four, present);
        end
      end
      count = (count + 3) / 4;
    end

    // LAST PAIR LEVEL
    if (LEVELS % 2 == 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (i < count / 2) begin
          if (level_values[(2*i+1)*W+:W] < level_values[2*i*W+:W]) begin
            level_values[i*W+:W] = level_values[(2*i+1)*W+:W];
          end else begin
            level_values[i*W+:W] = level_values[2*i*W+:W];
          end
        end else if ((i == count / 2) && (count % 2 == 1)) begin
          level_values[i*W+:W] = level_values[(count-1)*W+:W];
        end
      end
    end
  end

  assign out_values = level_values[N_OUT*W-1:0];

endmodule
