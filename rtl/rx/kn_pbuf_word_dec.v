// Packet buffer word decoder
module kn_pbuf_word_dec (
    input  wire [71:0] code,
    output wire [63:0] data,
    output wire [71:0] fixed,
    output wire [ 7:0] syndrome,
    output wire        correctable,
    output wire        uncorrectable
);

  // Keep this level out of Verilator's inliner. Many inlined decoders in one scope make it
  // report the SECDED code functions as hidden names (VARHIDDEN).
  /* verilator no_inline_module */

  wire check_flip;

  kn_secded_dec u_dec (
      .data         (code[63:0]),
      .check        (code[71:64]),
      .corrected    (data),
      .syndrome     (syndrome),
      .correctable  (correctable),
      .uncorrectable(uncorrectable)
  );

  // A corrected word with unchanged data had its error in a check bit
  assign check_flip = correctable & (data == code[63:0]);
  assign fixed = {code[71:64] ^ (check_flip ? syndrome : 8'h00), data};

endmodule
