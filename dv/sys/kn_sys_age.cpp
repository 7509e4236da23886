// Aging and scrub cases of the system test
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>

#include "kn_ref_age.h"
#include "kn_regs.h"
#include "kn_sys_recovery.h"

namespace kn {
namespace systb {
namespace age {

namespace {

using recovery::codeword_bit;
using recovery::Frames;
using recovery::Harness;
using recovery::Kind;
using recovery::LogEntry;
using recovery::Pool;
using FlowKind = std::pair<unsigned, Kind>;

// Ingress time runs 4,096 ns per cycle, so the stamp (bits 51:20) steps every 256 cycles
constexpr double kNsPerCycle = 4096.0;
constexpr unsigned kStampShift = 8;
constexpr uint64_t kCyclesPerStamp = uint64_t{1} << kStampShift;

constexpr unsigned kLog2 = 6;
constexpr unsigned kWays = 8;
constexpr unsigned kSets = 512;
constexpr uint32_t kAgeEnable = KN_BIT(KN_AGE_CTRL_ENABLE);
constexpr uint32_t kScrubEnable = KN_BIT(KN_SCRUB_CTRL_ENABLE);
constexpr uint32_t kAgeBusy = KN_BIT(KN_STATUS_AGE_BUSY);
constexpr uint32_t kNeverIdle = 0x7fffffffu;

// The walk stops within this many cycles of AGE_CTRL[31] falling, and a pass of the small
// table takes far less than the pass bound
constexpr unsigned kStopBound = 20000;
constexpr unsigned kPassBound = 600000;

// The recovery firmware echoes the lookup status in byte 4 of the destination MAC
constexpr size_t kEchoStatus = 4;
constexpr unsigned kStatusHit = 0;
constexpr size_t kMacBytes = 6;

// A meter's scrub goes through its read-modify-write pipeline, so only the configuration
// codeword is compared after the rewrite
constexpr uint32_t kCodeword = 72;
constexpr unsigned kResetCyclesFresh = 16;

Frames frames_of(const Pool &pool, const std::vector<FlowKind> &list) {
  Frames frames;
  for (const auto &[flow, kind] : list) frames.push_back(pool.frame(flow, kind));
  return frames;
}

std::vector<FlowKind> with_kind(const std::vector<unsigned> &flows, Kind kind) {
  std::vector<FlowKind> list;
  for (unsigned flow : flows) list.push_back({flow, kind});
  return list;
}

std::vector<unsigned> range(unsigned first, unsigned count) {
  std::vector<unsigned> flows;
  for (unsigned i = 0; i < count; i++) flows.push_back(first + i);
  return flows;
}

std::string number(uint64_t value) { return std::to_string(value); }

// Walk as seen at the DRAM port: every read of a bucket line or an entry line of the table
template <typename H>
class WalkWatch {
 public:
  explicit WalkWatch(H &h) : h_(h) {
    const kn::RefConfig &config = h.model().config();
    bucket_base_ = config.bucket_base;
    entry_base_ = config.entry_base;
    buckets_ = h.model().buckets();
    h.bench().dram().on_read = [this](uint64_t address, uint64_t cycle) { seen(address, cycle); };
  }
  ~WalkWatch() { h_.bench().dram().on_read = nullptr; }

  // Look for a whole pass, bucket 0 to the last in order, from now on
  void arm() {
    state_ = kWaitFirst;
    next_ = 0;
  }
  bool pass_done() const { return state_ == kDone; }
  int last_bucket() const { return last_bucket_; }
  uint64_t reads() const { return reads_; }

  std::function<void(uint32_t entry, uint64_t cycle)> on_entry;
  std::function<void(uint32_t bucket, uint64_t cycle)> on_bucket;

 private:
  enum State { kIdle, kWaitFirst, kCounting, kDone };

  void seen(uint64_t address, uint64_t cycle) {
    reads_++;
    if (address >= bucket_base_ && address < bucket_base_ + 64ull * buckets_) {
      const uint32_t bucket = uint32_t((address - bucket_base_) / 64);
      last_bucket_ = int(bucket);
      if (on_bucket) on_bucket(bucket, cycle);
      if ((state_ == kWaitFirst && bucket == 0) || (state_ == kCounting && bucket == next_)) {
        state_ = kCounting;
        next_ = bucket + 1;
        if (next_ == buckets_) state_ = kDone;
      }
    } else if (address >= entry_base_ && address < entry_base_ + 64ull * kWays * buckets_) {
      if (on_entry) on_entry(uint32_t((address - entry_base_) / 64), cycle);
    }
  }

  H &h_;
  uint64_t bucket_base_ = 0;
  uint64_t entry_base_ = 0;
  uint32_t buckets_ = 1;
  State state_ = kIdle;
  uint32_t next_ = 0;
  int last_bucket_ = -1;
  uint64_t reads_ = 0;
};

// One aging case: a harness with fast ingress time and the model's aging
template <typename H>
class AgeCase {
 public:
  AgeCase(H &h, const RefAging::Timeouts &timeouts) : h_(h), aging_(timeouts) {}

  RefAging &aging() { return aging_; }
  kn::RefModel &model() { return h_.model(); }

  static uint32_t stamp_at(uint64_t cycle) { return uint32_t(cycle >> kStampShift); }
  uint32_t now() const { return RefAging::newest_stamp(h_.model()); }

  void write_timeouts() {
    for (unsigned c = 0; c < kAgeClasses; c++) h_.write(KN_AGE_TIMEOUT_REG(c), aging_.timeouts()[c]);
  }

  void start_aging(uint32_t interval) {
    h_.write(KN_REG_AGE_CTRL, kAgeEnable | interval);
    h_.note("aging enabled, interval " + number(interval));
  }

  // Clear AGE_CTRL[31]: AGE_BUSY must fall within the bound, and the walk reads nothing more
  bool stop_aging(WalkWatch<H> &watch, uint32_t interval) {
    h_.write(KN_REG_AGE_CTRL, interval);
    const uint64_t start = h_.bench().cycle();
    bool stopped = false;
    while (h_.bench().cycle() - start < kStopBound) {
      if (!(h_.read(KN_REG_STATUS) & kAgeBusy)) {
        stopped = true;
        break;
      }
      h_.bench().wait(8);
    }
    if (!stopped) {
      h_.fail("STATUS.AGE_BUSY still set " + number(kStopBound) + " cycles after aging was disabled");
      return false;
    }
    h_.note("aging disabled, AGE_BUSY low after " + number(h_.bench().cycle() - start) + " cycles");
    const uint64_t reads = watch.reads();
    h_.bench().wait(3000);
    if (watch.reads() != reads) {
      h_.fail(number(watch.reads() - reads) + " table reads in the 3,000 cycles after AGE_BUSY fell with aging off");
      return false;
    }
    return true;
  }

