// Proof harness of the SGM row paths: Lr range and M' over the row store, without a bound.
`include "asg_defs.vh"

`define ASG_ROWS_HOLDS(vector, condition) \
  begin \
    vector[check_index] = (condition); \
    check_index = check_index + 1; \
  end

// ONE ROW PATH
// Slots are numbered {y, x, group}, which is the slot order at the proof build
// (16 pixels of two groups). A read is named by the slot of its target pixel.
// The harness follows every read with its own tag, from the issue through the
// read-ahead words and the minimum FIFO, and keeps the true minimum of every
// pixel of the last two rows (row_min). The checks tie each stored word, each
// word in flight and each word held ahead to the row that wrote it.
module asg_sgm_rows_path_formal #(
    parameter LANES  = 4,
    parameter OFFSET = 0,
    parameter WORDS  = 8,
    parameter CHECKS = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire                         live,            // out of reset, past the first cycle
    input  wire                         active,
    input  wire                         done,
    input  wire                         advance,
    input  wire [    `ASG_HEIGHT_W-1:0] height,
    input  wire [                  2:0] ahead,
    input  wire [       `ASG_PEN_W-1:0] par_p1,
    input  wire [       `ASG_PEN_W-1:0] p2_adapt,
    input  wire                         s2_real,
    input  wire [                 20:0] s2_slot,
    input  wire                         s2_uses_row,
    input  wire                         s3_real,
    input  wire [                 20:0] s3_slot,
    input  wire                         s4_real,
    input  wire [                 20:0] s4_slot,
    input  wire [`ASG_COST_W*LANES-1:0] s4_cost,
    input  wire                         s5_real,
    input  wire [                 20:0] s5_slot,
    // path state
    input  wire [  `ASG_LR_W*LANES-1:0] word_reg        [0:WORDS-1],
    input  wire [    $clog2(WORDS)-1:0] word_wr_ptr_reg,
    input  wire [    $clog2(WORDS)-1:0] word_rd_ptr_reg,
    input  wire [        `ASG_LR_W-1:0] min_reg         [      0:7],
    input  wire                         err_reg         [      0:7],
    input  wire [                  2:0] min_wr_ptr_reg,
    input  wire [                  2:0] min_rd_ptr_reg,
    input  wire [  `ASG_LR_W*LANES-1:0] cur_prev_reg,
    input  wire [        `ASG_LR_W-1:0] above_prev_reg,
    input  wire [        `ASG_LR_W-1:0] below_prev_reg,
    input  wire                         s3_uses_row_reg,
    input  wire [(`ASG_LR_W+2)*LANES-1:0] near_reg,
    input  wire [(`ASG_LR_W+2)*LANES-1:0] near_cost_reg,
    input  wire                         uses_row_reg,
    input  wire [  `ASG_LR_W*LANES-1:0] lr_reg,
    input  wire [  `ASG_LR_W*LANES-1:0] lr_next,
    input  wire [        `ASG_LR_W-1:0] head_min_reg,
    input  wire                         head_err_reg,
    input  wire [                  2:0] tag1_reg,
    input  wire [                  2:0] tag2_reg,
    input  wire [  `ASG_LR_W*LANES-1:0] last_word_reg,
    input  wire                         last_valid_reg,
    input  wire                         last_first_reg,
    input  wire                         last_final_reg,
    input  wire                         last_err_reg,
    input  wire [        `ASG_LR_W-1:0] min_run_reg,
    input  wire                         err_run_reg,
    input  wire                         read_en,
    input  wire [                  1:0] bank_write,
    input  wire [                  3:0] write_addr,
    input  wire                         write_ok_reg,
    input  wire                         write_bank_reg,
    input  wire                         read_ok_reg,
    input  wire                         read_bank_reg,
    input  wire [                  3:0] read_addr_reg,
    input  wire [                  4:0] target_x_reg,
    input  wire [    `ASG_HEIGHT_W-1:0] target_y_reg,
    input  wire [                 38:0] memory_0        [0:15],
    input  wire [                 38:0] memory_1        [0:15],
    input  wire [                 38:0] array_0,
    input  wire [                 38:0] array_1,
    input  wire                         pending_0,
    input  wire                         pending_1,
    input  wire [                 38:0] code_0,
    input  wire [                 38:0] code_1,
    input  wire                         rvalid_0,
    input  wire                         rvalid_1,
    input  wire [  `ASG_LR_W*LANES-1:0] decoded_0,       // decoder outputs of the banks
    input  wire [  `ASG_LR_W*LANES-1:0] decoded_1,
    input  wire [                  1:0] flags_0,         // corrected, uncorrectable
    input  wire [                  1:0] flags_1,
    input  wire [                  1:0] since,           // cycles past reset or a clear, up to 3
    output reg  [           CHECKS-1:0] state_ok,
    output reg  [                  7:0] update_ok
);

  localparam LR_W = `ASG_LR_W;
  localparam COST_W = `ASG_COST_W;
  localparam TERM_W = LR_W + 2;
  localparam WORD_W = LR_W * LANES;
  localparam PTR_W = $clog2(WORDS);
  localparam Y_W = `ASG_HEIGHT_W;
  localparam [TERM_W-1:0] NONE = {TERM_W{1'b1}};

  wire settled = (since == 2'd3);
  wire cleared = (since == 2'd0);

  // SLOTS AND READS
  function automatic [Y_W-1:0] slot_y;
    input [20:0] slot;
    slot_y = slot[20:5];
  endfunction

  function automatic [3:0] slot_x;
    input [20:0] slot;
    slot_x = slot[4:1];
  endfunction

  function automatic [3:0] column;  // column read for the target slot
    input [20:0] slot;
    column = slot[4:1] + OFFSET;
  endfunction

  function automatic reading;  // pixel of the slot takes the row above
    input [20:0] slot;
    begin
      reading = (slot_y(slot) != 0) && (slot_y(slot) < height);
      if ((OFFSET < 0) && (slot_x(slot) == 4'd0)) reading = 1'b0;
      if ((OFFSET > 0) && (slot_x(slot) == 4'd15)) reading = 1'b0;
    end
  endfunction

  // Next read after a read slot. A row path leaves out at most the edge pixel.
  function automatic [20:0] next_read;
    input [20:0] slot;
    reg [19:0] pixel;
    begin
      if (!slot[0]) begin
        next_read = slot + 1'b1;
      end else begin
        pixel = slot[20:1] + 1'b1;
        if ((OFFSET < 0) && (pixel[3:0] == 4'd0)) pixel = pixel + 1'b1;
        if ((OFFSET > 0) && (pixel[3:0] == 4'd15)) pixel = pixel + 1'b1;
        next_read = {pixel, 1'b0};
      end
    end
  endfunction

  // First read at or after a slot of a row past the first.
  function automatic [20:0] first_read;
    input [20:0] slot;
    first_read = reading(slot) ? slot : next_read({slot[20:1], 1'b1});
  endfunction

  localparam [20:0] FIRST_READ = {16'd1, (OFFSET < 0) ? 4'd1 : 4'd0, 1'b0};
  localparam [20:0] BEFORE_FIRST = {16'd0, 4'd15, 1'b1};

  function automatic [LR_W-1:0] word_min;
    input [WORD_W-1:0] word;
    integer l;
    begin
      word_min = word[LR_W-1:0];
      for (l = 1; l < LANES; l = l + 1) if (word[l*LR_W+:LR_W] < word_min) word_min = word[l*LR_W+:LR_W];
    end
  endfunction

  // WORDS WRITTEN SINCE RESET
  // Set by every write of the row store and never cleared, so the harness
  // knows which stored words came from the encoder.
  reg [15:0] written_0 = 16'd0;
  reg [15:0] written_1 = 16'd0;

  always @(posedge clk) begin
    if (bank_write[0]) written_0[write_addr] <= 1'b1;
    if (bank_write[1]) written_1[write_addr] <= 1'b1;
  end

  function automatic was_written;
    input [3:0] col;
    input group;
    was_written = col[0] ? written_1[{col[3:1], group}] : written_0[{col[3:1], group}];
  endfunction

  function automatic [38:0] stored;  // code word of a column and group
    input [3:0] col;
    input group;
    stored = col[0] ? memory_1[{col[3:1], group}] : memory_0[{col[3:1], group}];
  endfunction


  // TAGS OF THE READS
  reg [20:0] tag1_slot;
  reg [20:0] tag2_slot;
  reg [20:0] last_slot;  // last word returned
  reg [20:0] word_slot[0:WORDS-1];
  reg [20:0] issue_slot;  // next read to issue
  reg [19:0] min_pixel[0:7];
  reg [19:0] push_pixel;  // last minimum pushed
  reg [19:0] acc_pixel;  // pixel whose first word is in the running minimum
  reg        acc_part;
  wire [20:0] read_slot = s5_slot + {ahead, 1'b0};  // target of the read stage 5 issues

  always @(posedge clk) begin
    tag1_slot <= read_slot;
    tag2_slot <= tag1_slot;
    if (!rst_n || clear) begin
      last_slot  <= BEFORE_FIRST;
      issue_slot <= FIRST_READ;
      push_pixel <= BEFORE_FIRST[20:1];
      acc_part   <= 1'b0;
    end else begin
      if (read_en) issue_slot <= next_read(read_slot);
      if (tag2_reg[2]) begin
        last_slot <= tag2_slot;
        word_slot[word_wr_ptr_reg] <= tag2_slot;
      end
      if (last_valid_reg) begin
        if (last_final_reg) begin
          min_pixel[min_wr_ptr_reg] <= last_slot[20:1];
          push_pixel <= last_slot[20:1];
          acc_part <= 1'b0;
        end else begin
          acc_part  <= 1'b1;
          acc_pixel <= last_slot[20:1];
        end
      end
    end
  end

  // DECODER LEMMA
  // Every written word of the store is a code word from the encoder (ram_code
  // run), and such a word decodes to its data without a flag (secded run).
  // The decoder outputs of the banks are cut, and a returning word that
  // equals a written stored word is given its data bits in their place, which
  // spares the solver the parity trees.
  always @* begin
    if (tag2_reg[2] && !column(tag2_slot)[0] && was_written(column(tag2_slot), tag2_slot[0]) &&
        (code_0 == memory_0[{column(tag2_slot)[3:1], tag2_slot[0]}])) begin
      assume ((decoded_0 == code_0[WORD_W-1:0]) && (flags_0 == 2'b00));
    end
    if (tag2_reg[2] && column(tag2_slot)[0] && was_written(column(tag2_slot), tag2_slot[0]) &&
        (code_1 == memory_1[{column(tag2_slot)[3:1], tag2_slot[0]}])) begin
      assume ((decoded_1 == code_1[WORD_W-1:0]) && (flags_1 == 2'b00));
    end
  end

  // WORDS AND MINIMA HELD
  reg [PTR_W:0] held;
  reg [3:0] minima;
  wire word_pop = advance && s2_real && s2_uses_row && s2_slot[0];
  wire min_pop = advance && s4_real && uses_row_reg && s4_slot[0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      held   <= 0;
      minima <= 0;
    end else begin
      held   <= held + tag2_reg[2] - (word_pop ? 2'd2 : 2'd0);
      minima <= minima + (last_valid_reg && last_final_reg) - min_pop;
    end
  end

  // TRUE MINIMA OF THE LAST TWO ROWS
  reg [LR_W-1:0] row_min[0:31];
  reg [LR_W-1:0] run_min;
  wire [LR_W-1:0] group_min = word_min(lr_next);
  wire [LR_W-1:0] pixel_min = (!s4_slot[0] || (group_min < run_min)) ? group_min : run_min;
  wire update = rst_n && !clear && advance && s4_real;

  always @(posedge clk) begin
    if (update) begin
      run_min <= pixel_min;
      if (s4_slot[0]) row_min[{s4_slot[5], s4_slot[4:1]}] <= pixel_min;
    end
  end

  function automatic [LR_W-1:0] above_min;  // true minimum of the pixel read for a slot
    input [20:0] slot;
    above_min = row_min[{~slot[5], column(slot)}];
  endfunction

  // A stored word was written by the row of stage 5 when it lies before stage 5
  // in the row, and by the row before otherwise. The last row is not stored.
  function automatic [Y_W-1:0] writer_row;
    input [3:0] col;
    input group;
    begin
      if (({col, group} < s5_slot[4:0]) && (slot_y(s5_slot) != height - 1'b1)) writer_row = slot_y(s5_slot);
      else writer_row = slot_y(s5_slot) - 1'b1;
    end
  endfunction

  // Word of the row above for a read slot, still in the store.
  function automatic above_stored;
    input [20:0] slot;
    above_stored = (writer_row(column(slot), slot[0]) == slot_y(slot) - 1'b1);
  endfunction

  function automatic [38:0] above_code;
    input [20:0] slot;
    above_code = stored(column(slot), slot[0]);
  endfunction

  // Distance of a read target past stage 5
  wire [20:0] target_now = s5_slot + {ahead, 1'b0};

  // QUEUE OF WORDS HELD
  wire [20:0] youngest = tag1_reg[2] ? tag1_slot : (tag2_reg[2] ? tag2_slot : last_slot);
  wire [20:0] oldest = (held != 0) ? word_slot[word_rd_ptr_reg] : (tag2_reg[2] ? tag2_slot : (tag1_reg[2] ? tag1_slot : issue_slot));
  wire [20:0] s2_base = {s2_slot[20:1], 1'b0};
  wire [19:0] min_oldest = (minima != 0) ? min_pixel[min_rd_ptr_reg] :
                           (acc_part ? acc_pixel : next_read({push_pixel, 1'b1})[20:1]);

  integer i;
  integer c;
  reg [PTR_W-1:0] index;
  reg [2:0] min_index;
  reg [3:0] col;
  reg [Y_W-1:0] row0;
  reg [Y_W-1:0] row1;
  reg [TERM_W-1:0] term;
  reg [11:0] wide;
  reg [11:0] jump;
  integer check_index;

  always @* begin
    state_ok = {CHECKS{1'b1}};
    check_index = 0;

    // job start: nothing read yet
    `ASG_ROWS_HOLDS(state_ok, !(live && (!active || (!done && !s5_real))) ||
               ((issue_slot == FIRST_READ) && (held == 0) && !tag1_reg[2] && !tag2_reg[2] &&
                (last_slot == BEFORE_FIRST) && (minima == 0) && !last_valid_reg && !acc_part &&
                (push_pixel == BEFORE_FIRST[20:1]) && (word_wr_ptr_reg == word_rd_ptr_reg) &&
                (min_wr_ptr_reg == min_rd_ptr_reg)))
    `ASG_ROWS_HOLDS(state_ok, !live || settled || (!tag1_reg[2] && !tag2_reg[2] && !s5_real))
    `ASG_ROWS_HOLDS(state_ok, !live || cleared || ((pending_0 == (tag1_reg[2] && !column(tag1_slot)[0])) &&
                                             (pending_1 == (tag1_reg[2] && column(tag1_slot)[0]))))
    `ASG_ROWS_HOLDS(state_ok, !live || (since < 2'd2) || ((rvalid_0 == (tag2_reg[2] && !column(tag2_slot)[0])) &&
                                             (rvalid_1 == (tag2_reg[2] && column(tag2_slot)[0]))))

    // counts of the words and minima held
    `ASG_ROWS_HOLDS(state_ok, !(live && active) ||
               ((held <= WORDS) && (held[PTR_W-1:0] == word_wr_ptr_reg - word_rd_ptr_reg) &&
                (minima <= 4'd6) && (minima[2:0] == min_wr_ptr_reg - min_rd_ptr_reg)))

    // accesses of stage 5, worked out at stage 4
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s4_real) ||
               ({target_y_reg, target_x_reg} == {slot_y(s4_slot + {ahead, 1'b0}), 1'b0, slot_x(s4_slot + {ahead, 1'b0})}))
    `ASG_ROWS_HOLDS(state_ok, !live ||
               ((write_ok_reg == (s5_real && (slot_y(s5_slot) != height - 1'b1))) &&
                (read_ok_reg == (s5_real && reading(target_now)))))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real) ||
               ((write_bank_reg == s5_slot[1]) && (write_addr == {s5_slot[4:2], s5_slot[0]}) &&
                (read_bank_reg == column(target_now)[0]) &&
                (read_addr_reg == {column(target_now)[3:1], target_now[0]})))

    // issue frontier
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real) ||
               (issue_slot == ((slot_y(target_now) >= height) ? {height, FIRST_READ[4:0]} :
                               ((slot_y(target_now) == 0) ? FIRST_READ : first_read(target_now)))))
    `ASG_ROWS_HOLDS(state_ok, !(live && active) || (issue_slot == next_read(youngest)))

    // reads in flight
    `ASG_ROWS_HOLDS(state_ok, !(live && tag1_reg[2]) ||
               (reading(tag1_slot) && s5_real && s2_real && (tag1_slot + 1'b1 == target_now) &&
                (tag1_reg[1:0] == {!tag1_slot[0], tag1_slot[0]}) &&
                (tag2_reg[2] ? (tag1_slot == next_read(tag2_slot)) : (tag1_slot == next_read(last_slot)))))
    `ASG_ROWS_HOLDS(state_ok, !(live && tag1_reg[2]) ||
               above_stored(tag1_slot))
    `ASG_ROWS_HOLDS(state_ok, !(live && tag1_reg[2]) ||
               ((column(tag1_slot)[0] ? array_1 : array_0) == above_code(tag1_slot)))
    `ASG_ROWS_HOLDS(state_ok, !(live && tag2_reg[2]) ||
               (reading(tag2_slot) && s5_real && s2_real && (tag2_slot + 2'd2 >= target_now) &&
                (tag2_slot + 1'b1 <= target_now) && (tag2_slot == next_read(last_slot)) &&
                (tag2_reg[1:0] == {!tag2_slot[0], tag2_slot[0]})))
    `ASG_ROWS_HOLDS(state_ok, !(live && tag2_reg[2]) ||
               (above_stored(tag2_slot) && was_written(column(tag2_slot), tag2_slot[0])))
    `ASG_ROWS_HOLDS(state_ok, !(live && tag2_reg[2]) ||
               ((column(tag2_slot)[0] ? code_1 : code_0) == above_code(tag2_slot)))

    // words held: consecutive reads from the pixel at stage 2 to the last word returned
    `ASG_ROWS_HOLDS(state_ok, !(live && active) || (held == 0) || (word_slot[word_wr_ptr_reg - 1'b1] == last_slot))
    for (i = 0; i < WORDS - 1; i = i + 1) begin
      index = word_rd_ptr_reg + i[PTR_W-1:0];
      `ASG_ROWS_HOLDS(state_ok, !(live && active) || (i + 1 >= held) ||
                 (word_slot[index + 1'b1] == next_read(word_slot[index])))
    end
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s2_real) ||
               (oldest == ((slot_y(s2_slot) == 0) ? FIRST_READ : first_read(s2_base))))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && !s2_real && done) ||
               ((held == 0) && !tag1_reg[2] && !tag2_reg[2]))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s2_real && reading(s2_slot)) || (held >= 2))
    for (i = 0; i < WORDS; i = i + 1) begin
      index = word_rd_ptr_reg + i[PTR_W-1:0];
      `ASG_ROWS_HOLDS(state_ok, !(live && active) || (i >= held) ||
                 (reading(word_slot[index]) && (word_min(word_reg[index]) >= above_min(word_slot[index]))))
    end

    // returned word and running minimum
    `ASG_ROWS_HOLDS(state_ok, !(live && last_valid_reg) ||
               (reading(last_slot) && s5_real && s2_real && above_stored(last_slot) && !last_err_reg &&
                (last_slot + 2'd3 >= target_now) && (last_slot + 1'b1 <= target_now) &&
                (last_word_reg == above_code(last_slot)[WORD_W-1:0]) &&
                (last_first_reg == !last_slot[0]) && (last_final_reg == last_slot[0])))
    `ASG_ROWS_HOLDS(state_ok, !(live && active) ||
               ((last_valid_reg ? last_slot : next_read(last_slot)) ==
                (acc_part ? {acc_pixel, 1'b1} : next_read({push_pixel, 1'b1}))) &&
               (!acc_part || ({acc_pixel, 1'b0} == next_read({push_pixel, 1'b1}))))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && acc_part) ||
               (above_stored({acc_pixel, 1'b0}) && !err_run_reg && reading({acc_pixel, 1'b0}) && s5_real &&
                ({acc_pixel, 1'b0} + 3'd4 >= target_now) && ({acc_pixel, 1'b0} + 1'b1 <= target_now) &&
                (min_run_reg == word_min(above_code({acc_pixel, 1'b0})[WORD_W-1:0]))))

    // minimum FIFO
    `ASG_ROWS_HOLDS(state_ok, !live || cleared || ((head_min_reg == min_reg[min_rd_ptr_reg]) &&
                                   (head_err_reg == err_reg[min_rd_ptr_reg])))
    `ASG_ROWS_HOLDS(state_ok, !(live && active) || (minima == 0) || (min_pixel[min_wr_ptr_reg - 1'b1] == push_pixel))
    for (i = 0; i < 7; i = i + 1) begin
      min_index = min_rd_ptr_reg + i[2:0];
      `ASG_ROWS_HOLDS(state_ok, !(live && active) || (i + 1 >= minima) ||
                 (min_pixel[min_index + 1'b1] == next_read({min_pixel[min_index], 1'b1})[20:1]))
    end
    for (i = 0; i < 8; i = i + 1) begin
      min_index = min_rd_ptr_reg + i[2:0];
      `ASG_ROWS_HOLDS(state_ok, !(live && active) || (i >= minima) ||
                 (reading({min_pixel[min_index], 1'b0}) && !err_reg[min_index] &&
                  (min_reg[min_index] == above_min({min_pixel[min_index], 1'b0}))))
    end
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s4_real && reading(s4_slot)) ||
               ((minima != 0) && (min_pixel[min_rd_ptr_reg] == s4_slot[20:1])))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s4_real) ||
               (min_oldest == ((slot_y(s4_slot) == 0) ? FIRST_READ[20:1] : first_read({s4_slot[20:1], 1'b0})[20:1])))

    // stages 3 and 4
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s3_real) || (s3_uses_row_reg == reading(s3_slot)))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s3_real && s3_uses_row_reg) ||
               ((word_min(cur_prev_reg) >= above_min(s3_slot)) &&
                (!s3_slot[0] || (below_prev_reg >= above_min(s3_slot))) &&
                (s3_slot[0] || (above_prev_reg >= above_min(s3_slot)))))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s4_real) || (uses_row_reg == reading(s4_slot)))
    for (i = 0; i < LANES; i = i + 1) begin
      `ASG_ROWS_HOLDS(state_ok, !(live && active && s4_real && uses_row_reg) ||
                 (near_reg[i*TERM_W+:TERM_W] >= {2'b00, above_min(s4_slot)}))
    end

    // stored words against the true minima
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real && !s5_slot[0] && s4_real) || (run_min == word_min(lr_reg)))
    `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real && s5_slot[0] && (slot_y(s5_slot) != height - 1'b1)) ||
               ((row_min[{s5_slot[5], s5_slot[4:1]}] ==
                 ((word_min(stored(s5_slot[4:1], 1'b0)[WORD_W-1:0]) < word_min(lr_reg)) ?
                  word_min(stored(s5_slot[4:1], 1'b0)[WORD_W-1:0]) : word_min(lr_reg)))))
    for (c = 0; c < 16; c = c + 1) begin
      col  = c[3:0];
      row0 = writer_row(col, 1'b0);
      row1 = writer_row(col, 1'b1);
      `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real) || ((slot_y(s5_slot) == 0) && (row0 != 0)) ||
                 was_written(col, 1'b0))
      `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real) || ((slot_y(s5_slot) == 0) && (row1 != 0)) ||
                 was_written(col, 1'b1))
      `ASG_ROWS_HOLDS(state_ok, !(live && active && s5_real) || (row0 != row1) ||
                 ((slot_y(s5_slot) == 0) && (row0 != 0)) ||
                 ((row_min[{row0[0], col}] ==
                   ((word_min(stored(col, 1'b0)[WORD_W-1:0]) < word_min(stored(col, 1'b1)[WORD_W-1:0])) ?
                    word_min(stored(col, 1'b0)[WORD_W-1:0]) : word_min(stored(col, 1'b1)[WORD_W-1:0])))))
    end
  end

  // Every check has a bit of its own, so the vector must hold them all.
  always @* begin
    if (live) assert (check_index <= CHECKS);
  end

  // UPDATE FROM THE ROW ABOVE
  // Lr = C + min(A, M' + P2') - M', checked wide, with A the smallest
  // neighbour term of the lane.
  integer u_i;

  // Words of the stage 4 group, kept by the harness because only their
  // neighbour terms go on to stage 4.
  reg [WORD_W-1:0] s4_prev;
  reg [LR_W-1:0] s4_below;
  reg [LR_W-1:0] s4_above;
  reg [TERM_W-1:0] lane_term;
  reg [TERM_W-1:0] side_term;

  always @(posedge clk) begin
    if (advance && s3_real) begin
      s4_prev  <= cur_prev_reg;
      s4_below <= below_prev_reg;
      s4_above <= above_prev_reg;
    end
  end

  always @* begin
    update_ok = 8'hFF;
    if (live && update && uses_row_reg) begin
      update_ok[0] = !head_err_reg;
      update_ok[1] = (head_min_reg == above_min(s4_slot));
      for (u_i = 0; u_i < LANES; u_i = u_i + 1) begin
        term = near_reg[u_i*TERM_W+:TERM_W];
        jump = {5'd0, s4_cost[u_i*COST_W+:COST_W]} + {4'd0, p2_adapt};
        if (term < {2'b00, head_min_reg}) update_ok[2] = 1'b0;
        wide = {5'd0, s4_cost[u_i*COST_W+:COST_W]} + {2'b00, term} - {4'd0, head_min_reg};
        if (jump < wide) wide = jump;
        if ((wide > 12'd254) || (wide > jump)) update_ok[3] = 1'b0;
        if (lr_next[u_i*LR_W+:LR_W] != wide[LR_W-1:0]) update_ok[4] = 1'b0;
      end
    end
    // A of every lane is the smallest of its own term and its neighbours plus P1
    if (live && s4_real && uses_row_reg) begin
      for (u_i = 0; u_i < LANES; u_i = u_i + 1) begin
        lane_term = {2'b00, s4_prev[u_i*LR_W+:LR_W]};
        if (u_i == 0) side_term = s4_slot[0] ? {2'b00, s4_below} + {2'b00, par_p1} : NONE;
        else side_term = {2'b00, s4_prev[(u_i-1)*LR_W+:LR_W]} + {2'b00, par_p1};
        if (side_term < lane_term) lane_term = side_term;
        if (u_i == LANES - 1) side_term = !s4_slot[0] ? {2'b00, s4_above} + {2'b00, par_p1} : NONE;
        else side_term = {2'b00, s4_prev[(u_i+1)*LR_W+:LR_W]} + {2'b00, par_p1};
        if (side_term < lane_term) lane_term = side_term;
        if (near_reg[u_i*TERM_W+:TERM_W] != lane_term) update_ok[6] = 1'b0;
        if (near_cost_reg[u_i*TERM_W+:TERM_W] != {3'b000, s4_cost[u_i*COST_W+:COST_W]} + near_reg[u_i*TERM_W+:TERM_W]) begin
          update_ok[7] = 1'b0;
        end
      end
    end
    if (live && update && !uses_row_reg) begin
      for (u_i = 0; u_i < LANES; u_i = u_i + 1) begin
        if (lr_next[u_i*LR_W+:LR_W] != {1'b0, s4_cost[u_i*COST_W+:COST_W]}) update_ok[5] = 1'b0;
      end
    end
  end

endmodule

// SHARE OF THE CHECKS
// A run asserts the checks of its layer that fall to its part, assumes every
// check as it stood one cycle earlier and the checks of lower layers also now.
// Each check is then proved from all checks at earlier cycles and from lower
// layers, which is sound by induction over time and layer. A vector can be
// left out of the runs of layers that do not need it, which only drops
// assumptions.
module asg_sgm_rows_share #(
    parameter       CHECKS  = 8,
    parameter       LAYER   = 0,
    parameter [7:0] USED_BY = 8'hFF  // layers whose runs assume these checks
) (
    input wire              clk,
    input wire [CHECKS-1:0] ok
);

  reg [CHECKS-1:0] ok_past = {CHECKS{1'b1}};
  integer i;

  always @(posedge clk) ok_past <= ok;

  always @* begin
    for (i = 0; i < CHECKS; i = i + 1) begin
`ifdef ASG_ROWS_ALL
      assert (ok[i]);
`else
      if ((LAYER == `ASG_ROWS_LAYER) && (i % `ASG_ROWS_PARTS == `ASG_ROWS_PART)) begin
        assert (ok[i]);
      end else if (USED_BY[`ASG_ROWS_LAYER]) begin
        assume (ok_past[i]);
        if (LAYER < `ASG_ROWS_LAYER) assume (ok[i]);
      end
`endif
    end
  end

endmodule

// ROW PATHS OF asg_sgm
// Bound into asg_sgm. The slot sequence and the job parameters come from the
// checks of the horizontal-path harness (env_ok of asg_sgm_formal_env), which
// the left runs prove, so they are assumed here.
module asg_sgm_rows_formal #(
    parameter LANES = 4,
    parameter CNT_W = 2,
    parameter X_W   = 5,
    parameter Y_W   = 16
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         job_clear,
    input wire                         active_reg,
    input wire                         done_reg,
    input wire                         advance,
    input wire [            CNT_W-1:0] group_count_reg,
    input wire [              X_W-1:0] width_reg,
    input wire [              Y_W-1:0] height_reg,
    input wire [                  2:0] vert_ahead_reg,
    input wire [                  2:0] diag_ahead_reg,
    input wire [       `ASG_PEN_W-1:0] p1_reg,
    input wire [       `ASG_PEN_W-1:0] p2_up,
    input wire [       `ASG_PEN_W-1:0] p2_upleft,
    input wire [       `ASG_PEN_W-1:0] p2_upright,
    input wire                         s1_real_reg,
    input wire                         s2_real_reg,
    input wire [              X_W-1:0] s2_x_reg,
    input wire [              Y_W-1:0] s2_y_reg,
    input wire [            CNT_W-1:0] s2_group_reg,
    input wire                         s3_real_reg,
    input wire [              X_W-1:0] s3_x_reg,
    input wire [              Y_W-1:0] s3_y_reg,
    input wire [            CNT_W-1:0] s3_group_reg,
    input wire                         s4_real_reg,
    input wire [              X_W-1:0] s4_x_reg,
    input wire [              Y_W-1:0] s4_y_reg,
    input wire [            CNT_W-1:0] s4_group_reg,
    input wire [`ASG_COST_W*LANES-1:0] s4_cost_reg,
    input wire                         s5_real_reg,
    input wire [              X_W-1:0] s5_x_reg,
    input wire [              Y_W-1:0] s5_y_reg,
    input wire [            CNT_W-1:0] s5_group_reg
);

  localparam STATE_CHECKS = 160;

  reg first_cycle = 1'b1;
  reg [1:0] since;  // cycles past reset or a job clear, up to 3

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n || job_clear) since <= 2'd0;
    else if (since != 2'd3) since <= since + 1'b1;
  end

  wire live = rst_n && !first_cycle;
  wire settled = (since == 2'd3);

  // SLOT SEQUENCE FROM THE HORIZONTAL-PATH HARNESS
  // Checks 0 to 43 of env_ok hold the job parameters and the slot positions of
  // the stages. The cost minima and the adaptive P2 of the left path, which
  // follow, are not needed here.
  localparam ENV_SLOTS = 44;

  always @* begin
    if (!first_cycle) assume (&u_formal_env.env_ok[ENV_SLOTS-1:0]);
  end

  reg [7:0] top_ok;
  integer check_index;

  always @* begin
    top_ok = 8'hFF;
    check_index = 0;
    `ASG_ROWS_HOLDS(top_ok, !live || (since != 2'd0) || !active_reg)
    `ASG_ROWS_HOLDS(top_ok, !live || (since > 2'd1) || !s1_real_reg)
    `ASG_ROWS_HOLDS(top_ok, !live || settled || (!s2_real_reg && !s3_real_reg && !s4_real_reg && !s5_real_reg))
    `ASG_ROWS_HOLDS(top_ok, !(live && active_reg) ||
                    ((width_reg == 5'd16) && (group_count_reg == 2'd2) &&
                     (vert_ahead_reg == 3'd5) && (diag_ahead_reg == 3'd4)))
    `ASG_ROWS_HOLDS(top_ok, !live || ((p1_reg <= `ASG_PEN_MAX) && (p2_up <= `ASG_PEN_MAX) &&
                                      (p2_upleft <= `ASG_PEN_MAX) && (p2_upright <= `ASG_PEN_MAX)))
  end

  wire [20:0] s2_slot = {s2_y_reg, s2_x_reg[3:0], s2_group_reg[0]};
  wire [20:0] s3_slot = {s3_y_reg, s3_x_reg[3:0], s3_group_reg[0]};
  wire [20:0] s4_slot = {s4_y_reg, s4_x_reg[3:0], s4_group_reg[0]};
  wire [20:0] s5_slot = {s5_y_reg, s5_x_reg[3:0], s5_group_reg[0]};

`define ASG_ROWS_PATH(name, inst, offset, words, ahead_reg, p2) \
  wire [STATE_CHECKS-1:0] name``_state_ok; \
  wire [7:0] name``_update_ok; \
  asg_sgm_rows_path_formal #( \
      .LANES (LANES), \
      .OFFSET(offset), \
      .WORDS (words), \
      .CHECKS(STATE_CHECKS) \
  ) u_check_``name ( \
      .clk            (clk), \
      .rst_n          (rst_n), \
      .clear          (job_clear), \
      .live           (live), \
      .active         (active_reg), \
      .done           (done_reg), \
      .advance        (advance), \
      .height         (height_reg), \
      .ahead          (ahead_reg), \
      .par_p1         (p1_reg), \
      .p2_adapt       (p2), \
      .s2_real        (s2_real_reg), \
      .s2_slot        (s2_slot), \
      .s2_uses_row    (inst.s2_uses_row), \
      .s3_real        (s3_real_reg), \
      .s3_slot        (s3_slot), \
      .s4_real        (s4_real_reg), \
      .s4_slot        (s4_slot), \
      .s4_cost        (s4_cost_reg), \
      .s5_real        (s5_real_reg), \
      .s5_slot        (s5_slot), \
      .word_reg       (inst.word_reg), \
      .word_wr_ptr_reg(inst.word_wr_ptr_reg), \
      .word_rd_ptr_reg(inst.word_rd_ptr_reg), \
      .min_reg        (inst.min_reg), \
      .err_reg        (inst.err_reg), \
      .min_wr_ptr_reg (inst.min_wr_ptr_reg), \
      .min_rd_ptr_reg (inst.min_rd_ptr_reg), \
      .cur_prev_reg   (inst.cur_prev_reg), \
      .above_prev_reg (inst.above_prev_reg), \
      .below_prev_reg (inst.below_prev_reg), \
      .s3_uses_row_reg(inst.s3_uses_row_reg), \
      .near_reg       (inst.near_reg), \
      .near_cost_reg  (inst.near_cost_reg), \
      .uses_row_reg   (inst.uses_row_reg), \
      .lr_reg         (inst.lr_reg), \
      .lr_next        (inst.lr_next), \
      .head_min_reg   (inst.head_min_reg), \
      .head_err_reg   (inst.head_err_reg), \
      .tag1_reg       (inst.tag1_reg), \
      .tag2_reg       (inst.tag2_reg), \
      .last_word_reg  (inst.last_word_reg), \
      .last_valid_reg (inst.last_valid_reg), \
      .last_first_reg (inst.last_first_reg), \
      .last_final_reg (inst.last_final_reg), \
      .last_err_reg   (inst.last_err_reg), \
      .min_run_reg    (inst.min_run_reg), \
      .err_run_reg    (inst.err_run_reg), \
      .read_en        (inst.read_en), \
      .bank_write     (inst.bank_write), \
      .write_addr     (inst.write_addr_reg), \
      .write_ok_reg   (inst.write_ok_reg), \
      .write_bank_reg (inst.write_bank_reg), \
      .read_ok_reg    (inst.read_ok_reg), \
      .read_bank_reg  (inst.read_bank_reg), \
      .read_addr_reg  (inst.read_addr_reg), \
      .target_x_reg   (inst.target_x_reg), \
      .target_y_reg   (inst.target_y_reg), \
      .memory_0       (inst.g_bank[0].u_ram.u_array.memory), \
      .memory_1       (inst.g_bank[1].u_ram.u_array.memory), \
      .array_0        (inst.g_bank[0].u_ram.u_array.rdata), \
      .array_1        (inst.g_bank[1].u_ram.u_array.rdata), \
      .pending_0      (inst.g_bank[0].u_ram.u_read.read_pending_reg), \
      .pending_1      (inst.g_bank[1].u_ram.u_read.read_pending_reg), \
      .code_0         (inst.g_bank[0].u_ram.u_read.code_reg), \
      .code_1         (inst.g_bank[1].u_ram.u_read.code_reg), \
      .rvalid_0       (inst.g_bank[0].u_ram.u_read.rvalid_reg), \
      .rvalid_1       (inst.g_bank[1].u_ram.u_read.rvalid_reg), \
      .decoded_0      (inst.g_bank[0].u_ram.u_read.rdata), \
      .decoded_1      (inst.g_bank[1].u_ram.u_read.rdata), \
      .flags_0        ({inst.g_bank[0].u_ram.u_read.code_corr, inst.g_bank[0].u_ram.u_read.code_uncorr}), \
      .flags_1        ({inst.g_bank[1].u_ram.u_read.code_corr, inst.g_bank[1].u_ram.u_read.code_uncorr}), \
      .since          (since), \
      .state_ok       (name``_state_ok), \
      .update_ok      (name``_update_ok) \
  );

  // Each run takes one path, so that the others stay out of its cone.
`ifndef ASG_ROWS_COVER
  generate
    if (`ASG_ROWS_PATH_INDEX == 0) begin : g_up
      `ASG_ROWS_PATH(up, u_up, 0, 16, vert_ahead_reg, p2_up)
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(0)) u_top_share (.clk(clk), .ok(top_ok));
      asg_sgm_rows_share #(.CHECKS(STATE_CHECKS), .LAYER(1)) u_state_share (.clk(clk), .ok(up_state_ok));
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(2)) u_update_share (.clk(clk), .ok(up_update_ok));
    end else if (`ASG_ROWS_PATH_INDEX == 1) begin : g_upleft
      `ASG_ROWS_PATH(upleft, u_upleft, -1, 16, diag_ahead_reg, p2_upleft)
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(0)) u_top_share (.clk(clk), .ok(top_ok));
      asg_sgm_rows_share #(.CHECKS(STATE_CHECKS), .LAYER(1)) u_state_share (.clk(clk), .ok(upleft_state_ok));
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(2)) u_update_share (.clk(clk), .ok(upleft_update_ok));
    end else begin : g_upright
      `ASG_ROWS_PATH(upright, u_upright, 1, 16, diag_ahead_reg, p2_upright)
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(0)) u_top_share (.clk(clk), .ok(top_ok));
      asg_sgm_rows_share #(.CHECKS(STATE_CHECKS), .LAYER(1)) u_state_share (.clk(clk), .ok(upright_state_ok));
      asg_sgm_rows_share #(.CHECKS(8), .LAYER(2)) u_update_share (.clk(clk), .ok(upright_update_ok));
    end
  endgenerate
`endif

  // REACHABILITY: an update from the row above on each path
  always @* begin
    if (live && advance && s4_real_reg && !job_clear) begin
      cover (u_up.uses_row_reg);
      cover (u_upleft.uses_row_reg);
      cover (u_upright.uses_row_reg);
    end
  end

endmodule

bind asg_sgm asg_sgm_rows_formal #(
    .LANES(LANES),
    .CNT_W(CNT_W),
    .X_W  (X_W),
    .Y_W  (Y_W)
) u_rows_formal (.*);
