// Cache lookup stage: tags, age order, allocation and the references of queued coordinates.
module asg_rcache_tag #(
    parameter COL_W       = 5,
    parameter BAND_W      = 9,
    parameter QUEUE_DEPTH = 32,
    parameter ENTRY_W     = 67
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    // taps from the tap stage
    input  wire                        s_tap_valid,
    output wire                        s_tap_ready,
    input  wire [4*(COL_W+BAND_W)-1:0] s_tap_key,
    input  wire [             4*2-1:0] s_tap_set,
    input  wire [             4*3-1:0] s_tap_row,
    input  wire [             4*4-1:0] s_tap_word,
    input  wire [             4*3-1:0] s_tap_lane,
    input  wire [                 3:0] s_tap_used,
    input  wire [                 3:0] s_tap_demand,
    input  wire [                 1:0] s_prefetch_enable,
    input  wire [2*(COL_W+BAND_W)-1:0] s_prefetch_key,
    input  wire [             2*2-1:0] s_prefetch_set,
    input  wire [                 3:0] s_tap_fx,
    input  wire [                 3:0] s_tap_fy,
    input  wire                        s_tap_poison,
    input  wire                        s_tap_eol,
    input  wire                        s_tap_eof,
    // allocations to the fill stage
    output wire                        m_alloc_valid,
    output wire [                 3:0] m_alloc_line,
    output wire [    COL_W+BAND_W-1:0] m_alloc_key,
    input  wire                        fill_full,
    input  wire                        fill_done,
    input  wire [                 3:0] fill_done_line,
    // lookup queue
    output wire                        m_look_valid,
    input  wire                        m_look_ready,
    output wire [         ENTRY_W-1:0] m_look_data,
    input  wire                        release_valid,
    input  wire [                15:0] release_lines,
    output wire [                15:0] line_pending,
    output wire                        cache_miss
);

  localparam KEY_W = COL_W + BAND_W;
  localparam LINES = 16;
  localparam SETS = 4;
  localparam WAYS = 4;
  localparam OPS = 6;
  localparam REF_W = $clog2(QUEUE_DEPTH + 1);
  localparam TAP_W = 4 + 3 + 4 + 3;
  localparam [1:0] AGE_NEWEST = 2'd3;

  // TAG STATE
  reg [LINES-1:0] valid_reg;
  reg [KEY_W-1:0] key_reg[0:LINES-1];
  reg [1:0] age_reg[0:LINES-1];  // 0 oldest, 3 newest of the set
  reg [LINES-1:0] pending_reg;  // fill outstanding
  reg [REF_W-1:0] ref_reg[0:LINES-1];  // queued coordinates using the line
  reg [LINES-1:0] ref_add_reg;  // references of the last push, not yet counted
  reg [LINES-1:0] referenced;
  reg [LINES-1:0] busy;

  // OPERATIONS
  reg [OPS*KEY_W-1:0] op_key;
  reg [OPS*2-1:0] op_set;
  reg [OPS-1:0] op_enable;
  reg [OPS-1:0] op_hit;
  reg [OPS*2-1:0] op_way;
  reg [OPS*WAYS-1:0] op_way_hit;  // one bit per way of the operation's set
  wire [OPS-1:0] op_miss;
  reg [2:0] candidate;
  reg [1:0] candidate_set;
  reg [KEY_W-1:0] candidate_key;
  reg [SETS*2-1:0] victim_way;
  reg [SETS-1:0] victim_busy;
  wire [3:0] victim_line;
  wire single_miss;
  wire alloc_go;
  wire push;

  // AGE UPDATE
  reg [SETS*WAYS-1:0] touch;  // way made newest, one bit per line
  reg [SETS*WAYS-1:0] victim_hit;
  reg [LINES*WAYS-1:0] newer;  // age of a line above the one of each way of its set

  // QUEUE ENTRY
  reg [4*TAP_W-1:0] entry_taps;
  reg [LINES-1:0] use_lines;
  reg [3:0] tap_line;

  // OPERATIONS
  // Operations 0 to 3 are the demand lookups of the taps, 4 and 5 the right
  // and the lower prefetch, in the order in which they may allocate.
  always @(*) begin : operations
    integer k;
    integer w;
    // The line index is read in its low bits only.
    /* verilator lint_off UNUSEDSIGNAL */
    integer l;
    /* verilator lint_on UNUSEDSIGNAL */
    op_key    = {s_prefetch_key, s_tap_key};
    op_set    = {s_prefetch_set, s_tap_set};
    op_enable = {s_prefetch_enable, s_tap_demand};
    op_hit    = {OPS{1'b0}};
    op_way    = {(OPS * 2) {1'b0}};
    op_way_hit = {(OPS * WAYS) {1'b0}};
    for (k = 0; k < OPS; k = k + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        l = op_set[k*2+:2] * WAYS + w;
        if (valid_reg[l] && key_reg[l] == op_key[k*KEY_W+:KEY_W]) begin
          op_hit[k]            = 1'b1;
          op_way[k*2+:2]       = w[1:0];
          op_way_hit[k*WAYS+w] = 1'b1;
        end
      end
    end
  end

  assign op_miss = op_enable & ~op_hit;

  // VICTIMS
  // The oldest way of every set, and whether it may be given away now.
  always @(*) begin : victims
    integer m;
    integer j;
    integer v;
    for (m = 0; m < LINES; m = m + 1) begin
      referenced[m] = (ref_reg[m] != {REF_W{1'b0}}) | ref_add_reg[m];
      busy[m] = pending_reg[m] | referenced[m];
    end
    victim_way  = {(SETS * 2) {1'b0}};
    victim_busy = {SETS{1'b0}};
    for (j = 0; j < SETS; j = j + 1) begin
      for (v = 0; v < WAYS; v = v + 1) begin
        if (age_reg[j*WAYS+v] == 2'd0) begin
          victim_way[j*2+:2] = v[1:0];
          victim_busy[j]     = busy[j*WAYS+v];
        end
      end
    end
  end

  // ALLOCATION
  // One line per cycle, for the first operation that misses.
  always @(*) begin : allocation
    integer j;
    candidate = 3'd0;
    for (j = OPS - 1; j >= 0; j = j - 1) begin
      if (op_miss[j]) begin
        candidate = j[2:0];
      end
    end
    candidate_set = op_set[candidate*2+:2];
    candidate_key = op_key[candidate*KEY_W+:KEY_W];
  end

  assign victim_line = {candidate_set, victim_way[candidate_set*2+:2]};
  assign single_miss = ((op_miss & (op_miss - 1'b1)) == {OPS{1'b0}});
  assign alloc_go = s_tap_valid & (|op_miss) & ~victim_busy[candidate_set] & ~fill_full;
  assign push = s_tap_valid & m_look_ready & (~(|op_miss) | (alloc_go & single_miss));
  assign s_tap_ready = push;

  assign m_alloc_valid = alloc_go;
  assign m_alloc_line = victim_line;
  assign m_alloc_key = candidate_key;
  assign cache_miss = alloc_go;

  // QUEUE ENTRY
  // A tap that misses in the pushing cycle belongs to the strip allocated in
  // the same cycle.
  always @(*) begin : queue_entry
    integer j;
    entry_taps = {(4 * TAP_W) {1'b0}};
    use_lines  = {LINES{1'b0}};
    tap_line   = 4'd0;
    for (j = 0; j < 4; j = j + 1) begin
      tap_line = op_hit[j] ? {op_set[j*2+:2], op_way[j*2+:2]} : victim_line;
      entry_taps[j*TAP_W+:TAP_W] = {
        tap_line, s_tap_row[j*3+:3], s_tap_word[j*4+:4], s_tap_lane[j*3+:3]
      };
      if (s_tap_used[j]) begin
        use_lines[tap_line] = 1'b1;
      end
    end
  end

  assign m_look_valid = push;
  assign m_look_data  = {s_tap_fx, s_tap_fy, s_tap_poison, s_tap_eol, s_tap_eof, entry_taps};

  // AGE ORDER
  // A demand hit is made newest in every cycle of its coordinate, not only in
  // the pushing one. Repeating it changes nothing, and the coordinate allocates
  // only in other sets, so the order ends as if it were done once. The age
  // comparisons come from the state alone, so the hit only selects them.
  always @(*) begin : age_touch
    integer m;
    integer v;
    integer j;
    integer t;
    newer      = {(LINES * WAYS) {1'b0}};
    victim_hit = {(SETS * WAYS) {1'b0}};
    for (m = 0; m < LINES; m = m + 1) begin
      for (v = 0; v < WAYS; v = v + 1) begin
        newer[m*WAYS+v] = (age_reg[m] > age_reg[(m/WAYS)*WAYS+v]);
      end
      victim_hit[m] = (age_reg[m] == 2'd0);
    end
    touch = {(SETS * WAYS) {1'b0}};
    for (j = 0; j < SETS; j = j + 1) begin
      if (alloc_go && candidate_set == j[1:0]) begin
        touch[j*WAYS+:WAYS] = victim_hit[j*WAYS+:WAYS];
      end
      for (t = 0; t < 4; t = t + 1) begin
        if (s_tap_valid && op_enable[t] && op_set[t*2+:2] == j[1:0]) begin
          touch[j*WAYS+:WAYS] = touch[j*WAYS+:WAYS] | op_way_hit[t*WAYS+:WAYS];
        end
      end
    end
  end

  always @(posedge clk) begin : age_update
    integer m;
    if (!rst_n || job_clear || job_start) begin
      for (m = 0; m < LINES; m = m + 1) begin
        age_reg[m] <= m[1:0];
      end
    end else begin
      for (m = 0; m < LINES; m = m + 1) begin
        if (touch[m]) begin
          age_reg[m] <= AGE_NEWEST;
        end else if ((touch[(m/WAYS)*WAYS+:WAYS] & newer[m*WAYS+:WAYS]) != {WAYS{1'b0}}) begin
          age_reg[m] <= age_reg[m] - 1'b1;
        end
      end
    end
  end

  // TAGS AND FILL FLAGS
  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      valid_reg   <= {LINES{1'b0}};
      pending_reg <= {LINES{1'b0}};
    end else begin
      if (alloc_go) begin
        valid_reg[victim_line]   <= 1'b1;
        pending_reg[victim_line] <= 1'b1;
      end
      if (fill_done) begin
        pending_reg[fill_done_line] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_go) begin
      key_reg[victim_line] <= candidate_key;
    end
  end

  assign line_pending = pending_reg;

  // REFERENCES
  // The lines of a push are counted one cycle late to keep the adders off the
  // lookup path, and count as referenced meanwhile.
  always @(posedge clk) begin : references
    integer m;
    if (!rst_n || job_clear || job_start) begin
      ref_add_reg <= {LINES{1'b0}};
      for (m = 0; m < LINES; m = m + 1) begin
        ref_reg[m] <= {REF_W{1'b0}};
      end
    end else begin
      ref_add_reg <= push ? use_lines : {LINES{1'b0}};
      for (m = 0; m < LINES; m = m + 1) begin
        if (ref_add_reg[m] && !(release_valid && release_lines[m])) begin
          ref_reg[m] <= ref_reg[m] + 1'b1;
        end else if (!ref_add_reg[m] && release_valid && release_lines[m]) begin
          ref_reg[m] <= ref_reg[m] - 1'b1;
        end
      end
    end
  end

endmodule
