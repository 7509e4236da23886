// Cell link decoder
module kn_pbuf_link_dec (
    input  wire [18:0] code,
    output wire [10:0] cell_index,
    output wire [18:0] fixed,
    output wire [ 7:0] syndrome,
    output wire        correctable,
    output wire        uncorrectable
);

  // Stay out of Verilator's inliner, as kn_pbuf_word_dec does
  /* verilator no_inline_module */

  wire [63:0] corrected;
  wire        decoder_correctable;
  wire        decoder_uncorrectable;

  kn_secded_dec u_dec (
      .data         ({53'd0, code[10:0]}),
      .check        (code[18:11]),
      .corrected    (corrected),
      .syndrome     (syndrome),
      .correctable  (decoder_correctable),
      .uncorrectable(decoder_uncorrectable)
  );

  // Links are shortened codewords, so a correction into the zero padding means three or more flips
  wire pad_hit = |corrected[63:11];
  wire check_flip = decoder_correctable & ~pad_hit & (corrected[10:0] == code[10:0]);

  assign cell_index = corrected[10:0];
  assign correctable = decoder_correctable & ~pad_hit;
  assign uncorrectable = decoder_uncorrectable | pad_hit;
  assign fixed = {code[18:11] ^ (check_flip ? syndrome : 8'h00), corrected[10:0]};

endmodule
