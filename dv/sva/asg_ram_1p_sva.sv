// Access rules and read timing of the RAM wrappers.
module asg_ram_1p_sva #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              en,
    input wire              we,
    input wire [ADDR_W-1:0] addr,
    input wire [ WIDTH-1:0] wdata,
    input wire [ WIDTH-1:0] rdata,
    input wire              rvalid,
    input wire              corr,
    input wire              uncorr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ONE ACCESS PER CYCLE
  // The single port carries one read or one write, so the request must be
  // fully known and inside the array whenever the memory is selected.
  a_en_known :
  assert property (!$isunknown(en));
  a_request_known :
  assert property (en |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (en |-> addr < DEPTH);
  a_write_data_known :
  assert property (en && we |-> !$isunknown(wdata));

  // READ TIMING
  // The pipeline units reset their wrappers with every job clear, so a reset
  // sampled in the cycle of the read or the next one drops the read.
  a_rvalid_after_read :
  assert property (rst_n && en && !we ##1 rst_n |=> rvalid);
  a_rvalid_only_after_read :
  assert property (rvalid |-> $past(en && !we, 2));
  a_outcome_with_rvalid :
  assert property ((corr || uncorr) |-> rvalid);
  a_outcome_exclusive :
  assert property (!(corr && uncorr));
  a_rdata_hold :
  assert property (!rvalid |-> $stable(rdata));

endmodule

module asg_ram_2p_sva #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              wen,
    input wire [ADDR_W-1:0] waddr,
    input wire [ WIDTH-1:0] wdata,
    input wire              ren,
    input wire [ADDR_W-1:0] raddr,
    input wire [ WIDTH-1:0] rdata,
    input wire              rvalid,
    input wire              corr,
    input wire              uncorr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PORT RULES
  a_enables_known :
  assert property (!$isunknown({wen, ren}));
  a_write_known :
  assert property (wen |-> !$isunknown({waddr, wdata}));
  a_read_known :
  assert property (ren |-> !$isunknown(raddr));
  a_waddr_range :
  assert property (wen |-> waddr < DEPTH);
  a_raddr_range :
  assert property (ren |-> raddr < DEPTH);
  a_no_same_address :
  assert property (!(wen && ren && waddr == raddr));

  // READ TIMING
  // A reset sampled in the cycle of the read or the next one drops the read.
  a_rvalid_after_read :
  assert property (rst_n && ren ##1 rst_n |=> rvalid);
  a_rvalid_only_after_read :
  assert property (rvalid |-> $past(ren, 2));
  a_outcome_with_rvalid :
  assert property ((corr || uncorr) |-> rvalid);
  a_outcome_exclusive :
  assert property (!(corr && uncorr));
  a_rdata_hold :
  assert property (!rvalid |-> $stable(rdata));

endmodule

bind asg_ram_1p asg_ram_1p_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sva (.*);

bind asg_ram_2p asg_ram_2p_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_sva (.*);
