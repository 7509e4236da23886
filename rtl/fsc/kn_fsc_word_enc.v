// Cache word encoder
module kn_fsc_word_enc (
    input  wire [63:0] data,
    output wire [ 7:0] check
);
  /* verilator no_inline_module */

  kn_secded_enc u_enc (
      .data (data),
      .check(check)
  );
endmodule
