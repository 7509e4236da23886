// Engine two-stage multiplier
module kn_eng_mul (
    clk,
    execute_enable,
    op,
    operand_a,
    operand_b,
    memory_enable,
    product
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  input wire clk;
  input wire execute_enable;
  input wire [ENG_OP_W-1:0] op;
  input wire [ENG_WORD_W-1:0] operand_a;
  input wire [ENG_WORD_W-1:0] operand_b;
  input wire memory_enable;
  output wire [ENG_WORD_W-1:0] product;

  // Operand signs per funct3
  wire        a_signed = (op == 2'b01) | (op == 2'b10);
  wire        b_signed = (op == 2'b01);

  // Execute stage partial products
  reg  [31:0] part_low_low;
  reg  [31:0] part_low_high;
  reg  [31:0] part_high_low;
  reg  [31:0] part_high_high;
  reg  [31:0] correct_a;
  reg  [31:0] correct_b;
  reg         high_word;

  always @(posedge clk) begin
    if (execute_enable) begin
      part_low_low   <= operand_a[15:0] * operand_b[15:0];
      part_low_high  <= operand_a[15:0] * operand_b[31:16];
      part_high_low  <= operand_a[31:16] * operand_b[15:0];
      part_high_high <= operand_a[31:16] * operand_b[31:16];
      correct_a      <= (a_signed & operand_a[31]) ? operand_b : 32'd0;
      correct_b      <= (b_signed & operand_b[31]) ? operand_a : 32'd0;
      high_word      <= op != 2'b00;
    end
  end

  // Low word, three terms with the carry into the high word
  wire [33:0] low_a = {2'b00, part_low_low};
  wire [33:0] low_b = {2'b00, part_low_high[15:0], 16'd0};
  wire [33:0] low_c = {2'b00, part_high_low[15:0], 16'd0};
  wire [33:0] low_sum = low_a ^ low_b ^ low_c;
  wire [33:0] low_carry = {
    (low_a[32:0] & low_b[32:0]) | (low_a[32:0] & low_c[32:0]) | (low_b[32:0] & low_c[32:0]), 1'b0
  };
  wire [33:0] low_total = low_sum + low_carry;

  // High word without the low carry. Signed operands subtract the other operand from the
  // high word, done here as two inverted terms plus two.
  wire [31:0] high_t0 = part_high_high;
  wire [31:0] high_t1 = {16'd0, part_low_high[31:16]};
  wire [31:0] high_t2 = {16'd0, part_high_low[31:16]};
  wire [31:0] high_t3 = ~correct_a;
  wire [31:0] high_t4 = ~correct_b;
  wire [31:0] high_t5 = 32'd2;

  wire [31:0] level1_sum_a = high_t0 ^ high_t1 ^ high_t2;
  wire [31:0] level1_carry_a = {
    (high_t0[30:0] & high_t1[30:0]) | (high_t0[30:0] & high_t2[30:0]) | (high_t1[30:0] & high_t2[30:0]),
    1'b0
  };
  wire [31:0] level1_sum_b = high_t3 ^ high_t4 ^ high_t5;
  wire [31:0] level1_carry_b = {
    (high_t3[30:0] & high_t4[30:0]) | (high_t3[30:0] & high_t5[30:0]) | (high_t4[30:0] & high_t5[30:0]),
    1'b0
  };
  wire [31:0] level2_sum = level1_sum_a ^ level1_carry_a ^ level1_sum_b;
  wire [31:0] level2_carry = {
    (level1_sum_a[30:0] & level1_carry_a[30:0]) | (level1_sum_a[30:0] & level1_sum_b[30:0]) | (level1_carry_a[30:0] & level1_sum_b[30:0]),
    1'b0
  };
  wire [31:0] level3_sum = level2_sum ^ level2_carry ^ level1_carry_b;
  wire [31:0] level3_carry = {
    (level2_sum[30:0] & level2_carry[30:0]) | (level2_sum[30:0] & level1_carry_b[30:0]) | (level2_carry[30:0] & level1_carry_b[30:0]),
    1'b0
  };
  wire [31:0] high_partial = level3_sum + level3_carry;

  // Memory stage sums
  reg [31:0] low_word;
  reg [1:0] low_carry_out;
  reg [31:0] high_before_carry;
  reg high_select;

  always @(posedge clk) begin
    if (memory_enable) begin
      low_word          <= low_total[31:0];
      low_carry_out     <= low_total[33:32];
      high_before_carry <= high_partial;
      high_select       <= high_word;
    end
  end

  // Writeback stage adds the low carry
  assign product = high_select ? high_before_carry + {30'd0, low_carry_out} : low_word;

endmodule
