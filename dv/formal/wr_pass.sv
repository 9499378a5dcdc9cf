// Proof harness of asg_wr over the passes of a stripe job: packers, pass order on AW, and the way to the bus.
`include "asg_defs.vh"

module asg_wr_pass_formal #(
    parameter MAX_WIDTH = 16
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     job_start,
    input wire                     job_stop,
    input wire                     job_clear,
    input wire [  `ASG_ADDR_W-1:0] par_disp_addr,
    input wire [  `ASG_ADDR_W-1:0] par_conf_addr,
    input wire [`ASG_STRIDE_W-1:0] par_disp_stride,
    input wire [`ASG_STRIDE_W-1:0] par_conf_stride,
    input wire [ `ASG_WIDTH_W-1:0] par_width,
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    input wire [   `ASG_COL_W-1:0] par_core_first,
    input wire [ `ASG_WIDTH_W-1:0] par_core_width,
    input wire                     s_out_valid,
    input wire                     s_out_ready,
    input wire [  `ASG_DISP_W-1:0] s_out_disp,
    input wire [  `ASG_CONF_W-1:0] s_out_conf,
    input wire                     m_axi_awvalid,
    input wire                     m_axi_awready,
    input wire [`ASG_AXI_ID_W-1:0] m_axi_bid,
    input wire [              1:0] m_axi_bresp,
    input wire                     m_axi_bvalid,
    input wire                     m_axi_bready,
    input wire                     wr_pass_done
);

  localparam ADDR_W = `ASG_ADDR_W;
  localparam BEAT_W = ADDR_W - 3;
  localparam X_W = $clog2(MAX_WIDTH) + 1;
  localparam PASS_W = 3;  // pass count, modulo 8
  localparam BURST_DEPTH = 8;
  localparam BURST_ENTRY_W = 1 + BEAT_W + 4;

  reg first_cycle = 1'b1;

  // JOB GEOMETRY
  // Strides and height are the job's, free in the first cycle and then held.
  // Each pass has free addresses, width and core, held while it takes pixels.
  wire [2*16+16-1:0] job_free;
  reg [15:0] disp_stride;
  reg [15:0] conf_stride;
  reg [15:0] job_height;

  always @(posedge clk) begin
    if (first_cycle) {disp_stride, conf_stride, job_height} <= job_free;
  end

  reg started;  // a pass started since reset
  reg pixels_on;  // the current pass takes pixels
  reg [PASS_W-1:0] pass_count;  // passes started, modulo 8
  reg [X_W-1:0] in_x;
  reg [15:0] in_y;
  reg [X_W-1:0] pass_width;
  reg [X_W-1:0] core_lo;
  reg [X_W-1:0] core_w;
  reg [ADDR_W-1:0] plane_addr[0:1];  // plane address of the pass

  wire out_take = s_out_valid && s_out_ready;
  wire out_eol = (in_x == pass_width - 1'b1);
  wire [X_W:0] core_end = {1'b0, core_lo} + {1'b0, core_w};
  wire in_core = (in_x >= core_lo) && ({1'b0, in_x} < core_end);
  wire core_eol = in_core && ({1'b0, in_x} == core_end - 1'b1);

  always @* begin
    if (first_cycle)
      assume (!rst_n);
      else assume (rst_n);
    assume (!job_stop && !job_clear);
    assume (!disp_stride[0]);
    assume ((disp_stride < 16'd256) && (conf_stride < 16'd256));
    assume ((job_height >= 16'd1) && (job_height <= `ASG_HEIGHT_MAX));
    if (job_start) begin
      assume (started ? wr_pass_done : 1'b1);
      assume ((par_width >= 16'd2) && (par_width <= MAX_WIDTH));
      assume ((par_core_width >= 16'd2) &&
              ({6'd0, par_core_first} + {1'b0, par_core_width} <= {1'b0, par_width}));
      assume (!par_disp_addr[0]);
      assume ((par_disp_addr < 32'd8192) && (par_conf_addr < 32'd8192));
      assume ((par_disp_stride == disp_stride) && (par_conf_stride == conf_stride));
      assume (par_height == job_height);
    end
  end

  reg [2*ADDR_W+2*16+3*16+11-1:0] par_past;
  wire [2*ADDR_W+2*16+3*16+11-1:0] par_now = {
    par_disp_addr,
    par_conf_addr,
    par_disp_stride,
    par_conf_stride,
    par_width,
    par_height,
    par_core_width,
    par_core_first
  };

  always @(posedge clk) begin
    par_past <= par_now;
  end

  always @* begin
    if (pixels_on && !job_start) assume (par_now == par_past);
  end

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n) begin
      started    <= 1'b0;
      pixels_on  <= 1'b0;
      pass_count <= 0;
      in_x       <= 0;
      in_y       <= 0;
      pass_width <= 0;
      core_lo    <= 0;
      core_w     <= 0;
    end else if (job_start) begin
      started    <= 1'b1;
      pixels_on  <= 1'b1;
      pass_count <= started ? pass_count + 1'b1 : pass_count;
      in_x       <= 0;
      in_y       <= 0;
      pass_width <= par_width[X_W-1:0];
      core_lo    <= par_core_first[X_W-1:0];
      core_w     <= par_core_width[X_W-1:0];
    end else if (out_take) begin
      if (out_eol) begin
        in_x <= 0;
        in_y <= in_y + 1'b1;
        if (in_y == job_height - 1'b1) pixels_on <= 1'b0;
      end else begin
        in_x <= in_x + 1'b1;
      end
    end
  end

  // PIXEL STREAM
  reg out_wait;
  reg [`ASG_DISP_W+`ASG_CONF_W-1:0] out_past;

  always @(posedge clk) begin
    out_wait <= rst_n && s_out_valid && !s_out_ready;
    out_past <= {s_out_disp, s_out_conf};
  end

  always @* begin
    if (out_wait) begin
      assume (s_out_valid);
      assume ({s_out_disp, s_out_conf} == out_past);
    end
  end

  // AWREADY and WREADY are free. The bus side run answers with OKAY B
  // responses only for an ID with a burst whose last W beat has been taken;
  // the other runs leave the B channel free.
  wire aw_take = m_axi_awvalid && m_axi_awready;

  // PLANE ROWS
  // Per plane, the start of the packers' row, which moves on by the stride at
  // the last core pixel of a row and to the plane address at job_start.
  reg [ADDR_W-1:0] row_addr[0:1];
  reg row_moved;
  wire core_take = out_take && pixels_on && in_core;

  always @(posedge clk) begin
    row_moved <= !rst_n || job_start || (core_take && core_eol);
    if (!rst_n) begin
      row_addr[0]   <= 0;
      row_addr[1]   <= 0;
      plane_addr[0] <= 0;
      plane_addr[1] <= 0;
    end else if (job_start) begin
      row_addr[0]   <= par_disp_addr;
      row_addr[1]   <= par_conf_addr;
      plane_addr[0] <= par_disp_addr;
      plane_addr[1] <= par_conf_addr;
    end else if (core_take && core_eol) begin
      row_addr[0] <= row_addr[0] + {16'd0, disp_stride};
      row_addr[1] <= row_addr[1] + {16'd0, conf_stride};
    end
  end

  // Core pixels of the packers' row already taken. Past the core the packers
  // are at the start of the next row.
  wire [X_W-1:0] core_taken = (in_x <= core_lo) ? {X_W{1'b0}} :
      ((in_x - core_lo >= core_w) ? {X_W{1'b0}} : in_x - core_lo);

  // rows the packers have finished in this pass
  wire [15:0] rows_moved = in_y + {15'd0, {1'b0, in_x} >= core_end};

  // WATCHED PIXEL
  // A pixel of choice (same column and row in every pass), free in the first
  // cycle and then held.
  wire [X_W+16-1:0] pick_free;
  reg [X_W-1:0] pick_x;
  reg [15:0] pick_y;
  reg pick_seen;
  reg [15:0] pick_disp;
  reg [7:0] pick_conf;

  always @(posedge clk) begin
    if (first_cycle) {pick_x, pick_y} <= pick_free;
    if (!rst_n || job_start) begin
      pick_seen <= 1'b0;
    end else if (core_take && (in_x == pick_x) && (in_y == pick_y)) begin
      pick_seen <= 1'b1;
      pick_disp <= s_out_disp;
      pick_conf <= s_out_conf;
    end
  end

  // PACKER CHECKS
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_plane
      localparam BYTES = (p == 0) ? 2 : 1;
      wire [ADDR_W-1:0] row = row_addr[p];
      wire [ADDR_W-1:0] stride = (p == 0) ? {16'd0, disp_stride} : {16'd0, conf_stride};
      wire [ADDR_W-1:0] row_end = row + BYTES * {{(ADDR_W - X_W) {1'b0}}, core_w};
      wire [ADDR_W-1:0] due = row + BYTES * {{(ADDR_W - X_W) {1'b0}}, core_taken};
      wire [ADDR_W-1:0] row_first = {row[ADDR_W-1:3], 3'b000};

      wire [ADDR_W-1:0] pack_row;
      wire [ADDR_W-1:0] pack_row_next;
      wire [2:0] pack_lane;
      wire [63:0] pack_data;
      wire [7:0] pack_strb;
      wire [BEAT_W-1:0] pack_beat;
      wire [BEAT_W-1:0] pack_first;
      wire [3:0] pack_count;
      wire [15:0] pack_stride;
      wire beat_push = asg_wr.beat_push[p];
      wire burst_push = asg_wr.burst_push[p];
      wire [7:0] push_strb = asg_wr.beat_entry[p*72+64+:8];
      wire [63:0] push_data = asg_wr.beat_entry[p*72+:64];
      wire [BURST_ENTRY_W-1:0] push_burst = asg_wr.burst_entry[p*BURST_ENTRY_W+:BURST_ENTRY_W];

      if (p == 0) begin : g_disp
        assign pack_row      = asg_wr.g_plane[0].g_disp.u_pack.row_reg;
        assign pack_row_next = asg_wr.g_plane[0].g_disp.u_pack.row_next_reg;
        assign pack_lane     = asg_wr.g_plane[0].g_disp.u_pack.lane_reg;
        assign pack_data     = asg_wr.g_plane[0].g_disp.u_pack.data_reg;
        assign pack_strb     = asg_wr.g_plane[0].g_disp.u_pack.strb_reg;
        assign pack_beat     = asg_wr.g_plane[0].g_disp.u_pack.beat_reg;
        assign pack_first    = asg_wr.g_plane[0].g_disp.u_pack.first_reg;
        assign pack_count    = asg_wr.g_plane[0].g_disp.u_pack.count_reg;
        assign pack_stride   = asg_wr.g_plane[0].g_disp.u_pack.stride_reg;
      end else begin : g_conf
        assign pack_row      = asg_wr.g_plane[1].g_conf.u_pack.row_reg;
        assign pack_row_next = asg_wr.g_plane[1].g_conf.u_pack.row_next_reg;
        assign pack_lane     = asg_wr.g_plane[1].g_conf.u_pack.lane_reg;
        assign pack_data     = asg_wr.g_plane[1].g_conf.u_pack.data_reg;
        assign pack_strb     = asg_wr.g_plane[1].g_conf.u_pack.strb_reg;
        assign pack_beat     = asg_wr.g_plane[1].g_conf.u_pack.beat_reg;
        assign pack_first    = asg_wr.g_plane[1].g_conf.u_pack.first_reg;
        assign pack_count    = asg_wr.g_plane[1].g_conf.u_pack.count_reg;
        assign pack_stride   = asg_wr.g_plane[1].g_conf.u_pack.stride_reg;
      end

      // Bytes of the beat at due that lie in the row, below lane hi.
      function automatic [7:0] row_mask(input [ADDR_W-1:0] beat_addr, input [3:0] hi);
        integer b;
        reg [ADDR_W-1:0] a;
        begin
          for (b = 0; b < 8; b = b + 1) begin
            a = beat_addr + b;
            row_mask[b] = (a >= row) && (a < row_end) && (b < hi);
          end
        end
      endfunction

      // The next burst of the plane starts at the next beat of the row, or
      // at the first beat of the next row.
      reg [BEAT_W-1:0] next_first;
      reg next_first_row;  // the next burst starts a row

      always @(posedge clk) begin
        if (!rst_n) begin
          next_first_row <= 1'b1;
        end else if (job_start) begin
          next_first_row <= 1'b1;
        end else if (burst_push) begin
          next_first_row <= core_eol;
          next_first <= pack_beat + 1'b1;
        end
      end

      wire [BEAT_W-1:0] expect_first = next_first_row ? row[ADDR_W-1:3] : next_first;

      // data of the watched pixel in a beat at beat_addr
      wire [ADDR_W-1:0] pick_addr = row + BYTES * {{(ADDR_W - X_W) {1'b0}}, pick_x - core_lo};
      wire pick_in_core = (pick_x >= core_lo) && ({1'b0, pick_x} < core_end);
      wire pick_now = core_take && (in_x == pick_x) && (in_y == pick_y);
      wire [15:0] pick_disp_now = pick_now ? s_out_disp : pick_disp;
      wire [7:0] pick_conf_now = pick_now ? s_out_conf : pick_conf;
      // taken, in the row and the beat being filled
      wire pick_held = pick_seen && (in_y == pick_y) && pick_in_core &&
          ((pick_x - core_lo) < core_taken);
      wire pick_pushed = (pick_seen || pick_now) && (in_y == pick_y) && pick_in_core;

      function automatic pick_ok(input [BEAT_W-1:0] beat_addr, input [63:0] data);
        reg [2:0] lane;
        begin
          lane = pick_addr[2:0];
          if (pick_addr[ADDR_W-1:3] != beat_addr) pick_ok = 1'b1;
          else if (p == 1) pick_ok = data[lane*8+:8] == pick_conf_now;
          else
            pick_ok = (lane != 3'd7) && (data[lane*8+:8] == pick_disp_now[7:0]) &&
              (data[(lane+3'd1)*8+:8] == pick_disp_now[15:8]);
        end
      endfunction

      reg [7:0] inv_ok;
      reg [5:0] prop_ok;

      always @* begin
        inv_ok  = 8'hFF;
        prop_ok = 6'h3F;
        if (rst_n && !started) begin
          inv_ok[0] = (pack_row == 0) && (pack_lane == 0) && (pack_strb == 0) && (pack_beat == 0) &&
              (pack_first == 0) && (pack_count == 0) && (row == 0);
        end
        if (rst_n && started) begin
          // packer position at the next byte due
          inv_ok[1] = (pack_row == row) && (pack_lane == due[2:0]) && (pack_beat == due[ADDR_W-1:3]);
          inv_ok[2] = pack_strb == row_mask({due[ADDR_W-1:3], 3'b000}, {1'b0, due[2:0]});
          // the open burst runs from its first beat to the beat being filled
          inv_ok[3] = (pack_first + pack_count == pack_beat) && (pack_count <= 4'd15) &&
              (pack_first[BEAT_W-1:9] == pack_beat[BEAT_W-1:9]) && (pack_first == expect_first) &&
              (pack_first >= row[ADDR_W-1:3]);
          inv_ok[4] = row_moved || (pack_row_next == pack_row + stride);
          inv_ok[5] = pack_stride == stride[15:0];
          inv_ok[6] = !pick_held || pick_ok(due[ADDR_W-1:3], pack_data);
          // addresses stay well below the top of the address space
          inv_ok[7] = (row < 32'd8192 + {rows_moved, 8'd0}) && (p != 0 || !row[0]);
        end
        if (rst_n && beat_push) begin
          // A beat leaves with exactly the core bytes of its row up to the
          // pixel just taken, and it leaves when full or at the end of the row.
          prop_ok[0] = core_take;
          prop_ok[1] = push_strb == row_mask({due[ADDR_W-1:3], 3'b000}, 4'd8);
          prop_ok[2] = !pick_pushed || pick_ok(due[ADDR_W-1:3], push_data);
        end
        if (rst_n && core_take && !beat_push) begin
          prop_ok[3] = !core_eol && (due[2:0] + BYTES < 8);
        end
        if (rst_n && burst_push) begin
          // A burst ends at its 16th beat, at a page end or at the row end,
          // and starts where the one before ended.
          prop_ok[4] = beat_push && (push_burst[BURST_ENTRY_W-2:4] == expect_first) &&
              (push_burst[3:0] == pack_count) && (expect_first + pack_count == due[ADDR_W-1:3]);
          prop_ok[5] = (pack_count == 4'd15) || (due[11:3] == 9'h1FF) || core_eol;
        end
        if (rst_n && beat_push && !burst_push) begin
          prop_ok[5] = (pack_count != 4'd15) && (due[11:3] != 9'h1FF) && !core_eol;
        end
      end
    end
  endgenerate

  // PIXEL COUNTERS
  reg [3:0] count_ok;

  always @* begin
    count_ok = 4'hF;
    if (rst_n && !started) begin
      count_ok[0] = !asg_wr.run_reg && !asg_wr.started_reg && !asg_wr.pass_tag_reg &&
          !asg_wr.aw_tag_reg && !asg_wr.pass_done_reg && (asg_wr.x_reg == 0) && (asg_wr.y_reg == 0) &&
          !pixels_on && (pass_count == 0) && (in_x == 0) && (in_y == 0) && !pick_seen;
    end
    if (rst_n && started) begin
      count_ok[1] = asg_wr.started_reg && (asg_wr.run_reg == pixels_on) &&
          (asg_wr.x_reg == in_x) && (asg_wr.y_reg == in_y) &&
          (asg_wr.x_last_reg == pass_width - 1'b1) && (asg_wr.y_last_reg == job_height - 1'b1) &&
          (asg_wr.core_lo_reg == core_lo) && (asg_wr.core_hi_reg == core_end[X_W-1:0] - 1'b1);
      count_ok[2] = (pass_width >= 2) && (pass_width <= MAX_WIDTH) && (core_w >= 2) &&
          (core_end <= {1'b0, pass_width}) && (in_x < pass_width) &&
          (pixels_on ? (in_y < job_height) : ((in_x == 0) && (in_y == job_height)));
      count_ok[3] = !row_moved || (in_x == 0) || (in_x == core_end[X_W-1:0]);
    end
  end

  // PASS ORDER ON AW
  // Each burst in a burst FIFO and in the AW register carries the pass count
  // at its push in a shadow.
  reg [PASS_W-1:0] burst_pass[0:1][0:BURST_DEPTH-1];
  reg [PASS_W-1:0] aw_pass;
  reg aw_plane_shadow;

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_shadow
      always @(posedge clk) begin
        if (asg_wr.g_plane[p].u_bursts.do_push) begin
          burst_pass[p][asg_wr.g_plane[p].u_bursts.wr_ptr_reg] <= pass_count;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (asg_wr.aw_load) begin
      aw_pass <= burst_pass[asg_wr.aw_plane][asg_wr.aw_plane ?
          asg_wr.g_plane[1].u_bursts.rd_ptr_reg : asg_wr.g_plane[0].u_bursts.rd_ptr_reg];
    end
  end

  // bursts of each FIFO slot
  wire [2:0] burst_rd[0:1];
  wire [2:0] burst_wr[0:1];
  wire [3:0] burst_count[0:1];
  assign burst_rd[0] = asg_wr.g_plane[0].u_bursts.rd_ptr_reg;
  assign burst_rd[1] = asg_wr.g_plane[1].u_bursts.rd_ptr_reg;
  assign burst_wr[0] = asg_wr.g_plane[0].u_bursts.wr_ptr_reg;
  assign burst_wr[1] = asg_wr.g_plane[1].u_bursts.wr_ptr_reg;
  assign burst_count[0] = asg_wr.g_plane[0].u_bursts.count_reg;
  assign burst_count[1] = asg_wr.g_plane[1].u_bursts.count_reg;

  wire [PASS_W-1:0] prev_pass = pass_count - 1'b1;
  wire old_left = asg_wr.aw_tag_reg != asg_wr.pass_tag_reg;

  reg [11:0] order_ok;
  reg [2:0] slot;
  reg [BURST_ENTRY_W-1:0] entry;
  reg [PASS_W-1:0] slot_pass;
  reg [PASS_W-1:0] last_pass;
  integer q;
  integer k;

  always @* begin
    order_ok = 12'hFFF;
    if (rst_n) begin
      order_ok[0] = (burst_count[0] <= BURST_DEPTH) && (burst_count[1] <= BURST_DEPTH) &&
          (burst_wr[0] == burst_rd[0] + burst_count[0][2:0]) &&
          (burst_wr[1] == burst_rd[1] + burst_count[1][2:0]);
      order_ok[1] = asg_wr.pass_tag_reg == pass_count[0];
      // the AW tag names the oldest pass with a burst waiting
      order_ok[2] = !old_left || (started && (asg_wr.aw_tag_reg == prev_pass[0]));
      // the next pass starts only with every burst of this one on the way
      order_ok[8] = !asg_wr.pass_done_reg || !old_left;
      order_ok[11] = !asg_wr.pass_done_reg || (started && !pixels_on);
      // While a burst of the pass before waits on AW, no burst of the pass
      // has left its FIFO, so a pass whose packers are done still has its
      // last burst of each plane there. A burst two passes old on AW
      // therefore keeps the pass before in both FIFOs.
      order_ok[9] = !(started && (rows_moved == job_height) &&
                      (old_left || (asg_wr.aw_valid_reg && (aw_pass == prev_pass)))) ||
          ((burst_count[0] != 0) && (burst_pass[0][burst_wr[0]-1'b1] == pass_count) &&
           (burst_count[1] != 0) && (burst_pass[1][burst_wr[1]-1'b1] == pass_count));
      order_ok[10] = !(asg_wr.aw_valid_reg && (aw_pass == prev_pass - 1'b1)) ||
          (old_left && (burst_count[0] != 0) && (burst_pass[0][burst_rd[0]] == prev_pass) &&
           (burst_count[1] != 0) && (burst_pass[1][burst_rd[1]] == prev_pass));
      for (q = 0; q < 2; q = q + 1) begin
        last_pass = prev_pass;
        for (k = 0; k < BURST_DEPTH; k = k + 1) begin
          slot = burst_rd[q] + k[2:0];
          entry = (q == 0) ? asg_wr.g_plane[0].u_bursts.mem_reg[slot] :
              asg_wr.g_plane[1].u_bursts.mem_reg[slot];
          slot_pass = burst_pass[q][slot];
          if (k < burst_count[q]) begin
            // a waiting burst is of this pass or, while the old tag is left,
            // of the pass before, in pass order, and carries the parity of
            // its pass
            if (!((slot_pass == pass_count) || (old_left && (slot_pass == prev_pass)))) begin
              order_ok[3] = 1'b0;
            end
            if ((slot_pass != last_pass) && (slot_pass != pass_count)) order_ok[4] = 1'b0;
            if (entry[BURST_ENTRY_W-1] != slot_pass[0]) order_ok[5] = 1'b0;
            last_pass = slot_pass;
          end
        end
      end
      // The burst in the AW register can be two passes old, when AWREADY
      // stays low over a whole pass.
      order_ok[6] = !asg_wr.aw_valid_reg || (aw_pass == prev_pass) ||
          (aw_pass == prev_pass - 1'b1) || ((aw_pass == pass_count) && !old_left);
      // Pass order: while a burst of pass j is on AW, every burst waiting on
      // either plane is of pass j or later.
      if (asg_wr.aw_valid_reg) begin
        for (q = 0; q < 2; q = q + 1) begin
          for (k = 0; k < BURST_DEPTH; k = k + 1) begin
            slot = burst_rd[q] + k[2:0];
            slot_pass = burst_pass[q][slot] - aw_pass;
            if ((k < burst_count[q]) && (slot_pass > 3'd2)) order_ok[7] = 1'b0;
          end
        end
      end
    end
  end


  // BUS SIDE
  // Beats and bursts of each plane are numbered as the packers push them
  // (modulo 256). The bursts in the responder queue, the AW register and the
  // burst FIFO, and the open burst of the packer, each start at the number
  // of their first beat, one after the other, and the W beats of a plane go
  // out in number order. A watched beat and a watched burst of a watched
  // plane, free in the first cycle and then held, must leave with the data,
  // strobes, address and length they were pushed with.
  localparam QUEUE_DEPTH = 8;
  localparam Q_W = 1 + BEAT_W + 4 + 8 + 8;  // plane, first beat, length, start, number

  wire [1+8+8-1:0] watch_free;
  reg watch_plane;
  reg [7:0] watch_beat;
  reg [7:0] watch_burst;

  always @(posedge clk) begin
    if (first_cycle) {watch_plane, watch_beat, watch_burst} <= watch_free;
  end

  reg [7:0] beats_pushed[0:1];
  reg [7:0] beats_popped[0:1];
  reg [7:0] beats_sent[0:1];
  reg [7:0] bursts_pushed[0:1];
  reg [7:0] bursts_loaded[0:1];
  reg [7:0] bursts_issued[0:1];
  reg [7:0] slot_start[0:1][0:BURST_DEPTH-1];
  reg [7:0] aw_start;
  reg [71:0] watch_beat_data;
  reg [BEAT_W+4+8-1:0] watch_burst_data;  // first beat, length, start

  reg [Q_W-1:0] queue[0:QUEUE_DEPTH-1];
  reg [2:0] q_rd;
  reg [2:0] q_wr;
  reg [3:0] q_count;
  reg [3:0] beat_index;

  wire w_take_bus = asg_wr.m_axi_wvalid && asg_wr.m_axi_wready;
  wire w_end_bus = w_take_bus && asg_wr.m_axi_wlast;
  wire [Q_W-1:0] q_head = queue[q_rd];
  wire head_plane = q_head[Q_W-1];
  wire [3:0] head_len = q_head[19:16];
  wire [7:0] head_start = q_head[15:8];
  wire [7:0] head_number = q_head[7:0];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_count
      wire beat_in = asg_wr.g_plane[p].u_beats.do_push;
      wire beat_out = asg_wr.g_plane[p].u_beats.do_pop;
      wire burst_in = asg_wr.g_plane[p].u_bursts.do_push;
      wire burst_out = asg_wr.g_plane[p].u_bursts.do_pop;
      wire [3:0] push_len = asg_wr.burst_entry[p*BURST_ENTRY_W+:4];
      wire [7:0] push_start = beats_pushed[p] - {4'd0, push_len};

      always @(posedge clk) begin
        if (!rst_n) begin
          beats_pushed[p]  <= 0;
          beats_popped[p]  <= 0;
          beats_sent[p]    <= 0;
          bursts_pushed[p] <= 0;
          bursts_loaded[p] <= 0;
          bursts_issued[p] <= 0;
        end else begin
          if (beat_in) beats_pushed[p] <= beats_pushed[p] + 1'b1;
          if (beat_out) beats_popped[p] <= beats_popped[p] + 1'b1;
          if (w_take_bus && (head_plane == p)) beats_sent[p] <= beats_sent[p] + 1'b1;
          if (burst_in) bursts_pushed[p] <= bursts_pushed[p] + 1'b1;
          if (burst_out) bursts_loaded[p] <= bursts_loaded[p] + 1'b1;
          if (aw_take && (asg_wr.aw_plane_reg == p)) bursts_issued[p] <= bursts_issued[p] + 1'b1;
        end
        if (burst_in) slot_start[p][asg_wr.g_plane[p].u_bursts.wr_ptr_reg] <= push_start;
      end
    end
  endgenerate

  wire watch_beat_in = watch_plane ? g_count[1].beat_in : g_count[0].beat_in;
  wire watch_burst_in = watch_plane ? g_count[1].burst_in : g_count[0].burst_in;

  always @(posedge clk) begin
    if (watch_beat_in && (beats_pushed[watch_plane] == watch_beat)) begin
      watch_beat_data <= watch_plane ? asg_wr.beat_entry[72+:72] : asg_wr.beat_entry[0+:72];
    end
    if (watch_burst_in && (bursts_pushed[watch_plane] == watch_burst)) begin
      watch_burst_data <= watch_plane ?
          {asg_wr.burst_entry[BURST_ENTRY_W+:BURST_ENTRY_W-1], g_count[1].push_start} :
          {asg_wr.burst_entry[0+:BURST_ENTRY_W-1], g_count[0].push_start};
    end
  end

  always @(posedge clk) begin
    if (asg_wr.aw_load)
      aw_start <= slot_start[asg_wr.aw_plane][asg_wr.aw_plane ?
        asg_wr.g_plane[1].u_bursts.rd_ptr_reg : asg_wr.g_plane[0].u_bursts.rd_ptr_reg];
  end

  // responder queue: bursts on AW whose last W beat has not been taken
  always @(posedge clk) begin
    if (!rst_n) begin
      q_rd <= 0;
      q_wr <= 0;
      q_count <= 0;
      beat_index <= 0;
    end else begin
      if (aw_take) begin
        queue[q_wr] <= {
          asg_wr.aw_plane_reg,
          asg_wr.aw_beat_reg,
          asg_wr.aw_len_reg,
          aw_start,
          bursts_issued[asg_wr.aw_plane_reg]
        };
        q_wr <= q_wr + 1'b1;
      end
      if (w_end_bus) q_rd <= q_rd + 1'b1;
      q_count <= q_count + (aw_take ? 4'd1 : 4'd0) - (w_end_bus ? 4'd1 : 4'd0);
      if (w_take_bus) beat_index <= asg_wr.m_axi_wlast ? 4'd0 : beat_index + 1'b1;
    end
  end

  // responses
  reg [3:0] written[0:1];  // bursts with every W beat taken and no B yet
  wire b_take = m_axi_bvalid && m_axi_bready;

`ifdef WR_PASS_BUS
  always @* begin
    if (m_axi_bvalid) begin
      assume (m_axi_bid[`ASG_AXI_ID_W-1:1] == 0);
      assume (written[m_axi_bid[0]] != 0);
      assume (m_axi_bresp == `ASG_AXI_RESP_OKAY);
    end
  end
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      written[0] <= 4'd0;
      written[1] <= 4'd0;
    end else begin
      if (w_end_bus && !(b_take && (m_axi_bid[0] == head_plane))) begin
        written[head_plane] <= written[head_plane] + 1'b1;
      end
      if (b_take && !(w_end_bus && (m_axi_bid[0] == head_plane))) begin
        written[m_axi_bid[0]] <= written[m_axi_bid[0]] - 1'b1;
      end
    end
  end

  // bursts of each plane in the queue
  reg [4:0] queued[0:1];
  integer u;
  always @* begin
    queued[0] = 5'd0;
    queued[1] = 5'd0;
    for (u = 0; u < QUEUE_DEPTH; u = u + 1) begin
      if (u < q_count) begin
        if (queue[q_rd+u[2:0]][Q_W-1]) queued[1] = queued[1] + 1'b1;
        else queued[0] = queued[0] + 1'b1;
      end
    end
  end

  reg  [6:0] resp_ok;
  wire [4:0] outstanding = {1'b0, q_count} + {1'b0, written[0]} + {1'b0, written[1]};

  always @* begin
    resp_ok = 7'h7F;
    if (rst_n) begin
      resp_ok[0] = {1'b0, asg_wr.outst_reg} == outstanding + {4'd0, asg_wr.aw_valid_reg} +
          {4'd0, asg_wr.b_valid_reg};
      resp_ok[1] = (asg_wr.outst_reg <= 4'd8) && (written[0] <= 4'd8) && (written[1] <= 4'd8);
      resp_ok[2] = !asg_wr.b_valid_reg || ((asg_wr.b_id_reg[3:1] == 0) &&
          (asg_wr.b_resp_reg == `ASG_AXI_RESP_OKAY));
      resp_ok[3] = {1'b0, asg_wr.id_cnt_reg[3:0]} +
          {4'd0, asg_wr.aw_done_reg && !asg_wr.aw_done_plane_reg} ==
          {1'b0, written[0]} + queued[0] + {4'd0, asg_wr.b_valid_reg && !asg_wr.b_id_reg[0]};
      resp_ok[4] = {1'b0, asg_wr.id_cnt_reg[7:4]} +
          {4'd0, asg_wr.aw_done_reg && asg_wr.aw_done_plane_reg} ==
          {1'b0, written[1]} + queued[1] + {4'd0, asg_wr.b_valid_reg && asg_wr.b_id_reg[0]};
      resp_ok[5] = !asg_wr.aw_done_reg || ((q_count != 0) &&
          (queue[q_wr-1'b1][Q_W-1] == asg_wr.aw_done_plane_reg));
      resp_ok[6] = m_axi_bready || ((outstanding == 0) && !asg_wr.b_valid_reg);
    end
  end

  // W loader against the queue
  wire w_tail = asg_wr.w_valid_reg && asg_wr.w_last_reg;
  wire [2:0] active_slot = q_rd + {2'd0, w_tail};
  wire [Q_W-1:0] active_entry = queue[active_slot];

  reg [15:0] bus_ok;
  reg [7:0] expect_start;
  reg [7:0] chain_base;  // number of the first beat of the chain
  reg [7:0] expect_number;
  reg chain_ok[0:1];
  reg [Q_W-1:0] entry_q;
  reg [2:0] slot_q;
  reg [BURST_ENTRY_W-1:0] entry_b;
  integer c;
  integer m;

  always @* begin
    bus_ok = 16'hFFFF;
    chain_ok[0] = 1'b1;
    chain_ok[1] = 1'b1;
    if (rst_n) begin
      // queue, order FIFO and W loader
      bus_ok[0] = (q_count <= QUEUE_DEPTH) && (q_wr == q_rd + q_count[2:0]) &&
          (q_count == {3'd0, w_tail} + {3'd0, asg_wr.w_active_reg} + asg_wr.u_order.count_reg) &&
          (asg_wr.u_order.count_reg <= 4'd8) &&
          (asg_wr.u_order.wr_ptr_reg == asg_wr.u_order.rd_ptr_reg + asg_wr.u_order.count_reg[2:0]);
      for (m = 0; m < 8; m = m + 1) begin
        entry_q = queue[active_slot+{2'd0, asg_wr.w_active_reg}+m[2:0]];
        if ((m < asg_wr.u_order.count_reg) &&
            (asg_wr.u_order.mem_reg[asg_wr.u_order.rd_ptr_reg+m[2:0]] != {entry_q[Q_W-1], entry_q[19:16]})) begin
          bus_ok[1] = 1'b0;
        end
      end
      bus_ok[2] = !asg_wr.w_active_reg || ((active_entry[Q_W-1] == asg_wr.w_plane_reg) &&
          (active_entry[19:16] == asg_wr.w_len_reg) && (asg_wr.w_cnt_reg <= asg_wr.w_len_reg));
      bus_ok[3] = !asg_wr.w_valid_reg || (q_count != 0);
      bus_ok[4] = !w_tail || ((beat_index == head_len) &&
          (!asg_wr.w_active_reg || (asg_wr.w_cnt_reg == 0)));
      bus_ok[5] = !asg_wr.w_valid_reg || w_tail || (asg_wr.w_active_reg &&
          (asg_wr.w_cnt_reg == beat_index + 1'b1));
      bus_ok[6] = asg_wr.w_valid_reg || !asg_wr.w_active_reg || (asg_wr.w_cnt_reg == beat_index);
      bus_ok[7] = asg_wr.w_valid_reg || asg_wr.w_active_reg || (beat_index == 0);
      bus_ok[8] = (q_count == 0) ? (beat_index == 0) : (beat_index <= head_len);
      bus_ok[9] = !asg_wr.w_valid_reg || (asg_wr.w_last_reg == (beat_index == head_len));
      // beats of each plane
      for (c = 0; c < 2; c = c + 1) begin
        if ((c == 0 ? asg_wr.g_plane[0].u_beats.count_reg : asg_wr.g_plane[1].u_beats.count_reg) !=
            6'(beats_pushed[c] - beats_popped[c]) ||
            (beats_pushed[c] - beats_popped[c] > 8'd32)) begin
          bus_ok[10] = 1'b0;
        end
        if ((c == 0) ? (asg_wr.g_plane[0].u_beats.wr_ptr_reg != asg_wr.g_plane[0].u_beats.rd_ptr_reg +
                        asg_wr.g_plane[0].u_beats.count_reg[4:0]) :
            (asg_wr.g_plane[1].u_beats.wr_ptr_reg != asg_wr.g_plane[1].u_beats.rd_ptr_reg +
             asg_wr.g_plane[1].u_beats.count_reg[4:0])) begin
          bus_ok[15] = 1'b0;
        end
        if (beats_popped[c] != beats_sent[c] +
            {7'd0, asg_wr.w_valid_reg && (head_plane == c)}) begin
          bus_ok[11] = 1'b0;
        end
        if ((c == 0 ? asg_wr.g_plane[0].u_bursts.count_reg : asg_wr.g_plane[1].u_bursts.count_reg) !=
            4'(bursts_pushed[c] - bursts_loaded[c]) ||
            (bursts_pushed[c] - bursts_loaded[c] > 8'd8) ||
            (bursts_loaded[c] != bursts_issued[c] +
             {7'd0, asg_wr.aw_valid_reg && (asg_wr.aw_plane_reg == c)})) begin
          bus_ok[12] = 1'b0;
        end
        // Chain of the bursts of the plane from the queue to the packer. The
        // first starts at the next beat to go out, less those of it sent.
        expect_start = beats_sent[c] - (((q_count != 0) && (head_plane == c)) ? {4'd0, beat_index} : 8'd0);
        chain_base = expect_start;
        expect_number = bursts_issued[c] - {3'd0, queued[c]};
        for (m = 0; m < QUEUE_DEPTH; m = m + 1) begin
          entry_q = queue[q_rd+m[2:0]];
          if ((m < q_count) && (entry_q[Q_W-1] == c)) begin
            if (entry_q[15:8] != expect_start) chain_ok[c] = 1'b0;
            if (entry_q[7:0] != expect_number) chain_ok[c] = 1'b0;
            expect_number = expect_number + 1'b1;
            expect_start  = entry_q[15:8] + {4'd0, entry_q[19:16]} + 8'd1;
            // every beat of a burst on AW has been pushed
            if (expect_start - chain_base > beats_pushed[c] - chain_base) chain_ok[c] = 1'b0;
          end
        end
        if (asg_wr.aw_valid_reg && (asg_wr.aw_plane_reg == c)) begin
          if (aw_start != expect_start) chain_ok[c] = 1'b0;
          expect_start = aw_start + {4'd0, asg_wr.aw_len_reg} + 8'd1;
          if (expect_start - chain_base > beats_pushed[c] - chain_base) chain_ok[c] = 1'b0;
        end
        for (m = 0; m < BURST_DEPTH; m = m + 1) begin
          slot_q = burst_rd[c] + m[2:0];
          entry_b = (c == 0) ? asg_wr.g_plane[0].u_bursts.mem_reg[slot_q] :
              asg_wr.g_plane[1].u_bursts.mem_reg[slot_q];
          if (m < burst_count[c]) begin
            if (slot_start[c][slot_q] != expect_start) chain_ok[c] = 1'b0;
            expect_start = slot_start[c][slot_q] + {4'd0, entry_b[3:0]} + 8'd1;
            if (expect_start - chain_base > beats_pushed[c] - chain_base) chain_ok[c] = 1'b0;
          end
        end
        if (beats_pushed[c] - expect_start != {4'd0,
            (c == 0) ? g_plane[0].pack_count : g_plane[1].pack_count}) begin
          chain_ok[c] = 1'b0;
        end
      end
      bus_ok[13] = chain_ok[0] && chain_ok[1];
      // the loader takes the beats of its burst in order
      bus_ok[14] = !asg_wr.w_active_reg ||
          (beats_popped[asg_wr.w_plane_reg] == active_entry[15:8] + {4'd0, asg_wr.w_cnt_reg});
    end
  end

  // watched beat and burst where they are held
  wire [7:0] watch_beat_off = watch_beat - beats_popped[watch_plane];
  wire [7:0] watch_burst_off = watch_burst - bursts_loaded[watch_plane];
  wire [4:0] watch_beat_slot = (watch_plane ? asg_wr.g_plane[1].u_beats.rd_ptr_reg :
      asg_wr.g_plane[0].u_beats.rd_ptr_reg) + watch_beat_off[4:0];
  wire [71:0] watch_beat_held = watch_plane ? asg_wr.g_plane[1].u_beats.mem_reg[watch_beat_slot] :
      asg_wr.g_plane[0].u_beats.mem_reg[watch_beat_slot];
  wire [5:0] watch_beat_count = watch_plane ? asg_wr.g_plane[1].u_beats.count_reg :
      asg_wr.g_plane[0].u_beats.count_reg;
  wire [2:0] watch_burst_slot = burst_rd[watch_plane] + watch_burst_off[2:0];
  wire [BURST_ENTRY_W-1:0] watch_burst_held = watch_plane ?
      asg_wr.g_plane[1].u_bursts.mem_reg[watch_burst_slot] :
      asg_wr.g_plane[0].u_bursts.mem_reg[watch_burst_slot];

  reg [7:0] watch_ok;

  always @* begin
    watch_ok = 8'hFF;
    if (rst_n) begin
      watch_ok[0] = !(watch_beat_off < {2'd0, watch_beat_count}) ||
          (watch_beat_held == watch_beat_data);
      watch_ok[1] = !(asg_wr.w_valid_reg && (head_plane == watch_plane) &&
                      (beats_sent[watch_plane] == watch_beat)) ||
          ({asg_wr.w_strb_reg, asg_wr.w_data_reg} == watch_beat_data);
      watch_ok[2] = !(watch_burst_off < {4'd0, burst_count[watch_plane]}) ||
          ((watch_burst_held[BURST_ENTRY_W-2:0] == watch_burst_data[BEAT_W+4+8-1:8]) &&
           (slot_start[watch_plane][watch_burst_slot] == watch_burst_data[7:0]));
      watch_ok[3] = !(asg_wr.aw_valid_reg && (asg_wr.aw_plane_reg == watch_plane) &&
                      (bursts_issued[watch_plane] == watch_burst)) ||
          ({asg_wr.aw_beat_reg, asg_wr.aw_len_reg, aw_start} == watch_burst_data);
      for (m = 0; m < QUEUE_DEPTH; m = m + 1) begin
        entry_q = queue[q_rd+m[2:0]];
        if ((m < q_count) && (entry_q[Q_W-1] == watch_plane) && (entry_q[7:0] == watch_burst) &&
            (entry_q[Q_W-2:8] != watch_burst_data)) begin
          watch_ok[4] = 1'b0;
        end
      end
      // PROPERTIES
      // every W beat of the watched plane with the watched number carries the
      // beat pushed with that number
      if (w_take_bus && (head_plane == watch_plane) && (beats_sent[watch_plane] == watch_beat)) begin
        watch_ok[5] = {asg_wr.m_axi_wstrb, asg_wr.m_axi_wdata} == watch_beat_data;
      end
      // every AW of the watched plane with the watched number carries the
      // burst pushed with that number
      if (aw_take && (asg_wr.aw_plane_reg == watch_plane) && (bursts_issued[watch_plane] == watch_burst)) begin
        watch_ok[6] = {asg_wr.aw_beat_reg, asg_wr.aw_len_reg} == watch_burst_data[BEAT_W+4+8-1:8];
      end
      // a W beat is the next beat of its burst, WLAST on its last, and the
      // loader never takes a beat from an empty FIFO
      if (w_take_bus) begin
        watch_ok[7] = (q_count != 0) && (beats_sent[head_plane] == head_start + {4'd0, beat_index}) &&
            (asg_wr.m_axi_wlast == (beat_index == head_len));
      end
      if (asg_wr.w_take && ((asg_wr.w_plane_reg ? asg_wr.g_plane[1].u_beats.count_reg :
                             asg_wr.g_plane[0].u_beats.count_reg) == 0)) begin
        watch_ok[7] = 1'b0;
      end
    end
  end

  // CHECKS
  wire [15:0] inv_all = {g_plane[1].inv_ok, g_plane[0].inv_ok};
  wire [11:0] prop_all = {g_plane[1].prop_ok, g_plane[0].prop_ok};

  always @* begin
`ifdef WR_PASS_PACK
    assert (&inv_all);
    assert (&count_ok);
    assert (&prop_all);
`endif
`ifdef WR_PASS_BUS
    assume (&inv_all);
    assume (&count_ok);
    assume (&prop_all);
    assume (&order_ok);
    assert (&bus_ok);
    assert (&resp_ok);
    assert (&watch_ok);
`endif
`ifdef WR_PASS_ORDER
    assume (&inv_all);
    assume (&count_ok);
    assume (&prop_all);
    assert (&order_ok);
`endif
  end

  // REACHABILITY
  // A later pass pushes a beat at the address of the last beat of the pass
  // before (a seam inside a beat), and a burst of the third pass goes out.
  reg [BEAT_W-1:0] last_beat[0:1];
  reg [PASS_W-1:0] last_beat_pass[0:1];
  reg seam_seen[0:1];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_seam
      wire seam = g_plane[p].beat_push && (last_beat_pass[p] != pass_count) &&
          (last_beat[p] == g_plane[p].due[ADDR_W-1:3]);
      always @(posedge clk) begin
        if (!rst_n) begin
          last_beat_pass[p] <= 3'd7;
          seam_seen[p] <= 1'b0;
        end else if (g_plane[p].beat_push) begin
          last_beat[p] <= g_plane[p].due[ADDR_W-1:3];
          last_beat_pass[p] <= pass_count;
          if (seam) seam_seen[p] <= 1'b1;
        end
      end
    end
  endgenerate

  always @* begin
    if (rst_n) begin
      cover (seam_seen[0] && seam_seen[1] && (pass_count == 3'd2) && aw_take && (aw_pass == 3'd2));
    end
  end

`ifdef WR_PASS_COVER
  // Three passes of one row: cores [0, 3), [3, 5) and [5, 7) of a plane at
  // 0x100 and 0x201, so that both seams fall inside beats, with a stream and
  // a bus that never stall.
  always @* begin
    assume (job_height == 16'd1);
    assume ((disp_stride == 16'd32) && (conf_stride == 16'd16));
    assume (job_start == (rst_n && (started ? wr_pass_done : 1'b1) && (pass_count != 3'd2)) ||
            (rst_n && !started));
    if (job_start) begin
      if (!started) begin
        assume ((par_width == 16'd4) && (par_core_first == 11'd0) && (par_core_width == 16'd3));
        assume ((par_disp_addr == 32'h100) && (par_conf_addr == 32'h201));
      end else if (pass_count == 3'd0) begin
        assume ((par_width == 16'd4) && (par_core_first == 11'd1) && (par_core_width == 16'd2));
        assume ((par_disp_addr == 32'h106) && (par_conf_addr == 32'h204));
      end else begin
        assume ((par_width == 16'd3) && (par_core_first == 11'd1) && (par_core_width == 16'd2));
        assume ((par_disp_addr == 32'h10A) && (par_conf_addr == 32'h206));
      end
    end
    if (pixels_on) assume (s_out_valid);
    assume (m_axi_awready);
  end
`endif

endmodule

bind asg_wr asg_wr_pass_formal #(.MAX_WIDTH(MAX_WIDTH)) u_pass_formal (.*);
