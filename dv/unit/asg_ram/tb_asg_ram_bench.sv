// Traffic and fault-injection bench for one RAM wrapper instance.
`include "asg_secded.vh"

module tb_asg_ram_bench #(
    parameter NAME  = "ram",
    parameter PORTS = 1,
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter SEED  = 1
) (
    input  wire    clk,
    input  wire    rst_n,
    output reg     done,
    output integer errors
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam CODE_W = WIDTH + `ASG_SECDED_CHECK_W(WIDTH);
  localparam RANDOM_CYCLES = 4000;

  // ERROR KINDS OF A STORED WORD
  localparam CLEAN = 0;
  localparam SINGLE = 1;
  localparam DOUBLE = 2;

  reg               write;
  reg               read;
  reg  [ADDR_W-1:0] waddr;
  reg  [ADDR_W-1:0] raddr;
  reg  [ WIDTH-1:0] wdata;

  wire [ WIDTH-1:0] rdata;
  wire              rvalid;
  wire              corr;
  wire              uncorr;

  // DUT AND ITS INJECTION HOOK
  generate
    if (PORTS == 1) begin : g_port
      asg_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_dut (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (write | read),
          .we    (write),
          .addr  (write ? waddr : raddr),
          .wdata (wdata),
          .rdata (rdata),
          .rvalid(rvalid),
          .corr  (corr),
          .uncorr(uncorr)
      );


    end else begin : g_port
      asg_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_dut (
          .clk   (clk),
          .rst_n (rst_n),
          .wen   (write),
          .waddr (waddr),
          .wdata (wdata),
          .ren   (read),
          .raddr (raddr),
          .rdata (rdata),
          .rvalid(rvalid),
          .corr  (corr),
          .uncorr(uncorr)
      );


    end
  endgenerate

  // REFERENCE MODEL
  reg     [ WIDTH-1:0] ref_mem         [0:DEPTH-1];
  integer              ref_kind        [0:DEPTH-1];
  reg                  ref_known       [0:DEPTH-1];
  reg                  arm_valid;
  reg     [ADDR_W-1:0] arm_addr;
  integer              arm_writes;
  integer              arm_kind;

  reg                  pipe_valid      [      0:1];
  reg     [ WIDTH-1:0] pipe_data       [      0:1];
  integer              pipe_kind       [      0:1];
  reg                  pipe_known      [      0:1];
  reg     [ WIDTH-1:0] last_rdata;
  reg                  have_last;
  integer              reads_done;
  integer              corr_seen;
  integer              uncorr_seen;
  integer              corr_expected;
  integer              uncorr_expected;

  initial begin
    errors = 0;
    done = 1'b0;
    have_last = 1'b0;
    arm_valid = 1'b0;
    reads_done = 0;
    corr_seen = 0;
    uncorr_seen = 0;
    corr_expected = 0;
    uncorr_expected = 0;
    for (int i = 0; i < 2; i++) begin
      pipe_valid[i] = 1'b0;
      pipe_known[i] = 1'b0;
      pipe_kind[i]  = CLEAN;
      pipe_data[i]  = '0;
    end
    for (int i = 0; i < DEPTH; i++) begin
      ref_known[i] = 1'b0;
      ref_kind[i]  = CLEAN;
      ref_mem[i]   = '0;
    end
  end

  // Outputs are sampled at the edge, before the DUT updates them, so the
  // request of edge t is checked at edge t + 2.
  always @(posedge clk) begin
    if (rst_n) begin
      if (rvalid !== pipe_valid[1]) begin
        $error("%s: rvalid %b, expected %b", NAME, rvalid, pipe_valid[1]);
        errors++;
      end
      if (rvalid) begin
        corr_seen += corr;
        uncorr_seen += uncorr;
      end
      if (pipe_valid[1]) begin
        reads_done++;
        if (corr !== (pipe_kind[1] == SINGLE) || uncorr !== (pipe_kind[1] == DOUBLE)) begin
          $error("%s: corr %b uncorr %b, expected kind %0d", NAME, corr, uncorr, pipe_kind[1]);
          errors++;
        end
        if (pipe_known[1] && pipe_kind[1] != DOUBLE && rdata !== pipe_data[1]) begin
          $error("%s: rdata %h, expected %h", NAME, rdata, pipe_data[1]);
          errors++;
        end
        last_rdata <= rdata;
        have_last  <= 1'b1;
      end else begin
        if (corr !== 1'b0 || uncorr !== 1'b0) begin
          $error("%s: corr/uncorr without rvalid", NAME);
          errors++;
        end
        if (have_last && rdata !== last_rdata) begin
          $error("%s: rdata changed without a read, %h to %h", NAME, last_rdata, rdata);
          errors++;
        end
      end

      pipe_valid[1] <= pipe_valid[0];
      pipe_data[1]  <= pipe_data[0];
      pipe_kind[1]  <= pipe_kind[0];
      pipe_known[1] <= pipe_known[0];
      pipe_valid[0] <= read;
      pipe_data[0]  <= ref_mem[raddr];
      pipe_kind[0]  <= ref_kind[raddr];
      pipe_known[0] <= ref_known[raddr];

      if (write) begin
        ref_mem[waddr]   <= wdata;
        ref_known[waddr] <= 1'b1;
        ref_kind[waddr]  <= CLEAN;
        if (arm_valid && waddr == arm_addr) begin
          arm_writes <= arm_writes - 1;
          if (arm_writes == 1) begin
            ref_kind[waddr] <= arm_kind;
            arm_valid       <= 1'b0;
          end
        end
      end
    end
  end

  // STIMULUS HELPERS
  task automatic idle_cycle();
    @(posedge clk);
    #1;
    write = 1'b0;
    read  = 1'b0;
  endtask

  task automatic write_word(input [ADDR_W-1:0] addr, input [WIDTH-1:0] data);
    @(posedge clk);
    #1;
    write = 1'b1;
    read  = 1'b0;
    waddr = addr;
    wdata = data;
  endtask

  task automatic read_word(input [ADDR_W-1:0] addr);
    @(posedge clk);
    #1;
    write = 1'b0;
    read  = 1'b1;
    raddr = addr;
  endtask

  function automatic [WIDTH-1:0] random_word();
    reg [WIDTH+31:0] wide;
    wide = '0;
    for (int i = 0; i < WIDTH; i += 32) wide[i+:32] = $urandom;
    random_word = wide[WIDTH-1:0];
  endfunction

