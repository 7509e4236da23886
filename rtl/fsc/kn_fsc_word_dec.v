// Cache word checker
module kn_fsc_word_dec (
    data,
    check,
    corrected,
    syndrome,
    correctable,
    uncorrectable
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire [FS_WORD_W-1:0] data;
  input wire [FS_CHECK_W-1:0] check;
  output wire [FS_WORD_W-1:0] corrected;
  output wire [FS_CHECK_W-1:0] syndrome;
  output wire correctable;
  output wire uncorrectable;

  // Keep each decoder in its own module, because inlining several into one parent repeats the
  // code functions there
  /* verilator no_inline_module */

  kn_secded_dec u_dec (
      .data         (data),
      .check        (check),
      .corrected    (corrected),
      .syndrome     (syndrome),
      .correctable  (correctable),
      .uncorrectable(uncorrectable)
  );
endmodule
