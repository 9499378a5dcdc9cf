// Speckle labeller entry pool: entry counter, free list and pending list.
module asg_spk_label_pool #(
    parameter MAX_WIDTH = 1024,
    parameter CW        = $clog2(MAX_WIDTH),
    parameter POOL      = 2 * MAX_WIDTH + 64,
    parameter EW        = $clog2(POOL),
    parameter POOL_LOW  = 8
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          clear,
    input  wire [  CW:0] width,
    // decision
    input  wire          decide,
    input  wire          pixel,
    input  wire          want,
    input  wire          hand_v,
    input  wire [EW-1:0] hand_entry,
    input  wire          push1_v,
    input  wire [EW-1:0] push1_entry,
    input  wire          push2_v,
    input  wire [EW-1:0] push2_entry,
    // entry for a new region, and freeze request
    output wire          grant,
    output wire [EW-1:0] grant_entry,
    output wire          hold,
    // outcome of the decision, in the cycle after it
    output wire          flag_take,
    output wire          flag_pend,
    output wire [   1:0] corr_cnt,
    output wire [   1:0] uncorr_cnt,
    // checker view
    output wire [  EW:0] live_count,
    output wire [  EW:0] free_count,
    output wire [  EW:0] pend_count
);

  localparam NW = EW + 1;  // entry counts, 0 to POOL
  localparam STAMP_W = CW + 3;
  localparam PEND_W = EW + STAMP_W;
  localparam FQ_W = EW + 2;  // {uncorr, corr, entry}
  localparam PQ_W = PEND_W + 2;  // {uncorr, corr, entry, stamp}
  localparam DEPTH = 4;  // read-ahead words per list, reads in flight included
  localparam [NW-1:0] POOL_N = POOL[NW-1:0];
  localparam [NW-1:0] LOW = POOL_LOW[NW-1:0];
  localparam [EW-1:0] LAST_ADDR = POOL_N[EW-1:0] - 1'b1;

  // POOL STATE
  reg  [     NW-1:0] count_reg;  // entries handed out by the counter
  reg  [     NW-1:0] free_reg;  // FREE
  reg  [     NW-1:0] live_reg;
  reg  [     NW-1:0] pend_len_reg;
  reg  [STAMP_W-1:0] pixels_reg;
  reg  [        1:0] pushed1_reg;  // pushes of the last pixel decision
  reg  [        1:0] pushed2_reg;  // pushes of the one before

  // READ-AHEAD QUEUES
  // Word 0 is the list head. Reads return in order and fill the first free
  // position, so the decision logic sees words 0 and 1 straight from flops.
  reg  [   FQ_W-1:0] fq_word_reg                                       [0:DEPTH-1];
  reg  [        2:0] fq_num_reg;
  reg  [        1:0] fq_fly_reg;
  reg  [   PQ_W-1:0] pq_word_reg                                       [0:DEPTH-1];
  reg  [        2:0] pq_num_reg;
  reg  [        1:0] pq_fly_reg;

  wire               count_below;
  wire               enough;
  wire               fq0_usable;
  wire               fq1_usable;
  wire               fq0_bad;
  wire               fq1_bad;
  wire               fq0_clean;
  wire               fq1_clean;
  wire               pq0_usable;
  wire               pq0_bad;
  wire               pq0_corr;
  wire [     EW-1:0] pq0_entry;
  wire [STAMP_W-1:0] pq0_stamp;

  assign count_below = (count_reg < POOL_N);
  assign enough = (free_reg >= LOW);
  assign fq0_usable = (fq_num_reg != 3'd0);
  assign fq1_usable = (fq_num_reg > 3'd1);
  assign fq0_bad = fq_word_reg[0][FQ_W-1];
  assign fq1_bad = fq_word_reg[1][FQ_W-1];
  assign fq0_clean = fq0_usable && !fq0_bad;
  assign fq1_clean = fq1_usable && !fq1_bad;
  assign pq0_usable = (pq_num_reg != 3'd0);
  assign pq0_bad = pq_word_reg[0][PQ_W-1];
  assign pq0_corr = pq_word_reg[0][PQ_W-2];
  assign pq0_entry = pq_word_reg[0][PEND_W-1:STAMP_W];
  assign pq0_stamp = pq_word_reg[0][STAMP_W-1:0];

  // GRANT
  assign grant = enough && (count_below || fq0_clean || fq1_clean);
  assign grant_entry = count_below ? count_reg[EW-1:0] :
                       fq0_clean ? fq_word_reg[0][EW-1:0] : fq_word_reg[1][EW-1:0];

  // TAKE
  // A take from the list uses word 0 when it is clean, else drops it and uses
  // word 1, or drops both when word 1 is damaged too.
  wire       take;
  wire       take_count;
  wire       take_list;
  wire [1:0] fq_used;
  wire       drop_first;
  wire       drop_second;
  wire       take_corr;

  assign take        = decide && want && enough;
  assign take_count  = take && count_below;
  assign take_list   = take && !count_below;
  assign fq_used     = !take_list ? 2'd0 : (fq0_clean ? 2'd1 : 2'd2);
  assign drop_first  = take_list && fq0_bad;
  assign drop_second = take_list && fq0_bad && fq1_bad;
  assign take_corr   = take_list && (fq0_bad ? fq_word_reg[1][EW] : fq_word_reg[0][EW]);

  // DUE TEST
  // A head pushed in the last two pixel decisions may not be read back yet.
  // It is never due (2 x width is at least 32), and a damaged one waits until
  // the third pixel decision after its push, so no decision waits for a read.
  wire [        2:0] recent;
  wire               pend_ready;
  wire [STAMP_W-1:0] head_age;
  wire               due;
  wire               leave;
  wire               leave_free;
  wire               leave_drop;

  assign recent     = {1'b0, pushed1_reg} + {1'b0, pushed2_reg};
  assign pend_ready = (pend_len_reg > {{(NW - 3) {1'b0}}, recent});
  assign head_age   = pixels_reg - pq0_stamp;
  assign due        = (head_age >= {1'b0, width, 1'b0});
  assign leave      = decide && pixel && pend_ready && (pq0_bad || due);
  assign leave_free = leave && !pq0_bad;
  assign leave_drop = leave && pq0_bad;

  // HOLD
  // High only after damaged words: takes that each drop a word can empty the
  // free-list queue faster than it refills, and so can a run of damaged
  // pending words. Without damaged words the queues hold every word that a
  // decision may use. In the cycle after a decision no decision can follow,
  // so a word that arrives then is not waited for.
  wire free_short;
  wire pend_short;
  reg  first_reg;  // a decision in the last cycle

  assign free_short = !count_below && enough && !(fq0_usable && (!fq0_bad || fq1_usable));
  assign pend_short = pend_ready && !pq0_usable;
  assign hold = (free_short || pend_short) && !first_reg;

  // COUNT UPDATES
  wire [NW-1:0] one_hand = {{(NW - 1) {1'b0}}, hand_v};
  wire [NW-1:0] one_free = {{(NW - 1) {1'b0}}, leave_free};
  wire [NW-1:0] one_leave = {{(NW - 1) {1'b0}}, leave};
  wire [NW-1:0] one_count = {{(NW - 1) {1'b0}}, take_count};
  wire [NW-1:0] one_grant = {{(NW - 1) {1'b0}}, want && grant};
  wire [NW-1:0] list_used = {{(NW - 2) {1'b0}}, fq_used};
  wire [NW-1:0] pushes = {{(NW - 2) {1'b0}}, {1'b0, push1_v} + {1'b0, push2_v}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg    <= {NW{1'b0}};
      free_reg     <= POOL_N;
      live_reg     <= {NW{1'b0}};
      pend_len_reg <= {NW{1'b0}};
      pixels_reg   <= {STAMP_W{1'b0}};
      pushed1_reg  <= 2'd0;
      pushed2_reg  <= 2'd0;
    end else if (decide) begin
      count_reg    <= count_reg + one_count;
      free_reg     <= free_reg + one_hand + one_free - one_count - list_used;
      live_reg     <= live_reg + one_grant - one_hand - one_leave;
      pend_len_reg <= pend_len_reg + pushes - one_leave;
      if (pixel) begin
        pixels_reg  <= pixels_reg + 1'b1;
        pushed1_reg <= pushes[1:0];
        pushed2_reg <= pushed1_reg;
      end
    end
  end

  // OUTCOME
  reg       flag_take_reg;
  reg       flag_pend_reg;
  reg [1:0] corr_cnt_reg;
  reg [1:0] uncorr_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      flag_take_reg  <= 1'b0;
      flag_pend_reg  <= 1'b0;
      corr_cnt_reg   <= 2'd0;
      uncorr_cnt_reg <= 2'd0;
    end else begin
      flag_take_reg  <= drop_first;
      flag_pend_reg  <= leave_drop;
      corr_cnt_reg   <= {1'b0, take_corr} + {1'b0, leave_free && pq0_corr};
      uncorr_cnt_reg <= {1'b0, drop_first} + {1'b0, drop_second} + {1'b0, leave_drop};
    end
  end

  assign flag_take  = flag_take_reg;
  assign flag_pend  = flag_pend_reg;
  assign corr_cnt   = corr_cnt_reg;
  assign uncorr_cnt = uncorr_cnt_reg;

  // WRITE STAGE
  // The words of a decision are held until the next decision, which comes two
  // cycles later at the earliest. The first free-list and pending writes go
  // in the next cycle, the second ones in the cycle after.
  reg               second_reg;
  reg               hand_v_reg;
  reg               back_v_reg;
  reg               push1_v_reg;
  reg               push2_v_reg;
  reg [     EW-1:0] hand_entry_reg;
  reg [     EW-1:0] back_entry_reg;
  reg [     EW-1:0] push1_entry_reg;
  reg [     EW-1:0] push2_entry_reg;
  reg [STAMP_W-1:0] stamp_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      first_reg   <= 1'b0;
      second_reg  <= 1'b0;
      hand_v_reg  <= 1'b0;
      back_v_reg  <= 1'b0;
      push1_v_reg <= 1'b0;
      push2_v_reg <= 1'b0;
    end else begin
      first_reg  <= decide;
      second_reg <= first_reg;
      if (decide) begin
        hand_v_reg  <= hand_v;
        back_v_reg  <= leave_free;
        push1_v_reg <= push1_v;
        push2_v_reg <= push2_v;
      end
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      hand_entry_reg  <= hand_entry;
      back_entry_reg  <= pq0_entry;
      push1_entry_reg <= push1_entry;
      push2_entry_reg <= push2_entry;
      stamp_reg       <= pixels_reg;
    end
  end

  // A clear drops the writes still staged.
  wire free_wen = !clear && ((first_reg && hand_v_reg) || (second_reg && back_v_reg));
  wire [EW-1:0] free_wdata = first_reg ? hand_entry_reg : back_entry_reg;
  wire pend_wen = !clear && ((first_reg && push1_v_reg) || (second_reg && push2_v_reg));
  wire [PEND_W-1:0] pend_wdata = {first_reg ? push1_entry_reg : push2_entry_reg, stamp_reg};

  // LIST POINTERS
  // Only words written in this job are read, one cycle after their write at
  // the earliest, and the read-ahead stops when the queue and the reads in
  // flight hold DEPTH words.
  reg [EW-1:0] free_waddr_reg;
  reg [EW-1:0] free_raddr_reg;
  reg [NW-1:0] free_unread_reg;
  reg [EW-1:0] pend_waddr_reg;
  reg [EW-1:0] pend_raddr_reg;
  reg [NW-1:0] pend_unread_reg;
  wire [2:0] fq_held;
  wire [2:0] pq_held;
  wire free_ren;
  wire pend_ren;

  assign fq_held  = fq_num_reg + {2'b00, fq_fly_reg[0]} + {2'b00, fq_fly_reg[1]};
  assign pq_held  = pq_num_reg + {2'b00, pq_fly_reg[0]} + {2'b00, pq_fly_reg[1]};
  assign free_ren = !clear && (free_unread_reg != {NW{1'b0}}) && (fq_held < DEPTH);
  assign pend_ren = !clear && (pend_unread_reg != {NW{1'b0}}) && (pq_held < DEPTH);

  wire [NW-1:0] free_unread_step = {{(NW - 1) {1'b0}}, free_wen} - {{(NW - 1) {1'b0}}, free_ren};
  wire [NW-1:0] pend_unread_step = {{(NW - 1) {1'b0}}, pend_wen} - {{(NW - 1) {1'b0}}, pend_ren};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      free_waddr_reg  <= {EW{1'b0}};
      free_raddr_reg  <= {EW{1'b0}};
      free_unread_reg <= {NW{1'b0}};
      pend_waddr_reg  <= {EW{1'b0}};
      pend_raddr_reg  <= {EW{1'b0}};
      pend_unread_reg <= {NW{1'b0}};
    end else begin
      if (free_wen) begin
        free_waddr_reg <= (free_waddr_reg == LAST_ADDR) ? {EW{1'b0}} : free_waddr_reg + 1'b1;
      end
      if (free_ren) begin
        free_raddr_reg <= (free_raddr_reg == LAST_ADDR) ? {EW{1'b0}} : free_raddr_reg + 1'b1;
      end
      free_unread_reg <= free_unread_reg + free_unread_step;
      if (pend_wen) begin
        pend_waddr_reg <= (pend_waddr_reg == LAST_ADDR) ? {EW{1'b0}} : pend_waddr_reg + 1'b1;
      end
      if (pend_ren) begin
        pend_raddr_reg <= (pend_raddr_reg == LAST_ADDR) ? {EW{1'b0}} : pend_raddr_reg + 1'b1;
      end
      pend_unread_reg <= pend_unread_reg + pend_unread_step;
    end
  end

  // RAMS
  wire              ram_rst_n = rst_n && !clear;
  wire [    EW-1:0] free_rdata;
  wire              free_rvalid;
  wire              free_corr;
  wire              free_uncorr;
  wire [PEND_W-1:0] pend_rdata;
  wire              pend_rvalid;
  wire              pend_corr;
  wire              pend_uncorr;

  asg_ram_2p #(
      .DEPTH(POOL),
      .WIDTH(EW)
  ) u_free (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .wen   (free_wen),
      .waddr (free_waddr_reg),
      .wdata (free_wdata),
      .ren   (free_ren),
      .raddr (free_raddr_reg),
      .rdata (free_rdata),
      .rvalid(free_rvalid),
      .corr  (free_corr),
      .uncorr(free_uncorr)
  );

  asg_ram_2p #(
      .DEPTH(POOL),
      .WIDTH(PEND_W)
  ) u_pend (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .wen   (pend_wen),
      .waddr (pend_waddr_reg),
      .wdata (pend_wdata),
      .ren   (pend_ren),
      .raddr (pend_raddr_reg),
      .rdata (pend_rdata),
      .rvalid(pend_rvalid),
      .corr  (pend_corr),
      .uncorr(pend_uncorr)
  );

  // QUEUE UPDATE
  // The RAM clears its reads in flight with the job, as the flight bits do.
  wire [2:0] fq_kept = fq_num_reg - {1'b0, fq_used};
  wire [2:0] pq_kept = pq_num_reg - {2'b00, leave};
  wire [FQ_W-1:0] fq_arrival = {free_uncorr, free_corr, free_rdata};
  wire [PQ_W-1:0] pq_arrival = {pend_uncorr, pend_corr, pend_rdata};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fq_num_reg <= 3'd0;
      fq_fly_reg <= 2'b00;
      pq_num_reg <= 3'd0;
      pq_fly_reg <= 2'b00;
    end else begin
      fq_num_reg <= fq_kept + {2'b00, free_rvalid};
      fq_fly_reg <= {fq_fly_reg[0], free_ren};
      pq_num_reg <= pq_kept + {2'b00, pend_rvalid};
      pq_fly_reg <= {pq_fly_reg[0], pend_ren};
    end
  end

  // Positions past the kept words take the arriving word or stay unused.
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_queue
      localparam [2:0] POS = g;
      localparam NEXT1 = (g + 1 < DEPTH) ? g + 1 : DEPTH - 1;
      localparam NEXT2 = (g + 2 < DEPTH) ? g + 2 : DEPTH - 1;

      always @(posedge clk) begin
        if (free_rvalid && (fq_kept == POS)) begin
          fq_word_reg[g] <= fq_arrival;
        end else if (fq_used == 2'd1) begin
          fq_word_reg[g] <= fq_word_reg[NEXT1];
        end else if (fq_used == 2'd2) begin
          fq_word_reg[g] <= fq_word_reg[NEXT2];
        end
        if (pend_rvalid && (pq_kept == POS)) begin
          pq_word_reg[g] <= pq_arrival;
        end else if (leave) begin
          pq_word_reg[g] <= pq_word_reg[NEXT1];
        end
      end
    end
  endgenerate

  assign live_count = live_reg;
  assign free_count = free_reg;
  assign pend_count = pend_len_reg;

endmodule
