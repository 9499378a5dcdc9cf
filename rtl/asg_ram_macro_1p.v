// One-port array tiled from IHP SRAM macros in width and depth.
module asg_ram_macro_1p #(
    parameter DEPTH  = 2048,
    parameter WIDTH  = 72,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // TILING
  // Full 64-bit columns take the deepest 64-bit macro the array needs (up to
  // 1024 words), and the leftover bits one narrower column (8, 16 or 32 bits).
  // Both column kinds are stacked in depth. The 2048-word macro is not used:
  // its output comes 9.0 to 9.2 ns after the clock at the slow corner, which
  // leaves no room for the row multiplexer in front of the output register.
  localparam MAIN_W = 64;
  localparam MAIN_COLS = WIDTH / MAIN_W;
  localparam REM_BITS = WIDTH - MAIN_COLS * MAIN_W;
  localparam MAIN_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam REM_W = (REM_BITS <= 8) ? 8 : (REM_BITS <= 16) ? 16 : (REM_BITS <= 32) ? 32 : 64;
  localparam REM_DEPTH = MAIN_DEPTH;
  localparam MAIN_ROWS = (DEPTH + MAIN_DEPTH - 1) / MAIN_DEPTH;
  localparam REM_ROWS = (DEPTH + REM_DEPTH - 1) / REM_DEPTH;
  localparam MAIN_AW = $clog2(MAIN_DEPTH);
  localparam REM_AW = $clog2(REM_DEPTH);
  localparam PAD_W = ADDR_W + MAIN_AW;
  localparam MAIN_ROW_W = (MAIN_ROWS > 1) ? $clog2(MAIN_ROWS) : 1;
  localparam REM_ROW_W = (REM_ROWS > 1) ? $clog2(REM_ROWS) : 1;

  wire [PAD_W-1:0] addr_wide = {{MAIN_AW{1'b0}}, addr};
  wire             read = en & ~we;

  genvar row;
  genvar col;

  // MAIN COLUMNS
  generate
    if (MAIN_COLS > 0) begin : g_main
      wire [MAIN_COLS*MAIN_W-1:0] row_dout                        [0:MAIN_ROWS-1];
      // The row number is sized for the padded address, so its top bits are
      // constant zero in most configurations.
      // With a single row the row register is never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [           PAD_W-1:0] main_row = addr_wide >> MAIN_AW;
      reg  [      MAIN_ROW_W-1:0] main_row_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [MAIN_COLS*MAIN_W-1:0] main_dout;

      // Row of the last read, so that the held macro outputs are selected
      always @(posedge clk) begin
        if (read) begin
          main_row_reg <= main_row[MAIN_ROW_W-1:0];
        end
      end

      for (row = 0; row < MAIN_ROWS; row = row + 1) begin : g_row
        wire row_men = en && (main_row == row);

        for (col = 0; col < MAIN_COLS; col = col + 1) begin : g_col
          asg_ram_macro_1p_cell #(
              .MACRO_DEPTH(MAIN_DEPTH),
              .MACRO_WIDTH(MAIN_W)
          ) u_cell (
              .clk (clk),
              .men (row_men),
              .wen (we),
              .ren (~we),
              .addr(addr_wide[MAIN_AW-1:0]),
              .din (wdata[col*MAIN_W+:MAIN_W]),
              .dout(row_dout[row][col*MAIN_W+:MAIN_W])
          );
        end
      end

      always @(*) begin : main_mux
        integer main_select;
        main_dout = row_dout[0];
        for (main_select = 1; main_select < MAIN_ROWS; main_select = main_select + 1) begin
          if ({{(32 - MAIN_ROW_W) {1'b0}}, main_row_reg} == main_select) begin
            main_dout = row_dout[main_select];
          end
        end
      end

      assign rdata[MAIN_COLS*MAIN_W-1:0] = main_dout;
    end
  endgenerate

  // REMAINDER COLUMN
  generate
    if (REM_BITS > 0) begin : g_rem
      wire [REM_W-1:0] row_dout[0:REM_ROWS-1];
      wire [REM_W-1:0] din_padded = {{(REM_W - REM_BITS) {1'b0}}, wdata[WIDTH-1:MAIN_COLS*MAIN_W]};
      // Padding bits of the narrow macro and the top bits of the row number
      // carry no information, and with a single row the row register is
      // never read.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [REM_ROW_W-1:0] rem_row_reg;
      reg [REM_W-1:0] dout_padded;
      wire [PAD_W-1:0] rem_row = addr_wide >> REM_AW;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin : rem_mux
        integer rem_select;
        dout_padded = row_dout[0];
        for (rem_select = 1; rem_select < REM_ROWS; rem_select = rem_select + 1) begin
          if ({{(32 - REM_ROW_W) {1'b0}}, rem_row_reg} == rem_select) begin
            dout_padded = row_dout[rem_select];
          end
        end
      end

      always @(posedge clk) begin
        if (read) begin
          rem_row_reg <= rem_row[REM_ROW_W-1:0];
        end
      end

      for (row = 0; row < REM_ROWS; row = row + 1) begin : g_row
        wire row_men = en && (rem_row == row);

        asg_ram_macro_1p_cell #(
            .MACRO_DEPTH(REM_DEPTH),
            .MACRO_WIDTH(REM_W)
        ) u_cell (
            .clk (clk),
            .men (row_men),
            .wen (we),
            .ren (~we),
            .addr(addr_wide[REM_AW-1:0]),
            .din (din_padded),
            .dout(row_dout[row])
        );
      end

      assign rdata[WIDTH-1:MAIN_COLS*MAIN_W] = dout_padded[REM_BITS-1:0];
    end
  endgenerate

endmodule
