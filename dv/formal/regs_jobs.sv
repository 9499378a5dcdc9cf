// Proof harness of asg_regs: one record per accepted job in order, no overflow, abort progress.
`include "asg_defs.vh"

module asg_regs_formal #(
    parameter ABORT_BOUND = 10  // cycles from idle units to the abort acknowledge
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [             11:0] s_apb_paddr,
    input wire                     s_apb_psel,
    input wire                     s_apb_penable,
    input wire                     s_apb_pwrite,
    input wire [             31:0] s_apb_pwdata,
    input wire [              3:0] s_apb_pstrb,
    input wire [             31:0] s_apb_prdata,
    input wire                     s_apb_pready,
    input wire                     job_start,
    input wire                     job_active,
    input wire                     job_stop,
    input wire                     job_clear,
    input wire                     unit_clear,
    input wire                     rd_idle,
    input wire                     wr_idle,
    input wire [  `ASG_ADDR_W-1:0] par_disp_addr,
    input wire [ `ASG_WIDTH_W-1:0] par_width,
    input wire [`ASG_HEIGHT_W-1:0] par_height,
    input wire [ `ASG_NDISP_W-1:0] par_ndisp,
    input wire [   `ASG_PEN_W-1:0] par_p2,
    input wire                     accept,
    input wire                     load,
    input wire                     flush,
    input wire [              2:0] queue_count,
    input wire                     queue_full,
    input wire [              3:0] compl_count,
    input wire                     compl_full,
    input wire                     compl_pop,
    input wire                     record_push,
    input wire [              3:0] record_status,
    input wire [   `ASG_TAG_W-1:0] record_tag,
    input wire                     running,
    input wire                     aborting,
    input wire                     abort_done,
    input wire [   `ASG_TAG_W-1:0] tag_reg,
    input wire [   `ASG_TAG_W-1:0] active_tag,
    input wire [             31:0] view_reg
);

  reg first_cycle = 1'b1;

  // APB REQUESTER RULES
  reg setup_reg;
  reg [12+1+32+4-1:0] request_past_reg;
  wire [12+1+32+4-1:0] request_now = {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb};

  always @(posedge clk) begin
    first_cycle      <= 1'b0;
    setup_reg        <= rst_n && s_apb_psel && !s_apb_penable;
    request_past_reg <= request_now;
  end

  always @* begin
    if (first_cycle) assume (!rst_n);
    if (!first_cycle) assume (rst_n);
    if (s_apb_penable) assume (s_apb_psel);
    if (setup_reg) begin
      assume (s_apb_psel && s_apb_penable);
      assume (request_now == request_past_reg);
    end else begin
      assume (!s_apb_penable);
    end
  end

  // ACCEPTED, RECORDED AND READ JOBS
  reg [8:0] accepted;
  reg [8:0] recorded;
  reg [8:0] read_back;
  wire completion_read = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
      (s_apb_paddr == `ASG_REG_COMPLETION) && s_apb_prdata[31];

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= 9'd0;
      recorded  <= 9'd0;
      read_back <= 9'd0;
    end else begin
      accepted  <= accepted + (accept ? 9'd1 : 9'd0);
      recorded  <= recorded + (record_push ? 9'd1 : 9'd0);
      read_back <= read_back + (completion_read ? 9'd1 : 9'd0);
    end
  end

  always @* begin
    if (rst_n && !first_cycle) begin
      // one record per accepted job, in acceptance order
      assert (accepted - recorded == {5'd0, queue_count} + {8'd0, running});
