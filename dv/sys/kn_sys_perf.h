// Per-unit occupancy and per-stage latency from the system probe
#ifndef KN_SYS_PERF_H
#define KN_SYS_PERF_H

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace kn {
namespace systb {

constexpr unsigned kPerfUnits = 13;
constexpr unsigned kPerfStages = 7;

struct PerfUnit {
  uint64_t samples = 0;
  uint64_t total = 0;
  uint64_t peak = 0;
  uint64_t held = 0;
};

// Cycles of one packet at each stage boundary, zero where it never got there
struct PacketStages {
  uint64_t in = 0;
  uint64_t rx = 0;
  uint64_t parsed = 0;
  uint64_t ready = 0;
  uint64_t dispatch = 0;
  uint64_t retire = 0;
  uint64_t release = 0;
};

class PerfProbe {
 public:
  static PerfProbe &get();

  void sample(unsigned unit, uint64_t occupancy, bool held);
  void event(unsigned kind, unsigned seq, unsigned ctx);

  // Called with every stage event, for checks of a case family
  std::function<void(unsigned kind, unsigned seq, unsigned ctx)> watch;

  // Units between the first frame in and the last frame out
  const std::array<PerfUnit, kPerfUnits> &units() const { return at_last_out_; }
  uint64_t window() const { return window_; }
  uint64_t rx_drops() const { return rx_drops_; }

  // Lookups that hit and missed from the receive of this packet on, counted from the block's
  // own counter events
  void lookups_from(uint64_t packet, uint64_t *hits, uint64_t *misses) const;

  // Instructions the engines retired from the receive of this packet on, and packets received
  uint64_t retired_from(uint64_t packet) const;
  uint64_t received() const { return ended_; }

  // Stages of the packet with this ingress index, or null
  const PacketStages *stages(uint64_t packet) const;

  // Report the unit table, and return lines for the summary
  void report_units() const;

 private:
  std::array<PerfUnit, kPerfUnits> units_{};
  std::array<PerfUnit, kPerfUnits> at_last_out_{};
  bool started_ = false;
  uint64_t first_in_ = 0;
  uint64_t window_ = 0;
  uint64_t rx_drops_ = 0;
  uint64_t ended_ = 0;
  std::vector<uint64_t> in_cycles_;
  std::array<uint64_t, 512> seq_packet_{};
  std::array<unsigned, 256> ctx_seq_{};
  std::vector<PacketStages> packets_;
  uint64_t hits_ = 0;
  uint64_t misses_ = 0;
  uint64_t retired_ = 0;
  struct Snapshot {
    uint64_t hits = 0;
    uint64_t misses = 0;
    uint64_t retired = 0;
  };
  std::vector<Snapshot> at_rx_;
};

extern const char *const kPerfUnitNames[kPerfUnits];
extern const char *const kPerfStageNames[kPerfStages];

// Cycles a packet spent in each stage: receive, parse, lock and lookup, ready list, thread,
// reorder, and edit and transmit to the first output beat
std::array<uint64_t, kPerfStages> stage_cycles(const PacketStages &stages, uint64_t out_cycle);

}  // namespace systb
}  // namespace kn

#endif
