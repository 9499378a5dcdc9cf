// Checker of the speckle labeller's entry pool.
`include "asg_spk_label.vh"

module asg_spk_label_pool_sva #(
    parameter MAX_WIDTH = 1024,
    parameter HELD      = 20,
    parameter CW        = 10,
    parameter SW        = 15,
    parameter EW        = 12,
    parameter POOL      = 2112,
    parameter POOL_LOW  = 8,
    parameter REC_W     = `ASG_SPK_REC_W(CW, SW),
    parameter UP_W      = `ASG_SPK_UP_W(EW),
    parameter ENT_W     = `ASG_SPK_ENT_W(EW),
    parameter T_W       = `ASG_SPK_TOKEN_W(CW, SW, EW),
    parameter EV_W      = `ASG_SPK_EVENT_W(CW, SW, EW)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             job_start,
    input logic [     15:0] par_width,
    // decision and its pool requests
    input logic             decide,
    input logic [  T_W-1:0] stage6,
    input logic [   SW-1:0] cur_slot,
    input logic [      1:0] row_3,
    input logic             want,
    input logic             grant,
    input logic [   EW-1:0] grant_entry,
    input logic             hand_v,
    input logic [   EW-1:0] hand_entry,
    input logic             push1_v,
    input logic [   EW-1:0] push1_entry,
    input logic             push2_v,
    input logic [   EW-1:0] push2_entry,
    // pool internals
    input logic             take_count,
    input logic             take_list,
    input logic             drop_first,
    input logic             drop_second,
    input logic             leave,
    input logic             leave_free,
    input logic             leave_drop,
    input logic [   EW-1:0] back_entry,
    input logic [     EW:0] live_count,
    input logic [     EW:0] free_count,
    input logic [     EW:0] pend_count,
    // reads and writes of the record words
    input logic             hop1_ren,
    input logic [   EW-1:0] hop1_raddr,
    input logic             hop2_ren,
    input logic [   EW-1:0] hop2_raddr,
    input logic             fix_parent_ren,
    input logic [   EW-1:0] fix_parent_raddr,
    input logic             rec_ren,
    input logic [   EW-1:0] rec_raddr,
    input logic             ent_ren,
    input logic [   EW-1:0] ent_raddr,
    input logic             fix_fields_ren,
    input logic [   EW-1:0] fix_fields_raddr,
    input logic             event_new,
    input logic             parent_wen,
    input logic [   EW-1:0] parent_waddr,
    input logic [   EW-1:0] parent_wdata,
    input logic             fields_wen,
    input logic [   EW-1:0] fields_waddr,
    input logic [REC_W-1:0] fields_wdata,
    input logic [ EV_W-1:0] event_out,
    input logic             up_write,
    input logic [   CW-1:0] up_waddr,
    input logic [ UP_W-1:0] up_wdata,
    input logic             list_write,
    input logic [      1:0] list_wrow,
    input logic [   CW-1:0] list_waddr,
    input logic [ENT_W-1:0] list_wdata,
    // uncorrectable reads of the labeller's RAMs
    input logic [      6:0] damaged_read
);

  `include "asg_spk_label_fields.vh"

  localparam int ENTRIES = 1 << EW;  // every entry name, POOL and above included
  localparam int LOW = POOL_LOW;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] LIVE = 2'd1;
  localparam logic [1:0] PENDING = 2'd2;
  localparam logic [1:0] DROPPED = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // JOB
  logic [15:0] job_width;
  int          pixels;  // labelled pixels decided in the job
  bit          damaged;  // an uncorrectable read in the job

  always_ff @(posedge clk) begin
    if (!rst_n) job_width <= 16'd0;
    else if (job_start) job_width <= par_width;
  end

  // SHADOW OF THE POOL
  // Every entry has a state, kept from the pool's events in the order of the
  // unit notes: the take, the hand-over, the pending word that leaves, then
  // the pushes. The number of takes of an entry tells its regions apart. An
  // entry dropped from the pending list still has readers until it would
  // have been due, so it stays readable until then.
  logic [   1:0] state     [ENTRIES];
  int            taken     [ENTRIES];
  logic [SW-1:0] owner     [ENTRIES];  // root slot of the region that took it
  int            stale_end [ENTRIES];
  int            counter;
  int            free_ring [   POOL];
  int            free_head;
  int            free_size;
  int            pend_ring [   POOL];
  int            stamp_ring[   POOL];
  int            pend_head;
  int            pend_size;
  int            live;

  function automatic bit readable(logic [1:0] s, int limit, int now);
    return s == LIVE || s == PENDING || (s == DROPPED && now < limit);
  endfunction

  function automatic bit in_pool(logic [EW-1:0] e);
    return int'(e) < POOL;
  endfunction

  wire          labelled = decide && stage6[T_LAB];
  wire          granted = decide && want && grant;
  wire [EW-1:0] label = stage6[T_LABEL+:EW];
  wire [EW-1:0] loser = stage6[T_REP+:EW];
  wire [EW-1:0] listed = stage6[T_ENT+:EW];
  wire [CW-1:0] column = stage6[T_X+:CW];
  int           head_entry;
  int           head_stamp;
  int           second_entry;
  bit           head_due;
  int           free_now;

  always_comb begin
    head_entry   = free_ring[free_head];
    second_entry = free_ring[(free_head+1)%POOL];
    head_stamp   = stamp_ring[pend_head];
    head_due     = (pend_size > 0) && (pixels - head_stamp >= 2 * int'(job_width));
    free_now     = POOL - counter + free_size;
  end

  always_ff @(posedge clk) begin
    int e;
    int used;
    int f_size;
    int f_head;
    int p_size;
    int p_head;
    int l;
    if (!rst_n || clear) begin
      foreach (state[i]) state[i] <= FREE;
      counter   <= 0;
      free_head <= 0;
      free_size <= 0;
      pend_head <= 0;
      pend_size <= 0;
      live      <= 0;
      pixels    <= 0;
    end else if (decide) begin
      f_size = free_size;
      f_head = free_head;
      p_size = pend_size;
      p_head = pend_head;
      l = live;
      // take, the dropped words first
      if (take_count) counter <= counter + 1;
      if (take_list) begin
        used = drop_first ? 2 : 1;
        if (drop_first) begin
          state[free_ring[f_head]] <= DROPPED;
          stale_end[free_ring[f_head]] <= 0;
        end
        if (drop_second) begin
          state[free_ring[(f_head+1)%POOL]] <= DROPPED;
          stale_end[free_ring[(f_head+1)%POOL]] <= 0;
        end
        f_head = (f_head + used) % POOL;
        f_size -= used;
      end
      if (want && grant) begin
        state[grant_entry] <= LIVE;
        taken[grant_entry] <= taken[grant_entry] + 1;
        owner[grant_entry] <= cur_slot;
        l++;
      end
      // hand-over
      if (hand_v) begin
        state[hand_entry] <= FREE;
        free_ring[(f_head+f_size)%POOL] <= int'(hand_entry);
        f_size++;
        l--;
      end
      // pending word that leaves
      if (leave) begin
        e = pend_ring[p_head];
        if (leave_free) begin
          state[e] <= FREE;
          free_ring[(f_head+f_size)%POOL] <= e;
          f_size++;
        end else begin
          state[e] <= DROPPED;
          stale_end[e] <= stamp_ring[p_head] + 2 * int'(job_width);
        end
        p_head = (p_head + 1) % POOL;
        p_size--;
        l--;
      end
      // pushes
      if (push1_v) begin
        state[push1_entry] <= PENDING;
        pend_ring[(p_head+p_size)%POOL] <= int'(push1_entry);
        stamp_ring[(p_head+p_size)%POOL] <= pixels;
        p_size++;
      end
      if (push2_v) begin
        state[push2_entry] <= PENDING;
        pend_ring[(p_head+p_size)%POOL] <= int'(push2_entry);
        stamp_ring[(p_head+p_size)%POOL] <= pixels;
        p_size++;
      end
      free_head <= f_head;
      free_size <= f_size;
      pend_head <= p_head;
      pend_size <= p_size;
      live      <= l;
      if (stage6[T_LAB]) pixels <= pixels + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) damaged <= 1'b0;
    else if (damaged_read != 7'd0) damaged <= 1'b1;
  end

  // CONNECTIONS
  // The bind reaches into the labeller by name, so a renamed signal would
  // leave an input floating. The requests of a decision come from token
  // fields that are not reset, so they are known only at a decision.
  a_requests_known :
  assert property (decide |-> !$isunknown({want, hand_v, push1_v, push2_v}));
  a_events_known :
  assert property (!$isunknown(
      {
        decide,
        grant,
        take_count,
        take_list,
        drop_first,
        leave,
        leave_free,
        leave_drop,
        event_new,
        up_write,
        list_write,
        parent_wen,
        fields_wen,
        live_count,
        free_count,
        pend_count
      }
  ));

  // TAKES
  // A take names a free entry: the counter's next one, else the head of the
  // free list, or the word after it when the head is dropped.
  wire take_free = in_pool(grant_entry) && state[grant_entry] == FREE;
  wire take_order = take_count ? (int'(grant_entry) == counter) :
      (int'(grant_entry) == (drop_first ? second_entry : head_entry));

  a_take_free :
  assert property (granted |-> take_free);
  a_take_order :
  assert property (granted |-> take_order);
  a_take_list_only_when_spent :
  assert property (decide && take_list |-> counter == POOL && free_size >= (drop_first ? 2 : 1));

  // LOW-POOL RULE
  // FREE counts the frees of the slots before and none of the slot's own. A
  // new region takes an entry exactly when FREE is at least LOW, unless the
  // words of the free list it would take are damaged.
  a_free_count :
  assert property (int'(free_count) == free_now);
  a_low_pool :
  assert property (decide && want && free_now < LOW |-> !grant);
  a_grant_when_free :
  assert property (decide && want && free_now >= LOW && !damaged |-> grant);

  // FREES AND PUSHES
  // A hand-over frees only a live entry and a push takes only a live one (or
  // the entry that the same decision took). The entries given up in one
  // decision are distinct.
  wire hand_live = in_pool(hand_entry) && state[hand_entry] == LIVE;
  wire push1_live = in_pool(
      push1_entry
  ) && (state[push1_entry] == LIVE || (granted && push1_entry == grant_entry));
  wire push2_live = in_pool(
      push2_entry
  ) && (state[push2_entry] == LIVE || (granted && push2_entry == grant_entry));
  wire distinct = !(hand_v && push1_v && hand_entry == push1_entry) &&
      !(hand_v && push2_v && hand_entry == push2_entry) &&
      !(push1_v && push2_v && push1_entry == push2_entry);

  a_hand_live :
  assert property (decide && hand_v |-> hand_live);
  a_push_live :
  assert property (decide && (push1_v || push2_v) |-> (!push1_v || push1_live) &&
                   (!push2_v || push2_live) && distinct);

  // PENDING LIST
  // The head leaves at a labelled pixel's decision when it is due or damaged,
  // and a clean head that leaves is a pending entry that is due.
  wire leave_ok = (pend_size > 0) &&
      (leave_drop || (int'(back_entry) == pend_ring[pend_head] && head_due &&
                      state[pend_ring[pend_head]] == PENDING));

  a_leave_on_pixel :
  assert property (decide && leave |-> stage6[T_LAB]);
  a_leave_order :
  assert property (decide && leave |-> leave_ok);
  a_due_leaves :
  assert property (labelled && head_due |-> leave);
  a_pend_count :
  assert property (int'(pend_count) == pend_size);
  a_lists_within_pool :
  assert property (free_size <= POOL && pend_size <= POOL && int'(free_count) <= POOL &&
                   int'(pend_count) <= POOL);

  // READS
  // Every parent or fields word read (lookup, root-list check, repair) names
  // a live or pending entry.
  wire hop1_ok = in_pool(hop1_raddr) && readable(state[hop1_raddr], stale_end[hop1_raddr], pixels);
  wire hop2_ok = in_pool(hop2_raddr) && readable(state[hop2_raddr], stale_end[hop2_raddr], pixels);
  wire fix_parent_ok = in_pool(
      fix_parent_raddr
  ) && readable(
      state[fix_parent_raddr], stale_end[fix_parent_raddr], pixels
  );
  wire rec_ok = in_pool(rec_raddr) && readable(state[rec_raddr], stale_end[rec_raddr], pixels);
  wire ent_ok = in_pool(ent_raddr) && readable(state[ent_raddr], stale_end[ent_raddr], pixels);
  wire fix_fields_ok = in_pool(
      fix_fields_raddr
  ) && readable(
      state[fix_fields_raddr], stale_end[fix_fields_raddr], pixels
  );

  a_read_live :
  assert property ((!hop1_ren || hop1_ok) && (!hop2_ren || hop2_ok) &&
                   (!fix_parent_ren || fix_parent_ok) && (!rec_ren || rec_ok) &&
                   (!ent_ren || ent_ok) && (!fix_fields_ren || fix_fields_ok));

  // WRITES
  // A record word is written only for a live or pending entry, a parent word
  // names one, and a live record carries the root slot of the region that
  // took its entry, so no entry holds two regions.
  wire parent_write_ok = in_pool(
      parent_waddr
  ) && in_pool(
      parent_wdata
  ) && readable(
      state[parent_waddr], stale_end[parent_waddr], pixels
  ) && readable(
      state[parent_wdata], stale_end[parent_wdata], pixels
  );
  wire fields_write_ok = in_pool(
      fields_waddr
  ) && readable(
      state[fields_waddr], stale_end[fields_waddr], pixels
  );
  wire fields_owner_ok = fields_wdata[REC_KIND+:2] != KIND_LIVE ||
      fields_wdata[REC_ROOT+:SW] == owner[fields_waddr];
  wire hand_owner_ok = stage6[T_ENT_REC+REC_ROOT+:SW] == owner[hand_entry];

  // A merged-away mark is written only for a pending entry, and so is a kept
  // mark in a job without damaged words, since only a damaged word keeps a
  // region without giving its entry back.
  wire [1:0] written_kind = fields_wdata[REC_KIND+:2];
  wire written_pending = in_pool(fields_waddr) && state[fields_waddr] == PENDING;

  a_lost_pending :
  assert property (fields_wen && written_kind == KIND_LOST |-> written_pending);
  a_kept_pending :
  assert property (fields_wen && written_kind == KIND_TOMB && !damaged |-> written_pending);
  a_write_live :
  assert property ((!parent_wen || parent_write_ok) && (!fields_wen || fields_write_ok));
  a_record_owner :
  assert property (fields_wen |-> fields_owner_ok);
  a_hand_owner :
  assert property (decide && hand_v |-> hand_owner_ok);

  // LABELS STILL CURRENT
  // The row-above line, the root lists and the parent words keep the take
  // number of each entry they name, as it was when they were written. A label,
  // a replay's loser or a root-list entry used by a decision names the same
  // region still, and the root of a lookup is the end of the label's chain of
  // parent words, each link still current.
  wire  [PW_W-1:0] pw1 = event_out[EV_PW1+:PW_W];
  wire  [PW_W-1:0] pw2 = event_out[EV_PW2+:PW_W];
  int              label_taken                   [MAX_WIDTH];
  int              loser_taken                   [MAX_WIDTH];
  int              listed_taken                  [  4 << CW];
  logic [  EW-1:0] parent_of                     [  ENTRIES];
  int              parent_taken                  [  ENTRIES];

  always_ff @(posedge clk) begin
    if (up_write) begin
      label_taken[up_waddr] <= taken[up_wdata[UP_LABEL+:EW]];
      loser_taken[up_waddr] <= taken[up_wdata[UP_REP+:EW]];
    end
    if (list_write) listed_taken[{list_wrow, list_waddr}] <= taken[list_wdata[ENT_ROOT+:EW]];
    // the writes as the decisions make them, so that a lookup's window is in;
    // the replay is the later of two writes to one word
    if (event_new && pw1[0]) begin
      parent_of[pw1[EW:1]]    <= pw1[2*EW:EW+1];
      parent_taken[pw1[EW:1]] <= taken[pw1[2*EW:EW+1]];
    end
    if (event_new && pw2[0]) begin
      parent_of[pw2[EW:1]]    <= pw2[2*EW:EW+1];
      parent_taken[pw2[EW:1]] <= taken[pw2[2*EW:EW+1]];
    end
  end

  wire [1:0] list_row = (row_3 == 2'd2) ? 2'd0 : row_3 + 2'd1;  // row - 2 modulo 3
  wire label_ok = readable(
      state[label], stale_end[label], pixels
  ) && taken[label] == label_taken[column];
  wire loser_ok = readable(
      state[loser], stale_end[loser], pixels
  ) && taken[loser] == loser_taken[column];
  wire listed_ok = readable(
      state[listed], stale_end[listed], pixels
  ) && taken[listed] == listed_taken[{list_row, column}];

  // chain of up to four links from the label
  wire [EW-1:0] hop_1 = parent_of[label];
  wire [EW-1:0] hop_2 = parent_of[hop_1];
  wire [EW-1:0] hop_3 = parent_of[hop_2];
  wire [EW-1:0] hop_4 = parent_of[hop_3];
  wire link_1 = parent_taken[label] == taken[hop_1];
  wire link_2 = parent_taken[hop_1] == taken[hop_2];
  wire link_3 = parent_taken[hop_2] == taken[hop_3];
  wire link_4 = parent_taken[hop_3] == taken[hop_4];
  wire [EW-1:0] chain_root = (hop_1 == label) ? label : (hop_2 == hop_1) ? hop_1 :
      (hop_3 == hop_2) ? hop_2 : hop_3;
  wire chain_ok = (hop_1 == label) || (link_1 && ((hop_2 == hop_1) || (link_2 &&
      ((hop_3 == hop_2) || (link_3 && hop_4 == hop_3 && link_4)))));

  wire looked_up = stage6[T_LAB] && stage6[T_NEED] && stage6[T_ROOT_SRC+:2] != SRC_NONE &&
      !stage6[T_ECC+2*E_HOP1+1] && !stage6[T_ECC+2*E_HOP2+1];

  a_label_current :
  assert property (decide && stage6[T_LAB] && stage6[T_NEED] |-> in_pool(label) && label_ok);
  a_loser_current :
  assert property (decide && stage6[T_NEED] && stage6[T_REP_V] |-> in_pool(loser) && loser_ok);
  a_entry_current :
  assert property (decide && stage6[T_ENT_V] |-> in_pool(listed) && listed_ok);
  a_lookup_current :
  assert property (decide && looked_up |-> chain_ok && stage6[T_ROOT+:EW] == chain_root);

  // BOUND
  // Without uncorrectable reads at most 2W + 3 entries are taken and not
  // freed, which keeps FREE at 61 or more.
  a_live_count :
  assert property (int'(live_count) == live);
  a_live_bound :
  assert property (!damaged |-> live <= 2 * int'(job_width) + 3);

endmodule

bind asg_spk_label asg_spk_label_pool_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .HELD     (HELD),
    .CW       (CW),
    .SW       (SW),
    .EW       (EW),
    .POOL     (POOL),
    .POOL_LOW (POOL_LOW)
) u_pool_sva (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .job_start(job_start),
    .par_width(par_width),
    .decide(decide),
    .stage6(stage6),
    .cur_slot(u_exec.cur_slot),
    .row_3(u_exec.row_3_reg),
    .want(want),
    .grant(grant),
    .grant_entry(grant_entry),
    .hand_v(hand_v),
    .hand_entry(hand_entry),
    .push1_v(push1_v),
    .push1_entry(push1_entry),
    .push2_v(push2_v),
    .push2_entry(push2_entry),
    .take_count(u_pool.take_count),
    .take_list(u_pool.take_list),
    .drop_first(u_pool.drop_first),
    .drop_second(u_pool.drop_second),
    .leave(u_pool.leave),
    .leave_free(u_pool.leave_free),
    .leave_drop(u_pool.leave_drop),
    .back_entry(u_pool.pq0_entry),
    .live_count(u_pool.live_count),
    .free_count(u_pool.free_count),
    .pend_count(u_pool.pend_count),
    .hop1_ren(hop1_ren),
    .hop1_raddr(hop1_raddr),
    .hop2_ren(hop2_ren),
    .hop2_raddr(hop2_raddr),
    .fix_parent_ren(fix_parent_ren),
    .fix_parent_raddr(fix_parent_raddr),
    .rec_ren(rec_ren),
    .rec_raddr(rec_raddr),
    .ent_ren(ent_ren),
    .ent_raddr(ent_raddr),
    .fix_fields_ren(fix_fields_ren),
    .fix_fields_raddr(fix_fields_raddr),
    .event_new(event_new),
    .parent_wen(parent_wen),
    .parent_waddr(parent_waddr),
    .parent_wdata(parent_wdata),
    .fields_wen(fields_wen),
    .fields_waddr(fields_waddr),
    .fields_wdata(fields_wdata),
    .event_out(event_out),
    .up_write(up_write),
    .up_waddr(up_waddr),
    .up_wdata(up_wdata),
    .list_write(list_write),
    .list_wrow(list_wrow),
    .list_waddr(list_waddr),
    .list_wdata(list_wdata),
    .damaged_read({
      line_rvalid && line_uncorr,
      up_rvalid && up_uncorr,
      list_rvalid && list_uncorr,
      parent_rvalid && parent_uncorr,
      fields_rvalid && fields_uncorr,
      u_pool.free_rvalid && u_pool.free_uncorr,
      u_pool.pend_rvalid && u_pool.pend_uncorr
    })
);
