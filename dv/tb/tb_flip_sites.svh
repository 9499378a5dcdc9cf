// SECDED FLIP SITES
// Sites are named by class, camera or path, and line or bank: cache_l2, pix_r3,
// desc_l0, path_upleft1, grid, median, spk_store5, spk_mark5, spk_link5, spk_up.
// The request is posted to always blocks inside generate blocks, because a
// hierarchical call from a task declared inside a generate block stopped
// the build in Verilator, and the descriptor lines exist as one-port or
// two-port RAMs depending on the build.

localparam int FLIP_MASK_W = 512;
localparam int FLIP_MIN_DISP = MAX_DISP < 32 ? MAX_DISP : 32;
localparam bit FLIP_DESC_2P = (FLIP_MIN_DISP / LANES) < 2;

string                  flip_site;
logic [           31:0] flip_addr;
int                     flip_writes;
logic [FLIP_MASK_W-1:0] flip_mask;
int                     flip_posted = 0;
int                     flip_taken = 0;
event                   flip_request;

task automatic tb_flip(input string site, input logic [31:0] addr, input logic [31:0] writes,
                       input int bit_first, input int bit_second);
  if (bit_first < 0 || bit_first >= FLIP_MASK_W || bit_second >= FLIP_MASK_W)
    fail($sformatf("flip bit out of range: %0d %0d", bit_first, bit_second));
  flip_site = site;
  flip_addr = addr;
  flip_writes = int'(writes);
  flip_mask = '0;
  flip_mask[bit_first] = 1'b1;
  if (bit_second >= 0) flip_mask[bit_second] = 1'b1;
  flip_posted++;
  ->flip_request;
  #1;
  if (flip_taken != flip_posted) fail({"unknown flip site ", site});
  $display("  flip %s word %0h after %0d writes, mask bits %0d %0d", site, addr, writes,
           bit_first, bit_second);
endtask

// CACHE DATA
// cache_l0 to cache_r3 name one data bank of one camera, at a bank address.
always @(flip_request) begin
  for (int k = 0; k < 4; k++) begin
    if (flip_site == $sformatf("cache_l%0d", k)) begin
      flip_cache(k, flip_addr[8:0]);
      flip_taken++;
    end
    if (flip_site == $sformatf("cache_r%0d", k)) begin
      flip_cache(4 + k, flip_addr[8:0]);
      flip_taken++;
    end
  end
end

task automatic flip_cache(input int bank, input logic [8:0] addr);
  case (bank)
    0: u_dut.u_rcache_l.u_data.u_bank0.arm_flip(addr, flip_writes, flip_mask);
    1: u_dut.u_rcache_l.u_data.u_bank1.arm_flip(addr, flip_writes, flip_mask);
    2: u_dut.u_rcache_l.u_data.u_bank2.arm_flip(addr, flip_writes, flip_mask);
    3: u_dut.u_rcache_l.u_data.u_bank3.arm_flip(addr, flip_writes, flip_mask);
    4: u_dut.u_rcache_r.u_data.u_bank0.arm_flip(addr, flip_writes, flip_mask);
    5: u_dut.u_rcache_r.u_data.u_bank1.arm_flip(addr, flip_writes, flip_mask);
    6: u_dut.u_rcache_r.u_data.u_bank2.arm_flip(addr, flip_writes, flip_mask);
    default: u_dut.u_rcache_r.u_data.u_bank3.arm_flip(addr, flip_writes, flip_mask);
  endcase
endtask

// GRID ROWS
always @(flip_request) begin
  if (flip_site == "grid") begin
    u_dut.u_warp.u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
end

// CENSUS PIXEL LINES
for (genvar k = 0; k < 6; k++) begin : g_flip_pix
  always @(flip_request) begin
    if (flip_site == $sformatf("pix_l%0d", k)) begin
      u_dut.u_census_l.u_lines.g_line[k].u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
    if (flip_site == $sformatf("pix_r%0d", k)) begin
      u_dut.u_census_r.u_lines.g_line[k].u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
  end
end

