// Labeller decision: run record, merges, list appends and the writes of each pixel.
`include "asg_spk_label.vh"

module asg_spk_label_exec #(
    parameter CW       = 10,
    parameter RW       = 5,
    parameter SW       = 15,
    parameter EW       = 12,
    parameter HELD     = 20,
    parameter SPK_ROWS = 16,
    parameter REC_W    = `ASG_SPK_REC_W(CW, SW),
    parameter UP_W     = `ASG_SPK_UP_W(EW),
    parameter ENT_W    = `ASG_SPK_ENT_W(EW),
    parameter T_W      = `ASG_SPK_TOKEN_W(CW, SW, EW),
    parameter EV_W     = `ASG_SPK_EVENT_W(CW, SW, EW)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire slot_a,
    input wire slot_b,
    input wire [7:0] size,
    input wire [7:0] diff,

    // token about to be decided, before and after the writes of this cycle,
    // and the token behind it
    input wire [T_W-1:0] stage6,
    input wire [T_W-1:0] stage6_next,
    input wire [T_W-1:0] stage5,

    // repair of the token before its decision
    input wire          fix_tomb_up,     // region above is kept by a damaged word
    input wire          fix_run_kept,    // the open run is kept by a damaged word
    input wire          fix_tomb_v,      // a kept region found from a damaged entry
    input wire [EW-1:0] fix_tomb_entry,
    input wire [   1:0] fix_flag_v,      // {entry's pixel, pixel above}

    // open run, for the repair
    output wire          run_open,
    output wire [EW-1:0] run_root,

    // pool entry for a new region, and the entries given back
    input  wire          grant,
    input  wire [EW-1:0] grant_entry,
    output wire          want,
    output wire          hand_v,
    output wire [EW-1:0] hand_entry,
    output wire          push1_v,
    output wire [EW-1:0] push1_entry,
    output wire          push2_v,
    output wire [EW-1:0] push2_entry,

    // last pixel of a row decided
    output wire row_end,

    // writes of the decision, one slot wide, valid in the cycle after it
    output reg              event_new,
    output reg  [ EV_W-1:0] event_out,
    output wire [     EW:0] parent_first,  // {entry, valid} of the first writes, with
    output wire [     EW:0] fields_first,  // the decision
    output reg  [      2:0] link_v,
    output reg  [ 3*SW-1:0] link_addr,
    output reg  [ 3*SW-1:0] link_data,
    output reg              up_wen,
    output reg  [   CW-1:0] up_waddr,
    output reg  [ UP_W-1:0] up_wdata,
    output reg              list_wen,
    output reg  [   CW-1:0] list_waddr,
    output reg  [      1:0] list_wrow,     // row modulo 3
    output reg  [ENT_W-1:0] list_wdata,
    output reg              reg_push,
    output reg  [ 4*SW+9:0] reg_data,      // {area, has_b, tail_b, head_b, tail_a, root}
    output reg  [      2:0] flag_v,        // {entry's pixel, pixel above, pixel}
    output reg  [ 3*SW-1:0] flag_slot,
    output reg  [      3:0] corr_cnt,
    output reg  [      3:0] uncorr_cnt
);

  `include "asg_spk_label_fields.vh"

  localparam integer LAST_ROW = HELD - 1;
  localparam [RW-1:0] HELD_LAST = LAST_ROW[RW-1:0];
  localparam [RW:0] HELD_N = HELD[RW:0];
  localparam [RW:0] ROWS_N = SPK_ROWS[RW:0];

  // LIST HELPERS
  // A record's lists are {tail_b, head_b, tail_a, has_b, bal, area} here.
  function [1:0] bal_add;
    input [1:0] a;
    input [1:0] b;
    begin
      bal_add = a + b;
    end
  endfunction

  function [RW:0] age_of;  // rows since a slot row, modulo HELD
    input [RW-1:0] now;
    input [RW-1:0] row;
    reg [RW:0] d;
    begin
      d = {1'b0, now} - {1'b0, row};
      age_of = d[RW] ? d + HELD_N : d;
    end
  endfunction

  function [16:0] abs_diff;
    input [15:0] a;
    input [15:0] b;
    begin
      abs_diff = (a >= b) ? {1'b0, a - b} : {1'b0, b - a};
    end
  endfunction

  function [RW-1:0] row_back1;  // slot row one row up
    input [RW-1:0] row;
    begin
      if (row >= 1) row_back1 = row - 1'b1;
      else row_back1 = HELD_LAST;
    end
  endfunction

  function [RW-1:0] row_back2;  // slot row two rows up
    input [RW-1:0] row;
    begin
      if (row >= 2) row_back2 = row - {{(RW - 2) {1'b0}}, 2'd2};
      else row_back2 = row + HELD_LAST - 1'b1;
    end
  endfunction

  // ROW OF THE DECIDED TOKEN
  reg  [RW-1:0] row_n_reg;  // row modulo HELD
  reg  [   1:0] row_4_reg;  // row modulo 4
  reg  [   1:0] row_3_reg;  // row modulo 3
  reg           row_odd_reg;

  wire          decide = slot_b && stage6[T_V];
  wire          last_decided = decide && stage6[T_LAST];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      row_n_reg   <= {RW{1'b0}};
      row_4_reg   <= 2'd0;
      row_3_reg   <= 2'd0;
      row_odd_reg <= 1'b0;
    end else if (last_decided) begin
      row_n_reg   <= (row_n_reg == HELD_LAST) ? {RW{1'b0}} : row_n_reg + 1'b1;
      row_4_reg   <= row_4_reg + 1'b1;
      row_3_reg   <= (row_3_reg == 2'd2) ? 2'd0 : row_3_reg + 1'b1;
      row_odd_reg <= !row_odd_reg;
    end
  end

  assign row_end = last_decided;

  // RUN RECORD
  reg run_v_reg;  // a run of valid pixels is open
  reg run_kept_reg;
  reg run_root_v_reg;  // the run has a record entry (not a kept label)
  reg [EW-1:0] run_root_reg;
  reg [REC_W-1:0] run_rec_reg;
  reg [15:0] prev_disp_reg;
  reg prev_v_reg;

  // PRECOMPUTE (first cycle of the slot)
  wire [T_W-1:0] tp = stage6_next;
  wire [EW-1:0] p_root = tp[T_ROOT+:EW];
  wire p_same = tp[T_UP_NAMED] && run_v_reg && run_root_v_reg && (p_root == run_root_reg);
  wire [REC_W-1:0] p_rec = p_same ? run_rec_reg : tp[T_REC+:REC_W];
  // Ages and scan order come from the root slots of the records. The region
  // above's own record is used, since it only matters when it is not the run's.
  wire [SW-1:0] p_run_slot = run_rec_reg[REC_ROOT+:SW];
  wire [SW-1:0] p_up_slot = tp[T_REC+REC_ROOT+:SW];
  wire [RW:0] p_age_run = age_of(row_n_reg, p_run_slot[SW-1:CW]);
  wire [RW:0] p_age_up = age_of(row_n_reg, p_up_slot[SW-1:CW]);
  wire p_first_odd = row_odd_reg ^ p_age_up[0];
  wire p_left_col = p_run_slot[CW-1:0] < p_up_slot[CW-1:0];
  wire            p_run_wins = (p_age_run > p_age_up) ||
      ((p_age_run == p_age_up) && (p_first_odd ? !p_left_col : p_left_col));
  wire [9:0] p_area_merge = {1'b0, run_rec_reg[REC_AREA+:9]} + {1'b0, p_rec[REC_AREA+:9]} + 10'd1;
  wire [9:0] p_area_app = {1'b0, run_rec_reg[REC_AREA+:9]} + 10'd1;
  wire [9:0] p_area_adopt = {1'b0, p_rec[REC_AREA+:9]} + 10'd1;
  wire [RW:0] p_age_win = p_run_wins ? p_age_run : p_age_up;
  wire            p_next_join = stage5[T_V] && stage5[T_LAB] && !tp[T_LAST] && stage5[T_CUR_V] &&
      tp[T_CUR_V] && (abs_diff(
      stage5[T_CUR+:16], tp[T_CUR+:16]
  ) <= {9'd0, diff});
  wire p_jl = tp[T_CUR_V] && prev_v_reg && !tp[T_FIRST] && (abs_diff(
      tp[T_CUR+:16], prev_disp_reg
  ) <= {9'd0, diff});

  reg pre_same_reg;
  reg pre_run_wins_reg;
  reg pre_kept_merge_reg;
  reg pre_kept_app_reg;
  reg pre_kept_adopt_reg;
  reg pre_up_kept_reg;
  reg pre_next_join_reg;
  reg pre_entry_up_reg;
  reg pre_jl_reg;
  reg [REC_W-1:0] pre_rec_reg;

  always @(posedge clk) begin
    if (slot_a) begin
      pre_same_reg <= p_same;
      pre_run_wins_reg <= p_run_wins;
      pre_kept_merge_reg <= (p_area_merge > {2'b00, size}) || (p_age_win >= ROWS_N);
      pre_kept_app_reg <= (p_area_app > {2'b00, size}) || (p_age_run >= ROWS_N);
      pre_kept_adopt_reg <= (p_area_adopt > {2'b00, size}) || (p_age_up >= ROWS_N);
      pre_up_kept_reg    <= tp[T_UP_KEPT] ||
          (tp[T_UP_NAMED] && !p_same && p_rec[REC_KIND+:2] == KIND_TOMB);
      pre_next_join_reg <= p_next_join;
      pre_entry_up_reg <= fix_tomb_v && tp[T_UP_NAMED] && (fix_tomb_entry == p_root);
      pre_jl_reg <= p_jl;
      pre_rec_reg <= p_rec;
    end
  end

  // DECISION (second cycle of the slot)
  wire [  T_W-1:0] t = stage6;
  wire [   SW-1:0] cur_slot = {row_n_reg, t[T_X+:CW]};
  wire [   SW-1:0] above_slot = {row_back1(row_n_reg), t[T_X+:CW]};
  wire [   SW-1:0] entry_slot = {row_back2(row_n_reg), t[T_X+:CW]};
  wire             lab = t[T_LAB];
  wire             valid = lab && t[T_CUR_V];
  wire             jl = pre_jl_reg;
  wire             ju = t[T_JU];
  wire [   EW-1:0] up_root = t[T_ROOT+:EW];
  wire             up_kept = pre_up_kept_reg;
  wire [REC_W-1:0] up_rec = pre_rec_reg;

  wire             case_new = valid && !jl && !ju;
  wire             case_adopt = valid && !jl && ju;
  wire             case_same = valid && jl && (!ju || pre_same_reg);
  wire             case_meet = valid && jl && ju && !pre_same_reg;
  wire             case_absorb = case_meet && run_kept_reg && !up_kept;
  wire             case_join_kept = case_meet && !run_kept_reg && up_kept;
  wire             case_merge = case_meet && !run_kept_reg && !up_kept;

  // winner and loser of a merge
  wire [   EW-1:0] win_entry = pre_run_wins_reg ? run_root_reg : up_root;
  wire [   EW-1:0] lose_entry = pre_run_wins_reg ? up_root : run_root_reg;
  wire [REC_W-1:0] win_rec = pre_run_wins_reg ? run_rec_reg : up_rec;
  wire [REC_W-1:0] lose_rec = pre_run_wins_reg ? up_rec : run_rec_reg;
  wire [   SW-1:0] lose_slot = lose_rec[REC_ROOT+:SW];

  // join the loser's lists onto the winner's, keeping the balance within one
  wire [      1:0] w_bal = win_rec[REC_BAL+:2];
  wire [      1:0] l_bal = lose_rec[REC_BAL+:2];
  wire             swap = (w_bal == 2'b01 && l_bal == 2'b01) || (w_bal == 2'b11 && l_bal == 2'b11);
  wire             onto_a_v = swap ? lose_rec[REC_HAS_B] : 1'b1;
  wire [   SW-1:0] onto_a_head = swap ? lose_rec[REC_HEAD_B+:SW] : lose_slot;
  wire [   SW-1:0] onto_a_tail = swap ? lose_rec[REC_TAIL_B+:SW] : lose_rec[REC_TAIL_A+:SW];
  wire             onto_b_v = swap ? 1'b1 : lose_rec[REC_HAS_B];
  wire [   SW-1:0] onto_b_head = swap ? lose_slot : lose_rec[REC_HEAD_B+:SW];
  wire [   SW-1:0] onto_b_tail = swap ? lose_rec[REC_TAIL_A+:SW] : lose_rec[REC_TAIL_B+:SW];

  reg  [REC_W-1:0] joined;
  reg              join_a_v;
  reg              join_b_v;

  always @(*) begin
    joined   = win_rec;
    join_a_v = onto_a_v;
    join_b_v = onto_b_v && win_rec[REC_HAS_B];
    if (onto_a_v) begin
      joined[REC_TAIL_A+:SW] = onto_a_tail;
    end
    if (onto_b_v) begin
      if (!win_rec[REC_HAS_B]) begin
        joined[REC_HAS_B]      = 1'b1;
        joined[REC_HEAD_B+:SW] = onto_b_head;
      end
      joined[REC_TAIL_B+:SW] = onto_b_tail;
    end
    joined[REC_BAL+:2]  = swap ? w_bal - l_bal : bal_add(w_bal, l_bal);
    joined[REC_AREA+:9] = win_rec[REC_AREA+:9] + lose_rec[REC_AREA+:9];
  end

  // A root-list repair's root that the pixel's run adopts or merges with
  // keeps the run. When the run takes that root, its run end writes the kept
  // mark, so the third fields write is dropped.
  wire entry_joined = pre_entry_up_reg && ((case_adopt && !up_kept) || case_merge);
  wire entry_taken = pre_entry_up_reg &&
      ((case_adopt && !up_kept) || (case_merge && !pre_run_wins_reg));

  // record the pixel is appended to
  reg [REC_W-1:0] base;
  reg [REC_W-1:0] appended;
  reg app_v;
  reg [SW-1:0] app_at;

  always @(*) begin
    if (case_adopt) base = up_rec;
    else if (case_merge) base = joined;
    else base = run_rec_reg;
    appended = base;
    app_v = 1'b0;
    app_at = base[REC_TAIL_A+:SW];
    if (base[REC_BAL+1] || base[REC_BAL+:2] == 2'b00) begin
      app_v = 1'b1;
      app_at = base[REC_TAIL_A+:SW];
      appended[REC_TAIL_A+:SW] = cur_slot;
      appended[REC_BAL+:2] = base[REC_BAL+:2] + 2'b01;
    end else begin
      if (base[REC_HAS_B]) begin
        app_v  = 1'b1;
        app_at = base[REC_TAIL_B+:SW];
      end else begin
        appended[REC_HAS_B]      = 1'b1;
        appended[REC_HEAD_B+:SW] = cur_slot;
      end
      appended[REC_TAIL_B+:SW] = cur_slot;
      appended[REC_BAL+:2] = base[REC_BAL+:2] - 2'b01;
    end
    appended[REC_AREA+:9] = base[REC_AREA+:9] + 9'd1;
  end

  // next run record
  reg             n_run_v;
  reg             n_kept;
  reg             n_root_v;
  reg [   EW-1:0] n_root;
  reg [REC_W-1:0] n_rec;
  reg             n_append;

  always @(*) begin
    n_run_v  = valid;
    n_kept   = run_kept_reg;
    n_root_v = run_root_v_reg;
    n_root   = run_root_reg;
    n_rec    = run_rec_reg;
    n_append = 1'b0;
    if (case_new) begin
      // Without an entry the new region is kept from its first pixel.
      n_kept = !grant;
      n_root_v = grant;
      n_root = grant_entry;
      n_rec = {REC_W{1'b0}};
      n_rec[REC_AREA+:9] = 9'd1;
      n_rec[REC_BAL+:2] = 2'b01;
      n_rec[REC_TAIL_A+:SW] = cur_slot;
      n_rec[REC_ROOT+:SW] = cur_slot;
    end else if (case_adopt) begin
      if (up_kept) begin
        n_kept   = 1'b1;
        n_root_v = 1'b0;
      end else begin
        n_kept   = pre_kept_adopt_reg;
        n_root_v = 1'b1;
        n_root   = up_root;
        n_append = 1'b1;
      end
    end else if (case_same) begin
      if (!run_kept_reg) begin
        n_kept   = pre_kept_app_reg;
        n_append = 1'b1;
      end
    end else if (case_join_kept) begin
      n_kept = 1'b1;
    end else if (case_merge) begin
      n_kept   = pre_kept_merge_reg;
      n_root   = win_entry;
      n_append = 1'b1;
    end
    if (n_append) begin
      n_rec = appended;
    end
    if (valid && n_root_v && (fix_run_kept || (fix_tomb_up && pre_same_reg) || entry_joined)) begin
      n_kept = 1'b1;
    end
  end

  assign run_open = run_v_reg && run_root_v_reg;
  assign run_root = run_root_reg;

  wire run_end = valid && !pre_next_join_reg;
  wire up_damaged = lab && t[T_ECC+2*E_UP+1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      run_v_reg      <= 1'b0;
      run_kept_reg   <= 1'b0;
      run_root_v_reg <= 1'b0;
      prev_v_reg     <= 1'b0;
    end else if (decide && lab) begin
      run_v_reg      <= n_run_v && !run_end;
      run_kept_reg   <= n_kept;
      run_root_v_reg <= n_root_v;
      prev_v_reg     <= valid && !t[T_LAST];
    end
  end

  always @(posedge clk) begin
    if (decide && lab) begin
      run_root_reg  <= n_root;
      run_rec_reg   <= n_rec;
      prev_disp_reg <= t[T_CUR+:16];
    end
  end

  // WRITES OF THE DECISION
  wire replay = t[T_NEED] && t[T_REP_V];
  // The label's region after this pixel is the winner if it merged here.
  wire [EW-1:0] replay_target = case_merge ? win_entry : up_root;
  wire replay_rec_run = valid && n_root_v && (replay_target == n_root);

  // root-list entry and hand-over
  wire [REC_W-1:0] ent_rec = t[T_ENT_REC+:REC_W];
  wire ent_done = t[T_ENT_V] && t[T_ENT_SRC+:2] != SRC_NONE && !t[T_ECC+2*E_ENT+1] &&
      ent_rec[REC_KIND+:2] == KIND_LIVE && ent_rec[REC_LAST_ROW+:2] == row_4_reg + 2'd2 &&
      ent_rec[REC_LAST_COL+:CW] == t[T_X+:CW];

  // POOL
  // A region given up at this pixel goes to the pending list: the loser of a
  // merge, a region above that a kept run meets while its record is live, and
  // a run's root kept at its end. A kept mark of a damaged word gives nothing
  // back, since the region's record is not known.
  assign want        = case_new;
  assign hand_v      = ent_done;
  assign hand_entry  = t[T_ENT+:EW];
  assign push1_v     = case_merge || case_absorb;
  assign push1_entry = case_merge ? lose_entry : up_root;
  assign push2_v     = run_end && n_root_v && n_kept;
  assign push2_entry = n_root;

  reg [EV_W-1:0] ev;
  reg [2:0] lv;
  reg [3*SW-1:0] la;
  reg [3*SW-1:0] ld;
  reg [REC_W-1:0] lost_rec;
  reg [REC_W-1:0] tomb_rec;
  reg [UP_W-1:0] upw;
  reg [ENT_W-1:0] entw;
  reg [REC_W-1:0] wb;
  reg [3:0] ccount;
  reg [3:0] ucount;
  integer e;

  always @(*) begin
    ev = {EV_W{1'b0}};
    lv = 3'b000;
    la = {3 * SW{1'b0}};
    ld = {3 * SW{1'b0}};
    lost_rec = {REC_W{1'b0}};
    lost_rec[REC_KIND+:2] = KIND_LOST;
    lost_rec[REC_TAIL_A+:EW] = win_entry;
    tomb_rec = {REC_W{1'b0}};
    tomb_rec[REC_KIND+:2] = KIND_TOMB;
    // parent writes: creation or loser, then the replay
    if (case_new && grant) begin
      ev[EV_PW1+:PW_W] = {grant_entry, grant_entry, 1'b1};
    end else if (case_merge) begin
      ev[EV_PW1+:PW_W] = {win_entry, lose_entry, 1'b1};
    end
    if (replay) begin
      ev[EV_PW2+:PW_W] = {replay_target, t[T_REP+:EW], 1'b1};
      ev[EV_PREC_V] = 1'b1;
      ev[EV_PREC+:REC_W] = replay_rec_run ? n_rec : up_rec;
    end
    // fields writes: loser or kept region above, then the run's record at its end
    if (case_merge) begin
      ev[EV_FW1+:FW_W] = {lost_rec, lose_entry, 1'b1};
    end else if (case_absorb || (fix_tomb_up && !pre_same_reg)) begin
      ev[EV_FW1+:FW_W] = {tomb_rec, up_root, 1'b1};
    end
    if (fix_tomb_v && !entry_taken) begin
      ev[EV_FW3+:FW_W] = {tomb_rec, fix_tomb_entry, 1'b1};
    end
    wb = n_rec;
    wb[REC_KIND+:2] = n_kept ? KIND_TOMB : KIND_LIVE;
    wb[REC_LAST_ROW+:2] = row_4_reg;
    wb[REC_LAST_COL+:CW] = t[T_X+:CW];
    if (n_kept) begin
      wb = {REC_W{1'b0}};
      wb[REC_KIND+:2] = KIND_TOMB;
    end
    if (run_end && n_root_v) begin
      ev[EV_FW2+:FW_W] = {wb, n_root, 1'b1};
    end
    // links: joins of a merge, then the append
    if (case_merge) begin
      lv[0] = join_a_v;
      la[0+:SW] = win_rec[REC_TAIL_A+:SW];
      ld[0+:SW] = onto_a_head;
      lv[1] = join_b_v;
      la[SW+:SW] = win_rec[REC_TAIL_B+:SW];
      ld[SW+:SW] = onto_b_head;
    end
    if (n_append && app_v) begin
      lv[2] = 1'b1;
      la[2*SW+:SW] = app_at;
      ld[2*SW+:SW] = cur_slot;
    end
    // row-above word
    upw = {UP_W{1'b0}};
    upw[UP_DISP+:16] = valid ? t[T_CUR+:16] : 16'hFFFF;
    if (valid) begin
      upw[UP_KEPT] = n_kept;
      upw[UP_LABEL+:EW] = n_kept ? {EW{1'b0}} : n_root;
      upw[UP_REP_V] = case_merge && !n_kept;
      upw[UP_REP+:EW] = (case_merge && !n_kept) ? lose_entry : {EW{1'b0}};
    end
    entw = {ENT_W{1'b0}};  // empty entry
    if (run_end && !n_kept) begin
      entw = {1'b1, n_root};
    end
    // SECDED events of the parent and fields reads this token used. Row-line,
    // row-above and root-list reads count on return in the labeller top. The
    // root's record read is unused only when the root is the open run's. A
    // repair that keeps a damaged record replaces the record but leaves its
    // outcome, so the read still counts here.
    ccount = 4'd0;
    ucount = 4'd0;
    for (e = E_HOP1; e < ECC_N; e = e + 1) begin
      if (e != E_REC || !pre_same_reg) begin
        ccount = ccount + {3'd0, t[T_ECC+2*e]};
        ucount = ucount + {3'd0, t[T_ECC+2*e+1]};
      end
    end
  end

  assign parent_first = {ev[EV_PW1+1+:EW], decide && ev[EV_PW1]};
  assign fields_first = {ev[EV_FW1+1+:EW], decide && ev[EV_FW1]};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      event_new  <= 1'b0;
      link_v     <= 3'b000;
      up_wen     <= 1'b0;
      list_wen   <= 1'b0;
      reg_push   <= 1'b0;
      flag_v     <= 3'b000;
      corr_cnt   <= 4'd0;
      uncorr_cnt <= 4'd0;
    end else begin
      event_new  <= slot_b;
      link_v     <= 3'b000;
      up_wen     <= 1'b0;
      list_wen   <= 1'b0;
      reg_push   <= 1'b0;
      flag_v     <= 3'b000;
      corr_cnt   <= 4'd0;
      uncorr_cnt <= 4'd0;
      if (decide) begin
        reg_push <= ent_done;
        corr_cnt <= ccount;
        uncorr_cnt <= ucount;
        // one flag for each pixel named, whatever its causes
        flag_v <= {
          fix_flag_v[1] || t[T_ECC+2*E_LIST+1],
          fix_flag_v[0],
          up_damaged || (lab && t[T_ECC+2*E_LINE+1])
        };
        if (lab) begin
          link_v   <= lv;
          up_wen   <= 1'b1;
          list_wen <= 1'b1;
        end
      end
    end
  end

  // Only the write valid bits of an event are reset.
  integer v;

  always @(posedge clk) begin
    if (slot_b) begin
      event_out <= decide ? ev : {EV_W{1'b0}};
    end
    if (!rst_n || clear) begin
      for (v = 0; v < 2; v = v + 1) begin
        event_out[EV_PW1+v*PW_W] <= 1'b0;
      end
      for (v = 0; v < 3; v = v + 1) begin
        event_out[EV_FW1+v*FW_W] <= 1'b0;
      end
      event_out[EV_PREC_V] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      link_addr <= la;
      link_data <= ld;
      up_waddr <= t[T_X+:CW];
      up_wdata <= upw;
      list_waddr <= t[T_X+:CW];
      list_wrow <= row_3_reg;
      list_wdata <= entw;
      reg_data <= {
        ent_rec[REC_AREA+:9],
        ent_rec[REC_HAS_B],
        ent_rec[REC_TAIL_B+:SW],
        ent_rec[REC_HEAD_B+:SW],
        ent_rec[REC_TAIL_A+:SW],
        ent_rec[REC_ROOT+:SW]
      };
      flag_slot <= {entry_slot, above_slot, cur_slot};
    end
  end

endmodule
