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
    "receive cells", "parser",         "contexts",         "lock table",   "fetch queue",
    "read slots",    "write buffer",   "ready list",       "threads",      "reorder buffer",
    "sequence numbers", "editor input", "cache commands",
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
  if (watch) watch(kind, seq, ctx);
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

// Target (a) with aging at its highest rate

namespace kn {
namespace systb {

namespace {

constexpr uint32_t kAgeInterval = 1;
constexpr uint32_t kNeverIdle = 0x7fffffffu;
constexpr double kFullTable = 4194304.0;
constexpr unsigned kCntAgeChecks = 26;
constexpr unsigned kCntAgeSkipped = 27;

// The walk runs at interval 1 from reset, before the first insert, and the timeouts are far
// beyond the run, so every age check keeps its flow and the outputs are the model's. The case
// reports the age checks per cycle and the period of a full table at that rate.
bool target_a_aging(const Options &options, int argc, char **argv, std::string *summary) {
  SysCase item;
  for (const SysCase &candidate : kn::sys::sys_cases()) {
    if (candidate.name == "target_a") item = candidate;
  }
  item.name = "target_a_aging";
  std::string error;
  const auto frames = read_frames(options.cases + "/" + item.pcap, &error);
  if (frames.empty()) {
    std::printf("  FAIL %s\n", error.empty() ? "no frames" : error.c_str());
    *summary = error;
    return false;
  }
  auto context = make_context(argc, argv);
  Bench bench(context.get());
  bench.reset(kResetCycles);
  for (unsigned c = 0; c < KN_AGE_CLASSES; c++) bench.write(KN_AGE_TIMEOUT_REG(c), kNeverIdle);
  bench.write(KN_REG_AGE_CTRL, KN_BIT(KN_AGE_CTRL_ENABLE) | kAgeInterval);

  uint64_t first_frame = 0;
  bench.on_tick = [&]() {
    if (!first_frame && bench.mac_source().frames_sent()) first_frame = bench.cycle();
  };
  CaseRun run(bench, options, item, frames, false);
  std::string report;
  run.after_traffic = [&](CaseRun &r) {
    const uint64_t cycles = bench.cycle() - first_frame;
    uint32_t checks = 0;
    uint32_t skipped = 0;
    uint32_t control = 0;
    bench.read(KN_COUNTER_REG(kCntAgeChecks), &checks);
    bench.read(KN_COUNTER_REG(kCntAgeSkipped), &skipped);
    bench.read(KN_REG_AGE_CTRL, &control);
    const double rate = cycles ? double(checks) / double(cycles) : 0.0;
    char text[200];
    std::snprintf(text, sizeof text,
                  "%u age checks (%u skipped) in %llu cycles, %.5f per cycle, full table of 4,194,304 entries "
                  "every %.0f cycles (%.2f s)",
                  checks, skipped, static_cast<unsigned long long>(cycles), rate, rate > 0 ? kFullTable / rate : 0.0,
                  rate > 0 ? kFullTable / rate / (kClockMhz * 1e6) : 0.0);
    std::printf("  %s\n", text);
    report = text;
    if (control != (KN_BIT(KN_AGE_CTRL_ENABLE) | kAgeInterval)) r.fail("AGE_CTRL did not keep its setting");
    if (checks == 0) r.fail("no age check reached the lock stage during the run");

    // The walk's reads keep STATUS.DRAINED clear, so aging stops before the final checks
    bench.write(KN_REG_AGE_CTRL, kAgeInterval);
    if (!kn::sys::poll(bench, KN_REG_STATUS, KN_BIT(KN_STATUS_AGE_BUSY), 0, 2000, 8)) {
      r.fail("STATUS.AGE_BUSY still set after aging was disabled");
    }
  };
  const bool ok = run.run(summary);
  *summary += (summary->empty() ? "" : ", ") + report;
  return ok;
}

const ExtraRunAdder target_a_aging_adder({{"target_a_aging", true, target_a_aging}});

}  // namespace

}  // namespace systb
}  // namespace kn
