// Unit testbench of asg_spk_walk on slot lists that it builds itself.
module tb_asg_spk_walk;

  parameter int MAX_WIDTH = 64;
  parameter int SPK_ROWS = 8;

  localparam int HELD = SPK_ROWS + 4;
  localparam int ROW_W = $clog2(HELD);
  localparam int COL_W = $clog2(MAX_WIDTH);
  localparam int SLOT_W = ROW_W + COL_W;
  localparam int SLOTS = HELD * MAX_WIDTH;
  localparam int WATCHDOG = 2_000_000;

  // DUT SIGNALS
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              clear = 1'b0;
  logic              reg_valid = 1'b0;
  logic              reg_ready;
  logic [SLOT_W-1:0] reg_root = '0;
  logic [SLOT_W-1:0] reg_tail_a = '0;
  logic [SLOT_W-1:0] reg_head_b = '0;
  logic [SLOT_W-1:0] reg_tail_b = '0;
  logic              reg_has_b = 1'b0;
  logic [       8:0] reg_area = '0;
  logic              link_write = 1'b0;
  logic [ ROW_W-1:0] link_write_row = '0;
  logic              link_ren;
  logic [SLOT_W-1:0] link_raddr;
  logic [SLOT_W-1:0] link_rdata = '0;
  logic              link_uncorr = 1'b0;
  logic              mark_wen;
  logic [SLOT_W-1:0] mark_waddr;
  logic              flag_valid;
  logic              flag_ready = 1'b0;
  logic [SLOT_W-1:0] flag_slot;
  logic              walk_done;
  logic [SLOT_W+1:0] commit_count;
  logic [SLOT_W+1:0] mark_count;

  always #5 clk = ~clk;

  asg_spk_walk #(
      .MAX_WIDTH(MAX_WIDTH),
      .SPK_ROWS (SPK_ROWS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .reg_valid     (reg_valid),
      .reg_ready     (reg_ready),
      .reg_root      (reg_root),
      .reg_tail_a    (reg_tail_a),
      .reg_head_b    (reg_head_b),
      .reg_tail_b    (reg_tail_b),
      .reg_has_b     (reg_has_b),
      .reg_area      (reg_area),
      .link_write    (link_write),
      .link_write_row(link_write_row),
      .link_ren      (link_ren),
      .link_raddr    (link_raddr),
      .link_rdata    (link_rdata),
      .link_uncorr   (link_uncorr),
      .mark_wen      (mark_wen),
      .mark_waddr    (mark_waddr),
      .flag_valid    (flag_valid),
      .flag_ready    (flag_ready),
      .flag_slot     (flag_slot),
      .walk_done     (walk_done),
      .commit_count  (commit_count),
      .mark_count    (mark_count)
  );

  // LINK RAM MODEL
  // Two-cycle read like the RAM wrapper. A slot in the damaged set reads as
  // uncorrectable. The tail of each list holds a stale link.
  int                links         [SLOTS];
  bit                damaged       [SLOTS];
  logic              read_live;
  logic [SLOT_W-1:0] read_addr;
  int                write_pct = 0;
  int                errors = 0;
  int                cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      read_live   <= 1'b0;
      link_uncorr <= 1'b0;
    end else begin
      read_live   <= link_ren;
      read_addr   <= link_raddr;
      link_uncorr <= 1'b0;
      if (read_live) begin
        link_rdata  <= SLOT_W'(links[int'(read_addr)]);
        link_uncorr <= damaged[int'(read_addr)];
      end
    end
    // labeller writes take the bank first
    link_write     <= ($urandom_range(99) < write_pct);
    link_write_row <= ROW_W'($urandom_range(HELD - 1));
    if (rst_n && link_ren && link_write && link_raddr[SLOT_W-1:COL_W] == link_write_row) begin
      $error("link read in bank %0d while the labeller writes it", link_write_row);
      errors++;
    end
    flag_ready <= ($urandom_range(99) < 60);
  end

  // EXPECTED REGIONS
  typedef struct {
    int slots[$];
    int damaged_slot;  // -1 for a clean walk
    bit overrun;
  } region_t;

  region_t expected[$];  // handed over, walk not ended
  bit      marking [$][int];  // slots of clean walks still to be marked, in order
  int      flags   [$];
  int      regions_seen = 0;
  bit      checking = 1'b1;

  always @(posedge clk) begin
    if (rst_n && !clear && checking) begin
      if (mark_wen) begin
        if (marking.size() == 0 || !marking[0].exists(int'(mark_waddr))) begin
          $error("mark of slot %h, which is not a slot of the region being marked", mark_waddr);
          errors++;
        end else begin
          marking[0].delete(int'(mark_waddr));
          if (marking[0].size() == 0) void'(marking.pop_front());
        end
      end
      if (flag_valid && flag_ready) flags.push_back(int'(flag_slot));
      if (walk_done) begin
        if (expected.size() == 0) begin
          $error("walk ended for a region never handed over");
          errors++;
        end else begin
          automatic region_t r = expected.pop_front();
          if (r.damaged_slot < 0 && !r.overrun) begin
            automatic bit slots[int];
            foreach (r.slots[i]) slots[r.slots[i]] = 1'b1;
            marking.push_back(slots);
          end
          regions_seen++;
        end
      end
    end
  end

  function automatic bit idle();
    return expected.size() == 0 && marking.size() == 0;
  endfunction

  // REGION BUILDING
  // Slots are drawn from the held rows; list A takes the first, third ...
  // slot of a random order and list B the others, as appends do.
  bit in_use[int];

  function automatic void build(input int area, input bit damage, input bit overrun, input int pool,
                                output region_t r, output int lists[2][$]);
    int slot;
    r.slots.delete();
    lists[0].delete();
    lists[1].delete();
    in_use.delete();
    while (r.slots.size() < area) begin
      slot = ($urandom_range(HELD - 1) << COL_W) | $urandom_range(MAX_WIDTH - 1);
      if (in_use.exists(slot) || (pool >= 0 && (slot % 3) != pool)) continue;
      in_use[slot] = 1'b1;
      r.slots.push_back(slot);
      lists[(r.slots.size()-1)%2].push_back(slot);
    end
    foreach (lists[l]) begin
      for (int i = 0; i < lists[l].size(); i++) begin
        links[lists[l][i]] = (i + 1 < lists[l].size()) ? lists[l][i+1] : $urandom_range(SLOTS - 1);
        damaged[lists[l][i]] = 1'b0;
      end
    end
    r.damaged_slot = -1;
    r.overrun = overrun;
    if (damage && area > 2) begin
      // any slot that is not a tail is read
      do begin
        slot = r.slots[$urandom_range(area-1)];
      end while (slot == lists[0][lists[0].size()-1] ||
                 (lists[1].size() > 0 && slot == lists[1][lists[1].size()-1]));
      damaged[slot]  = 1'b1;
      r.damaged_slot = slot;
    end
  endfunction

  // REGION HAND-OVER
  // Runs on the clock edge like the DUT; the tasks below only queue regions.
  typedef struct {int root, tail_a, head_b, tail_b, has_b, area;} fields_t;

  fields_t to_send    [$];
  int      expect_flag[$];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reg_valid <= 1'b0;
    end else if (!reg_valid || reg_ready) begin
      if (reg_valid) void'(to_send.pop_front());
      if ((reg_valid ? to_send.size() > 1 : to_send.size() > 0)) begin
        automatic fields_t f = reg_valid ? to_send[1] : to_send[0];
        reg_valid  <= 1'b1;
        reg_root   <= SLOT_W'(f.root);
        reg_tail_a <= SLOT_W'(f.tail_a);
        reg_head_b <= SLOT_W'(f.head_b);
        reg_tail_b <= SLOT_W'(f.tail_b);
        reg_has_b  <= f.has_b != 0;
        reg_area   <= 9'(f.area);
      end else begin
        reg_valid <= 1'b0;
      end
    end
  end

  function automatic void queue(input region_t r, input int lists[2][$], input int area);
    fields_t f;
    f.root   = lists[0][0];
    f.tail_a = lists[0][lists[0].size()-1];
    f.has_b  = lists[1].size() > 0;
    f.head_b = f.has_b ? lists[1][0] : $urandom_range(SLOTS - 1);
    f.tail_b = f.has_b ? lists[1][lists[1].size()-1] : $urandom_range(SLOTS - 1);
    f.area   = area;
    expected.push_back(r);
    to_send.push_back(f);
  endfunction

  // One region after the walker has finished every earlier one, so that its
  // links may reuse any slot.
  task automatic hand_over(input int area, input bit damage, input bit overrun);
    region_t r;
    int lists[2][$];
    while (!idle()) @(posedge clk);
    build(area, damage, overrun, -1, r, lists);
    if (r.damaged_slot >= 0) expect_flag.push_back(r.damaged_slot);
    queue(r, lists, overrun ? area - 1 : area);
  endtask

  // Regions back to back, each ready before the walker takes it. Three
  // regions in a row use disjoint slots, so the links of the next one can be
  // written while the walker reads those of the one before.
  task automatic stream(input int count, input int area, output int cycles);
    region_t r;
    int lists[2][$];
    int start;
    while (!idle()) @(posedge clk);
    start = cycle;
    for (int k = 0; k < count; k++) begin
      while (to_send.size() > 0) @(posedge clk);
      build(area, 1'b0, 1'b0, k % 3, r, lists);
      queue(r, lists, area);
    end
    while (!idle()) @(posedge clk);
    cycles = cycle - start;
  endtask

  task automatic check_flags();
    $display("%0d damaged walks flagged", expect_flag.size());
    if (flags.size() != expect_flag.size()) begin
      $error("%0d flags, expected %0d", flags.size(), expect_flag.size());
      errors++;
    end else begin
      foreach (flags[i]) begin
        if (flags[i] != expect_flag[i]) begin
          $error("flag %0d names slot %h, expected %h", i, flags[i], expect_flag[i]);
          errors++;
        end
      end
    end
    flags.delete();
    expect_flag.delete();
  endtask

  // MAIN
  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // smallest regions, then the largest, without labeller writes
    foreach (links[i]) links[i] = 0;
    for (int area = 1; area <= 4; area++) hand_over(area, 1'b0, 1'b0);
    hand_over(255, 1'b0, 1'b0);

    // rate: regions back to back, one slot a cycle plus one cycle a region,
    // and the marking of the last region
    stream(8, 255, cycles);
    $display("8 regions of 255 slots in %0d cycles", cycles);
    if (cycles > 8 * 256 + 255 + 16) begin
      $error("walker too slow: %0d cycles for 8 regions of 255 slots", cycles);
      errors++;
    end
    stream(64, 1, cycles);
    $display("64 regions of one slot in %0d cycles", cycles);
    if (cycles > 64 * 2 + 1 + 16) begin
      $error("walker too slow: %0d cycles for 64 regions of one slot", cycles);
      errors++;
    end

    // random regions with labeller writes, damaged and overrun walks
    write_pct = 30;
    repeat (300) begin
      int area;
      int kind;
      area = ($urandom_range(3) == 0) ? $urandom_range(255, 100) : $urandom_range(1, 40);
      kind = $urandom_range(9);
      hand_over(area, kind == 0, kind == 1 && area > 1);
    end
    while (!idle() || flag_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    check_flags();

    // a clear in mid-walk drops the walk, and the next one is clean
    checking = 1'b0;
    hand_over(200, 1'b0, 1'b0);
    repeat ($urandom_range(100, 20)) @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    expected.delete();
    marking.delete();
    @(posedge clk);
    checking = 1'b1;
    hand_over(100, 1'b0, 1'b0);
    hand_over(3, 1'b1, 1'b0);
    while (!idle() || flag_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    check_flags();

    if (errors != 0) $fatal(1, "FAIL tb_asg_spk_walk: %0d errors", errors);
    $display("PASS tb_asg_spk_walk: %0d regions", regions_seen);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: tb_asg_spk_walk did not finish");
  end

endmodule
