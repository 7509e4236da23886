// Engine smoke test

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "Vkn_eng.h"
#include "kn_asm.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycleLimit = 100000;
constexpr uint32_t kBankBase = 0x1000;
constexpr uint32_t kStackTop = 0x800;

int passed = 0;
int failed = 0;

void check(bool ok, const char* what, uint64_t expected, uint64_t seen) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s: expected 0x%" PRIx64 " seen 0x%" PRIx64 "\n", what, expected, seen);
}

void check_equal(const char* what, uint64_t expected, uint64_t seen) {
  check(expected == seen, what, expected, seen);
}

// Meter colour chosen by the testbench model
uint32_t meter_colour(uint32_t index, uint32_t bytes, uint32_t precolour) { return (index + bytes + precolour) % 3; }

struct Retired {
  bool seen = false;
  uint32_t words[32] = {};
  uint32_t done = 0;
  uint32_t result0 = 0;
  uint32_t result1 = 0;
  uint32_t results = 0;
  uint32_t fault = 0;
  uint64_t cycle = 0;
};

struct Trace {
  uint32_t pc;
  uint32_t insn;
  uint32_t rd;
  uint32_t rd_data;
  uint64_t cycle;
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vkn_eng(context_.get())) {
    top_->cfg_watchdog = 256;
    top_->eng_quarantine = 1;
  }

  ~Bench() { kn_coverage_write(context_.get()); }

  Vkn_eng* top() { return top_.get(); }
  VerilatedContext* context() { return context_.get(); }
  uint64_t cycles() const { return cycles_; }

  void reset() {
    top_->rst_n = 0;
    for (int i = 0; i < 4; ++i) cycle();
    top_->rst_n = 1;
    cycle();
  }

  void cycle() {
    top_->clk = 0;
    top_->eval();

    // Retire with ready on three cycles of four
    top_->ret_ready = (cycles_ % 4) != 1;
    top_->mtr_req_ready = (cycles_ % 3) == 0;
    top_->eval();
    sample();

    top_->clk = 1;
    top_->eval();
    ++cycles_;
    if (cycles_ > kCycleLimit) {
      std::printf("FAIL watchdog: cycle limit %" PRIu64 " reached\n", kCycleLimit);
      std::printf("%d passed, %d failed\n", passed, failed + 1);
      std::exit(1);
    }

    // Inputs for the next cycle
    top_->disp_valid = 0;
    top_->csr_imem_we = 0;
    top_->csr_imem_re = 0;
    top_->csr_dmem_we = 0;
    top_->csr_dmem_re = 0;
    top_->mtr_rsp_valid = 0;
    if (!meter_queue_.empty() && meter_queue_.front().due <= cycles_) {
      top_->mtr_rsp_valid = 1;
      top_->mtr_rsp_tid = meter_queue_.front().tid;
      top_->mtr_rsp_color = meter_queue_.front().colour;
      meter_queue_.pop_front();
    }
  }

  void write_imem(uint32_t word, uint32_t value) {
    top_->csr_imem_we = 1;
    top_->csr_imem_addr = word;
    top_->csr_imem_wdata = value;
    cycle();
  }

  uint32_t read_window(bool imem, uint32_t address) {
    if (imem) {
      top_->csr_imem_re = 1;
      top_->csr_imem_addr = address;
    } else {
      top_->csr_dmem_re = 1;
      top_->csr_dmem_addr = address;
    }
    csr_answer_valid_ = false;
    cycle();
    for (int wait = 0; wait < 10 && !csr_answer_valid_; ++wait) cycle();
    check(csr_answer_valid_, "load window answer", 1, 0);
    return csr_answer_;
  }

  void load_program(uint32_t byte_address, const std::vector<uint32_t>& words) {
    for (size_t i = 0; i < words.size(); ++i) write_imem(byte_address / 4 + i, words[i]);
  }

  // Two beats for one thread, beat 1 starts it
  void dispatch(uint32_t tid, const uint32_t bank[32], uint32_t entry) {
    for (uint32_t beat = 0; beat < 2; ++beat) {
      top_->disp_valid = 1;
      top_->disp_tid = tid;
      top_->disp_beat = beat;
      top_->disp_entry = entry;
      for (int word = 0; word < 16; ++word) top_->disp_data[word] = bank[beat * 16 + word];
      if (beat == 1) start_cycle_[tid] = cycles_;
      cycle();
    }
    retired_[tid] = Retired();
    traces_[tid].clear();
  }

  bool run_until_retired(uint32_t mask, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      bool all = true;
      for (uint32_t tid = 0; tid < 4; ++tid) {
        if ((mask >> tid) & 1) all = all && retired_[tid].seen;
      }
      if (all) return true;
      cycle();
    }
    return false;
  }

  const Retired& retired(uint32_t tid) const { return retired_[tid]; }
  const std::vector<Trace>& traces(uint32_t tid) const { return traces_[tid]; }
  uint64_t start_cycle(uint32_t tid) const { return start_cycle_[tid]; }
  uint64_t ret_valid_cycle(uint32_t tid) const { return ret_valid_cycle_[tid]; }
  int parity_pulses() const { return parity_pulses_; }
  const std::map<uint32_t, std::vector<uint32_t>>& stores() const { return stores_; }

 private:
  struct MeterAnswer {
    uint64_t due;
    uint32_t tid;
    uint32_t colour;
  };

  void sample() {
    // Retire beats
    if (top_->ret_valid) {
      const uint32_t tid = top_->ret_tid;
      if (!top_->ret_beat && ret_valid_cycle_[tid] < start_cycle_[tid]) ret_valid_cycle_[tid] = cycles_;
      if (top_->ret_ready) {
        Retired& entry = retired_[tid];
        if (top_->ret_beat == 0) {
          check_equal("retire beat order", expected_beat_, 0);
          expected_beat_ = 1;
          entry.done = top_->ret_done;
          entry.result0 = top_->ret_result0;
          entry.result1 = top_->ret_result1;
          entry.results = top_->ret_results;
          entry.fault = top_->ret_fault;
        } else {
          check_equal("retire beat order", expected_beat_, 1);
          expected_beat_ = 0;
          entry.seen = true;
          entry.cycle = cycles_;
        }
        for (int word = 0; word < 16; ++word) entry.words[top_->ret_beat * 16 + word] = top_->ret_data[word];
      }
    }

    // Meter requests, answered a few cycles later
    if (top_->mtr_req_valid && top_->mtr_req_ready) {
      meter_queue_.push_back(MeterAnswer{cycles_ + 5, top_->mtr_req_tid,
                                         meter_colour(top_->mtr_req_index, top_->mtr_req_bytes, top_->mtr_req_color)});
      meter_ts_[top_->mtr_req_tid] = top_->mtr_req_ts;
    }

    if (top_->trace_valid) {
      traces_[top_->trace_tid].push_back(
          Trace{top_->trace_pc, top_->trace_insn, top_->trace_rd, top_->trace_rd_data, cycles_});
      if (top_->trace_mem_we) stores_[top_->trace_tid].push_back(top_->trace_mem_addr);
    }
    if (top_->csr_rvalid) {
      csr_answer_valid_ = true;
      csr_answer_ = top_->csr_rdata;
    }
    if (top_->parity_error) ++parity_pulses_;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_eng> top_;
  uint64_t cycles_ = 0;
  uint32_t expected_beat_ = 0;
  Retired retired_[4];
  std::vector<Trace> traces_[4];
  uint64_t start_cycle_[4] = {};
  uint64_t ret_valid_cycle_[4] = {};
  std::deque<MeterAnswer> meter_queue_;
  uint64_t meter_ts_[4] = {};
  bool csr_answer_valid_ = false;
  uint32_t csr_answer_ = 0;
  int parity_pulses_ = 0;
  std::map<uint32_t, std::vector<uint32_t>> stores_;

 public:
  uint64_t meter_ts(uint32_t tid) const { return meter_ts_[tid]; }
};

