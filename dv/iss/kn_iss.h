// Engine instruction-set simulator
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace kn {

constexpr uint32_t kImemWords = 2048;
constexpr uint32_t kImemBytes = kImemWords * 4;
constexpr uint32_t kDmemWords = 512;
constexpr uint32_t kDmemBytes = kDmemWords * 4;
constexpr uint32_t kBankWords = 32;
constexpr uint32_t kBankBase = 0x1000;
constexpr uint32_t kBankBytes = kBankWords * 4;
constexpr uint32_t kStackTop = 0x0800;
constexpr uint32_t kThreadsPerEngine = 4;
constexpr uint32_t kWatchdogReset = 256;

enum Fault : uint8_t {
  kFaultNone = 0,
  kFaultWatchdog = 1,
  kFaultIllegal = 2,
  kFaultMisaligned = 3,
  kFaultAccess = 4,
  kFaultEcall = 5,
  kFaultEbreak = 6,
  kFaultEmit = 7,
  kFaultParity = 8,
};

const char *fault_name(uint32_t fault);

enum class ThreadState { kFree, kRunning, kRetiring, kStopped };

// One retired instruction, laid out like the engine's trace ports
struct Commit {
  uint32_t pc = 0;
  uint32_t insn = 0;
  uint32_t rd = 0;
  uint32_t rd_data = 0;
  bool mem_we = false;
  uint32_t mem_addr = 0;
  uint32_t mem_data = 0;
  uint32_t mem_size = 0;
};

bool commit_equal(const Commit &a, const Commit &b);
std::string commit_text(const Commit &c);

struct MeterRequest {
  uint32_t index = 0;
  uint32_t bytes = 0;
  uint32_t color = 0;
  uint64_t timestamp = 0;
};

// What the retire read of a thread shows
struct Retire {
  uint32_t bank[kBankWords] = {};
  uint32_t done = 0;
  uint32_t results = 0;
  uint32_t result[2] = {};
  uint32_t fault = kFaultNone;
  uint64_t instructions = 0;
};

struct StepResult {
  bool retired = false;
  Commit commit;
};

class Imem {
 public:
  Imem();
  void clear();
  void load(const std::vector<uint32_t> &words, uint32_t word_offset = 0);
  uint32_t word(uint32_t index) const { return words_[index]; }
  void set_word(uint32_t index, uint32_t value) { words_[index] = value; }
  void set_parity_error(uint32_t index, bool bad) { parity_bad_[index] = bad; }
  bool parity_error(uint32_t index) const { return parity_bad_[index]; }

 private:
  std::vector<uint32_t> words_;
  std::vector<bool> parity_bad_;
};

class Thread {
 public:
  using MeterHandler = std::function<uint32_t(const MeterRequest &)>;

  explicit Thread(const Imem *imem);

  void set_meter_handler(MeterHandler handler) { meter_handler_ = std::move(handler); }
  void set_watchdog(uint32_t limit) { watchdog_ = limit; }

  void clear_dmem();
  void load_dmem(const std::vector<uint32_t> &words, uint32_t word_offset = 0);
  uint32_t dmem_word(uint32_t index) const { return dmem_[index]; }
  void set_dmem_word(uint32_t index, uint32_t value) { dmem_[index] = value; }

  void dispatch(const uint32_t bank[kBankWords], uint32_t entry);
  StepResult step();
  uint64_t run(std::vector<Commit> *trace, uint64_t step_limit = 1000000);
  Retire retire() const;
  void release();

  ThreadState state() const { return state_; }
  bool busy() const { return state_ == ThreadState::kRunning; }
  uint32_t pc() const { return pc_; }
  uint32_t reg(uint32_t index) const { return regs_[index]; }
  const uint32_t *bank() const { return bank_; }
  uint32_t fault() const { return fault_; }
  uint64_t instructions() const { return executed_; }

 private:
  void kill(uint32_t fault);
  bool data_address(uint32_t address, uint32_t size, uint32_t *fault) const;
  uint32_t load(uint32_t address, uint32_t size) const;
  void store(uint32_t address, uint32_t size, uint32_t value);

  const Imem *imem_;
  MeterHandler meter_handler_;
  uint32_t watchdog_ = kWatchdogReset;

  ThreadState state_ = ThreadState::kFree;
  uint32_t regs_[32] = {};
  uint32_t pc_ = 0;
  uint32_t dmem_[kDmemWords] = {};
  uint32_t bank_[kBankWords] = {};
  uint64_t timestamp_ = 0;
  uint32_t result_[2] = {};
  uint32_t results_ = 0;
  uint32_t done_ = 0;
  uint32_t fault_ = kFaultNone;
  uint64_t executed_ = 0;
};

// Four threads sharing one imem
class Engine {
 public:
  Engine();
  Engine(const Engine &) = delete;
  Engine &operator=(const Engine &) = delete;
  Imem &imem() { return imem_; }
  Thread &thread(uint32_t tid) { return threads_[tid]; }
  void set_watchdog(uint32_t limit);
  void set_meter_handler(Thread::MeterHandler handler);

 private:
  Imem imem_;
  std::vector<Thread> threads_;
};

// Instruction field helpers shared with generators
namespace rv {
uint32_t r_type(uint32_t opcode, uint32_t funct3, uint32_t funct7, uint32_t rd, uint32_t rs1,
                uint32_t rs2);
uint32_t i_type(uint32_t opcode, uint32_t funct3, uint32_t rd, uint32_t rs1, int32_t imm);
uint32_t s_type(uint32_t opcode, uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t imm);
uint32_t b_type(uint32_t funct3, uint32_t rs1, uint32_t rs2, int32_t offset);
uint32_t u_type(uint32_t opcode, uint32_t rd, uint32_t imm20);
uint32_t j_type(uint32_t rd, int32_t offset);
bool legal(uint32_t insn);
}  // namespace rv

}  // namespace kn
