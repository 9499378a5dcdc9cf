// Two-port array tiled from IHP SRAM macros in width and depth.
module asg_ram_macro_2p #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 39,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // TILING
  // Full 32-bit columns of macros up to 1024 words deep, and the leftover
  // bits in one narrower column (8 or 16 bits, 16 at 1024 words where the
  // kit has no 8-bit two-port macro). Both column kinds are stacked in depth.
  localparam MAIN_W = 32;
  localparam MAIN_COLS = WIDTH / MAIN_W;
  localparam REM_BITS = WIDTH - MAIN_COLS * MAIN_W;
  localparam MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam REM_W = (REM_BITS <= 8 && MACRO_DEPTH < 1024) ? 8 : (REM_BITS <= 16) ? 16 : 32;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam PAD_W = ADDR_W + MACRO_AW;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [PAD_W-1:0] waddr_wide = {{MACRO_AW{1'b0}}, waddr};
  wire [PAD_W-1:0] raddr_wide = {{MACRO_AW{1'b0}}, raddr};
  // The row numbers are sized for the padded address, so their top bits are
  // constant zero in most configurations.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] write_row = waddr_wide >> MACRO_AW;
  wire [PAD_W-1:0] read_row = raddr_wide >> MACRO_AW;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row of the last read, so that the held macro outputs are selected. With
  // a single row the register is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ROW_W-1:0] read_row_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (ren) begin
      read_row_reg <= read_row[ROW_W-1:0];
    end
  end

  genvar row;
  genvar col;

  // MAIN COLUMNS
  generate
    if (MAIN_COLS > 0) begin : g_main
      wire [MAIN_COLS*MAIN_W-1:0] row_dout[0:ROWS-1];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire write_men = wen && (write_row == row);
        wire read_men = ren && (read_row == row);

        for (col = 0; col < MAIN_COLS; col = col + 1) begin : g_col
          asg_ram_macro_2p_cell #(
              .MACRO_DEPTH(MACRO_DEPTH),
              .MACRO_WIDTH(MAIN_W)
          ) u_cell (
              .clk      (clk),
              .write_men(write_men),
              .waddr    (waddr_wide[MACRO_AW-1:0]),
              .din      (wdata[col*MAIN_W+:MAIN_W]),
              .read_men (read_men),
              .raddr    (raddr_wide[MACRO_AW-1:0]),
              .dout     (row_dout[row][col*MAIN_W+:MAIN_W])
          );
        end
      end

      reg [MAIN_COLS*MAIN_W-1:0] main_dout;

      always @(*) begin : main_mux
        integer main_select;
        main_dout = row_dout[0];
        for (main_select = 1; main_select < ROWS; main_select = main_select + 1) begin
          if ({{(32 - ROW_W) {1'b0}}, read_row_reg} == main_select) begin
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
      wire [REM_W-1:0] row_dout[0:ROWS-1];
      wire [REM_W-1:0] din_padded = {{(REM_W - REM_BITS) {1'b0}}, wdata[WIDTH-1:MAIN_COLS*MAIN_W]};
      // Padding bits of the narrow macro carry no information
      /* verilator lint_off UNUSEDSIGNAL */
      reg [REM_W-1:0] dout_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire write_men = wen && (write_row == row);
        wire read_men = ren && (read_row == row);

        asg_ram_macro_2p_cell #(
            .MACRO_DEPTH(MACRO_DEPTH),
            .MACRO_WIDTH(REM_W)
        ) u_cell (
            .clk      (clk),
            .write_men(write_men),
            .waddr    (waddr_wide[MACRO_AW-1:0]),
            .din      (din_padded),
            .read_men (read_men),
            .raddr    (raddr_wide[MACRO_AW-1:0]),
            .dout     (row_dout[row])
        );
      end

      always @(*) begin : rem_mux
        integer rem_select;
        dout_padded = row_dout[0];
        for (rem_select = 1; rem_select < ROWS; rem_select = rem_select + 1) begin
          if ({{(32 - ROW_W) {1'b0}}, read_row_reg} == rem_select) begin
            dout_padded = row_dout[rem_select];
          end
        end
      end

      assign rdata[WIDTH-1:MAIN_COLS*MAIN_W] = dout_padded[REM_BITS-1:0];
    end
  endgenerate

endmodule
