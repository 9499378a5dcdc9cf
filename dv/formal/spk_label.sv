// Proof harness of asg_spk_label: every region a lookup takes is a root with a live record.
`include "asg_defs.vh"
`include "asg_secded.vh"
`include "asg_spk_label.vh"

// PLAIN CODEC
// Stand in for the SECDED encoder and decoder of the RAM wrappers, so that a
// word reads back as written and without a flag. The secded runs prove that
// the real codec does the same for every data width the labeller stores, and
// no word is flipped in these runs.
module asg_secded_enc #(
    parameter DATA_W = 64
) (
    input  wire [                            DATA_W-1:0] data,
    output wire [DATA_W+`ASG_SECDED_CHECK_W(DATA_W)-1:0] code
);

  assign code = {{`ASG_SECDED_CHECK_W(DATA_W) {1'b0}}, data};

endmodule

module asg_secded_dec #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W+`ASG_SECDED_CHECK_W(DATA_W)-1:0] code,
    output wire [                            DATA_W-1:0] data,
    output wire                                          corr,
    output wire                                          uncorr
);

  assign data   = code[DATA_W-1:0];
  assign corr   = 1'b0;
  assign uncorr = 1'b0;

endmodule

// FRAME STORE
// Stands in for the flop array of the RAM wrappers and keeps only the words
// of the frame under check. The row lines, root lists and row-above line are
// addressed {row, column} with 4 column bits at MAX_WIDTH 16, and keep the
// columns below the frame width in the rows (modulo 3) below the frame
// height or 3. The pool RAMs (parent and fields words, free and pending
// lists) have SPK_LABEL_POOL words, all kept. Every other word reads as a
// free value and its writes are dropped, and so does a word read in the
// cycle it is written, as from a macro. The array can only show more
// behaviours than the real one.
module asg_ram_array #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata
);

  localparam COL_W = 4;
  localparam POOL_RAM = (DEPTH == `SPK_LABEL_POOL);
  localparam ROWS = (DEPTH >> COL_W) > 0 ? (DEPTH >> COL_W) : 1;
  localparam ROWS_RUN = (`SPK_LABEL_HEIGHT > 3) ? `SPK_LABEL_HEIGHT : 3;
  localparam KEPT_ROWS = (ROWS < ROWS_RUN) ? ROWS : ROWS_RUN;
  localparam KEPT = POOL_RAM ? DEPTH : KEPT_ROWS * `SPK_LABEL_WIDTH;

  reg [WIDTH-1:0] memory[0:KEPT-1];
  wire [WIDTH-1:0] other;  // undriven, so free in every cycle

  function automatic in_frame(input [ADDR_W-1:0] addr);
    if (POOL_RAM) in_frame = (addr < DEPTH);
    else in_frame = (addr[COL_W-1:0] < `SPK_LABEL_WIDTH) && ((addr >> COL_W) < KEPT_ROWS);
  endfunction

  function automatic integer index(input [ADDR_W-1:0] addr);
    if (POOL_RAM) index = addr;
    else index = (addr >> COL_W) * `SPK_LABEL_WIDTH + addr[COL_W-1:0];
  endfunction

  always @(posedge clk) begin
    if (wen && in_frame(waddr)) memory[index(waddr)] <= wdata;
    if (ren) begin
      rdata <= (in_frame(raddr) && !(wen && (waddr == raddr))) ? memory[index(raddr)] : other;
    end
  end

  // The wrapper names this task; no word is flipped in these runs.
  task arm_flip;
    input [ADDR_W-1:0] flip_addr;
    input integer flip_writes;
    input [WIDTH-1:0] flip_mask;
    begin
      if (flip_writes == 0 && in_frame(flip_addr)) begin
        memory[index(flip_addr)] = memory[index(flip_addr)] ^ flip_mask;
      end
    end
  endtask

endmodule

// HARNESS

module asg_spk_label_formal #(
    parameter MAX_WIDTH  = 16,
    parameter HELD       = 8,
    parameter CW         = 4,
    parameter SW         = 7,
    parameter EW         = 4,
    parameter ROW_CNT_W  = 11,
    parameter POOL       = 9,
    parameter POOL_LOW   = 5,
    parameter REC_W      = `ASG_SPK_REC_W(CW, SW),
    parameter T_W        = `ASG_SPK_TOKEN_W(CW, SW, EW),
    parameter EV_W       = `ASG_SPK_EVENT_W(CW, SW, EW),
    parameter WIDTH_RUN  = `SPK_LABEL_WIDTH,                // frame of the bounded run
    parameter HEIGHT_RUN = `SPK_LABEL_HEIGHT,
    parameter LAST_STEP  = `SPK_LABEL_LAST                  // every row decided by this step
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     job_start,
    input wire                     job_clear,
    input wire [ `ASG_WIDTH_W-1:0] par_width,
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    input wire [              7:0] par_spk_size,
    input wire [              7:0] par_spk_diff,
    input wire                     pix_valid,
    input wire                     pix_ready,
    input wire                     reg_ready,
    input wire                     flag_ready,
    input wire [  `ASG_DISP_W-1:0] pix_disp,
    input wire                     slot_b,
    input wire [          T_W-1:0] stage6,
    input wire                     event_new,
    input wire [         EV_W-1:0] event_out,
    input wire                     run_open,
    input wire [           EW-1:0] run_root,
    input wire                     row_end,
    input wire                     fix_busy,
    input wire                     line_rvalid,
    input wire                     line_uncorr,
    input wire                     up_rvalid,
    input wire                     up_uncorr,
    input wire                     list_rvalid,
    input wire                     list_uncorr,
    input wire                     parent_rvalid,
    input wire                     parent_uncorr,
    input wire                     fields_rvalid,
    input wire                     fields_uncorr,
    // pool events
    input wire                     decide,
    input wire                     want,
    input wire                     grant,
    input wire [           EW-1:0] grant_entry,
    input wire                     hand_v,
    input wire [           EW-1:0] hand_entry,
    input wire                     push1_v,
    input wire [           EW-1:0] push1_entry,
    input wire                     push2_v,
    input wire [           EW-1:0] push2_entry,
    input wire                     leave_free,
    input wire [           EW-1:0] back_entry,
    input wire [             EW:0] live_count,
    input wire [             EW:0] free_count,
    input wire                     count_below,
    input wire [           SW-1:0] cur_slot,
    // reads and writes of the record words
    input wire                     hop1_ren,
    input wire [           EW-1:0] hop1_raddr,
    input wire                     hop2_ren,
    input wire [           EW-1:0] hop2_raddr,
    input wire                     fix_parent_ren,
    input wire [           EW-1:0] fix_parent_raddr,
    input wire                     rec_ren,
    input wire [           EW-1:0] rec_raddr,
    input wire                     ent_ren,
    input wire [           EW-1:0] ent_raddr,
    input wire                     fix_fields_ren,
    input wire [           EW-1:0] fix_fields_raddr,
    input wire                     parent_wen,
    input wire [           EW-1:0] parent_waddr,
    input wire [           EW-1:0] parent_wdata,
    input wire                     fields_wen,
    input wire [           EW-1:0] fields_waddr,
    input wire [        REC_W-1:0] fields_wdata
);

  `include "asg_spk_label_fields.vh"

  localparam PAR_W = `ASG_WIDTH_W + `ASG_HEIGHT_W + 16;

  reg              first_cycle = 1'b1;
  reg              started_reg;

  // ENVIRONMENT
  // One job of WIDTH_RUN x HEIGHT_RUN pixels, started in the first cycle after
  // reset, with any disparities, SPK_SIZE and SPK_DIFF. A pixel is always
  // offered, and every region and flag is taken at once. The pipeline freezes
  // in whole slots and a row starts only when it is in, so waits of the input
  // or the unit would add empty or frozen slots but change no order of reads
  // and writes.
  reg              pix_wait_reg;
  reg  [     15:0] pix_past_reg;
  reg  [PAR_W-1:0] par_past_reg;
  wire [PAR_W-1:0] par_now = {par_width, par_height, par_spk_size, par_spk_diff};

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    started_reg  <= !first_cycle;
    pix_wait_reg <= pix_valid && !pix_ready;
    pix_past_reg <= pix_disp;
    par_past_reg <= par_now;
  end

  always @* begin
    assume (rst_n == !first_cycle);
    assume (job_start == (!first_cycle && !started_reg));
    assume (!job_clear);
    assume ((par_width == WIDTH_RUN) && (par_height == HEIGHT_RUN));
    assume (par_spk_size != 8'd0);
    if (!first_cycle) assume (par_now == par_past_reg);
    if (pix_wait_reg) assume (pix_disp == pix_past_reg);
    assume (pix_valid && reg_ready && flag_ready);
  end

  // WATCHED ENTRY
  // One entry, free at the start and then held, whose state is kept from the
  // pool's events in the order of the unit notes (take, hand-over, the
  // pending word that leaves, pushes), with the parent word the decisions
  // write for it and the root slot of the region that took it.
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] LIVE = 2'd1;
  localparam [1:0] PENDING = 2'd2;

  reg  [  EW-1:0] watched;
  reg  [     1:0] state_reg;
  reg  [     1:0] state_next;
  reg  [  SW-1:0] owner_reg;
  reg  [     1:0] lives_reg;  // takes of the watched entry, up to 3
  reg             parent_known_reg;
  reg  [  EW-1:0] parent_reg;
  wire [PW_W-1:0] pw1 = event_out[EV_PW1+:PW_W];
  wire [PW_W-1:0] pw2 = event_out[EV_PW2+:PW_W];

  wire            take_w = decide && want && grant && (grant_entry == watched);
  wire            hand_w = decide && hand_v && (hand_entry == watched);
  wire            leave_w = decide && leave_free && (back_entry == watched);
  wire            push1_w = decide && push1_v && (push1_entry == watched);
  wire            push2_w = decide && push2_v && (push2_entry == watched);

  always @* begin
    state_next = state_reg;
    if (take_w) state_next = LIVE;
    if (hand_w || leave_w) state_next = FREE;
    if (push1_w || push2_w) state_next = PENDING;
  end

  always @(posedge clk) begin
    watched <= watched;
    if (!rst_n || job_start) begin
      state_reg        <= FREE;
      parent_known_reg <= 1'b0;
      lives_reg        <= 2'd0;
    end else begin
      state_reg <= state_next;
      if (take_w) owner_reg <= cur_slot;
      if (take_w && (lives_reg != 2'd3)) lives_reg <= lives_reg + 1'b1;
      if (event_new && pw2[0] && (pw2[EW:1] == watched)) begin
        parent_known_reg <= 1'b1;
        parent_reg       <= pw2[2*EW:EW+1];
      end else if (event_new && pw1[0] && (pw1[EW:1] == watched)) begin
        parent_known_reg <= 1'b1;
        parent_reg       <= pw1[2*EW:EW+1];
      end
    end
  end

  wire held = (state_reg == LIVE) || (state_reg == PENDING);

  // DAMAGED READS
  reg damaged_reg;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      damaged_reg <= 1'b0;
    end else if ((line_rvalid && line_uncorr) || (up_rvalid && up_uncorr) ||
                 (list_rvalid && list_uncorr) || (parent_rvalid && parent_uncorr) ||
                 (fields_rvalid && fields_uncorr)) begin
      damaged_reg <= 1'b1;
    end
  end

  // LOOKUP INVARIANT
  // A decision that takes the region above from a lookup takes a root, and
  // unless it is the root of the run being labelled, a record read or
  // forwarded for it that does not say merged away. The repair would hide a
  // lookup that reached a merged-away record, so without a damaged read it
  // must never start.
  wire          looked_up = stage6[T_V] && stage6[T_LAB] && stage6[T_NEED] &&
      (stage6[T_ROOT_SRC+:2] != SRC_NONE) && !stage6[T_ECC+2*E_HOP1+1] &&
      !stage6[T_ECC+2*E_HOP2+1];
  wire [EW-1:0] looked_root = stage6[T_ROOT+:EW];
  wire from_run = run_open && (looked_root == run_root);
  wire [1:0] looked_kind = stage6[T_REC+REC_KIND+:2];

  wire          root_bad = slot_b && looked_up && (looked_root == watched) &&
      !(parent_known_reg && (parent_reg == watched));
  wire          record_bad = slot_b && looked_up && !from_run &&
      !((stage6[T_REC_SRC+:2] != SRC_NONE) && (looked_kind != KIND_LOST));
  wire repair_bad = fix_busy && !damaged_reg;

  // ENTRIES NEVER REACHED AFTER THEIR FREE
  // The pool of these runs is small enough that the 3 x 4 frame takes an
  // entry back from the free list. A take names a free entry, a hand-over
  // and a push a live one, a pending word that leaves a pending one. Every
  // parent or fields word read or written, and every label, replay loser,
  // root-list entry and root that a decision uses, names a live or pending
  // entry. A live record carries the root slot of the region that took the
  // entry, so no entry holds two regions, and a merged-away or kept mark is
  // written only for a pending entry.
  wire take_bad = take_w && (state_reg != FREE);
  wire give_bad = (hand_w && (state_reg != LIVE)) || (leave_w && (state_reg != PENDING)) ||
      ((push1_w || push2_w) && (state_reg != LIVE)) || (push1_w && push2_w) ||
      (hand_w && (push1_w || push2_w));
  wire read_bad = !held && ((hop1_ren && (hop1_raddr == watched)) ||
                            (hop2_ren && (hop2_raddr == watched)) ||
                            (fix_parent_ren && (fix_parent_raddr == watched)) ||
                            (rec_ren && (rec_raddr == watched)) ||
                            (ent_ren && (ent_raddr == watched)) ||
                            (fix_fields_ren && (fix_fields_raddr == watched)));
  wire write_bad = !held && ((parent_wen && ((parent_waddr == watched) ||
                                             (parent_wdata == watched))) ||
                             (fields_wen && (fields_waddr == watched)));
  wire use_bad = decide && !held && stage6[T_LAB] && stage6[T_NEED] &&
      ((stage6[T_LABEL+:EW] == watched) || (stage6[T_REP_V] && (stage6[T_REP+:EW] == watched)) ||
       (looked_up && (looked_root == watched)));
  wire entry_bad = decide && !held && stage6[T_ENT_V] && (stage6[T_ENT+:EW] == watched);
  wire [1:0] written_kind = fields_wdata[REC_KIND+:2];
  wire owner_bad = fields_wen && (fields_waddr == watched) && (written_kind == KIND_LIVE) &&
      (fields_wdata[REC_ROOT+:SW] != owner_reg);
  wire mark_bad = fields_wen && (fields_waddr == watched) && (written_kind != KIND_LIVE) &&
      (state_reg != PENDING);

  wire pool_bad = take_bad || give_bad || read_bad || write_bad || use_bad || entry_bad ||
      owner_bad || mark_bad;

  // LOW-POOL RULE
  // No word is damaged in these runs, so a new region takes an entry exactly
  // when FREE is at least the threshold at its decision.
  wire enough = (free_count >= POOL_LOW);
  wire low_bad = decide && want && (grant != enough);

  // Without damaged words at most 2W + 3 entries are live.
  wire live_bad = (live_count > 2 * WIDTH_RUN + 3);

  // Each failure is also kept, so that a run which checks only its last step
  // still checks every step before it.
  reg failed_reg = 1'b0;

  always @(posedge clk) begin
    if (!first_cycle && (root_bad || record_bad || repair_bad || pool_bad || low_bad ||
                         live_bad)) begin
      failed_reg <= 1'b1;
    end
  end

  always @* begin
    if (!first_cycle) begin
      assert (!root_bad);
      assert (!record_bad);
      assert (!repair_bad);
      assert (!take_bad);
      assert (!give_bad);
      assert (!read_bad);
      assert (!write_bad);
      assert (!use_bad);
      assert (!entry_bad);
      assert (!owner_bad);
      assert (!mark_bad);
      assert (!low_bad);
      assert (!live_bad);
      assert (!failed_reg);
    end
  end

  // BOUND
  // Every pixel of the frame is decided within the run, so the run checks
  // every lookup of the job.
  reg [8:0] step_reg = 9'd0;
  reg [3:0] rows_decided_reg;

  always @(posedge clk) begin
    if (step_reg != 9'h1FF) step_reg <= step_reg + 1'b1;
    if (!rst_n || job_start) begin
      rows_decided_reg <= 4'd0;
    end else if (row_end && (rows_decided_reg != 4'hF)) begin
      rows_decided_reg <= rows_decided_reg + 1'b1;
    end
  end

  always @* begin
    if (step_reg == LAST_STEP) assert (rows_decided_reg >= HEIGHT_RUN);
  end

  // REACHABILITY
  // A lookup, one of a label that lost a merge, one that resolves two hops
  // (label, first parent, root all different), a replay that moves a parent
  // word to another entry, the watched entry freed by a hand-over and from
  // the pending list and taken again from the free list, and a new region
  // kept under the low-pool rule.
  wire [EW-1:0] looked_p1 = stage6[T_P1+:EW];
  wire [EW-1:0] looked_label = stage6[T_LABEL+:EW];

  // Each event is kept, so that a run which checks only its last steps
  // still sees it.
  localparam COVERS = 8;

  wire [COVERS-1:0] events = {
    decide && want && !enough,
    take_w && !count_below && (lives_reg != 2'd0),
    leave_w,
    hand_w,
    event_new && pw2[0] && (pw2[EW:1] != pw2[2*EW:EW+1]),
    slot_b && looked_up && (looked_p1 != looked_label) && (looked_root != looked_p1),
    slot_b && looked_up && (looked_root != looked_label),
    slot_b && looked_up
  };
  reg [COVERS-1:0] seen_reg = {COVERS{1'b0}};

  always @(posedge clk) begin
    if (!first_cycle) seen_reg <= seen_reg | events;
  end

  // A frame checks the covers that it can reach (SPK_LABEL_COVERS).
  localparam [COVERS-1:0] COVER_MASK = `SPK_LABEL_COVERS;

  genvar c;
  generate
    for (c = 0; c < COVERS; c = c + 1) begin : g_cover
      if (COVER_MASK[c]) begin : g_on
        always @* cover (seen_reg[c]);
      end
    end
  endgenerate

endmodule

bind asg_spk_label asg_spk_label_formal #(
    .MAX_WIDTH(MAX_WIDTH),
    .HELD     (HELD),
    .CW       (CW),
    .SW       (SW),
    .EW       (EW),
    .ROW_CNT_W(ROW_CNT_W),
    .POOL     (POOL),
    .POOL_LOW (POOL_LOW)
) u_formal (
    .*,
    .leave_free (u_pool.leave_free),
    .back_entry (u_pool.pq0_entry),
    .live_count (u_pool.live_count),
    .free_count (u_pool.free_count),
    .count_below(u_pool.count_below),
    .cur_slot   (u_exec.cur_slot)
);