// Main program: arithmetic, memory, meter, emit and done
std::vector<uint32_t> main_program() {
  std::vector<uint32_t> p;
  p.push_back(lui(6, 1));                  // x6 = bank
  p.push_back(load(2, 5, 6, 32));          // a = word 8
  p.push_back(load(2, 7, 6, 36));          // b = word 9
  p.push_back(op(0x00, 0, 8, 5, 7));       // add
  p.push_back(store(2, 8, 6, 64));         // word 16
  p.push_back(op(0x20, 0, 8, 5, 7));       // sub
  p.push_back(store(2, 8, 6, 68));         // word 17
  for (uint32_t funct3 = 0; funct3 < 8; ++funct3) {
    p.push_back(op(0x01, funct3, 8, 5, 7));  // mul, mulh, mulhsu, mulhu, div, divu, rem, remu
    p.push_back(store(2, 8, 6, 72 + 4 * funct3));  // words 18 to 25
  }
  p.push_back(addi(2, 2, -16));            // sp = 0x7F0
  p.push_back(store(2, 5, 2, 0));          // sw a
  p.push_back(store(0, 7, 2, 1));          // sb b into byte 1
  p.push_back(store(2, 5, 2, 4));          // sw a
  p.push_back(store(1, 7, 2, 6));          // sh b into the upper half
  p.push_back(load(2, 8, 2, 0));           // lw
  p.push_back(store(2, 8, 6, 104));        // word 26
  p.push_back(load(1, 8, 2, 6));           // lh
  p.push_back(load(4, 9, 2, 5));           // lbu
  p.push_back(op(0x00, 0, 8, 8, 9));
  p.push_back(store(2, 8, 6, 108));        // word 27
  p.push_back(custom(1, 8, 5, 7));         // meter
  p.push_back(store(2, 8, 6, 112));        // word 28
  p.push_back(op(0x20, 5, 8, 5, 7));       // sra
  p.push_back(op(0x00, 3, 9, 5, 7));       // sltu
  p.push_back(op(0x00, 2, 10, 5, 7));      // slt
  p.push_back(i_type(1, 9, 1, 9, 0x13));   // slli x9, x9, 1
  p.push_back(op(0x00, 6, 9, 9, 10));      // or
  p.push_back(store(2, 8, 6, 116));        // word 29
  p.push_back(store(2, 9, 6, 120));        // word 30
  p.push_back(b_type(12, 7, 5, 4));        // blt a, b, +12
  p.push_back(addi(11, 0, 1));
  p.push_back(j_type(8, 0));               // j +8
  p.push_back(addi(11, 0, 2));
  p.push_back(store(2, 11, 6, 124));       // word 31
  p.push_back(custom(2, 0, 5, 0));         // emit a
  p.push_back(custom(2, 0, 7, 0));         // emit b
  p.push_back(custom(0, 0, 9, 0));         // done
  return p;
}

