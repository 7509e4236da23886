// Line SECDED encoder
module kn_fsc_line_enc #(
    parameter WORDS = 8
) (
    input  wire [WORDS*64-1:0] data,
    output wire [WORDS*72-1:0] row
);
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [7:0] check;
      kn_fsc_word_enc u_enc (
          .data (data[word*64+:64]),
          .check(check)
      );
      assign row[word*72+:72] = {check, data[word*64+:64]};
    end
  endgenerate
endmodule
