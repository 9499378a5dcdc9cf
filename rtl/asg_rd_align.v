// Packs the R beats of one client into response words from byte 0 of its request.
`include "asg_defs.vh"

module asg_rd_align (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // routed R beat
    input wire                       s_beat_valid,
    input wire [`ASG_AXI_DATA_W-1:0] s_beat_data,
    input wire [                2:0] s_beat_offset,  // byte offset of the request start
    input wire                       s_beat_head,    // first beat of the request
    input wire                       s_beat_tail,    // last beat of the request
    input wire                       s_beat_extra,   // tail beat also completes a second word

    // client response
    output wire                       m_rsp_valid,
    output wire [`ASG_AXI_DATA_W-1:0] m_rsp_data,
    output wire                       m_rsp_last
);

  localparam DATA_W = `ASG_AXI_DATA_W;

  reg  [DATA_W-1:8] carry_reg;  // previous beat of the same request
  reg               rsp_valid_reg;
  reg  [DATA_W-1:0] rsp_data_reg;
  reg               rsp_last_reg;
  reg               pend_valid_reg;  // word waiting behind the output
  reg  [DATA_W-1:0] pend_data_reg;
  reg               pend_last_reg;

  reg  [DATA_W-1:0] main_data;
  reg  [DATA_W-1:0] extra_data;
  wire              main_valid;
  wire              main_last;
  wire              extra_valid;

  reg               out_valid;
  reg  [DATA_W-1:0] out_data;
  reg               out_last;
  reg               hold_valid;
  reg  [DATA_W-1:0] hold_data;
  reg               hold_last;

  // BYTE SHIFT
  // The word is the upper bytes of the carried beat followed by the lower
  // bytes of this beat. The extra word is this beat alone, shifted down.
  always @(*) begin
    case (s_beat_offset)
      3'd1: begin
        main_data  = {s_beat_data[7:0], carry_reg[63:8]};
        extra_data = {8'd0, s_beat_data[63:8]};
      end
      3'd2: begin
        main_data  = {s_beat_data[15:0], carry_reg[63:16]};
        extra_data = {16'd0, s_beat_data[63:16]};
      end
      3'd3: begin
        main_data  = {s_beat_data[23:0], carry_reg[63:24]};
        extra_data = {24'd0, s_beat_data[63:24]};
      end
      3'd4: begin
        main_data  = {s_beat_data[31:0], carry_reg[63:32]};
        extra_data = {32'd0, s_beat_data[63:32]};
      end
      3'd5: begin
        main_data  = {s_beat_data[39:0], carry_reg[63:40]};
        extra_data = {40'd0, s_beat_data[63:40]};
      end
      3'd6: begin
        main_data  = {s_beat_data[47:0], carry_reg[63:48]};
        extra_data = {48'd0, s_beat_data[63:48]};
      end
      3'd7: begin
        main_data  = {s_beat_data[55:0], carry_reg[63:56]};
        extra_data = {56'd0, s_beat_data[63:56]};
      end
      default: begin
        main_data  = s_beat_data;
        extra_data = s_beat_data;
      end
    endcase
  end

  // An unaligned request gives no word on its first beat.
  assign main_valid  = s_beat_valid && !(s_beat_head && (s_beat_offset != 3'd0));
  assign main_last   = s_beat_tail && !s_beat_extra;
  assign extra_valid = s_beat_valid && s_beat_tail && s_beat_extra;

  // WORD ORDER
  // Words leave one per cycle in the order pending, main, extra. A beat with
  // two words is always followed by the head beat of a new request, so at
  // most one word waits.
  always @(*) begin
    out_valid  = 1'b0;
    out_data   = main_data;
    out_last   = main_last;
    hold_valid = 1'b0;
    hold_data  = extra_data;
    hold_last  = 1'b1;
    if (pend_valid_reg) begin
      out_valid  = 1'b1;
      out_data   = pend_data_reg;
      out_last   = pend_last_reg;
      hold_valid = main_valid || extra_valid;
      if (main_valid) begin
        hold_data = main_data;
        hold_last = main_last;
      end
    end else if (main_valid) begin
      out_valid  = 1'b1;
      hold_valid = extra_valid;
    end else if (extra_valid) begin
      out_valid = 1'b1;
      out_data  = extra_data;
      out_last  = 1'b1;
    end
  end

  // CONTROL REGISTERS
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      rsp_valid_reg  <= 1'b0;
      pend_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg  <= out_valid;
      pend_valid_reg <= hold_valid;
    end
  end

  // DATA REGISTERS
  always @(posedge clk) begin
    if (s_beat_valid) begin
      carry_reg <= s_beat_data[DATA_W-1:8];
    end
    if (out_valid) begin
      rsp_data_reg <= out_data;
      rsp_last_reg <= out_last;
    end
    if (hold_valid) begin
      pend_data_reg <= hold_data;
      pend_last_reg <= hold_last;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_data  = rsp_data_reg;
  assign m_rsp_last  = rsp_last_reg;

endmodule