  // Keeper frames every gap stamps until the stamp reaches until, then wait for every output
  void keep_sending(const std::vector<FlowKind> &keepers, uint32_t gap, uint32_t until) {
    Frames frames;
    std::vector<uint64_t> starts;
    const uint64_t spacing = 40;
    uint64_t cycle = h_.bench().cycle() + 16;
    while (true) {
      for (size_t i = 0; i < keepers.size(); i++) {
        frames.push_back(h_.pool().frame(keepers[i].first, keepers[i].second));
        starts.push_back(cycle + i * spacing);
      }
      if (stamp_at(cycle) >= until) break;
      cycle = std::min(cycle + gap * kCyclesPerStamp, uint64_t(until) * kCyclesPerStamp + 1);
    }
    h_.configure_meters(frames);
    for (size_t i = 0; i < frames.size(); i++) h_.bench().mac_source().push({frames[i], 0, false}, starts[i]);
    h_.note("keepers send " + number(frames.size()) + " frames up to stamp " + number(until));
    h_.settle();
  }

  // Every live entry of the model against the bucket slots and entry lines in DRAM
  void compare_table(const std::string &what) {
    const auto mismatches = model().compare_table([&](uint64_t address) {
      const kn::sys::LineBytes bytes = h_.bench().dram().read_line(address);
      kn::Line line;
      std::copy(bytes.begin(), bytes.end(), line.begin());
      return line;
    });
    for (const auto &mismatch : mismatches) h_.fail(what + ": " + mismatch);
  }

  void expect_aged(const std::string &what) {
    const uint32_t aged = h_.read(KN_COUNTER_REG(kn::kCntAged));
    const uint64_t want = model().counters()[kn::kCntAged];
    if (aged != uint32_t(want)) h_.fail(what + ": AGED is " + number(aged) + ", the model aged " + number(want));
  }

  // With no traffic the stamp stands still, so once the walk has made a whole pass after the
  // last frame, every flow idle past its timeout is gone and every other flow is still there
  void quiet_pass(WalkWatch<H> &watch, uint32_t interval, const std::string &what) {
    const uint32_t stamp = now();
    watch.arm();
    const uint64_t start = h_.bench().cycle();
    while (!watch.pass_done() && h_.bench().cycle() - start < kPassBound) {
      h_.bench().tick();
      h_.collect();
    }
    if (!watch.pass_done()) {
      h_.fail(what + ": the walk made no whole pass in " + number(kPassBound) + " cycles");
      return;
    }
    h_.note(what + ": the walk read every bucket in " + number(h_.bench().cycle() - start) + " cycles at stamp " +
            number(stamp));
    stop_aging(watch, interval);
    const unsigned deleted = aging_.expire(model(), stamp);
    std::array<unsigned, kAgeClasses> staying{};
    for (uint32_t entry : RefAging::live(model())) staying[line_class(RefAging::line(model(), entry))]++;
    std::string classes;
    for (unsigned c = 0; c < kAgeClasses; c++) classes += (c ? " " : "") + number(staying[c]);
    h_.note(what + ": the model ages out " + number(deleted) + " flows, " +
            number(RefAging::live(model()).size()) + " stay (by class " + classes + ")");
    expect_aged(what);
    compare_table(what);
  }

  // Write a flow into the table in DRAM and the model, with its aging class and stamp
  int preload(const std::vector<uint8_t> &frame, unsigned age_class, uint32_t stamp) {
    kn::RefModel::Key key{};
    uint64_t hash = 0;
    if (!model().key_of(frame, &key, &hash) || model().find_entry(key) >= 0) return -1;
    const uint32_t state[4] = {2, 0, 0, 0};
    if (!model().preload(frame, state, age_class)) return -1;
    const int entry = model().find_entry(key);
    RefAging::set_stamp(model(), uint32_t(entry), stamp);
    for (uint64_t address : {model().entry_address(uint32_t(entry)), model().bucket_address(uint32_t(entry) / kWays)}) {
      kn::sys::LineBytes bytes;
      const auto &line = model().table().at(address);
      std::copy(line.begin(), line.end(), bytes.begin());
      h_.bench().dram().write_line(address, bytes);
    }
    return entry;
  }

  bool live(unsigned flow) const { return h_.model().find_entry(h_.pool().flow(flow).key) >= 0; }

 private:
  H &h_;
  RefAging aging_;
};

RefAging::Timeouts all_classes(uint32_t timeout) {
  RefAging::Timeouts timeouts;
  timeouts.fill(timeout);
  return timeouts;
}

// Flows whose buckets hold no other flow of the list
std::vector<unsigned> lone_buckets(const Pool &pool, unsigned first, unsigned count, std::set<uint32_t> *taken) {
  std::vector<unsigned> chosen;
  for (unsigned flow = first; flow < pool.base_flows() && chosen.size() < count; flow++) {
    const uint32_t bucket = pool.flow(flow).bucket(kLog2);
    if (taken->insert(bucket).second) chosen.push_back(flow);
  }
  return chosen;
}

bool run_case(const Options &options, int argc, char **argv, std::string *summary,
              const std::function<bool(Harness &, std::string *)> &body) {
  Harness h(options, argc, argv);
  if (!h.load_pool(summary)) return false;
  return body(h, summary);
}

// Harness for an application of fw/, with the recovery pool's frames and the calls that the
// aging helpers make of the recovery harness
class AppRun {
 public:
  AppRun(const Options &options, int argc, char **argv) : options_(options), argc_(argc), argv_(argv) {}

  bool load_pool(std::string *summary) {
    std::string error;
    if (pool_.load(options_, &error)) return true;
    std::printf("  FAIL %s\n", error.c_str());
    *summary = error;
    return false;
  }

  CaseRun &begin(const SysCase &item, const Frames &frames) {
    context_ = make_context(argc_, argv_);
    bench_.reset(new Bench(context_.get()));
    bench_->reset(kResetCycles);
    run_.reset(new CaseRun(*bench_, options_, item, frames, false));
    kn::RefModel dry(run_->model().config());
    for (const auto &frame : frames) dry.receive(frame, 0, false);
    configured_ = dry.meters_used();
    return *run_;
  }
  bool finish(std::string *summary) { return run_->run(summary); }

  const Pool &pool() const { return pool_; }
  Bench &bench() { return *bench_; }
  CaseRun &run() { return *run_; }
  kn::RefModel &model() { return run_->model(); }
  void fail(const std::string &text) { run_->fail(text); }
  void note(const std::string &text) {
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_->cycle()), text.c_str());
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (bench_->read(address, &value) != 0) fail("read of " + number(address) + " not answered OKAY");
    return value;
  }
  void write(uint32_t address, uint32_t value) {
    if (bench_->write(address, value) != 0) fail("write of " + number(address) + " not answered OKAY");
  }

