// Commit-trace check of the system test
#include "kn_sys_trace.h"

#include <cstdio>

#include "kn_sys_bench.h"
#include "svdpi.h"

namespace kn {
namespace systb {

namespace {

constexpr size_t kMismatchLimit = 50;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

std::string thread_name(unsigned thread) {
  return std::to_string(thread / kThreadsPerEngine) + "." + std::to_string(thread % kThreadsPerEngine);
}

}  // namespace

TraceChecker::TraceChecker() {
  for (unsigned e = 0; e < kTraceEngines; e++) {
    engines_.emplace_back(new Engine());
    for (unsigned t = 0; t < kThreadsPerEngine; t++) {
      const unsigned index = e * kThreadsPerEngine + t;

      // Take each meter color as the meter unit returned it, because it is an input of the thread
      engines_.back()->thread(t).set_meter_handler([this, index](const MeterRequest &) -> uint32_t {
        Slot &slot = slots_[index];
        if (slot.colors.empty()) {
          slot.meter_missing = true;
          return 0;
        }
        const uint32_t color = slot.colors.front();
        slot.colors.pop_front();
        return color;
      });
    }
  }
}

void TraceChecker::reset() {
  probe_seen_ = true;
  for (unsigned index = 0; index < kTraceThreads; index++) {
    thread(index).release();
    slots_[index].active = false;
    slots_[index].colors.clear();
  }
}

void TraceChecker::load(bool imem, uint32_t engines, uint32_t address, uint32_t data) {
  probe_seen_ = true;
  for (unsigned e = 0; e < kTraceEngines; e++) {
    if (!(engines >> e & 1)) continue;
    if (imem) {
      engines_[e]->imem().set_word(address % kImemWords, data);
    } else {
      // Bits 10:9 of a dmem address select the thread, bits 8:0 the word
      engines_[e]->thread(address >> 9 & 3).set_dmem_word(address & 0x1ff, data);
    }
  }
}

void TraceChecker::meter(unsigned thread, uint32_t color) {
  probe_seen_ = true;
  slots_[thread % kTraceThreads].colors.push_back(color);
}

void TraceChecker::dispatch(unsigned index, unsigned beat, const uint32_t *words, uint32_t entry,
                            uint32_t watchdog, uint32_t failed) {
  probe_seen_ = true;
  index %= kTraceThreads;
  Slot &slot = slots_[index];
  for (unsigned w = 0; w < 16; w++) slot.words[beat * 16 + w] = words[w];
  if (beat == 0) return;

  // Beat 1 starts the thread. A thread of a failed engine may be dispatched again only after
  // its engine is released, and its last packet was reissued elsewhere.
  Thread &iss = thread(index);
  const bool engine_failed = failed >> (index / kThreadsPerEngine) & 1;
  if (slot.active && !engine_failed) {
    mismatch(index, "dispatched while its previous packet (" + slot.name + ") has not retired");
  }
  packets_++;
  slot.active = true;
  slot.meter_missing = false;
  slot.packet = packets_;
  slot.commits = 0;
  slot.colors.clear();
  const uint64_t timestamp = slot.words[2] | uint64_t(slot.words[3] & 0xffff) << 32;
  slot.name = "packet " + std::to_string(packets_) + " (ingress timestamp " + std::to_string(timestamp) +
              ", " + std::to_string(slot.words[1] & 0x3fff) + " bytes, entry " + hex(entry) + ")";
  iss.release();
  iss.set_watchdog(watchdog);
  iss.dispatch(slot.words, entry);
  if (on_dispatch) on_dispatch(index, slot.words);
}

void TraceChecker::commit(unsigned index, const Commit &seen) {
  probe_seen_ = true;
  index %= kTraceThreads;
  Slot &slot = slots_[index];
  Thread &iss = thread(index);
  instructions_++;
  slot.commits++;
  if (!slot.active || iss.state() != ThreadState::kRunning) {
    mismatch(index, "retired " + commit_text(seen) + " with no packet running");
    return;
  }
  const StepResult expected = iss.step();
  const std::string where = slot.name + ", instruction " + std::to_string(slot.commits) + ": ";
  if (slot.meter_missing) {
    mismatch(index, where + "a meter instruction retired before its color arrived");
    slot.meter_missing = false;
  }
  if (!expected.retired) {
    mismatch(index, where + "the ISS stops with fault " + fault_name(iss.fault()) + ", seen " + commit_text(seen));
  } else if (!commit_equal(expected.commit, seen)) {
    mismatch(index, where + "expected " + commit_text(expected.commit) + ", seen " + commit_text(seen));
  }
}

void TraceChecker::retire(unsigned index, unsigned beat, const Retire &seen, uint32_t failed) {
  probe_seen_ = true;
  index %= kTraceThreads;
  Slot &slot = slots_[index];
  Thread &iss = thread(index);
  if (!slot.active) {
    if (beat == 0) mismatch(index, "retire read of a thread with no packet");
    return;
  }
  if (beat == 1) {
    iss.release();
    slot.active = false;
    return;
  }

  // Stop comparing a thread that an imem parity error stopped, because its packet is reissued
  // and compared again on the thread that runs it next
  if (seen.fault == kFaultParity || (failed >> (index / kThreadsPerEngine) & 1)) {
    stopped_++;
    return;
  }

  // A killing instruction leaves no trace record, so the ISS takes that step now
  retired_++;
  if (iss.state() == ThreadState::kRunning) {
    const StepResult step = iss.step();
    if (step.retired) {
      mismatch(index, slot.name + ": retired after " + std::to_string(slot.commits) +
                          " instructions, the ISS still executes " + commit_text(step.commit));
      return;
    }
  }
  const Retire expected = iss.retire();
  const std::string where = slot.name + " retire: ";
  if (seen.fault != expected.fault) {
    mismatch(index, where + "fault expected " + fault_name(expected.fault) + ", seen " + fault_name(seen.fault));
  } else if (expected.fault == kFaultNone) {
    if (seen.done != expected.done) mismatch(index, where + "done expected " + hex(expected.done) + ", seen " + hex(seen.done));
    if (seen.results != expected.results) {
      mismatch(index, where + "results expected " + std::to_string(expected.results) + ", seen " +
                          std::to_string(seen.results));
    } else {
      for (uint32_t i = 0; i < expected.results; i++) {
        if (seen.result[i] != expected.result[i]) {
          mismatch(index, where + "result " + std::to_string(i) + " expected " + hex(expected.result[i]) +
                              ", seen " + hex(seen.result[i]));
        }
      }
    }
  }
}

unsigned TraceChecker::running() const {
  unsigned count = 0;
  for (const Slot &slot : slots_) count += slot.active;
  return count;
}

void TraceChecker::mismatch(unsigned thread, const std::string &text) {
  if (mismatches_.size() < kMismatchLimit) mismatches_.push_back("thread " + thread_name(thread) + ": " + text);
}

TraceChecker &trace_checker() {
  static TraceChecker checker;
  return checker;
}

namespace {

// Check every case run against the ISS. The counts restart with each run in one process.
struct TraceBaseline {
  uint64_t instructions = 0;
  uint64_t packets = 0;
  uint64_t retired = 0;
  size_t mismatches = 0;
};

TraceBaseline trace_baseline;

void trace_start(CaseRun &) {
  const TraceChecker &checker = trace_checker();
  trace_baseline = {checker.instructions(), checker.packets(), checker.retired(), checker.mismatches().size()};
}

void trace_finish(CaseRun &run) {
  const TraceChecker &checker = trace_checker();
  const uint64_t instructions = checker.instructions() - trace_baseline.instructions;
  const uint64_t packets = checker.packets() - trace_baseline.packets;
  const uint64_t retired = checker.retired() - trace_baseline.retired;
  std::printf("  commit trace: %llu instructions of %llu packets compared with the ISS, %llu retire reads, "
              "%llu threads stopped by an imem parity error\n",
              static_cast<unsigned long long>(instructions), static_cast<unsigned long long>(packets),
              static_cast<unsigned long long>(retired), static_cast<unsigned long long>(checker.stopped()));
  if (!checker.probe_seen()) {
    run.fail("commit trace: the probe in kn_cluster never reported, so the trace was not checked");
    return;
  }
  if (packets > 0 && instructions == 0) run.fail("commit trace: packets were dispatched but no instruction was traced");
  if (checker.running() > 0) {
    run.fail("commit trace: " + std::to_string(checker.running()) + " threads still run a packet after the drain");
  }
  for (size_t i = trace_baseline.mismatches; i < checker.mismatches().size(); i++) {
    run.fail("commit trace: " + checker.mismatches()[i]);
  }
}

const CaseHookAdder trace_hook({trace_start, trace_finish});

}  // namespace

}  // namespace systb
}  // namespace kn