`ifdef ASG_FORMAL_ORDER
      if (record_push) assert (record_tag == recorded[7:0]);
      if (completion_read) assert (s_apb_prdata[7:0] == read_back[7:0]);
`endif
      assert (recorded - read_back == {5'd0, compl_count});
      // queue and completion FIFO
      assert (!(accept && queue_full));
      assert (!((load || flush) && (queue_count == 3'd0)));
      assert (!(load && flush));
      assert (!(record_push && compl_full));
      assert ({1'b0, compl_count} + {2'b00, queue_count} + {4'd0, running} <= 5'd8);
      assert (queue_count <= 3'd4);
      assert (compl_count <= 4'd8);
    end
  end

`ifdef ASG_FORMAL_ORDER
  // TAGS HELD IN THE QUEUE, THE ACTIVE SET AND THE RECORDS
  // The next tag is the count of accepted jobs, and the queued tags and the
  // records follow on from the running job and the last record read.
  wire [7:0] queue_base = recorded[7:0] + {7'd0, running};

  always @* begin : held_tags
    integer i;
    if (rst_n && !first_cycle) begin
      assert (u_job.state_reg <= 3'd4);
      assert (tag_reg == accepted[7:0]);
      if (running) assert (active_tag == recorded[7:0]);
      assert (u_queue.count_reg == {1'b0, u_queue.write_ptr_reg - u_queue.read_ptr_reg} ||
              (u_queue.count_reg == 3'd4 && u_queue.write_ptr_reg == u_queue.read_ptr_reg));
      assert (u_compl.count_reg == {1'b0, u_compl.write_ptr_reg - u_compl.read_ptr_reg} ||
              (u_compl.count_reg == 4'd8 && u_compl.write_ptr_reg == u_compl.read_ptr_reg));
      for (i = 0; i < 4; i = i + 1) begin
        if (i < queue_count)
          assert (u_queue.entry[(u_queue.read_ptr_reg + i) % 4][7:0] == queue_base + i[7:0]);
      end
      for (i = 0; i < 8; i = i + 1) begin
        if (i < compl_count)
          assert (u_compl.entry[(u_compl.read_ptr_reg + i) % 8][7:0] == read_back[7:0] + i[7:0]);
      end
      if (setup_reg && (s_apb_paddr == `ASG_REG_COMPLETION) && view_reg[31])
        assert ((compl_count != 0) && (view_reg[7:0] == read_back[7:0]));
    end
  end

`else
  // ABORT PROGRESS
  reg [4:0] idle_wait;

  always @(posedge clk) begin
    if (!rst_n || !aborting || abort_done || !rd_idle || !wr_idle) begin
      idle_wait <= 5'd0;
    end else if (idle_wait != 5'd31) begin
      idle_wait <= idle_wait + 1'b1;
    end
  end

  always @* begin
    if (rst_n && !first_cycle) assert (idle_wait < ABORT_BOUND);
  end

  // ACTIVE PARAMETERS AND JOB PULSES
  // The parameters hold from job_start to the next unit_clear, and a pass
  // after the first starts two cycles after a unit_clear.
  reg active_past;
  reg clear_past;
  reg unit_clear_past;
  reg unit_clear_past2;
  reg stopped;
  reg [`ASG_ADDR_W+`ASG_WIDTH_W+`ASG_HEIGHT_W+`ASG_NDISP_W+`ASG_PEN_W-1:0] par_past;
  wire [`ASG_ADDR_W+`ASG_WIDTH_W+`ASG_HEIGHT_W+`ASG_NDISP_W+`ASG_PEN_W-1:0] par_now = {
    par_disp_addr, par_width, par_height, par_ndisp, par_p2
  };

  always @(posedge clk) begin
    active_past      <= rst_n && job_active;
    clear_past       <= rst_n && job_clear;
    unit_clear_past  <= rst_n && unit_clear;
    unit_clear_past2 <= unit_clear_past;
    par_past         <= par_now;
    if (!rst_n || job_clear) stopped <= 1'b0;
    else if (job_stop) stopped <= 1'b1;
  end

  always @* begin
    if (rst_n && !first_cycle) begin
      if (active_past && !unit_clear_past) assert (par_now == par_past);
      if (job_start && active_past) assert (unit_clear_past2);
      if (job_start) assert (!stopped && !job_stop);
      if (job_clear) assert (job_stop && !clear_past && unit_clear);
    end
  end

`endif

  // REACHABILITY
  always @* begin
    if (rst_n && !first_cycle) begin
      // a job completes with status done and its record is read back
      cover (completion_read && (s_apb_prdata[11:8] == `ASG_JOB_DONE));
    end
  end

endmodule

bind asg_regs asg_regs_formal u_formal (.*);
