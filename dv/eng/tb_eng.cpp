// Engine testbench
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_eng.h"
#include "kn_coverage.h"
#include "kn_image.h"
#include "kn_iss.h"
#include "kn_ram_backdoor.h"
#include "kn_random_program.h"
#include "kn_traffic.h"
#include "verilated.h"

namespace {

constexpr uint32_t kThreads = kn::kThreadsPerEngine;
constexpr uint64_t kResetCycles = 4;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

// Byte j of the bank holds j
void standard_bank(uint32_t bank[kn::kBankWords]) {
  for (uint32_t i = 0; i < kn::kBankWords; ++i) {
    uint32_t j = 4 * i;
    bank[i] = j | ((j + 1) << 8) | ((j + 2) << 16) | ((j + 3) << 24);
  }
}

uint32_t case_meter(const kn::MeterRequest &request) {
  return (request.index + request.bytes + request.color + (request.timestamp & 0xff)) % 3;
}

// Meter model settings
struct MeterMode {
  uint32_t min_latency = 1;
  uint32_t max_latency = 1;
  uint32_t ready_percent = 100;
  std::function<uint32_t(const kn::MeterRequest &)> color = case_meter;
};

struct Retired {
  uint32_t tid = 0;
  kn::Retire retire;
  uint64_t cycle = 0;
};

class Bench {
 public:
  Bench(VerilatedContext *context) : context_(context), dut_(new Vkn_eng(context)) {}
  ~Bench() {
    dut_->final();
    kn_coverage_write(context_);
  }

  // Test bookkeeping
  void begin(const std::string &name) {
    name_ = name;
    errors_ = 0;
    first_error_.clear();
  }

  bool end() {
    bool ok = errors_ == 0;
    if (ok) {
      ++passed_;
      std::printf("  pass  %s (%llu cycles)\n", name_.c_str(),
                  static_cast<unsigned long long>(cycle_ - start_cycle_));
    } else {
      ++failed_;
      std::printf("  FAIL  %s: %u errors, first: %s\n", name_.c_str(), errors_, first_error_.c_str());
    }
    std::fflush(stdout);
    return ok;
  }

