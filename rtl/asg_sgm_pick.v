// Smallest of a few values by one level of all-pairs compares.
module asg_sgm_pick #(
    parameter CANDS = 4,  // candidates
    parameter W     = 8   // bits per candidate
) (
    input  wire [CANDS*W-1:0] cand_values,
    input  wire [  CANDS-1:0] cand_used,
    output wire [  CANDS-1:0] wins,         // one-hot when any candidate is used
    output wire [      W-1:0] min_value
);

  reg [CANDS*CANDS-1:0] cand_le;  // entry a*CANDS+b: candidate a at most b, for a < b
  reg [      CANDS-1:0] cand_wins;
  reg [          W-1:0] min_all;

  // The lowest candidate wins, the first of equal ones.
  always @* begin : pick
    integer a;
    integer b;
    cand_le = {(CANDS * CANDS) {1'b0}};
    for (a = 0; a < CANDS; a = a + 1) begin
      for (b = a + 1; b < CANDS; b = b + 1) begin
        cand_le[a*CANDS+b] = (cand_values[a*W+:W] <= cand_values[b*W+:W]);
      end
    end
    for (a = 0; a < CANDS; a = a + 1) begin
      cand_wins[a] = cand_used[a];
      for (b = 0; b < CANDS; b = b + 1) begin
        if (b < a) begin
          cand_wins[a] = cand_wins[a] && (!cand_used[b] || !cand_le[b*CANDS+a]);
        end else if (b > a) begin
          cand_wins[a] = cand_wins[a] && (!cand_used[b] || cand_le[a*CANDS+b]);
        end
      end
    end

    min_all = {W{1'b0}};
    for (a = 0; a < CANDS; a = a + 1) begin
      if (cand_wins[a]) begin
        min_all = min_all | cand_values[a*W+:W];
      end
    end
  end

  assign wins      = cand_wins;
  assign min_value = min_all;

endmodule