  void collect() {
    for (auto *sink : {&bench_->mac_sink(), &bench_->host_sink()}) {
      while (!sink->frames().empty()) {
        if (sink == &bench_->mac_sink()) run_->board().mac_frame(sink->frames().front());
        else run_->board().host_frame(sink->frames().front());
        sink->frames().pop_front();
        last_progress_ = bench_->cycle();
      }
    }
  }

  void settle() {
    last_progress_ = bench_->cycle();
    while (true) {
      bench_->tick();
      collect();
      const bool idle = bench_->mac_source().idle() && bench_->host_source().idle();
      if (idle && run_->board().outstanding() == 0) break;
      if (bench_->cycle() - last_progress_ > kStallLimit) {
        fail("no output for " + number(kStallLimit) + " cycles with " + number(run_->board().outstanding()) +
             " outputs outstanding");
        break;
      }
    }
    bench_->wait(400);
    collect();
  }

  void send(const Frames &frames, double load) {
    configure_meters(frames);
    const auto starts = kn::sys::pace(frames, load, bench_->cycle() + 16);
    for (size_t i = 0; i < frames.size(); i++) bench_->mac_source().push({frames[i], 0, false}, starts[i]);
    note("sending " + number(frames.size()) + " more frames");
    settle();
  }

  void configure_meters(const Frames &frames) {
    kn::RefModel dry(model().config());
    for (const auto &frame : frames) dry.receive(frame, 0, false);
    const kn::MeterConfig &meter = run_->item().meter;
    for (unsigned index : dry.meters_used()) {
      if (!configured_.insert(index).second) continue;
      write(KN_REG_MTR_INDEX, index);
      write(KN_REG_MTR_CIR, meter.cir);
      write(KN_REG_MTR_CBS, meter.cbs);
      write(KN_REG_MTR_EBS, meter.ebs);
      write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_WRITE));
      if (!kn::sys::poll(*bench_, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
        fail("meter command " + number(index) + " stayed busy");
      }
      model().configure_meter(index, meter);
    }
  }