  void error(const std::string &text) {
    if (errors_ == 0) first_error_ = text;
    if (errors_ < 5) std::printf("        cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
    ++errors_;
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // Reset with every engine input idle and the engine quarantined. FIRST_CYCLE drives the
  // inputs of the first cycle after reset, so an access can meet it.
  void reset(uint32_t watchdog = kn::kWatchdogReset, std::function<void()> first_cycle = nullptr) {
    model_.reset(new kn::Engine());
    model_->set_watchdog(watchdog);
    for (uint32_t t = 0; t < kThreads; ++t) {
      kn::Thread &thread = model_->thread(t);
      thread.set_meter_handler([this, t](const kn::MeterRequest &request) {
        return meter_for_model(t, request);
      });
      served_[t].clear();
      meter_busy_[t] = false;
      running_[t] = false;
      dispatched_cycle_[t] = 0;
      commits_[t] = 0;
    }
    pending_meter_.clear();
    retired_.clear();
    parity_pulses_ = 0;
    retire_beat0_valid_ = false;
    offer_held_ = false;
    free_check_.clear();

    dut_->rst_n = 0;
    dut_->cfg_watchdog = watchdog;
    dut_->eng_quarantine = 1;
    idle_inputs();
    for (uint64_t i = 0; i < kResetCycles; ++i) tick();
    dut_->rst_n = 1;
    if (first_cycle) first_cycle();
    tick();
    idle_inputs();
    if (dut_->idle != 0xf) error("threads not free after reset, idle " + hex(dut_->idle));
    start_cycle_ = cycle_;
  }

  void set_meter_mode(const MeterMode &mode) { meter_mode_ = mode; }
  void set_ret_ready_percent(uint32_t percent) { ret_ready_percent_ = percent; }
  void set_seed(uint32_t seed) { random_.seed(seed); }
  kn::Engine &model() { return *model_; }
  VerilatedContext *context() { return context_; }
  uint64_t cycle() const { return cycle_; }
  uint32_t parity_pulses() const { return parity_pulses_; }
  std::vector<Retired> &retired() { return retired_; }
  bool running(uint32_t tid) const { return running_[tid]; }

  // Load windows, only while quarantined
  void write_imem(const std::vector<uint32_t> &words, uint32_t word_offset) {
    for (size_t i = 0; i < words.size(); ++i) {
      dut_->csr_imem_we = 1;
      dut_->csr_imem_addr = word_offset + i;
      dut_->csr_imem_wdata = words[i];
      tick();
    }
    dut_->csr_imem_we = 0;
    model_->imem().load(words, word_offset);
    tick();
  }

  // Write the whole dmem, zero past the image, because the RAM keeps its contents over reset
  void write_dmem(uint32_t tid, const std::vector<uint32_t> &words) {
    std::vector<uint32_t> full(kn::kDmemWords, 0);
    for (size_t i = 0; i < words.size() && i < kn::kDmemWords; ++i) full[i] = words[i];
    for (uint32_t i = 0; i < kn::kDmemWords; ++i) {
      dut_->csr_dmem_we = 1;
      dut_->csr_dmem_addr = (tid << 9) | i;
      dut_->csr_dmem_wdata = full[i];
      tick();
    }
    dut_->csr_dmem_we = 0;
    model_->thread(tid).load_dmem(full);
    tick();
  }

  void drive_imem_write(uint32_t address, uint32_t value) {
    dut_->csr_imem_we = 1;
    dut_->csr_imem_addr = address;
    dut_->csr_imem_wdata = value;
  }

  // One read through a load window; false when no answer comes
  bool read_window(bool imem, uint32_t address, uint32_t *value) {
    if (imem) {
      dut_->csr_imem_re = 1;
      dut_->csr_imem_addr = address;
    } else {
      dut_->csr_dmem_re = 1;
      dut_->csr_dmem_addr = address;
    }
    tick();
    dut_->csr_imem_re = 0;
    dut_->csr_dmem_re = 0;
    for (int wait = 0; wait < 16; ++wait) {
      if (last_rvalid_) {
        *value = last_rdata_;
        return true;
      }
      tick();
    }
    return false;
  }

  void set_quarantine(bool on) {
    dut_->eng_quarantine = on;
    tick();
  }

  // Compare every dmem word of every thread with the model
  void check_dmem() {
    for (uint32_t t = 0; t < kThreads; ++t) {
      for (uint32_t w = 0; w < kn::kDmemWords; ++w) {
        uint32_t value = 0;
        if (!read_window(false, (t << 9) | w, &value)) {
          error("no answer to a dmem read");
          return;
        }
        uint32_t expected = model_->thread(t).dmem_word(w);
        if (value != expected) {
          error("dmem thread " + std::to_string(t) + " word " + std::to_string(w) + ": expected " +
                hex(expected) + ", seen " + hex(value));
          return;
        }
      }
    }
  }

  bool idle(uint32_t tid) const { return (dut_->idle >> tid) & 1; }

  // Dispatch a bank to a free thread in two consecutive beats
  void dispatch(uint32_t tid, const uint32_t bank[kn::kBankWords], uint32_t entry) {
    if (running_[tid] || !idle(tid)) error("dispatch to thread " + std::to_string(tid) + " that is not free");
    for (uint32_t beat = 0; beat < 2; ++beat) {
      dut_->disp_valid = 1;
      dut_->disp_tid = tid;
      dut_->disp_beat = beat;
      dut_->disp_entry = entry;
      for (uint32_t w = 0; w < 16; ++w) dut_->disp_data[w] = bank[16 * beat + w];
      tick();
    }
    dut_->disp_valid = 0;
    model_->thread(tid).dispatch(bank, entry);
    running_[tid] = true;
    dispatched_cycle_[tid] = cycle_;
    commits_[tid] = 0;
  }

  // Run until every dispatched thread has retired or the cycle budget runs out
  bool drain(uint64_t budget) {
    uint64_t limit = cycle_ + budget;
    while (any_running() && cycle_ < limit) tick();
    if (any_running()) {
      std::string who;
      for (uint32_t t = 0; t < kThreads; ++t) {
        if (running_[t]) who += " " + std::to_string(t) + "@" + hex(model_->thread(t).pc());
      }
      error("cycle watchdog: threads still busy:" + who);
      return false;
    }
    for (int i = 0; i < 4; ++i) tick();
    return true;
  }

  bool any_running() const {
    for (uint32_t t = 0; t < kThreads; ++t) {
      if (running_[t]) return true;
    }
    return false;
  }

  void cycles(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) tick();
  }

  // Forget a thread that the test expects never to retire
  void abandon(uint32_t tid) { running_[tid] = false; }

  void tick();

 private:
  void idle_inputs() {
    dut_->disp_valid = 0;
    dut_->disp_tid = 0;
    dut_->disp_beat = 0;
    dut_->disp_entry = 0;
    for (int w = 0; w < 16; ++w) dut_->disp_data[w] = 0;
    dut_->ret_ready = 0;
    dut_->mtr_req_ready = 0;
    dut_->mtr_rsp_valid = 0;
    dut_->mtr_rsp_tid = 0;
    dut_->mtr_rsp_color = 0;
    dut_->csr_imem_we = 0;
    dut_->csr_imem_re = 0;
    dut_->csr_imem_addr = 0;
    dut_->csr_imem_wdata = 0;
    dut_->csr_dmem_we = 0;
    dut_->csr_dmem_re = 0;
    dut_->csr_dmem_addr = 0;
    dut_->csr_dmem_wdata = 0;
  }

  uint32_t meter_for_model(uint32_t tid, const kn::MeterRequest &request);
  void sample_trace();
  void sample_retire();
  void sample_meter();
  void drive_next();

  VerilatedContext *context_;
  std::unique_ptr<Vkn_eng> dut_;
  std::unique_ptr<kn::Engine> model_;
  std::mt19937 random_{1};
  uint64_t cycle_ = 0;
  uint64_t start_cycle_ = 0;

  std::string name_;
  uint32_t errors_ = 0;
  std::string first_error_;
  int passed_ = 0;
  int failed_ = 0;

  // Meter model
  struct PendingMeter {
    uint32_t tid;
    uint64_t due;
    uint32_t color;
  };
  struct ServedMeter {
    kn::MeterRequest request;
    uint32_t color;
  };
  MeterMode meter_mode_;
  std::deque<PendingMeter> pending_meter_;
  std::deque<ServedMeter> served_[kThreads];
  bool meter_busy_[kThreads] = {};

  // Threads and retires
  uint32_t ret_ready_percent_ = 100;
  bool running_[kThreads] = {};
  uint64_t dispatched_cycle_[kThreads] = {};
  uint64_t commits_[kThreads] = {};
  std::vector<Retired> retired_;
  bool retire_beat0_valid_ = false;
  Retired retire_beat0_;
  std::vector<std::pair<uint32_t, uint64_t>> free_check_;
  uint32_t parity_pulses_ = 0;

  // Held retire offer, to check that it does not change before it is taken
  bool offer_held_ = false;
  uint32_t offer_tid_ = 0;
  uint32_t offer_beat_ = 0;
  uint32_t offer_word0_ = 0;

  bool last_rvalid_ = false;
  uint32_t last_rdata_ = 0;
  uint32_t reset_edges_ = 0;
};

uint32_t Bench::meter_for_model(uint32_t tid, const kn::MeterRequest &request) {
  if (served_[tid].empty()) {
    error("thread " + std::to_string(tid) + " retired a meter instruction that the meter did not answer");
    return 0;
  }
  ServedMeter served = served_[tid].front();
  served_[tid].pop_front();
  const kn::MeterRequest &seen = served.request;
  if (seen.index != request.index || seen.bytes != request.bytes || seen.color != request.color ||
      seen.timestamp != request.timestamp) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "meter request of thread %u: expected index %u bytes %u color %u ts %llx, seen "
                  "index %u bytes %u color %u ts %llx",
                  tid, request.index, request.bytes, request.color,
                  static_cast<unsigned long long>(request.timestamp), seen.index, seen.bytes,
                  seen.color, static_cast<unsigned long long>(seen.timestamp));
    error(text);
  }
  return served.color;
}

