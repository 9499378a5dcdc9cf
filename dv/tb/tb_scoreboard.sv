module tb_scoreboard #(
    parameter int MAX_WIDTH = 1024
) (
    input logic        clk,
    input logic        rst_n,

    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic        arvalid,
    input logic        arready
);

  typedef struct {
    logic [31:0] addr;
    logic        side;      // 0 disparity (AWID 0), 1 confidence (AWID 1)
    int          beats;
    int          sent;
    int          row;       // row region of the first strobed byte, -1 before it
    int          pass;      // stripe pass of the first strobed byte
  } wburst_t;

  typedef struct {
    logic [31:0] addr;
    int          beats;
  } ar_t;

  // EXPECTATIONS
  // Output bytes are keyed by {side, address}, the side being the plane's parity, so
  // that the two output planes of a job may overlap.
  typedef logic [32:0] key_t;
  logic [7:0]  expected[key_t];
  int          row_of[key_t];            // plane * 65536 + row of each output byte
  logic [31:0] row_base[int];            // first byte of each plane row, by plane * 65536 + row
  int          row_bytes[int];
  int          plane_rows[int];
  bit          partial[key_t];           // may be written, not compared (jobs that do not finish)
  bit          undefined[key_t];         // must be written once, contents undefined (overlaps)
  bit          read_ok[logic [28:0]];    // allowed 8-byte read beats
  bit          check_reads = 0;
  logic [31:0] line_base[int];           // first byte of each line of the expected file, by row key
  ar_t         ar_order0[$];             // expected bursts of IDs 0 and 1, in order
  ar_t         ar_order1[$];
  bit          ar_order_on = 0;

  // STRIPE PASSES
  // Core boundaries c(0) = 0 .. c(n) = W of every submitted job, by its DISP_ADDR and
  // CONF_ADDR, from the pass procedure of the specification. A plane takes the cores of
  // the job whose address equals its first row, looked up at its first burst.
  typedef int cores_t[$];
  cores_t      submit_cores[logic [31:0]];
  int          submit_width[logic [31:0]];
  cores_t      plane_cores[int];

  // OBSERVED
  logic [7:0]  written[key_t];
  logic [31:0] plane_last[int];          // last byte written per plane
  int          plane_pass[int];          // pass of the last burst per plane
  int          job_pass[int];            // latest pass of either plane of a job (plane pair)
  int          last_pass = -1;           // pass of the last burst taken, -1 before one
  int          max_pass = -1;            // latest pass of any burst taken
  wburst_t     aw_q[$];
  int          w_pending = 0;            // W beats seen ahead of their AW
  logic [63:0] w_data_q[$];
  logic [7:0]  w_strb_q[$];
  logic        w_last_q[$];

  int          errors = 0;
  int          max_report = 10;
  longint      cycle = 0;
  longint      forbid_after = -1;        // new AR or AW valid after this cycle is an error
  longint      ar_rise = 0;
  longint      aw_rise = 0;
  logic        arvalid_q = 0;
  logic        awvalid_q = 0;
  int          bytes_written = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_report) $error("scoreboard: %s", msg);
  endfunction

  function automatic key_t key(int plane, logic [31:0] addr);
    return {plane[0], addr};
  endfunction

  // LOADING
  function automatic void expect_byte(logic [31:0] addr, logic [7:0] value, int row,
                                      bit unchecked);
    key_t k;
    k = key(row >> 16, addr);
    expected[k] = value;
    row_of[k] = row;
    if (unchecked) partial[k] = 1'b1;
  endfunction

  // A run may only name bytes of the plane it follows, so that it never hides another plane.
  function automatic void expect_undefined(int plane, logic [31:0] addr, int bytes);
    for (int i = 0; i < bytes; i++) begin
      key_t k;
      k = key(plane, addr + 32'(i));
      if (!expected.exists(k) || (row_of[k] >> 16) != plane) begin
        fail($sformatf("undefined run at 0x%08x of plane %0d names byte 0x%08x outside it", addr,
                       plane, addr + 32'(i)));
        return;
      end
      undefined[k] = 1'b1;
    end
  endfunction

  function automatic void expect_row(int row, logic [31:0] addr, int bytes);
    row_base[row] = addr;
    row_bytes[row] = bytes;
    if (!plane_rows.exists(row >> 16) || plane_rows[row >> 16] <= (row & 16'hFFFF))
      plane_rows[row >> 16] = (row & 16'hFFFF) + 1;
  endfunction

  function automatic void allow_read(logic [31:0] addr, int bytes);
    for (logic [31:0] beat = addr >> 3; beat <= (addr + 32'(bytes) - 1) >> 3; beat++)
      read_ok[beat[28:0]] = 1'b1;
    check_reads = 1;
  endfunction

  function automatic void expect_line(int row, logic [31:0] addr);
    line_base[row] = addr;
  endfunction

  // Passes of one SUBMIT, whether or not the engine accepts it. A descriptor whose
  // STRIPE rules fail gets one pass, since such a job never writes.
  function automatic void note_submit(logic [31:0] disp_addr, logic [31:0] conf_addr,
                                      int width, int pass_units, int margin_units);
    cores_t cores;
    int p;
    int m;
    int start;
    int core;
    int stop;
    int min_width;
    p = 16 * pass_units;
    m = 16 * margin_units;
    min_width = MAX_WIDTH < 64 ? MAX_WIDTH : 64;
    cores.push_back(0);
    if (width > MAX_WIDTH && p <= MAX_WIDTH && p - 2 * m >= 64) begin
      start = 0;
      core = 0;
      for (int k = 0; k < 64; k++) begin
        stop = start + p < width ? start + p : width;
        if (stop == width) break;
        core = stop - m;
        cores.push_back(core);
        start = core - m;
        if (start + p >= width && width - start < min_width)
          start = 16 * ((width - min_width) >> 4);
      end
    end
    cores.push_back(width);
    submit_cores[disp_addr] = cores;
    submit_cores[conf_addr] = cores;
    submit_width[disp_addr] = width;
    submit_width[conf_addr] = width;
  endfunction

  // Cores of a plane in bytes from its row start, one pass when no SUBMIT names it.
  function automatic void find_cores(int plane);
    cores_t cores;
    logic [31:0] base;
    int bytes;
    int width;
    int unit;
    bytes = row_bytes.exists(plane * 65536) ? row_bytes[plane * 65536] : 0;
    cores.push_back(0);
    cores.push_back(bytes);
    if (row_base.exists(plane * 65536)) begin
      base = row_base[plane * 65536];
      if (submit_cores.exists(base)) begin
        width = submit_width[base];
        unit = width > 0 ? bytes / width : 0;
        if (unit > 0 && unit * width == bytes) begin
          cores = submit_cores[base];
          foreach (cores[k]) cores[k] *= unit;
        end
      end
    end
    plane_cores[plane] = cores;
    if (cores.size() > 2) $display("  plane %0d: %0d stripe passes", plane, cores.size() - 1);
  endfunction

  function automatic int pass_of(int plane, int offset);
    if (!plane_cores.exists(plane)) find_cores(plane);
    for (int k = 0; k + 1 < plane_cores[plane].size(); k++)
      if (offset < plane_cores[plane][k+1]) return k;
    return plane_cores[plane].size() - 2;
  endfunction

  function automatic int passes_of(int plane);
    if (!plane_cores.exists(plane)) find_cores(plane);
    return plane_cores[plane].size() - 1;
  endfunction

  // A new job with its own planes: forget earlier expectations and writes.
  function automatic void clear();
    expected.delete();
    row_of.delete();
    line_base.delete();
    plane_cores.delete();
    row_base.delete();
    row_bytes.delete();
    plane_rows.delete();
    partial.delete();
    undefined.delete();
    written.delete();
    plane_last.delete();
    plane_pass.delete();
    job_pass.delete();
    last_pass = -1;
    max_pass = -1;
    read_ok.delete();
    check_reads = 0;
    bytes_written = 0;
    ar_order0.delete();
    ar_order1.delete();
    ar_order_on = 0;
  endfunction

  function automatic void expect_ar(logic [3:0] id, logic [31:0] addr, int beats);
    ar_t burst;
    burst.addr = addr;
    burst.beats = beats;
    if (id == 4'd0) ar_order0.push_back(burst);
    else ar_order1.push_back(burst);
    ar_order_on = 1;
  endfunction

  function automatic int ar_order_left();
    return ar_order0.size() + ar_order1.size();
  endfunction

  // The oldest expected burst of the ID must match.
  function automatic void check_ar_order(ref ar_t queue[$], input logic [3:0] id,
                                         input logic [31:0] addr, input int beats);
    ar_t burst;
    if (queue.size() == 0) begin
      fail($sformatf("AR 0x%08x on ID %0d beyond the expected fills", addr, id));
      return;
    end
    burst = queue.pop_front();
    if (burst.addr != addr || burst.beats != beats)
      fail($sformatf("AR 0x%08x, %0d beats on ID %0d, expected 0x%08x, %0d beats", addr, beats,
                     id, burst.addr, burst.beats));
  endfunction

  function automatic void clear_writes();
    written.delete();
    plane_last.delete();
    plane_pass.delete();
    job_pass.delete();
    last_pass = -1;
    max_pass = -1;
    bytes_written = 0;
  endfunction

  // COMPARISON
  // An undefined byte must lie in the other output plane of its job, or the job must write
  // into a beat of its inputs, which leaves both its output planes undefined. Without the
  // readable rows, no undefined byte is accepted.
  function automatic int unfounded_undefined(int max_list);
    bit hits_input[int];
    int count = 0;
    if (undefined.size() == 0) return 0;
    if (check_reads)
      foreach (expected[k]) if (read_ok.exists(k[31:3])) hits_input[(row_of[k] >> 16) >> 1] = 1'b1;
    foreach (undefined[k]) begin
      int plane;
      key_t other;
      plane = row_of[k] >> 16;
      other = {~k[32], k[31:0]};
      if (expected.exists(other) && (row_of[other] >> 16) == (plane ^ 1)) continue;
      if (hits_input.exists(plane >> 1)) continue;
      count++;
      if (count <= max_list)
        $display("  byte 0x%08x of plane %0d listed as undefined, but it overlaps no other plane",
                 k[31:0], plane);
    end
    return count;
  endfunction

  function automatic int undefined_written();
    int count = 0;
    foreach (undefined[k]) if (written.exists(k)) count++;
    return count;
  endfunction

  function automatic int check_output(int max_list);
    int mismatches;
    mismatches = unfounded_undefined(max_list);
    foreach (expected[k]) begin
      if (partial.exists(k)) continue;
      if (!written.exists(k)) begin
        mismatches++;
        if (mismatches <= max_list)
          $display("  byte 0x%08x of side %0d never written, expected 0x%02x", k[31:0], k[32],
                   expected[k]);
      end else if (!undefined.exists(k) && written[k] !== expected[k]) begin
        mismatches++;
        if (mismatches <= max_list)
          $display("  byte 0x%08x of side %0d written 0x%02x, expected 0x%02x", k[31:0], k[32],
                   written[k], expected[k]);
      end
    end
    foreach (plane_rows[plane]) begin
      int unexpected;
      if (plane % 2 != 0) continue;
      void'(removed_written(plane, unexpected, max_list));
      mismatches += unexpected;
    end
    return mismatches;
  endfunction

  // Bytes written to partial planes, where a job was cut short, against the model.
  function automatic int check_partial(int max_list);
    int mismatches;
    mismatches = unfounded_undefined(max_list);
    foreach (partial[k]) begin
      if (!written.exists(k) || undefined.exists(k) || written[k] === expected[k]) continue;
      mismatches++;
      if (mismatches <= max_list)
        $display("  byte 0x%08x of a partial plane written 0x%02x, expected 0x%02x", k[31:0],
                 written[k], expected[k]);
    end
    return mismatches;
  endfunction

  // REMOVED PIXELS
  // Even planes hold disparities and the next plane their confidence bytes. A pixel
  // written as disparity 0xFFFF with VALID set was removed by the speckle filter, and
  // it must be one that the expected planes remove, in partial planes too. Returns the
  // number of removed pixels written in the pair that starts at plane. Pixels with
  // undefined contents are left out.
  function automatic bit written_removed(logic [31:0] disp, logic [31:0] conf);
    key_t low;
    key_t high;
    key_t confidence;
    low = key(0, disp);
    high = key(0, disp + 32'd1);
    confidence = key(1, conf);
    if (!written.exists(low) || !written.exists(high) || !written.exists(confidence)) return 1'b0;
    if (undefined.exists(low) || undefined.exists(high) || undefined.exists(confidence))
      return 1'b0;
    return written[low] == 8'hFF && written[high] == 8'hFF && written[confidence][7];
  endfunction

  function automatic bit expected_removed(logic [31:0] disp, logic [31:0] conf);
    return expected[key(0, disp)] == 8'hFF && expected[key(0, disp + 32'd1)] == 8'hFF &&
        expected[key(1, conf)][7];
  endfunction

  function automatic int removed_written(int plane, output int unexpected, input int max_list);
    int count = 0;
    unexpected = 0;
    if (!plane_rows.exists(plane) || !plane_rows.exists(plane + 1)) return 0;
    for (int y = 0; y < plane_rows[plane]; y++) begin
      int disp_row;
      int conf_row;
      disp_row = plane * 65536 + y;
      conf_row = (plane + 1) * 65536 + y;
      if (!row_base.exists(disp_row) || !row_base.exists(conf_row)) continue;
      for (int x = 0; x < row_bytes[conf_row]; x++) begin
        logic [31:0] disp;
        logic [31:0] conf;
        disp = row_base[disp_row] + 32'(2 * x);
        conf = row_base[conf_row] + 32'(x);
        if (!written_removed(disp, conf)) continue;
        count++;
        if (!expected_removed(disp, conf)) begin
          unexpected++;
          if (unexpected <= max_list)
            $display("  pixel (%0d, %0d) of plane %0d written as removed, expected %02x%02x %02x",
                     x, y, plane, expected[key(0, disp + 32'd1)], expected[key(0, disp)],
                     expected[key(1, conf)]);
        end
      end
    end
    return count;
  endfunction

  // Bytes written to the expected planes, one "side addr value" line each, for failure
  // analysis.
  function automatic void dump(string name);
    int fd;
    fd = $fopen(name, "w");
    if (fd == 0) return;
    foreach (expected[k])
      if (written.exists(k)) $fdisplay(fd, "%0d %08x %02x", k[32], k[31:0], written[k]);
    $fclose(fd);
  endfunction

  function automatic int outstanding_w();
    return aw_q.size() + w_data_q.size();
  endfunction

  // WRITE BEAT CHECK
  // A burst writes the plane of its AWID. Within a pass the bursts of a plane rise. A
  // burst of a later pass, on either plane of its job, starts that pass for both planes,
  // and an earlier pass may not follow.
  function automatic void take_beat(logic [63:0] data, logic [7:0] strb, logic last);
    logic [31:0] base;
    int plane;
    int pass;
    int job;
    base = {aw_q[0].addr[31:3], 3'b000} + 32'(aw_q[0].sent * 8);
    for (int b = 0; b < 8; b++) begin
      logic [31:0] addr;
      key_t k;
      int row;
      addr = base + 32'(b);
      k = {aw_q[0].side, addr};
      if (!strb[b]) continue;
      if (!expected.exists(k)) begin
        fail($sformatf("write to 0x%08x outside the %s planes (AW 0x%08x)", addr,
                       aw_q[0].side ? "confidence" : "disparity", aw_q[0].addr));
        continue;
      end
      row = row_of[k];
      plane = row >> 16;
      pass = line_base.exists(row) ? pass_of(plane, int'(addr - line_base[row])) : 0;
      if (aw_q[0].row < 0) begin
        aw_q[0].row = row;
        aw_q[0].pass = pass;
        job = plane >> 1;
        if (job_pass.exists(job) && pass < job_pass[job])
          fail($sformatf("burst at 0x%08x of plane %0d is in pass %0d, after a burst of pass %0d",
                         aw_q[0].addr, plane, pass, job_pass[job]));
        else if (plane_last.exists(plane) && plane_pass[plane] == pass &&
                 addr <= plane_last[plane])
          fail($sformatf("burst at 0x%08x of plane %0d not above the previous one (0x%08x)",
                         aw_q[0].addr, plane, plane_last[plane]));
        if (!job_pass.exists(job) || pass > job_pass[job]) job_pass[job] = pass;
        plane_pass[plane] = pass;
        last_pass = pass;
        if (pass > max_pass) max_pass = pass;
      end else if (row != aw_q[0].row) begin
        fail($sformatf("burst at 0x%08x spans two rows or planes", aw_q[0].addr));
      end else if (pass != aw_q[0].pass) begin
        fail($sformatf("burst at 0x%08x spans passes %0d and %0d", aw_q[0].addr, aw_q[0].pass,
                       pass));
        aw_q[0].pass = pass;
      end
      if (written.exists(k))
        fail($sformatf("byte 0x%08x of the %s plane written twice", addr,
                       aw_q[0].side ? "confidence" : "disparity"));
      written[k] = data[8*b+:8];
      plane_last[plane] = addr;
      bytes_written++;
    end
    aw_q[0].sent++;
    if (aw_q[0].sent == aw_q[0].beats || last) void'(aw_q.pop_front());
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      arvalid_q <= 1'b0;
      awvalid_q <= 1'b0;
    end else begin
      arvalid_q <= arvalid && !arready;
      awvalid_q <= awvalid && !awready;
      if (arvalid && !arvalid_q) ar_rise = cycle;
      if (awvalid && !awvalid_q) aw_rise = cycle;

      if (arvalid && arready) begin
        if (forbid_after >= 0 && ar_rise > forbid_after)
          fail($sformatf("AR 0x%08x issued after the stop point (cycle %0d)", araddr, ar_rise));
        if (check_reads)
          for (int beat = 0; beat <= int'(arlen); beat++) begin
            logic [31:0] addr;
            addr = araddr + 32'(beat * 8);
            if (!read_ok.exists(addr[31:3]))
              fail($sformatf("read beat 0x%08x outside the input planes (AR 0x%08x)", addr,
                             araddr));
          end
        if (ar_order_on && arid == 4'd0) check_ar_order(ar_order0, arid, araddr, int'(arlen) + 1);
        if (ar_order_on && arid == 4'd1) check_ar_order(ar_order1, arid, araddr, int'(arlen) + 1);
      end

      if (awvalid && awready) begin
        wburst_t burst;
        if (forbid_after >= 0 && aw_rise > forbid_after)
          fail($sformatf("AW 0x%08x issued after the stop point (cycle %0d)", awaddr, aw_rise));
        burst.addr = awaddr;
        burst.side = awid[0];
        burst.beats = int'(awlen) + 1;
        burst.sent = 0;
        burst.row = -1;
        burst.pass = 0;
        aw_q.push_back(burst);
      end
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
      end
      while (aw_q.size() > 0 && w_data_q.size() > 0)
        take_beat(w_data_q.pop_front(), w_strb_q.pop_front(), w_last_q.pop_front());
    end
  end

endmodule
