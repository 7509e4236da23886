// Engine cluster smoke test

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vkn_cluster.h"
#include "kn_asm.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycleLimit = 100000;
constexpr int kThreadFaultsEvent = 19;
constexpr int kParityEvent = 22;
constexpr uint32_t kEventThreadFault = 3;
constexpr uint32_t kEventParity = 2;

int passed = 0;
int failed = 0;

void check_equal(const char* what, uint64_t expected, uint64_t seen) {
  if (expected == seen) {
    ++passed;
    return;
  }
  ++failed;
  std::printf("FAIL %s: expected 0x%" PRIx64 " seen 0x%" PRIx64 "\n", what, expected, seen);
}

uint32_t meter_colour(uint32_t index, uint32_t bytes) { return (index * 7 + bytes) % 3; }

struct Retired {
  int count = 0;
  uint32_t words[32] = {};
  uint32_t done = 0;
  uint32_t result0 = 0;
  uint32_t results = 0;
  uint32_t fault = 0;
};

struct ErrorEvent {
  uint32_t code;
  uint32_t engine;
  uint32_t thread;
  uint32_t fault;
  uint32_t sequence;
};

// Journal fields of one meter request
struct MeterCall {
  uint32_t context;
  uint32_t sequence;
  uint32_t call;
  uint32_t reissued;
};

