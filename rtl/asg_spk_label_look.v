// Labeller lookup pipeline: label, parent hops and region record of each pixel.
`include "asg_spk_label.vh"

module asg_spk_label_look #(
    parameter CW    = 10,  // column bits
    parameter SW    = 15,  // slot bits
    parameter EW    = 12,  // entry bits
    parameter REC_W = `ASG_SPK_REC_W(CW, SW),
    parameter UP_W  = `ASG_SPK_UP_W(EW),
    parameter ENT_W = `ASG_SPK_ENT_W(EW),
    parameter T_W   = `ASG_SPK_TOKEN_W(CW, SW, EW),
    parameter EV_W  = `ASG_SPK_EVENT_W(CW, SW, EW)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire slot_a,  // first cycle of a running slot
    input wire slot_b,  // second cycle of a running slot, the pipeline shifts after it
    input wire [7:0] diff,

    // front token and its reads, returning in the first cycle of stage 1
    input wire [  T_W-1:0] front_token,
    input wire             line_rvalid,
    input wire [     15:0] line_rdata,
    input wire             line_corr,
    input wire             line_uncorr,
    input wire             up_rvalid,
    input wire [ UP_W-1:0] up_rdata,
    input wire             up_corr,
    input wire             up_uncorr,
    input wire             list_rvalid,
    input wire [ENT_W-1:0] list_rdata,
    input wire             list_corr,
    input wire             list_uncorr,

    // parent RAM reads: hop 1 from stage 1, hop 2 from stage 3
    output wire          hop1_ren,
    output wire [EW-1:0] hop1_raddr,
    output wire          hop2_ren,
    output wire [EW-1:0] hop2_raddr,
    input  wire          hop1_rvalid,
    input  wire          hop2_rvalid,
    input  wire [EW-1:0] parent_rdata,
    input  wire          parent_corr,
    input  wire          parent_uncorr,

    // fields RAM reads: root-list entry from stage 2, root record from stage 4
    output wire             ent_ren,
    output wire [   EW-1:0] ent_raddr,
    output wire             rec_ren,
    output wire [   EW-1:0] rec_raddr,
    input  wire             ent_rvalid,
    input  wire             rec_rvalid,
    input  wire [REC_W-1:0] fields_rdata,
    input  wire             fields_corr,
    input  wire             fields_uncorr,

    // writes of the last four slots, newest first, and a new one this cycle
    input wire              event_new,
    input wire [4*EV_W-1:0] history,

    // repair of the token in stage 6
    input wire           fix_load,
    input wire [T_W-1:0] fix_token,

    output wire [T_W-1:0] stage6,
    output wire [T_W-1:0] stage6_next,
    output wire [T_W-1:0] stage5
);

  `include "asg_spk_label_fields.vh"

  // TOKEN HELPERS
  // {event index, record valid, record, hit, data} of the newest parent write
  // to addr in the first depth events. The replay write carries the record of
  // its target.
  function [REC_W+EW+3:0] parent_hit;
    input [EW-1:0] addr;
    input [4*EV_W-1:0] hist;
    input integer depth;
    integer e;
    integer w;
    reg [EV_W-1:0] ev;
    reg [PW_W-1:0] pw;
    reg found;
    begin
      parent_hit = {(REC_W + EW + 4) {1'b0}};
      found = 1'b0;
      for (e = 0; e < 4; e = e + 1) begin
        ev = hist[e*EV_W+:EV_W];
        for (w = 1; w >= 0; w = w - 1) begin
          pw = ev[w*PW_W+:PW_W];
          if (!found && e < depth && pw[0] && pw[EW:1] == addr) begin
            found = 1'b1;
            parent_hit = {
              e[1:0], (w == 1) && ev[EV_PREC_V], ev[EV_PREC+:REC_W], 1'b1, pw[2*EW:EW+1]
            };
          end
        end
      end
    end
  endfunction

  function [REC_W:0] fields_hit;  // {hit, record} of the newest fields write
    input [EW-1:0] addr;
    input [4*EV_W-1:0] hist;
    input integer depth;
    integer e;
    integer w;
    reg [EV_W-1:0] ev;
    reg [FW_W-1:0] fw;
    reg found;
    begin
      fields_hit = {(REC_W + 1) {1'b0}};
      found = 1'b0;
      for (e = 0; e < 4; e = e + 1) begin
        ev = hist[e*EV_W+:EV_W];
        for (w = 2; w >= 0; w = w - 1) begin
          fw = ev[EV_FW1+w*FW_W+:FW_W];
          if (!found && e < depth && fw[0] && fw[EW:1] == addr) begin
            found = 1'b1;
            fields_hit = {1'b1, fw[EW+REC_W:EW+1]};
          end
        end
      end
    end
  endfunction

  // Record of a root taken from a parent write of event index e: the newest
  // fields write of that event or a later one, else the replay's record.
  function [REC_W+1:0] root_record;  // {source, record}
    input [REC_W+EW+3:0] hit;
    input [4*EV_W-1:0] hist;
    reg [REC_W:0] f;
    begin
      f = fields_hit(hit[EW-1:0], hist, {30'd0, hit[REC_W+EW+3:REC_W+EW+2]} + 1);
      if (f[REC_W]) root_record = {SRC_PIPE, f[REC_W-1:0]};
      else if (hit[REC_W+EW+1]) root_record = {SRC_PIPE, hit[EW+1+:REC_W]};
      else root_record = {SRC_NONE, {REC_W{1'b0}}};
    end
  endfunction

  // Applies the writes of one event to a token in stage k, in the order they
  // were made. A word is followed only once the token's own read of it has
  // been issued; earlier writes were compared at the issue.
  function [T_W-1:0] snoop;
    input [T_W-1:0] tok;
    input integer k;
    input [EV_W-1:0] ev;
    reg [T_W-1:0] t;
    integer w;
    reg [PW_W-1:0] pw;
    reg [FW_W-1:0] fw;
    reg hit_label;
    reg hit_p1;
    reg hit_root;
    reg rec_act;
    begin
      t = tok;
      if (t[T_V] && t[T_LAB] && t[T_NEED]) begin
        for (w = 0; w < 2; w = w + 1) begin
          pw = ev[w*PW_W+:PW_W];
          hit_label = (k >= 2) && (pw[EW:1] == t[T_LABEL+:EW]);
          hit_p1 = (k >= 4) && (t[T_P1_SRC+:2] == SRC_RAM) && !t[T_ECC+2*E_HOP1+1] &&
              (t[T_P1+:EW] != t[T_LABEL+:EW]) && (pw[EW:1] == t[T_P1+:EW]);
          hit_root = ((t[T_ROOT_SRC+:2] == SRC_PIPE) ||
                      ((t[T_ROOT_SRC+:2] == SRC_RAM) && (k >= 4))) &&
              (pw[EW:1] == t[T_ROOT+:EW]);
          if (pw[0] && (hit_label || hit_p1 || hit_root)) begin
            t[T_ROOT+:EW] = pw[2*EW:EW+1];
            t[T_ROOT_SRC+:2] = SRC_PIPE;
            if (w == 1 && ev[EV_PREC_V]) begin
              t[T_REC+:REC_W] = ev[EV_PREC+:REC_W];
              t[T_REC_SRC+:2] = SRC_PIPE;
            end else begin
              t[T_REC+:REC_W] = {REC_W{1'b0}};
              t[T_REC_SRC+:2] = SRC_NONE;
            end
            t[T_ECC+2*E_REC+:2] = 2'b00;
            if (hit_label) begin
              t[T_P1+:EW] = pw[2*EW:EW+1];
              t[T_P1_SRC+:2] = SRC_PIPE;
              t[T_ECC+2*E_HOP1+:2] = 2'b00;
              t[T_ECC+2*E_HOP2+:2] = 2'b00;
            end
            if (hit_p1) begin
              t[T_ECC+2*E_HOP2+:2] = 2'b00;
            end
          end
        end
        for (w = 0; w < 3; w = w + 1) begin
          fw = ev[EV_FW1+w*FW_W+:FW_W];
          rec_act = (t[T_ROOT_SRC+:2] == SRC_PIPE) || ((t[T_ROOT_SRC+:2] == SRC_RAM) && (k >= 5));
          if (fw[0] && rec_act && (fw[EW:1] == t[T_ROOT+:EW])) begin
            t[T_REC+:REC_W] = fw[EW+REC_W:EW+1];
            t[T_REC_SRC+:2] = SRC_PIPE;
            t[T_ECC+2*E_REC+:2] = 2'b00;
          end
        end
      end
      if (t[T_V] && t[T_ENT_V] && (k >= 3)) begin
        for (w = 0; w < 3; w = w + 1) begin
          fw = ev[EV_FW1+w*FW_W+:FW_W];
          if (fw[0] && (fw[EW:1] == t[T_ENT+:EW])) begin
            t[T_ENT_REC+:REC_W] = fw[EW+REC_W:EW+1];
            t[T_ENT_SRC+:2] = SRC_PIPE;
            t[T_ECC+2*E_ENT+:2] = 2'b00;
          end
        end
      end
      snoop = t;
    end
  endfunction

  function [16:0] abs_diff;
    input [15:0] a;
    input [15:0] b;
    begin
      abs_diff = (a >= b) ? {1'b0, a - b} : {1'b0, b - a};
    end
  endfunction

  // STAGE REGISTERS
  reg  [     T_W-1:0] st1_reg;
  reg  [     T_W-1:0] st2_reg;
  reg  [     T_W-1:0] st3_reg;
  reg  [     T_W-1:0] st4_reg;
  reg  [     T_W-1:0] st5_reg;
  reg  [     T_W-1:0] st6_reg;
  reg  [     T_W-1:0] st1_upd;
  reg  [     T_W-1:0] st2_upd;
  reg  [     T_W-1:0] st3_upd;
  reg  [     T_W-1:0] st4_upd;
  reg  [     T_W-1:0] st5_upd;
  reg  [     T_W-1:0] st6_upd;
  wire [    EV_W-1:0] ev_now = history[0+:EV_W];

  // STAGE 1: label above, then hop 1
  reg                 s1_hop1;
  reg  [REC_W+EW+3:0] s1_hit;
  reg  [   REC_W+1:0] s1_rec;

  always @(*) begin
    st1_upd = st1_reg;
    if (line_rvalid) begin
      st1_upd[T_CUR+:16] = line_rdata;
      st1_upd[T_CUR_V] = st1_reg[T_LAB] && !line_uncorr && (line_rdata != 16'hFFFF);
      st1_upd[T_ECC+2*E_LINE+:2] = {line_uncorr, line_corr};
    end
    if (up_rvalid) begin
      st1_upd[T_UP_DISP+:16] = up_rdata[UP_DISP+:16];
      st1_upd[T_UP_V] = !up_uncorr && (up_rdata[UP_DISP+:16] != 16'hFFFF);
      st1_upd[T_UP_KEPT] = !up_uncorr && up_rdata[UP_KEPT];
      st1_upd[T_UP_NAMED] = !up_uncorr && (up_rdata[UP_DISP+:16] != 16'hFFFF) && !up_rdata[UP_KEPT];
      st1_upd[T_LABEL+:EW] = up_rdata[UP_LABEL+:EW];
      st1_upd[T_REP_V] = !up_uncorr && up_rdata[UP_REP_V];
      st1_upd[T_REP+:EW] = up_rdata[UP_REP+:EW];
      st1_upd[T_ECC+2*E_UP+:2] = {up_uncorr, up_corr};
    end
    if (list_rvalid) begin
      st1_upd[T_ENT_V] = !list_uncorr && list_rdata[ENT_V];
      st1_upd[T_ENT+:EW] = list_rdata[ENT_ROOT+:EW];
      st1_upd[T_ECC+2*E_LIST+:2] = {list_uncorr, list_corr};
    end
    s1_hop1 = 1'b0;
    s1_hit  = parent_hit(st1_reg[T_LABEL+:EW], history, 1);
    s1_rec  = root_record(s1_hit, history);
    if (slot_b && st1_reg[T_V] && st1_reg[T_LAB]) begin
      st1_upd[T_JU] = st1_reg[T_CUR_V] && st1_reg[T_UP_V] &&
          (abs_diff(st1_reg[T_CUR+:16], st1_reg[T_UP_DISP+:16]) <= {9'd0, diff});
      st1_upd[T_NEED] = st1_reg[T_UP_NAMED] && (st1_upd[T_JU] || st1_reg[T_REP_V]);
      if (st1_upd[T_NEED]) begin
        if (s1_hit[EW]) begin
          st1_upd[T_P1+:EW] = s1_hit[EW-1:0];
          st1_upd[T_P1_SRC+:2] = SRC_PIPE;
          st1_upd[T_ROOT+:EW] = s1_hit[EW-1:0];
          st1_upd[T_ROOT_SRC+:2] = SRC_PIPE;
          st1_upd[T_REC+:REC_W] = s1_rec[REC_W-1:0];
          st1_upd[T_REC_SRC+:2] = s1_rec[REC_W+:2];
        end else begin
          s1_hop1 = 1'b1;
        end
      end
    end
  end

  assign hop1_ren   = s1_hop1;
  assign hop1_raddr = st1_reg[T_LABEL+:EW];

  // STAGE 2: root-list record read, hop 1 returns
  reg           s2_ent;
  reg [REC_W:0] s2_hit;

  always @(*) begin
    st2_upd = st2_reg;
    s2_ent  = 1'b0;
    s2_hit  = fields_hit(st2_reg[T_ENT+:EW], history, 2);
    if (slot_a && st2_reg[T_V] && st2_reg[T_ENT_V]) begin
      if (s2_hit[REC_W]) begin
        st2_upd[T_ENT_REC+:REC_W] = s2_hit[REC_W-1:0];
        st2_upd[T_ENT_SRC+:2] = SRC_PIPE;
      end else begin
        s2_ent = 1'b1;
      end
    end
    if (hop1_rvalid && st2_reg[T_P1_SRC+:2] != SRC_PIPE) begin
      st2_upd[T_P1+:EW] = parent_rdata;
      st2_upd[T_P1_SRC+:2] = SRC_RAM;
      st2_upd[T_ECC+2*E_HOP1+:2] = {parent_uncorr, parent_corr};
      if (!parent_uncorr && parent_rdata == st2_reg[T_LABEL+:EW]) begin
        st2_upd[T_ROOT+:EW] = parent_rdata;
        st2_upd[T_ROOT_SRC+:2] = SRC_RAM;
      end
    end
    if (event_new) begin
      st2_upd = snoop(st2_upd, 2, ev_now);
    end
  end

  assign ent_ren   = s2_ent;
  assign ent_raddr = st2_reg[T_ENT+:EW];

  // STAGE 3: root-list record returns, hop 2
  reg                s3_hop2;
  reg [REC_W+EW+3:0] s3_hit;
  reg [   REC_W+1:0] s3_rec;
  reg [     T_W-1:0] st3_mid;

  always @(*) begin
    st3_mid = st3_reg;
    if (ent_rvalid && st3_reg[T_ENT_SRC+:2] != SRC_PIPE) begin
      st3_mid[T_ENT_REC+:REC_W] = fields_rdata;
      st3_mid[T_ENT_SRC+:2] = SRC_RAM;
      st3_mid[T_ECC+2*E_ENT+:2] = {fields_uncorr, fields_corr};
    end
    if (event_new) begin
      st3_mid = snoop(st3_mid, 3, ev_now);
    end
    st3_upd = st3_mid;
    s3_hop2 = 1'b0;
    s3_hit  = parent_hit(st3_mid[T_P1+:EW], history, 3);
    s3_rec  = root_record(s3_hit, history);
    if (slot_a && st3_mid[T_V] && st3_mid[T_LAB] && st3_mid[T_NEED] &&
        st3_mid[T_P1_SRC+:2] == SRC_RAM && st3_mid[T_ROOT_SRC+:2] == SRC_NONE &&
        !st3_mid[T_ECC+2*E_HOP1+1]) begin
      if (s3_hit[EW]) begin
        st3_upd[T_ROOT+:EW] = s3_hit[EW-1:0];
        st3_upd[T_ROOT_SRC+:2] = SRC_PIPE;
        st3_upd[T_REC+:REC_W] = s3_rec[REC_W-1:0];
        st3_upd[T_REC_SRC+:2] = s3_rec[REC_W+:2];
      end else begin
        s3_hop2 = 1'b1;
      end
    end
  end

  assign hop2_ren   = s3_hop2;
  assign hop2_raddr = st3_mid[T_P1+:EW];

  // STAGE 4: hop 2 returns, root record read
  reg           s4_rec;
  reg [REC_W:0] s4_hit;
  reg [T_W-1:0] st4_mid;

  always @(*) begin
    st4_mid = st4_reg;
    if (hop2_rvalid && st4_reg[T_ROOT_SRC+:2] == SRC_NONE) begin
      st4_mid[T_ROOT+:EW] = parent_rdata;
      st4_mid[T_ROOT_SRC+:2] = parent_uncorr ? SRC_NONE : SRC_RAM;
      st4_mid[T_ECC+2*E_HOP2+:2] = {parent_uncorr, parent_corr};
    end
    if (event_new) begin
      st4_mid = snoop(st4_mid, 4, ev_now);
    end
    st4_upd = st4_mid;
    s4_rec  = 1'b0;
    // In the second cycle of a running slot no read returns and no write is
    // new, so the record read is formed from the register alone.
    s4_hit  = fields_hit(st4_reg[T_ROOT+:EW], history, 4);
    if (slot_b && st4_reg[T_V] && st4_reg[T_LAB] && st4_reg[T_NEED] &&
        st4_reg[T_ROOT_SRC+:2] == SRC_RAM) begin
      if (s4_hit[REC_W]) begin
        st4_upd[T_REC+:REC_W] = s4_hit[REC_W-1:0];
        st4_upd[T_REC_SRC+:2] = SRC_PIPE;
      end else begin
        s4_rec = 1'b1;
      end
    end
  end

  assign rec_ren   = s4_rec;
  assign rec_raddr = st4_reg[T_ROOT+:EW];

  // STAGE 5: root record returns
  always @(*) begin
    st5_upd = st5_reg;
    if (event_new) begin
      st5_upd = snoop(st5_upd, 5, ev_now);
    end
    if (rec_rvalid && st5_upd[T_REC_SRC+:2] == SRC_NONE && st5_upd[T_ROOT_SRC+:2] == SRC_RAM) begin
      st5_upd[T_REC+:REC_W] = fields_rdata;
      st5_upd[T_REC_SRC+:2] = SRC_RAM;
      st5_upd[T_ECC+2*E_REC+:2] = {fields_uncorr, fields_corr};
    end
  end

  // STAGE 6: the last writes before the decision
  always @(*) begin
    st6_upd = st6_reg;
    if (event_new) begin
      st6_upd = snoop(st6_upd, 6, ev_now);
    end
  end

  // SHIFT
  // Only the valid bits are reset, since nothing of a token that is not valid
  // is used. A job command clears them too.
  always @(posedge clk) begin
    if (slot_b) begin
      st1_reg <= front_token;
      st2_reg <= st1_upd;
      st3_reg <= st2_upd;
      st4_reg <= st3_upd;
      st5_reg <= st4_upd;
      st6_reg <= st5_upd;
    end else begin
      st1_reg <= st1_upd;
      st2_reg <= st2_upd;
      st3_reg <= st3_upd;
      st4_reg <= st4_upd;
      st5_reg <= st5_upd;
      // a repair loads its token while the pipeline is frozen
      st6_reg <= fix_load ? fix_token : st6_upd;
    end
    if (!rst_n || clear) begin
      st1_reg[T_V] <= 1'b0;
      st2_reg[T_V] <= 1'b0;
      st3_reg[T_V] <= 1'b0;
      st4_reg[T_V] <= 1'b0;
      st5_reg[T_V] <= 1'b0;
      st6_reg[T_V] <= 1'b0;
    end
  end

  assign stage6      = st6_reg;
  assign stage6_next = st6_upd;
  assign stage5      = st5_reg;

endmodule