// DESCRIPTOR LINES
for (genvar k = 0; k < 4; k++) begin : g_flip_desc
  if (FLIP_DESC_2P) begin : g_2p
    always @(flip_request) begin
      if (flip_site == $sformatf("desc_l%0d", k)) begin
        u_dut.u_cost.u_lines.g_line[k].g_2p.u_left.arm_flip(flip_addr, flip_writes, flip_mask);
        flip_taken++;
      end
      if (flip_site == $sformatf("desc_r%0d", k)) begin
        u_dut.u_cost.u_lines.g_line[k].g_2p.u_right.arm_flip(flip_addr, flip_writes, flip_mask);
        flip_taken++;
      end
    end
  end else begin : g_1p
    always @(flip_request) begin
      if (flip_site == $sformatf("desc_l%0d", k)) begin
        u_dut.u_cost.u_lines.g_line[k].g_1p.u_left.arm_flip(flip_addr, flip_writes, flip_mask);
        flip_taken++;
      end
      if (flip_site == $sformatf("desc_r%0d", k)) begin
        u_dut.u_cost.u_lines.g_line[k].g_1p.u_right.arm_flip(flip_addr, flip_writes, flip_mask);
        flip_taken++;
      end
    end
  end
end

// PATH ROWS
for (genvar b = 0; b < 2; b++) begin : g_flip_path
  always @(flip_request) begin
    if (flip_site == $sformatf("path_upleft%0d", b)) begin
      u_dut.u_sgm.u_upleft.g_bank[b].u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
    if (flip_site == $sformatf("path_up%0d", b)) begin
      u_dut.u_sgm.u_up.g_bank[b].u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
    if (flip_site == $sformatf("path_upright%0d", b)) begin
      u_dut.u_sgm.u_upright.g_bank[b].u_ram.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
  end
end

// MEDIAN LINES
always @(flip_request) begin
  if (flip_site == "median") begin
    u_dut.u_post.u_lines.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
end

// SPECKLE FILTER
// spk_store<k>, spk_mark<k> and spk_link<k> name the bank of held row k (row mod
// SPK_ROWS + 4) of the delay store, the marks and the links, addressed by the column.
for (genvar k = 0; k < SPK_ROWS + 4; k++) begin : g_flip_spk
  always @(flip_request) begin
    if (flip_site == $sformatf("spk_store%0d", k)) begin
      u_dut.u_spk.u_rows.g_bank[k].u_store.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
    if (flip_site == $sformatf("spk_mark%0d", k)) begin
      u_dut.u_spk.u_rows.g_bank[k].u_mark.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
    if (flip_site == $sformatf("spk_link%0d", k)) begin
      u_dut.u_spk.u_rows.g_bank[k].u_link.arm_flip(flip_addr, flip_writes, flip_mask);
      flip_taken++;
    end
  end
end

