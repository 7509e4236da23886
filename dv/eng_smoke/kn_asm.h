// Hand assembler for the engine smoke tests
#ifndef KN_ASM_H
#define KN_ASM_H

#include <cstdint>

inline uint32_t r_type(uint32_t funct7, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
inline uint32_t i_type(int32_t imm, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t opcode) {
  return ((static_cast<uint32_t>(imm) & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}
inline uint32_t s_type(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (((value >> 5) & 0x7F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((value & 0x1F) << 7) | 0x23;
}
inline uint32_t b_type(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (((value >> 1) & 0xF) << 8) | (((value >> 11) & 1) << 7) | 0x63;
}
inline uint32_t j_type(int32_t imm, uint32_t rd) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3FF) << 21) | (((value >> 11) & 1) << 20) |
         (((value >> 12) & 0xFF) << 12) | (rd << 7) | 0x6F;
}
inline uint32_t lui(uint32_t rd, uint32_t upper) { return (upper << 12) | (rd << 7) | 0x37; }
inline uint32_t addi(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 0, rd, 0x13); }
inline uint32_t load(uint32_t funct3, uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, funct3, rd, 0x03); }
inline uint32_t store(uint32_t funct3, uint32_t rs2, uint32_t rs1, int32_t imm) { return s_type(imm, rs2, rs1, funct3); }
inline uint32_t op(uint32_t funct7, uint32_t funct3, uint32_t rd, uint32_t rs1, uint32_t rs2) {
  return r_type(funct7, rs2, rs1, funct3, rd, 0x33);
}
inline uint32_t custom(uint32_t funct3, uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0, rs2, rs1, funct3, rd, 0x0B); }
inline uint32_t jalr(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 0, rd, 0x67); }

#endif