 private:
  Options options_;
  int argc_;
  char **argv_;
  Pool pool_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Bench> bench_;
  std::unique_ptr<CaseRun> run_;
  std::set<unsigned> configured_;
  uint64_t last_progress_ = 0;
};

// The firewall ages connections by TCP state: a SYN leaves class 1 and an ACK of an open
// connection class 2. Half-open connections go after the short timeout of class 1, idle
// established ones after the long one of class 2, and a packet of a connection that was aged
// out finds no connection.
bool age_tcp_states(const Options &options, int argc, char **argv, std::string *summary) {
  AppRun h(options, argc, argv);
  if (!h.load_pool(summary)) return false;
  const Pool &pool = h.pool();
  const auto established = range(0, 12);
  const auto keepers = range(12, 12);
  const auto half_open = range(24, 12);
  RefAging::Timeouts timeouts = all_classes(kNeverIdle);
  timeouts[1] = 40;
  timeouts[2] = 200;

  SysCase item;
  item.name = "age_tcp_states";
  item.pcap = "recovery_pool.pcap";
  item.app = kn::App::kFirewall;
  item.bucket_log2 = kLog2;
  item.load = 0.1;
  item.meter = {8192, 3000, 6000, false};
  std::vector<FlowKind> first;
  for (const auto &flow : with_kind(range(0, 36), recovery::kSyn)) first.push_back(flow);
  for (const auto &flow : with_kind(range(0, 24), recovery::kAck)) first.push_back(flow);
  CaseRun &run = h.begin(item, frames_of(pool, first));
  h.bench().mac_source().ns_per_cycle = kNsPerCycle;
  AgeCase c(h, timeouts);
  constexpr uint32_t kInterval = 16;

  run.after_traffic = [&](CaseRun &) {
    WalkWatch watch(h);
    c.write_timeouts();
    c.start_aging(kInterval);

    // Half-open connections pass the class 1 timeout, established ones stay within class 2's
    c.keep_sending(with_kind(keepers, recovery::kAck), 40, c.now() + 120);
    c.quiet_pass(watch, kInterval, "first pass");
    for (unsigned flow : half_open) {
      if (c.live(flow)) h.fail("the model keeps half-open connection " + number(flow));
    }
    for (unsigned flow : established) {
      if (!c.live(flow)) h.fail("the model lost established connection " + number(flow));
    }

    // An ACK of an aged half-open connection is dropped, a new SYN opens it again, and an ACK
    // of an idle established connection is forwarded
    std::vector<FlowKind> back = {{half_open[0], recovery::kAck},
                                  {half_open[1], recovery::kSyn},
                                  {established[0], recovery::kAck}};
    for (const auto &keeper : with_kind(keepers, recovery::kAck)) back.push_back(keeper);
    h.send(frames_of(pool, back), 0.1);
    c.start_aging(kInterval);
    c.keep_sending(with_kind(keepers, recovery::kAck), 40, c.now() + 220);
    c.quiet_pass(watch, kInterval, "second pass");
    for (unsigned flow : keepers) {
      if (!c.live(flow)) h.fail("the model lost keeper connection " + number(flow));
    }
  };
  return h.finish(summary);
}

// Flows of every aging class go idle and are deleted after the timeout of their class, and
// flows that keep sending stay. Classes 0 to 7 come from entries written by software, and
// class 2 from the firmware's retires. Returning flows are looked up afresh.
bool age_expire(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto keepers = range(0, 16);
  const auto idlers = range(16, 16);
  const auto classed = range(32, 3 * kAgeClasses);
  RefAging::Timeouts timeouts;
  for (unsigned c = 0; c < kAgeClasses; c++) timeouts[c] = 60 + 40 * c;

  SysCase item = h.base("age_expire");
  item.bucket_log2 = kLog2;
  item.load = 0.1;
  std::vector<FlowKind> first = with_kind(keepers, recovery::kSyn);
  for (const auto &flow : with_kind(idlers, recovery::kSyn)) first.push_back(flow);
  for (const auto &flow : with_kind(keepers, recovery::kAck)) first.push_back(flow);
  for (const auto &flow : with_kind(idlers, recovery::kAck)) first.push_back(flow);
  CaseRun &run = h.begin(item, frames_of(pool, first));
  h.bench().mac_source().ns_per_cycle = kNsPerCycle;
  AgeCase c(h, timeouts);
  constexpr uint32_t kInterval = 16;

  run.after_traffic = [&](CaseRun &) {
    WalkWatch watch(h);
    c.write_timeouts();
    const uint32_t base = c.now();
    for (size_t i = 0; i < classed.size(); i++) {
      if (c.preload(pool.frame(classed[i], recovery::kAck), unsigned(i / 3), base) < 0) {
        h.fail("flow " + number(classed[i]) + " could not be written into the table");
      }
    }
    h.note("entries of classes 0 to 7 written at stamp " + number(base));
    c.start_aging(kInterval);

    // Classes 0 to 3 pass their timeouts (60 to 180) and classes 4 to 7 (220 to 340) do not
    c.keep_sending(with_kind(keepers, recovery::kAck), 40, base + 200);
    c.quiet_pass(watch, kInterval, "first pass");
    for (size_t i = 0; i < classed.size(); i++) {
      const bool want = i / 3 >= 4;
      if (c.live(classed[i]) != want) h.fail("the model keeps class " + number(i / 3) + " flow " + number(classed[i]) + " wrongly");
    }
    for (unsigned flow : idlers) {
      if (c.live(flow)) h.fail("the model keeps idle flow " + number(flow));
    }

    // Expired flows come back as new ones and the kept flows hit. The first frame after a quiet
    // pass moves the stamp on by the length of the pass, so the keepers send once before aging
    // starts again.
    std::vector<FlowKind> back = {{idlers[0], recovery::kSyn},
                                  {idlers[1], recovery::kAck},
                                  {classed[0], recovery::kAck},
                                  {classed[3 * 7], recovery::kAck}};
    for (const auto &keeper : with_kind(keepers, recovery::kAck)) back.push_back(keeper);
    h.send(frames_of(pool, back), 0.1);
    c.start_aging(kInterval);

    // Every flow but the keepers passes its timeout
    c.keep_sending(with_kind(keepers, recovery::kAck), 40, c.now() + 160);
    c.quiet_pass(watch, kInterval, "second pass");
    for (unsigned flow : keepers) {
      if (!c.live(flow)) h.fail("the model lost keeper flow " + number(flow));
    }
    const uint32_t checks = h.read(KN_COUNTER_REG(kn::kCntAgeChecks));
    h.note("AGE_CHECKS " + number(checks) + ", AGE_SKIPPED " + number(h.read(KN_COUNTER_REG(kn::kCntAgeSkipped))));
    if (checks == 0) h.fail("AGE_CHECKS is zero");
  };
  return h.finish(summary);
}

// A flow whose packets only retire discard and whose line is evicted between them keeps its
// newest stamp, so it is never aged out (review case R-2)
bool age_discard_evicted(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();

  // Set-mates share hash bits 8:0, so with 1,024 buckets they fall into two buckets, each of
  // which must keep to its eight slots. The flow's bucket is near the start of the walk and
  // keeps a slot for a witness: an entry that never sends, so that every read of its line is
  // the walk's.
  constexpr unsigned kWideLog2 = 10;
  constexpr uint32_t kEarlyBuckets = 32;
  constexpr size_t kMates = 14;
  const auto sets = pool.by_set();
  unsigned flow = pool.base_flows();
  unsigned witness = pool.flows();
  std::vector<unsigned> mates;
  for (unsigned candidate = 0; candidate < pool.base_flows() && flow == pool.base_flows(); candidate++) {
    const uint32_t bucket = pool.flow(candidate).bucket(kWideLog2);
    if (bucket >= kEarlyBuckets) continue;
    std::map<uint32_t, unsigned> used = {{bucket, 2}};
    mates.clear();
    for (unsigned other : sets[pool.flow(candidate).set()]) {
      const uint32_t other_bucket = pool.flow(other).bucket(kWideLog2);
      if (other == candidate || mates.size() == kMates || used[other_bucket] == kWays) continue;
      used[other_bucket]++;
      mates.push_back(other);
    }
    witness = pool.flows();
    for (unsigned other : sets[pool.flow(candidate).set()]) {
      if (other != candidate && pool.flow(other).bucket(kWideLog2) == bucket &&
          std::find(mates.begin(), mates.end(), other) == mates.end()) {
        witness = other;
        break;
      }
    }
    if (mates.size() == kMates && witness < pool.flows()) flow = candidate;
  }
  if (flow == pool.base_flows()) {
    *summary = "no flow near the start of the walk with fourteen set-mates and a witness";
    return false;
  }
  const uint32_t flow_bucket = pool.flow(flow).bucket(kWideLog2);
  SysCase item = h.base("age_discard_evicted");
  item.bucket_log2 = kWideLog2;
  item.load = 0.1;
  std::vector<FlowKind> first = {{flow, recovery::kSyn}};
  for (const auto &mate : with_kind(mates, recovery::kSyn)) first.push_back(mate);
  for (const auto &mate : with_kind(mates, recovery::kAck)) first.push_back(mate);
  CaseRun &run = h.begin(item, frames_of(pool, first));
  h.bench().mac_source().ns_per_cycle = kNsPerCycle;
  RefAging::Timeouts timeouts = all_classes(24);
  timeouts[7] = kNeverIdle;
  AgeCase c(h, timeouts);
  constexpr uint32_t kInterval = 1;
  constexpr unsigned kRounds = 17;

  run.after_traffic = [&](CaseRun &) {
    WalkWatch watch(h);
    c.write_timeouts();
    const int witness_entry = c.preload(pool.frame(witness, recovery::kAck), 7, c.now());
    const int flow_entry = h.model().find_entry(pool.flow(flow).key);
    unsigned visits = 0;
    unsigned flow_reads = 0;
    watch.on_entry = [&](uint32_t entry, uint64_t) {
      visits += witness_entry >= 0 && entry == uint32_t(witness_entry);
      flow_reads += flow_entry >= 0 && entry == uint32_t(flow_entry);
      if (witness_entry >= 0 && entry == uint32_t(witness_entry)) kn_cover("walk_visits_flow_bucket");
    };

    // One discard-only packet of the flow, then one packet of each set-mate, every 8 stamps.
    // The flow's SYN is three timeouts old when aging starts, so only a stamp kept through the
    // evictions keeps it.
    std::vector<FlowKind> round = {{flow, recovery::kDiscard}};
    for (const auto &mate : with_kind(mates, recovery::kAck)) round.push_back(mate);
    c.keep_sending(round, 8, c.now() + 72);
    c.start_aging(kInterval);
    c.keep_sending(round, 8, c.now() + 8 * (kRounds - 9));
    c.stop_aging(watch, kInterval);
    watch.on_entry = nullptr;

    // Every walk visit reads the flow's entry line once, and every other read is a miss of the
    // flow's own lookup after its line left the cache
    const unsigned missed = flow_reads - std::min(flow_reads, visits);
    h.note("the flow's lookups read DRAM " + number(missed) + " times in " + number(kRounds) + " rounds, and the walk visited its bucket " +
           number(flow_bucket) + " " + number(visits) + " times");
    if (missed < kRounds / 2) h.fail("the flow's line stayed in the cache between most of its packets");
    if (!visits) h.fail("the walk never visited the flow's bucket");
    c.expect_aged("after the rounds");
    if (!c.live(flow)) h.fail("the model aged out the discard-only flow");
  };
  return h.finish(summary);
}

// An age check and a packet of an idle flow meet in both orders. Each contested flow is alone
// in its bucket and only in DRAM, and its one frame is sent a swept delay after the walk reads
// its entry line. Packet first: the flow hits and stays. Check first: the flow is deleted and
// the packet looks it up afresh, a SYN being auto-inserted (review case R-4). The model takes
// the order from the echoed lookup status.
bool age_race(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::set<uint32_t> taken;
  const auto keepers = lone_buckets(pool, 0, 4, &taken);
  const auto contested = lone_buckets(pool, 100, 32, &taken);
  if (contested.size() < 32) {
    *summary = "fewer than 32 flows with buckets of their own";
    return false;
  }
  SysCase item = h.base("age_race");
  item.bucket_log2 = kLog2;
  item.load = 0.1;
  std::vector<FlowKind> first = with_kind(keepers, recovery::kSyn);
  for (const auto &keeper : with_kind(keepers, recovery::kAck)) first.push_back(keeper);
  CaseRun &run = h.begin(item, frames_of(pool, first));
  h.bench().mac_source().ns_per_cycle = kNsPerCycle;

  // Contested flows are written with class 5, and the firmware retires with class 2
  RefAging::Timeouts timeouts = all_classes(kNeverIdle);
  timeouts[5] = 20;
  AgeCase c(h, timeouts);
  constexpr uint32_t kInterval = 1;
  constexpr uint64_t kStep = 20;

  run.after_traffic = [&](CaseRun &) {
    WalkWatch watch(h);
    c.write_timeouts();
    const uint32_t base = c.now();
    std::map<uint32_t, unsigned> by_entry;
    std::map<std::vector<uint8_t>, uint32_t> frame_entry;
    std::vector<std::vector<uint8_t>> frames;
    for (size_t i = 0; i < contested.size(); i++) {
      const Kind kind = i % 2 ? recovery::kAck : recovery::kSyn;
      const int entry = c.preload(pool.frame(contested[i], recovery::kAck), 5, base);
      if (entry < 0) {
        h.fail("flow " + number(contested[i]) + " could not be written into the table");
        return;
      }
      by_entry[uint32_t(entry)] = unsigned(i);
      frames.push_back(pool.frame(contested[i], kind));
      frame_entry[frames.back()] = uint32_t(entry);
    }
    h.configure_meters(frames);

    // Keepers move the stamp past the contested flows' timeout while aging is still off
    c.keep_sending(with_kind(keepers, recovery::kAck), 10, base + 30);

    // Each contested frame a swept delay after the walk's read of its entry line
    // Delays grow with the order of the reads, so the frames leave the source in that order
    std::map<uint64_t, unsigned> packet_flow;
    std::set<uint32_t> triggered;
    std::vector<unsigned> rank(contested.size(), 0);
    watch.on_entry = [&](uint32_t entry, uint64_t cycle) {
      auto found = by_entry.find(entry);
      if (found == by_entry.end() || !triggered.insert(entry).second) return;
      rank[found->second] = unsigned(triggered.size() - 1);
      h.bench().mac_source().push({frames[found->second], 0, false}, cycle + kStep * rank[found->second]);
    };
    auto base_sent = h.bench().on_sent;
    h.bench().on_sent = [&](const SentFrame &sent, bool injected) {
      auto found = frame_entry.find(sent.bytes);
      if (found == frame_entry.end()) {
        base_sent(sent, injected);
        return;
      }
      const kn::RefPacket &packet = c.aging().receive_either(h.model(), found->second, sent.bytes, sent.tuser);
      packet_flow[packet.index] = by_entry[found->second];
      run.board().expect(packet, sent.first_cycle);
    };

    // The echoed status of each contested output tells the order
    std::vector<int> order(contested.size(), -1);
    auto resolve = [&]() {
      for (const SentFrame &out : h.bench().mac_sink().frames()) {
        for (auto &[packet, index] : packet_flow) {
          const auto &sent = frames[index];
          if (order[index] >= 0 || out.bytes.size() != sent.size() ||
              !std::equal(sent.begin() + kMacBytes, sent.end(), out.bytes.begin() + kMacBytes)) {
            continue;
          }
          const bool expired = out.bytes[kEchoStatus] != kStatusHit;
          order[index] = expired ? 1 : 0;
          kn_cover(expired ? "check_before_packet" : "packet_before_check");
          c.aging().resolve(h.model(), packet, expired);
        }
      }
    };
    c.start_aging(kInterval);
    const uint64_t start = h.bench().cycle();
    uint64_t last = start;
    while (h.bench().cycle() - last < 20000 && h.bench().cycle() - start < kPassBound) {
      h.bench().tick();
      resolve();
      h.collect();
      if (!h.bench().mac_sink().frames().empty() || !h.bench().mac_source().idle()) last = h.bench().cycle();
      if (triggered.size() == contested.size() && c.aging().unresolved() == 0 &&
          std::count(order.begin(), order.end(), -1) == 0 && h.run().board().outstanding() == 0) {
        break;
      }
    }
    watch.on_entry = nullptr;
    h.bench().on_sent = base_sent;

    // Report the order taken at each delay
    std::string line(contested.size(), '?');
    unsigned first_check = 0;
    unsigned first_packet = 0;
    for (size_t i = 0; i < contested.size(); i++) {
      if (order[i] >= 0) line[rank[i]] = order[i] ? 'C' : 'P';
      first_check += order[i] == 1;
      first_packet += order[i] == 0;
    }
    h.note("order by delay (0 to " + number(kStep * (contested.size() - 1)) + " cycles, P packet first, C check first): " + line);
    if (triggered.size() != contested.size()) {
      h.fail("the walk read " + number(triggered.size()) + " of " + number(contested.size()) + " contested entry lines");
    }
    if (first_check + first_packet != contested.size()) h.fail("some contested outputs never came");
    if (!first_check || !first_packet) h.fail("the sweep did not meet both orders");
    const uint32_t skipped = h.read(KN_COUNTER_REG(kn::kCntAgeSkipped));
    h.note("AGE_SKIPPED " + number(skipped) + ", AGED " + number(h.read(KN_COUNTER_REG(kn::kCntAged))));

    // Latency of each contested frame by delay: a frame that waited behind the check's lock
    // takes longer than one that found the flow already gone
    std::vector<std::string> latency(contested.size(), "?");
    for (const auto &[packet, cycles] : h.run().board().packet_latency()) {
      auto found = packet_flow.find(packet);
      if (found == packet_flow.end()) continue;
      const unsigned index = found->second;
      latency[rank[index]] = std::string(index % 2 ? "A" : "S") + (order[index] ? "C" : "P") + number(cycles);
    }
    std::string text;
    for (const auto &item : latency) text += " " + item;
    h.note("latency by delay (S SYN, A ACK):" + text);

    // Whatever the order, the table ends as the model says after a quiet pass
    c.start_aging(kInterval);
    c.quiet_pass(watch, kInterval, "after the race");
  };
  return h.finish(summary);
}

// Disabling aging stops the walk at a clean point, table initialization is refused while an
// age check is in flight and accepted once AGE_BUSY is low, and the walk resumes at the next
// bucket
bool age_disable(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = range(60, 40);
  SysCase item = h.base("age_disable");
  item.bucket_log2 = kLog2;
  item.load = 0.1;
  std::vector<FlowKind> first = with_kind(flows, recovery::kSyn);
  for (const auto &flow : with_kind(flows, recovery::kAck)) first.push_back(flow);
  CaseRun &run = h.begin(item, frames_of(pool, first));
  h.bench().mac_source().ns_per_cycle = kNsPerCycle;
  AgeCase c(h, all_classes(kNeverIdle));
  constexpr uint32_t kInterval = 1;
  const uint32_t control = KN_BIT(KN_CTRL_RX_ENABLE) | KN_BIT(KN_CTRL_AUTO_INSERT);

  run.after_traffic = [&](CaseRun &) {
    WalkWatch watch(h);
    c.write_timeouts();
    h.write(KN_REG_IRQ_CAUSE, KN_BIT(KN_IRQ_TABLE_INIT_DONE));
    h.write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT));
    if (!kn::sys::poll(h.bench(), KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED), KN_BIT(KN_STATUS_DRAINED), 200, 50)) {
      h.fail("STATUS.DRAINED not set with receive off");
    }
    c.start_aging(kInterval);

    // Table initialization while an age check is in flight
    if (!kn::sys::poll(h.bench(), KN_REG_STATUS, kAgeBusy, kAgeBusy, 2000, 4)) h.fail("AGE_BUSY never rose");
    h.write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT) | KN_BIT(KN_CTRL_TABLE_INIT));
    const uint32_t after = h.read(KN_REG_STATUS);
    if (!(after & kAgeBusy)) h.note("AGE_BUSY fell around the refused write, so the refusal is not decisive");
    if (after & kAgeBusy) kn_cover("table_init_refused_while_age_busy");
    bool started = false;
    for (unsigned i = 0; i < 50; i++) started |= (h.read(KN_REG_STATUS) & KN_BIT(KN_STATUS_TABLE_INIT_BUSY)) != 0;
    if (started) h.fail("table initialization started while an age check was in flight");
    if (h.read(KN_REG_IRQ_CAUSE) & KN_BIT(KN_IRQ_TABLE_INIT_DONE)) h.fail("table initialization finished while refused");
    c.compare_table("after the refused initialization");

    // Stop, then initialize
    if (!c.stop_aging(watch, kInterval)) return;
    const int stopped_at = watch.last_bucket();
    h.note("walk stopped after bucket " + std::to_string(stopped_at));
    h.write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT) | KN_BIT(KN_CTRL_TABLE_INIT));
    if (!kn::sys::poll(h.bench(), KN_REG_IRQ_CAUSE, KN_BIT(KN_IRQ_TABLE_INIT_DONE), KN_BIT(KN_IRQ_TABLE_INIT_DONE),
                       100000, 64) ||
        (h.read(KN_REG_STATUS) & KN_BIT(KN_STATUS_TABLE_INIT_BUSY))) {
      h.fail("table initialization did not run once aging was off");
    }
    h.write(KN_REG_IRQ_CAUSE, KN_BIT(KN_IRQ_TABLE_INIT_DONE));
    RefAging::clear_table(h.model());
    c.compare_table("after the initialization");

    // Initialization refilled every meter, so the used ones are configured again in both
    const kn::MeterConfig &meter = run.item().meter;
    for (unsigned index : h.model().meters_used()) {
      h.write(KN_REG_MTR_INDEX, index);
      h.write(KN_REG_MTR_CIR, meter.cir);
      h.write(KN_REG_MTR_CBS, meter.cbs);
      h.write(KN_REG_MTR_EBS, meter.ebs);
      h.write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_WRITE));
      if (!kn::sys::poll(h.bench(), KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
        h.fail("meter command " + number(index) + " stayed busy");
      }
      h.model().configure_meter(index, meter);
    }

    // The walk goes on at the bucket after the last one read
    int resumed_at = -1;
    watch.on_bucket = [&](uint32_t bucket, uint64_t) {
      if (resumed_at < 0) resumed_at = int(bucket);
    };
    c.start_aging(kInterval);
    h.bench().wait(2000);
    watch.on_bucket = nullptr;
    const int want = (stopped_at + 1) % int(h.model().buckets());
    if (resumed_at != want) h.fail("the walk resumed at bucket " + std::to_string(resumed_at) + ", expected " + std::to_string(want));

    // The flows are gone, and their packets look them up afresh
    h.write(KN_REG_CTRL, control);
    h.send(frames_of(pool, with_kind(range(60, 8), recovery::kAck)), 0.1);
    c.quiet_pass(watch, kInterval, "after the new traffic");
  };
  return h.finish(summary);
}

