// Bound checkers of the speckle filter: rows block, region handshake and walker.

module asg_spk_sva #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter HELD      = SPK_ROWS + 4,
    parameter ROW_W     = $clog2(HELD),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter X_W       = COL_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              bypass,
    input logic [   X_W-1:0] width,
    input logic [      10:0] height,
    input logic              s_in_valid,
    input logic              s_in_ready,
    input logic [      15:0] s_in_disp,
    input logic [       7:0] s_in_conf,
    input logic              s_in_eol,
    input logic              s_in_eof,
    input logic              m_out_valid,
    input logic              m_out_ready,
    input logic [      15:0] m_out_disp,
    input logic [       7:0] m_out_conf,
    input logic              m_out_eol,
    input logic              m_out_eof,
    input logic              ram_busy,
    input logic [   X_W-1:0] last_x_reg,
    // input and emission positions
    input logic [   X_W-1:0] in_x_reg,
    input logic [      10:0] in_y_reg,
    input logic [ ROW_W-1:0] in_bank_reg,
    input logic [   X_W-1:0] em_x_reg,
    input logic [      10:0] em_y_reg,
    input logic [ ROW_W-1:0] em_bank_reg,
    input logic              in_offer,
    input logic              pix_ready,
    input logic              take_in,
    input logic              in_row_end,
    input logic              em_read,
    input logic              out_empty,
    // labeller
    input logic [      10:0] rows_labelled,
    input logic              label_done,
    input logic              link_wen,
    input logic [SLOT_W-1:0] link_waddr,
    input logic              label_flag_valid,
    input logic              label_flag_ready,
    input logic [SLOT_W-1:0] label_flag_slot,
    input logic [       3:0] label_corr_cnt,
    input logic [       3:0] label_uncorr_cnt,
    // walker, flags and barrier
    input logic              walk_ren,
    input logic [SLOT_W-1:0] walk_raddr,
    input logic              walk_mark,
    input logic [SLOT_W-1:0] walk_mark_slot,
    input logic              walk_flag_valid,
    input logic              walk_flag_ready,
    input logic [SLOT_W-1:0] walk_flag_slot,
    input logic              flag_read,
    input logic              flag_write,
    input logic [ ROW_W-1:0] flag_bank,
    input logic [SLOT_W-1:0] flag_take_slot,
    input logic [SLOT_W-1:0] flag_slot_reg,
    input logic              barrier_push,
    input logic              barrier_pop,
    input logic              barrier_full,
    input logic [      10:0] rows_released_reg,
    input logic              release_all_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  wire live = rst_n && !clear;

  // HANDSHAKES
  a_in_stable :
  assert property (live && s_in_valid && !s_in_ready |=> s_in_valid && $stable(
      {s_in_disp, s_in_conf, s_in_eol, s_in_eof}
  ));

  a_out_stable :
  assert property (live && m_out_valid && !m_out_ready |=> m_out_valid && $stable(
      {m_out_disp, m_out_conf, m_out_eol, m_out_eof}
  ));

  a_pix_stable :
  assert property (live && in_offer && !pix_ready |=> in_offer && $stable(s_in_disp));

  a_label_flag_stable :
  assert property (live && label_flag_valid && !label_flag_ready |=> label_flag_valid && $stable(
      label_flag_slot
  ));

  a_walk_flag_stable :
  assert property (live && walk_flag_valid && !walk_flag_ready |=> walk_flag_valid && $stable(
      walk_flag_slot
  ));

  // BYPASS
  a_bypass_no_ram :
  assert property (bypass |-> !ram_busy);
  a_bypass_no_emission :
  assert property (bypass |-> out_empty && !em_read && !take_in);

  // JOB CONSTANTS
  // The last column closes every row of input and emission, so it is always a
  // column of the build.
  a_last_x_in_range :
  assert property (last_x_reg < X_W'(MAX_WIDTH));

  // INPUT MARKERS AGAINST THE OWN POSITION COUNT
  a_in_eol :
  assert property (take_in |-> s_in_eol == in_row_end);
  a_in_eof :
  assert property (take_in |-> s_in_eof == (in_row_end && in_y_reg == height - 1'b1));

  // ORDER AND COUNT OF THE OUTPUT
  // Each pixel leaves once, in raster order, and nothing follows the last.
  int out_x;
  int out_y;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_x <= 0;
      out_y <= 0;
    end else if (!bypass && m_out_valid && m_out_ready) begin
      out_x <= (out_x == int'(width) - 1) ? 0 : out_x + 1;
      if (out_x == int'(width) - 1) out_y <= out_y + 1;
    end
  end

  a_out_order :
  assert property (!bypass && m_out_valid |->
                   out_y < int'(height) && m_out_eol == (out_x == int'(width) - 1) &&
                   m_out_eof == (m_out_eol && out_y == int'(height) - 1));

  // emission never passes the input
  a_emission_behind_input :
  assert property (em_read |-> em_y_reg < in_y_reg);
  a_input_room :
  assert property (in_y_reg - em_y_reg <= HELD);

  // LABELLER PROGRESS
  a_rows_step :
  assert property (live && $past(
      live
  ) |-> rows_labelled == $past(
      rows_labelled
  ) || rows_labelled == $past(
      rows_labelled
  ) + 1'b1);
  a_rows_bound :
  assert property (rows_labelled <= in_y_reg ||
                   (rows_labelled == height + 1'b1 && in_y_reg == height));
  a_barrier_room :
  assert property (barrier_push |-> !barrier_full || barrier_pop);
  a_release_all :
  assert property (release_all_reg |-> label_done);

  // HELD ROWS
  // The row of a slot is the held row that maps to its bank. A mark or flag
  // may only go to a labelled row that has not started to leave. The emission
  // position is passed to the functions as arguments, because a signal that a
  // function reads by name is not sampled and would show the value after the
  // edge, when a row is released in the cycle of its last mark.
  typedef struct packed {
    logic [X_W-1:0]   x;
    logic [10:0]      y;
    logic [ROW_W-1:0] bank;
    logic [10:0]      released;
    logic             released_all;
  } emission_t;

  wire emission_t emission = '{
      x: em_x_reg,
      y: em_y_reg,
      bank: em_bank_reg,
      released: rows_released_reg,
      released_all: release_all_reg
  };

  function automatic int row_of(logic [ROW_W-1:0] bank, emission_t em);
    int distance = (int'(bank) - int'(em.bank) + HELD) % HELD;
    return int'(em.y) + distance;
  endfunction

  function automatic bit unreleased(int row, emission_t em);
    return row > int'(em.y) ||
           (row == int'(em.y) && em.x == '0 && !em.released_all &&
            int'(em.y) >= int'(em.released));
  endfunction

  a_mark_held :
  assert property (walk_mark |-> row_of(
      walk_mark_slot[SLOT_W-1:COL_W], emission
  ) < int'(rows_labelled) && unreleased(
      row_of(walk_mark_slot[SLOT_W-1:COL_W], emission), emission
  ));

  a_flag_held :
  assert property (flag_read |-> row_of(
      flag_take_slot[SLOT_W-1:COL_W], emission
  ) < int'(in_y_reg) && unreleased(
      row_of(flag_take_slot[SLOT_W-1:COL_W], emission), emission
  ));

  a_flag_write_held :
  assert property (flag_write |-> unreleased(
      row_of(flag_slot_reg[SLOT_W-1:COL_W], emission), emission
  ));

  // RAM ADDRESSES AND BANK PORTS
  a_in_column :
  assert property (take_in |-> in_x_reg < width);
  a_em_column :
  assert property (em_read |-> em_x_reg < width);
  a_banks :
  assert property (in_bank_reg < HELD && em_bank_reg < HELD);
  a_link_write_slot :
  assert property (link_wen |-> link_waddr[SLOT_W-1:COL_W] < HELD && link_waddr[COL_W-1:0] < width);
  a_link_read_slot :
  assert property (walk_ren |-> walk_raddr[SLOT_W-1:COL_W] < HELD && walk_raddr[COL_W-1:0] < width);
  a_mark_slot :
  assert property (walk_mark |-> walk_mark_slot[SLOT_W-1:COL_W] < HELD &&
                   walk_mark_slot[COL_W-1:0] < width);
  a_flag_slot :
  assert property (flag_read |-> flag_take_slot[SLOT_W-1:COL_W] < HELD &&
                   flag_take_slot[COL_W-1:0] < width);

  // at most one access a cycle in each bank of each RAM
  a_store_flag_port :
  assert property ((flag_read || flag_write) |->
                   !(take_in && flag_bank == in_bank_reg) && !(em_read && flag_bank == em_bank_reg));
  a_store_em_port :
  assert property (em_read && take_in |-> em_bank_reg != in_bank_reg);
  a_mark_port :
  assert property (walk_mark |->
                   !(take_in && walk_mark_slot[SLOT_W-1:COL_W] == in_bank_reg) &&
                   !(em_read && walk_mark_slot[SLOT_W-1:COL_W] == em_bank_reg));
  a_link_port :
  assert property (walk_ren && link_wen |->
                   walk_raddr[SLOT_W-1:COL_W] != link_waddr[SLOT_W-1:COL_W]);

  // SECDED COUNTS
  // The unit's own reads are at most four a cycle: emission (store and mark),
  // flag read and walker.
  a_count_room :
  assert property (label_corr_cnt <= 4'd11 && label_uncorr_cnt <= 4'd11);

endmodule

bind asg_spk_rows asg_spk_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_sva (.*);

// Completed regions from the labeller to the walker.
module asg_spk_region_sva #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter SLOT_W    = $clog2(SPK_ROWS + 4) + $clog2(MAX_WIDTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              reg_valid,
    input logic              reg_ready,
    input logic [SLOT_W-1:0] reg_root,
    input logic [SLOT_W-1:0] reg_tail_a,
    input logic [SLOT_W-1:0] reg_head_b,
    input logic [SLOT_W-1:0] reg_tail_b,
    input logic              reg_has_b,
    input logic [       8:0] reg_area,
    input logic [       7:0] par_spk_size,
    input logic              label_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  wire live = rst_n && !clear;

  a_reg_stable :
  assert property (live && reg_valid && !reg_ready |=> reg_valid && $stable(
      {reg_root, reg_tail_a, reg_head_b, reg_tail_b, reg_has_b, reg_area}
  ));

  a_region_area :
  assert property (reg_valid |-> reg_area != 9'd0 && reg_has_b == (reg_area > 9'd1));

  a_label_quiet_in_bypass :
  assert property (par_spk_size == 8'd0 |-> !label_busy);

endmodule

bind asg_spk asg_spk_region_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_region_sva (
    .*,
    .label_busy(u_label.ram_busy)
);

module asg_spk_walk_sva #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter ROW_W     = $clog2(SPK_ROWS + 4),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter COUNT_W   = SLOT_W + 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              take_region,
    input logic [SLOT_W-1:0] reg_tail_a,
    input logic [SLOT_W-1:0] reg_tail_b,
    input logic              reg_has_b,
    input logic [       8:0] reg_area,
    input logic              walking_reg,
    input logic              visit,
    input logic              pick,
    input logic [SLOT_W-1:0] visit_slot,
    input logic              visit_last,
    input logic              link_ren,
    input logic [SLOT_W-1:0] link_raddr,
    input logic              abandon,
    input logic              damaged,
    input logic              mark_wen,
    input logic [SLOT_W-1:0] mark_waddr,
    input logic               walk_done,
    input logic [COUNT_W-1:0] wr_ptr_reg,
    input logic [COUNT_W-1:0] commit_ptr_reg,
    input logic [COUNT_W-1:0] rd_ptr_reg,
    input logic              flag_valid,
    input logic [SLOT_W-1:0] flag_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // ADDRESS FIFO
  a_fifo_used :
  assert property (COUNT_W'(wr_ptr_reg - rd_ptr_reg) <= COUNT_W'(256));
  a_fifo_commit :
  assert property (COUNT_W'(commit_ptr_reg - rd_ptr_reg) <= COUNT_W'(wr_ptr_reg - rd_ptr_reg));
  a_walk_done :
  assert property (walk_done |-> walking_reg);

  // WALK
  // Shadow of the region under walk: its tails, the slots visited so far, and
  // the slots of committed walks still to be marked, in order.
  logic [SLOT_W-1:0] tail_a;
  logic [SLOT_W-1:0] tail_b;
  logic              has_b;
  int                area;
  bit                seen        [int];
  int                walk        [$];
  int                to_mark     [$];
  logic [SLOT_W-1:0] read_slot1;
  logic [SLOT_W-1:0] read_slot2;
  logic [SLOT_W-1:0] return_slot;
  int                on_list     [2];

  // The unit reset is a register of asg_pwr, which holds no known value
  // before the first edge, so that edge is not checked.
  bit                reset_known = 1'b0;

  always @(posedge clk) reset_known <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n || clear || !reset_known) begin
      seen.delete();
      walk.delete();
      to_mark.delete();
    end else begin
      read_slot1  <= link_raddr;
      read_slot2  <= read_slot1;
      return_slot <= read_slot2;
      if (take_region) begin
        tail_a <= reg_tail_a;
        tail_b <= reg_tail_b;
        has_b  <= reg_has_b;
        area   <= int'(reg_area);
        seen.delete();
        walk.delete();
        on_list[0] = 0;
        on_list[1] = 0;
      end
      if (visit) begin
        on_list[pick] = on_list[pick] + 1;
        if (seen.exists(int'(visit_slot))) begin
          $error("walker visits slot %h twice in one walk", visit_slot);
        end
        seen[int'(visit_slot)] = 1'b1;
        walk.push_back(int'(visit_slot));
        if (visit_last) begin
          if (walk.size() != area) begin
            $error("walk of %0d slots for a region of area %0d", walk.size(), area);
          end
          // The labeller keeps list A at most one slot longer or shorter than
          // list B, so that a walk takes one slot a cycle.
          if (on_list[0] - on_list[1] > 1 || on_list[1] - on_list[0] > 1) begin
            $error("walk of %0d slots on list A and %0d on list B", on_list[0], on_list[1]);
          end
          foreach (walk[i]) to_mark.push_back(walk[i]);
          walk.delete();
        end
      end
      if (abandon) begin
        walk.delete();
      end
      if (mark_wen) begin
        if (to_mark.size() == 0 || to_mark[0] != int'(mark_waddr)) begin
          $error("mark of slot %h, which no finished walk visited", mark_waddr);
        end else begin
          void'(to_mark.pop_front());
        end
      end
    end
  end

  // never past a tail: a tail's link word is stale
  a_no_read_of_tail :
  assert property (link_ren |-> (pick ? link_raddr != tail_b : link_raddr != tail_a));
  a_no_list_b :
  assert property (visit && walking_reg && !has_b |-> !pick);
  a_visit_in_walk :
  assert property (visit |-> walking_reg);

  // the flag names the slot whose link word was damaged
  a_flag_owner :
  assert property (damaged |=> flag_valid && flag_slot == return_slot);

endmodule

bind asg_spk_walk asg_spk_walk_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_sva (.*);

// ============================================================================
// PROVED PROPERTIES OF THE WALKER
// The walker proof of dv/formal (spk_walk) states these as immediate
// assertions over a watched slot. Here they are checked for every slot, over a
// shadow of the slots reached on the lists of the region under walk and a
// shadow FIFO of its visits.

module asg_spk_walk_list_sva #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter ROW_W     = $clog2(SPK_ROWS + 4),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter COUNT_W   = SLOT_W + 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               take_region,
    input logic [ SLOT_W-1:0] reg_root,
    input logic [ SLOT_W-1:0] reg_head_b,
    input logic               reg_has_b,
    input logic               link_ren,
    input logic [ SLOT_W-1:0] link_raddr,
    input logic [ SLOT_W-1:0] link_rdata,
    input logic               link_uncorr,
    input logic               visit,
    input logic [ SLOT_W-1:0] visit_slot,
    input logic               visit_last,
    input logic               abandon,
    input logic               mark_wen,
    input logic [ SLOT_W-1:0] mark_waddr,
    input logic               walk_done,
    input logic [COUNT_W-1:0] commit_count
);

  localparam int SLOTS = 2 ** SLOT_W;
  localparam int SHADOW_DEPTH = 512;  // a region and the one before it, at most 510 entries
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // SLOTS REACHED ON THE LISTS
  // The heads are reached when the region is taken, and a clean link word when
  // it returns for a read issued in the same walk. Each slot keeps the number
  // of the last walk that reached it, and the walks are numbered from 1 over
  // the whole run, so nothing is cleared between walks.
  int                 reached_in    [SLOTS];
  int                 walk_id = 0;
  logic               walk_live;
  logic [        1:0] read_live;
  int                 read_id       [2];
  logic               walk_damaged;
  logic [COUNT_W-1:0] start_count;
  logic               ended_damaged;

  wire arrival_clean = read_live[1] && (read_id[1] == walk_id) && walk_live && !link_uncorr;
  wire read_on_lists = (reached_in[link_raddr] == walk_id) ||
      (arrival_clean && (link_rdata == link_raddr));
  wire visit_on_lists = (reached_in[visit_slot] == walk_id) ||
      (arrival_clean && (link_rdata == visit_slot));

  always_ff @(posedge clk) begin
    read_id[0] <= walk_id;
    read_id[1] <= read_id[0];
    if (!rst_n || clear) begin
      walk_live     <= 1'b0;
      read_live     <= 2'b00;
      ended_damaged <= 1'b0;
    end else begin
      read_live <= {read_live[0], link_ren};
      if (arrival_clean) reached_in[link_rdata] <= walk_id;
      if (read_live[1] && (read_id[1] == walk_id) && walk_live && link_uncorr) walk_damaged <= 1'b1;
      ended_damaged <= 1'b0;
      if (take_region) begin
        reached_in[reg_root] <= walk_id + 1;
        if (reg_has_b) reached_in[reg_head_b] <= walk_id + 1;
        walk_live    <= 1'b1;
        walk_id      <= walk_id + 1;
        walk_damaged <= 1'b0;
        start_count  <= commit_count;
      end else if (walk_done) begin
        walk_live     <= 1'b0;
        ended_damaged <= walk_damaged || (read_live[1] && (read_id[1] == walk_id) && link_uncorr);
      end
    end
  end

  // SHADOW FIFO
  // One entry per visit with the slot and whether it was reached on the lists.
  // A clean walk commits its entries and an abandoned one drops them.
  logic [  SLOT_W:0] shadow      [SHADOW_DEPTH];
  logic [SHADOW_W-1:0] shadow_wr;
  logic [SHADOW_W-1:0] shadow_commit;
  logic [SHADOW_W-1:0] shadow_rd;

  wire mark_on_lists = (shadow_rd != shadow_commit) && (shadow[shadow_rd] == {1'b1, mark_waddr});

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow_wr     <= '0;
      shadow_commit <= '0;
      shadow_rd     <= '0;
    end else begin
      if (visit) begin
        shadow[shadow_wr] <= {visit_on_lists, visit_slot};
        shadow_wr         <= shadow_wr + 1'b1;
        if (visit_last) shadow_commit <= shadow_wr + 1'b1;
      end
      if (abandon) shadow_wr <= shadow_commit;
      if (mark_wen && (shadow_rd != shadow_commit)) shadow_rd <= shadow_rd + 1'b1;
    end
  end

  // a link read of the walk names a slot reached on the region's lists
  a_read_on_lists :
  assert property (link_ren |-> read_on_lists);

  // every mark names a slot reached on the lists of its own region, after a
  // clean walk of that region, in the order of the walk
  a_mark_on_lists :
  assert property (mark_wen |-> mark_on_lists);

  // a walk that met an uncorrectable link word commits nothing
  a_damaged_walk_commits_nothing :
  assert property (ended_damaged |-> commit_count == start_count);

endmodule

bind asg_spk_walk asg_spk_walk_list_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_list_sva (.*);

// ============================================================================
// PROVED PROPERTIES OF THE UNIT
// The unit proof of dv/formal (spk_order) states these as immediate
// assertions. The output order itself is a_out_order of asg_spk_sva.

module asg_spk_order_sva #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter HELD      = SPK_ROWS + 4,
    parameter ROW_W     = $clog2(HELD),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter X_W       = COL_W + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             job_start,
    input logic             job_clear,
    input logic             bypass,
    input logic [  X_W-1:0] width,
    input logic             s_in_valid,
    input logic             s_in_ready,
    input logic [     15:0] s_in_disp,
    input logic [      7:0] s_in_conf,
    input logic             s_in_eol,
    input logic             s_in_eof,
    input logic             m_out_valid,
    input logic             m_out_ready,
    input logic [     15:0] m_out_disp,
    input logic [      7:0] m_out_conf,
    input logic             m_out_eol,
    input logic             m_out_eof,
    input logic             ram_busy,
    input logic             take_in,
    input logic             em_read,
    input logic [  X_W-1:0] in_x_reg,
    input logic [     10:0] in_y_reg,
    input logic [ROW_W-1:0] in_bank_reg,
    input logic [  X_W-1:0] em_x_reg,
    input logic [     10:0] em_y_reg,
    input logic [ROW_W-1:0] em_bank_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // positions in raster order
  int in_pos;
  int em_pos;
  int held_pixels;

  assign in_pos      = int'(in_y_reg) * int'(width) + int'(in_x_reg);
  assign em_pos      = int'(em_y_reg) * int'(width) + int'(em_x_reg);
  assign held_pixels = HELD * int'(width);

  // BYPASS
  // Without a valid pixel the payload is compared with ===, because the unit
  // clock also runs in the unit reset cycle after power-up, before the median
  // has ever loaded it.
  wire [25:0] bypass_in = {s_in_disp, s_in_conf, s_in_eol, s_in_eof};
  wire [25:0] bypass_out = {m_out_disp, m_out_conf, m_out_eol, m_out_eof};

  a_bypass_stream :
  assert property (bypass |-> m_out_valid == s_in_valid && s_in_ready == m_out_ready &&
                   (s_in_valid ? bypass_out == bypass_in : bypass_out === bypass_in) &&
                   !ram_busy);

  // BETWEEN JOBS
  // From the cycle after job_clear or a reset until job_start, the filter path
  // sends nothing and no RAM is selected.
  logic quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) quiet <= 1'b1;
    else if (job_start) quiet <= 1'b0;
  end

  a_quiet_between_jobs :
  assert property (quiet |-> !ram_busy && (bypass || !m_out_valid));

  // SLOTS OF THE DELAY STORE
  // The input writes the slot of its position only once the pixel held there
  // before has been read, and emission reads a slot that its position's input
  // has written. Each position maps to the bank of its row.
  a_in_slot :
  assert property (take_in |-> int'(in_bank_reg) == int'(in_y_reg) % HELD &&
                   (in_pos < held_pixels || in_pos - held_pixels < em_pos));
  a_em_slot :
  assert property (em_read |-> int'(em_bank_reg) == int'(em_y_reg) % HELD && em_pos < in_pos);

endmodule

bind asg_spk_rows asg_spk_order_sva #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_order_sva (.*);
