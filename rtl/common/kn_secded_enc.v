// SECDED encoder
module kn_secded_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);
  /* verilator no_inline_module */

  `include "kn_secded_code.vh"

  genvar check_bit;

  generate
    for (check_bit = 0; check_bit < 8; check_bit = check_bit + 1) begin : g_check
      localparam [63:0] ROW = secded_row(check_bit);
      assign check[check_bit] = ^(data & ROW);
    end
  endgenerate

endmodule
