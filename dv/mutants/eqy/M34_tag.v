// Proof harness of asg_rcache_tag with each set formed from its key, the set invariant applied and every output registered.
module M34_tag #(
    parameter COL_W = 4,
    parameter BAND_W = 9
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_start,
    input  wire                        job_clear,
    input  wire                        s_tap_valid,
    output reg                         s_tap_ready,
    input  wire [4*(COL_W+BAND_W)-1:0] s_tap_key,
    input  wire [             4*3-1:0] s_tap_row,
    input  wire [             4*4-1:0] s_tap_word,
    input  wire [             4*3-1:0] s_tap_lane,
    input  wire [                 3:0] s_tap_used,
    input  wire [                 3:0] s_tap_demand,
    input  wire [                 1:0] s_prefetch_enable,
    input  wire [2*(COL_W+BAND_W)-1:0] s_prefetch_key,
    input  wire [                 3:0] s_tap_fx,
    input  wire [                 3:0] s_tap_fy,
    input  wire                        s_tap_poison,
    input  wire                        s_tap_eol,
    input  wire                        s_tap_eof,
    output reg                         m_alloc_valid,
    output reg  [                 3:0] m_alloc_line,
    output reg  [    COL_W+BAND_W-1:0] m_alloc_key,
    input  wire                        fill_full,
    input  wire                        fill_done,
    input  wire [                 3:0] fill_done_line,
    output reg                         m_look_valid,
    input  wire                        m_look_ready,
    output reg  [                66:0] m_look_data,
    input  wire                        release_valid,
    input  wire [                15:0] release_lines,
    output reg  [                15:0] line_pending,
    output reg                         cache_miss
);

  localparam KEY_W = COL_W + BAND_W;

  // SETS
  reg [4*2-1:0] tap_set;
  reg [2*2-1:0] prefetch_set;
  reg lines_in_set;

  // OUTPUTS
  wire s_tap_ready_next;
  wire m_alloc_valid_next;
  wire [3:0] m_alloc_line_next;
  wire [KEY_W-1:0] m_alloc_key_next;
  wire m_look_valid_next;
  wire [66:0] m_look_data_next;
  wire [15:0] line_pending_next;
  wire cache_miss_next;

  // SETS OF THE KEYS
  // Strip (c, b) lies in set (c + 2 b) mod 4, so the set is the sum of the
  // column bits 1:0 and twice the band bit 0.
  always @(*) begin : key_sets
    integer t;
    for (t = 0; t < 4; t = t + 1) begin
      tap_set[t*2+:2] = s_tap_key[t*KEY_W+BAND_W+:2] + {s_tap_key[t*KEY_W], 1'b0};
    end
    for (t = 0; t < 2; t = t + 1) begin
      prefetch_set[t*2+:2] = s_prefetch_key[t*KEY_W+BAND_W+:2] + {s_prefetch_key[t*KEY_W], 1'b0};
    end
  end

  // SET INVARIANT
  // Every valid line holds a strip of its own set, which the rcache_tag formal
  // run proves on the lookup stage from reset. Where it fails, the stage is
  // held and its outputs read 0. Those states are unreachable, so both sides
  // keep their behaviour, and eqy can compare them register by register.
  always @(*) begin : set_invariant
    integer l;
    lines_in_set = 1'b1;
    for (l = 0; l < 16; l = l + 1) begin
      if (u_tag.valid_reg[l]
          && u_tag.key_reg[l][BAND_W+:2] + {u_tag.key_reg[l][0], 1'b0} != l[3:2]) begin
        lines_in_set = 1'b0;
      end
    end
  end

  asg_rcache_tag #(
      .COL_W (COL_W),
      .BAND_W(BAND_W)
  ) u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_start        (job_start),
      .job_clear        (job_clear),
      .s_tap_valid      (s_tap_valid & lines_in_set),
      .s_tap_ready      (s_tap_ready_next),
      .s_tap_key        (s_tap_key),
      .s_tap_set        (tap_set),
      .s_tap_row        (s_tap_row),
      .s_tap_word       (s_tap_word),
      .s_tap_lane       (s_tap_lane),
      .s_tap_used       (s_tap_used),
      .s_tap_demand     (s_tap_demand),
      .s_prefetch_enable(s_prefetch_enable),
      .s_prefetch_key   (s_prefetch_key),
      .s_prefetch_set   (prefetch_set),
      .s_tap_fx         (s_tap_fx),
      .s_tap_fy         (s_tap_fy),
      .s_tap_poison     (s_tap_poison),
      .s_tap_eol        (s_tap_eol),
      .s_tap_eof        (s_tap_eof),
      .m_alloc_valid    (m_alloc_valid_next),
      .m_alloc_line     (m_alloc_line_next),
      .m_alloc_key      (m_alloc_key_next),
      .fill_full        (fill_full),
      .fill_done        (fill_done),
      .fill_done_line   (fill_done_line),
      .m_look_valid     (m_look_valid_next),
      .m_look_ready     (m_look_ready),
      .m_look_data      (m_look_data_next),
      .release_valid    (release_valid),
      .release_lines    (release_lines),
      .line_pending     (line_pending_next),
      .cache_miss       (cache_miss_next)
  );

  // OUTPUT REGISTERS
  // The outputs are registered, so that eqy compares them without cutting the
  // stage at its output nets.
  always @(posedge clk) begin
    s_tap_ready   <= s_tap_ready_next & lines_in_set;
    m_alloc_valid <= m_alloc_valid_next & lines_in_set;
    m_alloc_line  <= lines_in_set ? m_alloc_line_next : 4'd0;
    m_alloc_key   <= lines_in_set ? m_alloc_key_next : {KEY_W{1'b0}};
    m_look_valid  <= m_look_valid_next & lines_in_set;
    m_look_data   <= lines_in_set ? m_look_data_next : 67'd0;
    line_pending  <= lines_in_set ? line_pending_next : 16'd0;
    cache_miss    <= cache_miss_next & lines_in_set;
  end

endmodule
