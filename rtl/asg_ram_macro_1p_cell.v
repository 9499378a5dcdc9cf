// One IHP SG13G2 one-port SRAM macro of a given shape, test pins tied off.
module asg_ram_macro_1p_cell #(
    parameter MACRO_DEPTH = 1024,
    parameter MACRO_WIDTH = 64,
    parameter ADDR_W      = $clog2(MACRO_DEPTH)
) (
    input  wire                   clk,
    input  wire                   men,
    input  wire                   wen,
    input  wire                   ren,
    input  wire [     ADDR_W-1:0] addr,
    input  wire [MACRO_WIDTH-1:0] din,
    output wire [MACRO_WIDTH-1:0] dout
);

  // MACRO SELECT
  // A_DLY stays at 1 as the PDK requires, the BIST port is unused and every
  // bit of the write mask is set because words are always written whole.
  generate
    if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 8) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (men),
          .A_WEN      (wen),
          .A_REN      (ren),
          .A_ADDR     (addr),
          .A_DIN      (din),
          .A_DLY      (1'b1),
          .A_DOUT     (dout),
          .A_BM       ({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
          .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
      );
    end else begin : g_unsupported
      asg_ram_macro_shape_not_available u_missing ();
    end
  endgenerate

endmodule
