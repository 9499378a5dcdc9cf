// Vertical or diagonal path over the banked path-row RAM, read ahead of the update.
`include "asg_defs.vh"

module asg_sgm_rpath #(
    parameter MAX_WIDTH = 1024,
    parameter LANES     = 16,
    parameter MAX_G     = 8,
    parameter CNT_W     = 4,
    parameter X_W       = 11,
    parameter Y_W       = 16,
    parameter OFFSET    = 0,     // x of the previous pixel minus x, -1, 0 or 1
    parameter DEPTH     = 32     // read-ahead words held at most
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         advance,
    input  wire [            CNT_W-1:0] group_count,
    input  wire [              X_W-1:0] width,
    input  wire [              Y_W-1:0] height,
    input  wire [              X_W-1:0] row_slots,    // width rounded up to even
    input  wire [                  2:0] ahead,        // pixels between write and read
    input  wire [       `ASG_PEN_W-1:0] par_p1,
    // stage 2
    input  wire                         s2_real,
    input  wire [              X_W-1:0] s2_x,
    input  wire [              Y_W-1:0] s2_y,
    input  wire [            CNT_W-1:0] s2_group,
    // stage 3
    input  wire                         s3_slot,
    input  wire                         s3_real,
    input  wire [              X_W-1:0] s3_x,
    input  wire [              Y_W-1:0] s3_y,
    input  wire [            CNT_W-1:0] s3_group,
    input  wire [`ASG_COST_W*LANES-1:0] s3_cost,
    // stage 4
    input  wire                         s4_slot,
    input  wire                         s4_real,
    input  wire [              X_W-1:0] s4_x,
    input  wire [              Y_W-1:0] s4_y,
    input  wire [            CNT_W-1:0] s4_group,
    input  wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input  wire [       `ASG_PEN_W-1:0] s4_p2_adapt,
    output wire                         s4_error,     // uncorrectable word restarts the path
    // stage 5
    input  wire [            CNT_W-1:0] s5_group,
    output wire [  `ASG_LR_W*LANES-1:0] lr,
    // SECDED outcome of a read returning this cycle
    output wire                         ecc_corr,
    output wire                         ecc_uncorr
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;
  localparam WORD_W = LR_W * LANES;
  localparam RAM_DEPTH = (MAX_WIDTH / 2) * MAX_G;
  localparam ADDR_W = $clog2(RAM_DEPTH);
  localparam PTR_W = $clog2(DEPTH);
  localparam WORDS = 1 << PTR_W;  // a power of two, so every pointer is in range
  localparam MIN_DEPTH = 8;  // pixels between read and use, with margin
  localparam MIN_PTR_W = 3;
  localparam LANE_LEVELS = $clog2(LANES);

  wire [CNT_W-1:0] last_group = group_count - 1'b1;

  // PREVIOUS PIXEL INSIDE THE IMAGE
  function uses_row;
    input [X_W-1:0] x;
    input [Y_W-1:0] y;
    input [X_W-1:0] w;
    begin
      if (OFFSET < 0) begin
        uses_row = (y != 0) && (x != 0) && (x < w);
      end else if (OFFSET > 0) begin
        uses_row = (y != 0) && (x + 1'b1 < w);
      end else begin
        uses_row = (y != 0) && (x < w);
      end
    end
  endfunction

  // READ-AHEAD WORDS
  reg  [   WORD_W-1:0] word_reg                                                           [    0:WORDS-1];
  reg  [    PTR_W-1:0] word_wr_ptr_reg;
  reg  [    PTR_W-1:0] word_rd_ptr_reg;

  // PIXEL MINIMA AND ERRORS
  reg  [     LR_W-1:0] min_reg                                                            [0:MIN_DEPTH-1];
  reg                  err_reg                                                            [0:MIN_DEPTH-1];
  reg  [MIN_PTR_W-1:0] min_wr_ptr_reg;
  reg  [MIN_PTR_W-1:0] min_rd_ptr_reg;

  // STAGE 2: WINDOW OF THE PREVIOUS ROW
  wire                 s2_uses_row = uses_row(s2_x, s2_y, width);
  wire [    PTR_W-1:0] cur_index = word_rd_ptr_reg + {{(PTR_W - CNT_W) {1'b0}}, s2_group};
  wire [    PTR_W-1:0] above_index = cur_index + 1'b1;

  reg  [   WORD_W-1:0] cur_prev_reg;  // Lr' of the stage 3 group
  reg  [     LR_W-1:0] above_prev_reg;
  reg  [     LR_W-1:0] below_prev_reg;
  reg                  s3_uses_row_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      word_rd_ptr_reg <= {PTR_W{1'b0}};
      s3_uses_row_reg <= 1'b0;
      below_prev_reg  <= {LR_W{1'b0}};
    end else if (advance && s2_real) begin
      s3_uses_row_reg <= s2_uses_row;
      below_prev_reg  <= cur_prev_reg[(LANES-1)*LR_W+:LR_W];
      if (s2_uses_row && (s2_group == last_group)) begin
        word_rd_ptr_reg <= word_rd_ptr_reg + {{(PTR_W - CNT_W) {1'b0}}, group_count};
      end
    end
  end

  always @(posedge clk) begin
    if (advance && s2_real && s2_uses_row) begin
      cur_prev_reg   <= word_reg[cur_index];
      above_prev_reg <= word_reg[above_index][LR_W-1:0];
    end
  end

  // STAGE 3: SMALLEST NEIGHBOUR TERM OF EACH LANE
  reg  [TERM_W*LANES-1:0] near_reg;
  reg  [TERM_W*LANES-1:0] near_cost_reg;
  reg                     uses_row_reg;
  wire [TERM_W*LANES-1:0] near_next;
  wire [TERM_W*LANES-1:0] near_cost_next;

  // The three compares are made side by side, and C is added to every term
  // beside them, so that C + A is ready with A. The terms are picked by
  // AND-OR, because a multiplexer over adders lets synthesis move the adder
  // after the select.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_near
      wire [  LR_W-1:0] same_lane = cur_prev_reg[l*LR_W+:LR_W];
      wire [  LR_W-1:0] below_lane;
      wire [  LR_W-1:0] above_lane;
      wire              has_below;
      wire              has_above;
      wire [TERM_W-1:0] cost_term = {3'b000, s3_cost[l*COST_W+:COST_W]};

      if (l == 0) begin : g_bottom
        assign below_lane = below_prev_reg;
        assign has_below  = (s3_group != 0);
      end else begin : g_below
        assign below_lane = cur_prev_reg[(l-1)*LR_W+:LR_W];
        assign has_below  = 1'b1;
      end
      if (l == LANES - 1) begin : g_top
        assign above_lane = above_prev_reg;
        assign has_above  = (s3_group != last_group);
      end else begin : g_above
        assign above_lane = cur_prev_reg[(l+1)*LR_W+:LR_W];
        assign has_above  = 1'b1;
      end

      wire [TERM_W-1:0] same_term = {2'b00, same_lane};
      wire [TERM_W-1:0] below_term = {2'b00, below_lane} + {2'b00, par_p1};
      wire [TERM_W-1:0] above_term = {2'b00, above_lane} + {2'b00, par_p1};
      wire take_above = has_above && (above_term < same_term) && (!has_below || (above_term < below_term));
      wire take_below = !take_above && has_below && (below_term < same_term);
      wire take_same = !take_above && !take_below;
      wire [TERM_W-1:0] above_cost = cost_term + {2'b00, above_lane} + {2'b00, par_p1};
      wire [TERM_W-1:0] below_cost = cost_term + {2'b00, below_lane} + {2'b00, par_p1};
      wire [TERM_W-1:0] same_cost = cost_term + same_term;

      assign near_next[l*TERM_W+:TERM_W] = ({TERM_W{take_above}} & above_term) |
          ({TERM_W{take_below}} & below_term) | ({TERM_W{take_same}} & same_term);
      assign near_cost_next[l*TERM_W+:TERM_W] = ({TERM_W{take_above}} & above_cost) |
          ({TERM_W{take_below}} & below_cost) | ({TERM_W{take_same}} & same_cost);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      uses_row_reg <= 1'b0;
    end else if (advance && s3_real) begin
      uses_row_reg <= s3_uses_row_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && s3_real) begin
      near_reg      <= near_next;
      near_cost_reg <= near_cost_next;
    end
  end

  // STAGE 4: UPDATE
  reg  [WORD_W-1:0] lr_reg;
  reg  [  LR_W-1:0] head_min_reg;  // M' of the stage 4 pixel
  reg               head_err_reg;
  wire [WORD_W-1:0] lr_next;

  assign s4_error = uses_row_reg && head_err_reg;

  asg_sgm_lr #(
      .LANES(LANES)
  ) u_lr (
      .near     (near_reg),
      .near_cost(near_cost_reg),
      .cost     (s4_cost),
      .prev_min (head_min_reg),
      .p2_adapt (s4_p2_adapt),
      .restart  (!uses_row_reg || head_err_reg),
      .lr       (lr_next)
  );

  wire                 min_pop = advance && s4_real && uses_row_reg && (s4_group == last_group);
  wire [MIN_PTR_W-1:0] min_rd_ptr_next = min_pop ? min_rd_ptr_reg + 1'b1 : min_rd_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      min_rd_ptr_reg <= {MIN_PTR_W{1'b0}};
    end else begin
      min_rd_ptr_reg <= min_rd_ptr_next;
    end
  end

  always @(posedge clk) begin
    if (advance && s4_real) begin
      lr_reg <= lr_next;
    end
  end

  // STAGE 3 TO 4: READ TARGET
  // The pixel k positions ahead, in the row after a wrap.
  wire [X_W:0] target_sum = {1'b0, s3_x} + {{(X_W - 2) {1'b0}}, ahead};
  wire target_wrap = (target_sum >= {1'b0, row_slots});
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W:0] target_x_wide = target_wrap ? target_sum - {1'b0, row_slots} : target_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [X_W-1:0] target_x_reg;
  reg [Y_W-1:0] target_y_reg;

  always @(posedge clk) begin
    if (advance && s3_slot) begin
      target_x_reg <= target_x_wide[X_W-1:0];
      target_y_reg <= target_wrap ? s3_y + 1'b1 : s3_y;
    end
  end

  // STAGE 4 TO 5: ACCESSES OF THE NEXT SLOT
  // Stage 5 writes its pixel and reads ahead in the other bank. Both accesses
  // are worked out one stage early and registered, so that stage 5 only
  // gates them with advance.
  wire [X_W-1:0] target_x = target_x_reg;
  wire [Y_W-1:0] target_y = target_y_reg;
  wire [X_W-1:0] read_col = (OFFSET < 0) ? target_x - 1'b1 : ((OFFSET > 0) ? target_x + 1'b1 : target_x);

  wire write_next = s4_real && (s4_y != height - 1'b1);
  wire read_next = s4_slot && (s4_group < group_count) && (target_y < height) && uses_row(target_x, target_y, width);
  localparam [ADDR_W-1:0] ROW_WORDS = MAX_G[ADDR_W-1:0];

  wire [ADDR_W-1:0] write_pair = {{(ADDR_W - X_W + 1) {1'b0}}, s4_x[X_W-1:1]};
  wire [ADDR_W-1:0] read_pair = {{(ADDR_W - X_W + 1) {1'b0}}, read_col[X_W-1:1]};
  wire [ADDR_W-1:0] group_addr = {{(ADDR_W - CNT_W) {1'b0}}, s4_group};

  reg write_ok_reg;
  reg read_ok_reg;
  reg write_bank_reg;
  reg read_bank_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [ADDR_W-1:0] read_addr_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ok_reg <= 1'b0;
      read_ok_reg  <= 1'b0;
    end else if (advance) begin
      write_ok_reg <= write_next;
      read_ok_reg  <= read_next;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      write_bank_reg <= s4_x[0];
      read_bank_reg  <= read_col[0];
      write_addr_reg <= write_pair * ROW_WORDS + group_addr;
      read_addr_reg  <= read_pair * ROW_WORDS + group_addr;
    end
  end

  // STAGE 5: WRITE THIS PIXEL, READ AHEAD IN THE OTHER BANK
  wire write_en = advance && write_ok_reg;
  wire read_en = advance && read_ok_reg;

  wire [1:0] bank_read;
  wire [1:0] bank_write;

  assign bank_read  = {read_en && read_bank_reg, read_en && !read_bank_reg};
  assign bank_write = {write_en && write_bank_reg, write_en && !write_bank_reg};

  wire [WORD_W-1:0] bank_rdata[0:1];
  wire [1:0] bank_rvalid;
  wire [1:0] bank_corr;
  wire [1:0] bank_uncorr;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      asg_ram_1p #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (bank_read[b] || bank_write[b]),
          .we    (bank_write[b]),
          .addr  (bank_write[b] ? write_addr_reg : read_addr_reg),
          .wdata (lr_reg),
          .rdata (bank_rdata[b]),
          .rvalid(bank_rvalid[b]),
          .corr  (bank_corr[b]),
          .uncorr(bank_uncorr[b])
      );
    end
  endgenerate

  // READ RETURN, TWO CYCLES LATER WHATEVER THE STALLS
  // A read still in flight at a job clear returns into the next job, and the
  // tag drops it there.
  reg [2:0] tag1_reg;  // read, first word, last word of a pixel
  reg [2:0] tag2_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tag1_reg <= 3'b000;
      tag2_reg <= 3'b000;
    end else begin
      tag1_reg <= {read_en, s5_group == 0, s5_group == last_group};
      tag2_reg <= tag1_reg;
    end
  end

  wire              return_valid = tag2_reg[2] && (|bank_rvalid);
  wire [WORD_W-1:0] return_data = bank_rvalid[1] ? bank_rdata[1] : bank_rdata[0];
  wire              return_corr = bank_rvalid[1] ? bank_corr[1] : bank_corr[0];
  wire              return_uncorr = bank_rvalid[1] ? bank_uncorr[1] : bank_uncorr[0];

  assign ecc_corr   = (|bank_rvalid) && return_corr;
  assign ecc_uncorr = (|bank_rvalid) && return_uncorr;

  reg [WORD_W-1:0] last_word_reg;
  reg              last_valid_reg;
  reg              last_first_reg;
  reg              last_final_reg;
  reg              last_err_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      word_wr_ptr_reg <= {PTR_W{1'b0}};
      last_valid_reg  <= 1'b0;
      last_first_reg  <= 1'b0;
      last_final_reg  <= 1'b0;
      last_err_reg    <= 1'b0;
    end else begin
      last_valid_reg <= return_valid;
      if (return_valid) begin
        word_wr_ptr_reg <= word_wr_ptr_reg + 1'b1;
        last_first_reg  <= tag2_reg[1];
        last_final_reg  <= tag2_reg[0];
        last_err_reg    <= return_uncorr;
      end
    end
  end

  always @(posedge clk) begin
    if (return_valid) begin
      word_reg[word_wr_ptr_reg] <= return_data;
      last_word_reg             <= return_data;
    end
  end

  // PIXEL MINIMUM OF THE WORDS READ
  // The lanes are reduced to four, which meet the running minimum in one
  // level of all-pairs compares.
  localparam PART_LEVELS = LANE_LEVELS - 2;
  localparam PARTS = 4;
  localparam CANDS = PARTS + 1;

  wire    [PARTS*LR_W-1:0] word_parts;
  reg     [      LR_W-1:0] min_run_reg;
  reg                      err_run_reg;

  asg_sgm_min #(
      .N     (LANES),
      .W     (LR_W),
      .LEVELS(PART_LEVELS),
      .N_OUT (PARTS)
  ) u_word_min (
      .in_values (last_word_reg),
      .out_values(word_parts)
  );

  // candidates: the four parts, then the running minimum after the first word
  wire    [CANDS*LR_W-1:0] cand_values = {min_run_reg, word_parts};
  wire    [     CANDS-1:0] cand_used = {!last_first_reg, {PARTS{1'b1}}};
  wire    [      LR_W-1:0] min_all;

  // Only the value of the pick is needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  asg_sgm_pick #(
      .CANDS(CANDS),
      .W    (LR_W)
  ) u_min_pick (
      .cand_values(cand_values),
      .cand_used  (cand_used),
      .wins       (),
      .min_value  (min_all)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire err_all = last_err_reg || (!last_first_reg && err_run_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      min_run_reg    <= {LR_W{1'b0}};
      err_run_reg    <= 1'b0;
      min_wr_ptr_reg <= {MIN_PTR_W{1'b0}};
    end else if (last_valid_reg) begin
      min_run_reg <= min_all;
      err_run_reg <= err_all;
      if (last_final_reg) begin
        min_wr_ptr_reg <= min_wr_ptr_reg + 1'b1;
      end
    end
  end

  wire min_push = last_valid_reg && last_final_reg;

  always @(posedge clk) begin
    if (min_push) begin
      min_reg[min_wr_ptr_reg] <= min_all;
      err_reg[min_wr_ptr_reg] <= err_all;
    end
  end

  // The head entry is held in its own register, so that the update does not
  // wait for the buffer multiplexer. A minimum pushed this cycle can be the
  // next head.
  always @(posedge clk) begin
    if (min_push && (min_wr_ptr_reg == min_rd_ptr_next)) begin
      head_min_reg <= min_all;
      head_err_reg <= err_all;
    end else begin
      head_min_reg <= min_reg[min_rd_ptr_next];
      head_err_reg <= err_reg[min_rd_ptr_next];
    end
  end

  assign lr = lr_reg;

endmodule