// Each trace record is one step of the same thread in the model
void Bench::sample_trace() {
  if (!dut_->trace_valid) return;
  uint32_t tid = dut_->trace_tid;
  kn::Commit seen;
  seen.pc = dut_->trace_pc;
  seen.insn = dut_->trace_insn;
  seen.rd = dut_->trace_rd;
  seen.rd_data = dut_->trace_rd_data;
  seen.mem_we = dut_->trace_mem_we;
  seen.mem_addr = dut_->trace_mem_addr;
  seen.mem_data = dut_->trace_mem_data;
  seen.mem_size = dut_->trace_mem_size;

  kn::Thread &thread = model_->thread(tid);
  if (!running_[tid] || thread.state() != kn::ThreadState::kRunning) {
    error("trace from thread " + std::to_string(tid) + " that is not running: " + kn::commit_text(seen));
    return;
  }
  kn::StepResult expected = thread.step();
  ++commits_[tid];
  if (!expected.retired) {
    error("thread " + std::to_string(tid) + " expected a " + kn::fault_name(thread.fault()) +
          " fault at pc " + hex(expected.commit.pc) + ", seen retire " + kn::commit_text(seen));
  } else if (!kn::commit_equal(expected.commit, seen)) {
    error("thread " + std::to_string(tid) + " commit " + std::to_string(commits_[tid]) +
          ": expected " + kn::commit_text(expected.commit) + ", seen " + kn::commit_text(seen));
  }
}

