// Speckle walker: reads the slot lists of a completed region and marks its slots.
module asg_spk_walk #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter ROW_W     = $clog2(SPK_ROWS + 4),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter COUNT_W   = SLOT_W + 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    // completed regions
    input  wire               reg_valid,
    output wire               reg_ready,
    input  wire [ SLOT_W-1:0] reg_root,
    input  wire [ SLOT_W-1:0] reg_tail_a,
    input  wire [ SLOT_W-1:0] reg_head_b,
    input  wire [ SLOT_W-1:0] reg_tail_b,
    input  wire               reg_has_b,
    input  wire [        8:0] reg_area,
    // labeller link write of this cycle, which takes the bank first
    input  wire               link_write,
    input  wire [  ROW_W-1:0] link_write_row,
    // link reads
    output wire               link_ren,
    output wire [ SLOT_W-1:0] link_raddr,
    input  wire [ SLOT_W-1:0] link_rdata,
    input  wire               link_uncorr,
    // removed marks
    output wire               mark_wen,
    output wire [ SLOT_W-1:0] mark_waddr,
    // slot owning a damaged link word
    output wire               flag_valid,
    input  wire               flag_ready,
    output wire [ SLOT_W-1:0] flag_slot,
    // progress: one pulse per walk ended, clean or abandoned, and the
    // entries committed and taken for marking, counted modulo 2^COUNT_W
    output wire               walk_done,
    output wire [COUNT_W-1:0] commit_count,
    output wire [COUNT_W-1:0] mark_count
);

  localparam FIFO_DEPTH = 256;
  localparam INDEX_W = 8;
  localparam LIST_A = 1'b0;
  localparam LIST_B = 1'b1;

  // REGION UNDER WALK
  reg               walking_reg;
  reg  [SLOT_W-1:0] tail_a_reg;
  reg  [SLOT_W-1:0] tail_b_reg;
  reg  [       8:0] area_reg;
  reg  [       8:0] visits_reg;
  reg  [       1:0] list_done_reg;  // per list, its tail visited
  reg  [       1:0] pend_valid_reg;  // per list, a slot waiting for its visit
  reg  [SLOT_W-1:0] pend_a_reg;
  reg  [SLOT_W-1:0] pend_b_reg;
  reg               last_pick_reg;
  reg               flag_valid_reg;
  reg  [SLOT_W-1:0] flag_slot_reg;

  // LINK READS IN FLIGHT
  // Stage 2 lines up with the link word of the read issued two cycles before.
  reg  [       1:0] read_valid_reg;
  reg  [       1:0] read_list_reg;
  reg  [SLOT_W-1:0] read_slot1_reg;
  reg  [SLOT_W-1:0] read_slot2_reg;

  wire              take_region;
  wire              returned;
  wire              damaged;
  wire              overrun;
  wire              abandon;

  assign take_region = reg_valid && reg_ready;
  assign returned    = read_valid_reg[1];
  assign damaged     = walking_reg && returned && link_uncorr;
  // A walk that has visited as many slots as the region holds without
  // reaching both tails follows a miscorrected link, so it is given up too.
  assign overrun     = walking_reg && !damaged && (visits_reg == area_reg);
  assign abandon     = damaged || overrun;

  // VISIT CANDIDATES
  // The link word read for a list is used in the cycle it arrives, so each
  // list moves every second cycle and the two lists share one read a cycle.
  wire [       1:0] arrive;
  wire [       1:0] cand_valid;
  wire [SLOT_W-1:0] cand_a;
  wire [SLOT_W-1:0] cand_b;
  wire [       1:0] cand_tail;
  wire [       1:0] cand_blocked;
  wire [       1:0] can_visit;
  wire              pick;
  wire              visit;
  wire [SLOT_W-1:0] visit_slot;
  wire              visit_tail;
  wire              visit_last;

  assign arrive[0] = returned && !link_uncorr && (read_list_reg[1] == LIST_A);
  assign arrive[1] = returned && !link_uncorr && (read_list_reg[1] == LIST_B);
  assign cand_valid = pend_valid_reg | arrive;
  assign cand_a = arrive[0] ? link_rdata : pend_a_reg;
  assign cand_b = arrive[1] ? link_rdata : pend_b_reg;
  assign cand_tail[0] = (cand_a == tail_a_reg);
  assign cand_tail[1] = (cand_b == tail_b_reg);
  assign cand_blocked[0] = !cand_tail[0] && link_write && (link_write_row == cand_a[SLOT_W-1:COL_W]);
  assign cand_blocked[1] = !cand_tail[1] && link_write && (link_write_row == cand_b[SLOT_W-1:COL_W]);
  assign can_visit = {2{walking_reg && !abandon}} & cand_valid & ~cand_blocked;

  assign pick = (can_visit == 2'b11) ? !last_pick_reg : can_visit[1];
  assign visit = |can_visit;
  assign visit_slot = pick ? cand_b : cand_a;
  assign visit_tail = cand_tail[pick];
  assign visit_last = visit && visit_tail && list_done_reg[!pick];

  assign link_ren = visit && !visit_tail;
  assign link_raddr = visit_slot;

  // A region is taken once the previous walk has ended and its flag is out.
  assign reg_ready = !walking_reg && !flag_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      walking_reg    <= 1'b0;
      list_done_reg  <= 2'b00;
      pend_valid_reg <= 2'b00;
      last_pick_reg  <= LIST_B;
      read_valid_reg <= 2'b00;
      flag_valid_reg <= 1'b0;
    end else begin
      // walk state
      if (take_region) begin
        walking_reg    <= 1'b1;
        list_done_reg  <= {!reg_has_b, 1'b0};
        pend_valid_reg <= {reg_has_b, 1'b1};
      end else if (abandon || visit_last) begin
        walking_reg    <= 1'b0;
        pend_valid_reg <= 2'b00;
      end else begin
        pend_valid_reg <= cand_valid & ~(can_visit &{pick, !pick});
        if (visit && visit_tail) begin
          list_done_reg[pick] <= 1'b1;
        end
      end
      if (visit) begin
        last_pick_reg <= pick;
      end

      // reads of an abandoned walk are dropped on return
      read_valid_reg <= {read_valid_reg[0] && !abandon, link_ren};

      // flag of the damaged word
      if (damaged) begin
        flag_valid_reg <= 1'b1;
      end else if (flag_ready) begin
        flag_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_region) begin
      pend_a_reg <= reg_root;
      pend_b_reg <= reg_head_b;
      tail_a_reg <= reg_tail_a;
      tail_b_reg <= reg_tail_b;
      area_reg   <= reg_area;
    end else begin
      pend_a_reg <= cand_a;
      pend_b_reg <= cand_b;
    end
    if (take_region) begin
      visits_reg <= 9'd0;
    end else if (visit) begin
      visits_reg <= visits_reg + 9'd1;
    end
    if (link_ren) begin
      read_list_reg[0] <= pick;
      read_slot1_reg   <= visit_slot;
    end
    read_list_reg[1] <= read_list_reg[0];
    read_slot2_reg   <= read_slot1_reg;
    if (damaged) begin
      flag_slot_reg <= read_slot2_reg;
    end
  end

  assign flag_valid = flag_valid_reg;
  assign flag_slot  = flag_slot_reg;

  // ADDRESS FIFO
  // Entries from the committed pointer up belong to the walk in progress, and
  // an abandoned walk moves the write pointer back to it. The pointers count
  // entries over the job, so the unit can tell when the entries of a region
  // have been marked. The FIFO never fills: a walk starts only after the
  // previous one has committed, and from then on marking takes one entry a
  // cycle while the walk pushes at most one, so at most the 255 entries of
  // one region are held.
  reg  [ SLOT_W-1:0] fifo_mem           [0:FIFO_DEPTH-1];
  reg  [COUNT_W-1:0] wr_ptr_reg;
  reg  [COUNT_W-1:0] commit_ptr_reg;
  reg  [COUNT_W-1:0] rd_ptr_reg;
  reg                push_valid_reg;
  reg  [INDEX_W-1:0] push_index_reg;
  reg  [ SLOT_W-1:0] push_slot_reg;
  wire               pop;
  wire               pop_staged;

  assign pop = (rd_ptr_reg != commit_ptr_reg);
  assign pop_staged = push_valid_reg && (push_index_reg == rd_ptr_reg[INDEX_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg     <= {COUNT_W{1'b0}};
      commit_ptr_reg <= {COUNT_W{1'b0}};
      rd_ptr_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (abandon) begin
        wr_ptr_reg <= commit_ptr_reg;
      end else if (visit) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
        if (visit_last) begin
          commit_ptr_reg <= wr_ptr_reg + 1'b1;
        end
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Visits are written a cycle late, which keeps the visit decision off the
  // enables of the 256 entries. Marking reads the entry still in the stage
  // from the stage, which happens only for a region of one slot once marking
  // has caught up with the walks.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= visit;
    end
  end

  always @(posedge clk) begin
    if (visit) begin
      push_index_reg <= wr_ptr_reg[INDEX_W-1:0];
      push_slot_reg  <= visit_slot;
    end
    if (push_valid_reg) begin
      fifo_mem[push_index_reg] <= push_slot_reg;
    end
  end

  // MARK STAGE
  // An entry taken from the FIFO is written in the next cycle, so the
  // emission read of its row comes after the write.
  reg              mark_valid_reg;
  reg [SLOT_W-1:0] mark_slot_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mark_valid_reg <= 1'b0;
    end else begin
      mark_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      mark_slot_reg <= pop_staged ? push_slot_reg : fifo_mem[rd_ptr_reg[INDEX_W-1:0]];
    end
  end

  assign mark_wen     = mark_valid_reg;
  assign mark_waddr   = mark_slot_reg;
  assign walk_done    = abandon || visit_last;
  assign commit_count = commit_ptr_reg;
  assign mark_count   = rd_ptr_reg;

endmodule
