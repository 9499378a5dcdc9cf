module tb_axi_mem (
    input  logic        clk,
    input  logic        rst_n,

    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
    input  logic        wlast,
    input  logic        wvalid,
    output logic        wready,
    output logic [ 3:0] bid,
    output logic [ 1:0] bresp,
    output logic        bvalid,
    input  logic        bready,

    input  logic [ 3:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic        arvalid,
    output logic        arready,
    output logic [ 3:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output logic        rvalid,
    input  logic        rready
);

  // FAULT KINDS
  localparam int ILL_NONE = 0;
  localparam int ILL_UNKNOWN_RID = 1;
  localparam int ILL_EARLY_RLAST = 2;
  localparam int ILL_MISSING_RLAST = 3;
  localparam int ILL_EXOKAY_R = 4;
  localparam int ILL_STRAY_B = 5;
  localparam int ILL_EXOKAY_B = 6;
  localparam int ILL_LOSE_R = 7;
  localparam int ILL_LOSE_B = 8;
  localparam int ERR_FIRST_BEAT = 9;  // SLVERR on the first beat of a read burst only
  localparam int ERR_B = 10;          // SLVERR on the B of a write burst

  // The engine never uses ID 3, so a response on it always has no burst outstanding.
  localparam logic [3:0] STRAY_ID = 4'd3;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int          beats;
    int          sent;
    int          hold;
    longint      due;
    logic [1:0]  resp;
    int          fault;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } wbeat_t;

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0]  resp;
    bit          on_read;
    bit          on_write;
  } err_range_t;

  // MEMORY AND SETTINGS
  logic [7:0] mem[logic [31:0]];

  int         lat_min = 40;
  int         lat_max = 200;
  int         b_lat_min = -1;         // B latency range, -1 takes the read range
  int         b_lat_max = -1;
  int         ready_low_pct = 0;      // AR, AW, W ready low probability
  int         gap_pct = 0;            // R and B valid gap probability
  int         reorder = 1;            // 0 in order, 1 across IDs by burst, 2 beat interleave
  err_range_t err_ranges[$];
  err_range_t hold_ranges[$];         // reads held until after the last B, lo and hi only
  int         hold_cycles[$];
  int         fault_kind = ILL_NONE;
  int         fault_at = 0;           // burst number (1-based) the fault applies to
  bit         fault_done = 0;
  bit         fault_by_range = 0;     // the fault takes the first burst touching a range instead
  logic [31:0] fault_lo = 0;
  logic [31:0] fault_hi = 0;

  // STATISTICS
  longint     cycle = 0;
  int         ar_count = 0;
  int         aw_count = 0;
  int         bus_err_sent = 0;       // accepted responses of the bus-error class
  int         prot_err_sent = 0;      // accepted responses a correct memory never sends
  longint     last_activity = 0;      // cycle of the last handshake on any channel
  longint     last_b_cycle = 0;       // cycle of the last accepted B
  longint     last_r_cycle = -1;      // cycle of the last accepted R beat
  longint     first_err_cycle = -1;   // cycle of the first accepted error response
  int         b_count = 0;            // accepted B responses
  longint     last_late_r_cycle = -1; // cycle of the last accepted beat of a held burst
  int         late_bursts = 0;        // AR bursts held
  int         responses = 0;          // accepted R beats and B responses
  int         errors = 0;

  burst_t     rd_q[$];
  burst_t     aw_q[$];
  burst_t     b_q[$];
  wbeat_t     w_q[$];
  int         r_cur;                  // index in rd_q of the beat on the bus, -1 none
  bit         r_stray;                // the beat on the bus is a stray one
  logic [3:0] stray_r_ids[$];         // IDs of stray R beats still to send
  logic [3:0] stray_b_ids[$];
  longint     stray_cycles[$];        // cycles at which stray responses were accepted
  int         b_cur;
  bit         b_stray;

  // SETUP FUNCTIONS
  function automatic void load_byte(logic [31:0] addr, logic [7:0] value);
    mem[addr] = value;
  endfunction

  function automatic logic [7:0] peek(logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'hEE;
  endfunction

  function automatic void set_latency(int lo, int hi);
    lat_min = lo;
    lat_max = hi;
  endfunction

  function automatic void set_b_latency(int lo, int hi);
    b_lat_min = lo;
    b_lat_max = hi;
  endfunction

  // A response on an ID with no burst outstanding, sent as soon as its channel is free.
  function automatic void send_stray(bit on_b, logic [3:0] id);
    if (on_b) stray_b_ids.push_back(id);
    else stray_r_ids.push_back(id);
  endfunction

  function automatic int strays_pending();
    return stray_r_ids.size() + stray_b_ids.size();
  endfunction

  function automatic void add_err_range(logic [31:0] lo, logic [31:0] hi, logic [1:0] resp,
                                        bit on_read, bit on_write);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    err_ranges.push_back(range);
  endfunction

  // A read touching a hold range is answered that many cycles after the B that
  // leaves no write outstanding, counted again at every such B.
  function automatic void add_hold_range(logic [31:0] lo, logic [31:0] hi, int cycles);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = 2'b00;
    range.on_read = 1'b1;
    range.on_write = 1'b0;
    hold_ranges.push_back(range);
    hold_cycles.push_back(cycles);
  endfunction

  // A range of 0 cycles holds its reads until release_held(), and marks them with -1.
  bit released = 0;

  function automatic int hold_of(logic [31:0] addr, int beats);
    logic [31:0] last_byte;
    last_byte = addr + 32'(beats * 8) - 32'd1;
    foreach (hold_ranges[i])
      if (addr <= hold_ranges[i].hi && last_byte >= hold_ranges[i].lo) begin
        if (hold_cycles[i] > 0) return hold_cycles[i];
        if (!released) return -1;
      end
    return 0;
  endfunction

  // Reads held until release are answered that many cycles from now, and later ones at once.
  function automatic int release_held(int cycles);
    int count = 0;
    released = 1;
    foreach (rd_q[i])
      if (rd_q[i].hold < 0 && rd_q[i].sent == 0) begin
        rd_q[i].due = cycle + longint'(cycles);
        count++;
      end
    return count;
  endfunction

  function automatic void set_fault(int kind, int at);
    fault_kind = kind;
    fault_at = at;
    fault_done = 0;
    fault_by_range = 0;
  endfunction

  function automatic void set_fault_range(int kind, logic [31:0] lo, logic [31:0] hi);
    fault_kind = kind;
    fault_at = 0;
    fault_done = 0;
    fault_by_range = 1;
    fault_lo = lo;
    fault_hi = hi;
  endfunction

  function automatic bit fault_due(int count, logic [31:0] addr, int beats);
    if (fault_done) return 0;
    if (!fault_by_range) return count >= fault_at;
    return addr <= fault_hi && addr + 32'(beats * 8) - 32'd1 >= fault_lo;
  endfunction

  function automatic int writes_outstanding();
    return aw_q.size() + b_q.size();
  endfunction

  function automatic void clear_stats();
    bus_err_sent = 0;
    prot_err_sent = 0;
    b_count = 0;
    last_r_cycle = -1;
    first_err_cycle = -1;
    stray_cycles.delete();
  endfunction

  function automatic int outstanding();
    return rd_q.size() + aw_q.size() + b_q.size();
  endfunction

  // HELPERS
  function automatic longint due_cycle();
    return cycle + longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic longint due_b_cycle();
    if (b_lat_min < 0) return due_cycle();
    return cycle + longint'($urandom_range(b_lat_max, b_lat_min));
  endfunction

  function automatic logic [1:0] range_resp(logic [31:0] addr, int beats, bit is_read);
    logic [31:0] last_byte;
    last_byte = addr + 32'(beats * 8) - 32'd1;
    foreach (err_ranges[i]) begin
      if ((is_read ? err_ranges[i].on_read : err_ranges[i].on_write) &&
          addr <= err_ranges[i].hi && last_byte >= err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic bit roll(int pct);
    return pct > 0 && int'($urandom_range(99, 0)) < pct;
  endfunction

  // Pick the oldest due burst of one ID; with reordering the ID is drawn at random.
  function automatic int pick(ref burst_t queue[$], input bit in_order);
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (queue[i]) begin
      if (!seen[queue[i].id]) begin
        seen[queue[i].id] = 1'b1;
        if (queue[i].due <= cycle && queue[i].fault != ILL_LOSE_R && queue[i].fault != ILL_LOSE_B)
          candidates.push_back(i);
      end
      if (in_order) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic logic [63:0] beat_data(logic [31:0] addr);
    logic [63:0] data;
    for (int b = 0; b < 8; b++) data[8*b+:8] = peek({addr[31:3], 3'b000} + 32'(b));
    return data;
  endfunction

  // WRITE MATCHING
  // W beats may arrive ahead of their AW; both queues are matched in order.
  function automatic void drain_writes();
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      burst_t burst;
      wbeat_t beat;
      logic [31:0] beat_addr;
      burst = aw_q[0];
      beat = w_q.pop_front();
      beat_addr = {burst.addr[31:3], 3'b000} + 32'(burst.sent * 8);
      if (burst.resp == 2'b00)
        for (int b = 0; b < 8; b++) if (beat.strb[b]) mem[beat_addr+32'(b)] = beat.data[8*b+:8];
      if (beat.last != (burst.sent == burst.beats - 1)) begin
        $error("axi_mem: WLAST %0d on beat %0d of %0d (AW 0x%08x)", beat.last, burst.sent,
               burst.beats, burst.addr);
        errors++;
      end
      aw_q[0].sent++;
      if (aw_q[0].sent == burst.beats || beat.last) begin
        burst = aw_q.pop_front();
        burst.due = due_b_cycle();
        b_q.push_back(burst);
      end
    end
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      stray_r_ids.delete();
      stray_b_ids.delete();
      r_cur = -1;
      b_cur = -1;
      r_stray = 0;
      b_stray = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      bid <= '0;
      bresp <= '0;
    end else begin

      if ((arvalid && arready) || (awvalid && awready) || (wvalid && wready) ||
          (rvalid && rready) || (bvalid && bready))
        last_activity = cycle;

      // R beat completion
      if (rvalid && rready) begin
        responses++;
        last_r_cycle = cycle;
        if (rresp == 2'b10 || rresp == 2'b11) bus_err_sent++;
        if (r_stray) begin
          prot_err_sent++;
          void'(stray_r_ids.pop_front());
          stray_cycles.push_back(cycle);
        end else begin
          burst_t burst;
          burst = rd_q[r_cur];
          if (rresp == 2'b01 || rlast != (burst.sent == burst.beats - 1)) prot_err_sent++;
          rd_q[r_cur].sent++;
          if (burst.hold != 0) last_late_r_cycle = cycle;
          if (rlast || rd_q[r_cur].sent == burst.beats) rd_q.delete(r_cur);
        end
        r_cur = -1;
        r_stray = 0;
      end

      // B completion
      if (bvalid && bready) begin
        responses++;
        b_count++;
        if (bresp == 2'b10 || bresp == 2'b11) bus_err_sent++;
        last_b_cycle = cycle;
        if (b_stray) begin
          prot_err_sent++;
          void'(stray_b_ids.pop_front());
          stray_cycles.push_back(cycle);
        end else begin
          if (bresp == 2'b01) prot_err_sent++;
          b_q.delete(b_cur);
          if (b_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0)
            foreach (rd_q[i])
              if (rd_q[i].hold > 0 && rd_q[i].sent == 0) rd_q[i].due = cycle + longint'(rd_q[i].hold);
        end
        b_cur = -1;
        b_stray = 0;
      end

      if (first_err_cycle < 0 && bus_err_sent + prot_err_sent > 0) first_err_cycle = cycle;

      // AR acceptance
      if (arvalid && arready) begin
        burst_t burst;
        ar_count++;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.due = due_cycle();
        burst.hold = hold_of(araddr, burst.beats);
        if (burst.hold != 0) begin
          burst.due = 64'h7FFF_FFFF_FFFF_FFFF;
          late_bursts++;
        end
        burst.resp = range_resp(araddr, burst.beats, 1'b1);
        burst.fault = ILL_NONE;
        if (fault_due(ar_count, araddr, burst.beats)) begin
          case (fault_kind)
            ILL_UNKNOWN_RID: begin
              stray_r_ids.push_back(STRAY_ID);
              fault_done = 1;
            end
            ILL_EARLY_RLAST:
            if (burst.beats > 1) begin
              burst.fault = fault_kind;
              fault_done = 1;
            end
            ILL_MISSING_RLAST, ILL_EXOKAY_R, ILL_LOSE_R, ERR_FIRST_BEAT: begin
              burst.fault = fault_kind;
              fault_done = 1;
            end
            default: ;
          endcase
        end
        if (burst.fault == ILL_EXOKAY_R) burst.resp = 2'b01;
        rd_q.push_back(burst);
      end

      // AW and W acceptance
      if (awvalid && awready) begin
        burst_t burst;
        aw_count++;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.sent = 0;
        burst.hold = 0;
        burst.due = 0;
        burst.resp = range_resp(awaddr, burst.beats, 1'b0);
        burst.fault = ILL_NONE;
        if (fault_due(aw_count, awaddr, burst.beats)) begin
          case (fault_kind)
            ILL_STRAY_B: begin
              stray_b_ids.push_back(STRAY_ID);
              fault_done = 1;
            end
            ILL_EXOKAY_B, ILL_LOSE_B, ERR_B: begin
              burst.fault = fault_kind;
              fault_done = 1;
            end
            default: ;
          endcase
        end
        if (burst.fault == ILL_EXOKAY_B) burst.resp = 2'b01;
        if (burst.fault == ERR_B) burst.resp = 2'b10;
        aw_q.push_back(burst);
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
      end
      drain_writes();

      // R selection, payload held while valid and not accepted
      if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
        rlast <= 1'b0;
        if (reorder < 2 && r_cur < 0) begin
          // stay on a started burst unless beats interleave
          foreach (rd_q[i]) if (rd_q[i].sent > 0) r_cur = i;
        end else if (reorder == 2) r_cur = -1;
        if (!roll(gap_pct)) begin
          if (stray_r_ids.size() > 0 && r_cur < 0) begin
            r_stray = 1;
            rvalid <= 1'b1;
            rid <= stray_r_ids[0];
            rdata <= 64'hDEAD_BEEF_DEAD_BEEF;
            rresp <= 2'b00;
            rlast <= 1'b1;
          end else begin
            if (r_cur < 0) r_cur = pick(rd_q, reorder == 0);
            if (r_cur >= 0) begin
              burst_t burst;
              logic last_beat;
              burst = rd_q[r_cur];
              last_beat = (burst.sent == burst.beats - 1);
              rvalid <= 1'b1;
              rid <= burst.id;
              rdata <= beat_data(burst.addr + 32'(burst.sent * 8));
              rresp <= burst.fault == ERR_FIRST_BEAT && burst.sent == 0 ? 2'b10 : burst.resp;
              case (burst.fault)
                ILL_EARLY_RLAST: rlast <= 1'b1;
                ILL_MISSING_RLAST: rlast <= 1'b0;
                default: rlast <= last_beat;
              endcase
            end
          end
        end else if (r_cur >= 0 && reorder == 2) r_cur = -1;
      end

      // B selection
      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        b_cur = -1;
        if (!roll(gap_pct)) begin
          if (stray_b_ids.size() > 0) begin
            b_stray = 1;
            bvalid <= 1'b1;
            bid <= stray_b_ids[0];
            bresp <= 2'b00;
          end else begin
            b_cur = pick(b_q, reorder == 0);
            if (b_cur >= 0) begin
              bvalid <= 1'b1;
              bid <= b_q[b_cur].id;
              bresp <= b_q[b_cur].resp;
            end
          end
        end
      end

      // ready back-pressure
      arready <= !roll(ready_low_pct);
      awready <= !roll(ready_low_pct);
      wready <= !roll(ready_low_pct);
    end
  end

endmodule