void Bench::sample_retire() {
  // An offer that is waiting must not change
  if (dut_->ret_valid && offer_held_) {
    if (dut_->ret_tid != offer_tid_ || dut_->ret_beat != offer_beat_ || dut_->ret_data[0] != offer_word0_) {
      error("retire offer changed before it was taken");
    }
  }
  offer_held_ = dut_->ret_valid && !dut_->ret_ready;
  offer_tid_ = dut_->ret_tid;
  offer_beat_ = dut_->ret_beat;
  offer_word0_ = dut_->ret_data[0];
  if (!(dut_->ret_valid && dut_->ret_ready)) return;

  uint32_t tid = dut_->ret_tid;
  if (dut_->ret_beat == 0) {
    if (retire_beat0_valid_) error("retire beat 0 twice without beat 1");
    retire_beat0_valid_ = true;
    retire_beat0_ = Retired();
    retire_beat0_.tid = tid;
    for (uint32_t w = 0; w < 16; ++w) retire_beat0_.retire.bank[w] = dut_->ret_data[w];
    retire_beat0_.retire.done = dut_->ret_done;
    retire_beat0_.retire.results = dut_->ret_results;
    retire_beat0_.retire.result[0] = dut_->ret_result0;
    retire_beat0_.retire.result[1] = dut_->ret_result1;
    retire_beat0_.retire.fault = dut_->ret_fault;
    return;
  }

  // Beat 1 completes the retire
  if (!retire_beat0_valid_ || retire_beat0_.tid != tid) {
    error("retire beat 1 of thread " + std::to_string(tid) + " without its beat 0");
    retire_beat0_valid_ = false;
    return;
  }
  retire_beat0_valid_ = false;
  Retired got = retire_beat0_;
  for (uint32_t w = 0; w < 16; ++w) got.retire.bank[16 + w] = dut_->ret_data[w];
  got.cycle = cycle_;

  kn::Thread &thread = model_->thread(tid);
  if (!running_[tid]) {
    error("retire of thread " + std::to_string(tid) + " that was not dispatched");
    return;
  }

  // A faulting instruction leaves no trace record, so the model takes that step now
  if (thread.state() == kn::ThreadState::kRunning) {
    kn::StepResult step = thread.step();
    if (step.retired) {
      error("thread " + std::to_string(tid) + " retired early, the model still executes " +
            kn::commit_text(step.commit));
    }
  }
  kn::Retire expected = thread.retire();
  got.retire.instructions = expected.instructions;
  std::string where = "thread " + std::to_string(tid) + " retire: ";
  if (got.retire.fault != expected.fault) {
    error(where + "fault expected " + kn::fault_name(expected.fault) + " at pc " + hex(thread.pc()) +
          ", seen " + kn::fault_name(got.retire.fault) + " (" + std::to_string(got.retire.fault) + ")");
  } else if (expected.fault == kn::kFaultNone) {
    if (got.retire.done != expected.done) {
      error(where + "done expected " + hex(expected.done) + ", seen " + hex(got.retire.done));
    }
    if (got.retire.results != expected.results) {
      error(where + "results expected " + std::to_string(expected.results) + ", seen " +
            std::to_string(got.retire.results));
    } else {
      for (uint32_t i = 0; i < expected.results; ++i) {
        if (got.retire.result[i] != expected.result[i]) {
          error(where + "result" + std::to_string(i) + " expected " + hex(expected.result[i]) +
                ", seen " + hex(got.retire.result[i]));
        }
      }
    }
  }
  for (uint32_t w = 0; w < kn::kBankWords; ++w) {
    if (got.retire.bank[w] != expected.bank[w]) {
      error(where + "bank word " + std::to_string(w) + " expected " + hex(expected.bank[w]) +
            ", seen " + hex(got.retire.bank[w]));
      break;
    }
  }
  if (!served_[tid].empty()) error(where + "meter answers left unused");

  thread.release();
  running_[tid] = false;
  retired_.push_back(got);
  free_check_.emplace_back(tid, cycle_ + 1);
}

void Bench::sample_meter() {
  // Requests accepted this cycle
  if (dut_->mtr_req_valid && dut_->mtr_req_ready) {
    uint32_t tid = dut_->mtr_req_tid;
    kn::MeterRequest request;
    request.index = dut_->mtr_req_index;
    request.bytes = dut_->mtr_req_bytes;
    request.color = dut_->mtr_req_color;
    request.timestamp = dut_->mtr_req_ts;
    if (meter_busy_[tid]) error("second meter request from thread " + std::to_string(tid));
    if (!running_[tid]) error("meter request from thread " + std::to_string(tid) + " that is not running");
    meter_busy_[tid] = true;
    uint32_t color = meter_mode_.color(request) & 3;
    uint32_t span = meter_mode_.max_latency - meter_mode_.min_latency + 1;
    uint64_t due = cycle_ + meter_mode_.min_latency + random_() % span;
    pending_meter_.push_back(PendingMeter{tid, due, color});
    served_[tid].push_back(ServedMeter{request, color});
  }
}

