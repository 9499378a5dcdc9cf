// Read client model: random requests, byte checks against the memory, random credit return.
module rd_client #(
    parameter int ID    = 0,
    parameter int WORDS = 64
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_clear,
    output logic        req_valid,
    input  logic        req_ready,
    output logic [31:0] req_addr,
    output logic [12:0] req_bytes,
    input  logic        rsp_valid,
    input  logic [63:0] rsp_data,
    input  logic        rsp_last,
    output logic        credit,
    input  logic        tainted
);

  typedef struct {
    logic [31:0] addr;
    int          bytes;
  } req_t;

  // Knobs set by the test.
  bit          enable = 0;
  int          quota = 0;
  int          gap_pct = 30;
  int          credit_pct = 50;
  bit          grid_like = 0;  // 8-byte aligned whole beats
  bit          preload = 0;  // offer a request during reset

  int          issued = 0;
  int          words_rx = 0;
  int          bytes_rx = 0;
  int          bytes_req = 0;
  int          held = 0;
  int          lost_bytes = 0;
  int          errors = 0;
  req_t        exp_q                                        [$];  // requests whose words are due
  req_t        ar_q                                         [$];  // requests whose bursts are due
  int          exp_pos = 0;
  logic [28:0] ar_next = 0;
  int          ar_left = 0;

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    logic [31:0] h;
    h = a * 32'h9E37_79B1;
    return h[31:24] ^ a[7:0];
  endfunction

  // Requests issued ahead of the random ones.
  req_t directed_q[$];

  function automatic void add_directed(logic [31:0] addr, int bytes);
    req_t r;
    r.addr  = addr;
    r.bytes = bytes;
    directed_q.push_back(r);
  endfunction

  function automatic req_t new_req();
    req_t r;
    int   k;
    if (directed_q.size() != 0) return directed_q.pop_front();
    k = $urandom_range(99);
    if (k < 35) r.bytes = $urandom_range(16, 1);
    else if (k < 70) r.bytes = $urandom_range(300, 1);
    else r.bytes = $urandom_range(4096, 1);
    r.addr = $urandom & 32'hFFFF_0000 | $urandom_range(32'hFFFF);
    if (r.addr > 32'hFFFF_E000) r.addr = r.addr - 32'h0001_0000;
    if ($urandom_range(99) < 30) r.addr = (r.addr & ~32'hFFF) + 32'h1000 - $urandom_range(96, 1);
    if (grid_like) begin
      r.addr[2:0] = 3'd0;
      r.bytes = ((r.bytes + 7) / 8) * 8;
      if (r.bytes > 4096) r.bytes = 4096;
    end
    return r;
  endfunction

  // Called by the test at the end of a job or on reset.
  function automatic void flush();
    exp_q.delete();
    ar_q.delete();
    exp_pos = 0;
    ar_left = 0;
    held = 0;
    issued = 0;
  endfunction

  // Every request whose bursts were all issued has returned all its words.
  function automatic bit framing_whole();
    return exp_q.size() == ar_q.size() + ((ar_left != 0) ? 1 : 0);
  endfunction

  function automatic bit done();
    return (issued == quota) && (exp_q.size() == 0) && !req_valid;
  endfunction

  // AR of this client, checked against the requests in order.
  function automatic void check_ar(logic [31:0] addr, int len);
    if (ar_left == 0) begin
      if (ar_q.size() == 0) begin
        $error("client %0d: AR %h with no request", ID, addr);
        errors++;
        return;
      end
      ar_next = ar_q[0].addr[31:3];
      ar_left = int'((ar_q[0].addr + ar_q[0].bytes - 1) >> 3) - int'(ar_q[0].addr >> 3) + 1;
      void'(ar_q.pop_front());
    end
    if (addr[31:3] != ar_next || len + 1 > ar_left) begin
      $error("client %0d: AR %h len %0d, expected beat %h with %0d beats left", ID, addr, len, {
             ar_next, 3'b0}, ar_left);
      errors++;
    end
    // A burst is cut short only at the request end or a 4 KiB page end, or
    // one beat early where a 17-word burst exceeds the client buffer.
    if (len != 15 && len + 1 != ar_left && ar_next[8:0] + 9'(len) != 9'h1FF &&
        !(WORDS < 17 && len == 14 && ar_left == 16)) begin
      $error("client %0d: AR %h of %0d beats cut short, %0d beats left", ID, addr, len + 1,
             ar_left);
      errors++;
    end
    ar_next = ar_next + 29'(len + 1);
    ar_left = ar_left - (len + 1);
  endfunction

  always @(posedge clk) begin
    credit <= 1'b0;
    if (!rst_n) begin
      // A preloaded request is offered in the first cycle after reset.
      req_valid <= 1'b0;
      if (preload) begin
        req_t r;
        r = new_req();
        req_valid <= 1'b1;
        req_addr  <= r.addr;
        req_bytes <= 13'(r.bytes);
      end
    end else begin
      // REQUEST
      if (req_valid && req_ready) begin
        req_t r;
        r.addr  = req_addr;
        r.bytes = int'(req_bytes);
        exp_q.push_back(r);
        ar_q.push_back(r);
        bytes_req += r.bytes;
        issued++;
        req_valid <= 1'b0;
      end
      if (job_clear) begin
        req_valid <= 1'b0;
      end else if ((!req_valid || req_ready) && enable && issued < quota && $urandom_range(
              99
          ) >= gap_pct) begin
        req_t r;
        r = new_req();
        req_valid <= 1'b1;
        req_addr  <= r.addr;
        req_bytes <= 13'(r.bytes);
      end

      // RESPONSE WORDS
      if (rsp_valid && !job_clear) begin
        held++;
        words_rx++;
        if (held > WORDS) begin
          $error("client %0d: %0d words held, buffer of %0d", ID, held, WORDS);
          errors++;
        end
        begin
          if (exp_q.size() == 0) begin
            $error("client %0d: word with no request", ID);
            errors++;
          end else begin
            int n;
            n = exp_q[0].bytes - exp_pos;
            if (n > 8) n = 8;
            // A beat lost to an early RLAST arrives as zero bytes. After the
            // first early RLAST a later burst may arrive whole as zeros too.
            for (int b = 0; b < n; b++) begin
              logic [31:0] a;
              logic [ 7:0] expected;
              bit          lost;
              a = exp_q[0].addr + exp_pos + b;
              lost = tb_asg_rd.u_mem.lost_beat[ID].exists(a[31:3]);
              expected = lost ? 8'd0 : mem_byte(a);
              if (lost) lost_bytes++;
              if (rsp_data[8*b+:8] !== expected && !(tainted && rsp_data[8*b+:8] === 8'd0)) begin
                $error("client %0d: byte %0d of request %h+%0d is %h, expected %h", ID,
                       exp_pos + b, exp_q[0].addr, exp_q[0].bytes, rsp_data[8*b+:8], expected);
                errors++;
              end
            end
            if (rsp_last !== (exp_pos + n == exp_q[0].bytes)) begin
              $error("client %0d: rsp_last %b at byte %0d of %0d", ID, rsp_last, exp_pos + n,
                     exp_q[0].bytes);
              errors++;
            end
            exp_pos += n;
            bytes_rx += n;
            if (exp_pos == exp_q[0].bytes) begin
              void'(exp_q.pop_front());
              exp_pos = 0;
            end
          end
        end
      end

      // CREDIT RETURN
      if (job_clear) held = 0;
      else if (held > 0 && $urandom_range(99) < credit_pct) begin
        held--;
        credit <= 1'b1;
      end
    end
  end

endmodule
