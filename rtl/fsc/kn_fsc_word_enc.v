// Cache word encoder
module kn_fsc_word_enc (
    data,
    check
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire [FS_WORD_W-1:0] data;
  output wire [FS_CHECK_W-1:0] check;

  /* verilator no_inline_module */

  kn_secded_enc u_enc (
      .data (data),
      .check(check)
  );
endmodule
