// Engine ALU and branch unit
module kn_eng_alu (
    alu_op,
    use_imm,
    result_sel,
    operand_a,
    operand_b,
    imm,
    pc,
    is_branch,
    is_jal,
    is_jalr,
    funct3,
    result,
    next_pc,
    jump
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  input wire [ENG_ALU_OP_W-1:0] alu_op;
  input wire use_imm;
  input wire [ENG_SEL_W-1:0] result_sel;
  input wire [ENG_WORD_W-1:0] operand_a;
  input wire [ENG_WORD_W-1:0] operand_b;
  input wire [ENG_WORD_W-1:0] imm;
  input wire [ENG_WORD_W-1:0] pc;
  input wire is_branch;
  input wire is_jal;
  input wire is_jalr;
  input wire [ENG_F3_W-1:0] funct3;
  output reg [ENG_WORD_W-1:0] result;
  output wire [ENG_WORD_W-1:0] next_pc;
  output wire jump;

  wire [31:0] b = use_imm ? imm : operand_b;

  // Shared adder for add, subtract and compares
  wire        subtract = (alu_op == ALU_SUB) | (alu_op == ALU_SLT) | (alu_op == ALU_SLTU);
  wire [32:0] sum = {1'b0, operand_a} + {1'b0, subtract ? ~b : b} + {32'd0, subtract};
  wire        less_unsigned = ~sum[32];
  wire        less_signed = (operand_a[31] ^ b[31]) ? operand_a[31] : sum[31];

  // Shifts
  wire [ 4:0] shift = b[4:0];
  wire [31:0] shift_left = operand_a << shift;
  wire [31:0] shift_right = operand_a >> shift;
  wire [31:0] shift_arith = $signed(operand_a) >>> shift;

  // Branch and jump targets
  wire [31:0] target = pc + imm;
  wire [31:0] link = pc + 32'd4;
  wire        equal = operand_a == b;
  reg         taken;

  always @(*) begin
    case (funct3)
      3'b000:  taken = equal;
      3'b001:  taken = ~equal;
      3'b100:  taken = less_signed;
      3'b101:  taken = ~less_signed;
      3'b110:  taken = less_unsigned;
      default: taken = ~less_unsigned;
    endcase
  end

  assign jump = is_jal | is_jalr | (is_branch & taken);
  assign next_pc = is_jalr ? {sum[31:1], 1'b0} : (jump ? target : link);

  // Result select
  always @(*) begin
    case (result_sel)
      RES_LINK:   result = link;
      RES_TARGET: result = target;
      default: begin
        case (alu_op)
          ALU_ADD, ALU_SUB: result = sum[31:0];
          ALU_SLL:          result = shift_left;
          ALU_SLT:          result = {31'd0, less_signed};
          ALU_SLTU:         result = {31'd0, less_unsigned};
          ALU_XOR:          result = operand_a ^ b;
          ALU_SRL:          result = shift_right;
          ALU_SRA:          result = shift_arith;
          ALU_OR:           result = operand_a | b;
          ALU_AND:          result = operand_a & b;
          default:          result = b;
        endcase
      end
    endcase
  end

endmodule
