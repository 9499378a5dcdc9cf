// Proof harness of asg_spk_walk: marks and link reads only of slots reached from the own region's lists.

module asg_spk_walk_formal #(
    parameter MAX_WIDTH = 16,
    parameter SPK_ROWS  = 4,
    parameter ROW_W     = $clog2(SPK_ROWS + 4),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter COUNT_W   = SLOT_W + 2,
    parameter INDEX_W   = 8,
    parameter AREA_MAX  = 255                       // largest SPK_SIZE
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               reg_valid,
    input wire               reg_ready,
    input wire [ SLOT_W-1:0] reg_root,
    input wire [ SLOT_W-1:0] reg_tail_a,
    input wire [ SLOT_W-1:0] reg_head_b,
    input wire [ SLOT_W-1:0] reg_tail_b,
    input wire               reg_has_b,
    input wire [        8:0] reg_area,
    input wire               link_ren,
    input wire [ SLOT_W-1:0] link_raddr,
    input wire [ SLOT_W-1:0] link_rdata,
    input wire               link_uncorr,
    input wire               mark_wen,
    input wire [ SLOT_W-1:0] mark_waddr,
    input wire               flag_valid,
    input wire [ SLOT_W-1:0] flag_slot,
    input wire               walk_done,
    input wire [COUNT_W-1:0] commit_count,
    input wire               walking_reg,
    input wire [        8:0] area_reg,
    input wire [        8:0] visits_reg,
    input wire [        1:0] list_done_reg,
    input wire [        1:0] pend_valid_reg,
    input wire [ SLOT_W-1:0] pend_a_reg,
    input wire [ SLOT_W-1:0] pend_b_reg,
    input wire [        1:0] read_valid_reg,
    input wire [        1:0] read_list_reg,
    input wire [ SLOT_W-1:0] read_slot1_reg,
    input wire [ SLOT_W-1:0] read_slot2_reg,
    input wire               flag_valid_reg,
    input wire [COUNT_W-1:0] wr_ptr_reg,
    input wire [COUNT_W-1:0] commit_ptr_reg,
    input wire [COUNT_W-1:0] rd_ptr_reg,
    input wire               push_valid_reg,
    input wire [INDEX_W-1:0] push_index_reg,
    input wire [ SLOT_W-1:0] push_slot_reg,
    input wire               mark_valid_reg,
    input wire [ SLOT_W-1:0] mark_slot_reg
);

  localparam REGION_W = 4 * SLOT_W + 10;
  localparam [COUNT_W-1:0] AREA_BOUND = AREA_MAX;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};

  reg  first_cycle = 1'b1;
  wire live = rst_n && !clear;
  wire take = reg_valid && reg_ready;

  // LABELLER RULES
  // A region is held with stable fields until taken, has 1 to 255 slots (any
  // SPK_SIZE) and has list B exactly when it has two or more. Its root, head
  // and tails are free. The link word and its uncorrectable flag are free on
  // every read, so the proof holds for any link RAM contents and any labeller
  // writes between reads.
  reg                 offer_wait_reg;
  reg  [REGION_W-1:0] offer_past_reg;
  wire [REGION_W-1:0] offer_now = {
    reg_root, reg_tail_a, reg_head_b, reg_tail_b, reg_has_b, reg_area
  };

  always @(posedge clk) begin
    first_cycle    <= 1'b0;
    offer_wait_reg <= live && reg_valid && !reg_ready;
    offer_past_reg <= offer_now;
  end

  always @* begin
    if (first_cycle) assume (!rst_n);
    if (offer_wait_reg && live) assume (reg_valid && (offer_now == offer_past_reg));
    if (reg_valid) begin
      assume ((reg_area != 9'd0) && (reg_area <= AREA_MAX));
      assume (reg_has_b == (reg_area > 9'd1));
    end
  end

  // WATCHED SLOT, FIFO ENTRY AND REGION
  // The slot and the entry are free at the start and then held, so they stand
  // for every slot and entry. The region is the first one taken with the free
  // pick high after a reset or clear.
  reg  [ SLOT_W-1:0] watched_slot;
  reg  [INDEX_W-1:0] watched_index;
  wire               watch_pick;

  localparam WATCH_IDLE = 3'd0;
  localparam WATCH_WALK = 3'd1;
  localparam WATCH_END = 3'd2;
  localparam WATCH_MARK = 3'd3;
  localparam WATCH_OVER = 3'd4;

  reg  [        2:0] watch_state_reg;
  reg  [COUNT_W-1:0] start_reg;  // FIFO count of the first entry of the watched walk
  reg  [COUNT_W-1:0] end_reg;  // and one past its last committed entry
  reg                reached_reg;  // the watched slot was reached on the region's lists
  reg                head_reg;  // as the head of a list
  reg                damaged_reg;  // the walk met an uncorrectable link word
  reg  [ SLOT_W-1:0] damaged_slot_reg;  // slot whose link word that was
  reg  [COUNT_W-1:0] marks_reg;  // mark writes since reset or clear

  // link reads of the watched walk in flight, with their slots
  reg  [        1:0] read_pipe_reg;
  reg  [ SLOT_W-1:0] read_addr1_reg;
  reg  [ SLOT_W-1:0] read_addr2_reg;
  wire               arrival = read_pipe_reg[1];
  wire               arrival_clean = arrival && !link_uncorr;
  wire [COUNT_W-1:0] marks_next = marks_reg + {{(COUNT_W - 1) {1'b0}}, mark_wen};

  // The head of each list is reached when the region is taken, and a clean
  // link word when it returns for a read of the watched walk. A link word is
  // only read for a slot that the walk has reached (asserted below), so the
  // reached slots are those on the region's lists.
  wire               reached_now = reached_reg || (arrival_clean && (link_rdata == watched_slot));

  always @(posedge clk) begin
    watched_slot   <= watched_slot;
    watched_index  <= watched_index;
    read_addr1_reg <= link_raddr;
    read_addr2_reg <= read_addr1_reg;
    if (!rst_n || clear) begin
      watch_state_reg <= WATCH_IDLE;
      read_pipe_reg   <= 2'b00;
      marks_reg       <= COUNT_ZERO;
    end else begin
      read_pipe_reg <= {read_pipe_reg[0], link_ren && (watch_state_reg == WATCH_WALK)};
      marks_reg     <= marks_next;
      case (watch_state_reg)
        WATCH_IDLE: begin
          if (take && watch_pick) begin
            watch_state_reg <= WATCH_WALK;
            start_reg       <= commit_count;
            reached_reg     <= (reg_root == watched_slot) ||
                               (reg_has_b && (reg_head_b == watched_slot));
            head_reg        <= (reg_root == watched_slot) ||
                               (reg_has_b && (reg_head_b == watched_slot));
            damaged_reg     <= 1'b0;
          end
        end
        WATCH_WALK: begin
          if (arrival && link_uncorr) begin
            damaged_reg      <= 1'b1;
            damaged_slot_reg <= read_addr2_reg;
          end
          reached_reg <= reached_now;
          if (walk_done) begin
            watch_state_reg <= WATCH_END;
          end
        end
        WATCH_END: begin
          watch_state_reg <= (commit_count == marks_next) ? WATCH_OVER : WATCH_MARK;
          end_reg         <= commit_count;
        end
        WATCH_MARK: begin
          if (marks_next == end_reg) begin
            watch_state_reg <= WATCH_OVER;
          end
        end
        default: ;
      endcase
    end
  end

  // PROPERTIES
  wire [COUNT_W-1:0] span = end_reg - start_reg;
  wire               watched_mark = (watch_state_reg == WATCH_MARK) && ((marks_reg - start_reg) < span);
  // The entry in the mark stage is the watched one. As the watched entry is
  // free, this covers every entry.
  wire               mark_index_watched = (marks_reg[INDEX_W-1:0] == watched_index);

  always @* begin
    if (!first_cycle) begin
      // a link read of the watched walk names a slot reached on its lists
      if (link_ren && (watch_state_reg == WATCH_WALK) && (link_raddr == watched_slot))
        assert (reached_now);
      // a mark of the watched region's entries names a slot reached on its lists
      if (mark_wen && watched_mark) begin
        assert (!damaged_reg);
        if (mark_index_watched && (mark_waddr == watched_slot)) assert (reached_reg);
      end
      // no entry of the watched walk is marked before the walk has ended
      if (mark_wen && (watch_state_reg == WATCH_END))
        assert ((marks_reg - start_reg) >= (commit_ptr_reg - start_reg));
      // a walk that met an uncorrectable link word commits nothing and flags that slot
      if ((watch_state_reg == WATCH_END) && damaged_reg) begin
        assert (commit_count == start_reg);
        assert (flag_valid && (flag_slot == damaged_slot_reg));
      end
      if ((watch_state_reg == WATCH_MARK) && damaged_reg) assert (span == COUNT_ZERO);
    end
  end

  // INVARIANTS
  // Pointers and counts of the walker, the state of each list, and where the
  // slots of the watched walk are held: its candidates, the FIFO write stage,
  // the watched FIFO entry and the mark stage.
  wire [COUNT_W-1:0] held = wr_ptr_reg - rd_ptr_reg;
  wire [COUNT_W-1:0] committed = commit_ptr_reg - rd_ptr_reg;
  wire [COUNT_W-1:0] range_end = (watch_state_reg == WATCH_END) ? commit_ptr_reg : end_reg;
  wire [COUNT_W-1:0] range_size = range_end - start_reg;

  // the watched entry as marking reads it, the write stage ahead of the array
  wire [ SLOT_W-1:0] watched_entry = (push_valid_reg && (push_index_reg == watched_index)) ?
      push_slot_reg : asg_spk_walk.fifo_mem[watched_index];
  // its count inside the watched walk's entries, and whether marking has taken it
  wire [COUNT_W-1:0] watched_offset = {{(COUNT_W - INDEX_W) {1'b0}},
                                       watched_index - start_reg[INDEX_W-1:0]};
  wire               watched_unread = (start_reg + watched_offset - rd_ptr_reg) < held;
  // count of the entry in the mark stage
  wire [COUNT_W-1:0] mark_offset = rd_ptr_reg - 1'b1 - start_reg;

  always @* begin : invariants
    integer i;
    if (!first_cycle) begin
      assert (rd_ptr_reg == marks_reg + {{(COUNT_W - 1) {1'b0}}, mark_valid_reg});
      assert (committed <= held);
      assert (held <= AREA_BOUND);
      if (push_valid_reg) begin
        assert (push_index_reg == wr_ptr_reg[INDEX_W-1:0] - 1'b1);
        assert (held != COUNT_ZERO);
      end
      if (!walking_reg) begin
        assert (wr_ptr_reg == commit_ptr_reg);
        assert ((read_valid_reg == 2'b00) && (pend_valid_reg == 2'b00));
      end else begin
        assert (wr_ptr_reg - commit_ptr_reg == visits_reg[COUNT_W-1:0]);
        assert ((area_reg != 9'd0) && (area_reg <= AREA_MAX) && (visits_reg <= area_reg));
        // each list is done, waits for its visit or has one link read in flight
        for (i = 0; i < 2; i = i + 1) begin
          assert ({2'b00, list_done_reg[i]} + {2'b00, pend_valid_reg[i]} +
                  {2'b00, read_valid_reg[0] && (read_list_reg[0] == i)} +
                  {2'b00, read_valid_reg[1] && (read_list_reg[1] == i)} == 3'd1);
        end
      end
      if (read_valid_reg[0]) assert (read_slot1_reg == read_addr1_reg);
      if (read_valid_reg[1]) assert (read_slot2_reg == read_addr2_reg);
      assert (watch_state_reg <= WATCH_OVER);

      case (watch_state_reg)
        WATCH_WALK: begin
          assert (walking_reg && !damaged_reg);
          assert (commit_ptr_reg == start_reg);
          assert (read_valid_reg == read_pipe_reg);
          if (pend_valid_reg[0] && (pend_a_reg == watched_slot)) assert (reached_reg);
          if (pend_valid_reg[1] && (pend_b_reg == watched_slot)) assert (reached_reg);
          if ((watched_offset < visits_reg[COUNT_W-1:0]) && (watched_entry == watched_slot))
            assert (reached_reg);
        end
        WATCH_END, WATCH_MARK: begin
          if (watch_state_reg == WATCH_END) assert (!walking_reg);
          if (watch_state_reg == WATCH_MARK) assert (marks_reg != end_reg);
          assert (range_size <= AREA_BOUND);
          if (watch_state_reg == WATCH_END) assert ((start_reg - rd_ptr_reg) <= committed);
          assert ((range_end - rd_ptr_reg) <= committed);
          assert (((marks_reg - start_reg) <= range_size) ||
                  ((start_reg - marks_reg) <= AREA_BOUND + 1'b1));
          if ((watched_offset < range_size) && watched_unread && (watched_entry == watched_slot))
            assert (reached_reg);
          if (mark_valid_reg && mark_index_watched && (mark_offset < range_size) &&
              (mark_slot_reg == watched_slot))
            assert (reached_reg);
        end
        default: ;
      endcase
    end
  end

  // REACHABILITY
  always @* begin
    if (!first_cycle && rst_n) begin
      cover (mark_wen);
      // a read and a mark of a slot that a link word reached, in a region of four slots or more
      cover (link_ren && (watch_state_reg == WATCH_WALK) && (link_raddr == watched_slot) &&
             reached_reg && !head_reg);
      cover (mark_wen && watched_mark && mark_index_watched && (mark_waddr == watched_slot) &&
             !head_reg && (span >= 4));
      cover ((watch_state_reg == WATCH_END) && damaged_reg);
    end
  end

endmodule

bind asg_spk_walk asg_spk_walk_formal #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_formal (.*);
