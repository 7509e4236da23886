// Line SECDED encoder
module kn_fsc_line_enc (
    data,
    row
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  parameter integer WORDS = 8;

  input wire [WORDS*FS_WORD_W-1:0] data;
  output wire [WORDS*FS_CODEWORD_W-1:0] row;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [FS_CHECK_W-1:0] check;
      kn_fsc_word_enc u_enc (
          .data (data[word*FS_WORD_W+:FS_WORD_W]),
          .check(check)
      );
      assign row[word*FS_CODEWORD_W+:FS_CODEWORD_W] = {check, data[word*FS_WORD_W+:FS_WORD_W]};
    end
  endgenerate
endmodule
