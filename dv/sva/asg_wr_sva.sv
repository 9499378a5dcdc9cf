// Checker of the AXI write manager.
`include "asg_defs.vh"

module asg_wr_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         job_start,
    input wire         job_stop,
    input wire         job_clear,
    input wire [ 31:0] par_disp_addr,
    input wire [ 31:0] par_conf_addr,
    input wire [ 15:0] par_disp_stride,
    input wire [ 15:0] par_conf_stride,
    input wire [ 15:0] par_width,
    input wire [ 15:0] par_height,
    input wire [ 10:0] par_core_first,
    input wire [ 15:0] par_core_width,
    input wire         s_out_valid,
    input wire         s_out_ready,
    input wire [ 15:0] s_out_disp,
    input wire [  7:0] s_out_conf,
    input wire         s_out_eol,
    input wire         s_out_eof,
    input wire [  3:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_awlock,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire [  3:0] m_axi_awqos,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [ 63:0] m_axi_wdata,
    input wire [  7:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         wr_done,
    input wire         wr_pass_done,
    input wire         wr_idle,
    input wire         wr_resp,
    input wire         wr_bus_err,
    input wire         wr_prot_err,
    input wire         wr_removed,
    // internal state, connected by the bind
    input wire [  3:0] outst,
    input wire [  3:0] order_count,
    input wire         w_active,
    input wire [ 28:0] disp_first,
    input wire [ 28:0] disp_beat,
    input wire [  3:0] disp_count,
    input wire [ 28:0] conf_first,
    input wire [ 28:0] conf_beat,
    input wire [  3:0] conf_count,
    input wire [  1:0] beat_push,
    input wire [143:0] beat_entry,
    input wire [  1:0] burst_push,
    input wire [ 67:0] burst_entry,
    input wire         w_load,
    input wire         w_load_plane,
    input wire [  5:0] disp_beats,
    input wire [  5:0] conf_beats
);

  localparam OUTST_MAX = `ASG_AXI_OUTSTANDING;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [43:0] aw_payload = {m_axi_awid, m_axi_awaddr, m_axi_awlen};
  wire [72:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [25:0] in_payload = {s_out_disp, s_out_conf, s_out_eol, s_out_eof};
  wire in_wait = s_out_valid && !s_out_ready;

  // RESET
  // The outputs are registers, so each follows the reset level one edge later.
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);
  a_bready :
  assert property (disable iff (1'b0) rst_n |=> m_axi_bready);

  // HANDSHAKES
  // disable iff takes current values, so a rule that spans a reset edge also
  // excludes it in its antecedent. AWVALID and WVALID fall with rst_n in the
  // same cycle, and the upstream unit is cleared with the job.
  a_aw_hold :
  assert property (rst_n && m_axi_awvalid && !m_axi_awready |=> !rst_n || (m_axi_awvalid && $stable(
      aw_payload
  )));
  a_w_hold :
  assert property (rst_n && m_axi_wvalid && !m_axi_wready |=> !rst_n || (m_axi_wvalid && $stable(
      w_payload
  )));
  a_in_hold :
  assert property (rst_n && !job_clear && in_wait |=> s_out_valid && $stable(in_payload));

  // AW PAYLOAD
  a_aw_len :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15);
  a_aw_align :
  assert property (m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0);
  a_aw_page :
  assert property (m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:3]} + {2'b0, m_axi_awlen}) < 10'd512);
  a_aw_id :
  assert property (m_axi_awvalid |-> m_axi_awid <= 4'd1);
  a_aw_fixed :
  assert property (m_axi_awvalid |-> m_axi_awsize == `ASG_AXI_SIZE_8B && m_axi_awburst == `ASG_AXI_BURST_INCR &&
      !m_axi_awlock && m_axi_awcache == `ASG_AXI_CACHE && m_axi_awprot == `ASG_AXI_PROT &&
      m_axi_awqos == 4'd0);

  // STOP, OUTSTANDING, STATUS
  a_stop_no_new_aw :
  assert property (job_stop && (!m_axi_awvalid || m_axi_awready) |=> !m_axi_awvalid);
  a_outst_max :
  assert property (outst <= OUTST_MAX);
  a_done_idle :
  assert property (wr_done |-> wr_idle);
  // The job clears on the idle flag, so the registered flag must equal the
  // drained state in every cycle, never lag it.
  a_idle :
  assert property (wr_idle == (outst == 4'd0 && !w_active && !m_axi_wvalid && order_count == 4'd0));
  a_one_class :
  assert property (!(wr_bus_err && wr_prot_err));
  a_class_resp :
  assert property ((wr_bus_err || wr_prot_err) |-> wr_resp);
  a_disp_even :
  assert property (job_start |-> !par_disp_addr[0] && !par_disp_stride[0]);

  // W ORDER AND PACKERS
  // Bursts issued on AW whose last W beat is not yet taken are queued for W,
  // loading their beats, or waiting on their last beat.
  int w_open;
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      w_open <= 0;
    end else begin
      w_open <= w_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  a_w_open :
  assert property (w_open == int'(order_count) + int'(w_active) + int'(m_axi_wvalid && m_axi_wlast));
  a_disp_burst :
  assert property (disp_first <= disp_beat && disp_first[28:9] == disp_beat[28:9] &&
                   disp_beat - disp_first == 29'(disp_count));
  a_conf_burst :
  assert property (conf_first <= conf_beat && conf_first[28:9] == conf_beat[28:9] &&
                   conf_beat - conf_first == 29'(conf_count));
  c_done :
  cover property (wr_done);

  // PIXEL MARKERS
  int x;
  int y;
  always @(posedge clk) begin
    if (!rst_n || job_clear || job_start) begin
      x <= 0;
      y <= 0;
    end else if (s_out_valid && s_out_ready) begin
      a_eol :
      assert (s_out_eol == (x == int'(par_width) - 1))
      else $error("eol at x %0d", x);
      a_eof :
      assert (s_out_eof == (s_out_eol && y == int'(par_height) - 1))
      else $error("eof at x %0d y %0d", x, y);
      if (x == int'(par_width) - 1) begin
        x <= 0;
        y <= y + 1;
      end else begin
        x <= x + 1;
      end
    end
  end

  // PASS DONE
  bit aw_old;  // a burst of an earlier pass has not been issued
  bit removed_due;  // a removed core pixel was accepted at the last edge
  int pass_height;

  always @(posedge clk) begin
    if (job_start) pass_height <= int'(par_height);
  end

  a_pass_done_start :
  assert property (job_start |=> !wr_pass_done);
  a_pass_done_pixels :
  assert property (wr_pass_done |-> x == 0 && y == pass_height);
  // The last pixel of a pass raises it two cycles later, unless a burst of
  // the pass before has not been issued yet, and only the next pass or the
  // clear lowers it.
  a_pass_done_rise :
  assert property (rst_n && !job_clear && s_out_valid && s_out_ready && s_out_eof && !aw_old
                   ##1 !job_clear |=> wr_pass_done);
  a_pass_done_hold :
  assert property (wr_pass_done && !job_start && !job_clear |=> wr_pass_done);
  a_done_pass_done :
  assert property (wr_done |-> wr_pass_done);
  a_removed :
  assert property (wr_removed == removed_due);
  a_core_geometry :
  assert property (job_start |-> par_core_width != 0 &&
                   int'(par_core_first) + int'(par_core_width) <= int'(par_width));

  // BURSTS AND BYTES
  // Each plane is written pass by pass, and within a pass in ascending order,
  // row by row, every core byte of a row exactly once: the strobes of every
  // beat are one contiguous run that starts at the next byte due in the plane.
  // Two bursts can start at one address when a row ends and the next begins
  // inside the same beat, and so can the last burst of a row of one pass and
  // the first of the next pass at a seam. A cursor per plane follows AW and
  // another follows W through the passes started since the clear. Ends of rows
  // and bursts are formed in 33 bits, because a plane may end at 0xFFFFFFFF.
  typedef struct {
    bit [31:0] addr[2];
    bit [31:0] stride[2];
    bit [31:0] bytes[2];
    int        height;
  } pass_t;

  typedef struct {
    int pass;
    int row;
    int col;   // byte within the core of the row
  } cursor_t;

  typedef struct {
    bit        plane;
    bit [31:0] addr;
    int        len;
  } aw_t;

  pass_t passes[$];
  cursor_t w_cur[2];
  cursor_t aw_cur[2];
  aw_t aw_q[$];
  int w_index;
  bit beat_ok;  // every check of the last W beat held
  bit aw_ok;  // every check of the last AW held
  bit [7:0] due_byte[bit [32:0]];  // accepted bytes not yet written, by plane and address
  int pixel_x;
  int pixel_y;
  int core_lo;
  int core_hi;
  bit [31:0] last_aw[2];

  function automatic int first_one(bit [7:0] s);
    for (int b = 0; b < 8; b++) if (s[b]) return b;
    return 8;
  endfunction

  function automatic int count_ones(bit [7:0] s);
    int n = 0;
    for (int b = 0; b < 8; b++) n += s[b];
    return n;
  endfunction

  function automatic bit [31:0] row_addr(bit p, cursor_t c);
    return passes[c.pass].addr[p] + c.row * passes[c.pass].stride[p];
  endfunction

  function automatic cursor_t advance(bit p, cursor_t c, int n);
    c.col += n;
    if (c.col == int'(passes[c.pass].bytes[p])) begin
      c.col = 0;
      c.row++;
      if (c.row == passes[c.pass].height) begin
        c.row = 0;
        c.pass++;
      end
    end
    return c;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_q.delete();
      passes.delete();
      due_byte.delete();
      for (int p = 0; p < 2; p++) begin
        w_cur[p]  = '{0, 0, 0};
        aw_cur[p] = '{0, 0, 0};
      end
      w_index = 0;
      removed_due = 1'b0;
      beat_ok = 1'b1;
      aw_ok = 1'b1;
      aw_old = 1'b0;
    end else begin
      if (job_start) begin
        pass_t g;
        g.addr   = '{par_disp_addr, par_conf_addr};
        g.stride = '{32'(par_disp_stride), 32'(par_conf_stride)};
        g.bytes  = '{2 * 32'(par_core_width), 32'(par_core_width)};
        g.height = int'(par_height);
        passes.push_back(g);
        pixel_x = 0;
        pixel_y = 0;
        core_lo = int'(par_core_first);
        core_hi = int'(par_core_first) + int'(par_core_width);
      end

      // W beats follow the AW order.
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_q.size() == 0) begin
          a_w_after_aw :
          assert (0)
          else $error("W beat with no AW");
        end else begin
          aw_t        a;
          bit  [31:0] beat;
          bit  [31:0] due;
          bit  [32:0] row_stop;
          bit  [32:0] run_stop;
          int         lo;
          int         n;
          bit         p;
          a    = aw_q[0];
          p    = a.plane;
          beat = a.addr + 8 * w_index;
          lo   = first_one(m_axi_wstrb);
          n    = count_ones(m_axi_wstrb);
          beat_ok = w_cur[p].pass < passes.size();
          if (beat_ok) begin
            due = row_addr(p, w_cur[p]) + w_cur[p].col;
            row_stop = {1'b0, row_addr(p, w_cur[p])} + 33'(passes[w_cur[p].pass].bytes[p]);
            run_stop = {1'b0, beat} + 33'(lo + n);
            a_w_last :
            assert (m_axi_wlast == (w_index == a.len))
            else $error("WLAST %b at beat %0d of %0d", m_axi_wlast, w_index, a.len + 1);
            a_strb_run :
            assert (n != 0 && m_axi_wstrb == (((9'd1 << n) - 1) << lo))
            else $error("strobes %b not one run", m_axi_wstrb);
            a_strb_next :
            assert (beat + lo == due)
            else $error("plane %0d: byte %h written, %h due", p, beat + lo, due);
            a_strb_end :
            assert (lo + n == 8 || run_stop == row_stop)
            else $error("plane %0d: run ends at %h inside the row", p, run_stop);
            // A burst is cut short only at the end of its row or of a 4 KiB page.
            a_burst_full :
            assert (w_index != a.len || a.len == 15 || run_stop == row_stop ||
                    beat[11:3] == 9'h1FF)
            else $error("plane %0d: burst of %0d beats ends at %h", p, a.len + 1, beat);
            beat_ok = (n != 0) && (m_axi_wstrb == (((9'd1 << n) - 1) << lo)) &&
                (beat + lo == due) && ((lo + n == 8) || (run_stop == row_stop)) &&
                (m_axi_wlast == (w_index == a.len));
            // every strobed byte carries the pixel accepted for it, once
            for (int b = 0; b < 8; b++) begin
              bit [32:0] key;
              key = {p, beat + 32'(b)};
              if (m_axi_wstrb[b]) begin
                if (!due_byte.exists(key) || (due_byte[key] != m_axi_wdata[b*8+:8])) begin
                  beat_ok = 1'b0;
                end else begin
                  due_byte.delete(key);
                end
              end
            end
            if (beat_ok) w_cur[p] = advance(p, w_cur[p], n);
          end else begin
            a_w_pass :
            assert (0)
            else $error("plane %0d: W beat after every pass was written", p);
          end
          if (w_index == a.len) begin
            void'(aw_q.pop_front());
            w_index = 0;
          end else begin
            w_index++;
          end
        end
      end

      removed_due = 1'b0;
      if (s_out_valid && s_out_ready) begin
        if (pixel_x >= core_lo && pixel_x < core_hi) begin
          bit [31:0] disp_byte;
          bit [31:0] conf_byte;
          removed_due = (s_out_disp == 16'hFFFF) && s_out_conf[7];
          disp_byte   = par_disp_addr + pixel_y * par_disp_stride + 2 * (pixel_x - core_lo);
          conf_byte   = par_conf_addr + pixel_y * par_conf_stride + (pixel_x - core_lo);
          // The two planes may overlap, so each keeps its own bytes.
          a_byte_once :
          assert (!due_byte.exists(
              {1'b0, disp_byte}
          ) && !due_byte.exists(
              {1'b0, disp_byte + 32'd1}
          ) && !due_byte.exists(
              {1'b1, conf_byte}
          ))
          else $error("byte due twice in one job");
          due_byte[{1'b0, disp_byte}]         = s_out_disp[7:0];
          due_byte[{1'b0, disp_byte + 32'd1}] = s_out_disp[15:8];
          due_byte[{1'b1, conf_byte}]         = s_out_conf;
        end
        if (pixel_x == int'(par_width) - 1) begin
          pixel_x = 0;
          pixel_y++;
        end else begin
          pixel_x++;
        end
      end

      // AW: the burst starts at the beat of the next byte due in its plane,
      // and a burst of a pass waits for every burst of the pass before on
      // both planes.
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t a;
        bit  p;
        a.plane = m_axi_awid[0];
        a.addr  = m_axi_awaddr;
        a.len   = int'(m_axi_awlen);
        p       = a.plane;
        aw_ok   = aw_cur[p].pass < passes.size();
        if (aw_ok) begin
          bit [31:0] due;
          bit [32:0] row_stop;
          bit [32:0] burst_end;
          due = row_addr(p, aw_cur[p]) + aw_cur[p].col;
          row_stop = {1'b0, row_addr(p, aw_cur[p])} + 33'(passes[aw_cur[p].pass].bytes[p]);
          burst_end = {1'b0, m_axi_awaddr} + 33'(8 * (a.len + 1));
          a_aw_next :
          assert (m_axi_awaddr == {due[31:3], 3'b000} && burst_end - 8 < row_stop)
          else
            $error("plane %0d: AW %h of %0d beats, byte %h due", p, m_axi_awaddr, a.len + 1, due);
          a_aw_pass_order :
          assert (aw_cur[!p].pass >= aw_cur[p].pass)
          else
            $error(
                "plane %0d: AW of pass %0d before the other plane ended pass %0d",
                p,
                aw_cur[p].pass,
                aw_cur[p].pass - 1
            );
          a_aw_ascending :
          assert ((aw_cur[p].col == 0 && aw_cur[p].row == 0) || m_axi_awaddr >= last_aw[p])
          else $error("plane %0d: AW %h after %h", p, m_axi_awaddr, last_aw[p]);
          aw_ok = (m_axi_awaddr == {due[31:3], 3'b000}) && (burst_end - 8 < row_stop) &&
              (aw_cur[!p].pass >= aw_cur[p].pass) &&
              ((aw_cur[p].col == 0 && aw_cur[p].row == 0) || m_axi_awaddr >= last_aw[p]);
          aw_cur[p] = advance(
              p, aw_cur[p], int'(((burst_end < row_stop) ? burst_end : row_stop) - {1'b0, due})
          );
        end else begin
          a_aw_pass :
          assert (0)
          else $error("plane %0d: AW after every pass was issued", p);
        end
        last_aw[p] = m_axi_awaddr;
        aw_q.push_back(a);
      end

      // The AW cursors stand in the pass of the packers or in the one before.
      aw_old = passes.size() > 1 && (aw_cur[0].pass < passes.size() - 1 ||
                                     aw_cur[1].pass < passes.size() - 1);

      // wr_done of the pass before can still be high as the next pass starts.
      if (wr_done && !job_start) begin
        a_done_rows :
        assert (due_byte.size() == 0 && w_cur[0].pass == passes.size() &&
                w_cur[1].pass == passes.size())
        else
          $error(
              "done with %0d bytes due, passes %0d and %0d of %0d written",
              due_byte.size(),
              w_cur[0].pass,
              w_cur[1].pass,
              passes.size()
          );
      end
    end
  end

  // FIFOS TO THE BUS
  // The n-th W beat of a plane carries the n-th beat its packer pushed, each
  // AW the plane's next pushed burst, and the W loader never takes a beat
  // from an empty buffer.
  logic [71:0] pushed_beats [2]                                                 [$];
  bit   [32:0] pushed_bursts[2]                                                 [$];
  bit          fifo_beat_ok;
  bit          fifo_aw_ok;
  bit   [ 4:0] fifo_aw_q    [$];  // plane and length of the bursts on AW, for W
  int          fifo_w_index;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (int p = 0; p < 2; p++) begin
        pushed_beats[p].delete();
        pushed_bursts[p].delete();
      end
      fifo_aw_q.delete();
      fifo_w_index = 0;
      fifo_beat_ok = 1'b1;
      fifo_aw_ok   = 1'b1;
    end else begin
      if (m_axi_wvalid && m_axi_wready && fifo_aw_q.size() != 0) begin
        bit p;
        p = fifo_aw_q[0][4];
        fifo_beat_ok = pushed_beats[p].size() != 0 && pushed_beats[p][0][71:64] == m_axi_wstrb &&
            m_axi_wlast == (fifo_w_index == int'(fifo_aw_q[0][3:0]));
        // Unstrobed bytes carry stale data and are not compared.
        for (int b = 0; b < 8; b++) begin
          if (m_axi_wstrb[b] && pushed_beats[p].size() != 0 &&
              pushed_beats[p][0][b*8+:8] != m_axi_wdata[b*8+:8]) begin
            fifo_beat_ok = 1'b0;
          end
        end
        if (pushed_beats[p].size() != 0) void'(pushed_beats[p].pop_front());
        if (fifo_w_index == int'(fifo_aw_q[0][3:0])) begin
          void'(fifo_aw_q.pop_front());
          fifo_w_index = 0;
        end else begin
          fifo_w_index++;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        bit p;
        p = m_axi_awid[0];
        fifo_aw_ok = pushed_bursts[p].size() != 0 &&
            pushed_bursts[p][0] == {m_axi_awaddr[31:3], m_axi_awlen[3:0]};
        if (pushed_bursts[p].size() != 0) void'(pushed_bursts[p].pop_front());
        fifo_aw_q.push_back({p, m_axi_awlen[3:0]});
      end
      for (int p = 0; p < 2; p++) begin
        if (beat_push[p]) pushed_beats[p].push_back(beat_entry[p*72+:72]);
        if (burst_push[p]) pushed_bursts[p].push_back(burst_entry[p*34+:33]);
      end
    end
  end

  a_fifo_beat :
  assert property (rst_n && !job_clear && m_axi_wvalid && m_axi_wready |=> fifo_beat_ok);
  a_fifo_aw :
  assert property (rst_n && !job_clear && m_axi_awvalid && m_axi_awready |=> fifo_aw_ok);
  a_no_empty_pop :
  assert property (w_load |-> (w_load_plane ? conf_beats : disp_beats) != 0);

  // The block above checks a beat or AW at the edge that takes it, so its
  // result is sampled one cycle later.
  a_beat_order :
  assert property (rst_n && !job_clear && m_axi_wvalid && m_axi_wready |=> beat_ok);
  a_aw_order :
  assert property (rst_n && !job_clear && m_axi_awvalid && m_axi_awready |=> aw_ok);

endmodule

bind asg_wr asg_wr_sva u_sva (
    .*,
    .outst       (outst_reg),
    .order_count (order_count),
    .w_active    (w_active_reg),
    .disp_first  (g_plane[0].g_disp.u_pack.first_reg),
    .disp_beat   (g_plane[0].g_disp.u_pack.beat_reg),
    .disp_count  (g_plane[0].g_disp.u_pack.count_reg),
    .conf_first  (g_plane[1].g_conf.u_pack.first_reg),
    .conf_beat   (g_plane[1].g_conf.u_pack.beat_reg),
    .conf_count  (g_plane[1].g_conf.u_pack.count_reg),
    .beat_push   (beat_push),
    .beat_entry  (beat_entry),
    .burst_push  (burst_push),
    .burst_entry (burst_entry),
    .w_load      (w_take),
    .w_load_plane(w_plane_reg),
    .disp_beats  (g_plane[0].u_beats.count_reg),
    .conf_beats  (g_plane[1].u_beats.count_reg)
);
