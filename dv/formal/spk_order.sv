// Proof harness of asg_spk: pixels leave once and in raster order, behind a labeller held to its contract.
`include "asg_defs.vh"

// Instance of the delay store, emission and barrier inside asg_spk.
`define SPK_ROWS_SCOPE u_rows

// ABSTRACT LABELLER
// Stands in for asg_spk_label in the proofs of the unit. Its outputs are free
// (the script drives undriven wires with free values) and the assumptions
// below hold them to the contract that the unit relies on.
module asg_spk_label #(
    parameter MAX_WIDTH = 1024,
    parameter SPK_ROWS  = 16,
    parameter HELD      = SPK_ROWS + 4,
    parameter CW        = $clog2(MAX_WIDTH),
    parameter RW        = $clog2(HELD),
    parameter SLOT_W    = RW + CW,
    parameter ROW_CNT_W = 11
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_start,
    input  wire                      job_clear,
    input  wire [  `ASG_WIDTH_W-1:0] par_width,
    input  wire [ `ASG_HEIGHT_W-1:0] par_height,
    input  wire [               7:0] par_spk_size,
    input  wire [               7:0] par_spk_diff,
    input  wire                      pix_valid,
    output wire                      pix_ready,
    input  wire [   `ASG_DISP_W-1:0] pix_disp,
    output wire [     ROW_CNT_W-1:0] rows_labelled,
    output wire                      label_done,
    output wire                      reg_valid,
    input  wire                      reg_ready,
    output wire [        SLOT_W-1:0] reg_root,
    output wire [        SLOT_W-1:0] reg_tail_a,
    output wire [        SLOT_W-1:0] reg_head_b,
    output wire [        SLOT_W-1:0] reg_tail_b,
    output wire                      reg_has_b,
    output wire [               8:0] reg_area,
    output wire                      link_wen,
    output wire [        SLOT_W-1:0] link_waddr,
    output wire [        SLOT_W-1:0] link_wdata,
    output wire                      flag_valid,
    input  wire                      flag_ready,
    output wire [        SLOT_W-1:0] flag_slot,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_corr_cnt,
    output wire [`ASG_ECC_CNT_W-1:0] ecc_uncorr_cnt
);

  localparam X_W = CW + 1;
  localparam Y_W = 11;
  localparam REGION_W = 4 * SLOT_W + 10;
  localparam integer LAST_BANK = HELD - 1;
  localparam [RW-1:0] BANK_LAST = LAST_BANK[RW-1:0];
  localparam [ROW_CNT_W-1:0] REGION_ROWS = SPK_ROWS + 1;  // window of a region
  localparam [ROW_CNT_W-1:0] FLAG_ROWS = SPK_ROWS + 2;  // deadline of a flag
  localparam [ROW_CNT_W-1:0] FLAG_REACH = HELD - 1;  // rows a flag may lie behind the input

  wire [X_W-1:0] width = par_width[X_W-1:0];
  wire [Y_W-1:0] height = par_height[Y_W-1:0];
  wire clear = job_start || job_clear;
  wire ram_busy;  // RAM select summary, as the labeller keeps one

  // The row of a slot lies 1 to rows rows above the row of bank top, and
  // inside the job width.
  function automatic above;
    input [SLOT_W-1:0] slot;
    input [RW-1:0] top;
    input [ROW_CNT_W-1:0] rows;
    input [X_W-1:0] columns;
    reg [RW-1:0] bank;
    reg [ROW_CNT_W-1:0] distance;
    begin
      bank = slot[SLOT_W-1:CW];
      distance = (top >= bank) ? {{(ROW_CNT_W - RW) {1'b0}}, top - bank} :
                                 {{(ROW_CNT_W - RW) {1'b0}}, top} + HELD - {{(ROW_CNT_W - RW) {1'b0}}, bank};
      above = (bank <= BANK_LAST) && (distance != 0) && (distance <= rows) &&
              ({1'b0, slot[CW-1:0]} < columns);
    end
  endfunction

  reg first_cycle = 1'b1;

  // JOB, INPUT ROWS AND LABELLED ROWS
  reg                 active_reg;
  reg [      X_W-1:0] x_reg;
  reg [      Y_W-1:0] rows_in_reg;  // rows of pixels taken in full
  reg [       RW-1:0] in_bank_reg;  // bank of the row being taken
  reg [ROW_CNT_W-1:0] rows_past_reg;  // rows_labelled one cycle earlier
  reg [       RW-1:0] past_bank_reg;  // bank of that row
  reg                 done_seen_reg;
  wire                stepped = (rows_labelled != rows_past_reg);
  wire [RW-1:0] label_bank = !stepped ? past_bank_reg :
                             (past_bank_reg == BANK_LAST) ? {RW{1'b0}} : past_bank_reg + 1'b1;

  // A region handed over lies in the SPK_ROWS + 1 rows above the row under
  // labelling, one more in the cycle in which rows_labelled steps.
  wire [ROW_CNT_W-1:0] window_limit = REGION_ROWS + {{(ROW_CNT_W - 1) {1'b0}}, stepped};
  wire [ROW_CNT_W-1:0] window_rows = (rows_labelled < window_limit) ? rows_labelled : window_limit;

  // A flag lies in a row taken in full, at most HELD - 1 rows behind the input.
  wire [ROW_CNT_W-1:0] rows_in = {{(ROW_CNT_W - Y_W) {1'b0}}, rows_in_reg};
  wire [ROW_CNT_W-1:0] flag_reach = (rows_in < FLAG_REACH) ? rows_in : FLAG_REACH;
  wire [ROW_CNT_W-1:0] flag_back = (in_bank_reg >= flag_slot[SLOT_W-1:CW]) ?
      {{(ROW_CNT_W - RW) {1'b0}}, in_bank_reg - flag_slot[SLOT_W-1:CW]} :
      {{(ROW_CNT_W - RW) {1'b0}}, in_bank_reg} + HELD - {{(ROW_CNT_W - RW) {1'b0}}, flag_slot[SLOT_W-1:CW]};

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n || job_clear) begin
      active_reg <= 1'b0;
    end else if (job_start) begin
      active_reg <= 1'b1;
    end
    if (!rst_n || clear) begin
      x_reg         <= {X_W{1'b0}};
      rows_in_reg   <= {Y_W{1'b0}};
      in_bank_reg   <= {RW{1'b0}};
      rows_past_reg <= {ROW_CNT_W{1'b0}};
      past_bank_reg <= {RW{1'b0}};
      done_seen_reg <= 1'b0;
    end else begin
      if (pix_valid && pix_ready) begin
        x_reg <= (x_reg == width - 1'b1) ? {X_W{1'b0}} : x_reg + 1'b1;
        if (x_reg == width - 1'b1) begin
          rows_in_reg <= rows_in_reg + 1'b1;
          in_bank_reg <= (in_bank_reg == BANK_LAST) ? {RW{1'b0}} : in_bank_reg + 1'b1;
        end
      end
      rows_past_reg <= rows_labelled;
      past_bank_reg <= label_bank;
      if (label_done) begin
        done_seen_reg <= 1'b1;
      end
    end
  end

  // HANDSHAKES
  reg                 offer_wait_reg;
  reg  [REGION_W-1:0] offer_past_reg;
  reg                 flag_wait_reg;
  reg  [  SLOT_W-1:0] flag_past_reg;
  wire [REGION_W-1:0] offer_now = {
    reg_root, reg_tail_a, reg_head_b, reg_tail_b, reg_has_b, reg_area
  };

  always @(posedge clk) begin
    offer_wait_reg <= rst_n && !clear && active_reg && reg_valid && !reg_ready;
    offer_past_reg <= offer_now;
    flag_wait_reg  <= rst_n && !clear && active_reg && flag_valid && !flag_ready;
    flag_past_reg  <= flag_slot;
  end

  // CONTRACT
  always @* begin
    if (!first_cycle) begin
      assume ((ecc_corr_cnt <= 4'd11) && (ecc_uncorr_cnt <= 4'd11));
      if (offer_wait_reg) assume (reg_valid && (offer_now == offer_past_reg));
      if (flag_wait_reg) assume (flag_valid && (flag_slot == flag_past_reg));
      if (!active_reg) begin
        // no job: nothing taken, labelled, handed over, written, flagged or selected
        assume (!pix_ready && (rows_labelled == {ROW_CNT_W{1'b0}}) && !label_done);
        assume (!reg_valid && !link_wen && !flag_valid && !ram_busy);
      end else if (rst_n && !clear) begin
        // rows_labelled steps by one, at most to the rows taken and the extra row
        assume ((rows_labelled == rows_past_reg) || (rows_labelled == rows_past_reg + 1'b1));
        assume ((rows_labelled <= rows_in) ||
                ((rows_labelled == height + 1'b1) && (rows_in_reg == height)));
        // label_done stays, after the extra row and every region and flag
        if (label_done || done_seen_reg) begin
          assume (label_done && (rows_labelled == height + 1'b1));
          assume (!reg_valid && !flag_valid);
        end
        // regions: 1 to SPK_SIZE slots in labelled rows of the window, which
        // are rows taken in full (the extra row has no pixel)
        if (reg_valid) begin
          assume ((reg_area != 9'd0) && (reg_area <= {1'b0, par_spk_size}));
          assume (reg_has_b == (reg_area > 9'd1));
          assume (above(reg_root, label_bank, window_rows, width) &&
                  above(reg_root, in_bank_reg, flag_reach, width));
          assume (above(reg_tail_a, label_bank, window_rows, width) &&
                  above(reg_tail_a, in_bank_reg, flag_reach, width));
          if (reg_has_b) begin
            assume (above(reg_head_b, label_bank, window_rows, width) &&
                    above(reg_head_b, in_bank_reg, flag_reach, width));
            assume (above(reg_tail_b, label_bank, window_rows, width) &&
                    above(reg_tail_b, in_bank_reg, flag_reach, width));
          end
        end
        // flags: a slot of a row r taken in full, before rows_labelled reaches
        // r + SPK_ROWS + 2
        if (flag_valid) begin
          assume (above(flag_slot, in_bank_reg, flag_reach, width));
          assume (rows_labelled + flag_back < rows_in + FLAG_ROWS);
        end
      end
    end
  end

endmodule

// UNIT HARNESS
module asg_spk_formal #(
    parameter MAX_WIDTH = 16,
    parameter SPK_ROWS  = 4,
    parameter HELD      = SPK_ROWS + 4,
    parameter ROW_W     = $clog2(HELD),
    parameter COL_W     = $clog2(MAX_WIDTH),
    parameter SLOT_W    = ROW_W + COL_W,
    parameter X_W       = COL_W + 1
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     job_start,
    input wire                     job_clear,
    input wire [ `ASG_WIDTH_W-1:0] par_width,
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    input wire [              7:0] par_spk_size,
    input wire [              7:0] par_spk_diff,
    input wire                     s_in_valid,
    input wire                     s_in_ready,
    input wire [  `ASG_DISP_W-1:0] s_in_disp,
    input wire [  `ASG_CONF_W-1:0] s_in_conf,
    input wire                     s_in_eol,
    input wire                     s_in_eof,
    input wire                     m_out_valid,
    input wire                     m_out_ready,
    input wire [  `ASG_DISP_W-1:0] m_out_disp,
    input wire [  `ASG_CONF_W-1:0] m_out_conf,
    input wire                     m_out_eol,
    input wire                     m_out_eof,
    input wire                     clear,
    input wire [             10:0] rows_labelled,
    input wire                     label_done,
    input wire                     reg_valid,
    input wire                     reg_ready,
    input wire                     walk_ren,
    input wire [       SLOT_W-1:0] walk_rdata,
    input wire                     walk_uncorr,
    input wire                     walk_done
);

  localparam Y_W = 11;
  localparam POS_W = Y_W + COL_W;  // {row, column}, as the width is MAX_WIDTH
  localparam IN_W = `ASG_DISP_W + `ASG_CONF_W + 2;
  localparam PAR_W = `ASG_WIDTH_W + `ASG_HEIGHT_W + 16;
  localparam EOL_BIT = `ASG_DISP_W + `ASG_CONF_W;
  localparam LEAVE_ROWS = SPK_ROWS + 2;
  localparam [POS_W-1:0] HELD_PIXELS = HELD * MAX_WIDTH;

  reg first_cycle = 1'b1;
  wire live = rst_n && !clear;

  // UNIT STATE
  wire               bypass = `SPK_ROWS_SCOPE.bypass;
  wire [    X_W-1:0] width = `SPK_ROWS_SCOPE.width;
  wire [    Y_W-1:0] height = `SPK_ROWS_SCOPE.height;
  wire [    X_W-1:0] last_x_reg = `SPK_ROWS_SCOPE.last_x_reg;
  wire [    Y_W-1:0] last_y_reg = `SPK_ROWS_SCOPE.last_y_reg;
  wire [    Y_W-1:0] height_reg = `SPK_ROWS_SCOPE.height_reg;
  wire [    X_W-1:0] in_x_reg = `SPK_ROWS_SCOPE.in_x_reg;
  wire [    Y_W-1:0] in_y_reg = `SPK_ROWS_SCOPE.in_y_reg;
  wire [  ROW_W-1:0] in_bank_reg = `SPK_ROWS_SCOPE.in_bank_reg;
  wire [    X_W-1:0] em_x_reg = `SPK_ROWS_SCOPE.em_x_reg;
  wire [    Y_W-1:0] em_y_reg = `SPK_ROWS_SCOPE.em_y_reg;
  wire [  ROW_W-1:0] em_bank_reg = `SPK_ROWS_SCOPE.em_bank_reg;
  wire [        1:0] em_valid_reg = `SPK_ROWS_SCOPE.em_valid_reg;
  wire [        1:0] em_eol_reg = `SPK_ROWS_SCOPE.em_eol_reg;
  wire [        1:0] em_eof_reg = `SPK_ROWS_SCOPE.em_eof_reg;
  wire               take_in = `SPK_ROWS_SCOPE.take_in;
  wire               em_read = `SPK_ROWS_SCOPE.em_read;
  wire [        1:0] flag_state_reg = `SPK_ROWS_SCOPE.flag_state_reg;
  wire [ SLOT_W-1:0] flag_slot_reg = `SPK_ROWS_SCOPE.flag_slot_reg;
  wire               flag_read = `SPK_ROWS_SCOPE.flag_read;
  wire               flag_write = `SPK_ROWS_SCOPE.flag_write;
  wire [  ROW_W-1:0] flag_bank = `SPK_ROWS_SCOPE.flag_bank;
  wire [       10:0] rows_seen_reg = `SPK_ROWS_SCOPE.rows_seen_reg;
  wire [    Y_W-1:0] rows_released_reg = `SPK_ROWS_SCOPE.rows_released_reg;
  wire               release_all_reg = `SPK_ROWS_SCOPE.release_all_reg;
  wire               latched_reg = `SPK_ROWS_SCOPE.latched_reg;
  wire [ SLOT_W+1:0] regions_taken_reg = `SPK_ROWS_SCOPE.regions_taken_reg;
  wire [ SLOT_W+1:0] walks_done_reg = `SPK_ROWS_SCOPE.walks_done_reg;
  wire [        2:0] out_count = `SPK_ROWS_SCOPE.u_out.count_reg;
  wire [        1:0] out_rd_ptr = `SPK_ROWS_SCOPE.u_out.rd_ptr_reg;
  wire [        1:0] out_wr_ptr = `SPK_ROWS_SCOPE.u_out.wr_ptr_reg;
  wire [        2:0] barrier_count = `SPK_ROWS_SCOPE.u_barrier.count_reg;

  // RAM ports of every bank
  wire [   HELD-1:0] store_en;
  wire [   HELD-1:0] store_we;
  wire [   HELD-1:0] mark_en;
  wire [   HELD-1:0] mark_we;
  wire [   HELD-1:0] link_en;
  wire [HELD*COL_W-1:0] store_addr;
  wire [HELD*COL_W-1:0] mark_addr;
  wire [HELD*(`ASG_DISP_W+`ASG_CONF_W)-1:0] store_wdata;

  genvar bank;
  generate
    for (bank = 0; bank < HELD; bank = bank + 1) begin : g_ports
      assign store_en[bank] = `SPK_ROWS_SCOPE.g_bank[bank].store_en;
      assign store_we[bank] = `SPK_ROWS_SCOPE.g_bank[bank].store_we;
      assign store_addr[bank*COL_W+:COL_W] = `SPK_ROWS_SCOPE.g_bank[bank].store_addr;
      assign store_wdata[bank*(`ASG_DISP_W+`ASG_CONF_W)+:`ASG_DISP_W+`ASG_CONF_W] =
          `SPK_ROWS_SCOPE.g_bank[bank].store_wdata;
      assign mark_en[bank] = `SPK_ROWS_SCOPE.g_bank[bank].mark_en;
      assign mark_we[bank] = `SPK_ROWS_SCOPE.g_bank[bank].mark_we;
      assign mark_addr[bank*COL_W+:COL_W] = `SPK_ROWS_SCOPE.g_bank[bank].mark_addr;
      assign link_en[bank] = `SPK_ROWS_SCOPE.g_bank[bank].link_en;
    end
  endgenerate

  wire ram_select = (|store_en) || (|mark_en) || (|link_en) || u_label.ram_busy;

  // JOB CONTROL AND PARAMETERS
  // A job runs from job_start to job_clear or a reset. The parameters are
  // held from job_start to job_clear, and the width is the proof build's.
  reg              job_on_reg;
  reg  [PAR_W-1:0] par_past_reg;
  wire [PAR_W-1:0] par_now = {par_width, par_height, par_spk_size, par_spk_diff};

  always @(posedge clk) begin
    first_cycle  <= 1'b0;
    par_past_reg <= par_now;
    if (!rst_n || job_clear) begin
      job_on_reg <= 1'b0;
    end else if (job_start) begin
      job_on_reg <= 1'b1;
    end
  end

  always @* begin
    if (first_cycle) assume (!rst_n);
    if (!rst_n) assume (!job_start && !job_clear);
    assume (!(job_start && job_clear));
    if (job_start) assume (!job_on_reg);
    if (job_on_reg) assume (par_now == par_past_reg);
    if (job_start || job_on_reg) begin
      assume (par_width == MAX_WIDTH);
      assume ((par_height != 16'd0) && (par_height <= `ASG_HEIGHT_MAX));
    end
  end

  // INPUT STREAM
  // Pixels come only during a job, each held with its payload until taken.
  reg             in_wait_reg;
  reg  [IN_W-1:0] in_past_reg;
  wire [IN_W-1:0] in_now = {s_in_disp, s_in_conf, s_in_eol, s_in_eof};

  always @(posedge clk) begin
    in_wait_reg <= rst_n && job_on_reg && !job_clear && s_in_valid && !s_in_ready;
    in_past_reg <= in_now;
  end

  always @* begin
    if (s_in_valid) assume (job_on_reg);
    if (in_wait_reg) assume (s_in_valid && (in_now == in_past_reg));
  end

  // REGION WINDOW AND LINK WORDS
  // A region handed over lies in the rows from walk_low_reg up to the row
  // before walk_top_reg, the row under labelling when it was taken or the
  // input row, whichever is lower (see the contract). Every clean link word
  // that the walker reads for the walk names a slot of the region under walk,
  // so it lies in the same rows. Reads still in flight when a walk ends are
  // dropped by the walker and left free here.
  reg  [      1:0] link_read_reg;
  reg  [  Y_W-1:0] walk_top_reg;
  reg  [  Y_W-1:0] walk_low_reg;
  reg  [  Y_W-1:0] past_rows_reg;  // rows_labelled one cycle earlier
  wire             walk_take = reg_valid && reg_ready;
  wire             label_step = (rows_labelled != past_rows_reg);
  wire [     10:0] window_limit = SPK_ROWS + 1 + label_step;
  wire [     10:0] window_rows = (rows_labelled < window_limit) ? rows_labelled : window_limit;

  always @(posedge clk) begin
    link_read_reg <= {link_read_reg[0] && !walk_done, walk_ren};
    past_rows_reg <= (!rst_n || clear) ? 11'd0 : rows_labelled;
    if (walk_take) begin
      walk_top_reg <= (rows_labelled < in_y_reg) ? rows_labelled : in_y_reg;
      walk_low_reg <= rows_labelled - window_rows;
    end
  end

  always @* begin
    if (link_read_reg[1] && !walk_uncorr)
      assume (in_walk(walk_rdata));
  end

  // POSITIONS
  // Output, input and emission positions count pixels in raster order.
  reg  [POS_W-1:0] out_pos_reg;
  wire [POS_W-1:0] in_pos = {in_y_reg, in_x_reg[COL_W-1:0]};
  wire [POS_W-1:0] em_pos = {em_y_reg, em_x_reg[COL_W-1:0]};
  wire [POS_W-1:0] frame_end = {height, {COL_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_pos_reg <= {POS_W{1'b0}};
    end else if (m_out_valid && m_out_ready && !bypass) begin
      out_pos_reg <= out_pos_reg + 1'b1;
    end
  end

  function automatic at_eol;
    input [POS_W-1:0] pos;
    at_eol = (pos[COL_W-1:0] == width[COL_W-1:0] - 1'b1);
  endfunction

  function automatic at_eof;
    input [POS_W-1:0] pos;
    at_eof = at_eol(pos) && (pos[POS_W-1:COL_W] == height - 1'b1);
  endfunction

  // bank of a row, as the rows held map to their banks
  function automatic [ROW_W-1:0] bank_of;
    input [Y_W-1:0] row;
    bank_of = row % HELD;
  endfunction

  // row of a slot, as the rows from emission on map to their banks
  function automatic [Y_W-1:0] row_of;
    input [SLOT_W-1:0] slot;
    reg [ROW_W-1:0] ahead;
    begin
      ahead = (slot[SLOT_W-1:COL_W] >= em_bank_reg) ? slot[SLOT_W-1:COL_W] - em_bank_reg :
                                                      slot[SLOT_W-1:COL_W] + HELD - em_bank_reg;
      row_of = em_y_reg + {{(Y_W - ROW_W) {1'b0}}, ahead};
    end
  endfunction

  // a slot of the rows and columns of the region under walk
  function automatic in_walk;
    input [SLOT_W-1:0] slot;
    in_walk = (slot[SLOT_W-1:COL_W] < HELD) && ({1'b0, slot[COL_W-1:0]} < width) &&
              (row_of(slot) >= walk_low_reg) && (row_of(slot) < walk_top_reg);
  endfunction

  // PROPERTIES
  wire [ROW_W-1:0] em_bank = em_bank_reg;
  wire [ROW_W-1:0] in_bank = in_bank_reg;

  always @* begin
    if (!first_cycle) begin
      // each pixel once, in raster order, and nothing after the last
      if (m_out_valid && !bypass) begin
        assert (out_pos_reg < frame_end);
        assert (m_out_eol == at_eol(out_pos_reg));
        assert (m_out_eof == at_eof(out_pos_reg));
      end
      // the input writes the store and mark words of its position's slot,
      // only once the pixel held there before has been read
      if (take_in) begin
        assert (in_bank == bank_of(in_y_reg));
        assert (store_en[in_bank] && store_we[in_bank] &&
                (store_addr[in_bank*COL_W+:COL_W] == in_x_reg[COL_W-1:0]));
        assert (store_wdata[in_bank*(`ASG_DISP_W+`ASG_CONF_W)+:`ASG_DISP_W+`ASG_CONF_W] ==
                {s_in_conf, s_in_disp});
        assert (mark_en[in_bank] && mark_we[in_bank] &&
                (mark_addr[in_bank*COL_W+:COL_W] == in_x_reg[COL_W-1:0]));
        assert ((in_pos < HELD_PIXELS) || (in_pos - HELD_PIXELS < em_pos));
      end
      // emission reads the store word of its position's slot, once the input
      // has written it
      if (em_read) begin
        assert (em_pos < in_pos);
        assert (em_bank == bank_of(em_y_reg));
        assert (store_en[em_bank] && !store_we[em_bank] &&
                (store_addr[em_bank*COL_W+:COL_W] == em_x_reg[COL_W-1:0]));
      end
      // a flag write-back never shares a store bank with the input or emission
      if (live && (flag_read || flag_write)) begin
        assert (!(take_in && (flag_bank == in_bank)) && !(em_read && (flag_bank == em_bank)));
      end
      // nothing leaves and no RAM is selected from job_clear to job_start
      if (!job_on_reg) assert (!m_out_valid && !ram_select);
      // the bypass passes the stream unchanged and selects no RAM
      if (bypass) begin
        assert ((m_out_valid == s_in_valid) && (s_in_ready == m_out_ready));
        assert ((m_out_disp == s_in_disp) && (m_out_conf == s_in_conf));
        assert ((m_out_eol == s_in_eol) && (m_out_eof == s_in_eof));
        assert (!ram_select);
      end
    end
  end

  // REACHABILITY
  // The cover run narrows the environment to one job of one row, started
  // after reset, with the filter on, a stream and an output that never stall
  // and no 0xFFFF on the input, so that an output of 0xFFFF with VALID set is
  // a removed pixel.
`ifdef SPK_FORMAL_COVER
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    if (job_start) started_reg <= 1'b1;
  end

  always @* begin
    if (!first_cycle) assume (rst_n && !job_clear);
    if (!first_cycle && !started_reg) assume (job_start);
    if (job_start || job_on_reg) assume ((par_height == 16'd1) && (par_spk_size != 8'd0));
    if (job_on_reg) assume (s_in_valid && m_out_ready);
    if (s_in_valid) assume (s_in_disp != `ASG_DISP_INVALID);
  end
`endif

  always @* begin
    if (!first_cycle && rst_n) begin
      cover (m_out_valid && m_out_ready && !bypass && (m_out_disp == `ASG_DISP_INVALID) &&
             m_out_conf[`ASG_CONF_VALID]);
    end
  end

  // INVARIANTS
  // Outside a filtered job every part is idle. Inside one, the job size
  // copies match the parameters, the banks follow the rows, the input leads
  // emission by at most the rows held, the rows released follow the rows
  // labelled, and the emission position runs ahead of the output position by
  // the pixels in flight and queued, each with the markers of its position.
  wire [2:0] in_flight = {2'b00, em_valid_reg[0]} + {2'b00, em_valid_reg[1]};
  wire [2:0] reserved = out_count + in_flight;
  wire [Y_W-1:0] flag_row = row_of(flag_slot_reg);
  wire walk_window = u_walk.walking_reg || u_walk.flag_valid_reg;
  wire [10:0] rows_pushed = (rows_seen_reg >= LEAVE_ROWS) ? rows_seen_reg - LEAVE_ROWS + 1'b1 : 11'd0;

  always @* begin : invariants
    integer i;
    reg [POS_W-1:0] pos;
    reg [1:0] index;
    reg [EOL_BIT+1:0] entry;
    if (!first_cycle) begin
      assert (u_label.active_reg == (job_on_reg && !bypass));
      if (!job_on_reg || bypass) begin
        assert ((in_x_reg == 0) && (in_y_reg == 0) && (in_bank_reg == 0));
        assert ((em_x_reg == 0) && (em_y_reg == 0) && (em_bank_reg == 0));
        assert ((em_valid_reg == 2'b00) && (out_count == 3'd0));
        assert ((rows_seen_reg == 0) && (rows_released_reg == 0) && !release_all_reg);
        assert (!latched_reg && (barrier_count == 0));
        assert ((regions_taken_reg == 0) && (walks_done_reg == 0));
        assert (flag_state_reg == 2'd0);
        assert (!u_walk.walking_reg && !u_walk.flag_valid_reg);
        assert (!u_walk.mark_valid_reg && (u_walk.read_valid_reg == 2'b00));
        assert ((u_walk.wr_ptr_reg == 0) && (u_walk.commit_ptr_reg == 0) &&
                (u_walk.rd_ptr_reg == 0));
      end
      if (job_on_reg) begin
        assert ((last_x_reg == width - 1'b1) && (last_y_reg == height - 1'b1) &&
                (height_reg == height));
      end
      assert ((in_x_reg < MAX_WIDTH) && (em_x_reg < MAX_WIDTH));
      assert ((in_bank == bank_of(in_y_reg)) && (em_bank == bank_of(em_y_reg)));
      assert ((u_label.x_reg == in_x_reg) && (u_label.rows_in_reg == in_y_reg) &&
              (u_label.in_bank_reg == in_bank_reg));
      assert ((em_pos <= in_pos) && (in_pos - em_pos <= HELD_PIXELS) && (in_y_reg <= height));

      // rows released
      assert (rows_seen_reg == u_label.rows_past_reg);
      if (live) assert (rows_seen_reg <= rows_labelled);
      assert ((barrier_count <= 3'd4) && (rows_released_reg <= rows_pushed));
      if (latched_reg) assert (barrier_count != 3'd0);
      assert (`SPK_ROWS_SCOPE.u_barrier.wr_ptr_reg ==
              `SPK_ROWS_SCOPE.u_barrier.rd_ptr_reg + barrier_count[1:0]);
      assert (rows_released_reg + barrier_count == rows_pushed);
      assert (em_y_reg <= rows_released_reg || release_all_reg);
      if (release_all_reg && live) assert (label_done);

      if ((em_x_reg != 0) && !release_all_reg) assert (em_y_reg < rows_released_reg);

      // a flag write-back under way is for a row taken in full that has not
      // been released
      if (flag_state_reg != 2'd0) begin
        assert ((flag_state_reg == 2'd1) || (flag_state_reg == 2'd2));
        assert ((flag_row < in_y_reg) && (flag_row >= rows_released_reg) && !release_all_reg);
      end

      // The region under walk, or whose damaged walk left a flag, lies in
      // labelled rows that have not been released. Every barrier entry of its
      // rows counts it, so none of them is latched before its walk ends, and
      // the flag keeps them from leaving until it is written back.
      assert ((past_rows_reg == rows_seen_reg) &&
              (u_label.past_bank_reg == bank_of(rows_seen_reg)));
      assert (regions_taken_reg == walks_done_reg + {{(SLOT_W + 1) {1'b0}}, u_walk.walking_reg});
      if (walk_window) begin
        assert ((walk_top_reg <= rows_seen_reg) && (walk_top_reg <= in_y_reg) &&
                (walk_low_reg >= rows_released_reg));
        assert ((walk_top_reg - walk_low_reg <= SPK_ROWS + 2) && !release_all_reg);
        if (u_walk.pend_valid_reg[0]) assert (in_walk(u_walk.pend_a_reg));
        if (u_walk.pend_valid_reg[1]) assert (in_walk(u_walk.pend_b_reg));
        if (u_walk.read_valid_reg[0]) assert (in_walk(u_walk.read_slot1_reg));
        if (u_walk.read_valid_reg[1]) assert (in_walk(u_walk.read_slot2_reg));
        if (u_walk.flag_valid_reg) assert (!u_walk.walking_reg && in_walk(u_walk.flag_slot_reg));
      end
      if (u_walk.walking_reg) begin
        if (latched_reg) assert (rows_released_reg < walk_low_reg);
        for (i = 0; i < 4; i = i + 1) begin
          index = `SPK_ROWS_SCOPE.u_barrier.rd_ptr_reg + i[1:0];
          if ((i < barrier_count) && (rows_released_reg + i[Y_W-1:0] >= walk_low_reg))
            assert (`SPK_ROWS_SCOPE.u_barrier.mem_reg[index] == regions_taken_reg);
        end
      end

      // output queue and emission pipeline
      assert (reserved <= 3'd4);
      assert (out_wr_ptr == out_rd_ptr + out_count[1:0]);
      assert ((em_pos <= frame_end) && (em_pos >= {{(POS_W - 3) {1'b0}}, reserved}));
      assert (em_pos == out_pos_reg + {{(POS_W - 3) {1'b0}}, reserved});
      for (i = 0; i < 4; i = i + 1) begin
        pos   = out_pos_reg + i[POS_W-1:0];
        index = out_rd_ptr + i[1:0];
        entry = `SPK_ROWS_SCOPE.u_out.mem_reg[index][EOL_BIT+1:0];
        if (i < out_count) assert ((entry[EOL_BIT] == at_eol(pos)) && (entry[EOL_BIT+1] == at_eof(pos)));
      end
      pos = out_pos_reg + {{(POS_W - 3) {1'b0}}, out_count};
      if (em_valid_reg[1]) assert ((em_eol_reg[1] == at_eol(pos)) && (em_eof_reg[1] == at_eof(pos)));
      pos = pos + {{(POS_W - 1) {1'b0}}, em_valid_reg[1]};
      if (em_valid_reg[0]) assert ((em_eol_reg[0] == at_eol(pos)) && (em_eof_reg[0] == at_eof(pos)));
    end
  end

endmodule

bind asg_spk asg_spk_formal #(
    .MAX_WIDTH(MAX_WIDTH),
    .SPK_ROWS (SPK_ROWS)
) u_formal (.*);
