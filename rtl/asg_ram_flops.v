// Flop storage array with a clock gate per word and a gated read register.
module asg_ram_flops #(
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

  localparam SLOTS = 1 << ADDR_W;  // read multiplexer inputs, zero past DEPTH

  wire [DEPTH-1:0] word_enable;
  wire [WIDTH-1:0] slot_data[0:SLOTS-1];

  // WORDS
  // A word is clocked only by its own write, without a hold multiplexer. The
  // enable is decoded from the request of the same cycle, and the gate's latch
  // holds it while clk is high.
  genvar word;
  generate
    for (word = 0; word < SLOTS; word = word + 1) begin : g_word
      if (word < DEPTH) begin : g_stored
        localparam integer ADDRESS = word;

        wire             word_clk;
        reg  [WIDTH-1:0] stored;

        assign word_enable[word] = wen && (waddr == ADDRESS[ADDR_W-1:0]);

        asg_clock_gate u_gate (
            .clk (clk),
            .en  (word_enable[word]),
            .gclk(word_clk)
        );

        always @(posedge word_clk) begin
          stored <= wdata;
        end

        assign slot_data[word] = stored;
      end else begin : g_empty
        assign slot_data[word] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // READ REGISTER
  wire read_clk;

  asg_clock_gate u_read_gate (
      .clk (clk),
      .en  (ren),
      .gclk(read_clk)
  );

  always @(posedge read_clk) begin
    rdata <= slot_data[raddr];
  end

endmodule