`ifdef ASG_BEHAVIOURAL_RAM
  // Flip the given stored bits of addr now and expect the outcome on the next read
  task automatic flip_now(input [ADDR_W-1:0] addr, input [CODE_W-1:0] mask, input integer kind);
    idle_cycle();
    idle_cycle();
    g_port.u_dut.arm_flip(addr, 0, mask);
    ref_kind[addr] = kind;
    if (kind == SINGLE) corr_expected++;
    if (kind == DOUBLE) uncorr_expected++;
    read_word(addr);
    idle_cycle();
    idle_cycle();
    idle_cycle();
  endtask
`endif

  // MAIN SEQUENCE
  initial begin
    reg [ADDR_W-1:0] target;
    reg [CODE_W-1:0] mask;
    integer pairs;

    process::self().srandom(SEED);
    write = 1'b0;
    read  = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge rst_n);

    // Fill, so that every read of the random phase has a known word
    for (int a = 0; a < DEPTH; a++) write_word(a[ADDR_W-1:0], random_word());

    // Random traffic
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      write = ($urandom % 100) < 35;
      read  = ($urandom % 100) < 45;
      waddr = $urandom % DEPTH;
      raddr = $urandom % DEPTH;
      wdata = random_word();
      if (PORTS == 1 && write) read = 1'b0;
      if (write && read && waddr == raddr) raddr = raddr + 1'b1;
    end
    idle_cycle();

    // Back-to-back reads and reads separated by gaps
    for (int a = 0; a < 8; a++) read_word(a[ADDR_W-1:0]);
    for (int gap = 0; gap < 6; gap++) begin
      read_word(gap[ADDR_W-1:0]);
      repeat (gap) idle_cycle();
    end
    repeat (4) idle_cycle();

`ifdef ASG_BEHAVIOURAL_RAM
    // Every single stored bit of one word, data and check
    target = $urandom % DEPTH;
    for (int b = 0; b < CODE_W; b++) begin
      write_word(target, random_word());
      mask = '0;
      mask[b] = 1'b1;
      flip_now(target, mask, SINGLE);
    end

    // Double flips: data pairs, data with check, check pairs, overall parity
    pairs = 0;
    for (int b = 0; b < CODE_W; b += 5) begin
      for (int c = b + 1; c < CODE_W; c += 7) begin
        write_word(target, random_word());
        mask = '0;
        mask[b] = 1'b1;
        mask[c] = 1'b1;
        flip_now(target, mask, DOUBLE);
        pairs++;
      end
    end
    write_word(target, random_word());
    mask = '0;
    mask[WIDTH] = 1'b1;
    mask[CODE_W-1] = 1'b1;
    flip_now(target, mask, DOUBLE);

    // Flip armed for the second following write of one address
    target = $urandom % DEPTH;
    write_word(target, random_word());
    idle_cycle();
    mask = '0;
    mask[WIDTH/2] = 1'b1;
    g_port.u_dut.arm_flip(target, 2, mask);
    arm_valid  = 1'b1;
    arm_addr   = target;
    arm_writes = 2;
    arm_kind   = SINGLE;
    corr_expected += 2;
    write_word(target + 1'b1, random_word());
    write_word(target, random_word());
    read_word(target);
    write_word(target, random_word());
    read_word(target);
    read_word(target);
    repeat (4) idle_cycle();

    // Double flip armed for the next write
    mask[0] = 1'b1;
    g_port.u_dut.arm_flip(target, 1, mask);
    arm_valid  = 1'b1;
    arm_addr   = target;
    arm_writes = 1;
    arm_kind   = DOUBLE;
    uncorr_expected += 2;
    write_word(target, random_word());
    read_word(target);
    idle_cycle();
    read_word(target);
    repeat (4) idle_cycle();
`endif

    if (corr_seen != corr_expected || uncorr_seen != uncorr_expected) begin
      $error("%s: %0d corrected and %0d uncorrectable reads, expected %0d and %0d", NAME,
             corr_seen, uncorr_seen, corr_expected, uncorr_expected);
      errors++;
    end
    $display("%s: %0d reads checked, %0d corrected, %0d uncorrectable, %0d errors", NAME,
             reads_done, corr_seen, uncorr_seen, errors);
    done = 1'b1;
  end

endmodule
