// Meter row encoder
module kn_mtr_row_enc (
    data,
    code
);

  `include "kn_defs.vh"
  `include "kn_mtr_defs.vh"

  input wire [64*MTR_WORDS-1:0] data;
  output wire [MTR_ROW_W-1:0] code;

  // Stay out of the parent's scope for the same reason as the decoders
  /* verilator no_inline_module */

  genvar word;

  generate
    for (word = 0; word < MTR_WORDS; word = word + 1) begin : g_word
      wire [7:0] check;

      kn_secded_enc u_enc (
          .data (data[word*64+:64]),
          .check(check)
      );

      assign code[word*MTR_WORD_W+:MTR_WORD_W] = {check, data[word*64+:64]};
    end
  endgenerate

endmodule
