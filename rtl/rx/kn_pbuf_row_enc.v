// Packet buffer row encoder
module kn_pbuf_row_enc (
    input  wire [1023:0] data,
    output wire [1151:0] row
);

  genvar word;

  generate
    for (word = 0; word < 16; word = word + 1) begin : g_word
      wire [7:0] check;

      kn_secded_enc u_enc (
          .data (data[word*64+:64]),
          .check(check)
      );

      assign row[word*72+:72] = {check, data[word*64+:64]};
    end
  endgenerate

endmodule
