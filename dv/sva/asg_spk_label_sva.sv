// Checker of the speckle labeller.
`include "asg_spk_label.vh"

module asg_spk_label_sva #(
    parameter MAX_WIDTH = 1024,
    parameter HELD      = 20,
    parameter CW        = 10,
    parameter SW        = 15,
    parameter EW        = 12,
    parameter POOL      = 2112,
    parameter ROW_CNT_W = 11,
    parameter REC_W     = `ASG_SPK_REC_W(CW, SW),
    parameter T_W       = `ASG_SPK_TOKEN_W(CW, SW, EW),
    parameter EV_W      = `ASG_SPK_EVENT_W(CW, SW, EW)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 job_start,
    input logic [         15:0] par_width,
    input logic                 pix_valid,
    input logic                 pix_ready,
    input logic                 reg_valid,
    input logic                 reg_ready,
    input logic [       SW-1:0] reg_root,
    input logic [       SW-1:0] reg_tail_a,
    input logic [       SW-1:0] reg_head_b,
    input logic [       SW-1:0] reg_tail_b,
    input logic                 reg_has_b,
    input logic [          8:0] reg_area,
    input logic                 link_wen,
    input logic [       SW-1:0] link_waddr,
    input logic [       SW-1:0] link_wdata,
    input logic                 flag_valid,
    input logic                 flag_ready,
    input logic [       SW-1:0] flag_slot,
    input logic [ROW_CNT_W-1:0] rows_labelled,
    input logic                 label_done,
    // internal state, connected by the bind
    input logic                 slot_b,
    input logic [      T_W-1:0] stage6,
    input logic                 event_new,
    input logic [     EV_W-1:0] event_out,
    input logic [     EV_W-1:0] hist2_reg,
    input logic [     EV_W-1:0] hist3_reg,
    input logic [     EV_W-1:0] hist4_reg,
    input logic                 run_open,
    input logic [       EW-1:0] run_root,
    input logic                 fix_busy,
    input logic [          1:0] link_pend_v_reg,
    input logic [          2:0] exec_link_v,
    input logic                 selects,
    input logic                 ram_busy,
    input logic                 fields_wen,
    input logic [    REC_W-1:0] fields_wdata,
    input logic                 line_rvalid,
    input logic                 line_uncorr,
    input logic                 up_rvalid,
    input logic                 up_uncorr,
    input logic                 list_rvalid,
    input logic                 list_uncorr,
    input logic                 parent_rvalid,
    input logic                 parent_uncorr,
    input logic                 fields_rvalid,
    input logic                 fields_uncorr
);

  `include "asg_spk_label_fields.vh"

  localparam int SLOTS = HELD << CW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // LAYOUT
  // The widths of asg_spk_label.vh match the field offsets.
  initial begin
    if (T_W != T_ECC + 2 * ECC_N)
      $fatal(1, "%m: token width %0d, layout %0d", T_W, T_ECC + 2 * ECC_N);
    if (EV_W != EV_FW3 + FW_W) $fatal(1, "%m: event width %0d, layout %0d", EV_W, EV_FW3 + FW_W);
  end

  // HANDSHAKES
  // disable iff takes current values, so a rule that spans a reset or clear
  // edge also excludes it in its antecedent.
  a_reg_stable :
  assert property (rst_n && !clear && reg_valid && !reg_ready |=> reg_valid && $stable(
      {reg_root, reg_tail_a, reg_head_b, reg_tail_b, reg_has_b, reg_area}
  ));
  a_flag_stable :
  assert property (rst_n && !clear && flag_valid && !flag_ready |=> flag_valid && $stable(
      flag_slot
  ));
  a_no_input_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) (!rst_n || clear) |-> !pix_ready);

  // LINKS
  // One link write a cycle, and a decision never finds links of the one
  // before still waiting.
  a_link_queue_free :
  assert property (event_new && exec_link_v != 3'b000 |-> link_pend_v_reg == 2'b00);

  // SLOTS IN RANGE
  // The width is taken at job_start, since the next job's width reaches
  // par_width while the last job's writes are still in the history.
  logic [15:0] job_width;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_width <= 16'd0;
    end else if (job_start) begin
      job_width <= par_width;
    end
  end

  // The width is an argument, so that the assertions take its sampled value
  // as they do the slot's. A function reads other variables as they are at
  // the evaluation, after the clock edge's updates.
  function automatic bit slot_ok(logic [SW-1:0] s, logic [15:0] width);
    return (s[SW-1:CW] < HELD) && (s[CW-1:0] < width);
  endfunction

  a_region_slots :
  assert property (reg_valid |-> slot_ok(
      reg_root, job_width
  ) && slot_ok(
      reg_tail_a, job_width
  ) && (!reg_has_b || (slot_ok(
      reg_head_b, job_width
  ) && slot_ok(
      reg_tail_b, job_width
  ))));
  a_region_area :
  assert property (reg_valid |-> reg_area != 9'd0 && reg_has_b == (reg_area >= 9'd2));
  a_link_slots :
  assert property (link_wen |-> slot_ok(link_waddr, job_width) && slot_ok(link_wdata, job_width));
  a_flag_slot :
  assert property (flag_valid |-> slot_ok(flag_slot, job_width));

  // WRITE HISTORY
  // The window takes record words from the writes of the slots before, so
  // every write it holds names an entry of the pool.
  function automatic bit entry_ok(logic [EW-1:0] e);
    return e < POOL;
  endfunction

  function automatic bit event_ok(logic [EV_W-1:0] e);
    return (!e[EV_PW1] || entry_ok(e[EV_PW1+1+:EW])) &&
        (!e[EV_PW2] || entry_ok(e[EV_PW2+1+:EW])) &&
        (!e[EV_FW1] || entry_ok(e[EV_FW1+1+:EW])) &&
        (!e[EV_FW2] || entry_ok(e[EV_FW2+1+:EW])) &&
        (!e[EV_FW3] || entry_ok(e[EV_FW3+1+:EW]));
  endfunction

  a_history_entries :
  assert property (event_ok(hist2_reg) && event_ok(hist3_reg) && event_ok(hist4_reg));

  // The replay's record comes with the replay write and with nothing else.
  function automatic bit replay_ok(logic [EV_W-1:0] e);
    return e[EV_PREC_V] == e[EV_PW2];
  endfunction

  a_history_replay_record :
  assert property (replay_ok(event_out) && replay_ok(hist2_reg) && replay_ok(hist3_reg) &&
                   replay_ok(hist4_reg));

  // LIST BALANCE
  // List A is never more than one slot longer or shorter than list B, which
  // lets the walker read one link a cycle from the two lists in turn.
  a_balance_within_one :
  assert property (fields_wen && fields_wdata[REC_KIND+:2] == KIND_LIVE |->
                   fields_wdata[REC_BAL+:2] != 2'b10);

  // RAM SELECTS
  a_busy_covers_selects :
  assert property (@(posedge clk) disable iff (!rst_n) selects |-> ram_busy);
  // The slot in flight when the last row is counted may still run.
  a_quiet_when_done :
  assert property (label_done && $past(label_done, 2) |-> !ram_busy);

  // PROGRESS
  a_rows_monotonic :
  assert property (rst_n && !clear ##1 rst_n && !clear |-> rows_labelled == $past(
      rows_labelled
  ) || rows_labelled == $past(
      rows_labelled
  ) + 1'b1);
  a_done_holds :
  assert property (rst_n && !clear && label_done |=> label_done);
  a_no_decision_in_repair :
  assert property (fix_busy |-> !slot_b || !stage6[T_V]);

  // LOOKUP INVARIANT
  // A shadow of the parent words, written as the decisions make them, tells
  // which entries are roots. Every region a decision takes from a lookup is a
  // root there, and its record was not merged away.
  logic [  EW-1:0] parent_shadow                 [POOL];
  bit              handed                        [SLOTS];

  wire  [PW_W-1:0] pw1 = event_out[EV_PW1+:PW_W];
  wire  [PW_W-1:0] pw2 = event_out[EV_PW2+:PW_W];

  // A region's root slot is free for another region once a live record names
  // it again.
  always @(posedge clk) begin
    if (job_start) begin
      foreach (handed[i]) handed[i] = 1'b0;
    end
    if (event_new) begin
      if (pw1[0]) parent_shadow[pw1[EW:1]] = pw1[2*EW:EW+1];
      if (pw2[0]) parent_shadow[pw2[EW:1]] = pw2[2*EW:EW+1];
    end
    if (fields_wen && fields_wdata[REC_KIND+:2] == KIND_LIVE) begin
      handed[fields_wdata[REC_ROOT+:SW]] = 1'b0;
    end
  end

  wire           looked_up = stage6[T_V] && stage6[T_LAB] && stage6[T_NEED] &&
      stage6[T_ROOT_SRC+:2] != SRC_NONE && !stage6[T_ECC+2*E_HOP1+1] &&
      !stage6[T_ECC+2*E_HOP2+1];
  wire [EW-1:0] looked_root = stage6[T_ROOT+:EW];
  wire from_run = run_open && looked_root == run_root;
  wire [1:0] looked_kind = stage6[T_REC+REC_KIND+:2];

  a_root_is_root :
  assert property (slot_b && looked_up |-> parent_shadow[looked_root] == looked_root);
  a_record_not_merged_away :
  assert property (slot_b && looked_up && !from_run |->
                   stage6[T_REC_SRC+:2] != SRC_NONE && looked_kind != KIND_LOST);

  // NO REPAIR WITHOUT A DAMAGED WORD
  // Only a lost replay leads a lookup to a merged-away record, and the repair
  // would hide it, so in a job that has read no uncorrectable word the repair
  // never starts.
  bit damaged;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      damaged <= 1'b0;
    end else if ((line_rvalid && line_uncorr) || (up_rvalid && up_uncorr) ||
                 (list_rvalid && list_uncorr) || (parent_rvalid && parent_uncorr) ||
                 (fields_rvalid && fields_uncorr)) begin
      damaged <= 1'b1;
    end
  end

  a_repair_needs_damage :
  assert property (fix_busy |-> damaged);

  // NO REGION TWICE
  always @(posedge clk) begin
    if (rst_n && !clear && reg_valid && reg_ready) begin
      a_handed_once :
      assert (!handed[reg_root])
      else $error("%m: region of root slot %0d handed over twice", reg_root);
      handed[reg_root] = 1'b1;
    end
  end

endmodule

bind asg_spk_label asg_spk_label_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .HELD     (HELD),
    .CW       (CW),
    .SW       (SW),
    .EW       (EW),
    .POOL     (POOL),
    .ROW_CNT_W(ROW_CNT_W)
) u_sva (
    .*,
    .exec_link_v(exec_link_v),
    .link_pend_v_reg(u_out.link_pend_v_reg),
    .selects(line_en || front_up || up_write || front_list || list_write || parent_wen || hop1_ren ||
             hop2_ren || fix_parent_ren || fields_wen || ent_ren || rec_ren || fix_fields_ren ||
             u_pool.free_wen || u_pool.free_ren || u_pool.pend_wen || u_pool.pend_ren)
);
