// Engine instruction decode
module kn_eng_decode (
    insn,
    alu_op,
    use_imm,
    result_sel,
    imm,
    rd_write,
    is_branch,
    is_jal,
    is_jalr,
    is_load,
    is_store,
    mem_size,
    load_unsigned,
    is_mul,
    is_div,
    is_done,
    is_meter,
    is_emit,
    fault
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  input wire [ENG_WORD_W-1:0] insn;
  output reg [ENG_ALU_OP_W-1:0] alu_op;
  output reg use_imm;
  output reg [ENG_SEL_W-1:0] result_sel;
  output reg [ENG_WORD_W-1:0] imm;
  output reg rd_write;
  output reg is_branch;
  output reg is_jal;
  output reg is_jalr;
  output reg is_load;
  output reg is_store;
  output reg [ENG_SIZE_W-1:0] mem_size;
  output reg load_unsigned;
  output reg is_mul;
  output reg is_div;
  output reg is_done;
  output reg is_meter;
  output reg is_emit;
  output reg [ENG_FAULT_W-1:0] fault;

  // Standard opcodes
  localparam [6:0] OP_LUI = 7'b0110111;
  localparam [6:0] OP_AUIPC = 7'b0010111;
  localparam [6:0] OP_JAL = 7'b1101111;
  localparam [6:0] OP_JALR = 7'b1100111;
  localparam [6:0] OP_BRANCH = 7'b1100011;
  localparam [6:0] OP_LOAD = 7'b0000011;
  localparam [6:0] OP_STORE = 7'b0100011;
  localparam [6:0] OP_IMM = 7'b0010011;
  localparam [6:0] OP_REG = 7'b0110011;
  localparam [6:0] OP_FENCE = 7'b0001111;
  localparam [6:0] OP_SYSTEM = 7'b1110011;

  wire [ 6:0] opcode = insn[6:0];
  wire [ 2:0] funct3 = insn[14:12];
  wire [ 6:0] funct7 = insn[31:25];

  wire [31:0] imm_i = {{20{insn[31]}}, insn[31:20]};
  wire [31:0] imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  wire [31:0] imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  wire [31:0] imm_u = {insn[31:12], 12'd0};
  wire [31:0] imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};

  // Map funct3 and funct7 to an ALU operation
  function [3:0] reg_alu_op;
    input [2:0] f3;
    input alternate;
    begin
      case (f3)
        3'b000:  reg_alu_op = alternate ? ALU_SUB : ALU_ADD;
        3'b001:  reg_alu_op = ALU_SLL;
        3'b010:  reg_alu_op = ALU_SLT;
        3'b011:  reg_alu_op = ALU_SLTU;
        3'b100:  reg_alu_op = ALU_XOR;
        3'b101:  reg_alu_op = alternate ? ALU_SRA : ALU_SRL;
        3'b110:  reg_alu_op = ALU_OR;
        default: reg_alu_op = ALU_AND;
      endcase
    end
  endfunction

  wire [3:0] alu_op_reg = reg_alu_op(funct3, funct7[5]);
  wire [3:0] alu_op_imm = reg_alu_op(funct3, (funct3 == 3'b101) & funct7[5]);

  always @(*) begin
    alu_op        = ALU_ADD;
    use_imm       = 1'b0;
    result_sel    = RES_ALU;
    imm           = imm_i;
    rd_write      = 1'b0;
    is_branch     = 1'b0;
    is_jal        = 1'b0;
    is_jalr       = 1'b0;
    is_load       = 1'b0;
    is_store      = 1'b0;
    mem_size      = funct3[1:0];
    load_unsigned = funct3[2];
    is_mul        = 1'b0;
    is_div        = 1'b0;
    is_done       = 1'b0;
    is_meter      = 1'b0;
    is_emit       = 1'b0;
    fault         = KN_FAULT_NONE;

    case (opcode)
      OP_LUI: begin
        alu_op   = ALU_PASS_B;
        use_imm  = 1'b1;
        imm      = imm_u;
        rd_write = 1'b1;
      end

      OP_AUIPC: begin
        result_sel = RES_TARGET;
        imm        = imm_u;
        rd_write   = 1'b1;
      end

      OP_JAL: begin
        result_sel = RES_LINK;
        imm        = imm_j;
        rd_write   = 1'b1;
        is_jal     = 1'b1;
      end

      OP_JALR: begin
        use_imm    = 1'b1;
        result_sel = RES_LINK;
        rd_write   = 1'b1;
        is_jalr    = 1'b1;
        if (funct3 != 3'b000) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_BRANCH: begin
        alu_op    = funct3[1] ? ALU_SLTU : ALU_SLT;
        imm       = imm_b;
        is_branch = 1'b1;
        if (funct3[2:1] == 2'b01) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_LOAD: begin
        use_imm  = 1'b1;
        rd_write = 1'b1;
        is_load  = 1'b1;
        if (funct3 == 3'b011 || funct3[2:1] == 2'b11) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_STORE: begin
        use_imm  = 1'b1;
        imm      = imm_s;
        is_store = 1'b1;
        if (funct3[2] || funct3[1:0] == 2'b11) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_IMM: begin
        use_imm  = 1'b1;
        rd_write = 1'b1;
        alu_op   = alu_op_imm;
        if (funct3 == 3'b001 && funct7 != 7'b0000000) begin
          fault = KN_FAULT_ILLEGAL;
        end
        if (funct3 == 3'b101 && funct7 != 7'b0000000 && funct7 != 7'b0100000) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_REG: begin
        rd_write = 1'b1;
        alu_op   = alu_op_reg;
        case (funct7)
          7'b0000000: ;
          7'b0100000: begin
            if (funct3 != 3'b000 && funct3 != 3'b101) begin
              fault = KN_FAULT_ILLEGAL;
            end
          end
          7'b0000001: begin
            is_mul = ~funct3[2];
            is_div = funct3[2];
          end
          default: fault = KN_FAULT_ILLEGAL;
        endcase
      end

      // Execute FENCE as a no-op because every access is in order
      OP_FENCE: begin
        if (funct3 != 3'b000) begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      OP_SYSTEM: begin
        if (insn == 32'h0000_0073) begin
          fault = KN_FAULT_ECALL;
        end else if (insn == 32'h0010_0073) begin
          fault = KN_FAULT_EBREAK;
        end else begin
          fault = KN_FAULT_ILLEGAL;
        end
      end

      KN_OP_CUSTOM0: begin
        if (funct7 != 7'b0000000) begin
          fault = KN_FAULT_ILLEGAL;
        end else begin
          case (funct3)
            KN_F3_DONE: is_done = 1'b1;
            KN_F3_METER: begin
              is_meter = 1'b1;
              rd_write = 1'b1;
            end
            KN_F3_EMIT: is_emit = 1'b1;
            default: fault = KN_FAULT_ILLEGAL;
          endcase
        end
      end

      default: fault = KN_FAULT_ILLEGAL;
    endcase

    // Drop every effect of a faulting word
    if (fault != KN_FAULT_NONE) begin
      rd_write  = 1'b0;
      is_branch = 1'b0;
      is_jal    = 1'b0;
      is_jalr   = 1'b0;
      is_load   = 1'b0;
      is_store  = 1'b0;
      is_mul    = 1'b0;
      is_div    = 1'b0;
      is_done   = 1'b0;
      is_meter  = 1'b0;
      is_emit   = 1'b0;
    end
  end

endmodule