// Scrub

struct Injection {
  std::string ram;
  uint32_t row = 0;
  std::vector<uint32_t> bits;
  unsigned unit = 0;
  std::vector<bool> saved;
  uint32_t compared = 0;
};

uint32_t meter_row(uint32_t index) { return index % recovery::kMeterBankRows; }
std::string meter_ram(uint32_t index) {
  return "u_mtr.g_bank[" + std::to_string(index / recovery::kMeterBankRows) + "].u_rows";
}

// Poll until SCRUB_PASSES reaches a value
bool wait_passes(Harness &h, uint32_t want, uint64_t bound) {
  const uint64_t start = h.bench().cycle();
  while (h.bench().cycle() - start < bound) {
    if (int32_t(h.read(KN_COUNTER_REG(kn::kCntScrubPasses)) - want) >= 0) return true;
    h.bench().wait(16);
  }
  h.fail("SCRUB_PASSES did not reach " + number(want) + " within " + number(bound) + " cycles");
  return false;
}

enum class ScrubMode { kArrays, kFresh, kCacheRows };

// Rows of a flow's cache set before its install, to find its line afterwards
struct SetWatch {
  unsigned flow = 0;
  std::map<uint32_t, std::vector<bool>> before;
};

// Flows of the list that are alone in their cache set
std::vector<unsigned> lone_sets(const Pool &pool, const std::vector<unsigned> &flows, size_t count) {
  std::map<unsigned, unsigned> users;
  for (unsigned flow : flows) users[pool.flow(flow).set()]++;
  std::vector<unsigned> chosen;
  for (unsigned flow : flows) {
    if (users[pool.flow(flow).set()] == 1 && chosen.size() < count) chosen.push_back(flow);
  }
  return chosen;
}

