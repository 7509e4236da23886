// RAM wrapper test harness
module tb_ram (
    input  wire        clk,
    input  wire        wide_rd_en,
    input  wire        wide_wr_en,
    input  wire [ 9:0] wide_addr,
    input  wire [99:0] wide_wr_data,
    output wire [99:0] wide_rd_data,
    input  wire        deep_rd_en,
    input  wire        deep_wr_en,
    input  wire [10:0] deep_addr,
    input  wire [38:0] deep_wr_data,
    output wire [38:0] deep_rd_data,
    input  wire        dual_wr_en,
    input  wire [ 7:0] dual_wr_addr,
    input  wire [79:0] dual_wr_data,
    input  wire        dual_rd_en,
    input  wire [ 7:0] dual_rd_addr,
    output wire [79:0] dual_rd_data
);

  kn_ram_sp #(
      .WIDTH(100),
      .DEPTH(1024)
  ) u_wide (
      .clk    (clk),
      .rd_en  (wide_rd_en),
      .wr_en  (wide_wr_en),
      .addr   (wide_addr),
      .wr_data(wide_wr_data),
      .rd_data(wide_rd_data)
  );

  kn_ram_sp #(
      .WIDTH(39),
      .DEPTH(1500)
  ) u_deep (
      .clk    (clk),
      .rd_en  (deep_rd_en),
      .wr_en  (deep_wr_en),
      .addr   (deep_addr),
      .wr_data(deep_wr_data),
      .rd_data(deep_rd_data)
  );

  kn_ram_1r1w #(
      .WIDTH(80),
      .DEPTH(200)
  ) u_dual (
      .clk    (clk),
      .wr_en  (dual_wr_en),
      .wr_addr(dual_wr_addr),
      .wr_data(dual_wr_data),
      .rd_en  (dual_rd_en),
      .rd_addr(dual_rd_addr),
      .rd_data(dual_rd_data)
  );

endmodule
