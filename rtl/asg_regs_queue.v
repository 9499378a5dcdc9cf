// Small register FIFO for the job queue and the completion records.
module asg_regs_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] head_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire                       empty,
    output wire                       full
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg [  WIDTH-1:0] entry         [0:DEPTH-1];
  reg [  PTR_W-1:0] write_ptr_reg;
  reg [  PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // STORAGE
  // The free entry at the write pointer follows push_data whenever the FIFO
  // is not full, so a push only moves the pointer. This keeps the push, which
  // comes from the APB port, off the enables of the whole storage.
  always @(posedge clk) begin
    if (!full) begin
      entry[write_ptr_reg] <= push_data;
    end
  end

  assign head_data = entry[read_ptr_reg];
  assign count     = count_reg;
  assign empty     = (count_reg == {COUNT_W{1'b0}});
  assign full      = (count_reg == DEPTH[COUNT_W-1:0]);

endmodule
