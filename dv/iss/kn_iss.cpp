// Engine instruction-set simulator
#include "kn_iss.h"

#include <cstdio>

namespace kn {

namespace {

constexpr uint32_t kOpLoad = 0x03;
constexpr uint32_t kOpCustom0 = 0x0b;
constexpr uint32_t kOpMiscMem = 0x0f;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kOpAuipc = 0x17;
constexpr uint32_t kOpStore = 0x23;
constexpr uint32_t kOpReg = 0x33;
constexpr uint32_t kOpLui = 0x37;
constexpr uint32_t kOpBranch = 0x63;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kOpJal = 0x6f;
constexpr uint32_t kOpSystem = 0x73;

constexpr uint32_t kInsnEcall = 0x00000073;
constexpr uint32_t kInsnEbreak = 0x00100073;

uint32_t bits(uint32_t value, int high, int low) {
  return (value >> low) & ((high - low == 31) ? 0xffffffffu : ((1u << (high - low + 1)) - 1));
}

int32_t sign_extend(uint32_t value, int width) {
  uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

int32_t imm_i(uint32_t insn) { return static_cast<int32_t>(insn) >> 20; }

int32_t imm_s(uint32_t insn) {
  return sign_extend((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12);
}

int32_t imm_b(uint32_t insn) {
  uint32_t value = (bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                   (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1);
  return sign_extend(value, 13);
}

int32_t imm_j(uint32_t insn) {
  uint32_t value = (bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                   (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1);
  return sign_extend(value, 21);
}

uint32_t mul_ext(uint32_t funct3, uint32_t a, uint32_t b) {
  int64_t sa = static_cast<int32_t>(a);
  int64_t sb = static_cast<int32_t>(b);
  uint64_t ua = a;
  uint64_t ub = b;
  int32_t sa32 = static_cast<int32_t>(a);
  int32_t sb32 = static_cast<int32_t>(b);
  switch (funct3) {
    case 0:
      return static_cast<uint32_t>(ua * ub);
    case 1:
      return static_cast<uint32_t>(static_cast<uint64_t>(sa * sb) >> 32);
    case 2:
      return static_cast<uint32_t>(static_cast<uint64_t>(sa * static_cast<int64_t>(ub)) >> 32);
    case 3:
      return static_cast<uint32_t>((ua * ub) >> 32);
    case 4:
      if (b == 0) return 0xffffffffu;
      if (sa32 == INT32_MIN && sb32 == -1) return a;
      return static_cast<uint32_t>(sa32 / sb32);
    case 5:
      if (b == 0) return 0xffffffffu;
      return a / b;
    case 6:
      if (b == 0) return a;
      if (sa32 == INT32_MIN && sb32 == -1) return 0;
      return static_cast<uint32_t>(sa32 % sb32);
    default:
      if (b == 0) return a;
      return a % b;
  }
}

}  // namespace

const char *fault_name(uint32_t fault) {
  static const char *const names[] = {"none",  "watchdog", "illegal", "misaligned", "access",
                                      "ecall", "ebreak",   "emit",    "parity"};
  return fault < 9 ? names[fault] : "unknown";
}

bool commit_equal(const Commit &a, const Commit &b) {
  if (a.pc != b.pc || a.insn != b.insn || a.rd != b.rd || a.mem_we != b.mem_we) return false;
  if (a.rd != 0 && a.rd_data != b.rd_data) return false;
  if (a.mem_we) {
    uint32_t mask = a.mem_size == 0 ? 0xffu : a.mem_size == 1 ? 0xffffu : 0xffffffffu;
    if (a.mem_addr != b.mem_addr || a.mem_size != b.mem_size) return false;
    if ((a.mem_data & mask) != (b.mem_data & mask)) return false;
  }
  return true;
}

std::string commit_text(const Commit &c) {
  char text[160];
  int length = std::snprintf(text, sizeof text, "pc=%04x insn=%08x", c.pc, c.insn);
  if (c.rd != 0) {
    length += std::snprintf(text + length, sizeof text - length, " x%u=%08x", c.rd, c.rd_data);
  }
  if (c.mem_we) {
    std::snprintf(text + length, sizeof text - length, " st%u [%04x]=%08x", 1u << c.mem_size,
                  c.mem_addr, c.mem_data);
  }
  return text;
}

// Instruction memory

Imem::Imem() : words_(kImemWords, 0), parity_bad_(kImemWords, false) {}

void Imem::clear() {
  words_.assign(kImemWords, 0);
  parity_bad_.assign(kImemWords, false);
}

void Imem::load(const std::vector<uint32_t> &words, uint32_t word_offset) {
  for (size_t i = 0; i < words.size() && word_offset + i < kImemWords; ++i) {
    words_[word_offset + i] = words[i];
    parity_bad_[word_offset + i] = false;
  }
}

// Thread

Thread::Thread(const Imem *imem) : imem_(imem) {}

void Thread::clear_dmem() {
  for (uint32_t &word : dmem_) word = 0;
}

void Thread::load_dmem(const std::vector<uint32_t> &words, uint32_t word_offset) {
  for (size_t i = 0; i < words.size() && word_offset + i < kDmemWords; ++i) {
    dmem_[word_offset + i] = words[i];
  }
}

void Thread::dispatch(const uint32_t bank[kBankWords], uint32_t entry) {
  for (uint32_t i = 0; i < kBankWords; ++i) bank_[i] = bank[i];
  for (uint32_t &value : regs_) value = 0;
  regs_[2] = kStackTop;
  pc_ = entry;
  timestamp_ = bank[2] | (static_cast<uint64_t>(bank[3] & 0xffffu) << 32);
  result_[0] = 0;
  result_[1] = 0;
  results_ = 0;
  done_ = 0;
  fault_ = kFaultNone;
  executed_ = 0;
  state_ = ThreadState::kRunning;
}

void Thread::release() { state_ = ThreadState::kFree; }

void Thread::kill(uint32_t fault) {
  fault_ = fault;
  state_ = fault == kFaultParity ? ThreadState::kStopped : ThreadState::kRetiring;
}

Retire Thread::retire() const {
  Retire out;
  for (uint32_t i = 0; i < kBankWords; ++i) out.bank[i] = bank_[i];
  out.done = done_;
  out.results = results_;
  out.result[0] = result_[0];
  out.result[1] = result_[1];
  out.fault = fault_;
  out.instructions = executed_;
  return out;
}

bool Thread::data_address(uint32_t address, uint32_t size, uint32_t *fault) const {
  if ((address & (size - 1)) != 0) {
    *fault = kFaultMisaligned;
    return false;
  }
  bool in_dmem = address < kDmemBytes;
  bool in_bank = address >= kBankBase && address < kBankBase + kBankBytes;
  if (!in_dmem && !in_bank) {
    *fault = kFaultAccess;
    return false;
  }
  return true;
}

uint32_t Thread::load(uint32_t address, uint32_t size) const {
  uint32_t word = address < kDmemBytes ? dmem_[address >> 2] : bank_[(address - kBankBase) >> 2];
  uint32_t shift = (address & 3) * 8;
  if (size == 4) return word;
  if (size == 2) return (word >> shift) & 0xffffu;
  return (word >> shift) & 0xffu;
}

void Thread::store(uint32_t address, uint32_t size, uint32_t value) {
  uint32_t *word = address < kDmemBytes ? &dmem_[address >> 2] : &bank_[(address - kBankBase) >> 2];
  uint32_t shift = (address & 3) * 8;
  uint32_t mask = size == 4 ? 0xffffffffu : size == 2 ? 0xffffu : 0xffu;
  *word = (*word & ~(mask << shift)) | ((value & mask) << shift);
}

StepResult Thread::step() {
  StepResult result;
  if (state_ != ThreadState::kRunning) return result;

  // Fetch
  if (pc_ >= kImemBytes) {
    kill(kFaultAccess);
    return result;
  }
  if (imem_->parity_error(pc_ >> 2)) {
    kill(kFaultParity);
    return result;
  }
  uint32_t insn = imem_->word(pc_ >> 2);

  // Decode fields
  uint32_t opcode = bits(insn, 6, 0);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t rs2 = bits(insn, 24, 20);
  uint32_t funct7 = bits(insn, 31, 25);
  uint32_t a = regs_[rs1];
  uint32_t b = regs_[rs2];

  Commit &c = result.commit;
  c.pc = pc_;
  c.insn = insn;
  uint32_t next_pc = pc_ + 4;
  bool writes_rd = false;
  uint32_t value = 0;
  bool finished = false;

  if (!rv::legal(insn)) {
    kill(kFaultIllegal);
    return result;
  }

  switch (opcode) {
    case kOpLui:
      writes_rd = true;
      value = insn & 0xfffff000u;
      break;

    case kOpAuipc:
      writes_rd = true;
      value = pc_ + (insn & 0xfffff000u);
      break;

    case kOpJal:
    case kOpJalr: {
      uint32_t target = opcode == kOpJal ? pc_ + imm_j(insn) : (a + imm_i(insn)) & ~1u;
      if (target & 3) {
        kill(kFaultMisaligned);
        return result;
      }
      writes_rd = true;
      value = pc_ + 4;
      next_pc = target;
      break;
    }

    case kOpBranch: {
      bool taken = false;
      switch (funct3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 5: taken = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case 6: taken = a < b; break;
        default: taken = a >= b; break;
      }
      if (taken) {
        uint32_t target = pc_ + imm_b(insn);
        if (target & 3) {
          kill(kFaultMisaligned);
          return result;
        }
        next_pc = target;
      }
      break;
    }

    case kOpLoad: {
      uint32_t address = a + imm_i(insn);
      uint32_t size = 1u << (funct3 & 3);
      uint32_t fault = kFaultNone;
      if (!data_address(address, size, &fault)) {
        kill(fault);
        return result;
      }
      uint32_t raw = load(address, size);
      writes_rd = true;
      if (funct3 == 0) value = static_cast<uint32_t>(sign_extend(raw, 8));
      else if (funct3 == 1) value = static_cast<uint32_t>(sign_extend(raw, 16));
      else value = raw;
      break;
    }

    case kOpStore: {
      uint32_t address = a + imm_s(insn);
      uint32_t size = 1u << funct3;
      uint32_t fault = kFaultNone;
      if (!data_address(address, size, &fault)) {
        kill(fault);
        return result;
      }
      store(address, size, b);
      c.mem_we = true;
      c.mem_addr = address;
      c.mem_size = funct3;
      c.mem_data = b & (size == 4 ? 0xffffffffu : size == 2 ? 0xffffu : 0xffu);
      break;
    }

    case kOpImm: {
      int32_t imm = imm_i(insn);
      uint32_t shamt = rs2;
      writes_rd = true;
      switch (funct3) {
        case 0: value = a + imm; break;
        case 1: value = a << shamt; break;
        case 2: value = static_cast<int32_t>(a) < imm; break;
        case 3: value = a < static_cast<uint32_t>(imm); break;
        case 4: value = a ^ imm; break;
        case 5:
          value = funct7 ? static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt) : a >> shamt;
          break;
        case 6: value = a | imm; break;
        default: value = a & imm; break;
      }
      break;
    }

    case kOpReg:
      writes_rd = true;
      if (funct7 == 1) {
        value = mul_ext(funct3, a, b);
        break;
      }
      switch (funct3) {
        case 0: value = funct7 ? a - b : a + b; break;
        case 1: value = a << (b & 31); break;
        case 2: value = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 3: value = a < b; break;
        case 4: value = a ^ b; break;
        case 5:
          value = funct7 ? static_cast<uint32_t>(static_cast<int32_t>(a) >> (b & 31))
                         : a >> (b & 31);
          break;
        case 6: value = a | b; break;
        default: value = a & b; break;
      }
      break;

    case kOpMiscMem:
      break;

    case kOpSystem:
      kill(insn == kInsnEcall ? kFaultEcall : kFaultEbreak);
      return result;

    case kOpCustom0:
      if (funct3 == 0) {
        done_ = a;
        finished = true;
      } else if (funct3 == 1) {
        MeterRequest request;
        request.index = a & 0x3fffu;
        request.bytes = b & 0xffffu;
        request.color = (b >> 16) & 3u;
        request.timestamp = timestamp_;
        writes_rd = true;
        value = meter_handler_ ? (meter_handler_(request) & 3u) : 0;
      } else {
        if (results_ == 2) {
          kill(kFaultEmit);
          return result;
        }
        result_[results_++] = a;
      }
      break;

    default:
      kill(kFaultIllegal);
      return result;
  }

  // Write back and count
  if (writes_rd && rd != 0) {
    regs_[rd] = value;
    c.rd = rd;
    c.rd_data = value;
  }
  pc_ = next_pc;
  ++executed_;
  result.retired = true;

  if (finished) {
    state_ = ThreadState::kRetiring;
  } else if (executed_ >= watchdog_) {
    kill(kFaultWatchdog);
  }
  return result;
}

uint64_t Thread::run(std::vector<Commit> *trace, uint64_t step_limit) {
  uint64_t steps = 0;
  while (state_ == ThreadState::kRunning && steps < step_limit) {
    StepResult result = step();
    if (result.retired && trace) trace->push_back(result.commit);
    ++steps;
  }
  return steps;
}

// Engine

Engine::Engine() {
  threads_.reserve(kThreadsPerEngine);
  for (uint32_t i = 0; i < kThreadsPerEngine; ++i) threads_.emplace_back(&imem_);
}

void Engine::set_watchdog(uint32_t limit) {
  for (Thread &thread : threads_) thread.set_watchdog(limit);
}

void Engine::set_meter_handler(Thread::MeterHandler handler) {
  for (Thread &thread : threads_) thread.set_meter_handler(handler);
}

// Encoders and the legality rule

namespace rv {

uint32_t r_type(uint32_t opcode, uint32_t funct3, uint32_t funct7, uint32_t rd, uint32_t rs1,
                uint32_t rs2) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t i_type(uint32_t opcode, uint32_t funct3, uint32_t rd, uint32_t rs1, int32_t imm) {
  return (static_cast<uint32_t>(imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) |
         opcode;
}

uint32_t s_type(uint32_t opcode, uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm) {
  uint32_t value = static_cast<uint32_t>(imm) & 0xfff;
  return ((value >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((value & 31) << 7) |
         opcode;
}

uint32_t b_type(uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t offset) {
  uint32_t value = static_cast<uint32_t>(offset) & 0x1fff;
  return (bits(value, 12, 12) << 31) | (bits(value, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (bits(value, 4, 1) << 8) | (bits(value, 11, 11) << 7) | kOpBranch;
}

uint32_t u_type(uint32_t opcode, uint32_t rd, uint32_t imm20) {
  return (imm20 << 12) | (rd << 7) | opcode;
}

uint32_t j_type(uint32_t rd, int32_t offset) {
  uint32_t value = static_cast<uint32_t>(offset) & 0x1fffff;
  return (bits(value, 20, 20) << 31) | (bits(value, 10, 1) << 21) | (bits(value, 11, 11) << 20) |
         (bits(value, 19, 12) << 12) | (rd << 7) | kOpJal;
}

bool legal(uint32_t insn) {
  uint32_t opcode = bits(insn, 6, 0);
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t funct7 = bits(insn, 31, 25);
  switch (opcode) {
    case kOpLui:
    case kOpAuipc:
    case kOpJal:
      return true;
    case kOpJalr:
      return funct3 == 0;
    case kOpBranch:
      return funct3 != 2 && funct3 != 3;
    case kOpLoad:
      return funct3 != 3 && funct3 < 6;
    case kOpStore:
      return funct3 < 3;
    case kOpImm:
      if (funct3 == 1) return funct7 == 0;
      if (funct3 == 5) return funct7 == 0 || funct7 == 0x20;
      return true;
    case kOpReg:
      if (funct7 == 0 || funct7 == 1) return true;
      return funct7 == 0x20 && (funct3 == 0 || funct3 == 5);
    case kOpMiscMem:
      return funct3 == 0;
    case kOpSystem:
      return insn == kInsnEcall || insn == kInsnEbreak;
    case kOpCustom0:
      return funct7 == 0 && funct3 < 3;
    default:
      return false;
  }
}

}  // namespace rv

}  // namespace kn