uint32_t mul_high(int64_t a, int64_t b) { return static_cast<uint32_t>(static_cast<uint64_t>(a * b) >> 32); }

uint32_t mulhsu(int32_t a, uint32_t b) {
  const __int128 product = static_cast<__int128>(a) * static_cast<__int128>(b);
  return static_cast<uint32_t>(static_cast<uint64_t>(product >> 32));
}

// RV32M division results, including the zero and overflow cases
uint32_t div_signed(int32_t a, int32_t b) {
  if (b == 0) return 0xFFFFFFFFu;
  if (a == INT32_MIN && b == -1) return static_cast<uint32_t>(a);
  return static_cast<uint32_t>(a / b);
}
uint32_t rem_signed(int32_t a, int32_t b) {
  if (b == 0) return static_cast<uint32_t>(a);
  if (a == INT32_MIN && b == -1) return 0;
  return static_cast<uint32_t>(a % b);
}
uint32_t div_unsigned(uint32_t a, uint32_t b) { return b == 0 ? 0xFFFFFFFFu : a / b; }
uint32_t rem_unsigned(uint32_t a, uint32_t b) { return b == 0 ? a : a % b; }

void expected_words(uint32_t a, uint32_t b, uint32_t words[32]) {
  const int32_t sa = static_cast<int32_t>(a);
  const int32_t sb = static_cast<int32_t>(b);
  words[16] = a + b;
  words[17] = a - b;
  words[18] = a * b;
  words[19] = mul_high(sa, sb);
  words[20] = mulhsu(sa, b);
  words[21] = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32);
  words[22] = div_signed(sa, sb);
  words[23] = div_unsigned(a, b);
  words[24] = rem_signed(sa, sb);
  words[25] = rem_unsigned(a, b);
  words[26] = (a & 0xFFFF00FFu) | ((b & 0xFF) << 8);
  words[27] = static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(b & 0xFFFF))) + ((a >> 8) & 0xFF);
  words[28] = meter_colour(a & 0x3FFF, b & 0xFFFF, (b >> 16) & 3);
  words[29] = static_cast<uint32_t>(sa >> (b & 31));
  words[30] = ((a < b) ? 2u : 0u) | ((sa < sb) ? 1u : 0u);
  words[31] = (sa < sb) ? 2u : 1u;
}