void Bench::drive_next() {
  // Meter answers, one per cycle, the earliest due first
  dut_->mtr_rsp_valid = 0;
  for (auto it = pending_meter_.begin(); it != pending_meter_.end(); ++it) {
    if (it->due <= cycle_) {
      dut_->mtr_rsp_valid = 1;
      dut_->mtr_rsp_tid = it->tid;
      dut_->mtr_rsp_color = it->color;
      meter_busy_[it->tid] = false;
      pending_meter_.erase(it);
      break;
    }
  }
  dut_->mtr_req_ready = (random_() % 100) < meter_mode_.ready_percent;
  dut_->ret_ready = (random_() % 100) < ret_ready_percent_;
}

void Bench::tick() {
  // Settle with this cycle's inputs and sample what the edge will take
  dut_->clk = 0;
  dut_->eval();
  if (dut_->rst_n) {
    reset_edges_ = 0;
    sample_trace();
    sample_meter();
    sample_retire();
    if (dut_->parity_error) ++parity_pulses_;
    last_rvalid_ = dut_->csr_rvalid;
    last_rdata_ = dut_->csr_rdata;

    // A retired thread is free in the next cycle and a running one is never free
    for (auto it = free_check_.begin(); it != free_check_.end();) {
      if (it->second <= cycle_) {
        if (!idle(it->first) && !running_[it->first]) {
          error("thread " + std::to_string(it->first) + " not idle in the cycle after its retire");
        }
        it = free_check_.erase(it);
      } else {
        ++it;
      }
    }
    for (uint32_t t = 0; t < kThreads; ++t) {
      if (running_[t] && cycle_ > dispatched_cycle_[t] + 1 && idle(t)) {
        error("thread " + std::to_string(t) + " idle while it runs");
        dispatched_cycle_[t] = ~0ull >> 1;
      }
    }
  } else {
    // Nothing leaves the engine while it is in reset. The check waits for one clock edge in
    // reset, because at time zero the reset has no falling edge to act on.
    last_rvalid_ = false;
    if (reset_edges_++ > 0 && (dut_->ret_valid || dut_->mtr_req_valid || dut_->trace_valid || dut_->parity_error ||
        dut_->csr_rvalid)) {
      error("engine output valid during reset");
    }
  }

  dut_->clk = 1;
  dut_->eval();
  ++cycle_;
  context_->timeInc(1);
  drive_next();
}

// Test groups

struct Setup {
  std::string cases;
  std::string fw;
};

void load_dmem_all(Bench &bench, const std::vector<uint32_t> &words) {
  for (uint32_t t = 0; t < kThreads; ++t) bench.write_dmem(t, words);
}

void test_windows(Bench &bench) {
  bench.begin("load windows read back");
  bench.reset();
  std::mt19937 random(5);
  std::vector<uint32_t> imem(kn::kImemWords);
  for (uint32_t &word : imem) word = random();
  bench.write_imem(imem, 0);
  for (uint32_t t = 0; t < kThreads; ++t) {
    std::vector<uint32_t> dmem(kn::kDmemWords);
    for (uint32_t &word : dmem) word = random();
    bench.write_dmem(t, dmem);
  }
  for (uint32_t i = 0; i < kn::kImemWords; i += 7) {
    uint32_t value = 0;
    if (!bench.read_window(true, i, &value)) {
      bench.error("no answer to an imem read");
      break;
    }
    if (value != imem[i]) {
      bench.error("imem word " + std::to_string(i) + ": expected " + hex(imem[i]) + ", seen " + hex(value));
      break;
    }
  }
  bench.check_dmem();
  bench.end();
}

// Each directed case twice on one thread, then on all four threads at once
void test_cases(Bench &bench, const Setup &setup) {
  std::vector<std::string> stems = kn::list_stems(setup.cases, ".imem.bin");
  if (stems.empty()) {
    bench.begin("directed cases");
    bench.error("no case images in " + setup.cases);
    bench.end();
    return;
  }
  uint32_t index = 0;
  for (const std::string &stem : stems) {
    kn::Image image;
    std::string error;
    bench.begin("case " + stem.substr(stem.find_last_of('/') + 1));
    if (!kn::load_image(stem, &image, &error)) {
      bench.error(error);
      bench.end();
      continue;
    }
    bench.reset();
    bench.set_meter_mode(MeterMode());
    bench.write_imem(image.imem, 0);
    load_dmem_all(bench, image.dmem);
    bench.set_quarantine(false);

    uint32_t tid = index++ % kThreads;
    uint32_t bank[kn::kBankWords];
    for (int run = 0; run < 2; ++run) {
      standard_bank(bank);
      bench.dispatch(tid, bank, 0);
      if (!bench.drain(20000)) break;
    }

    // Hand-written expectation on the last retire as well
    if (image.has_expectation && !bench.retired().empty()) {
      const kn::Retire &r = bench.retired().back().retire;
      const kn::Expectation &e = image.expect;
      if (r.fault != e.fault) bench.error("hand expectation: fault " + std::to_string(e.fault) + ", seen " + std::to_string(r.fault));
      else if (e.fault == 0 && (r.results != e.results || r.result[0] != e.result[0] || r.done != e.done))
        bench.error("hand expectation: result0 " + hex(e.result[0]) + " done " + hex(e.done) + ", seen " +
                    hex(r.result[0]) + " done " + hex(r.done));
      for (const auto &pair : e.bank) {
        if (r.bank[pair.first] != pair.second)
          bench.error("hand expectation: bank word " + std::to_string(pair.first) + " " + hex(pair.second) +
                      ", seen " + hex(r.bank[pair.first]));
      }
    }

    // Four threads together
    for (uint32_t t = 0; t < kThreads; ++t) {
      standard_bank(bank);
      bench.dispatch(t, bank, 0);
    }
    bench.drain(40000);
    bench.set_quarantine(true);
    bench.check_dmem();
    bench.end();
  }
}

