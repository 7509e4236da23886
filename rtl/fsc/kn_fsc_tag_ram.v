// Tag array in banks of macro rows
module kn_fsc_tag_ram #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  `include "kn_fakeram_table.vh"

`ifdef KN_SYNTH_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif
  localparam MACRO = macro_select(1, WIDTH, DEPTH);
  localparam BANK_DEPTH = USE_MACROS ? fakeregfile_depth(MACRO) : DEPTH;
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;

  generate
    if (BANKS > 1) begin : g_banks
      localparam BANK_ADDR_W = log2_ceil(BANK_DEPTH);
      localparam BANK_W = ADDR_W - BANK_ADDR_W;
      wire [BANK_W-1:0] wr_bank = wr_addr[ADDR_W-1:BANK_ADDR_W];
      wire [BANK_W-1:0] rd_bank = rd_addr[ADDR_W-1:BANK_ADDR_W];
      wire [BANKS*WIDTH-1:0] bank_rd_data;
      reg [BANK_W-1:0] rd_bank_q;
      genvar index;

      // Give every bank its own enables, addresses and data, each gated with the bank's
      // select. A shared net would drive the pins of every macro of the array, and synthesis
      // does not buffer nets toward macro pins.
      for (index = 0; index < BANKS; index = index + 1) begin : g_bank
        wire wr_here = wr_bank == index;
        wire rd_here = rd_bank == index;

        kn_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(BANK_DEPTH)
        ) u_bank (
            .clk    (clk),
            .wr_en  (wr_en && wr_here),
            .wr_addr(wr_here ? wr_addr[BANK_ADDR_W-1:0] : {BANK_ADDR_W{1'b0}}),
            .wr_data(wr_here ? wr_data : {WIDTH{1'b0}}),
            .rd_en  (rd_en && rd_here),
            .rd_addr(rd_here ? rd_addr[BANK_ADDR_W-1:0] : {BANK_ADDR_W{1'b0}}),
            .rd_data(bank_rd_data[index*WIDTH+:WIDTH])
        );
      end

      // Select the bank read last cycle
      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data = bank_rd_data[rd_bank_q*WIDTH+:WIDTH];
    end else if (USE_MACROS) begin : g_single
      kn_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flop
      // Keep the simulation model of the RAM wrapper, so that tests reach the rows by the
      // same instance path. A read of the row being written returns the old data.
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