struct FaultCase {
  const char* name;
  uint32_t entry;
  std::vector<uint32_t> program;
  uint32_t fault;
  size_t traced;
  uint32_t results;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context()->commandArgs(argc, argv);
  Vkn_eng* top = bench.top();

  std::printf("reset\n");
  bench.reset();
  check_equal("idle after reset", 0xF, top->idle);

  std::printf("load programs\n");
  const std::vector<uint32_t> program = main_program();
  bench.load_program(0x100, program);
  std::vector<FaultCase> cases = {
      {"ecall", 0x800, {addi(5, 0, 1), 0x00000073}, 5, 1, 0},
      {"ebreak", 0x810, {0x00100073}, 6, 0, 0},
      {"csr is illegal", 0x820, {0x30529073}, 2, 0, 0},
      {"third emit", 0x830, {custom(2, 0, 0, 0), custom(2, 0, 0, 0), custom(2, 0, 0, 0)}, 7, 2, 2},
      {"watchdog", 0x840, {addi(5, 5, 1), j_type(-4, 0)}, 1, 40, 0},
      {"misaligned load", 0x850, {lui(6, 1), load(2, 5, 6, 2)}, 3, 1, 0},
      {"load outside", 0x860, {addi(5, 0, 0x7FF), load(2, 6, 5, 1)}, 4, 1, 0},
      {"misaligned jump", 0x870, {addi(5, 0, 0x102), jalr(1, 5, 0)}, 3, 1, 0},
      {"fetch outside imem", 0x880, {lui(5, 2), jalr(0, 5, 0)}, 4, 2, 0},
      {"parity", 0x890, {addi(5, 0, 1), addi(5, 5, 1), custom(0, 0, 5, 0)}, 8, 1, 0},
  };
  for (const FaultCase& fault_case : cases) bench.load_program(fault_case.entry, fault_case.program);

  // Read two words back through the window
  check_equal("imem read back", program[3], bench.read_window(true, 0x100 / 4 + 3));
  check_equal("imem read back", cases[1].program[0], bench.read_window(true, 0x810 / 4));

  std::printf("dispatch while quarantined is refused\n");
  uint32_t bank[32] = {};
  bench.dispatch(0, bank, 0x100);
  for (int i = 0; i < 20; ++i) bench.cycle();
  check_equal("idle while quarantined", 0xF, top->idle);
  check_equal("no trace while quarantined", 0, bench.traces(0).size());