// Watchdog limits other than the reset value
void test_watchdog(Bench &bench, const Setup &setup) {
  kn::Image image;
  std::string error;
  for (uint32_t limit : {1u, 10u, 37u, 1000u}) {
    bench.begin("watchdog limit " + std::to_string(limit));
    if (!kn::load_image(setup.cases + "/fault_watchdog", &image, &error)) {
      bench.error(error);
      bench.end();
      continue;
    }
    bench.reset(limit);
    bench.set_meter_mode(MeterMode());
    bench.write_imem(image.imem, 0);
    bench.set_quarantine(false);
    uint32_t bank[kn::kBankWords];
    for (uint32_t t = 0; t < kThreads; ++t) {
      standard_bank(bank);
      bench.dispatch(t, bank, 0);
    }
    bench.drain(20000 + limit * 40);
    for (const Retired &r : bench.retired()) {
      if (r.retire.fault != kn::kFaultWatchdog) bench.error("expected a watchdog kill");
    }
    bench.end();
  }
}

// Random streams, a different program on each thread
void test_random(Bench &bench, uint32_t groups) {
  static const uint32_t faults[] = {kn::kFaultNone,   kn::kFaultNone,  kn::kFaultIllegal,
                                    kn::kFaultMisaligned, kn::kFaultAccess, kn::kFaultEcall,
                                    kn::kFaultEbreak, kn::kFaultEmit,  kn::kFaultWatchdog};
  for (uint32_t group = 0; group < groups; ++group) {
    uint32_t seed = 100 + group;
    bench.begin("random streams seed " + std::to_string(seed));
    bench.reset(group % 3 == 0 ? 200 : 1000);
    bench.set_seed(seed);
    MeterMode mode;
    mode.min_latency = 1;
    mode.max_latency = 1 + group % 24;
    mode.ready_percent = 50 + group % 50;
    bench.set_meter_mode(mode);
    bench.set_ret_ready_percent(group % 4 == 0 ? 30 : 100);

    std::mt19937 random(seed);
    uint32_t entry[kThreads];
    for (uint32_t t = 0; t < kThreads; ++t) {
      uint32_t fault = group < 4 ? kn::kFaultNone : faults[random() % 9];
      kn::RandomProgram program = kn::random_program(seed * 16 + t, 300, fault);
      entry[t] = t * 0x800;
      bench.write_imem(program.imem, entry[t] / 4);
      bench.write_dmem(t, program.dmem);
    }
    bench.set_quarantine(false);

    // Two packets on each thread, the second from the registers the first left
    for (int run = 0; run < 2; ++run) {
      for (uint32_t t = 0; t < kThreads; ++t) {
        uint32_t bank[kn::kBankWords];
        for (uint32_t &word : bank) word = random();
        bench.dispatch(t, bank, entry[t]);
      }
      if (!bench.drain(200000)) break;
    }
    bench.set_quarantine(true);
    bench.check_dmem();
    bench.set_ret_ready_percent(100);
    bench.end();
  }
}

