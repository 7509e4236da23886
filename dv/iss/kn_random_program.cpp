// Random instruction streams
#include "kn_random_program.h"

namespace kn {

namespace {

using namespace rv;

constexpr uint32_t kBankReg = 10;
constexpr uint32_t kDmemReg = 11;
constexpr uint32_t kBaseReg = 12;

class Generator {
 public:
  Generator(uint32_t seed) : random_(seed) {}

  RandomProgram build(uint32_t length, uint32_t fault);

 private:
  uint32_t pick(uint32_t count) { return random_() % count; }
  uint32_t any_reg() { return pick(32); }

  // Destinations never touch the two base registers
  uint32_t dest_reg() {
    uint32_t reg;
    do reg = pick(32);
    while (reg == kBankReg || reg == kDmemReg || reg == kBaseReg);
    return reg;
  }

  int32_t imm12() {
    static const int32_t edges[] = {0, 1, -1, 2047, -2048, 0x7f0, 0x555, -0x556};
    return pick(4) == 0 ? edges[pick(8)] : static_cast<int32_t>(pick(4096)) - 2048;
  }

  void emit_body(uint32_t count);
  void body_instruction(uint32_t remaining);
  void memory_op(bool store);
  void plant(uint32_t fault);

  std::mt19937 random_;
  std::vector<uint32_t> code_;
  uint32_t emits_ = 0;
};

void Generator::memory_op(bool store) {
  uint32_t size_code = pick(3);
  uint32_t size = 1u << size_code;
  bool bank = pick(3) == 0;
  uint32_t base = bank ? kBankReg : kDmemReg;
  int32_t offset;

  // The bank register holds 0x1000 and the dmem register 0x400
  if (bank) {
    offset = static_cast<int32_t>(pick(kBankBytes / size) * size);
  } else {
    offset = static_cast<int32_t>(pick(kDmemBytes / size) * size) - 0x400;
  }
  if (store) {
    code_.push_back(s_type(0x23, size_code, base, any_reg(), offset));
  } else {
    uint32_t funct3 = size_code == 2 ? 2 : size_code + (pick(2) ? 4 : 0);
    code_.push_back(i_type(0x03, funct3, dest_reg(), base, offset));
  }
}

void Generator::body_instruction(uint32_t remaining) {
  uint32_t kind = pick(100);
  if (kind < 28) {
    static const uint32_t base_ops[][2] = {{0, 0},    {0, 0x20}, {1, 0}, {2, 0}, {3, 0},
                                           {4, 0},    {5, 0},    {5, 0x20}, {6, 0}, {7, 0}};
    const uint32_t *op = base_ops[pick(10)];
    code_.push_back(r_type(0x33, op[0], op[1], dest_reg(), any_reg(), any_reg()));
  } else if (kind < 38) {
    code_.push_back(r_type(0x33, pick(8), 1, dest_reg(), any_reg(), any_reg()));
  } else if (kind < 58) {
    uint32_t funct3 = pick(8);
    if (funct3 == 1) {
      code_.push_back(i_type(0x13, 1, dest_reg(), any_reg(), pick(32)));
    } else if (funct3 == 5) {
      code_.push_back(i_type(0x13, 5, dest_reg(), any_reg(), pick(32) | (pick(2) ? 0x400 : 0)));
    } else {
      code_.push_back(i_type(0x13, funct3, dest_reg(), any_reg(), imm12()));
    }
  } else if (kind < 63) {
    code_.push_back(u_type(pick(2) ? 0x37 : 0x17, dest_reg(), random_() & 0xfffff));
  } else if (kind < 76) {
    memory_op(false);
  } else if (kind < 86) {
    memory_op(true);
  } else if (kind < 92 && remaining > 1) {
    static const uint32_t branches[] = {0, 1, 4, 5, 6, 7};
    uint32_t skip = 1 + pick(remaining - 1 < 4 ? remaining - 1 : 4);
    code_.push_back(b_type(branches[pick(6)], any_reg(), any_reg(), 4 * skip));
  } else if (kind < 94 && remaining > 1) {
    uint32_t skip = 1 + pick(remaining - 1 < 4 ? remaining - 1 : 4);
    code_.push_back(j_type(dest_reg(), 4 * skip));
  } else if (kind < 95 && remaining > 1 && code_.size() * 4 + 8 < 2048) {
    // JALR from the program base over the next instruction, sometimes with bit 0 set
    uint32_t target = static_cast<uint32_t>(code_.size()) * 4 + 8 + pick(2);
    code_.push_back(i_type(0x67, 0, dest_reg(), kBaseReg, static_cast<int32_t>(target)));
  } else if (kind < 96 && emits_ < 2) {
    ++emits_;
    code_.push_back(r_type(0x0b, 2, 0, 0, any_reg(), 0));
  } else if (kind < 98) {
    code_.push_back(r_type(0x0b, 1, 0, dest_reg(), any_reg(), any_reg()));
  } else {
    code_.push_back(0x0ff0000f);
  }
}

void Generator::emit_body(uint32_t count) {
  size_t end = code_.size() + count;
  while (code_.size() < end) body_instruction(static_cast<uint32_t>(end - code_.size()));
}

void Generator::plant(uint32_t fault) {
  switch (fault) {
    case kFaultIllegal: {
      uint32_t insn;
      do {
        insn = random_();
        uint32_t opcode = insn & 0x7f;
        // Keep away from encodings that other specifications reserve or give meaning to
        if (opcode == 0x0f || (opcode == 0x73 && ((insn >> 12) & 7) == 0)) continue;
        if (!legal(insn)) break;
      } while (true);
      code_.push_back(insn);
      break;
    }
    case kFaultMisaligned:
      code_.push_back(i_type(0x03, 2, dest_reg(), kBankReg, 4 * pick(31) + 1 + pick(3)));
      break;
    case kFaultAccess:
      code_.push_back(s_type(0x23, 2, kDmemReg, any_reg(), 0x400 + 4 * pick(0x100)));
      break;
    case kFaultEcall:
      code_.push_back(0x00000073);
      break;
    case kFaultEbreak:
      code_.push_back(0x00100073);
      break;
    case kFaultEmit:
      // Earlier emits may have been skipped, so three in a row are needed
      for (int i = 0; i < 3; ++i) code_.push_back(r_type(0x0b, 2, 0, 0, any_reg(), 0));
      emits_ = 3;
      break;
    case kFaultWatchdog:
      code_.push_back(j_type(0, 0));
      break;
    default:
      break;
  }
}

RandomProgram Generator::build(uint32_t length, uint32_t fault) {
  RandomProgram program;
  program.planted_fault = fault;

  // Base registers, the program base taken with AUIPC so the stream runs at any address
  code_.push_back(u_type(0x17, kBaseReg, 0));
  code_.push_back(u_type(0x37, kBankReg, 1));
  code_.push_back(i_type(0x13, 0, kDmemReg, 0, 0x400));

  // Body, with the planted fault where no branch reaches past it
  if (fault == kFaultNone) {
    emit_body(length);
  } else {
    uint32_t before = length / 4 + pick(length / 2 + 1);
    emit_body(before);
    plant(fault);
    emit_body(length - before);
  }

  // End with done on a random register
  code_.push_back(r_type(0x0b, 0, 0, 0, any_reg(), 0));
  program.imem = code_;
  program.dmem.resize(kDmemWords);
  for (uint32_t &word : program.dmem) word = random_();
  return program;
}

}  // namespace

RandomProgram random_program(uint32_t seed, uint32_t length, uint32_t fault) {
  Generator generator(seed);
  return generator.build(length, fault);
}

}  // namespace kn
