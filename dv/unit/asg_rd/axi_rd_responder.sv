// AXI4 read responder with random latency, reordering across IDs and fault injection.
module axi_rd_responder #(
    parameter int LAT_MIN = 40,
    parameter int LAT_MAX = 200
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_clear,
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
  typedef enum int {
    F_NONE,
    F_SLVERR,
    F_DECERR,
    F_EXOKAY,
    F_EARLY,
    F_MISSING
  } fault_e;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int          len;
    int          sent;
    longint      due;
    bit          live;
    int          fault_beat;
    fault_e      fault;
  } burst_t;

  // Knobs set by the test.
  int     ar_stall_pct = 25;
  int     r_gap_pct = 25;
  int     fault_pct = 0;  // per burst
  bit     fault_prot = 0;  // EXOKAY, early and missing RLAST too
  bit     fault_early = 0;
  bit     early_only = 0;
  bit     missing_only = 0;
  int     stray_pct = 0;  // per idle R cycle

  // Expected classification of every accepted beat.
  int     n_beats = 0;
  int     n_bus = 0;
  int     n_prot = 0;
  int     n_fault                                                [fault_e];
  int     n_stray_unknown = 0;
  int     n_stray_known = 0;
  int     n_late = 0;
  int     n_ar = 0;
  int     n_retired = 0;
  bit     early_client                                           [      3];
  // Beats that each client lost to an early RLAST, by beat address.
  bit     lost_beat                                              [      3] [logic [28:0]];
  int     n_lost = 0;

  burst_t q                                                      [      3] [$];
  longint cycle = 0;

  // Beat on the bus: index of the burst queue, or -1 for a stray beat.
  int     cur_q = -1;
  bit     cur_known_stray = 0;

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    logic [31:0] h;
    h = a * 32'h9E37_79B1;
    return h[31:24] ^ a[7:0];
  endfunction

  function automatic logic [63:0] mem_beat(logic [31:0] a);
    logic [63:0] d;
    for (int b = 0; b < 8; b++) d[8*b+:8] = mem_byte({a[31:3], 3'b000} + b);
    return d;
  endfunction

  function automatic bit outstanding();
    for (int i = 0; i < 3; i++) if (q[i].size() != 0) return 1;
    return 0;
  endfunction

  function automatic void pick_fault(ref burst_t b);
    int k;
    b.fault = F_NONE;
    b.fault_beat = $urandom_range(b.len, 0);
    if ($urandom_range(99) >= fault_pct) return;
    k = $urandom_range(fault_prot ? (fault_early ? 4 : 3) : 1, 0);
    case (k)
      0: b.fault = F_SLVERR;
      1: b.fault = F_DECERR;
      2: b.fault = F_EXOKAY;
      3: b.fault = F_MISSING;
      default: b.fault = (b.len > 0) ? F_EARLY : F_MISSING;
    endcase
    if (early_only) b.fault = (b.len > 0) ? F_EARLY : F_MISSING;
    if (missing_only) b.fault = F_MISSING;
    if (b.fault == F_EARLY) b.fault_beat = $urandom_range(b.len - 1, 0);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      for (int i = 0; i < 3; i++) q[i].delete();
      cur_q = -1;
    end else begin
      // A clear takes effect before the beat and AR of the same edge.
      if (job_clear) begin
        for (int i = 0; i < 3; i++) begin
          foreach (q[i][j]) begin
            if (q[i][j].live) n_retired++;
            q[i][j].live = 0;
          end
        end
      end

      // BEAT ACCEPTED AT THIS EDGE
      if (rvalid && rready) begin
        n_beats++;
        if (cur_q < 0) begin
          n_prot++;
        end else begin
          burst_t b;
          bit     done;
          bit     prot;
          bit     bus;
          b    = q[cur_q][0];
          done = rlast || (b.sent == b.len);
          prot = 0;
          bus  = 0;
          if (!b.live) begin
            prot = 1;
            n_late++;
          end else begin
            if (rresp == 2'b01) prot = 1;
            if (rlast != (b.sent == b.len)) prot = 1;
            if (rresp[1]) bus = 1;
          end
          if (b.live && (b.sent == b.fault_beat) && b.fault != F_NONE) n_fault[b.fault]++;
          if (b.live && b.fault == F_EARLY && b.sent == b.fault_beat) begin
            early_client[cur_q] = 1;
            for (int k = b.sent + 1; k <= b.len; k++) begin
              lost_beat[cur_q][b.addr[31:3]+29'(k)] = 1;
              n_lost++;
            end
          end
          if (prot) n_prot++;
          else if (bus) n_bus++;
          b.sent++;
          if (done) begin
            void'(q[cur_q].pop_front());
            if (b.live) n_retired++;
          end else begin
            q[cur_q][0] = b;
          end
        end
      end

      // AR
      if (arvalid && arready) begin
        burst_t b;
        assert (arid < 3)
        else $error("unexpected ARID %0d", arid);
        b.id   = arid;
        b.addr = araddr;
        b.len  = int'(arlen);
        b.sent = 0;
        b.due  = cycle + longint'($urandom_range(LAT_MAX, LAT_MIN));
        b.live = !job_clear;
        pick_fault(b);
        q[arid[1:0]].push_back(b);
        // An AR taken at the clear edge is never live, so it is never retired.
        if (b.live) n_ar++;
      end
      arready <= ($urandom_range(99) >= ar_stall_pct);

      // NEXT BEAT
      rvalid  <= 1'b0;
      cur_q = -1;
      if ($urandom_range(99) >= r_gap_pct) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 3; i++)
        if (q[i].size() != 0 && q[i][0].due <= cycle) ready_ids.push_back(i);
        if (ready_ids.size() != 0) begin
          int     i;
          burst_t b;
          i = ready_ids[$urandom_range(ready_ids.size()-1)];
          b = q[i][0];
          cur_q <= i;
          cur_q = i;
          rvalid <= 1'b1;
          rid <= b.id;
          rdata <= mem_beat(b.addr + 8 * b.sent);
          rresp <= 2'b00;
          rlast <= (b.sent == b.len);
          if (b.sent == b.fault_beat) begin
            case (b.fault)
              F_SLVERR:  rresp <= 2'b10;
              F_DECERR:  rresp <= 2'b11;
              F_EXOKAY:  rresp <= 2'b01;
              F_EARLY:   rlast <= 1'b1;
              F_MISSING: rlast <= 1'b0;
              default:   ;
            endcase
          end
          // A missing RLAST is placed on the last beat.
          if (b.fault == F_MISSING && b.sent == b.len) rlast <= 1'b0;
        end else if ($urandom_range(99) < stray_pct) begin
          // Stray beat: an ID never used, or a known ID with nothing outstanding.
          int k;
          k = $urandom_range(2, 0);
          rvalid <= 1'b1;
          rdata  <= {$urandom, $urandom};
          rresp  <= 2'($urandom_range(3));
          rlast  <= 1'($urandom_range(1));
          if (q[k].size() == 0) begin
            rid <= 4'(k);
            n_stray_known++;
          end else begin
            rid <= 4'($urandom_range(15, 3));
            n_stray_unknown++;
          end
        end
      end
    end
  end

endmodule