// Applications on their own traffic with a varying meter and retire port
void test_apps(Bench &bench, const Setup &setup) {
  for (kn::App app : {kn::App::kIpv4Forward, kn::App::kSrtcm, kn::App::kFirewall}) {
    const char *name = kn::app_name(app);
    bench.begin(std::string("application ") + name);
    kn::Image image;
    std::string error;
    if (!kn::load_image(setup.fw + "/" + name, &image, &error) || image.dispatch.size() != 16) {
      bench.error(error.empty() ? "bad dispatch table" : error);
      bench.end();
      continue;
    }
    bench.reset();
    bench.set_seed(77);
    MeterMode mode;
    mode.min_latency = 2;
    mode.max_latency = 30;
    mode.ready_percent = 70;
    mode.color = kn::app_meter_color;
    bench.set_meter_mode(mode);
    bench.set_ret_ready_percent(60);
    bench.write_imem(image.imem, 0);
    load_dmem_all(bench, image.dmem);
    bench.set_quarantine(false);

    // Banks come from a sequential run of the model with the flow table
    kn::FlowTable flows;
    flows.auto_insert = app == kn::App::kFirewall;
    kn::Engine golden;
    golden.imem().load(image.imem);
    golden.set_meter_handler(kn::app_meter_color);
    golden.thread(0).load_dmem(image.dmem);
    std::vector<kn::Packet> packets = kn::app_traffic(app, 23, 600);

    size_t next = 0;
    uint64_t limit = bench.cycle() + 400000;
    while ((next < packets.size() || bench.any_running()) && bench.cycle() < limit) {
      bool sent = false;
      for (uint32_t t = 0; t < kThreads && next < packets.size(); ++t) {
        if (bench.running(t) || !bench.idle(t)) continue;
        uint32_t bank[kn::kBankWords];
        flows.dispatch(packets[next], bank);
        uint32_t entry = image.dispatch[(bank[0] >> 4) & 0xf];
        golden.thread(0).dispatch(bank, entry);
        golden.thread(0).run(nullptr);
        flows.retire(golden.thread(0).retire());
        golden.thread(0).release();
        bench.dispatch(t, bank, entry);
        ++next;
        sent = true;
        break;
      }
      if (!sent) bench.tick();
    }
    if (next < packets.size() || bench.any_running()) bench.error("cycle watchdog: application run did not finish");
    bench.cycles(4);

    uint64_t instructions = 0;
    for (const Retired &r : bench.retired()) instructions += r.retire.instructions;
    std::printf("  info  %s: %zu packets, %.1f instructions per packet on the engine\n", name,
                bench.retired().size(),
                bench.retired().empty() ? 0.0 : double(instructions) / bench.retired().size());
    bench.set_quarantine(true);
    bench.check_dmem();
    bench.end();
  }
}

// Finished threads wait for their retire read while the port is held
void test_retire_hold(Bench &bench, const Setup &setup) {
  bench.begin("waiting for retire with the port held");
  kn::Image image;
  std::string error;
  if (!kn::load_image(setup.cases + "/alu_reg", &image, &error)) {
    bench.error(error);
    bench.end();
    return;
  }
  bench.reset();
  bench.set_meter_mode(MeterMode());
  bench.write_imem(image.imem, 0);
  bench.set_quarantine(false);
  bench.set_ret_ready_percent(0);
  uint32_t bank[kn::kBankWords];
  for (uint32_t t = 0; t < kThreads; ++t) {
    standard_bank(bank);
    bench.dispatch(t, bank, 0);
  }

  // Every thread finishes, none is free and none retires
  bench.cycles(3000);
  for (uint32_t t = 0; t < kThreads; ++t) {
    if (bench.idle(t)) bench.error("thread " + std::to_string(t) + " free before its retire read");
    if (bench.model().thread(t).state() != kn::ThreadState::kRetiring)
      bench.error("thread " + std::to_string(t) + " did not reach done while the port was held");
  }
  if (!bench.retired().empty()) bench.error("retire taken while ret_ready was low");

  // Release the port a little at a time
  bench.set_ret_ready_percent(20);
  bench.drain(5000);
  if (bench.retired().size() != kThreads) bench.error("expected four retires");
  bench.set_ret_ready_percent(100);
  bench.end();
}

// Flip one imem bit on a word that thread 0 will fetch
std::unique_ptr<KnRamBackdoor> find_imem(Bench &bench, uint32_t marker_row, uint32_t marker) {
  // The imem model is the 2,048-row RAM whose row holds the marker word
  for (const auto &entry : *bench.context()->scopeNameMap()) {
    std::string scope = entry.first;
    const std::string suffix = ".g_flop";
    if (scope.size() < suffix.size() || scope.compare(scope.size() - suffix.size(), suffix.size(), suffix) != 0)
      continue;
    VerilatedVar *var = entry.second->varFind("mem");
    if (!var || var->elements(1) != kn::kImemWords || var->entBits() < 32) continue;
    std::unique_ptr<KnRamBackdoor> door(new KnRamBackdoor(bench.context(), scope.substr(0, scope.size() - suffix.size())));
    uint32_t word = 0;
    for (uint32_t bit = 0; bit < 32; ++bit) word |= uint32_t(door->get(marker_row, bit)) << bit;
    if (word == marker) return door;
  }
  return nullptr;
}

