// Checker of the AXI write manager.
`include "asg_defs.vh"

module asg_wr_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        job_start,
    input wire        job_stop,
    input wire        job_clear,
    input wire [31:0] par_disp_addr,
    input wire [31:0] par_conf_addr,
    input wire [15:0] par_disp_stride,
    input wire [15:0] par_conf_stride,
    input wire [15:0] par_width,
    input wire [15:0] par_height,
    input wire        s_out_valid,
    input wire        s_out_ready,
    input wire [15:0] s_out_disp,
    input wire [ 7:0] s_out_conf,
    input wire        s_out_eol,
    input wire        s_out_eof,
    input wire [ 3:0] m_axi_awid,
    input wire [31:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire [ 2:0] m_axi_awsize,
    input wire [ 1:0] m_axi_awburst,
    input wire        m_axi_awlock,
    input wire [ 3:0] m_axi_awcache,
    input wire [ 2:0] m_axi_awprot,
    input wire [ 3:0] m_axi_awqos,
    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire [63:0] m_axi_wdata,
    input wire [ 7:0] m_axi_wstrb,
    input wire        m_axi_wlast,
    input wire        m_axi_wvalid,
    input wire        m_axi_wready,
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire        wr_done,
    input wire        wr_idle,
    input wire        wr_resp,
    input wire        wr_bus_err,
    input wire        wr_prot_err,
    // internal state, connected by the bind
    input wire [ 3:0] outst,
    input wire [ 3:0] order_count,
    input wire        w_active,
    input wire [28:0] disp_first,
    input wire [28:0] disp_beat,
    input wire [ 3:0] disp_count,
    input wire [28:0] conf_first,
    input wire [28:0] conf_beat,
    input wire [ 3:0] conf_count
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
  assert property (rst_n && m_axi_awvalid && !m_axi_awready |=>
                   !rst_n || (m_axi_awvalid && $stable(aw_payload)));
  a_w_hold :
  assert property (rst_n && m_axi_wvalid && !m_axi_wready |=>
                   !rst_n || (m_axi_wvalid && $stable(w_payload)));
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

  // BURSTS AND BYTES
  // Each plane is written in ascending order, row by row, every byte of a row
  // exactly once: the strobes of every beat are one contiguous run that starts
  // at the next byte due in the plane. Two bursts can start at one address when
  // a row ends and the next begins inside the same beat.
  typedef struct {
    bit        plane;
    bit [31:0] addr;
    int        len;
  } aw_t;

  aw_t        aw_q     [$];
  int         w_index;
  bit         beat_ok;  // every check of the last W beat held
  bit  [ 7:0] due_byte [bit [31:0]];  // accepted bytes not yet written, by address
  int         pixel_x;
  int         pixel_y;
  bit  [31:0] next_byte[2];
  bit  [31:0] row_start[2];
  bit  [31:0] row_stop [2];
  int         rows_done[2];
  bit  [31:0] last_aw  [2];
  bit         any_aw   [2];

  function automatic int first_one(bit [7:0] s);
    for (int b = 0; b < 8; b++) if (s[b]) return b;
    return 8;
  endfunction

  function automatic int count_ones(bit [7:0] s);
    int n = 0;
    for (int b = 0; b < 8; b++) n += s[b];
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_q.delete();
      w_index = 0;
      beat_ok = 1'b1;
    end else begin
      if (job_start) begin
        due_byte.delete();
        pixel_x = 0;
        pixel_y = 0;
        next_byte[0] = par_disp_addr;
        row_start[0] = par_disp_addr;
        row_stop[0]  = par_disp_addr + 2 * par_width;
        next_byte[1] = par_conf_addr;
        row_start[1] = par_conf_addr;
        row_stop[1]  = par_conf_addr + par_width;
        rows_done    = '{0, 0};
        any_aw       = '{0, 0};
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
          int         lo;
          int         n;
          bit         p;
          a    = aw_q[0];
          p    = a.plane;
          beat = a.addr + 8 * w_index;
          lo   = first_one(m_axi_wstrb);
          n    = count_ones(m_axi_wstrb);
          a_w_last :
          assert (m_axi_wlast == (w_index == a.len))
          else $error("WLAST %b at beat %0d of %0d", m_axi_wlast, w_index, a.len + 1);
          a_strb_run :
          assert (n != 0 && m_axi_wstrb == (((9'd1 << n) - 1) << lo))
          else $error("strobes %b not one run", m_axi_wstrb);
          a_strb_next :
          assert (beat + lo == next_byte[p])
          else $error("plane %0d: byte %h written, %h due", p, beat + lo, next_byte[p]);
          a_strb_end :
          assert (lo + n == 8 || beat + lo + n == row_stop[p])
          else $error("plane %0d: run ends at %h inside the row", p, beat + lo + n);
          // A burst is cut short only at the end of its row or of a 4 KiB page.
          a_burst_full :
          assert (w_index != a.len || a.len == 15 || beat + lo + n == row_stop[p] ||
                  beat[11:3] == 9'h1FF)
          else $error("plane %0d: burst of %0d beats ends at %h", p, a.len + 1, beat);
          beat_ok = (n != 0) && (m_axi_wstrb == (((9'd1 << n) - 1) << lo)) &&
              (beat + lo == next_byte[p]) && ((lo + n == 8) || (beat + lo + n == row_stop[p]));
          // every strobed byte carries the pixel accepted for it, once
          for (int b = 0; b < 8; b++) begin
            if (m_axi_wstrb[b]) begin
              if (!due_byte.exists(beat + b) || (due_byte[beat+b] != m_axi_wdata[b*8+:8])) begin
                beat_ok = 1'b0;
              end else begin
                due_byte.delete(beat + b);
              end
            end
          end
          next_byte[p] = beat + lo + n;
          if (next_byte[p] == row_stop[p]) begin
            rows_done[p]++;
            row_start[p] = row_start[p] + (p ? par_conf_stride : par_disp_stride);
            row_stop[p]  = row_start[p] + (p ? par_width : 2 * par_width);
            next_byte[p] = row_start[p];
          end
          if (w_index == a.len) begin
            void'(aw_q.pop_front());
            w_index = 0;
          end else begin
            w_index++;
          end
        end
      end

      if (s_out_valid && s_out_ready) begin
        bit [31:0] disp_byte;
        bit [31:0] conf_byte;
        disp_byte = par_disp_addr + pixel_y * par_disp_stride + 2 * pixel_x;
        conf_byte = par_conf_addr + pixel_y * par_conf_stride + pixel_x;
        due_byte[disp_byte]     = s_out_disp[7:0];
        due_byte[disp_byte+1]   = s_out_disp[15:8];
        due_byte[conf_byte]     = s_out_conf;
        if (pixel_x == int'(par_width) - 1) begin
          pixel_x = 0;
          pixel_y++;
        end else begin
          pixel_x++;
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        aw_t a;
        a.plane = m_axi_awid[0];
        a.addr  = m_axi_awaddr;
        a.len   = int'(m_axi_awlen);
        a_aw_ascending :
        assert (!any_aw[a.plane] || m_axi_awaddr >= last_aw[a.plane])
        else $error("plane %0d: AW %h after %h", a.plane, m_axi_awaddr, last_aw[a.plane]);
        any_aw[a.plane]  = 1;
        last_aw[a.plane] = m_axi_awaddr;
        aw_q.push_back(a);
      end

      if (wr_done) begin
        a_done_rows :
        assert (rows_done[0] == int'(par_height) && rows_done[1] == int'(par_height))
        else $error("done with %0d and %0d rows written", rows_done[0], rows_done[1]);
      end
    end
  end

  // The block above checks a beat at the edge that takes it, so its result
  // is sampled one cycle later.
  a_beat_order :
  assert property (rst_n && !job_clear && m_axi_wvalid && m_axi_wready |=> beat_ok);

endmodule

bind asg_wr asg_wr_sva u_sva (
    .*,
    .outst      (outst_reg),
    .order_count(order_count),
    .w_active   (w_active_reg),
    .disp_first (g_plane[0].g_disp.u_pack.first_reg),
    .disp_beat  (g_plane[0].g_disp.u_pack.beat_reg),
    .disp_count (g_plane[0].g_disp.u_pack.count_reg),
    .conf_first (g_plane[1].g_conf.u_pack.first_reg),
    .conf_beat  (g_plane[1].g_conf.u_pack.beat_reg),
    .conf_count (g_plane[1].g_conf.u_pack.count_reg)
);
