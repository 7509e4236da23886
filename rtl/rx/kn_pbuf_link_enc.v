// Cell link encoder
module kn_pbuf_link_enc (
    input  wire [10:0] cell_index,
    output wire [18:0] code
);

  wire [7:0] check;

  kn_secded_enc u_enc (
      .data ({53'd0, cell_index}),
      .check(check)
  );

  assign code = {check, cell_index};

endmodule