// Power-up content: every row of every SECDED array random, written while rst_n is low
void randomize_arrays(Harness &h) {
  constexpr unsigned kMeterBanks = 8;
  std::mt19937_64 random(0x5c2b);
  std::vector<std::pair<std::string, uint32_t>> rams = {
      {"u_pbuf.u_cells.u_row_ram", 2048}, {"u_pbuf.u_free.u_link_ram", 2048}, {"u_pbuf.u_free.u_list_ram", 2048},
      {"u_fsc.u_tags", kSets},            {"u_fsc.u_data", kSets * kWays},     {"u_fsc.u_stamps", kSets * kWays},
      {"u_fsc.u_classes", kSets * kWays},
  };
  for (uint32_t bank = 0; bank < kMeterBanks; bank++) {
    rams.push_back({meter_ram(bank * recovery::kMeterBankRows), recovery::kMeterBankRows});
  }
  auto cells = h.ram("u_pbuf.u_cells.u_row_ram");
  if (cells) {
    unsigned ones = 0;
    for (uint32_t bit = 0; bit < cells->tile_width(); bit++) ones += cells->get(2047, bit);
    h.note("the last cell row holds " + number(ones) + " ones before the power-up content is written");
  }
  for (const auto &[name, rows] : rams) {
    auto door = h.ram(name);
    if (!door) return;
    for (uint32_t row = 0; row < rows; row++) {
      for (uint32_t bit = 0; bit < door->tile_width(); bit++) door->set(row, bit, random() & 1);
    }
  }
}

