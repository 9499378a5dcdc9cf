module tb_apb_host (
    input  logic        clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int MAX_WAIT = 16;

  int transfers = 0;
  longint edges = 0;
  longint sample_edge = 0;  // the last setup phase shows register values held after this edge

  always @(posedge clk) edges <= edges + 1;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Inputs change on the falling edge and responses are sampled just after it, so the
  // engine sees each phase at the following rising edge. start_now skips the wait for a
  // falling edge when the caller is already on one (first cycle after reset).
  bit start_now = 0;

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int  waits;
    bit  ready;
    if (start_now) start_now = 0;
    else @(negedge clk);
    sample_edge = edges;
    paddr = addr;
    pwrite = write;
    pwdata = write ? data : $urandom();
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom_range(7, 0));
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    forever begin
      #1;
      ready = pready;
      rdata = prdata;
      err = pslverr;
      @(posedge clk);
      if (ready || waits >= MAX_WAIT) break;
      waits++;
      @(negedge clk);
    end
    if (!ready) $error("apb: no PREADY within %0d cycles at 0x%03x", MAX_WAIT, addr);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  // An idle cycle with PSEL low and random values on every other line; the caller waits
  // for the edge.
  function automatic void idle_junk();
    psel = 1'b0;
    penable = 1'b0;
    paddr = 12'($urandom());
    pwrite = 1'($urandom());
    pwdata = $urandom();
    pstrb = 4'($urandom());
    pprot = 3'($urandom());
  endfunction

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'd0, 4'd0, data, err);
  endtask

endmodule
