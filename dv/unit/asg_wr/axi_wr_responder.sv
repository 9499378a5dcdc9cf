// AXI4 write responder: a byte memory with per-job write counts, random latency and fault injection.
module axi_wr_responder #(
    parameter int LAT_MIN = 40,
    parameter int LAT_MAX = 200
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_clear,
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
    input  logic        bready
);

  typedef enum int {
    F_NONE,
    F_SLVERR,
    F_DECERR,
    F_EXOKAY
  } fault_e;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int          len;
    int          sent;
    longint      due;
    bit          live;
    fault_e      fault;
  } burst_t;

  // Knobs set by the test.
  int aw_stall_pct = 25;
  int w_stall_pct = 25;
  int b_gap_pct = 25;
  int fault_pct = 0;
  bit fault_prot = 0;
  int stray_pct = 0;
  int lat_min = LAT_MIN;
  int lat_max = LAT_MAX;

  // A held responder sends nothing, except at cycle b_send_cycle one due
  // response with the fault b_send_fault, after which the hold ends.
  bit b_hold = 0;
  longint b_send_cycle = -1;
  int b_send_fault = F_SLVERR;
  longint b_sent_cycle = -1;

  // Expected classification of every accepted response.
  int n_resp = 0;
  int n_bus = 0;
  int n_prot = 0;
  int n_fault[fault_e];
  int n_stray_unknown = 0;
  int n_stray_known = 0;
  int n_late = 0;
  int n_aw = 0;
  int n_closed = 0;
  int n_wbeats = 0;
  int errors = 0;

  // Memory: value, write count and W beat number of every byte written in this job.
  logic [7:0] mem[logic [31:0]];
  int writes[logic [31:0]];
  int beat_of[logic [31:0]];

  burst_t aw_q[$];  // AW accepted, W beats due
  burst_t b_q[2][$];  // W complete, B due
  int w_index = 0;
  longint cycle = 0;
  int cur_q = -1;

  function automatic bit pending();
    return aw_q.size() != 0 || b_q[0].size() != 0 || b_q[1].size() != 0;
  endfunction

  function automatic bit response_due();
    for (int i = 0; i < 2; i++) if (b_q[i].size() != 0 && b_q[i][0].due <= cycle) return 1;
    return 0;
  endfunction

  function automatic void clear_mem();
    mem.delete();
    writes.delete();
    beat_of.delete();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_q.delete();
      b_q[0].delete();
      b_q[1].delete();
      w_index = 0;
      cur_q   = -1;
    end else begin
      // A clear takes effect before the response and AW of the same edge.
      if (job_clear) begin
        foreach (aw_q[j]) begin
          if (aw_q[j].live) n_closed++;
          aw_q[j].live = 0;
        end
        for (int i = 0; i < 2; i++) begin
          foreach (b_q[i][j]) begin
            if (b_q[i][j].live) n_closed++;
            b_q[i][j].live = 0;
          end
        end
      end

      // RESPONSE ACCEPTED AT THIS EDGE
      if (bvalid && bready) begin
        n_resp++;
        if (cur_q < 0) begin
          n_prot++;
        end else begin
          burst_t b;
          b = b_q[cur_q].pop_front();
          if (!b.live) begin
            n_prot++;
            n_late++;
          end else begin
            n_closed++;
            if (b.fault != F_NONE) n_fault[b.fault]++;
            if (bresp == 2'b01) n_prot++;
            else if (bresp[1]) n_bus++;
          end
        end
      end

      // W BEAT
      if (wvalid && wready) begin
        n_wbeats++;
        if (aw_q.size() == 0) begin
          $error("W beat with no AW");
          errors++;
        end else begin
          logic [31:0] beat;
          beat = aw_q[0].addr + 8 * w_index;
          if (wlast !== (w_index == aw_q[0].len)) begin
            $error("WLAST %b on beat %0d of %0d", wlast, w_index, aw_q[0].len + 1);
            errors++;
          end
          for (int k = 0; k < 8; k++) begin
            if (wstrb[k]) begin
              mem[beat+k] = wdata[8*k+:8];
              beat_of[beat+k] = n_wbeats;
              if (writes.exists(beat + k)) writes[beat+k]++;
              else writes[beat+k] = 1;
            end
          end
          if (w_index == aw_q[0].len) begin
            burst_t b;
            b = aw_q.pop_front();
            b.due = cycle + $urandom_range(lat_max, lat_min);
            b_q[b.id].push_back(b);
            w_index = 0;
          end else begin
            w_index++;
          end
        end
      end

      // AW
      if (awvalid && awready) begin
        burst_t b;
        if (awid > 1) begin
          $error("unexpected AWID %0d", awid);
          errors++;
        end
        b.id    = awid & 4'd1;
        b.addr  = awaddr;
        b.len   = int'(awlen);
        b.sent  = 0;
        b.live  = !job_clear;
        b.fault = F_NONE;
        if ($urandom_range(99) < fault_pct) begin
          case ($urandom_range(
              fault_prot ? 2 : 1, 0
          ))
            0: b.fault = F_SLVERR;
            1: b.fault = F_DECERR;
            default: b.fault = F_EXOKAY;
          endcase
        end
        aw_q.push_back(b);
        n_aw++;
      end
      awready <= ($urandom_range(99) >= aw_stall_pct);
      wready  <= ($urandom_range(99) >= w_stall_pct);

      // NEXT RESPONSE
      bvalid  <= 1'b0;
      cur_q = -1;
      if (b_hold) begin
        if (cycle == b_send_cycle) begin
          int i;
          i = (b_q[0].size() != 0 && b_q[0][0].due <= cycle) ? 0 : 1;
          if (b_q[i].size() == 0 || b_q[i][0].due > cycle) begin
            $error("no response due at the planned cycle");
            errors++;
          end else begin
            b_q[i][0].fault = fault_e'(b_send_fault);
            cur_q = i;
            bvalid <= 1'b1;
            bid <= 4'(i);
            case (b_q[i][0].fault)
              F_SLVERR: bresp <= 2'b10;
              F_DECERR: bresp <= 2'b11;
              default:  bresp <= 2'b01;
            endcase
            b_sent_cycle = cycle;
          end
          b_hold = 0;
        end
      end else if ($urandom_range(99) >= b_gap_pct) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 2; i++)
        if (b_q[i].size() != 0 && b_q[i][0].due <= cycle) ready_ids.push_back(i);
        if (ready_ids.size() != 0) begin
          int i;
          i = ready_ids[$urandom_range(ready_ids.size()-1)];
          cur_q = i;
          bvalid <= 1'b1;
          bid <= 4'(i);
          case (b_q[i][0].fault)
            F_SLVERR: bresp <= 2'b10;
            F_DECERR: bresp <= 2'b11;
            F_EXOKAY: bresp <= 2'b01;
            default:  bresp <= 2'b00;
          endcase
        end else if ($urandom_range(99) < stray_pct) begin
          int k;
          k = $urandom_range(1, 0);
          bvalid <= 1'b1;
          bresp  <= 2'($urandom_range(3));
          if (b_q[k].size() == 0 && !burst_open(k)) begin
            bid <= 4'(k);
            n_stray_known++;
          end else begin
            bid <= 4'($urandom_range(15, 2));
            n_stray_unknown++;
          end
        end
      end
    end
  end

  // A burst of this ID whose AW is accepted but whose B has not been sent.
  function automatic bit burst_open(int k);
    foreach (aw_q[j]) if (aw_q[j].id == k) return 1;
    return 0;
  endfunction

endmodule
