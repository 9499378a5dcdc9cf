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

  reg [N*W-1:0] level_values;
  integer count;
  integer level;
  integer i;

  always @* begin
    level_values = in_values;
    count = N;
    for (level = 0; level < LEVELS; level = level + 1) begin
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
      count = (count + 1) / 2;
    end
  end

  assign out_values = level_values[N_OUT*W-1:0];

endmodule