// Scrub finds and rewrites single-bit errors and reports a double-bit error.
//   kArrays: after frames have written every cell row, one error in a cell row, a walk link, a
//   free-list row, the tag of a valid way, a line's data and a meter row, then a double-bit
//   error in a free cell row.
//   kFresh: the same with random power-up content in every array, scrub enabled right after
//   table initialization and four frames.
//   kCacheRows: the stamp and class rows of a line and the tag of a way that holds no line.
bool scrub_case(Harness &h, std::string *summary, ScrubMode mode, const std::string &name) {
  const Pool &pool = h.pool();
  const bool fresh = mode == ScrubMode::kFresh;
  std::vector<unsigned> flows = range(500, 200);
  if (fresh) flows.resize(8);
  const auto lone = lone_sets(pool, flows, 2);
  if (lone.size() < 2) {
    *summary = "fewer than two flows alone in their cache sets";
    return false;
  }
  SysCase item = h.base(name);
  item.load = 0.3;

  // Enough cells to write every row of the packet buffer once, unless the block is fresh
  std::vector<FlowKind> first = with_kind(flows, recovery::kSyn);
  for (unsigned round = 0; round < 4 && !fresh; round++) {
    for (const auto &long_frame : with_kind(flows, recovery::kLong)) first.push_back(long_frame);
  }
  CaseRun &run = h.begin(item, frames_of(pool, first));
  if (fresh) {
    h.bench().assert_reset();
    randomize_arrays(h);
    h.bench().wait(kResetCyclesFresh);
    h.bench().release_reset();
    h.note("reset again with random content in every SECDED array");
  }
  auto data = h.ram("u_fsc.u_data");
  std::vector<SetWatch> watches;
  for (unsigned flow : lone) {
    SetWatch watch;
    watch.flow = flow;
    const unsigned set = pool.flow(flow).set();
    for (unsigned way = 0; way < kWays && data; way++) {
      watch.before[set * kWays + way] = data->row(set * kWays + way, data->tile_width());
    }
    watches.push_back(watch);
  }
  std::set<unsigned> used_sets;
  for (unsigned flow : flows) used_sets.insert(pool.flow(flow).set());
  unsigned empty_set = 0;
  while (used_sets.count(empty_set)) empty_set++;
  constexpr uint32_t kInterval = 1;
  constexpr uint32_t kMeter = 5000;
  constexpr uint64_t kPassCycles = 40000;

  run.after_traffic = [&](CaseRun &) {
    uint32_t corrected = h.read(KN_COUNTER_REG(kn::kCntEccCorrected));
    uint32_t uncorrected = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected));
    h.pop_log();

    // Clean passes first
    uint32_t passes = h.read(KN_COUNTER_REG(kn::kCntScrubPasses));
    const uint64_t enabled_at = h.bench().cycle();
    h.write(KN_REG_SCRUB_CTRL, kScrubEnable | kInterval);
    h.note("scrub enabled, interval " + number(kInterval));
    if (!wait_passes(h, passes + 2, 4 * kPassCycles)) return;
    h.note("two passes in " + number(h.bench().cycle() - enabled_at) + " cycles");
    const uint32_t clean_corrected = h.read(KN_COUNTER_REG(kn::kCntEccCorrected)) - corrected;
    const uint32_t clean_uncorrected = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)) - uncorrected;
    h.write(KN_REG_SCRUB_CTRL, kInterval);
    if (clean_corrected || clean_uncorrected) {
      h.fail("passes after table initialization found " + number(clean_corrected) + " corrected and " +
             number(clean_uncorrected) + " uncorrectable errors");
      std::map<unsigned, unsigned> units;
      for (const LogEntry &entry : h.pop_log()) units[entry.unit()]++;
      std::string text;
      for (const auto &[unit, count] : units) text += " unit " + number(unit) + ": " + number(count);
      h.note("logged events by unit (the log keeps 32):" + text);
      run.board().expect_counter(kn::kCntEccCorrected, h.read(KN_COUNTER_REG(kn::kCntEccCorrected)));
      run.board().expect_counter(kn::kCntEccUncorrected, h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)));
      return;
    }

    // The cache lines of two flows, each the one row of its set that its install changed
    std::vector<uint32_t> lines;
    for (const SetWatch &watch : watches) {
      const auto rows = data ? h.changed_rows(*data, watch.before) : std::vector<uint32_t>();
      if (rows.size() != 1) {
        h.fail("cannot tell the cache line of flow " + number(watch.flow) + ": " + number(rows.size()) +
               " rows of its set changed");
        return;
      }
      lines.push_back(rows[0]);
    }

    // One single-bit error in each row. The tag error is in the second flow's set, so that its
    // read is not the one that reads the first flow's data.
    std::vector<Injection> shots;
    if (mode == ScrubMode::kCacheRows) {
      shots = {
          {"u_fsc.u_stamps", lines[0], {1}, KN_UNIT_FSC, {}},
          {"u_fsc.u_classes", lines[0], {0}, KN_UNIT_FSC, {}},
          {"u_fsc.u_tags", empty_set, {3}, KN_UNIT_FSC, {}},
      };
    } else {
      shots = {
          {"u_pbuf.u_cells.u_row_ram", 100, {codeword_bit(3, 11)}, KN_UNIT_PBUF, {}},
          {"u_pbuf.u_free.u_link_ram", 200, {1}, KN_UNIT_PBUF, {}},
          {"u_pbuf.u_free.u_list_ram", 300, {2}, KN_UNIT_PBUF, {}},
          {"u_fsc.u_tags", lines[1] / kWays, {(lines[1] % kWays) * recovery::kTagCodeword + 3}, KN_UNIT_FSC, {}},
          {"u_fsc.u_data", lines[0], {codeword_bit(1, 7)}, KN_UNIT_FSC, {}},
          {meter_ram(kMeter), meter_row(kMeter), {codeword_bit(0, 5)}, KN_UNIT_MTR, {}, kCodeword},
      };
    }
    std::map<unsigned, unsigned> per_unit;
    for (Injection &shot : shots) {
      auto door = h.ram(shot.ram);
      if (!door) return;
      shot.saved = door->row(shot.row, shot.compared ? shot.compared : door->tile_width());
      for (uint32_t bit : shot.bits) door->flip(shot.row, bit);
      per_unit[shot.unit]++;
      h.note("flipped " + number(shot.bits.size()) + " bit of " + shot.ram + " row " + number(shot.row));
    }
    corrected = h.read(KN_COUNTER_REG(kn::kCntEccCorrected));
    passes = h.read(KN_COUNTER_REG(kn::kCntScrubPasses));
    h.write(KN_REG_SCRUB_CTRL, kScrubEnable | kInterval);
    if (!wait_passes(h, passes + 2, 4 * kPassCycles)) return;
    h.write(KN_REG_SCRUB_CTRL, kInterval);
    h.bench().wait(200);

    const uint32_t found = h.read(KN_COUNTER_REG(kn::kCntEccCorrected)) - corrected;
    if (found != shots.size()) {
      h.fail("ECC_CORRECTED grew by " + number(found) + " in two passes for " + number(shots.size()) + " errors");
    }
    for (const Injection &shot : shots) {
      auto door = h.ram(shot.ram);
      if (door && door->row(shot.row, uint32_t(shot.saved.size())) != shot.saved) {
        h.fail(shot.ram + " row " + number(shot.row) + " not rewritten");
      }
    }
    std::map<unsigned, unsigned> logged;
    for (const LogEntry &entry : h.pop_log()) {
      if (entry.code() != KN_EV_ECC_CORR) {
        h.fail("unexpected log entry code " + number(entry.code()) + " unit " + number(entry.unit()));
        continue;
      }
      logged[entry.unit()]++;
    }
    for (const auto &[unit, count] : per_unit) {
      if (logged[unit] != count) {
        h.fail("unit " + number(unit) + " logged " + number(logged[unit]) + " corrected errors, " + number(count) + " planted");
      }
    }
    if (h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)) != uncorrected) h.fail("ECC_UNCORRECTED grew");

    // A double-bit error in a free cell row, planted just after a pass ends so that exactly
    // one pass reads it
    if (mode != ScrubMode::kCacheRows) {
      passes = h.read(KN_COUNTER_REG(kn::kCntScrubPasses));
      auto cells = h.ram("u_pbuf.u_cells.u_row_ram");
      if (!cells) return;
      constexpr uint32_t kRow = 1500;
      const auto saved = cells->row(kRow, cells->tile_width());
      h.write(KN_REG_IRQ_CAUSE, KN_BIT(KN_IRQ_ECC_UNCORR));
      h.write(KN_REG_SCRUB_CTRL, kScrubEnable | kInterval);
      if (!wait_passes(h, passes + 1, 2 * kPassCycles)) return;
      cells->flip(kRow, codeword_bit(5, 3));
      cells->flip(kRow, codeword_bit(5, 40));
      h.note("flipped 2 bits of cell row " + number(kRow));
      if (!wait_passes(h, passes + 2, 2 * kPassCycles)) return;
      h.write(KN_REG_SCRUB_CTRL, kInterval);
      const uint32_t bad = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)) - uncorrected;
      if (bad != 1) h.fail("ECC_UNCORRECTED grew by " + number(bad) + " in the pass that read the double-bit error");
      unsigned events = 0;
      for (const LogEntry &entry : h.pop_log()) {
        if (entry.code() == KN_EV_ECC_UNCORR && entry.unit() == KN_UNIT_PBUF && entry.word[2] == kRow) events++;
        else h.fail("unexpected log entry code " + number(entry.code()) + " unit " + number(entry.unit()) +
                    " row " + number(entry.word[2]));
      }
      if (events != 1) h.fail(number(events) + " uncorrectable events of cell row " + number(kRow) + " logged, expected one");
      if (!(h.read(KN_REG_IRQ_CAUSE) & KN_BIT(KN_IRQ_ECC_UNCORR))) h.fail("IRQ_CAUSE bit 1 not set by the double-bit error");
      for (uint32_t bit = 0; bit < saved.size(); bit++) cells->set(kRow, bit, saved[bit]);
      h.write(KN_REG_IRQ_CAUSE, 0xffffffffu);
    }

    const uint32_t total = h.read(KN_COUNTER_REG(kn::kCntScrubPasses));
    h.note("SCRUB_PASSES " + number(total));
    if (total < passes + 2) h.fail("SCRUB_PASSES is " + number(total) + ", below the passes waited for");
    run.board().expect_counter(kn::kCntEccCorrected, h.read(KN_COUNTER_REG(kn::kCntEccCorrected)));
    run.board().expect_counter(kn::kCntEccUncorrected, h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)));
  };
  return h.finish(summary);
}

ExtraRun age_run(const std::string &name, bool (*body)(Harness &, std::string *)) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            return run_case(options, argc, argv, summary, body);
          }};
}

const ExtraRunAdder adder({
    age_run("age_expire", age_expire),
    {"age_tcp_states", false, age_tcp_states},
    age_run("age_discard_evicted", age_discard_evicted),
    age_run("age_race", age_race),
    age_run("age_disable", age_disable),
    age_run("scrub_arrays", [](Harness &h, std::string *summary) {
      return scrub_case(h, summary, ScrubMode::kArrays, "scrub_arrays");
    }),
    age_run("scrub_fresh", [](Harness &h, std::string *summary) {
      return scrub_case(h, summary, ScrubMode::kFresh, "scrub_fresh");
    }),
    age_run("scrub_cache_rows", [](Harness &h, std::string *summary) {
      return scrub_case(h, summary, ScrubMode::kCacheRows, "scrub_cache_rows");
    }),
});

}  // namespace

}  // namespace age
}  // namespace systb
}  // namespace kn
