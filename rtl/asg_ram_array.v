// Flop storage array with one write port and one registered read port.
module asg_ram_array #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  wire [WIDTH-1:0] write_flip;

  // STORAGE
  // The guard keeps the read inside a depth that is not a power of two. The
  // wrapper checkers assert that the read address is in range.
  always @(posedge clk) begin
    if (wen) begin
      memory[waddr] <= wdata ^ write_flip;
    end
    if (ren) begin
      if ({1'b0, raddr} < DEPTH[ADDR_W:0]) begin
        rdata <= memory[raddr];
      end else begin
        rdata <= {WIDTH{1'b0}};
      end
    end
  end

`ifdef ASG_BEHAVIOURAL_RAM
  // FAULT INJECTION
  // Simulation only: arm_flip(addr, writes, mask) XORs mask into the word at
  // addr after the given number of further writes to addr, or at once for 0.
  reg                  arm_valid;
  reg     [ADDR_W-1:0] arm_addr;
  reg     [ WIDTH-1:0] arm_mask;
  integer              arm_writes;

  initial begin
    arm_valid  = 1'b0;
    arm_addr   = {ADDR_W{1'b0}};
    arm_mask   = {WIDTH{1'b0}};
    arm_writes = 0;
  end

  task arm_flip;
    input [ADDR_W-1:0] flip_addr;
    input integer flip_writes;
    input [WIDTH-1:0] flip_mask;
    begin
      if (flip_writes == 0) begin
        memory[flip_addr] = memory[flip_addr] ^ flip_mask;
      end else begin
        arm_valid  = 1'b1;
        arm_addr   = flip_addr;
        arm_mask   = flip_mask;
        arm_writes = flip_writes;
      end
    end
  endtask

  wire arm_hit = arm_valid && wen && (waddr == arm_addr);

  assign write_flip = (arm_hit && arm_writes == 1) ? arm_mask : {WIDTH{1'b0}};

  always @(posedge clk) begin
    if (arm_hit) begin
      arm_writes <= arm_writes - 1;
      if (arm_writes == 1) begin
        arm_valid <= 1'b0;
      end
    end
  end
`else
  assign write_flip = {WIDTH{1'b0}};
`endif

endmodule
