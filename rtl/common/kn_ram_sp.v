// One-port RAM wrapper
module kn_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  `include "kn_fakeram_table.vh"

`ifdef KN_SYNTH_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      localparam MACRO = macro_select(0, WIDTH, DEPTH);
      localparam MACRO_W = fakeram_width(MACRO);
      localparam MACRO_DEPTH = fakeram_depth(MACRO);
      localparam MACRO_ADDR_W = log2_ceil(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam ROW_BITS = COLUMNS * MACRO_W;
      localparam FULL_ADDR_W = MACRO_ADDR_W + ((ROWS > 1) ? ROW_W : 0);

      wire [  FULL_ADDR_W-1:0] full_addr;
      wire [        ROW_W-1:0] row;
      wire [     ROW_BITS-1:0] padded_wr_data;
      wire [ROWS*ROW_BITS-1:0] macro_rd_data;
      wire [     ROW_BITS-1:0] row_rd_data;
      reg  [        ROW_W-1:0] row_q;
      genvar tile_row;
      genvar tile_column;

      // Widen address and data to whole tiles
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_trim
        assign full_addr = addr[FULL_ADDR_W-1:0];
      end

      if (ROW_BITS > WIDTH) begin : g_data_pad
        assign padded_wr_data = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_exact
        assign padded_wr_data = wr_data;
      end

      if (ROWS > 1) begin : g_row_select
        assign row = full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row_single
        assign row = {ROW_W{1'b0}};
      end

      // Tile array
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_column = 0; tile_column < COLUMNS; tile_column = tile_column + 1) begin : g_column
          kn_ram_sp_macro #(
              .MACRO (MACRO),
              .WIDTH (MACRO_W),
              .ADDR_W(MACRO_ADDR_W)
          ) u_macro (
              .clk    (clk),
              .ce     ((rd_en | wr_en) & (row == tile_row)),
              .we     (wr_en),
              .addr   (full_addr[MACRO_ADDR_W-1:0]),
              .wr_data(padded_wr_data[tile_column*MACRO_W+:MACRO_W]),
              .rd_data(macro_rd_data[(tile_row*COLUMNS+tile_column)*MACRO_W+:MACRO_W])
          );
        end
      end

      // Select the row read last cycle
      always @(posedge clk) begin
        if (rd_en) begin
          row_q <= row;
        end
      end

      assign row_rd_data = macro_rd_data[row_q*ROW_BITS+:ROW_BITS];
      assign rd_data = row_rd_data[WIDTH-1:0];

      if (ROW_BITS > WIDTH) begin : g_unused_pad
        wire unused_pad = ^row_rd_data[ROW_BITS-1:WIDTH];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem[addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
