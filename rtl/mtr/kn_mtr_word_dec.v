// Meter codeword checker
module kn_mtr_word_dec (
    code,
    data,
    syndrome,
    correctable,
    uncorrectable
);

  input wire [71:0] code;
  output wire [63:0] data;
  output wire [7:0] syndrome;
  output wire correctable;
  output wire uncorrectable;

  // Keep each decoder in a module of its own, because inlining several into one parent repeats
  // the code functions there
  /* verilator no_inline_module */

  kn_secded_dec u_dec (
      .data         (code[63:0]),
      .check        (code[71:64]),
      .corrected    (data),
      .syndrome     (syndrome),
      .correctable  (correctable),
      .uncorrectable(uncorrectable)
  );

endmodule
