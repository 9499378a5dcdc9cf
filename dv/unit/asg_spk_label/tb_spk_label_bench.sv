// One asg_spk_label under random frames, checked against a flood fill of the rule.
module tb_spk_label_bench #(
    parameter int MAX_WIDTH = 64,
    parameter int SPK_ROWS  = 4,
    parameter int JOBS      = 40,
    parameter int SEED      = 1,
    parameter int CORNER    = -1   // one corner job of the list below instead of JOBS
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int HELD = SPK_ROWS + 4;
  localparam int CW = $clog2(MAX_WIDTH);
  localparam int RW = $clog2(HELD);
  localparam int SW = RW + CW;
  localparam int MAX_H = 30;
  localparam int MAX_PIX = MAX_WIDTH * MAX_H;
  localparam int INVALID = 16'hFFFF;

  // DUT
  logic          rst_n = 1'b0;
  logic          job_start = 1'b0;
  logic          job_clear = 1'b0;
  logic [  15:0] par_width = '0;
  logic [  15:0] par_height = '0;
  logic [   7:0] par_spk_size = '0;
  logic [   7:0] par_spk_diff = '0;
  logic          pix_valid = 1'b0;
  logic          pix_ready;
  logic [  15:0] pix_disp = '0;
  logic [  10:0] rows_labelled;
  logic          label_done;
  logic          reg_valid;
  logic          reg_ready = 1'b0;
  logic [SW-1:0] reg_root;
  logic [SW-1:0] reg_tail_a;
  logic [SW-1:0] reg_head_b;
  logic [SW-1:0] reg_tail_b;
  logic          reg_has_b;
  logic [   8:0] reg_area;
  logic          link_wen;
  logic [SW-1:0] link_waddr;
  logic [SW-1:0] link_wdata;
  logic          flag_valid;
  logic          flag_ready = 1'b0;
  logic [SW-1:0] flag_slot;
  logic [   3:0] ecc_corr_cnt;
  logic [   3:0] ecc_uncorr_cnt;

  asg_spk_label #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .job_clear     (job_clear),
      .par_width     (par_width),
      .par_height    (par_height),
      .par_spk_size  (par_spk_size),
      .par_spk_diff  (par_spk_diff),
      .pix_valid     (pix_valid),
      .pix_ready     (pix_ready),
      .pix_disp      (pix_disp),
      .rows_labelled (rows_labelled),
      .label_done    (label_done),
      .reg_valid     (reg_valid),
      .reg_ready     (reg_ready),
      .reg_root      (reg_root),
      .reg_tail_a    (reg_tail_a),
      .reg_head_b    (reg_head_b),
      .reg_tail_b    (reg_tail_b),
      .reg_has_b     (reg_has_b),
      .reg_area      (reg_area),
      .link_wen      (link_wen),
      .link_waddr    (link_waddr),
      .link_wdata    (link_wdata),
      .flag_valid    (flag_valid),
      .flag_ready    (flag_ready),
      .flag_slot     (flag_slot),
      .ecc_corr_cnt  (ecc_corr_cnt),
      .ecc_uncorr_cnt(ecc_uncorr_cnt)
  );

  // FRAME AND REFERENCE
  int w;
  int h;
  int size;
  int diff;
  int disp            [MAX_PIX];
  int region          [MAX_PIX];  // region number of each pixel, -1 if invalid
  int n_regions;
  int r_area          [MAX_PIX];
  int r_first         [MAX_PIX];
  int r_last          [MAX_PIX];
  int r_root          [MAX_PIX];  // pixel index of the root
  bit r_removed       [MAX_PIX];
  bit r_handed        [MAX_PIX];
  int handed_count;
  int removable_count;
  int links           [  1<<SW];
  int queue           [MAX_PIX];
  bit dead            [MAX_PIX];  // row-line word lost: the pixel joins nothing
  bit cut             [MAX_PIX];  // row-above word lost: no join to the pixel above
  bit kept_root       [MAX_PIX];  // a record word of the region at this root is lost

  function automatic bit joined(int a, int b);
    if (dead[a] || dead[b]) return 0;
    if (b == a - w && cut[a]) return 0;
    if (a == b - w && cut[b]) return 0;
    return disp[a] != INVALID && disp[b] != INVALID &&
        ((disp[a] > disp[b]) ? disp[a] - disp[b] : disp[b] - disp[a]) <= diff;
  endfunction

  function automatic int slot_of(int p);
    int y = p / w;
    int x = p % w;
    return ((y % HELD) << CW) | x;
  endfunction

  // Place of a pixel in labelling order: even rows left to right, odd rows
  // right to left.
  function automatic int order_of(int p);
    int y = p / w;
    int x = p % w;
    return y * w + ((y % 2 == 1) ? w - 1 - x : x);
  endfunction

  // The pool entry of region r, where every region takes an entry at its root
  // and the counter is not spent: entries are handed out in the order in
  // which the roots are labelled.
  function automatic int entry_of(int r);
    int n = 0;
    for (int q = 0; q < n_regions; q++) if (order_of(r_root[q]) < order_of(r_root[r])) n++;
    return n;
  endfunction

  // Last pixel in scan order of region r in row y.
  function automatic int last_in_row(int r, int y);
    int found = -1;
    for (int x = 0; x < w; x++) begin
      if (region[y*w+x] == r && (found < 0 || y % 2 == 0)) found = y * w + x;
    end
    return found;
  endfunction

  function automatic void flood();
    int head;
    int tail;
    int p;
    int q;
    int y;
    int x;
    for (p = 0; p < w * h; p++) region[p] = -1;
    n_regions = 0;
    for (p = 0; p < w * h; p++) begin
      if (disp[p] == INVALID || dead[p] || region[p] >= 0) continue;
      head = 0;
      tail = 0;
      queue[tail++] = p;
      region[p] = n_regions;
      r_area[n_regions] = 0;
      r_first[n_regions] = p / w;
      r_last[n_regions] = p / w;
      while (head < tail) begin
        q = queue[head++];
        y = q / w;
        x = q % w;
        r_area[n_regions]++;
        if (y < r_first[n_regions]) r_first[n_regions] = y;
        if (y > r_last[n_regions]) r_last[n_regions] = y;
        if (x > 0 && region[q-1] < 0 && joined(q, q - 1)) begin
          region[q-1]   = n_regions;
          queue[tail++] = q - 1;
        end
        if (x < w - 1 && region[q+1] < 0 && joined(q, q + 1)) begin
          region[q+1]   = n_regions;
          queue[tail++] = q + 1;
        end
        if (y > 0 && region[q-w] < 0 && joined(q, q - w)) begin
          region[q-w]   = n_regions;
          queue[tail++] = q - w;
        end
        if (y < h - 1 && region[q+w] < 0 && joined(q, q + w)) begin
          region[q+w]   = n_regions;
          queue[tail++] = q + w;
        end
      end
      n_regions++;
    end
    // root: first pixel of the first row in that row's scan order
    for (int r = 0; r < n_regions; r++) r_root[r] = -1;
    for (p = 0; p < w * h; p++) begin
      if (region[p] < 0) continue;
      y = p / w;
      if (y != r_first[region[p]]) continue;
      if (r_root[region[p]] < 0) r_root[region[p]] = p;
      else if (y % 2 == 1) r_root[region[p]] = p;  // right to left: last in raster order
    end
    removable_count = 0;
    for (int r = 0; r < n_regions; r++) begin
      r_removed[r] = (r_area[r] <= size) && (r_last[r] - r_first[r] + 1 <= SPK_ROWS) &&
          !kept_root[r_root[r]];
      r_handed[r] = 1'b0;
      if (r_removed[r]) removable_count++;
    end
    handed_count = 0;
  endfunction

  // FRAME FAMILIES
  // A generator of its own keeps the frames the same in every simulator.
  int unsigned rng_state = 32'h1234_5678;

  function automatic int pick(int lo, int hi);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return lo + int'(rng_state % (hi - lo + 1));
  endfunction

  task automatic make_frame(int family);
    int levels;
    int step;
    int holes;
    int v;
    int y;
    int x;
    int n;
    for (int p = 0; p < w * h; p++) disp[p] = INVALID;
    case (family)
      0: begin  // dense small regions
        levels = pick(2, 6);
        step   = pick(0, 4) == 0 ? 1 : pick(2, 120);
        holes  = pick(0, 50);
        for (int p = 0; p < w * h; p++)
        disp[p] = (pick(0, 99) < holes) ? INVALID : pick(0, levels - 1) * step;
      end
      1: begin  // random walks
        n = pick(1, w * h / 4);
        for (int b = 0; b < n; b++) begin
          v = pick(0, 400);
          y = pick(0, h - 1);
          x = pick(0, w - 1);
          for (int s = pick(1, 30); s > 0; s--) begin
            disp[y*w+x] = v;
            case (pick(
                0, 3
            ))
              0: x = (x < w - 1) ? x + 1 : x;
              1: x = (x > 0) ? x - 1 : x;
              2: y = (y < h - 1) ? y + 1 : y;
              default: y = (y > 0) ? y - 1 : y;
            endcase
          end
        end
      end
      2: begin  // combs: prongs every second column from one bar, of staggered lengths
        n = pick(1, 3);
        for (int c = 0; c < n; c++) begin
          int prongs = pick(2, (w + 1) / 2);
          int len = pick(1, h - 2);
          int top = pick(0, h - len - 1);
          int stagger = pick(0, 2);
          bit bar_below = pick(0, 1);
          bit rising = pick(0, 1);
          v = pick(0, 3) * 300 + 50;
          for (int i = 0; i < prongs; i++) begin
            int col = rising ? 2 * i : 2 * (prongs - 1 - i);
            int plen = len - stagger * i;
            if (plen < 1) plen = 1;
            for (int k = 0; k < plen; k++) begin
              y = bar_below ? top + len - 1 - k : top + 1 + k;
              if (col < w && y >= 0 && y < h) disp[y*w+col] = v;
            end
          end
          y = bar_below ? top + len : top;
          for (x = 0; x < 2 * prongs - 1 && x < w; x++) disp[y*w+x] = v;
        end
        for (int s = pick(0, w); s > 0; s--) begin
          int p = pick(0, w * h - 1);
          if (disp[p] == INVALID) disp[p] = pick(0, 1) ? 50 : 1000;
        end
      end
      3: begin  // ramps and noise, joins that do not chain
        for (y = 0; y < h; y++)
        for (x = 0; x < w; x++)
        disp[y*w+x] = (pick(0, 3) == 0) ? INVALID : x * pick(0, 3) + 2 * y + pick(0, 4);
      end
      5: begin  // rectangles of one level each on a grid of pitch 7, never touching
        for (y = 0; y < h; y += 7) begin
          for (x = 0; x < w; x += 7) begin
            int rw = pick(1, 5);
            int rh = pick(1, 6);
            if (pick(0, 3) == 0) continue;
            v = pick(1, 60) * 10;
            for (int yy = y; yy < y + rh && yy < h; yy++)
            for (int xx = x; xx < x + rw && xx < w; xx++) disp[yy*w+xx] = v;
          end
        end
      end
      default: begin  // single pixels of alternating level
        for (y = 0; y < h; y++)
        for (x = 0; x < w; x++)
        disp[y*w+x] = ((x + y) % 2 == 0) ? 100 : ((pick(0, 1) == 0) ? INVALID : 300);
      end
    endcase
  endtask

  // DRIVERS
  int valid_pct;
  int ready_pct;
  bit running = 1'b0;

  task automatic drive_pixels();
    for (int p = 0; p < w * h; p++) begin
      while (pick(
          0, 99
      ) >= valid_pct) begin
        pix_valid <= 1'b0;
        @(posedge clk);
      end
      pix_valid <= 1'b1;
      pix_disp  <= disp[p][15:0];
      @(posedge clk);
      while (!pix_ready) @(posedge clk);
    end
    pix_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (link_wen) links[link_waddr] = int'(link_wdata);
  end

  always @(posedge clk) begin
    reg_ready  <= running && (pick(0, 99) < ready_pct);
    flag_ready <= running && (pick(0, 99) < ready_pct);
  end


  // HAND-OVERS, FLAGS AND SECDED COUNTS
  bit exp_flag[1<<SW];
  bit got_flag[1<<SW];
  int exp_corr;
  int exp_uncorr;
  int got_corr;
  int got_uncorr;

  always @(posedge clk) begin
    if (rst_n && reg_valid && reg_ready) check_region();
    if (rst_n && flag_valid && flag_ready) begin
      got_flag[flag_slot] = 1'b1;
      if (!exp_flag[flag_slot]) begin
        $display("ERROR %m: flag for slot %0d that no injected error explains", flag_slot);
        errors++;
      end
    end
    if (rst_n && running) begin
      got_corr += int'(ecc_corr_cnt);
      got_uncorr += int'(ecc_uncorr_cnt);
    end
  end

  task automatic check_region();
    int slots [$];
    int s;
    int r;
    int n;
    bit found;
    s = int'(reg_root);
    n = 0;
    forever begin
      slots.push_back(s);
      if (s == int'(reg_tail_a) || ++n > 600) break;
      s = links[s];
    end
    if (reg_has_b) begin
      s = int'(reg_head_b);
      forever begin
        slots.push_back(s);
        if (s == int'(reg_tail_b) || ++n > 600) break;
        s = links[s];
      end
    end
    found = 1'b0;
    for (r = 0; r < n_regions && !found; r++) begin
      if (r_removed[r] && !r_handed[r] && slot_of(r_root[r]) == int'(reg_root)) found = 1'b1;
    end
    r--;
    if (!found) begin
      $display("ERROR %m: region with root slot %0d handed over, no removable region has it",
               reg_root);
      errors++;
      return;
    end
    r_handed[r] = 1'b1;
    handed_count++;
    if (slots.size() != r_area[r] || int'(reg_area) != r_area[r] || reg_has_b != (r_area[r] >= 2))
    begin
      $display(
          "ERROR %m: region %0d of area %0d handed with area %0d, has_b %0d, %0d slots in its lists",
          r, r_area[r], reg_area, reg_has_b, slots.size());
      errors++;
      return;
    end
    for (int p = 0; p < w * h; p++) begin
      if (region[p] == r) begin
        found = 1'b0;
        foreach (slots[i]) if (slots[i] == slot_of(p)) found = 1'b1;
        if (!found) begin
          $display("ERROR %m: pixel %0d,%0d of region %0d is not in its lists", p / w, p % w, r);
          errors++;
          return;
        end
      end
    end
  endtask

  // every removable region that ends three rows before the count is handed over
  int last_rows = 0;
  always @(posedge clk) begin
    if (running && int'(rows_labelled) != last_rows) begin
      if (int'(rows_labelled) != last_rows + 1) begin
        $display("ERROR %m: rows_labelled jumped from %0d to %0d", last_rows, rows_labelled);
        errors++;
      end
      last_rows = int'(rows_labelled);
      for (int r = 0; r < n_regions; r++) begin
        if (r_removed[r] && !r_handed[r] && r_last[r] <= last_rows - 3) begin
          $display("ERROR %m: rows_labelled %0d but region %0d ending on row %0d not handed over",
                   last_rows, r, r_last[r]);
          errors++;
          r_handed[r] = 1'b1;
        end
      end
    end
  end


  // +frame4=<file> or +frame16=<file> replays a frame of a FRAME line, its
  // numbers without the word FRAME.
  function automatic bit load_frame();
    string name;
    int fd;
    int rows;
    int mw;
    if (!$value$plusargs($sformatf("frame%0d=%%s", SPK_ROWS), name)) return 0;
    fd = $fopen(name, "r");
    void'($fscanf(fd, "%d %d %d %d %d %d", w, h, size, diff, rows, mw));
    for (int p = 0; p < w * h; p++) void'($fscanf(fd, "%d", disp[p]));
    $fclose(fd);
    return 1;
  endfunction

  // A failing frame goes to the log, one FRAME line, for a replay with +frame4.
  task automatic dump_frame();
    string line;
    line = $sformatf("FRAME %0d %0d %0d %0d %0d %0d", w, h, size, diff, SPK_ROWS, MAX_WIDTH);
    for (int p = 0; p < w * h; p++) line = {line, $sformatf(" %0d", disp[p])};
    $display("%s", line);
  endtask

  // SECDED INJECTION
  // One flip in one labeller RAM, at a word whose reads the frame fixes: a
  // row-line pixel, a row-above word, the parent or fields word of a region
  // root, or a root-list entry. Frames of separated rectangles have no
  // merges, so every read of these words follows from the geometry.
  localparam int INJ_LINE = 0;
  localparam int INJ_UP = 1;
  localparam int INJ_PARENT = 2;
  localparam int INJ_FIELDS = 3;
  localparam int INJ_LIST = 4;

  int inj_kind;
  bit inj_double;
  int inj_region;
  int inj_slot;

  function automatic int region_pick(bit removable_only, int min_rows);
    int tries = 0;
    int r;
    if (n_regions == 0) return -1;
    do begin
      r = pick(0, n_regions - 1);
      tries++;
    end while (tries < 200 &&
               ((removable_only && !r_removed[r]) || (r_last[r] - r_first[r] + 1 < min_rows)));
    return (tries < 200) ? r : -1;
  endfunction

  function automatic int last_pixel(int r);  // last pixel of region r in its last row
    return last_in_row(r, r_last[r]);
  endfunction

  // Plans the flip and the outcome it must have; returns 0 when the frame has
  // no suitable word.
  function automatic bit plan_injection();
    int p;
    int r;
    int lookups;
    exp_corr   = 0;
    exp_uncorr = 0;
    inj_kind   = pick(INJ_LINE, INJ_LIST);
    inj_double = pick(0, 1);
    inj_region = -1;
    case (inj_kind)
      INJ_LINE: begin
        p = pick(0, w * h - 1);
        inj_slot = p;
        if (inj_double) begin
          dead[p] = 1'b1;
          exp_flag[slot_of(p)] = 1'b1;
        end
      end
      INJ_UP: begin
        p = pick(w, w * h - 1);
        inj_slot = p;
        if (inj_double) begin
          cut[p] = 1'b1;
          exp_flag[slot_of(p)] = 1'b1;
        end
      end
      INJ_PARENT: begin
        r = region_pick(1, 2);
        if (r < 0) return 0;
        inj_region = r;
        // every pixel below a pixel of the region looks up its root; a damaged
        // word flags the pixel above each lookup that reads it
        lookups = 0;
        for (p = w; p < w * h; p++) begin
          if (region[p] == r && region[p-w] == r && (!inj_double || p / w == r_first[r] + 1)) begin
            lookups++;
            if (inj_double) exp_flag[slot_of(p-w)] = 1'b1;
          end
        end
        if (inj_double) begin
          kept_root[r_root[r]] = 1'b1;
          exp_uncorr = lookups;
        end else begin
          exp_corr = lookups;
        end
      end
      default: begin  // INJ_FIELDS, INJ_LIST
        r = region_pick(1, 1);
        if (r < 0) return 0;
        inj_region = r;
        // The first check to read a damaged record is that of the run end in
        // the row before the last, which flags that run end; a damaged
        // root-list word flags the run end that wrote it.
        if (inj_double) begin
          kept_root[r_root[r]] = 1'b1;
          if (inj_kind == INJ_FIELDS && r_last[r] > r_first[r])
            exp_flag[slot_of(last_in_row(r, r_last[r] - 1))] = 1'b1;
          else exp_flag[slot_of(last_pixel(r))] = 1'b1;
        end
      end
    endcase
    if (inj_kind != INJ_PARENT) begin
      if (inj_double) exp_uncorr = 1;
      else exp_corr = 1;
    end
    // The root's fields word is read by the root-list checks of the region's
    // last two rows; the first uncorrectable read rewrites it as kept.
    if (inj_kind == INJ_FIELDS && !inj_double && r_last[inj_region] > r_first[inj_region])
      exp_corr = 2;
    return 1;
  endfunction

  // Arms the flip before the first pixel; the root's fields word is flipped
  // in its last write, when the region's last row is decided.
  task automatic arm_injection();
    int mask = inj_double ? 3 : 1;
    int y;
    int x;
    int p;
    case (inj_kind)
      INJ_LINE: begin
        y = inj_slot / w;
        x = inj_slot % w;
        dut.u_lines.arm_flip(((y % 3) << CW) | x, y / 3 + 1, mask);
      end
      INJ_UP: begin
        y = inj_slot / w;
        x = inj_slot % w;
        dut.u_up.arm_flip(x, y, mask);
      end
      INJ_PARENT: begin
        // the creation is the first write of the region's entry in the job
        dut.u_parent.arm_flip(entry_of(inj_region), 1, mask);
      end
      INJ_LIST: begin
        p = last_pixel(inj_region);
        y = p / w;
        x = p % w;
        dut.u_list.arm_flip(((y % 3) << CW) | x, y / 3 + 1, mask);
      end
      default: begin
        fork
          begin
            // the row before's last write lands two cycles after its decision
            wait (int'(dut.u_out.exec_y_reg) == r_last[inj_region]);
            repeat (3) @(posedge clk);
            dut.u_fields.arm_flip(entry_of(inj_region), 1, mask);
          end
        join_none
      end
    endcase
  endtask

  task automatic disarm();
    dut.u_fields.arm_flip(0, 1 << 30, 0);
    dut.u_lines.arm_flip(0, 1 << 30, 0);
    dut.u_up.arm_flip(0, 1 << 30, 0);
    dut.u_parent.arm_flip(0, 1 << 30, 0);
    dut.u_list.arm_flip(0, 1 << 30, 0);
  endtask

  task automatic check_outcome(int job);
    if (got_corr != exp_corr || got_uncorr != exp_uncorr) begin
      $display(
          "ERROR %m: job %0d (flip %0d, double %0d): %0d corrected and %0d uncorrectable reads, expected %0d and %0d",
          job, inj_kind, inj_double, got_corr, got_uncorr, exp_corr, exp_uncorr);
      errors++;
    end
    for (int sl = 0; sl < (1 << SW); sl++) begin
      if (exp_flag[sl] && !got_flag[sl]) begin
        $display("ERROR %m: job %0d: slot %0d not flagged", job, sl);
        errors++;
      end
    end
  endtask

  // Without a damaged word no lookup needs the repair's third hop; the
  // replays keep every chain within two.
  int repairs;
  int most_live;
  always @(posedge clk) begin
    if (job_start) repairs = 0;
    else if (rst_n && dut.u_fix.state_reg == 4'd1) repairs++;
    if (job_start) most_live = 0;
    else if (rst_n && int'(dut.u_pool.live_count) > most_live) most_live = int'(dut.u_pool.live_count);
  end

  // DIRECTED FRAMES
  // Chains of merges that need the second hop of a lookup, the comb of the
  // design review, and a lost replay (row-above word of pixel 2,8 damaged)
  // whose chain was last changed seven pixels before, so that only the
  // repair's third hop finds the root; then the same frame undamaged. Three
  // worst frames of the entry pool at the full width follow: a checkerboard
  // of single pixels, and checkerboard rows that alternate with rows merging
  // every region above into one run, once with large regions and once with
  // every merged run kept. The last is the frame of the design review whose
  // lookup at (25,2) needs both parent reads.
  localparam int DIRECTED = 9;
  localparam int POOL_FRAME = 5;

  function automatic bit directed_frame(int k);
    int rows  [$];
    int lines;
    for (int p = 0; p < MAX_PIX; p++) disp[p] = INVALID;
    w = 16;
    h = 8;
    case (k)
      0: begin
        size  = 251;
        diff  = 50;
        rows  = '{3, 79, -1, -1, 3, 82, 57, 32, 12, 9, 10, 68};
        lines = 4;
      end
      1: begin
        size = 30;
        diff = 201;
        rows = '{
            -1,
            -1,
            -1,
            -1,
            -1,
            177,
            -1,
            -1,
            -1,
            -1,
            177,
            -1,
            389,
            -1,
            -1,
            323,
            -1,
            389,
            265,
            164,
            158,
            164,
            164,
            164,
            164
        };
        lines = 5;
      end
      8: begin
        if (MAX_WIDTH < 26) return 0;
        w = 26;
        h = 8;
        size = 255;
        diff = 50;
        disp[10] = 100;
        disp[15] = 0;
        disp[w+10] = 100;
        for (int x = 15; x <= 25; x++) disp[w+x] = 20;
        for (int x = 10; x <= 15; x++) disp[2*w+x] = 80;
        for (int x = 16; x <= 18; x++) disp[2*w+x] = 60;
        disp[2*w+25] = 20;
        return 1;
      end
      5, 6, 7: begin
        w = MAX_WIDTH;
        h = 16;
        size = (k == 7) ? 3 : 255;
        diff = 0;
        for (int y = 0; y < h; y++) begin
          for (int x = 0; x < w; x++) begin
            // each pair of rows has levels of its own
            int level = 100 + 10 * (y / 2);
            if (k == 5 || y % 2 == 0) disp[y*w+x] = ((x + y) % 2 == 0) ? level : level + 5000;
            else disp[y*w+x] = level;
          end
        end
        return 1;
      end
      2: begin  // prongs at columns 0, 10, 20 from rows 6, 4, 2, bar on rows 8 and 9
        if (MAX_WIDTH < 21) return 0;
        w = 21;
        h = 10;
        size = 255;
        diff = 0;
        for (int y = 6; y < 8; y++) disp[y*w] = 5;
        for (int y = 4; y < 8; y++) disp[y*w+10] = 5;
        for (int y = 2; y < 8; y++) disp[y*w+20] = 5;
        for (int x = 0; x < w; x++) begin
          disp[8*w+x] = 5;
          disp[9*w+x] = 5;
        end
        return 1;
      end
      3, 4: begin
        size = 255;
        diff = 2;
        rows = '{
            4,
            -1,
            2,
            -1,
            -1,
            -1,
            2,
            0,
            0,
            3,
            2,
            3,
            4,
            -1,
            0,
            1,
            2,
            1,
            0,
            -1,
            2,
            4,
            -1,
            2,
            3,
            4,
            3,
            4,
            3,
            -1,
            -1,
            -1,
            4,
            -1,
            -1,
            4
        };
        lines = 12;
      end
    endcase
    // rows holds lines values a row
    for (int i = 0; i < rows.size(); i++) if (rows[i] >= 0) disp[(i/lines)*w+(i%lines)] = rows[i];
    return 1;
  endfunction

  // CORNER JOBS
  // Each runs alone in a testbench of its own:
  // - a stale root in stage 6 that the decision before corrects, which must
  //   not freeze a slot for a repair;
  // - two single pixels of row 1 whose root slots differ in bits 0 and 1,
  //   the right one with double flips in its record and its parent word, so
  //   that the repair of its root-list entry reads a damaged parent word and
  //   then the damaged record again;
  // - the lost replay of directed frame 3 with a double flip in the record
  //   that the repair reads for the root it finds;
  // - an abort three cycles after a corrected row-line read, which must have
  //   been counted by then.
  localparam int CORNER_STALE = 0;
  localparam int CORNER_ENTRY_HOP = 1;
  localparam int CORNER_LOST_RECORD = 2;
  localparam int CORNER_ABORT_COUNT = 3;
  localparam int REPAIR_STATE_REC = 6;  // state of asg_spk_label_fix that takes the record

  bit corner_damage = 1'b0;
  bit corner_abort = 1'b0;

  function automatic void corner_frame(int k);
    int stale[$];
    for (int p = 0; p < MAX_PIX; p++) disp[p] = INVALID;
    corner_damage = 1'b0;
    case (k)
      CORNER_STALE: begin
        w = 27;
        h = 8;
        size = 255;
        diff = 52;
        stale = '{
            0,
            -1,
            -1,
            93,
            -1,
            -1,
            62,
            62,
            -1,
            0,
            -1,
            -1,
            62,
            31,
            62,
            93,
            31,
            31,
            0,
            0,
            0,
            0,
            31,
            -1,
            -1,
            -1,
            31
        };
        for (int i = 0; i < stale.size(); i++) begin
          if (stale[i] >= 0) disp[(i/9)*w+5+(i%9)] = stale[i];
        end
      end
      CORNER_ENTRY_HOP: begin
        w = 16;
        h = 8;
        size = 1;
        diff = 0;
        disp[w] = 100;
        disp[w+3] = 100;
        corner_damage = 1'b1;
        kept_root[w+3] = 1'b1;
        exp_flag[slot_of(w+3)] = 1'b1;
        exp_uncorr = 3;
      end
      CORNER_LOST_RECORD: begin
        void'(directed_frame(3));
        corner_damage = 1'b1;
        cut[2*w+8] = 1'b1;
        exp_flag[slot_of(2*w+8)] = 1'b1;
        exp_uncorr = 2;
      end
      default: begin
        w = 16;
        h = 8;
        size = 255;
        diff = 0;
        for (int p = 0; p < w * h; p++) disp[p] = 100;
        exp_corr = 1;
      end
    endcase
  endfunction

  // The lost record: the region of pixel (11, 2), whose lookup makes the
  // repair, is kept and the pixel above it flagged.
  function automatic int lost_record_root();
    return r_root[region[2*w+11]];
  endfunction

  task automatic corner_arm(int k);
    case (k)
      CORNER_ENTRY_HOP: begin
        // row 1 runs right to left, so the right pixel takes entry 0
        dut.u_fields.arm_flip(0, 1, 12);
        dut.u_parent.arm_flip(0, 1, 3);
      end
      CORNER_LOST_RECORD: begin
        dut.u_up.arm_flip(8, 2, 3);
        fork
          begin
            // flip the record in the cycle its read is issued
            wait (dut.u_fix.fields_ren && dut.u_fix.after_reg == REPAIR_STATE_REC);
            @(negedge clk);
            dut.u_fields.arm_flip(dut.u_fix.fields_raddr, 0, 12);
          end
        join_none
      end
      CORNER_ABORT_COUNT: begin
        dut.u_lines.arm_flip((1 << CW) | 5, 1, 1);
        fork
          begin
            @(posedge clk iff dut.u_lines.corr);
            repeat (3) @(posedge clk);
            corner_abort = 1'b1;
          end
        join_none
      end
      default: ;
    endcase
  endtask

  // JOBS
  int jobs_run = 0;
  int aborted = 0;
  int total_handed = 0;
  int total_cycles = 0;
  int total_pixels = 0;

  initial begin
    int family;
    int cycles;
    int abort_at;
    bit inject;
    bit abort;
    int seed;
    int jobs;
    errors = 0;
    done   = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = JOBS;
    if (CORNER >= 0) jobs = 1;
    rng_state = 32'(SEED * 7919 + seed * 104729 + 1);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int job = 0; job < jobs; job++) begin
      w = pick(8, MAX_WIDTH);
      h = pick(8, MAX_H);
      size = (pick(0, 3) == 0) ? 255 : pick(1, 40);
      diff = (pick(0, 3) == 0) ? 0 : pick(0, 255);
      family = pick(0, 4);
      valid_pct = pick(0, 1) ? 100 : pick(20, 100);
      ready_pct = pick(0, 1) ? 100 : pick(5, 100);
      // +full offers a pixel every cycle and takes every region at once
      if ($test$plusargs("full")) begin
        valid_pct = 100;
        ready_pct = 100;
      end
      inject = (job >= DIRECTED) && (job % 3 == 2);
      abort = (job >= DIRECTED) && (job % 7 == 6) && !inject;
      corner_abort = 1'b0;
      if (inject) family = 5;
      for (int p = 0; p < MAX_PIX; p++) begin
        dead[p] = 1'b0;
        cut[p] = 1'b0;
        kept_root[p] = 1'b0;
      end
      for (int sl = 0; sl < (1 << SW); sl++) begin
        exp_flag[sl] = 1'b0;
        got_flag[sl] = 1'b0;
      end
      got_corr   = 0;
      got_uncorr = 0;
      exp_corr   = 0;
      exp_uncorr = 0;
      make_frame(family);
      if (CORNER >= 0) corner_frame(CORNER);
      else if (job < DIRECTED && !directed_frame(job)) continue;
      if (load_frame()) job = jobs;
      flood();
      if (inject) begin
        if (plan_injection()) flood();
        else inject = 1'b0;
      end
      if (CORNER == CORNER_LOST_RECORD) begin
        kept_root[lost_record_root()] = 1'b1;
        exp_flag[slot_of(w + 11)] = 1'b1;
        flood();
      end
      if (CORNER < 0 && job == 3) begin
        // lost replay: the word row 1 writes at column 8 reaches row 2 damaged
        inject = 1'b1;
        inj_kind = INJ_UP;
        inj_double = 1'b1;
        inj_slot = 2 * w + 8;
        cut[inj_slot] = 1'b1;
        exp_flag[slot_of(inj_slot)] = 1'b1;
        exp_uncorr = 1;
        flood();
      end
      par_width <= 16'(w);
      par_height <= 16'(h);
      par_spk_size <= 8'(size);
      par_spk_diff <= 8'(diff);
      last_rows = 0;
      @(posedge clk);
      job_start <= 1'b1;
      @(posedge clk);
      job_start <= 1'b0;
      running = 1'b1;
      if (inject) arm_injection();
      if (CORNER >= 0) corner_arm(CORNER);
      abort = abort || (CORNER == CORNER_ABORT_COUNT);
      fork
        drive_pixels();
      join_none
      cycles   = 0;
      abort_at = (abort && CORNER < 0) ? pick(1, 4 * w * h) : -1;
      while (!label_done && cycles < 40 * w * h + 20000 && cycles != abort_at && !corner_abort) begin
        @(posedge clk);
        cycles++;
      end
      if (abort) begin
        // a clear or a unit reset in mid-frame, then a job from its first cycle
        disable fork;
        pix_valid <= 1'b0;
        if (job % 2 == 0) job_clear <= 1'b1;
        else rst_n <= 1'b0;
        @(posedge clk);
        running = 1'b0;
        repeat (job % 2 == 0 ? 1 : 3) @(posedge clk);
        if (reg_valid || flag_valid || pix_ready) begin
          $display("ERROR %m: job %0d: output or input open after the %s", job,
                   job % 2 == 0 ? "clear" : "reset");
          errors++;
        end
        job_clear <= 1'b0;
        rst_n <= 1'b1;
        aborted++;
        if (CORNER == CORNER_ABORT_COUNT && (got_corr != exp_corr || got_uncorr != 0)) begin
          $display("ERROR %m: %0d corrected reads counted before the abort, expected %0d",
                   got_corr, exp_corr);
          errors++;
        end
        continue;
      end
      // the last hand-over may still be in the handshake
      repeat (4) @(posedge clk);
      disable fork;
      pix_valid <= 1'b0;
      running = 1'b0;
      if (!label_done) begin
        $display(
            "DEBUG rows_labelled %0d front_y %0d in_y %0d marks empty %0d regcount %0d pend %0d",
            rows_labelled, dut.front_y_reg, dut.in_y_reg, dut.u_out.mark_empty, dut.u_out.reg_count,
            dut.u_out.flag_pend_v_reg);
        $display("ERROR %m: job %0d (%0dx%0d, family %0d) did not finish", job, w, h, family);
        errors++;
      end
      check_outcome(job);
      if (!inject && !corner_damage && repairs != 0) begin
        $display("ERROR %m: job %0d needed %0d repairs without a damaged word", job, repairs);
        errors++;
      end
      if (CORNER < 0 && job == 3 && repairs == 0) begin
        $display("ERROR %m: the lost replay took no repair");
        errors++;
      end
      if (CORNER < 0 && job >= POOL_FRAME && job < POOL_FRAME + 3) begin
        $display("%m: job %0d (%0dx%0d, size %0d): at most %0d live pool entries, bound %0d", job, w,
                 h, size, most_live, 2 * w + 3);
      end
      disarm();
      jobs_run++;
      total_handed += handed_count;
      total_cycles += cycles;
      total_pixels += w * h;
      if (handed_count != removable_count) begin
        $display(
            "ERROR %m: job %0d (%0dx%0d, family %0d, size %0d, diff %0d): %0d of %0d regions handed",
            job, w, h, family, size, diff, handed_count, removable_count);
        errors++;
      end
      if (errors > 0) begin
        dump_frame();
        break;
      end
      @(posedge clk);
      job_clear <= 1'b1;
      @(posedge clk);
      job_clear <= 1'b0;
    end
    $display("%m: %0d jobs, %0d aborted, %0d regions handed over, %0d cycles for %0d pixels",
             jobs_run, aborted, total_handed, total_cycles, total_pixels);
    done = 1'b1;
  end

endmodule
