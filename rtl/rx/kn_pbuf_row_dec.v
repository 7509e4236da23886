// Packet buffer row decoder
module kn_pbuf_row_dec (
    input  wire [1151:0] row,
    output wire [1023:0] data,
    output wire [1151:0] fixed,
    output wire [  15:0] correctable,
    output wire [  15:0] uncorrectable,
    output wire [ 127:0] syndrome
);

  genvar word;

  generate
    for (word = 0; word < 16; word = word + 1) begin : g_word
      kn_pbuf_word_dec u_word (
          .code         (row[word*72+:72]),
          .data         (data[word*64+:64]),
          .fixed        (fixed[word*72+:72]),
          .syndrome     (syndrome[word*8+:8]),
          .correctable  (correctable[word]),
          .uncorrectable(uncorrectable[word])
      );
    end
  endgenerate

endmodule