// SPECKLE LABELLER
// spk_lines, spk_up, spk_list, spk_parent, spk_fields, spk_free and spk_pend name the
// labeller's row lines, row-above line, root lists, parent and fields words of the
// pool entries, free list and pending list, addressed by word.
always @(flip_request) begin
  if (flip_site == "spk_lines") begin
    u_dut.u_spk.u_label.u_lines.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_up") begin
    u_dut.u_spk.u_label.u_up.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_list") begin
    u_dut.u_spk.u_label.u_list.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_parent") begin
    u_dut.u_spk.u_label.u_parent.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_fields") begin
    u_dut.u_spk.u_label.u_fields.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_free") begin
    u_dut.u_spk.u_label.u_pool.u_free.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_pend") begin
    u_dut.u_spk.u_label.u_pool.u_pend.arm_flip(flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
end

// FLIP SEQUENCES AND PLANE REWRITES
// An array arms one flip at a time, so a site named with the suffix _seq queues
// its flip instead. The testbench counts the writes of every word at the wrapper's
// write port, from the first flip queued while none waits, and applies the mask at
// once 1 ns after the chosen write. Site spk_plane at address n reads spk_plane.txt
// of the case (spk_plane<n>.txt for n above 0), lines "ADDR WRITES MASK" for the
// row lines of the next job, in place of any left from a job cut short. Its masks
// are code words, so each turns the disparity written into another one without a
// SECDED error, and the labeller labels a chosen plane while the delay store keeps
// the median's.

typedef logic [FLIP_MASK_W-1:0] flip_word_t;

flip_word_t seq_lines_mask[longint];
flip_word_t seq_parent_mask[longint];
flip_word_t seq_fields_mask[longint];
flip_word_t seq_free_mask[longint];
flip_word_t seq_pend_mask[longint];
int unsigned seq_lines_writes[longint];
int unsigned seq_parent_writes[longint];
int unsigned seq_fields_writes[longint];
int unsigned seq_free_writes[longint];
int unsigned seq_pend_writes[longint];
int seq_queued = 0;
int seq_landed = 0;

function automatic longint seq_key(input logic [31:0] addr, input int unsigned writes);
  return (longint'(addr) << 32) | longint'(writes);
endfunction

function automatic void seq_add(ref flip_word_t masks[longint], ref int unsigned writes[longint],
                                input logic [31:0] addr, input int unsigned count,
                                input flip_word_t mask);
  if (masks.num() == 0) writes.delete();
  if (count == 0) fail("a queued flip needs a write count of 1 or more");
  masks[seq_key(addr, count)] = mask;
  seq_queued++;
endfunction

// the queued mask of the write just made to addr, or zero
function automatic flip_word_t seq_write(ref flip_word_t masks[longint],
                                         ref int unsigned writes[longint],
                                         input logic [31:0] addr);
  longint key;
  flip_word_t mask;
  writes[longint'(addr)] = writes.exists(longint'(addr)) ? writes[longint'(addr)] + 1 : 1;
  key = seq_key(addr, writes[longint'(addr)]);
  mask = '0;
  if (masks.exists(key)) begin
    mask = masks[key];
    masks.delete(key);
    seq_landed++;
  end
  return mask;
endfunction

task automatic seq_plane_file(input string name);
  int fd;
  int count;
  logic [31:0] addr;
  logic [31:0] writes;
  flip_word_t mask;
  fd = $fopen({case_dir, "/", name}, "r");
  if (fd == 0) begin
    fail({"cannot open ", name});
    return;
  end
  seq_queued -= seq_lines_mask.num();
  seq_lines_mask.delete();
  count = 0;
  while ($fscanf(fd, "%h %h %h", addr, writes, mask) == 3) begin
    seq_add(seq_lines_mask, seq_lines_writes, addr, writes, mask);
    count++;
  end
  $fclose(fd);
  $display("  row-line rewrites: %0d words", count);
endtask

always @(flip_request) begin
  if (flip_site == "spk_plane") begin
    seq_plane_file(flip_addr == 0 ? "spk_plane.txt" : $sformatf("spk_plane%0d.txt", flip_addr));
    flip_taken++;
  end
  if (flip_site == "spk_lines_seq") begin
    seq_add(seq_lines_mask, seq_lines_writes, flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_parent_seq") begin
    seq_add(seq_parent_mask, seq_parent_writes, flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_fields_seq") begin
    seq_add(seq_fields_mask, seq_fields_writes, flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_free_seq") begin
    seq_add(seq_free_mask, seq_free_writes, flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
  if (flip_site == "spk_pend_seq") begin
    seq_add(seq_pend_mask, seq_pend_writes, flip_addr, flip_writes, flip_mask);
    flip_taken++;
  end
end

always @(posedge u_dut.u_spk.u_label.u_lines.clk) begin : seq_lines
  logic [31:0] addr;
  flip_word_t mask;
  if (u_dut.u_spk.u_label.u_lines.en && u_dut.u_spk.u_label.u_lines.we) begin
    addr = 32'(u_dut.u_spk.u_label.u_lines.addr);
    mask = seq_write(seq_lines_mask, seq_lines_writes, addr);
    if (mask != '0) begin
      #1 u_dut.u_spk.u_label.u_lines.arm_flip(addr, 0, mask);
    end
  end
end

always @(posedge u_dut.u_spk.u_label.u_parent.clk) begin : seq_parent
  logic [31:0] addr;
  flip_word_t mask;
  if (u_dut.u_spk.u_label.u_parent.wen) begin
    addr = 32'(u_dut.u_spk.u_label.u_parent.waddr);
    mask = seq_write(seq_parent_mask, seq_parent_writes, addr);
    if (mask != '0) begin
      #1 u_dut.u_spk.u_label.u_parent.arm_flip(addr, 0, mask);
    end
  end
end

always @(posedge u_dut.u_spk.u_label.u_fields.clk) begin : seq_fields
  logic [31:0] addr;
  flip_word_t mask;
  if (u_dut.u_spk.u_label.u_fields.wen) begin
    addr = 32'(u_dut.u_spk.u_label.u_fields.waddr);
    mask = seq_write(seq_fields_mask, seq_fields_writes, addr);
    if (mask != '0) begin
      #1 u_dut.u_spk.u_label.u_fields.arm_flip(addr, 0, mask);
    end
  end
end

always @(posedge u_dut.u_spk.u_label.u_pool.u_free.clk) begin : seq_free
  logic [31:0] addr;
  flip_word_t mask;
  if (u_dut.u_spk.u_label.u_pool.u_free.wen) begin
    addr = 32'(u_dut.u_spk.u_label.u_pool.u_free.waddr);
    mask = seq_write(seq_free_mask, seq_free_writes, addr);
    if (mask != '0) begin
      #1 u_dut.u_spk.u_label.u_pool.u_free.arm_flip(addr, 0, mask);
    end
  end
end

always @(posedge u_dut.u_spk.u_label.u_pool.u_pend.clk) begin : seq_pend
  logic [31:0] addr;
  flip_word_t mask;
  if (u_dut.u_spk.u_label.u_pool.u_pend.wen) begin
    addr = 32'(u_dut.u_spk.u_label.u_pool.u_pend.waddr);
    mask = seq_write(seq_pend_mask, seq_pend_writes, addr);
    if (mask != '0) begin
      #1 u_dut.u_spk.u_label.u_pool.u_pend.arm_flip(addr, 0, mask);
    end
  end
end

final begin
  if (seq_landed != seq_queued)
    $display("  queued flips: %0d of %0d landed", seq_landed, seq_queued);
end

// FLIPS OF A STRIPE PASS
// A flip of pass k waits for the k-th job_start of the job, counted from 0, and is armed
// in that cycle, before the pass writes any RAM. Its write count is then the pass's own,
// as for a flip armed before the SUBMIT of a job.
typedef struct {
  int          pass;
  string       site;
  logic [31:0] addr;
  logic [31:0] writes;
  int          bit_first;
  int          bit_second;
} pass_flip_t;

pass_flip_t pass_flips[$];
int         passes_started = 0;
bit         job_seen = 0;

task automatic pass_flip(input int pass, input string site, input logic [31:0] addr,
                         input logic [31:0] writes, input int bit_first, input int bit_second);
  pass_flip_t item;
  item.pass = pass;
  item.site = site;
  item.addr = addr;
  item.writes = writes;
  item.bit_first = bit_first;
  item.bit_second = bit_second;
  pass_flips.push_back(item);
endtask

function automatic int pass_flips_left();
  return pass_flips.size();
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    passes_started = 0;
    job_seen = 0;
    pass_flips.delete();
  end else if (u_dut.job_start) begin
    int pass;
    pass = job_seen ? passes_started : 0;
    passes_started = pass + 1;
    job_seen = 1;
    for (int k = pass_flips.size() - 1; k >= 0; k--) begin
      if (pass_flips[k].pass != pass) continue;
      tb_flip(pass_flips[k].site, pass_flips[k].addr, pass_flips[k].writes,
              pass_flips[k].bit_first, pass_flips[k].bit_second);
      pass_flips.delete(k);
    end
  end else if (!u_dut.job_active) job_seen = 0;
end
