module asg_top_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [ 2:0] s_apb_pprot,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic [ 3:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic        m_axi_awlock,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic [ 3:0] m_axi_awqos,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [ 3:0] m_axi_bid,
    input logic [ 1:0] m_axi_bresp,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 3:0] m_axi_arid,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic        m_axi_arlock,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic [ 3:0] m_axi_arqos,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 3:0] m_axi_rid,
    input logic [63:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        irq
);

  localparam int MAX_BEATS = 16;
  localparam int MAX_OUTSTANDING = 8;
  localparam int PAGE_BYTES = 4096;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET STATE OF OUTPUTS
  // The reset is synchronous, so registered outputs are checked from the second edge of reset.
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && rst_seen) begin
      a_reset_pready : assert (!s_apb_pready) else $error("PREADY high in reset");
      a_reset_irq : assert (!irq) else $error("irq high in reset");
      a_reset_valids : assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
      else $error("AXI valid high in reset");
      a_reset_readies : assert (!m_axi_rready && !m_axi_bready)
      else $error("AXI ready high in reset");
    end
  end

  // APB
  a_apb_no_wait : assert property (s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $error("APB wait state at 0x%03x", s_apb_paddr);

  // AXI HANDSHAKES
  a_ar_hold : assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
               m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos}))
  else $error("AR dropped or changed before ARREADY");

  a_aw_hold : assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
               m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos}))
  else $error("AW dropped or changed before AWREADY");

  a_w_hold : assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else $error("W dropped or changed before WREADY");

  a_r_hold : assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  else $error("R dropped or changed before RREADY (memory side)");

  a_b_hold : assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid &&
      $stable({m_axi_bid, m_axi_bresp}))
  else $error("B dropped or changed before BREADY (memory side)");

  // BURST SHAPE
  a_ar_shape : assert property (m_axi_arvalid |-> m_axi_arlen < 8'(MAX_BEATS) &&
      m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 && m_axi_araddr[2:0] == 3'd0 &&
      !m_axi_arlock && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0)
  else $error("AR 0x%08x len %0d size %0d burst %0d out of the allowed shape", m_axi_araddr,
              m_axi_arlen, m_axi_arsize, m_axi_arburst);

  a_aw_shape : assert property (m_axi_awvalid |-> m_axi_awlen < 8'(MAX_BEATS) &&
      m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 && m_axi_awaddr[2:0] == 3'd0 &&
      !m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0)
  else $error("AW 0x%08x len %0d size %0d burst %0d out of the allowed shape", m_axi_awaddr,
              m_axi_awlen, m_axi_awsize, m_axi_awburst);

  a_ar_page : assert property (m_axi_arvalid |->
      {20'd0, m_axi_araddr[11:0]} + 32'({m_axi_arlen, 3'b000}) + 32'd8 <= PAGE_BYTES)
  else $error("AR 0x%08x len %0d crosses 4 KiB", m_axi_araddr, m_axi_arlen);

  a_aw_page : assert property (m_axi_awvalid |->
      {20'd0, m_axi_awaddr[11:0]} + 32'({m_axi_awlen, 3'b000}) + 32'd8 <= PAGE_BYTES)
  else $error("AW 0x%08x len %0d crosses 4 KiB", m_axi_awaddr, m_axi_awlen);

  a_ar_ids : assert property (m_axi_arvalid |-> m_axi_arid <= 4'd2)
  else $error("ARID %0d not in use", m_axi_arid);

  a_aw_ids : assert property (m_axi_awvalid |-> m_axi_awid <= 4'd1)
  else $error("AWID %0d not in use", m_axi_awid);

  a_w_strobes : assert property (m_axi_wvalid |-> m_axi_wstrb != 8'd0)
  else $error("W beat without strobes");

  // BURST BOOKKEEPING
  // Retirement follows the response classification of the specification, so bursts ended by
  // an illegal RLAST are tracked exactly as the engine must track them.
  int aw_lens[$];
  int w_early[$];           // W beats of bursts whose AW has not been seen, WLAST per beat
  int w_beat = 0;
  int rd_left[16][$];
  int wr_count[16];
  int reads_out = 0;
  int writes_out = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_early.delete();
      w_beat = 0;
      for (int id = 0; id < 16; id++) begin
        rd_left[id].delete();
        wr_count[id] = 0;
      end
      reads_out = 0;
      writes_out = 0;
    end else begin

      // read bursts
      if (m_axi_rvalid && m_axi_rready && rd_left[m_axi_rid].size() > 0) begin
        rd_left[m_axi_rid][0]--;
        if (m_axi_rlast || rd_left[m_axi_rid][0] == 0) begin
          void'(rd_left[m_axi_rid].pop_front());
          reads_out--;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        rd_left[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
        reads_out++;
        a_reads_outstanding : assert (reads_out <= MAX_OUTSTANDING)
        else $error("%0d read bursts outstanding", reads_out);
      end

      // write bursts and W beat count
      if (m_axi_bvalid && m_axi_bready && wr_count[m_axi_bid] > 0) begin
        wr_count[m_axi_bid]--;
        writes_out--;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lens.push_back(int'(m_axi_awlen) + 1);
        wr_count[m_axi_awid]++;
        writes_out++;
        a_writes_outstanding : assert (writes_out <= MAX_OUTSTANDING)
        else $error("%0d write bursts outstanding", writes_out);
      end
      if (m_axi_wvalid && m_axi_wready) w_early.push_back(int'(m_axi_wlast));
      while (aw_lens.size() > 0 && w_early.size() > 0) begin
        int last;
        last = w_early.pop_front();
        w_beat++;
        a_wlast : assert (last == int'(w_beat == aw_lens[0]))
        else $error("WLAST %0d on beat %0d of a %0d-beat burst", last, w_beat, aw_lens[0]);
        if (w_beat == aw_lens[0] || last != 0) begin
          void'(aw_lens.pop_front());
          w_beat = 0;
        end
      end
      a_w_ahead : assert (w_early.size() <= MAX_BEATS)
      else $error("more than %0d W beats ahead of their AW", MAX_BEATS);
    end
  end

endmodule

bind asg_top asg_top_sva u_sva (.*);
