// Labeller repair of a token before its decision: damaged record words and lost replays.
`include "asg_spk_label.vh"

module asg_spk_label_fix #(
    parameter CW    = 10,
    parameter SW    = 15,
    parameter EW    = 12,
    parameter REC_W = `ASG_SPK_REC_W(CW, SW),
    parameter T_W   = `ASG_SPK_TOKEN_W(CW, SW, EW)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // token about to be decided and the run it meets
    input wire           check,     // first cycle of a slot that would decide
    input wire           decided,   // the token was decided
    input wire [T_W-1:0] stage6,
    input wire           run_open,
    input wire [ EW-1:0] run_root,

    output wire busy,

    // reads of the repair, while the pipeline is frozen
    output reg              parent_ren,
    output reg  [   EW-1:0] parent_raddr,
    input  wire             parent_rvalid,
    input  wire [   EW-1:0] parent_rdata,
    input  wire             parent_corr,
    input  wire             parent_uncorr,
    output reg              fields_ren,
    output reg  [   EW-1:0] fields_raddr,
    input  wire             fields_rvalid,
    input  wire [REC_W-1:0] fields_rdata,
    input  wire             fields_corr,
    input  wire             fields_uncorr,

    // repaired token and what the decision must add
    output reg           token_load,
    output reg [T_W-1:0] token,
    output reg           tomb_up,     // region above is kept
    output reg           run_kept,    // the open run is kept
    output reg           tomb_v,      // third fields write: a kept region
    output reg [ EW-1:0] tomb_entry,
    output reg [    1:0] flag_v,      // {entry's pixel, pixel above}
    output reg [    1:0] corr_cnt,
    output reg [    1:0] uncorr_cnt
);

  `include "asg_spk_label_fields.vh"

  localparam MAX_HOPS = 3;

  // STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_SETTLE = 4'd1;  // writes of the slot before reach the token
  localparam [3:0] S_ENT_HOP = 4'd2;  // parent hops from a root-list entry
  localparam [3:0] S_LOOK = 4'd3;  // choose the lookup repair
  localparam [3:0] S_MARK = 4'd4;  // fields word of a damaged parent word's owner
  localparam [3:0] S_HOP = 4'd5;  // parent hops of the lookup
  localparam [3:0] S_REC = 4'd6;  // fields word of the root found
  localparam [3:0] S_WAIT = 4'd7;  // read in flight
  localparam [3:0] S_DONE = 4'd8;
  localparam [3:0] S_ENT_MARK = 4'd9;  // fields word of a damaged parent word on the entry's hops

  wire [T_W-1:0] t = stage6;
  wire lab_need = t[T_V] && t[T_LAB] && t[T_NEED];
  wire [1:0] rec_kind = t[T_REC+REC_KIND+:2];
  wire run_same = run_open && (t[T_ROOT+:EW] == run_root);
  wire hop1_bad = lab_need && t[T_ECC+2*E_HOP1+1];
  wire hop2_bad = lab_need && t[T_ECC+2*E_HOP2+1];
  wire rec_bad = lab_need && t[T_ECC+2*E_REC+1] && t[T_REC_SRC+:2] == SRC_RAM && !run_same;
  wire           lost = lab_need && !hop1_bad && !hop2_bad && t[T_ROOT_SRC+:2] != SRC_NONE &&
      t[T_REC_SRC+:2] != SRC_NONE && rec_kind == KIND_LOST && !run_same;
  wire ent_bad = t[T_V] && t[T_ENT_V] && t[T_ECC+2*E_ENT+1];
  wire need = hop1_bad || hop2_bad || rec_bad || lost || ent_bad;

  reg [3:0] state_reg;
  reg [3:0] after_reg;  // state that takes the read in flight
  reg done_reg;  // token repaired, waiting for its decision
  reg [EW-1:0] entry_reg;
  reg [1:0] hops_reg;
  reg wait_fields_reg;
  reg read_uncorr_reg;  // outcome of the last read, held past its rvalid

  // The slot after a repair starts once the repaired token is in its register.
  assign busy = (state_reg != S_IDLE) || token_load || (check && need && !done_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg       <= S_IDLE;
      after_reg       <= S_IDLE;
      done_reg        <= 1'b0;
      entry_reg       <= {EW{1'b0}};
      hops_reg        <= 2'd0;
      wait_fields_reg <= 1'b0;
      read_uncorr_reg <= 1'b0;
      parent_ren      <= 1'b0;
      fields_ren      <= 1'b0;
      token_load      <= 1'b0;
      tomb_up         <= 1'b0;
      run_kept        <= 1'b0;
      tomb_v          <= 1'b0;
      flag_v          <= 2'b00;
      corr_cnt        <= 2'd0;
      uncorr_cnt      <= 2'd0;
    end else begin
      parent_ren <= 1'b0;
      fields_ren <= 1'b0;
      token_load <= 1'b0;
      corr_cnt   <= 2'd0;
      uncorr_cnt <= 2'd0;
      if (decided) begin
        done_reg <= 1'b0;
        tomb_up  <= 1'b0;
        run_kept <= 1'b0;
        tomb_v   <= 1'b0;
        flag_v   <= 2'b00;
      end
      case (state_reg)
        S_IDLE: begin
          if (check && need && !done_reg) begin
            state_reg <= S_SETTLE;
          end
        end

        S_SETTLE: begin
          token <= t;
          if (!need) begin
            state_reg <= S_IDLE;
          end else if (ent_bad) begin
            flag_v[1]       <= 1'b1;
            entry_reg       <= t[T_ENT+:EW];
            hops_reg        <= 2'd0;
            parent_ren      <= 1'b1;
            parent_raddr    <= t[T_ENT+:EW];
            wait_fields_reg <= 1'b0;
            after_reg       <= S_ENT_HOP;
            state_reg       <= S_WAIT;
          end else begin
            state_reg <= S_LOOK;
          end
        end

        // The damaged entry's region is kept: its root is found by parent
        // hops and becomes a kept record, or the open run is kept.
        S_ENT_HOP: begin
          if (!read_uncorr_reg && parent_rdata != entry_reg && hops_reg != MAX_HOPS[1:0]) begin
            entry_reg    <= parent_rdata;
            hops_reg     <= hops_reg + 1'b1;
            parent_ren   <= 1'b1;
            parent_raddr <= parent_rdata;
            after_reg    <= S_ENT_HOP;
            state_reg    <= S_WAIT;
          end else if (read_uncorr_reg && hops_reg != MAX_HOPS[1:0]) begin
            fields_ren      <= 1'b1;
            fields_raddr    <= entry_reg;
            wait_fields_reg <= 1'b1;
            after_reg       <= S_ENT_MARK;
            state_reg       <= S_WAIT;
          end else begin
            if (run_open && entry_reg == run_root) begin
              run_kept <= 1'b1;
            end else begin
              tomb_v     <= 1'b1;
              tomb_entry <= entry_reg;
            end
            state_reg <= S_LOOK;
          end
        end

        // A merged-away entry whose parent word is damaged names its winner
        // in its fields word, so the hops go on from there.
        S_ENT_MARK: begin
          if (!read_uncorr_reg && fields_rdata[REC_KIND+:2] == KIND_LOST) begin
            entry_reg       <= fields_rdata[REC_TAIL_A+:EW];
            hops_reg        <= hops_reg + 1'b1;
            parent_ren      <= 1'b1;
            parent_raddr    <= fields_rdata[REC_TAIL_A+:EW];
            wait_fields_reg <= 1'b0;
            after_reg       <= S_ENT_HOP;
            state_reg       <= S_WAIT;
          end else begin
            if (run_open && entry_reg == run_root) begin
              run_kept <= 1'b1;
            end else begin
              tomb_v     <= 1'b1;
              tomb_entry <= entry_reg;
            end
            state_reg <= S_LOOK;
          end
        end

        S_LOOK: begin
          if (hop1_bad || hop2_bad) begin
            // owner of the damaged parent word: the label or its parent
            flag_v[0]       <= 1'b1;
            entry_reg       <= hop1_bad ? t[T_LABEL+:EW] : t[T_P1+:EW];
            hops_reg        <= 2'd0;
            fields_ren      <= 1'b1;
            fields_raddr    <= hop1_bad ? t[T_LABEL+:EW] : t[T_P1+:EW];
            wait_fields_reg <= 1'b1;
            after_reg       <= S_MARK;
            state_reg       <= S_WAIT;
          end else if (rec_bad) begin
            // The root reached may have lost a merge that a lost replay hid,
            // so the kept mark goes to the root that its parent words reach.
            // The damaged record read counts here, as that root may turn out
            // to be the open run's.
            flag_v[0]               <= 1'b1;
            tomb_up                 <= 1'b1;
            corr_cnt                <= {1'b0, t[T_ECC+2*E_REC]};
            uncorr_cnt              <= {1'b0, t[T_ECC+2*E_REC+1]};
            token[T_ECC+2*E_REC+:2] <= 2'b00;
            entry_reg               <= t[T_ROOT+:EW];
            hops_reg                <= 2'd1;
            parent_ren              <= 1'b1;
            parent_raddr            <= t[T_ROOT+:EW];
            wait_fields_reg         <= 1'b0;
            after_reg               <= S_HOP;
            state_reg               <= S_WAIT;
          end else if (lost) begin
            // the merged-away record read counts here, as its root may turn
            // out to be the open run's
            corr_cnt                <= {1'b0, t[T_ECC+2*E_REC]};
            uncorr_cnt              <= {1'b0, t[T_ECC+2*E_REC+1]};
            token[T_ECC+2*E_REC+:2] <= 2'b00;
            entry_reg               <= t[T_ROOT+:EW];
            hops_reg                <= 2'd0;
            parent_ren              <= 1'b1;
            parent_raddr            <= t[T_ROOT+:EW];
            wait_fields_reg         <= 1'b0;
            after_reg               <= S_HOP;
            state_reg               <= S_WAIT;
          end else begin
            state_reg <= S_DONE;
          end
        end

        // A merged-away owner names its winner; the root is found from there.
        S_MARK: begin
          tomb_up <= 1'b1;
          if (!read_uncorr_reg && fields_rdata[REC_KIND+:2] == KIND_LOST &&
              hops_reg != MAX_HOPS[1:0]) begin
            entry_reg       <= fields_rdata[REC_TAIL_A+:EW];
            hops_reg        <= hops_reg + 1'b1;
            parent_ren      <= 1'b1;
            parent_raddr    <= fields_rdata[REC_TAIL_A+:EW];
            wait_fields_reg <= 1'b0;
            after_reg       <= S_HOP;
            state_reg       <= S_WAIT;
          end else begin
            state_reg <= S_DONE;
          end
        end

        S_HOP: begin
          if (!read_uncorr_reg && parent_rdata != entry_reg && hops_reg != MAX_HOPS[1:0]) begin
            entry_reg    <= parent_rdata;
            hops_reg     <= hops_reg + 1'b1;
            parent_ren   <= 1'b1;
            parent_raddr <= parent_rdata;
            after_reg    <= S_HOP;
            state_reg    <= S_WAIT;
          end else if (read_uncorr_reg) begin
            // A damaged parent word on the hops reads its entry's fields
            // word. On the hops of a lost replay it starts the repair of a
            // damaged word met at a lookup, with hops of its own.
            flag_v[0]       <= 1'b1;
            hops_reg        <= tomb_up ? hops_reg : 2'd0;
            fields_ren      <= 1'b1;
            fields_raddr    <= entry_reg;
            wait_fields_reg <= 1'b1;
            after_reg       <= S_MARK;
            state_reg       <= S_WAIT;
          end else if (tomb_up) begin
            state_reg <= S_DONE;
          end else begin
            fields_ren      <= 1'b1;
            fields_raddr    <= entry_reg;
            wait_fields_reg <= 1'b1;
            after_reg       <= S_REC;
            state_reg       <= S_WAIT;
          end
        end

        S_REC: begin
          token[T_REC+:REC_W] <= fields_rdata;
          token[T_REC_SRC+:2] <= SRC_RAM;
          if (read_uncorr_reg) begin
            flag_v[0] <= 1'b1;
            tomb_up   <= 1'b1;
          end
          state_reg <= S_DONE;
        end

        // The RAM holds the word after rvalid but not its outcome, so the
        // outcome is kept for the state that takes the word.
        S_WAIT: begin
          if (wait_fields_reg ? fields_rvalid : parent_rvalid) begin
            corr_cnt        <= {1'b0, wait_fields_reg ? fields_corr : parent_corr};
            uncorr_cnt      <= {1'b0, wait_fields_reg ? fields_uncorr : parent_uncorr};
            read_uncorr_reg <= wait_fields_reg ? fields_uncorr : parent_uncorr;
            state_reg       <= after_reg;
          end
        end

        default: begin  // S_DONE
          if (tomb_up) begin
            token[T_REC+:REC_W] <= {{(REC_W - 2) {1'b0}}, KIND_TOMB};
            token[T_REC_SRC+:2] <= SRC_PIPE;
          end
          token[T_ROOT+:EW]    <= entry_reg;
          token[T_ROOT_SRC+:2] <= SRC_PIPE;
          token_load           <= (hop1_bad || hop2_bad || rec_bad || lost);
          done_reg             <= 1'b1;
          state_reg            <= S_IDLE;
        end
      endcase
    end
  end

endmodule