void test_parity(Bench &bench, const Setup &setup) {
  bench.begin("imem parity error");
  kn::Image image;
  kn::Image other;
  std::string error;
  if (!kn::load_image(setup.cases + "/alu_reg", &image, &error) ||
      !kn::load_image(setup.cases + "/muldiv", &other, &error)) {
    bench.error(error);
    bench.end();
    return;
  }
  bench.reset();
  bench.set_meter_mode(MeterMode());
  bench.write_imem(image.imem, 0);
  bench.write_imem(other.imem, 0x400);
  bench.set_quarantine(false);

  // Corrupt word 40 of the program that thread 0 runs
  const uint32_t bad_row = 40;
  std::unique_ptr<KnRamBackdoor> door = find_imem(bench, bad_row, image.imem[bad_row]);
  if (!door) {
    bench.error("no imem RAM model holds the loaded program");
    bench.end();
    return;
  }
  door->flip(bad_row, 3);
  bench.model().imem().set_parity_error(bad_row, true);
  if (bench.parity_pulses() != 0) bench.error("parity error before any fetch");

  // Thread 0 stops at the bad word, the others run a clean program to the end
  uint32_t bank[kn::kBankWords];
  standard_bank(bank);
  bench.dispatch(0, bank, 0);
  for (uint32_t t = 1; t < kThreads; ++t) bench.dispatch(t, bank, 0x1000);
  bench.cycles(4000);
  if (bench.parity_pulses() == 0) bench.error("no parity_error pulse");
  kn::Thread &thread = bench.model().thread(0);
  if (thread.state() == kn::ThreadState::kRunning) {
    kn::StepResult step = thread.step();
    if (step.retired || thread.fault() != kn::kFaultParity)
      bench.error("thread 0 stopped at pc " + hex(thread.pc()) + " before reaching the bad word");
  }
  for (const Retired &r : bench.retired()) {
    if (r.tid == 0 && r.retire.fault != kn::kFaultParity)
      bench.error("thread 0 retired with fault " + std::to_string(r.retire.fault) + " after a parity error");
  }
  bench.abandon(0);
  for (uint32_t t = 1; t < kThreads; ++t) {
    if (bench.running(t)) bench.error("thread " + std::to_string(t) + " did not finish beside the parity error");
  }
  bench.end();
}

// Reset while every thread runs, then an imem write in the first cycle after it
void test_reset(Bench &bench, const Setup &setup) {
  bench.begin("reset in mid-traffic");
  kn::Image image;
  std::string error;
  if (!kn::load_image(setup.cases + "/muldiv", &image, &error)) {
    bench.error(error);
    bench.end();
    return;
  }
  bench.reset(1000);
  bench.set_meter_mode(MeterMode());
  bench.set_ret_ready_percent(50);
  for (uint32_t t = 0; t < kThreads; ++t) {
    kn::RandomProgram program = kn::random_program(900 + t, 300, kn::kFaultNone);
    bench.write_imem(program.imem, t * 0x200);
    bench.write_dmem(t, program.dmem);
  }
  bench.set_quarantine(false);
  uint32_t bank[kn::kBankWords];
  standard_bank(bank);
  for (uint32_t t = 0; t < kThreads; ++t) bench.dispatch(t, bank, t * 0x800);
  bench.cycles(300);

  // Reset with the threads part way through, writing imem word 5 in the first cycle after it
  const uint32_t marker = 0x5a5aa5a5;
  bench.reset(kn::kWatchdogReset, [&bench, marker]() { bench.drive_imem_write(5, marker); });
  uint32_t value = 0;
  if (!bench.read_window(true, 5, &value) || value != marker) {
    bench.error("imem write in the first cycle after reset: expected " + hex(marker) + ", seen " + hex(value));
  }

  // The engine runs normally afterwards
  bench.set_ret_ready_percent(100);
  bench.write_imem(image.imem, 0);
  load_dmem_all(bench, image.dmem);
  bench.set_quarantine(false);
  for (uint32_t t = 0; t < kThreads; ++t) bench.dispatch(t, bank, 0);
  bench.drain(40000);
  if (bench.retired().size() != kThreads) bench.error("expected four retires after reset");
  bench.end();
}

}  // namespace

int main(int argc, char **argv) {
  Setup setup;
  setup.cases = "build/engtb/cases";
  setup.fw = "build/fw";
  uint32_t random_groups = 24;
  for (int i = 1; i + 1 < argc; i += 2) {
    if (std::strcmp(argv[i], "--cases") == 0) setup.cases = argv[i + 1];
    if (std::strcmp(argv[i], "--fw") == 0) setup.fw = argv[i + 1];
    if (std::strcmp(argv[i], "--random") == 0) random_groups = std::stoul(argv[i + 1]);
  }

  VerilatedContext context;
  context.randReset(2);
  context.randSeed(17);
  Bench bench(&context);

  std::printf("Engine testbench\n");
  test_windows(bench);
  test_cases(bench, setup);
  test_watchdog(bench, setup);
  test_retire_hold(bench, setup);
  test_parity(bench, setup);
  test_reset(bench, setup);
  test_random(bench, random_groups);
  test_apps(bench, setup);

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
