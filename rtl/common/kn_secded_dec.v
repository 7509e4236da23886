// SECDED decoder
module kn_secded_dec (
    input  wire [63:0] data,
    input  wire [ 7:0] check,
    output wire [63:0] corrected,
    output wire [ 7:0] syndrome,
    output wire        correctable,
    output wire        uncorrectable
);
  /* verilator no_inline_module */

  `include "kn_secded_code.vh"

  wire [ 7:0] expected_check;
  wire [63:0] data_error;
  wire [ 7:0] check_error;
  genvar data_bit;
  genvar check_bit;

  kn_secded_enc u_encoder (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = check ^ expected_check;

  // Match the syndrome against every column
  generate
    for (data_bit = 0; data_bit < 64; data_bit = data_bit + 1) begin : g_data
      localparam [7:0] COLUMN = secded_column(data_bit);
      assign data_error[data_bit] = syndrome == COLUMN;
    end

    for (check_bit = 0; check_bit < 8; check_bit = check_bit + 1) begin : g_check
      assign check_error[check_bit] = syndrome == (8'h01 << check_bit);
    end
  endgenerate

  assign corrected = data ^ data_error;
  assign correctable = |{data_error, check_error};
  assign uncorrectable = |syndrome & ~correctable;

endmodule