constexpr uint32_t kReissuedBit = 1u << 28;
uint32_t thread_context(uint32_t thread) { return (thread * 3 + 5) & 255; }
uint32_t thread_sequence(uint32_t thread) { return (thread * 7 + 100) & 511; }

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vkn_cluster(context_.get())), random_(7) {
    top_->cfg_watchdog = 256;
    top_->cfg_quarantine = 0xFFFF;
  }

  ~Bench() { kn_coverage_write(context_.get()); }

  Vkn_cluster* top() { return top_.get(); }
  VerilatedContext* context() { return context_.get(); }

  void reset() {
    top_->rst_n = 0;
    for (int i = 0; i < 4; ++i) cycle();
    top_->rst_n = 1;
    cycle();
  }

  void cycle() {
    top_->clk = 0;
    top_->eval();
    top_->cl_mtr_ready = (random_() % 4) != 0;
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
    top_->dsp_cl_valid = 0;
    top_->csr_imem_we = 0;
    top_->csr_imem_re = 0;
    top_->csr_dmem_we = 0;
    top_->csr_dmem_re = 0;
    top_->mtr_cl_valid = 0;
    if (!meter_queue_.empty() && meter_queue_.front().first <= cycles_) {
      top_->mtr_cl_valid = 1;
      top_->mtr_cl_thread = meter_queue_.front().second >> 2;
      top_->mtr_cl_color = meter_queue_.front().second & 3;
      meter_queue_.pop_front();
    }
  }

  void idle_cycles(int count) {
    for (int i = 0; i < count; ++i) cycle();
  }

  void write_imem(bool all, uint32_t engine, uint32_t word, uint32_t value) {
    top_->csr_imem_we = 1;
    top_->csr_imem_all = all;
    top_->csr_imem_engine = engine;
    top_->csr_imem_addr = word;
    top_->csr_imem_wdata = value;
    cycle();
    idle_cycles(2);
  }

  uint32_t read_imem(uint32_t engine, uint32_t word) {
    top_->csr_imem_re = 1;
    top_->csr_imem_all = 0;
    top_->csr_imem_engine = engine;
    top_->csr_imem_addr = word;
    answer_valid_ = false;
    cycle();
    for (int wait = 0; wait < 10 && !answer_valid_; ++wait) cycle();
    check_equal("load window answer", 1, answer_valid_);
    return answer_;
  }

  void dispatch(uint32_t thread, const uint32_t bank[32], uint32_t entry) {
    for (uint32_t beat = 0; beat < 2; ++beat) {
      top_->dsp_cl_valid = 1;
      top_->dsp_cl_thread = thread;
      top_->dsp_cl_beat = beat;
      top_->dsp_cl_entry = entry;
      top_->dsp_cl_ctx = beat == 0 ? thread_context(thread) : 0xAA;
      top_->dsp_cl_seq = beat == 0 ? thread_sequence(thread) : 0x155;
      for (int word = 0; word < 16; ++word) top_->dsp_cl_data[word] = bank[beat * 16 + word];
      cycle();
    }
  }

  Retired retired[64];
  std::vector<uint32_t> meter_threads;
  std::vector<MeterCall> meter_calls[64];
  std::vector<ErrorEvent> errors;
  int fault_events = 0;
  int parity_events = 0;
  int other_events = 0;
  uint64_t meter_accept_cycle = 0;
  uint64_t meter_answer_cycle = 0;
  std::vector<uint64_t> trace_cycles;

 private:
  void sample() {
    if (top_->cl_dsp_valid) {
      const uint32_t thread = top_->cl_dsp_thread;
      Retired& entry = retired[thread];
      if (top_->cl_dsp_beat == 0) {
        check_equal("retire beat 0 after beat 1", 0, expect_second_);
        expect_second_ = true;
        second_thread_ = thread;
        entry.done = top_->cl_dsp_done;
        entry.result0 = top_->cl_dsp_result0;
        entry.results = top_->cl_dsp_results;
        entry.fault = top_->cl_dsp_fault;
      } else {
        check_equal("retire beat 1 after beat 0", 1, expect_second_);
        check_equal("retire beat 1 thread", second_thread_, thread);
        expect_second_ = false;
        ++entry.count;
      }
      for (int word = 0; word < 16; ++word) entry.words[top_->cl_dsp_beat * 16 + word] = top_->cl_dsp_data[word];
    }
    if (top_->cl_mtr_valid && top_->cl_mtr_ready) {
      if (top_->cl_mtr_thread == 0) meter_accept_cycle = cycles_;
      meter_threads.push_back(top_->cl_mtr_thread);
      meter_calls[top_->cl_mtr_thread & 63].push_back(
          MeterCall{top_->cl_mtr_ctx, top_->cl_mtr_seq, top_->cl_mtr_call, top_->cl_mtr_reissue});
      const uint64_t due = cycles_ + 3 + random_() % 8;
      const uint64_t at = meter_queue_.empty() ? due : std::max(due, meter_queue_.back().first + 1);
      meter_queue_.push_back({at, (top_->cl_mtr_thread << 2) | meter_colour(top_->cl_mtr_index, top_->cl_mtr_bytes)});
    }
    for (int bit = 0; bit < 32; ++bit) {
      if (!((top_->cnt_event >> bit) & 1)) continue;
      if (bit == kThreadFaultsEvent) {
        ++fault_events;
      } else if (bit == kParityEvent) {
        ++parity_events;
      } else {
        ++other_events;
      }
    }
    if (top_->mtr_cl_valid && top_->mtr_cl_thread == 0) meter_answer_cycle = cycles_;
    if ((top_->cl_trace_valid & 1) && (top_->cl_trace_tid & 3) == 0) trace_cycles.push_back(cycles_);
    if (top_->cl_err_valid) {
      errors.push_back(ErrorEvent{top_->cl_err_code, top_->cl_err_engine, top_->cl_err_thread, top_->cl_err_fault,
                                  top_->cl_err_seq});
    }
    if (top_->cl_csr_rvalid) {
      answer_valid_ = true;
      answer_ = top_->cl_csr_rdata;
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_cluster> top_;
  std::mt19937 random_;
  uint64_t cycles_ = 0;
  bool expect_second_ = false;
  uint32_t second_thread_ = 0;
  std::deque<std::pair<uint64_t, uint32_t>> meter_queue_;
  bool answer_valid_ = false;
  uint32_t answer_ = 0;
};

std::vector<uint32_t> packet_program() {
  return {lui(6, 1),          load(2, 5, 6, 32),  load(2, 7, 6, 36),    op(0x01, 0, 8, 5, 7),
          store(2, 8, 6, 64), custom(1, 9, 5, 7), store(2, 9, 6, 68),   custom(2, 0, 5, 0),
          custom(0, 0, 7, 0)};
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context()->commandArgs(argc, argv);
  Vkn_cluster* top = bench.top();

  std::printf("reset\n");
  bench.reset();
  bench.idle_cycles(4);
  check_equal("idle after reset", ~0ull, top->cl_dsp_idle);
  check_equal("no failed engine after reset", 0, top->cl_dsp_failed);

  std::printf("broadcast program load\n");
  const std::vector<uint32_t> program = packet_program();
  for (size_t i = 0; i < program.size(); ++i) bench.write_imem(true, 0, i, program[i]);
  for (uint32_t engine = 0; engine < 16; engine += 5) {
    check_equal("imem read back", program[3], bench.read_imem(engine, 3));
  }
  const std::vector<uint32_t> ecall_program = {0x00000073};
  const std::vector<uint32_t> parity_program = {addi(5, 0, 1), custom(0, 0, 5, 0)};
  std::vector<uint32_t> meter_program(6, custom(1, 9, 5, 7));
  meter_program.push_back(custom(0, 0, 7, 0));
  for (size_t i = 0; i < meter_program.size(); ++i) bench.write_imem(false, 12, 0x300 / 4 + i, meter_program[i]);
  bench.write_imem(false, 5, 0x100 / 4, ecall_program[0]);
  for (size_t i = 0; i < parity_program.size(); ++i) bench.write_imem(false, 9, 0x200 / 4 + i, parity_program[i]);

  std::printf("release and dispatch 64 threads\n");
  top->cfg_quarantine = 0;
  bench.idle_cycles(4);
  uint32_t banks[64][32];
  for (uint32_t thread = 0; thread < 64; ++thread) {
    for (int word = 0; word < 32; ++word) banks[thread][word] = thread * 0x10001u + word;
    banks[thread][8] = 0x1000 + thread * 37;
    banks[thread][9] = 0x30000 + thread * 11;
    if (thread % 3 == 1) banks[thread][0] |= kReissuedBit;
    bench.dispatch(thread, banks[thread], 0);
    check_equal("idle low after dispatch", 0, (top->cl_dsp_idle >> thread) & 1);
  }
  for (int i = 0; i < 3000; ++i) bench.cycle();

  for (uint32_t thread = 0; thread < 64; ++thread) {
    const Retired& entry = bench.retired[thread];
    const uint32_t a = banks[thread][8];
    const uint32_t b = banks[thread][9];
    check_equal("retired once", 1, entry.count);
    check_equal("product word", a * b, entry.words[16]);
    check_equal("colour word", meter_colour(a & 0x3FFF, b & 0xFFFF), entry.words[17]);
    check_equal("untouched word", banks[thread][20], entry.words[20]);
    check_equal("done operand", b, entry.done);
    check_equal("result0", a, entry.result0);
    check_equal("results", 1, entry.results);
    check_equal("fault", 0, entry.fault);
  }
  // Thread 0 traces: the meter is the sixth instruction
  if (bench.trace_cycles.size() >= 6) {
    std::printf("meter answer %" PRIu64 " cycles after acceptance, meter took %" PRIu64 " cycles of its thread\n",
                bench.meter_answer_cycle - bench.meter_accept_cycle, bench.trace_cycles[5] - bench.trace_cycles[4]);
  }
  check_equal("meter requests", 64, bench.meter_threads.size());
  uint64_t meter_mask = 0;
  for (uint32_t thread : bench.meter_threads) meter_mask |= 1ull << thread;
  check_equal("one meter request per thread", ~0ull, meter_mask);
  for (uint32_t thread = 0; thread < 64; ++thread) {
    const std::vector<MeterCall>& calls = bench.meter_calls[thread];
    if (calls.size() != 1) continue;
    check_equal("meter context", thread_context(thread), calls[0].context);
    check_equal("meter sequence number", thread_sequence(thread), calls[0].sequence);
    check_equal("meter call", 0, calls[0].call);
    check_equal("meter reissue flag", thread % 3 == 1, calls[0].reissued);
  }
  check_equal("no fault events", 0, bench.fault_events + bench.parity_events + bench.other_events);
  check_equal("idle after retire", ~0ull, top->cl_dsp_idle);

  std::printf("six meter calls on engine 12\n");
  uint32_t reissued_bank[32] = {};
  reissued_bank[0] = kReissuedBit;
  const uint32_t caller = 12 * 4 + 3;
  bench.meter_calls[caller].clear();
  bench.dispatch(caller, reissued_bank, 0x300);
  bench.idle_cycles(400);
  check_equal("six calls retired", 2, bench.retired[caller].count);
  check_equal("six meter requests", 6, bench.meter_calls[caller].size());
  for (size_t i = 0; i < bench.meter_calls[caller].size(); ++i) {
    const MeterCall& call = bench.meter_calls[caller][i];
    // Calls past the journal's four go out as call 4, which the meter unit refuses
    check_equal("call number", i < 4 ? i : 4, call.call);
    check_equal("reissue flag", 1, call.reissued);
    check_equal("call context", thread_context(caller), call.context);
    check_equal("call sequence number", thread_sequence(caller), call.sequence);
  }

  std::printf("a first run counts its calls from zero\n");
  uint32_t fresh_bank[32] = {};
  bench.meter_calls[caller].clear();
  bench.dispatch(caller, fresh_bank, 0);
  bench.idle_cycles(200);
  check_equal("one call", 1, bench.meter_calls[caller].size());
  if (!bench.meter_calls[caller].empty()) {
    check_equal("first call", 0, bench.meter_calls[caller][0].call);
    check_equal("not reissued", 0, bench.meter_calls[caller][0].reissued);
  }

  std::printf("thread fault on engine 5\n");
  uint32_t empty[32] = {};
  bench.dispatch(5 * 4 + 2, empty, 0x100);
  bench.idle_cycles(60);
  check_equal("fault retire", 5, bench.retired[22].fault);
  check_equal("fault event counted", 1, bench.fault_events);
  check_equal("one error event", 1, bench.errors.size());
  if (!bench.errors.empty()) {
    check_equal("error code", kEventThreadFault, bench.errors[0].code);
    check_equal("error engine", 5, bench.errors[0].engine);
    check_equal("error thread", 2, bench.errors[0].thread);
    check_equal("error fault", 5, bench.errors[0].fault);
    check_equal("error sequence number", thread_sequence(22), bench.errors[0].sequence);
  }

  std::printf("parity error on engine 9\n");
  KnRamBackdoor imem(bench.context(), "TOP.kn_cluster.g_engine[9].u_eng.u_imem");
  imem.flip(0x200 / 4 + 1, 3);
  bench.dispatch(9 * 4 + 1, empty, 0x200);
  bench.idle_cycles(60);
  check_equal("parity retire", 8, bench.retired[37].fault);
  check_equal("failed engine", 1u << 9, top->cl_dsp_failed);
  check_equal("parity counted", 1, bench.parity_events);
  check_equal("parity not a thread fault", 1, bench.fault_events);
  check_equal("two error events", 2, bench.errors.size());
  if (bench.errors.size() > 1) {
    check_equal("parity error code", kEventParity, bench.errors[1].code);
    check_equal("parity error engine", 9, bench.errors[1].engine);
    check_equal("parity error sequence number", thread_sequence(37), bench.errors[1].sequence);
  }

  std::printf("reload clears the failed engine\n");
  top->cfg_quarantine = 1u << 9;
  bench.idle_cycles(2);
  bench.write_imem(false, 9, 0x200 / 4 + 1, parity_program[1]);
  check_equal("failed cleared", 0, top->cl_dsp_failed);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
