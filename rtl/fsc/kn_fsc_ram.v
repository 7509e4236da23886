// Cache array in banks of macro rows
module kn_fsc_ram #(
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
  localparam MACRO = macro_select(0, WIDTH, DEPTH);
  localparam BANK_DEPTH = USE_MACROS ? fakeram_depth(MACRO) : DEPTH;
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;

  generate
    if (BANKS > 1) begin : g_banks
      localparam BANK_ADDR_W = log2_ceil(BANK_DEPTH);
      localparam BANK_W = ADDR_W - BANK_ADDR_W;
      wire [BANK_W-1:0] bank = addr[ADDR_W-1:BANK_ADDR_W];
      wire [BANKS*WIDTH-1:0] bank_rd_data;
      reg [BANK_W-1:0] bank_q;
      genvar index;

      // Give every bank its own enables, address and data, each gated with the bank's select.
      // A shared net would drive the pins of every macro of the array, and synthesis does not
      // buffer nets toward macro pins.
      for (index = 0; index < BANKS; index = index + 1) begin : g_bank
        wire here = bank == index;

        kn_ram_sp #(
            .WIDTH(WIDTH),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .clk    (clk),
            .rd_en  (rd_en && here),
            .wr_en  (wr_en && here),
            .addr   (here ? addr[BANK_ADDR_W-1:0] : {BANK_ADDR_W{1'b0}}),
            .wr_data(here ? wr_data : {WIDTH{1'b0}}),
            .rd_data(bank_rd_data[index*WIDTH+:WIDTH])
        );
      end

      // Select the bank read last cycle
      always @(posedge clk) begin
        if (rd_en) begin
          bank_q <= bank;
        end
      end

      assign rd_data = bank_rd_data[bank_q*WIDTH+:WIDTH];
    end else if (USE_MACROS) begin : g_single
      kn_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk    (clk),
          .rd_en  (rd_en),
          .wr_en  (wr_en),
          .addr   (addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
    end else begin : g_flop
      // Keep the simulation model of the RAM wrapper, so that tests reach the rows by the
      // same instance path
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
