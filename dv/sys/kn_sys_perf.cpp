// Per-unit occupancy and per-stage latency from the system probe
#include "kn_sys_perf.h"

#include <cstdio>
#include <cstdlib>

#include "kn_sys_bench.h"

namespace kn {
namespace systb {

namespace {

enum EventKind : unsigned {
  kEvIn = 0,
  kEvRx = 1,
  kEvParsed = 2,
  kEvReady = 3,
  kEvDispatch = 4,
  kEvRetire = 5,
  kEvRelease = 6,
  kEvOut = 7,
  kEvDrop = 8,
  kEvHit = 9,
  kEvMiss = 10,
  kEvRetired = 11,
};

uint64_t now() { return running_cycle ? *running_cycle : 0; }

}  // namespace

const char *const kPerfUnitNames[kPerfUnits] = {
    "receive cells",   "parser",        "contexts",       "lock table",
    "fetch queue",     "read slots",    "write buffer",   "ready list",
    "threads",         "reorder buffer", "sequence numbers", "editor input",
};

const char *const kPerfStageNames[kPerfStages] = {
    "receive", "parse", "lock and lookup", "ready list", "thread", "reorder", "edit and transmit",
};

PerfProbe &PerfProbe::get() {
  static PerfProbe probe;
  return probe;
}

void PerfProbe::sample(unsigned unit, uint64_t occupancy, bool held) {
  if (!started_ || unit >= kPerfUnits) return;
  PerfUnit &stats = units_[unit];
  stats.samples++;
  stats.total += occupancy;
  if (occupancy > stats.peak) stats.peak = occupancy;
  if (held) stats.held++;
}

void PerfProbe::event(unsigned kind, unsigned seq, unsigned ctx) {
  const uint64_t cycle = now();
  if (kind != kEvRetired) seq &= 511;
  ctx &= 255;
  switch (kind) {
    case kEvIn:
      if (!started_) {
        started_ = true;
        first_in_ = cycle;
      }
      in_cycles_.push_back(cycle);
      break;
    case kEvRx: {
      // Frames end in ingress order, so the count of ended frames is the packet index
      const uint64_t packet = ended_++;
      if (packets_.size() <= packet) packets_.resize(packet + 1);
      packets_[packet].in = packet < in_cycles_.size() ? in_cycles_[packet] : 0;
      packets_[packet].rx = cycle;
      seq_packet_[seq] = packet;
      if (at_rx_.size() <= packet) at_rx_.resize(packet + 1);
      at_rx_[packet] = {hits_, misses_, retired_};
      break;
    }
    case kEvDrop:
      if (packets_.size() <= ended_) packets_.resize(ended_ + 1);
      packets_[ended_].in = ended_ < in_cycles_.size() ? in_cycles_[ended_] : 0;
      ended_++;
      rx_drops_++;
      break;
    case kEvParsed:
      packets_[seq_packet_[seq]].parsed = cycle;
      ctx_seq_[ctx] = seq;
      break;
    case kEvReady:
      packets_[seq_packet_[ctx_seq_[ctx]]].ready = cycle;
      break;
    case kEvDispatch:
      packets_[seq_packet_[ctx_seq_[ctx]]].dispatch = cycle;
      break;
    case kEvRetire:
      packets_[seq_packet_[seq]].retire = cycle;
      break;
    case kEvRelease:
      packets_[seq_packet_[seq]].release = cycle;
      break;
    case kEvHit:
      hits_++;
      break;
    case kEvMiss:
      misses_++;
      break;
    case kEvRetired:
      retired_ += seq;
      break;
    case kEvOut:
      at_last_out_ = units_;
      window_ = cycle - first_in_;
      break;
    default:
      break;
  }
}

void PerfProbe::lookups_from(uint64_t packet, uint64_t *hits, uint64_t *misses) const {
  const Snapshot start = packet < at_rx_.size() ? at_rx_[packet] : Snapshot{hits_, misses_, retired_};
  *hits = hits_ - start.hits;
  *misses = misses_ - start.misses;
}

uint64_t PerfProbe::retired_from(uint64_t packet) const {
  return retired_ - (packet < at_rx_.size() ? at_rx_[packet].retired : retired_);
}

const PacketStages *PerfProbe::stages(uint64_t packet) const {
  if (packet >= packets_.size() || packets_[packet].release == 0) return nullptr;
  return &packets_[packet];
}

void PerfProbe::report_units() const {
  std::printf("  unit occupancy over %llu cycles from the first frame in to the last frame out\n",
              static_cast<unsigned long long>(window_));
  std::printf("    %-17s %8s %6s %10s\n", "unit", "mean", "peak", "held up");
  for (unsigned unit = 0; unit < kPerfUnits; unit++) {
    const PerfUnit &stats = at_last_out_[unit];
    const double mean = stats.samples ? double(stats.total) / double(stats.samples) : 0.0;
    std::printf("    %-17s %8.1f %6llu %10llu\n", kPerfUnitNames[unit], mean,
                static_cast<unsigned long long>(stats.peak), static_cast<unsigned long long>(stats.held));
  }
  if (rx_drops_) std::printf("  %llu frames dropped at receive\n", static_cast<unsigned long long>(rx_drops_));

  // List the stage cycles of a range of packets, named as first:last in KN_PERF_TRACE
  const char *trace = std::getenv("KN_PERF_TRACE");
  unsigned long long first = 0;
  unsigned long long last = 0;
  if (!trace || std::sscanf(trace, "%llu:%llu", &first, &last) != 2) return;
  std::printf("    %7s %9s %6s %6s %6s %6s %6s %6s\n", "packet", "in", "rx", "parsed", "ready", "disp", "retire",
              "release");
  for (uint64_t packet = first; packet <= last && packet < packets_.size(); packet++) {
    const PacketStages &p = packets_[packet];
    auto rel = [&](uint64_t mark) { return mark ? static_cast<long long>(mark - p.in) : -1LL; };
    std::printf("    %7llu %9llu %6lld %6lld %6lld %6lld %6lld %6lld\n", static_cast<unsigned long long>(packet),
                static_cast<unsigned long long>(p.in), rel(p.rx), rel(p.parsed), rel(p.ready), rel(p.dispatch),
                rel(p.retire), rel(p.release));
  }
}

std::array<uint64_t, kPerfStages> stage_cycles(const PacketStages &stages, uint64_t out_cycle) {
  const uint64_t marks[kPerfStages + 1] = {stages.in,       stages.rx,     stages.parsed, stages.ready,
                                           stages.dispatch, stages.retire, stages.release, out_cycle};
  std::array<uint64_t, kPerfStages> cycles{};
  for (unsigned i = 0; i < kPerfStages; i++) cycles[i] = marks[i + 1] >= marks[i] ? marks[i + 1] - marks[i] : 0;
  return cycles;
}

}  // namespace systb
}  // namespace kn

// Calls from the bound probe
extern "C" void kn_perf_sample(int unit, int occupancy, int held) {
  kn::systb::PerfProbe::get().sample(unsigned(unit), occupancy < 0 ? 0 : uint64_t(occupancy), held != 0);
}

extern "C" void kn_perf_event(int kind, int seq, int ctx) {
  kn::systb::PerfProbe::get().event(unsigned(kind), unsigned(seq), unsigned(ctx));
}
