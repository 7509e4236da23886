// Line SECDED decoder
module kn_fsc_line_dec #(
    parameter WORDS = 8
) (
    input  wire [WORDS*72-1:0] row,
    output wire [WORDS*64-1:0] data,
    output wire [   WORDS-1:0] correctable,
    output wire [   WORDS-1:0] uncorrectable,
    output reg  [         7:0] syndrome
);
  wire [WORDS*8-1:0] word_syndrome;
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      kn_fsc_word_dec u_dec (
          .data         (row[word*72+:64]),
          .check        (row[word*72+64+:8]),
          .corrected    (data[word*64+:64]),
          .syndrome     (word_syndrome[word*8+:8]),
          .correctable  (correctable[word]),
          .uncorrectable(uncorrectable[word])
      );
    end
  endgenerate
  integer index;

  // Report the syndrome of the lowest failing word
  always @(*) begin
    syndrome = 8'd0;
    for (index = WORDS - 1; index >= 0; index = index - 1) begin
      if (word_syndrome[index*8+:8] != 8'd0) begin
        syndrome = word_syndrome[index*8+:8];
      end
    end
  end
endmodule
