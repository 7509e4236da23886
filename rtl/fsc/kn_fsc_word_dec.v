// Cache word checker
module kn_fsc_word_dec (
    input  wire [63:0] data,
    input  wire [ 7:0] check,
    output wire [63:0] corrected,
    output wire [ 7:0] syndrome,
    output wire        correctable,
    output wire        uncorrectable
);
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
