// Commit-trace check of the system test
#ifndef KN_SYS_TRACE_H
#define KN_SYS_TRACE_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "kn_iss.h"

namespace kn {
namespace systb {

constexpr unsigned kTraceEngines = 16;
constexpr unsigned kTraceThreads = kTraceEngines * kThreadsPerEngine;

// Runs every dispatched packet on the instruction-set simulator, one instruction per retired
// instruction of the cluster's trace ports. The probe bound into kn_cluster feeds it.
class TraceChecker {
 public:
  TraceChecker();

  void reset();
  void load(bool imem, uint32_t engines, uint32_t address, uint32_t data);
  void meter(unsigned thread, uint32_t color);
  void dispatch(unsigned thread, unsigned beat, const uint32_t *words, uint32_t entry, uint32_t watchdog,
                uint32_t failed);
  void commit(unsigned thread, const Commit &seen);
  void retire(unsigned thread, unsigned beat, const Retire &seen, uint32_t failed);

  bool probe_seen() const { return probe_seen_; }
  uint64_t instructions() const { return instructions_; }
  uint64_t packets() const { return packets_; }
  uint64_t retired() const { return retired_; }
  uint64_t stopped() const { return stopped_; }
  const std::vector<std::string> &mismatches() const { return mismatches_; }
  unsigned running() const;

  // Called with the whole bank of every dispatch, for cases that check the bank itself
  std::function<void(unsigned thread, const uint32_t *words)> on_dispatch;

 private:
  struct Slot {
    bool active = false;
    bool meter_missing = false;
    uint32_t words[kBankWords] = {};
    uint64_t packet = 0;
    uint64_t commits = 0;
    std::string name;
    std::deque<uint32_t> colors;
  };

  Thread &thread(unsigned index) { return engines_[index / kThreadsPerEngine]->thread(index % kThreadsPerEngine); }
  void mismatch(unsigned thread, const std::string &text);

  std::vector<std::unique_ptr<Engine>> engines_;
  std::array<Slot, kTraceThreads> slots_;
  bool probe_seen_ = false;
  uint64_t instructions_ = 0;
  uint64_t packets_ = 0;
  uint64_t retired_ = 0;
  uint64_t stopped_ = 0;
  std::vector<std::string> mismatches_;
};

TraceChecker &trace_checker();

}  // namespace systb
}  // namespace kn

#endif
