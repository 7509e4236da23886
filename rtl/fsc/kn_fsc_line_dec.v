// Line SECDED decoder
module kn_fsc_line_dec (
    row,
    data,
    correctable,
    uncorrectable,
    syndrome
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  parameter integer WORDS = 8;

  input wire [WORDS*FS_CODEWORD_W-1:0] row;
  output wire [WORDS*FS_WORD_W-1:0] data;
  output wire [WORDS-1:0] correctable;
  output wire [WORDS-1:0] uncorrectable;
  output reg [FS_CHECK_W-1:0] syndrome;

  wire [WORDS*FS_CHECK_W-1:0] word_syndrome;
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      kn_fsc_word_dec u_dec (
          .data         (row[word*FS_CODEWORD_W+:FS_WORD_W]),
          .check        (row[word*FS_CODEWORD_W+FS_WORD_W+:FS_CHECK_W]),
          .corrected    (data[word*FS_WORD_W+:FS_WORD_W]),
          .syndrome     (word_syndrome[word*FS_CHECK_W+:FS_CHECK_W]),
          .correctable  (correctable[word]),
          .uncorrectable(uncorrectable[word])
      );
    end
  endgenerate
  integer index;

  // Report the syndrome of the lowest failing word
  always @(*) begin
    syndrome = {FS_CHECK_W{1'b0}};
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (word_syndrome[index*FS_CHECK_W+:FS_CHECK_W] != {FS_CHECK_W{1'b0}}) begin
        syndrome = word_syndrome[index*FS_CHECK_W+:FS_CHECK_W];
      end
    end
  end
endmodule
