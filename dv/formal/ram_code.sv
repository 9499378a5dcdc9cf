// Proof harness of asg_ram_1p: every written word of the array is the encoder's code of its data.
`include "asg_secded.vh"

module asg_ram_1p_formal #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 32,
    parameter ADDR_W = 4
) (
    input wire              clk,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata
);

  localparam CODE_W = WIDTH + `ASG_SECDED_CHECK_W(WIDTH);

  // One address, free at the start and then held, stands for every address.
  reg [ADDR_W-1:0] watched;
  reg written = 1'b0;
  reg [WIDTH-1:0] data_written;  // last data written to the watched address

  always @(posedge clk) begin
    watched <= watched;
    if (en && we && (addr == watched)) begin
      written <= 1'b1;
      data_written <= wdata;
    end
  end

  wire [CODE_W-1:0] stored = u_array.memory[watched];
  wire [CODE_W-1:0] expected;

  asg_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc_check (
      .data(data_written),
      .code(expected)
  );

  always @* begin
    if (written) begin
      assert (stored == expected);
      assert (stored[WIDTH-1:0] == data_written);
    end
  end

endmodule

bind asg_ram_1p asg_ram_1p_formal #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_formal (.*);
