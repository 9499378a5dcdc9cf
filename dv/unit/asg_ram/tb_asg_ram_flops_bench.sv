// Traffic bench for the gated flop array, against a model and the behavioural array.
module tb_asg_ram_flops_bench #(
    parameter NAME  = "flops",
    parameter PORTS = 1,
    parameter DEPTH = 64,
    parameter WIDTH = 59,
    parameter SEED  = 1
) (
    input  wire    clk,
    input  wire    rst_n,
    output reg     done,
    output integer errors
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam SLOTS = 1 << ADDR_W;
  localparam RANDOM_CYCLES = 4000;

  reg               wen;
  reg  [ADDR_W-1:0] waddr;
  reg  [ WIDTH-1:0] wdata;
  reg               ren;
  reg  [ADDR_W-1:0] raddr;

  wire [ WIDTH-1:0] rdata;
  wire [ WIDTH-1:0] array_rdata;

  // DUT AND BEHAVIOURAL ARRAY
  // The one-port wrappers drive one address to both ports and never read and
  // write in the same cycle, which the stimulus keeps to for PORTS = 1.
  asg_ram_flops #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata)
  );

  asg_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .ren  (ren),
      .raddr(raddr),
      .rdata(array_rdata)
  );

  // REFERENCE MODEL
  reg     [WIDTH-1:0] ref_mem        [0:DEPTH-1];
  reg                 ref_known      [0:DEPTH-1];
  integer             writes_expected[0:DEPTH-1];
  integer             word_pulses    [0:DEPTH-1];
  reg     [WIDTH-1:0] expect_rdata;
  reg                 expect_known;
  reg                 checking;
  integer             reads_checked;
  integer             reads_expected;
  integer             read_pulses;
  integer             collisions;

  initial begin
    errors = 0;
    done = 1'b0;
    checking = 1'b0;
    expect_known = 1'b0;
    expect_rdata = '0;
    reads_checked = 0;
    reads_expected = 0;
    read_pulses = 0;
    collisions = 0;
    for (int i = 0; i < DEPTH; i++) begin
      ref_mem[i] = '0;
      ref_known[i] = 1'b0;
      writes_expected[i] = 0;
      word_pulses[i] = 0;
    end
  end

  // The read register loads at the edge of the read, before the write of the
  // same edge lands, so a read of the word being written returns the old word.
  always @(posedge clk) begin
    if (rst_n) begin
      if (checking && expect_known) begin
        reads_checked++;
        if (rdata !== expect_rdata) begin
          $error("%s: rdata %h, expected %h", NAME, rdata, expect_rdata);
          errors++;
        end
        if (array_rdata !== expect_rdata) begin
          $error("%s: behavioural array rdata %h, expected %h", NAME, array_rdata, expect_rdata);
          errors++;
        end
      end
      checking <= ren;
      if (ren) begin
        reads_expected++;
        if ({1'b0, raddr} < DEPTH) begin
          expect_rdata <= ref_mem[raddr];
          expect_known <= ref_known[raddr];
        end else begin
          expect_rdata <= '0;
          expect_known <= 1'b1;
        end
      end
      if (wen) begin
        ref_mem[waddr]   <= wdata;
        ref_known[waddr] <= 1'b1;
        writes_expected[waddr]++;
        if (ren && raddr == waddr) collisions++;
      end
    end
  end

  // WORD CLOCKS AND STORED WORDS
  // Every word clock pulses once for each write of its word and never
  // otherwise, and after each edge every written word equals the model.
  genvar word;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_watch
      always @(posedge u_dut.g_word[word].g_stored.word_clk) begin
        if (rst_n) word_pulses[word]++;
      end

      always @(negedge clk) begin
        if (rst_n && ref_known[word] && u_dut.g_word[word].g_stored.stored !== ref_mem[word]) begin
          $error("%s: word %0d holds %h, expected %h", NAME, word,
                 u_dut.g_word[word].g_stored.stored, ref_mem[word]);
          errors++;
        end
        if (rst_n && word_pulses[word] != writes_expected[word]) begin
          $error("%s: word %0d clocked %0d times for %0d writes", NAME, word, word_pulses[word],
                 writes_expected[word]);
          errors++;
        end
      end
    end
  endgenerate

  always @(posedge u_dut.read_clk) begin
    if (rst_n) read_pulses++;
  end

  // STIMULUS HELPERS
  task automatic drive(input logic write, input logic [ADDR_W-1:0] write_addr, input logic read,
                       input logic [ADDR_W-1:0] read_addr);
    @(posedge clk);
    #1;
    wen   = write;
    waddr = write_addr;
    wdata = random_word();
    ren   = read;
    raddr = read_addr;
  endtask

  // Idle cycles with the address and data buses moving, which must clock nothing
  task automatic idle_cycles(input integer cycles);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #1;
      wen   = 1'b0;
      ren   = 1'b0;
      waddr = $urandom % SLOTS;
      raddr = $urandom % SLOTS;
      wdata = random_word();
    end
  endtask

  function automatic [WIDTH-1:0] random_word();
    reg [WIDTH+31:0] wide;
    wide = '0;
    for (int i = 0; i < WIDTH; i += 32) wide[i+:32] = $urandom;
    random_word = wide[WIDTH-1:0];
  endfunction

  // MAIN SEQUENCE
  initial begin
    reg [ADDR_W-1:0] target;
    reg [ADDR_W-1:0] address;
    reg write;
    reg read;

    process::self().srandom(SEED);
    wen   = 1'b0;
    ren   = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge rst_n);
    idle_cycles(4);

    // Fill, then read every word back
    for (int a = 0; a < DEPTH; a++) drive(1'b1, a[ADDR_W-1:0], 1'b0, '0);
    for (int a = 0; a < DEPTH; a++) drive(1'b0, '0, 1'b1, a[ADDR_W-1:0]);
    idle_cycles(8);

    // Random traffic, with one address in five shared by both ports
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      write   = ($urandom % 100) < 40;
      read    = ($urandom % 100) < 50;
      target  = $urandom % DEPTH;
      address = ($urandom % 5 == 0) ? target : $urandom % DEPTH;
      if (PORTS == 1) begin
        if (write) read = 1'b0;
        address = target;
      end
      drive(write, target, read, address);
    end
    idle_cycles(8);

    // Back-to-back writes to one word, then its read
    target = $urandom % DEPTH;
    for (int i = 0; i < 6; i++) drive(1'b1, target, 1'b0, '0);
    drive(1'b0, '0, 1'b1, target);
    idle_cycles(2);

    // Write then read of one word in alternate cycles, and each neighbour
    for (int i = 0; i < 4; i++) begin
      drive(1'b1, target, 1'b0, '0);
      drive(1'b0, '0, 1'b1, target);
    end
    drive(1'b1, target + 1'b1, 1'b0, '0);
    drive(1'b0, '0, 1'b1, target + 1'b1);
    drive(1'b1, target - 1'b1, 1'b0, '0);
    drive(1'b0, '0, 1'b1, target - 1'b1);
    idle_cycles(2);

    // First and last word, back to back
    drive(1'b1, '0, 1'b0, '0);
    drive(1'b1, DEPTH - 1, 1'b0, '0);
    drive(1'b0, '0, 1'b1, '0);
    drive(1'b0, '0, 1'b1, DEPTH - 1);
    idle_cycles(2);

    if (PORTS == 2) begin
      // Write and read of one word in one cycle, the read giving the old word,
      // back to back and then with the read of the new word
      for (int i = 0; i < 6; i++) drive(1'b1, target, 1'b1, target);
      drive(1'b0, '0, 1'b1, target);
      for (int i = 0; i < 8; i++) begin
        address = $urandom % DEPTH;
        drive(1'b1, address, 1'b1, address);
        drive(1'b0, '0, 1'b1, address);
      end
      idle_cycles(2);
    end

    // Addresses past DEPTH read zero, as in the behavioural array
    if (DEPTH < SLOTS) begin
      for (int a = DEPTH; a < SLOTS; a++) drive(1'b0, '0, 1'b1, a[ADDR_W-1:0]);
      idle_cycles(2);
    end

    idle_cycles(16);
    if (read_pulses != reads_expected) begin
      $error("%s: read register clocked %0d times for %0d reads", NAME, read_pulses,
             reads_expected);
      errors++;
    end
    if (PORTS == 2 && collisions == 0) begin
      $error("%s: no cycle wrote and read one word", NAME);
      errors++;
    end
    $display("%s: %0d reads checked, %0d same-word write and read cycles, %0d errors", NAME,
             reads_checked, collisions, errors);
    done = 1'b1;
  end

endmodule