  std::printf("main program on four threads\n");
  top->eng_quarantine = 0;
  const uint32_t operands[4][2] = {{123456789u, static_cast<uint32_t>(-98765)},
                                   {static_cast<uint32_t>(-7), 3u},
                                   {0x80000000u, 0xFFFFFFFFu},
                                   {0xDEADBEEFu, 0u}};
  uint32_t banks[4][32];
  for (uint32_t tid = 0; tid < 4; ++tid) {
    for (int word = 0; word < 32; ++word) banks[tid][word] = 0x1111111u * (tid + 1) + word;
    banks[tid][2] = 0x9000 + tid;
    banks[tid][3] = 0xABCD0000u | (0x12 + tid);
    banks[tid][8] = operands[tid][0];
    banks[tid][9] = operands[tid][1];
    bench.dispatch(tid, banks[tid], 0x100);
  }
  check(bench.run_until_retired(0xF, 5000), "main program retires", 1, 0);

  for (uint32_t tid = 0; tid < 4; ++tid) {
    const Retired& entry = bench.retired(tid);
    uint32_t expected[32];
    for (int word = 0; word < 32; ++word) expected[word] = banks[tid][word];
    expected_words(operands[tid][0], operands[tid][1], expected);
    std::printf("thread %u: a=0x%08x b=0x%08x\n", tid, operands[tid][0], operands[tid][1]);
    for (int word = 0; word < 32; ++word) {
      char what[64];
      std::snprintf(what, sizeof(what), "thread %u bank word %d", tid, word);
      check_equal(what, expected[word], entry.words[word]);
    }
    check_equal("fault", 0, entry.fault);
    check_equal("results", 2, entry.results);
    check_equal("result0", operands[tid][0], entry.result0);
    check_equal("result1", operands[tid][1], entry.result1);
    check_equal("done operand", expected[30], entry.done);
    const bool taken = static_cast<int32_t>(operands[tid][0]) < static_cast<int32_t>(operands[tid][1]);
    check_equal("instructions traced", program.size() - (taken ? 2 : 1), bench.traces(tid).size());
    check_equal("meter timestamp", (static_cast<uint64_t>(0x12 + tid) << 32) | (0x9000 + tid), bench.meter_ts(tid));
    check_equal("dmem word at sp-16", expected[26], bench.read_window(false, (tid << 9) | (0x7F0 / 4)));
  }

  // Latencies from the first thread
  const std::vector<Trace>& first = bench.traces(0);
  std::printf("dispatch beat 1 to first writeback report: %" PRIu64 " cycles\n",
              first.front().cycle - bench.start_cycle(0));
  std::printf("done report to beat 0 offered: %" PRIu64 " cycles\n",
              bench.ret_valid_cycle(0) - first.back().cycle);
  for (size_t i = 1; i < first.size(); ++i) {
    const uint32_t insn = first[i].insn;
    if ((insn & 0x7F) == 0x33 && (insn >> 25) == 1 && ((insn >> 12) & 7) == 4) {
      std::printf("div issue interval: %" PRIu64 " cycles\n", first[i].cycle - first[i - 1].cycle);
    }
  }
  check_equal("idle after retire", 0xF, top->idle);

  std::printf("fault cases\n");
  top->cfg_watchdog = 40;
  KnRamBackdoor imem(bench.context(), "TOP.kn_eng.u_imem");
  imem.flip(0x894 / 4, 7);
  for (const FaultCase& fault_case : cases) {
    const int pulses = bench.parity_pulses();
    uint32_t empty[32] = {};
    empty[5] = 0x5A5A5A5A;
    bench.dispatch(1, empty, fault_case.entry);
    check(bench.run_until_retired(0x2, 2000), fault_case.name, 1, 0);
    const Retired& entry = bench.retired(1);
    std::printf("%s: fault %u, %zu traced\n", fault_case.name, entry.fault, bench.traces(1).size());
    check_equal(fault_case.name, fault_case.fault, entry.fault);
    check_equal(fault_case.name, fault_case.traced, bench.traces(1).size());
    check_equal(fault_case.name, fault_case.results, entry.results);
    check_equal("bank kept on fault", 0x5A5A5A5A, entry.words[5]);
    check_equal("parity pulses", fault_case.fault == 8 ? 1 : 0, bench.parity_pulses() - pulses);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
