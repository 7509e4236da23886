// Hardware byte and stamp merge of a line
module kn_fsc_merge (
    line,
    poison,
    class_value,
    stamp,
    merged
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire [KN_LINE_W-1:0] line;
  input wire poison;
  input wire [KN_AGE_CLASS_W-1:0] class_value;
  input wire [KN_STAMP_W-1:0] stamp;
  output reg [KN_LINE_W-1:0] merged;

  // Rebuild the hardware word and keep the reply marker of the stored line
  always @(*) begin
    merged = line;
    merged[FS_HW_LSB+:FS_HW_WORD_W] = {FS_HW_WORD_W{1'b0}};
    merged[FS_HW_LSB+KN_HW_VALID] = 1'b1;
    merged[FS_HW_LSB+KN_HW_POISON] = poison;
    merged[FS_HW_LSB+KN_HW_CLASS_LSB+:KN_AGE_CLASS_W] = class_value;
    merged[FS_HW_LSB+KN_HW_REPLY] = line[FS_HW_LSB+KN_HW_REPLY];
    merged[FS_STAMP_LSB+:KN_STAMP_W] = stamp;
  end

endmodule
