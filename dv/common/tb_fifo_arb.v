// FIFO and arbiter test harness
module tb_fifo_arb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        small_in_valid,
    output wire        small_in_ready,
    input  wire [15:0] small_in_data,
    output wire        small_out_valid,
    input  wire        small_out_ready,
    output wire [15:0] small_out_data,
    output wire [ 3:0] small_count,
    input  wire        large_in_valid,
    output wire        large_in_ready,
    input  wire [71:0] large_in_data,
    output wire        large_out_valid,
    input  wire        large_out_ready,
    output wire [71:0] large_out_data,
    output wire [ 7:0] large_count,
    input  wire [15:0] arb16_req,
    input  wire        arb16_advance,
    output wire [15:0] arb16_grant,
    output wire [ 3:0] arb16_grant_index,
    input  wire [63:0] arb64_req,
    input  wire        arb64_advance,
    output wire [63:0] arb64_grant,
    output wire [ 5:0] arb64_grant_index,
    output wire        sync2_rst_n,
    output wire        sync3_rst_n
);

  kn_fifo #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_in_valid),
      .in_ready (small_in_ready),
      .in_data  (small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data (small_out_data),
      .count    (small_count)
  );

  kn_fifo #(
      .WIDTH  (72),
      .DEPTH  (128),
      .USE_RAM(1)
  ) u_large (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (large_in_valid),
      .in_ready (large_in_ready),
      .in_data  (large_in_data),
      .out_valid(large_out_valid),
      .out_ready(large_out_ready),
      .out_data (large_out_data),
      .count    (large_count)
  );

  kn_arb_rr #(
      .N(16)
  ) u_arb16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb16_req),
      .advance    (arb16_advance),
      .grant      (arb16_grant),
      .grant_index(arb16_grant_index)
  );

  kn_arb_rr #(
      .N(64)
  ) u_arb64 (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb64_req),
      .advance    (arb64_advance),
      .grant      (arb64_grant),
      .grant_index(arb64_grant_index)
  );

  kn_rst_sync #(
      .STAGES(2)
  ) u_sync2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(sync2_rst_n)
  );

  kn_rst_sync #(
      .STAGES(3)
  ) u_sync3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(sync3_rst_n)
  );

endmodule
