// SECDED test wrapper
module tb_secded (
    input  wire [63:0] enc_data,
    output wire [ 7:0] enc_check,
    input  wire [63:0] dec_data,
    input  wire [ 7:0] dec_check,
    output wire [63:0] dec_corrected,
    output wire [ 7:0] dec_syndrome,
    output wire        dec_correctable,
    output wire        dec_uncorrectable
);

  kn_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  kn_secded_dec u_dec (
      .data         (dec_data),
      .check        (dec_check),
      .corrected    (dec_corrected),
      .syndrome     (dec_syndrome),
      .correctable  (dec_correctable),
      .uncorrectable(dec_uncorrectable)
  );

endmodule
