// Two-port RAM (one write, one read port) with SECDED and a two-cycle read.
`include "asg_secded.vh"

module asg_ram_2p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    output wire              rvalid,
    output wire              corr,
    output wire              uncorr
);

  localparam CHECK_W = `ASG_SECDED_CHECK_W(WIDTH);
  localparam CODE_W = WIDTH + CHECK_W;

  wire [CODE_W-1:0] write_code;
  wire [CODE_W-1:0] array_code;

  // ENCODE
  asg_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data(wdata),
      .code(write_code)
  );

  // ARRAY
`ifdef ASG_BEHAVIOURAL_RAM
  asg_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_array (
      .clk  (clk),
      .wen  (wen),
      .waddr(waddr),
      .wdata(write_code),
      .ren  (ren),
      .raddr(raddr),
      .rdata(array_code)
  );

  // Test access to the stored word, mask bits from WIDTH up are check bits
  task arm_flip;
    input [ADDR_W-1:0] flip_addr;
    input integer flip_writes;
    input [CODE_W-1:0] flip_mask;
    begin
      u_array.arm_flip(flip_addr, flip_writes, flip_mask);
    end
  endtask
`else
  // Arrays over 4,096 stored bits go to SRAM macros, smaller ones to flops
  // with a clock gate per word
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACRO = (DEPTH * CODE_W > MACRO_MIN_BITS);

  generate
    if (USE_MACRO) begin : g_macro
      asg_ram_macro_2p #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_macro (
          .clk  (clk),
          .wen  (wen),
          .waddr(waddr),
          .wdata(write_code),
          .ren  (ren),
          .raddr(raddr),
          .rdata(array_code)
      );
    end else begin : g_flops
      asg_ram_flops #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_flops (
          .clk  (clk),
          .wen  (wen),
          .waddr(waddr),
          .wdata(write_code),
          .ren  (ren),
          .raddr(raddr),
          .rdata(array_code)
      );
    end
  endgenerate
`endif

  // READ OUTPUT
  asg_ram_read #(
      .WIDTH(WIDTH)
  ) u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (ren),
      .array_code(array_code),
      .rdata     (rdata),
      .rvalid    (rvalid),
      .corr      (corr),
      .uncorr    (uncorr)
  );

endmodule