// Calls from the probe module
extern "C" void kn_trace_reset() { kn::systb::trace_checker().reset(); }

extern "C" void kn_trace_load(int imem, int engines, int address, int data) {
  kn::systb::trace_checker().load(imem != 0, uint32_t(engines), uint32_t(address), uint32_t(data));
}

extern "C" void kn_trace_meter(int thread, int color) { kn::systb::trace_checker().meter(unsigned(thread), uint32_t(color)); }

extern "C" void kn_trace_dispatch(int thread, int beat, const svBitVecVal *data, int entry, int watchdog, int failed) {
  uint32_t words[16];
  for (unsigned w = 0; w < 16; w++) words[w] = data[w];
  kn::systb::trace_checker().dispatch(unsigned(thread), unsigned(beat), words, uint32_t(entry), uint32_t(watchdog),
                                      uint32_t(failed));
}

extern "C" void kn_trace_commit(int engine, int tid, int pc, int insn, int rd, int rd_data, int mem_we, int mem_addr,
                                int mem_data, int mem_size) {
  kn::Commit seen;
  seen.pc = uint32_t(pc);
  seen.insn = uint32_t(insn);
  seen.rd = uint32_t(rd);
  seen.rd_data = uint32_t(rd_data);
  seen.mem_we = mem_we != 0;
  seen.mem_addr = uint32_t(mem_addr);
  seen.mem_data = uint32_t(mem_data);
  seen.mem_size = uint32_t(mem_size);
  kn::systb::trace_checker().commit(unsigned(engine) * kn::kThreadsPerEngine + unsigned(tid), seen);
}

extern "C" void kn_trace_retire(int thread, int beat, int done, int results, int result0, int result1, int fault,
                                int failed) {
  kn::Retire seen;
  seen.done = uint32_t(done);
  seen.results = uint32_t(results);
  seen.result[0] = uint32_t(result0);
  seen.result[1] = uint32_t(result1);
  seen.fault = uint32_t(fault);
  kn::systb::trace_checker().retire(unsigned(thread), unsigned(beat), seen, uint32_t(failed));
}
