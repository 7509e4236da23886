// Recovery cases of the system test
#include "kn_sys_recovery.h"

#include <algorithm>
#include <cstdio>
#include <random>

#include "kn_image.h"
#include "kn_native.h"
#include "kn_regs.h"
#include "kn_sys_perf.h"

extern "C" {
extern const kn_entry_fn kn_dispatch_recovery[16];
}

namespace kn {
namespace systb {
namespace recovery {

namespace {

constexpr unsigned kOkay = 0;
constexpr unsigned kFaultWatchdog = 1;
constexpr unsigned kTtlOffset = 22;
constexpr uint32_t kIrqErrors = KN_BIT(KN_IRQ_ECC_UNCORR) | KN_BIT(KN_IRQ_PARITY) |
                                KN_BIT(KN_IRQ_THREAD_FAULT) | KN_BIT(KN_IRQ_AXI_ERROR);

bool is_ipv4(const std::vector<uint8_t> &frame) {
  return frame.size() > kTtlOffset && frame[12] == 0x08 && frame[13] == 0x00;
}

unsigned ttl_of(const std::vector<uint8_t> &frame) { return is_ipv4(frame) ? frame[kTtlOffset] : 0; }

}  // namespace

// Pool

bool Pool::load(const Options &options, std::string *error) {
  frames_ = read_frames(options.cases + "/recovery_pool.pcap", error);
  if (frames_.empty() || frames_.size() % kKinds != 0) {
    if (error->empty()) *error = "recovery_pool.pcap holds no whole set of flows";
    return false;
  }

  // Mates have a SYN and an ACK only, so their other kinds repeat the ACK
  const Frames mates = read_frames(options.cases + "/recovery_mates.pcap", error);
  if (mates.empty() || mates.size() % 2 != 0) {
    if (error->empty()) *error = "recovery_mates.pcap holds no whole set of flows";
    return false;
  }
  base_flows_ = unsigned(frames_.size() / kKinds);
  for (size_t i = 0; i < mates.size(); i += 2) {
    for (unsigned kind = 0; kind < kKinds; kind++) frames_.push_back(mates[i + (kind == kSyn ? 0 : 1)]);
  }
  SysCase item;
  const kn::RefModel scratch(kn::sys::case_config(item, {}));
  for (unsigned index = 0; index < frames_.size() / kKinds; index++) {
    Flow flow;
    flow.index = index;
    if (!scratch.key_of(frame(index, kAck), &flow.key, &flow.hash)) {
      *error = "pool flow " + std::to_string(index) + " has no flow key";
      return false;
    }
    flows_.push_back(flow);
  }
  return true;
}

std::vector<std::vector<unsigned>> Pool::by_set() const {
  std::vector<std::vector<unsigned>> sets(kSets);
  for (const Flow &flow : flows_) sets[flow.set()].push_back(flow.index);
  return sets;
}

std::vector<std::vector<unsigned>> Pool::by_bucket(unsigned log2) const {
  std::vector<std::vector<unsigned>> buckets(1u << log2);
  for (const Flow &flow : flows_) buckets[flow.bucket(log2)].push_back(flow.index);
  return buckets;
}

// Harness

Harness::Harness(const Options &options, int argc, char **argv)
    : options_(options), fw_root_(options.fw), entries_(kn_dispatch_recovery), argc_(argc), argv_(argv) {
  options_.fw = options.fw + "/recovery";
}

void Harness::use_program(const std::string &folder, const kn_entry_fn *entries) {
  options_.fw = fw_root_ + "/" + folder;
  entries_ = entries;
}

bool Harness::load_pool(std::string *summary) {
  std::string error;
  if (!pool_.load(options_, &error)) {
    std::printf("  FAIL %s\n", error.c_str());
    *summary = error;
    return false;
  }
  if (!kn::load_image(options_.fw + "/srtcm", &image_, &error)) {
    std::printf("  FAIL %s\n", error.c_str());
    *summary = error;
    return false;
  }
  return true;
}

SysCase Harness::base(const std::string &name) const {
  SysCase item;
  item.name = name;
  item.pcap = "recovery_pool.pcap";
  item.app = kn::App::kSrtcm;
  item.meter = {8192, 3000, 6000, false};
  item.bucket_log2 = 10;
  item.load = 0.3;
  return item;
}

CaseRun &Harness::begin(const SysCase &item, const Frames &frames) {
  context_ = make_context(argc_, argv_);
  bench_.reset(new Bench(context_.get()));
  bench_->reset(kResetCycles);

  // Count ECC events exactly: the scrubber would find injected rows on its own
  uint32_t response = bench_->write(KN_REG_SCRUB_CTRL, 0);
  if (response != kOkay) {
    std::printf("  note: SCRUB_CTRL write answered %u, so scrub keeps its reset setting\n", response);
  }
  write(KN_REG_IRQ_ENABLE, kIrqErrors);

  run_.reset(new CaseRun(*bench_, options_, item, frames, false));
  model().set_firmware(entries_);
  model().set_fault_rule([](const kn::RefPacket &packet) {
    return ttl_of(packet.frame) == kTtlHang ? kFaultWatchdog : 0u;
  });

  // Bring-up configures the meters of the first phase; later phases add their own
  configured_.clear();
  kn::RefModel dry(model().config());
  for (const auto &frame : frames) dry.receive(frame, 0, false);
  configured_ = dry.meters_used();
  bench_->on_tick = [this]() {
    if (bench_->top().irq) irq_seen_ = true;
    if (on_tick) on_tick();
  };
  return *run_;
}

bool Harness::finish(std::string *summary) {
  // Every free count is back at its reset value once the traffic has drained
  auto body = run_->after_traffic;
  run_->after_traffic = [this, body](CaseRun &run) {
    if (body) body(run);
    if (check_free) check_free_counts();
  };
  return run_->run(summary);
}

// Free counts of a drained block, from the register map. The parser keeps one context while
// it waits for a frame, so FREE_CONTEXTS reads one below its reset value.
void Harness::check_free_counts() {
  struct Count {
    const char *name;
    uint32_t address;
    uint32_t full;
  };
  const Count counts[] = {
      {"FREE_CELLS", KN_REG_FREE_CELLS, 2048},       {"FREE_CONTEXTS", KN_REG_FREE_CONTEXTS, 255},
      {"FREE_LOCKS", KN_REG_FREE_LOCKS, 256},        {"FREE_READ_SLOTS", KN_REG_FREE_READ_SLOTS, 128},
      {"FREE_THREADS", KN_REG_FREE_THREADS, 64},     {"FREE_ORDER_SLOTS", KN_REG_FREE_ORDER_SLOTS, 512},
  };
  // Wait for the block to drain, since the last retire can still hold its context and lock
  // when its output has left
  if (!kn::sys::poll(*bench_, KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED), KN_BIT(KN_STATUS_DRAINED), 400, 50)) {
    note("STATUS.DRAINED not set within 20,000 cycles, free counts read anyway");
  }
  std::string seen;
  bool all = true;
  for (const Count &count : counts) {
    const uint32_t value = read(count.address);
    seen += std::string(seen.empty() ? "" : ", ") + count.name + " " + std::to_string(value);
    if (value != count.full) {
      fail(std::string(count.name) + " reads " + std::to_string(value) + " after the traffic drained, expected " +
           std::to_string(count.full));
      all = false;
    }
  }
  note(std::string(all ? "every free count is as a drained block reads: " : "free counts after the drain: ") + seen);
}

void Harness::note(const std::string &text) {
  std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_->cycle()), text.c_str());
}

void Harness::collect() {
  for (auto *sink : {&bench_->mac_sink(), &bench_->host_sink()}) {
    while (!sink->frames().empty()) {
      if (sink == &bench_->mac_sink()) run_->board().mac_frame(sink->frames().front());
      else run_->board().host_frame(sink->frames().front());
      sink->frames().pop_front();
      last_progress_ = bench_->cycle();
    }
  }
}

void Harness::settle() {
  last_progress_ = bench_->cycle();
  while (true) {
    bench_->tick();
    collect();
    const bool idle = bench_->mac_source().idle() && bench_->host_source().idle();
    if (idle && run_->board().outstanding() == 0) break;
    if (bench_->cycle() - last_progress_ > kStallLimit) {
      fail("no output for " + std::to_string(kStallLimit) + " cycles with " +
           std::to_string(run_->board().outstanding()) + " outputs outstanding");
      break;
    }
  }
  for (unsigned i = 0; i < 400; i++) {
    bench_->tick();
    collect();
  }
}

void Harness::send(const Frames &frames, double load) {
  configure_meters(frames);
  const auto starts = kn::sys::pace(frames, load, bench_->cycle() + 16);
  for (size_t i = 0; i < frames.size(); i++) bench_->mac_source().push({frames[i], 0, false}, starts[i]);
  note("sending " + std::to_string(frames.size()) + " more frames");
  settle();
}

uint32_t Harness::read(uint32_t address) {
  uint32_t value = 0;
  if (bench_->read(address, &value) != kOkay) {
    char text[64];
    std::snprintf(text, sizeof text, "read of 0x%05x not answered OKAY", address);
    if (run_) fail(text);
    else std::printf("  FAIL %s\n", text);
  }
  return value;
}

void Harness::write(uint32_t address, uint32_t value) {
  if (bench_->write(address, value) != kOkay) {
    char text[64];
    std::snprintf(text, sizeof text, "write of 0x%05x not answered OKAY", address);
    if (run_) fail(text);
    else std::printf("  FAIL %s\n", text);
  }
}

std::vector<LogEntry> Harness::pop_log() {
  std::vector<LogEntry> entries;
  const uint32_t count = read(KN_REG_LOG_COUNT);
  for (uint32_t i = 0; i < count; i++) {
    LogEntry entry;
    for (unsigned w = 0; w < 4; w++) entry.word[w] = read(KN_LOG_DATA_REG(w));
    kn::systb::cover_log_entry(entry.word[0]);
    write(KN_REG_LOG_POP, 1);
    entries.push_back(entry);
  }
  return entries;
}

void Harness::configure_meters(const Frames &frames) {
  kn::RefModel dry(model().config());
  for (const auto &frame : frames) dry.receive(frame, 0, false);
  const kn::MeterConfig &meter = run_->item().meter;
  for (unsigned index : dry.meters_used()) {
    if (!configured_.insert(index).second) continue;
    const uint32_t command = KN_BIT(KN_MTR_CMD_WRITE) | (meter.aware ? KN_BIT(KN_MTR_CMD_AWARE) : 0);
    write(KN_REG_MTR_INDEX, index);
    write(KN_REG_MTR_CIR, meter.cir);
    write(KN_REG_MTR_CBS, meter.cbs);
    write(KN_REG_MTR_EBS, meter.ebs);
    write(KN_REG_MTR_CMD, command);
    if (!kn::sys::poll(*bench_, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
      fail("meter command " + std::to_string(index) + " stayed busy");
    }
    model().configure_meter(index, meter);
  }
}

std::unique_ptr<KnRamBackdoor> Harness::ram(const std::string &path) {
  const std::string instance = KnRamBackdoor::find(context_.get(), path);
  if (instance.empty()) {
    fail("no RAM model for " + path);
    return nullptr;
  }
  return std::unique_ptr<KnRamBackdoor>(new KnRamBackdoor(context_.get(), instance));
}

std::vector<uint32_t> Harness::changed_rows(KnRamBackdoor &door,
                                            const std::map<uint32_t, std::vector<bool>> &before) {
  std::vector<uint32_t> rows;
  for (const auto &[row, bits] : before) {
    if (door.row(row, uint32_t(bits.size())) != bits) rows.push_back(row);
  }
  return rows;
}

int Harness::find_cell(KnRamBackdoor &rows, const std::vector<uint8_t> &frame, size_t offset) {
  const uint32_t depth = rows.tile_depth();
  for (uint32_t row = 0; row < depth; row++) {
    bool same = true;
    for (unsigned word = 0; word < 7 && same; word++) {
      for (unsigned bit = 0; bit < 64 && same; bit++) {
        const size_t byte = offset + 8 * word + bit / 8;
        const bool want = byte < frame.size() && ((frame[byte] >> (bit % 8)) & 1);
        same = rows.get(row, codeword_bit(word, bit)) == want;
      }
    }
    if (same) return int(row);
  }
  return -1;
}

void Harness::preload(const Frames &frames) {
  const uint32_t state[4] = {2, 0, 0, 0};
  std::set<uint64_t> lines;
  for (const auto &frame : frames) {
    Key key{};
    uint64_t hash = 0;
    if (!model().key_of(frame, &key, &hash) || model().find_entry(key) >= 0) continue;
    model().preload(frame, state, 2);
    const int entry = model().find_entry(key);
    if (entry < 0) continue;
    lines.insert(model().entry_address(uint32_t(entry)));
    lines.insert(model().bucket_address(uint32_t(entry) / 8));
  }
  for (uint64_t address : lines) {
    kn::sys::LineBytes bytes;
    const auto &line = model().table().at(address);
    std::copy(line.begin(), line.end(), bytes.begin());
    bench_->dram().write_line(address, bytes);
  }
}

uint32_t Harness::meter_word() const {
  for (uint32_t i = 0; i < image_.imem.size(); i++) {
    const uint32_t word = image_.imem[i];
    if ((word & 0x7f) == 0x0b && ((word >> 12) & 7) == 1) return i;
  }
  return 0;
}

namespace {

constexpr unsigned kRespSlverr = kn::sys::kRespSlverr;
constexpr unsigned kRespDecerr = kn::sys::kRespDecerr;

// Flows of the fullest cache sets, at least count in one set
std::vector<unsigned> set_flows(const Pool &pool, unsigned count, unsigned rank = 0) {
  auto sets = pool.by_set();
  std::sort(sets.begin(), sets.end(), [](const auto &a, const auto &b) { return a.size() > b.size(); });
  if (rank >= sets.size() || sets[rank].size() < count) {
    std::printf("  the fullest cache sets hold %zu, %zu and %zu pool flows\n", sets[0].size(), sets[1].size(),
                sets[2].size());
    return {};
  }
  return std::vector<unsigned>(sets[rank].begin(), sets[rank].begin() + count);
}

// Flows that have a bucket of their own among the first candidates
std::vector<unsigned> lone_bucket_flows(const Pool &pool, unsigned log2, unsigned count, unsigned first) {
  const auto buckets = pool.by_bucket(log2);
  std::vector<unsigned> chosen;
  for (unsigned index = first; index < pool.flows() && chosen.size() < count; index++) {
    const unsigned bucket = pool.flow(index).bucket(log2);
    unsigned users = 0;
    for (unsigned other : buckets[bucket]) users += other >= first && other < first + 4 * count;
    if (users == 1) chosen.push_back(index);
  }
  return chosen;
}

Frames frames_of(const Pool &pool, const std::vector<std::pair<unsigned, Kind>> &list) {
  Frames frames;
  for (const auto &[flow, kind] : list) frames.push_back(pool.frame(flow, kind));
  return frames;
}

// Log entries of one code, failing on entries of codes that the case does not expect
std::vector<LogEntry> entries_of(Harness &h, const std::vector<LogEntry> &log, unsigned code,
                                 const std::set<unsigned> &allowed) {
  std::vector<LogEntry> selected;
  for (const LogEntry &entry : log) {
    if (entry.code() == code) selected.push_back(entry);
    else if (!allowed.count(entry.code())) {
      char text[96];
      std::snprintf(text, sizeof text, "unexpected log entry code %u unit %u (0x%08x 0x%08x)", entry.code(),
                    entry.unit(), entry.word[0], entry.word[1]);
      h.fail(text);
    }
  }
  return selected;
}

// Interrupt cause bit set, then cleared by writing one
void check_cause(Harness &h, unsigned bit, const std::string &what) {
  const uint32_t cause = h.read(KN_REG_IRQ_CAUSE);
  if (!(cause & KN_BIT(bit))) h.fail("IRQ_CAUSE bit " + std::to_string(bit) + " (" + what + ") not set");
  if (!h.irq_seen()) h.fail("irq never rose with " + what + " enabled");
  h.write(KN_REG_IRQ_CAUSE, cause);
}

// Data row of a flow's cache line, found as the only row of its set that its install changed
struct LineRow {
  std::map<uint32_t, std::vector<bool>> before;
  int row = -1;
};

void snapshot_set(KnRamBackdoor &data, unsigned set, LineRow *line) {
  for (unsigned way = 0; way < kWays; way++) {
    const uint32_t row = set * kWays + way;
    line->before[row] = data.row(row, data.tile_width());
  }
}

bool locate_line(Harness &h, KnRamBackdoor &data, LineRow *line, const std::string &flow) {
  const auto rows = h.changed_rows(data, line->before);
  if (rows.size() != 1) {
    h.fail("cannot tell the cache line of " + flow + ": " + std::to_string(rows.size()) + " rows of its set changed");
    return false;
  }
  line->row = int(rows[0]);
  h.note(flow + " is in cache line " + std::to_string(line->row));
  return true;
}

// Answers from the meter journal count in METER_OPS like charged operations, and the model
// charges each call once, so a reissue adds up to one count per call of each reissued packet.
// An engine holds four packets, each with at most KN_METER_CALLS journaled calls.
void accept_journal_answers(Harness &h, unsigned engines) {
  const uint32_t seen = h.read(KN_COUNTER_REG(kn::kCntMeterOps));
  const uint64_t charged = h.model().counters()[kn::kCntMeterOps];
  const uint64_t most = uint64_t(engines) * 4 * kMeterCalls;
  if (seen < charged || seen - charged > most) {
    h.fail("METER_OPS is " + std::to_string(seen) + " for " + std::to_string(charged) + " calls, beyond " +
           std::to_string(most) + " journaled answers");
    return;
  }
  h.note(std::to_string(seen - charged) + " meter calls answered from the journal");
  for (uint64_t i = charged; i < seen; i++) h.model().count_event(kn::kCntMeterOps);
}

// Watchdog kill of a thread whose flow's line is dirty: the lock passes on, the state is
// left as before the packet, the packet is punted with reason 0x81
bool watchdog_dirty(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::vector<std::pair<unsigned, Kind>> list;
  const unsigned targets[] = {0, 1, 2, 3};
  for (unsigned flow : targets) list.push_back({flow, kSyn});
  for (unsigned flow : targets) list.push_back({flow, kAck});
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned flow : targets) {
      list.push_back({flow, round == 1 ? kHang : kAck});
      list.push_back({flow, kAck});
      list.push_back({10 + flow, round ? kAck : kSyn});
    }
  }
  SysCase item = h.base("rec_watchdog_dirty");
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    const auto log = h.pop_log();
    const auto faults = entries_of(h, log, KN_EV_THREAD_FAULT, {});
    std::set<unsigned> want;
    for (const auto &packet : h.model().packets()) {
      if (packet.retire.fault == kFaultWatchdog) want.insert(packet.seq);
    }
    std::set<unsigned> seen;
    for (const auto &entry : faults) {
      seen.insert(entry.seq());
      if (entry.unit() != KN_UNIT_ENG) h.fail("thread fault logged with unit " + std::to_string(entry.unit()));
    }
    auto list_of = [](const std::set<unsigned> &values) {
      std::string text;
      for (unsigned value : values) text += (text.empty() ? "" : " ") + std::to_string(value);
      return text;
    };
    if (faults.size() != want.size()) {
      h.fail(std::to_string(faults.size()) + " thread faults logged for " + std::to_string(want.size()) +
             " killed packets");
    } else if (seen != want) {
      h.fail("thread faults logged with sequence numbers " + list_of(seen) + ", killed packets have " +
             list_of(want));
    }
    check_cause(h, KN_IRQ_THREAD_FAULT, "thread fault");
  };
  return h.finish(summary);
}

// Double-bit error in a dirty cache line, in the state words or in the key: the flow reads
// POISONED until a SYN relearns it, and the other flows of the set are unaffected
bool data_uncorrectable(Harness &h, std::string *summary, unsigned codeword, const std::string &name) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 3);
  if (flows.empty()) {
    *summary = "no set with three flows in the pool";
    return false;
  }
  const unsigned f = flows[0];
  const unsigned g = flows[1];
  const unsigned k = flows[2];
  SysCase item = h.base(name);
  CaseRun &run = h.begin(item, frames_of(pool, {{f, kSyn}, {f, kAck}}));
  auto data = h.ram("u_fsc.u_data");
  LineRow line;
  if (data) snapshot_set(*data, pool.flow(f).set(), &line);
  run.after_traffic = [&](CaseRun &) {
    if (!data || !locate_line(h, *data, &line, "flow F")) return;
    h.send(frames_of(pool, {{g, kSyn}, {g, kAck}, {k, kSyn}, {k, kAck}}), 0.3);

    // Two bits of one codeword of F's dirty line
    data->flip(uint32_t(line.row), codeword_bit(codeword, 3));
    data->flip(uint32_t(line.row), codeword_bit(codeword, 17));
    h.model().poison(pool.flow(f).key, false);
    h.note("two bits flipped in F's line");
    h.send(frames_of(pool, {{f, kAck}, {g, kAck}, {k, kAck}, {f, kSyn}, {f, kAck}, {g, kAck}}), 0.1);

    // The specification does not say whether every read of the bad line counts again
    const uint32_t uncorrected = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected));
    if (uncorrected < 1) h.fail("ECC_UNCORRECTED is 0 after a double-bit data error");
    h.note("ECC_UNCORRECTED is " + std::to_string(uncorrected));
    run.board().expect_counter(kn::kCntEccUncorrected, uncorrected);
    const auto log = h.pop_log();
    const auto events = entries_of(h, log, KN_EV_ECC_UNCORR, {KN_EV_POISON_WRITE});
    if (events.empty()) h.fail("no uncorrectable ECC event logged");
    for (const auto &entry : events) {
      if (entry.unit() != KN_UNIT_FSC) h.fail("ECC event logged with unit " + std::to_string(entry.unit()));
    }
    check_cause(h, KN_IRQ_ECC_UNCORR, "uncorrectable ECC");
  };
  return h.finish(summary);
}

// Double-bit error in the tag of a dirty line: the key is taken from the line's data, the
// entry is written to DRAM poisoned, and the flow reads POISONED until relearned
bool tag_uncorrectable(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 2);
  if (flows.empty()) {
    *summary = "no set with two flows in the pool";
    return false;
  }
  const unsigned f = flows[0];
  const unsigned g = flows[1];
  SysCase item = h.base("rec_tag_uncorrectable");
  CaseRun &run = h.begin(item, frames_of(pool, {{f, kSyn}, {f, kAck}}));
  auto data = h.ram("u_fsc.u_data");
  auto tags = h.ram("u_fsc.u_tags");
  LineRow line;
  if (data) snapshot_set(*data, pool.flow(f).set(), &line);
  run.after_traffic = [&](CaseRun &) {
    if (!data || !tags || !locate_line(h, *data, &line, "flow F")) return;
    if (tags->tile_width() < kWays * kTagCodeword) {
      h.fail("tag row is " + std::to_string(tags->tile_width()) + " bits, not eight 72-bit codewords");
      return;
    }
    h.send(frames_of(pool, {{g, kSyn}, {g, kAck}}), 0.3);

    // Two bits of F's way in the tag row
    const unsigned way = unsigned(line.row) % kWays;
    tags->flip(pool.flow(f).set(), way * kTagCodeword + 5);
    tags->flip(pool.flow(f).set(), way * kTagCodeword + 30);
    h.model().poison(pool.flow(f).key, true);
    h.note("two bits flipped in the tag of F's way " + std::to_string(way));
    h.send(frames_of(pool, {{g, kAck}, {f, kAck}, {f, kAck}, {f, kSyn}, {f, kAck}, {g, kAck}}), 0.1);

    const uint32_t uncorrected = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected));
    if (uncorrected < 1) h.fail("ECC_UNCORRECTED is 0 after a double-bit tag error");
    run.board().expect_counter(kn::kCntEccUncorrected, uncorrected);
    const auto log = h.pop_log();
    if (entries_of(h, log, KN_EV_ECC_UNCORR, {KN_EV_POISON_WRITE}).empty()) {
      h.fail("no uncorrectable ECC event logged");
    }
    check_cause(h, KN_IRQ_ECC_UNCORR, "uncorrectable ECC");
  };
  return h.finish(summary);
}

// imem parity error on an engine with packets in flight: the engine is quarantined, its
// packets run again in order with their first meter colors, and a reload returns it
bool parity_reissue(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kEngine = 5;
  constexpr unsigned kFlows = 96;
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow = 0; flow < kFlows; flow++) list.push_back({100 + flow, kSyn});
  for (unsigned round = 0; round < 4; round++) {
    for (unsigned flow = 0; flow < kFlows; flow++) list.push_back({100 + flow, kAck});
  }
  SysCase item = h.base("rec_parity_reissue");
  item.load = 0.5;

  // A small committed burst and almost no refill, so that a meter charged twice changes the
  // colors of later packets as well as its tokens
  item.meter = {16, 300, 300, false};
  CaseRun &run = h.begin(item, frames_of(pool, list));
  const uint32_t word = h.meter_word() + 1;
  if (word == 1) {
    *summary = "no meter instruction in the recovery firmware";
    return false;
  }
  auto imem = h.ram("g_engine[" + std::to_string(kEngine) + "].u_eng.u_imem");
  bool injected = false;
  h.on_tick = [&]() {
    if (injected || !imem || h.bench().mac_source().frames_sent() < 2 * kFlows) return;
    imem->flip(word, 0);
    injected = true;
    h.note("imem word " + std::to_string(word) + " of engine " + std::to_string(kEngine) + " flipped");
  };
  run.after_traffic = [&](CaseRun &) {
    if (!injected) {
      h.fail("parity error not injected");
      return;
    }
    h.on_tick = nullptr;
    const uint32_t failed = h.read(KN_REG_ENG_FAILED);
    const uint32_t quarantine = h.read(KN_REG_QUARANTINE);
    if (failed != KN_BIT(kEngine)) h.fail("ENG_FAILED is " + std::to_string(failed) + ", expected engine 5 alone");
    if (quarantine != KN_BIT(kEngine)) h.fail("QUARANTINE is " + std::to_string(quarantine) + ", expected engine 5 alone");
    // Every thread of the engine that fetched the bad word before the quarantine reports it
    const auto log = h.pop_log();
    const auto events = entries_of(h, log, KN_EV_PARITY, {});
    const uint32_t parity = h.read(KN_COUNTER_REG(kn::kCntParity));
    if (events.empty() || parity != events.size()) {
      h.fail("PARITY is " + std::to_string(parity) + " with " + std::to_string(events.size()) + " parity events logged");
    }
    run.board().expect_counter(kn::kCntParity, parity);
    for (uint32_t i = 0; i < parity; i++) h.model().count_event(kn::kCntParity);
    for (const auto &entry : events) {
      if (entry.engine() != kEngine) h.fail("parity event logged for engine " + std::to_string(entry.engine()));
    }
    check_cause(h, KN_IRQ_PARITY, "parity");
    accept_journal_answers(h, 1);

    // Reload the engine alone, release it and run traffic on it only
    for (uint32_t i = 0; i < h.image().imem.size(); i++) h.write(KN_IMEM_ADDR(kEngine, 4 * i), h.image().imem[i]);
    h.write(KN_REG_ENG_FAILED, KN_BIT(kEngine));
    if (h.read(KN_REG_ENG_FAILED) != 0) h.fail("ENG_FAILED not cleared by writing one");
    h.write(KN_REG_QUARANTINE, KN_QUARANTINE_RESET & ~KN_BIT(kEngine));
    h.note("engine 5 reloaded and alone in service");
    Frames again;
    for (unsigned flow = 0; flow < kFlows; flow += 3) again.push_back(pool.frame(100 + flow, kAck));
    h.send(again, 0.3);
    h.write(KN_REG_QUARANTINE, 0);
  };
  return h.finish(summary);
}

// SLVERR and DECERR on a bucket read and on an entry read: that lookup alone fails, and the
// next packet of the flow looks up again
bool dram_read_error(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 12;
  const auto flows = lone_bucket_flows(pool, kLog2, 16, 200);
  if (flows.size() < 16) {
    *summary = "not enough flows with buckets of their own";
    return false;
  }
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned flow : flows) list.push_back({flow, kAck});
  }
  SysCase item = h.base("rec_dram_read_error");
  item.bucket_log2 = kLog2;
  item.preload = true;
  const Frames frames = frames_of(pool, list);
  CaseRun &run = h.begin(item, frames);

  // Entry lines as the preload places them
  kn::RefModel scratch(kn::sys::case_config(item, frames));
  const uint32_t state[4] = {2, 0, 0, 0};
  for (const auto &frame : frames) scratch.preload(frame, state, 2);
  auto &errors = h.bench().dram().config();
  const unsigned responses[4] = {kRespSlverr, kRespDecerr, kRespSlverr, kRespDecerr};
  for (unsigned i = 0; i < 4; i++) {
    const Flow &flow = pool.flow(flows[i]);
    const int entry = scratch.find_entry(flow.key);
    const uint64_t line = i < 2 ? scratch.bucket_address(flow.bucket(kLog2)) : scratch.entry_address(uint32_t(entry));
    errors.read_errors_next[line].push_back(responses[i]);
    h.model().fail_next_lookup(flow.key);
  }
  run.after_traffic = [&](CaseRun &) {
    const auto &events = h.bench().dram().error_events();
    if (events.size() != 4) h.fail(std::to_string(events.size()) + " DRAM error responses taken, expected 4");
    const auto log = h.pop_log();
    const auto reads = entries_of(h, log, KN_EV_AXI_RD_ERR, {});
    if (reads.size() != 4) h.fail(std::to_string(reads.size()) + " read errors logged, expected 4");
    check_cause(h, KN_IRQ_AXI_ERROR, "DRAM error");
  };
  return h.finish(summary);
}

// SLVERR on the write-back of a dirty line: the flow reads POISONED until relearned, and
// the error is logged
bool dram_write_error(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 17);
  if (flows.empty()) {
    *summary = "no set with 17 flows in the pool";
    return false;
  }
  const unsigned f = flows[0];
  std::vector<std::pair<unsigned, Kind>> list = {{f, kAck}, {f, kAck}};
  SysCase item = h.base("rec_dram_write_error");
  item.bucket_log2 = 12;
  item.preload = true;
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    const int entry = h.model().find_entry(pool.flow(f).key);
    const uint64_t line = h.model().entry_address(uint32_t(entry));
    h.bench().dram().config().write_errors_next[line].push_back(kRespSlverr);

    // Evict F: sixteen set-mates that the table holds, each looked up once, all misses
    std::vector<std::pair<unsigned, Kind>> mates;
    for (size_t i = 1; i < flows.size(); i++) mates.push_back({flows[i], kAck});
    h.preload(frames_of(pool, mates));
    h.send(frames_of(pool, mates), 0.2);
    bool failed = false;
    for (unsigned i = 0; i < 40000 && !failed; i++) {
      h.bench().tick();
      for (const auto &event : h.bench().dram().error_events()) failed |= event.write && event.address == line;
    }
    if (!failed) {
      h.fail("F's line was never written back, so the write error was not injected");
      return;
    }
    h.model().poison(pool.flow(f).key, true);
    h.note("write-back of F answered SLVERR");
    h.bench().wait(3000);
    h.send(frames_of(pool, {{f, kAck}, {f, kAck}, {f, kSyn}, {f, kAck}}), 0.1);

    const auto log = h.pop_log();
    if (entries_of(h, log, KN_EV_AXI_WR_ERR, {KN_EV_POISON_WRITE}).size() != 1) {
      h.fail("the write error is not logged once");
    }
    check_cause(h, KN_IRQ_AXI_ERROR, "DRAM error");
  };
  return h.finish(summary);
}

// Read a counter and check how much it grew since the last look
class CounterWatch {
 public:
  CounterWatch(Harness &h, unsigned index) : h_(h), index_(index) { last_ = h.read(KN_COUNTER_REG(index)); }
  void expect(uint32_t growth, const std::string &what) {
    const uint32_t now = h_.read(KN_COUNTER_REG(index_));
    if (now - last_ != growth) {
      h_.fail(what + ": " + kn::counter_name(index_) + " grew by " + std::to_string(now - last_) + ", expected " +
              std::to_string(growth));
    }
    last_ = now;
  }
  uint32_t value() const { return last_; }

 private:
  Harness &h_;
  unsigned index_;
  uint32_t last_ = 0;
};

// One logged ECC event of the unit, and no other entry
LogEntry expect_ecc_log(Harness &h, unsigned code, unsigned unit, const std::string &what) {
  const auto log = h.pop_log();
  const auto events = entries_of(h, log, code, {});
  if (events.size() != 1 || events[0].unit() != unit) {
    h.fail(what + ": " + std::to_string(events.size()) + " ECC events logged, expected one from unit " +
           std::to_string(unit));
  }
  return events.empty() ? LogEntry{} : events[0];
}

void expect_row(Harness &h, KnRamBackdoor &door, uint32_t row, const std::vector<bool> &saved,
                const std::string &what) {
  if (door.row(row, uint32_t(saved.size())) != saved) h.fail(what + ": row " + std::to_string(row) + " not rewritten");
}

// Send one frame and flip bits of the packet buffer row that holds the given part of it,
// after receive has written it and before transmit reads it
struct CellInjection {
  unsigned offset = 0;
  std::vector<uint32_t> bits;
  std::string ram = "u_pbuf.u_cells.u_row_ram";
  bool link = false;
  bool abort = false;
  int row = -1;
  std::vector<bool> saved;
  uint64_t packet = 0;
};

void send_with_cell_error(Harness &h, const std::vector<uint8_t> &frame, CellInjection *injection) {
  auto rows = h.ram("u_pbuf.u_cells.u_row_ram");
  auto target = injection->link ? h.ram(injection->ram) : nullptr;
  if (!rows || (injection->link && !target)) return;
  KnRamBackdoor &door = injection->link ? *target : *rows;
  const uint64_t before = h.bench().mac_source().frames_sent();
  uint64_t sent_at = 0;
  h.on_tick = [&]() {
    if (injection->row >= 0 || h.bench().mac_source().frames_sent() <= before) return;
    if (!sent_at) sent_at = h.bench().cycle();
    if (h.bench().cycle() < sent_at + 8) return;
    injection->row = h.find_cell(*rows, frame, injection->offset);
    if (injection->row < 0) {
      if (h.bench().cycle() > sent_at + 40) {
        h.fail("cell of the injected frame not found in the packet buffer");
        injection->row = 1 << 30;
      }
      return;
    }
    injection->saved = door.row(uint32_t(injection->row), door.tile_width());
    for (uint32_t bit : injection->bits) door.flip(uint32_t(injection->row), bit);
    injection->packet = h.model().packets().back().index;
    if (injection->abort && !h.run().board().expect_aborted(injection->packet)) {
      h.fail("the injected frame's output has already been seen");
    }
    h.note("flipped " + std::to_string(injection->bits.size()) + " bits of " + injection->ram + " row " +
           std::to_string(injection->row));
  };
  h.send({frame}, 0.3);
  h.on_tick = nullptr;
}

// Single-bit errors in the packet buffer: cell row, link with the row, walk link, free list
bool ecc_pbuf(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow = 300; flow < 310; flow++) list.push_back({flow, kSyn});
  for (unsigned flow = 300; flow < 310; flow++) list.push_back({flow, kAck});
  SysCase item = h.base("rec_ecc_pbuf");
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    CounterWatch corrected(h, kn::kCntEccCorrected);
    auto rows = h.ram("u_pbuf.u_cells.u_row_ram");
    if (!rows) return;

    // Cell row, read by transmit and rewritten
    CellInjection cell;
    cell.bits = {codeword_bit(2, 9)};
    send_with_cell_error(h, pool.frame(300, kLong), &cell);
    corrected.expect(1, "cell row");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_PBUF, "cell row");
    if (cell.row >= 0 && cell.row < (1 << 30)) expect_row(h, *rows, uint32_t(cell.row), cell.saved, "cell row");

    // Link read with the head cell, rewritten with the row
    CellInjection link;
    link.bits = {0};
    link.link = true;
    send_with_cell_error(h, pool.frame(301, kLong), &link);
    corrected.expect(1, "cell link");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_PBUF, "cell link");
    if (link.row >= 0 && link.row < (1 << 30)) {
      auto door = h.ram(link.ram);
      if (door) expect_row(h, *door, uint32_t(link.row), link.saved, "cell link");
    }

    // Walk link, read when the frame's cells are freed
    CellInjection walk;
    walk.bits = {1};
    walk.link = true;
    walk.ram = "u_pbuf.u_free.u_link_ram";
    send_with_cell_error(h, pool.frame(302, kLong), &walk);
    corrected.expect(1, "walk link");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_PBUF, "walk link");

    // Free list entry a few cells ahead of allocation; the four-cell allocation buffer is
    // full, so the next entry read is the allocated count plus four
    auto list_ram = h.ram("u_pbuf.u_free.u_list_ram");
    if (!list_ram) return;
    uint64_t cells = 0;
    for (const auto &packet : h.model().packets()) cells += (packet.frame.size() + 127) / 128;
    const uint32_t entry = uint32_t((cells + 4 + 6) % list_ram->tile_depth());
    list_ram->flip(entry, 2);
    h.note("flipped a bit of free list entry " + std::to_string(entry));
    // Enough cells that the frees pass the flipped row again before the end
    Frames more;
    for (unsigned round = 0; round < 3; round++) {
      for (unsigned flow = 300; flow < 310; flow++) more.push_back(pool.frame(flow, kAck));
    }
    h.send(more, 0.3);
    corrected.expect(1, "free list");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_PBUF, "free list");
    run.board().expect_counter(kn::kCntEccCorrected, corrected.value());
  };
  return h.finish(summary);
}

// Single-bit errors in the cache: tag, data, class and stamp rows
bool ecc_cache(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 10, 1);
  if (flows.empty()) {
    *summary = "no set with 10 flows in the pool";
    return false;
  }
  const unsigned f = flows[0];
  const unsigned set = pool.flow(f).set();
  SysCase item = h.base("rec_ecc_cache");
  CaseRun &run = h.begin(item, frames_of(pool, {{f, kSyn}, {f, kAck}}));
  auto data = h.ram("u_fsc.u_data");
  LineRow line;
  if (data) snapshot_set(*data, set, &line);
  run.after_traffic = [&](CaseRun &) {
    auto tags = h.ram("u_fsc.u_tags");
    auto classes = h.ram("u_fsc.u_classes");
    auto stamps = h.ram("u_fsc.u_stamps");
    if (!data || !tags || !classes || !stamps || !locate_line(h, *data, &line, "flow F")) return;
    const uint32_t row = uint32_t(line.row);
    const unsigned way = row % kWays;
    CounterWatch corrected(h, kn::kCntEccCorrected);

    // Tag: corrected on the lookup and rewritten; the discard-marked ACK writes no line
    auto saved = tags->row(set, tags->tile_width());
    tags->flip(set, way * kTagCodeword + 3);
    h.send({pool.frame(f, kDiscard)}, 0.3);
    corrected.expect(1, "tag");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_FSC, "tag");
    expect_row(h, *tags, set, saved, "tag");

    // Data: corrected in the answer and rewritten
    saved = data->row(row, data->tile_width());
    data->flip(row, codeword_bit(1, 7));
    h.send({pool.frame(f, kDiscard)}, 0.3);
    corrected.expect(1, "data");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_FSC, "data");
    expect_row(h, *data, row, saved, "data");

    // Class: corrected on the hit, written again by the retire
    classes->flip(row, 0);
    h.send({pool.frame(f, kAck)}, 0.3);
    corrected.expect(1, "class");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_FSC, "class");

    // Stamp: read only when the line is evicted, so the set-mates push F out
    stamps->flip(row, 1);
    Frames mates;
    for (size_t i = 1; i < flows.size(); i++) mates.push_back(pool.frame(flows[i], kSyn));
    for (size_t i = 1; i < flows.size(); i++) mates.push_back(pool.frame(flows[i], kAck));
    h.send(mates, 0.2);
    corrected.expect(1, "stamp");
    expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_FSC, "stamp");
    run.board().expect_counter(kn::kCntEccCorrected, corrected.value());
  };
  return h.finish(summary);
}

// Single-bit error in a meter row: corrected by the operation, tokens exact
bool ecc_meter(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const unsigned f = 400;
  SysCase item = h.base("rec_ecc_meter");
  CaseRun &run = h.begin(item, frames_of(pool, {{f, kSyn}, {f, kAck}}));
  run.after_traffic = [&](CaseRun &) {
    // Meter m is row m mod 2048 of bank m / 2048
    const auto &used = h.model().meters_used();
    if (used.size() != 1) {
      h.fail("flow F did not use exactly one meter");
      return;
    }
    const uint32_t index = *used.begin();
    auto rows = h.ram("u_mtr.g_bank[" + std::to_string(index / kMeterBankRows) + "].u_rows");
    if (!rows) return;
    const uint32_t meter = index % kMeterBankRows;
    CounterWatch corrected(h, kn::kCntEccCorrected);
    // Word 0 holds the configuration, which the operations write back unchanged
    std::vector<bool> saved = rows->row(meter, rows->tile_width());
    saved.resize(72);
    rows->flip(meter, codeword_bit(0, 5));
    h.note("flipped a bit of meter " + std::to_string(index));
    h.send({pool.frame(f, kAck), pool.frame(f, kAck)}, 0.3);
    corrected.expect(1, "meter");
    expect_row(h, *rows, meter, saved, "meter configuration word");
    const LogEntry entry = expect_ecc_log(h, KN_EV_ECC_CORR, KN_UNIT_MTR, "meter");

    // The first of the two packets found the error, so the entry names its sequence number
    const auto &packets = h.model().packets();
    const unsigned seq = packets.size() >= 2 ? packets[packets.size() - 2].seq : 0;
    if (entry.seq() != seq) {
      h.fail("meter event logged with sequence number " + std::to_string(entry.seq()) + ", the packet has " +
             std::to_string(seq));
    } else {
      h.note("meter event names sequence number " + std::to_string(seq));
    }
    run.board().expect_counter(kn::kCntEccCorrected, corrected.value());
  };
  return h.finish(summary);
}

// Uncorrectable packet buffer error: the frame leaves with the error flag, is counted, and
// its cells are freed
bool pbuf_uncorrectable(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow = 332; flow < 364; flow++) list.push_back({flow, kSyn});
  SysCase item = h.base("rec_pbuf_uncorrectable");
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    CounterWatch uncorrected(h, kn::kCntEccUncorrected);
    const struct {
      unsigned flow;
      Kind kind;
      unsigned offset;
      const char *what;
    } shots[] = {{330, kAck, 0, "header cell"}, {331, kLong, 128, "body cell"}};
    for (const auto &shot : shots) {
      CellInjection cell;
      cell.offset = shot.offset;
      cell.bits = {codeword_bit(0, 3), codeword_bit(0, 40)};
      cell.abort = true;
      send_with_cell_error(h, pool.frame(shot.flow, shot.kind), &cell);
      uncorrected.expect(1, shot.what);
      const auto log = h.pop_log();
      const auto events = entries_of(h, log, KN_EV_ECC_UNCORR, {KN_EV_TX_ABORT});
      if (events.size() != 1) h.fail(std::string(shot.what) + ": uncorrectable event not logged once");
      h.model().count_event(kn::kCntTxAborted);
    }
    run.board().expect_counter(kn::kCntEccUncorrected, uncorrected.value());
    check_cause(h, KN_IRQ_ECC_UNCORR, "uncorrectable ECC");

    // Every cell comes back: more than a pass over the buffer runs without a receive drop
    Frames more;
    for (unsigned round = 0; round < 25; round++) {
      for (unsigned flow = 332; flow < 364; flow++) more.push_back(pool.frame(flow, kLong));
    }
    h.send(more, 0.3);
  };
  return h.finish(summary);
}

// Eight flows of one set hold their locks in hung threads while a new flow of the set is
// inserted: its fill is not installed, and its retire writes through
bool pinned_set(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 9, 3);
  if (flows.empty()) {
    *summary = "no set with 9 flows in the pool";
    return false;
  }
  const unsigned fresh = flows[8];
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned i = 0; i < 8; i++) list.push_back({flows[i], kSyn});
  for (unsigned i = 0; i < 8; i++) list.push_back({flows[i], kAck});
  SysCase item = h.base("rec_pinned_set");
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    std::vector<std::pair<unsigned, Kind>> phase;
    for (unsigned i = 0; i < 8; i++) phase.push_back({flows[i], kHang});
    phase.push_back({fresh, kSyn});
    phase.push_back({fresh, kAck});
    phase.push_back({fresh, kAck});
    for (unsigned i = 0; i < 8; i++) phase.push_back({flows[i], kAck});
    phase.push_back({fresh, kAck});
    h.send(frames_of(pool, phase), 0.3);
    h.pop_log();
  };
  return h.finish(summary);
}

// One flow fills the context pool with waiters, and then the engines that run its lock owner
// fail one after another, so every reissue must enter the parser with the pool full
bool full_pool_reissue(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kFrames = 260;
  constexpr unsigned kSpare = 15;
  const unsigned flow = 700;
  Frames frames = {pool.frame(flow, kSyn)};
  for (unsigned i = 1; i < kFrames; i++) frames.push_back(pool.frame(flow, kAck));
  SysCase item = h.base("rec_full_pool_reissue");
  item.load = 1.0;
  CaseRun &run = h.begin(item, frames);

  // The first instruction of the TCP entry, before the meter call, so the failed runs charge
  // no meter
  const uint32_t entry = h.image().dispatch.size() > 1 ? h.image().dispatch[1] / 4 : 0;
  std::vector<std::unique_ptr<KnRamBackdoor>> imems;
  for (unsigned engine = 0; engine < kSpare; engine++) {
    imems.push_back(h.ram("g_engine[" + std::to_string(engine) + "].u_eng.u_imem"));
  }
  bool injected = false;
  h.on_tick = [&]() {
    if (injected || h.bench().mac_source().frames_sent() < kFrames) return;
    for (auto &imem : imems) {
      if (imem) imem->flip(entry, 0);
    }
    injected = true;
    h.note("TCP entry word flipped in engines 0 to 14 with the context pool full");
  };
  run.after_traffic = [&](CaseRun &) {
    h.on_tick = nullptr;
    const uint32_t failed = h.read(KN_REG_ENG_FAILED);
    const auto log = h.pop_log();
    const auto events = entries_of(h, log, KN_EV_PARITY, {});
    const uint32_t parity = h.read(KN_COUNTER_REG(kn::kCntParity));
    char text[96];
    std::snprintf(text, sizeof text, "ENG_FAILED 0x%04x, %u parity events, PARITY %u", failed,
                  unsigned(events.size()), parity);
    h.note(text);
    if (failed & KN_BIT(kSpare)) h.fail("engine 15, which has no error, was quarantined");
    if (events.empty() || parity != events.size()) h.fail("PARITY does not count the logged parity events");
    run.board().expect_counter(kn::kCntParity, parity);
    for (uint32_t i = 0; i < parity; i++) h.model().count_event(kn::kCntParity);
  };
  return h.finish(summary);
}

// Random mix on a fixed seed: hung packets and failing first lookups (bucket or entry read,
// SLVERR or DECERR) among the packets of 48 flows, each in a bucket of its own. The events
// stay below the 32 entries of the error log, which is read only at the end.
bool random_mix(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 12;
  constexpr unsigned kFlows = 48;
  constexpr unsigned kFailing = 10;
  const auto flows = lone_bucket_flows(pool, kLog2, kFlows, 1500);
  if (flows.size() < kFlows) {
    *summary = "not enough flows with buckets of their own";
    return false;
  }
  std::mt19937_64 random(0x7265636f76657279ull);
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned i = 0; i < 1200; i++) {
    const unsigned flow = flows[random() % kFlows];
    list.push_back({flow, random() % 100 == 0 ? kHang : kAck});
  }
  SysCase item = h.base("rec_random_mix");
  item.bucket_log2 = kLog2;
  item.preload = true;
  item.load = 0.5;
  item.dram_jitter = 60;
  const Frames frames = frames_of(pool, list);
  CaseRun &run = h.begin(item, frames);

  // Failing first lookups, placed where the preload puts the entries
  kn::RefModel scratch(kn::sys::case_config(item, frames));
  const uint32_t state[4] = {2, 0, 0, 0};
  for (const auto &frame : frames) scratch.preload(frame, state, 2);
  auto &errors = h.bench().dram().config();
  for (unsigned i = 0; i < kFailing; i++) {
    const Flow &flow = pool.flow(flows[i]);
    const bool bucket = random() & 1;
    const unsigned resp = (random() & 1) ? kRespSlverr : kRespDecerr;
    const uint64_t line = bucket ? scratch.bucket_address(flow.bucket(kLog2))
                                 : scratch.entry_address(uint32_t(scratch.find_entry(flow.key)));
    errors.read_errors_next[line].push_back(resp);
    h.model().fail_next_lookup(flow.key);
  }
  run.after_traffic = [&](CaseRun &) {
    const auto log = h.pop_log();
    unsigned kills = 0;
    for (const auto &packet : h.model().packets()) kills += packet.retire.fault == kFaultWatchdog;
    const auto faults = entries_of(h, log, KN_EV_THREAD_FAULT, {KN_EV_AXI_RD_ERR});
    const auto reads = entries_of(h, log, KN_EV_AXI_RD_ERR, {KN_EV_THREAD_FAULT});
    h.note(std::to_string(kills) + " packets killed, " + std::to_string(kFailing) + " lookups failed");
    if (faults.size() != kills) h.fail(std::to_string(faults.size()) + " thread faults logged for " + std::to_string(kills) + " kills");
    if (reads.size() != kFailing) h.fail(std::to_string(reads.size()) + " read errors logged, expected 10");

    // The log holds 32 entries, and the case keeps its events below that
    if (h.read(KN_REG_IRQ_CAUSE) & KN_BIT(KN_IRQ_LOG_OVERFLOW)) h.fail("an error log entry was lost");
  };
  return h.finish(summary);
}

// Corner case: packets of a flow arrive while its dirty line is being evicted
bool evict_in_flight(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto flows = set_flows(pool, 24, 2);
  if (flows.empty()) {
    *summary = "no set with 24 flows in the pool";
    return false;
  }
  const unsigned f = flows[0];
  std::vector<unsigned> fillers;
  for (unsigned flow = 2000; fillers.size() < 40; flow++) {
    if (pool.flow(flow).set() != pool.flow(f).set()) fillers.push_back(flow);
  }

  // Each round fills the set with eight misses while F is idle, so that F's line is the
  // oldest and is evicted by the last fill. F's next packet follows after 60, 75 or 90 hits
  // of flows of other sets, about when the eviction's write is in flight.
  std::vector<std::pair<unsigned, Kind>> list = {{f, kAck}, {f, kAck}};
  for (unsigned flow : fillers) list.push_back({flow, kAck});
  const unsigned delays[] = {60, 75, 90};
  size_t next = 0;
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned i = 0; i < 8; i++) list.push_back({flows[1 + (8 * round + i) % (flows.size() - 1)], kAck});
    for (unsigned k = 0; k < delays[round]; k++) list.push_back({fillers[next++ % fillers.size()], kAck});
    list.push_back({f, kAck});
    for (unsigned k = 0; k < 40; k++) list.push_back({fillers[next++ % fillers.size()], kAck});
  }
  SysCase item = h.base("rec_evict_in_flight");
  item.bucket_log2 = 12;
  item.preload = true;
  item.load = 0.6;
  item.dram_jitter = 80;
  item.dram_stall = 0.3;
  const Frames frames = frames_of(pool, list);
  CaseRun &run = h.begin(item, frames);

  // Count F's packets that enter while a write of F's entry line is open at the DRAM port
  const auto base_sent = h.bench().on_sent;
  h.bench().on_sent = [&h, &pool, f, base_sent](const SentFrame &sent, bool injected) {
    kn::RefModel::Key key{};
    uint64_t hash = 0;
    if (h.model().key_of(sent.bytes, &key, &hash) && key == pool.flow(f).key) {
      const int entry = h.model().find_entry(key);
      if (entry >= 0 && h.bench().dram().write_open(h.model().entry_address(uint32_t(entry)))) {
        kn_cover("flow_packet_meets_write_back");
      }
    }
    if (base_sent) base_sent(sent, injected);
  };
  kn::sys::LineBytes preloaded{};
  run.after_traffic = [&](CaseRun &) {
    // The case only means something if F's line was written back at least once
    const int entry = h.model().find_entry(pool.flow(f).key);
    kn::RefModel scratch(kn::sys::case_config(item, frames));
    const uint32_t state[4] = {2, 0, 0, 0};
    for (const auto &frame : frames) scratch.preload(frame, state, 2);
    const auto &line = scratch.table().at(scratch.entry_address(uint32_t(entry)));
    std::copy(line.begin(), line.end(), preloaded.begin());
    if (h.bench().dram().read_line(h.model().entry_address(uint32_t(entry))) == preloaded) {
      h.fail("F's line was never written back, so no packet met its eviction");
    }
  };
  return h.finish(summary);
}

// Corner case: inserts into a full bucket, by auto-insert and by an insert retire
bool bucket_full(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 4;
  auto buckets = pool.by_bucket(kLog2);
  std::sort(buckets.begin(), buckets.end(), [](const auto &a, const auto &b) { return a.size() > b.size(); });
  if (buckets[0].size() < 11) {
    *summary = "no bucket with 11 flows in the pool";
    return false;
  }
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned i = 0; i < 10; i++) list.push_back({buckets[0][i], kSyn});
  for (unsigned i = 0; i < 11; i++) list.push_back({buckets[0][i], kAck});
  for (unsigned i = 7; i < 11; i++) list.push_back({buckets[0][i], kAck});
  SysCase item = h.base("rec_bucket_full");
  item.bucket_log2 = kLog2;

  // Inserts of different flows are decided in the order their bucket reads return, so
  // the frames are spaced until each insert is decided before the next one looks up
  item.load = 0.004;
  h.begin(item, frames_of(pool, list));
  return h.finish(summary);
}

// Corner case: two outputs for each packet under transmit backpressure
bool two_outputs_backpressure(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow = 500; flow < 532; flow++) list.push_back({flow, kSyn});
  for (unsigned round = 0; round < 6; round++) {
    for (unsigned flow = 500; flow < 532; flow++) list.push_back({flow, round % 2 ? kAck : kTwice});
  }
  SysCase item = h.base("rec_two_outputs_backpressure");
  item.load = 0.5;
  item.mac_stall = 0.5;
  item.mac_burst = 40;
  item.host_stall = 0.3;
  h.begin(item, frames_of(pool, list));
  return h.finish(summary);
}

// A scrub pass over a block that has run a little traffic after table initialization, so
// most packet buffer cells were never written, finds no error in any array. The end checks
// expect both ECC counters at zero and an empty log.
bool scrub_fresh(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow = 600; flow < 616; flow++) {
    list.push_back({flow, kSyn});
    list.push_back({flow, kAck});
  }
  SysCase item = h.base("rec_scrub_fresh");
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    const uint32_t counter = KN_COUNTER_REG(KN_CNT_SCRUB_PASSES);
    const uint32_t before = h.read(counter);
    h.write(KN_REG_SCRUB_CTRL, KN_BIT(KN_SCRUB_CTRL_ENABLE) | 1u);
    const uint64_t start = h.bench().cycle();
    uint32_t passes = 0;
    while (passes < 1 && h.bench().cycle() - start < 200000) {
      for (unsigned i = 0; i < 1000; i++) h.bench().tick();
      passes = h.read(counter) - before;
    }
    h.write(KN_REG_SCRUB_CTRL, 0);
    if (passes < 1) {
      h.fail("no scrub pass within 200,000 cycles");
      return;
    }
    h.note("one scrub pass in " + std::to_string(h.bench().cycle() - start) + " cycles, " +
           std::to_string(h.read(KN_COUNTER_REG(KN_CNT_ECC_CORRECTED))) + " corrected and " +
           std::to_string(h.read(KN_COUNTER_REG(KN_CNT_ECC_UNCORRECTED))) + " uncorrectable errors counted");
  };
  return h.finish(summary);
}

// Target (d): one error of each kind in hit traffic at full line rate, and the cycles
// until the output rate is back
enum class Shot { kWatchdog, kCorrected, kUncorrected, kParity, kDramRead, kDramWrite };

constexpr unsigned kHotFlows = 256;
constexpr unsigned kMeasured = 4000;
constexpr unsigned kShotAt = 1500;
constexpr unsigned kWindow = 64;
constexpr double kFullRate = 0.95;
constexpr uint64_t kTargetD = 2000;
constexpr double kFrameCycles = 84 * 0.08 * 0.575;

struct RateResult {
  bool baseline = false;
  double baseline_rate = 0.0;
  bool recovered = false;
  uint64_t cycles = 0;
};

// Outputs are the cycles in which the last beats of output frames were taken on either
// stream, in order. A window of kWindow outputs is at full rate when it spans at most
// (kWindow - 1) offered intervals divided by kFullRate.
RateResult recovery_time(const std::vector<uint64_t> &outputs, size_t first, uint64_t disturbed, uint64_t shot,
                         double interval) {
  RateResult result;
  const double limit = double(kWindow - 1) * interval / kFullRate;
  auto good = [&](size_t k) { return double(outputs[k + kWindow - 1] - outputs[k]) <= limit; };
  if (outputs.size() < first + 2 * kWindow) return result;
  const size_t last = outputs.size() - kWindow;

  // Baseline: every window after the warm-up that ends before the traffic was disturbed
  result.baseline = true;
  double slowest = 1e30;
  for (size_t k = first; k <= last && outputs[k + kWindow - 1] < disturbed; k++) {
    const double rate = double(kWindow - 1) / double(outputs[k + kWindow - 1] - outputs[k]);
    slowest = std::min(slowest, rate);
    if (!good(k)) result.baseline = false;
  }
  result.baseline_rate = slowest < 1e29 ? slowest * interval : 0.0;

  // Recovery: the first output after the shot from which every window is at full rate
  size_t start = last + 1;
  for (size_t k = last + 1; k-- > first;) {
    if (outputs[k] < shot) break;
    if (!good(k)) break;
    start = k;
  }
  if (start <= last) {
    result.recovered = true;
    result.cycles = outputs[start] - shot;
  }
  return result;
}

bool target_d(Harness &h, std::string *summary, Shot shot, const std::string &name) {
  const Pool &pool = h.pool();

  // Hot flows avoid the set that the write-error shot fills with cold flows
  const auto cold = set_flows(pool, 10);
  if (cold.empty()) {
    *summary = "no set with 10 flows in the pool";
    return false;
  }
  const unsigned cold_set = pool.flow(cold[0]).set();
  std::vector<unsigned> hot;
  std::set<unsigned> hot_sets;
  for (unsigned flow = 0; flow < pool.flows() && hot.size() < kHotFlows; flow++) {
    if (pool.flow(flow).set() == cold_set) continue;
    hot.push_back(flow);
  }
  std::map<unsigned, unsigned> per_set;
  for (unsigned flow : hot) per_set[pool.flow(flow).set()]++;

  // Poison target: a hot flow alone in its set
  unsigned lonely = hot[0];
  for (unsigned flow : hot) {
    if (per_set[pool.flow(flow).set()] == 1) {
      lonely = flow;
      break;
    }
  }

  // Warm-up brings every hot flow on chip, then round-robin hits at full rate
  std::vector<std::pair<unsigned, Kind>> list;
  for (unsigned flow : hot) list.push_back({flow, kAck});
  for (unsigned i = 0; i < kMeasured; i++) list.push_back({hot[i % kHotFlows], kAck});
  const unsigned shot_index = kHotFlows + kShotAt;
  if (shot == Shot::kWatchdog) list[shot_index].second = kHang;
  const unsigned read_victim = cold[0];
  if (shot == Shot::kDramRead) list[shot_index] = {read_victim, kAck};
  if (shot == Shot::kDramWrite) {
    for (unsigned i = 0; i < 10; i++) list[shot_index + 8 * i] = {cold[i], kAck};
  }

  SysCase item = h.base(name);
  item.bucket_log2 = 12;
  item.preload = true;
  item.load = 1.0;
  item.warmup = kHotFlows;
  item.warmup_load = 0.3;
  CaseRun &run = h.begin(item, frames_of(pool, list));
  const double interval = kFrameCycles / run.item().load;

  std::vector<uint64_t> outputs;
  uint64_t mac_seen = 0;
  uint64_t host_seen = 0;
  uint64_t shot_cycle = 0;
  uint64_t disturbed = 0;
  bool armed = false;
  auto imem = h.ram("g_engine[3].u_eng.u_imem");
  auto tags = h.ram("u_fsc.u_tags");
  auto data = h.ram("u_fsc.u_data");
  const unsigned lonely_set = pool.flow(lonely).set();
  size_t lonely_last = 0;

  h.on_tick = [&]() {
    Bench &bench = h.bench();
    for (; mac_seen < bench.mac_sink().frames_received(); mac_seen++) outputs.push_back(bench.cycle());
    for (; host_seen < bench.host_sink().frames_received(); host_seen++) outputs.push_back(bench.cycle());
    const uint64_t sent = bench.mac_source().frames_sent();
    if (shot_cycle || sent < shot_index) return;
    if (!disturbed) disturbed = bench.cycle();

    switch (shot) {
      case Shot::kWatchdog:
        if (sent > shot_index) shot_cycle = bench.cycle();
        break;
      case Shot::kCorrected:
        if (tags) tags->flip(pool.flow(hot[(shot_index + 4) % kHotFlows]).set(), 3);
        shot_cycle = bench.cycle();
        break;
      case Shot::kUncorrected: {
        // Wait until the flow's last packet has left, so that its next one sees the poison
        for (const auto &packet : h.model().packets()) {
          if (packet.key == pool.flow(lonely).key) lonely_last = packet.index;
        }
        bool left = false;
        for (const auto &[packet, cycles] : run.board().packet_latency()) left |= packet == lonely_last;
        if (!left) break;
        for (unsigned way = 0; way < kWays && data; way++) {
          data->flip(lonely_set * kWays + way, codeword_bit(6, 3));
          data->flip(lonely_set * kWays + way, codeword_bit(6, 9));
        }
        h.model().poison(pool.flow(lonely).key, false);
        shot_cycle = bench.cycle();
        break;
      }
      case Shot::kParity:
        if (imem) imem->flip(h.meter_word() + 1, 0);
        shot_cycle = bench.cycle();
        break;
      case Shot::kDramRead:
      case Shot::kDramWrite:
        if (!armed) {
          armed = true;
          auto &config = bench.dram().config();
          if (shot == Shot::kDramRead) {
            config.read_errors_next[h.model().bucket_address(pool.flow(read_victim).bucket(12))].push_back(
                kn::sys::kRespSlverr);
            h.model().fail_next_lookup(pool.flow(read_victim).key);
          } else {
            for (unsigned i = 0; i < 10; i++) {
              const int entry = h.model().find_entry(pool.flow(cold[i]).key);
              config.write_errors_next[h.model().entry_address(uint32_t(entry))].push_back(kn::sys::kRespSlverr);
              h.model().loosen_slot_poison(pool.flow(cold[i]).key);
            }
          }
        }
        if (!bench.dram().error_events().empty()) shot_cycle = bench.dram().error_events().front().cycle;
        break;
    }
  };

  run.after_traffic = [&](CaseRun &) {
    h.on_tick = nullptr;
    if (!shot_cycle) {
      h.fail("the error was not injected");
      return;
    }
    std::sort(outputs.begin(), outputs.end());
    const RateResult result = recovery_time(outputs, kHotFlows + 2 * kWindow, disturbed, shot_cycle, interval);
    char text[200];
    std::snprintf(text, sizeof text,
                  "injected at cycle %llu, %s after %llu cycles, slowest window before it %.2f of the offered rate",
                  static_cast<unsigned long long>(shot_cycle), result.recovered ? "full rate" : "never at full rate",
                  static_cast<unsigned long long>(result.cycles), result.baseline_rate);
    h.note(text);
    *summary = text;

    // Report the cluster load and the units, which show where a slow baseline comes from
    const PerfProbe &probe = PerfProbe::get();
    std::printf("  instructions per packet: %.1f over %llu packets\n",
                probe.received() ? double(probe.retired_from(0)) / double(probe.received()) : 0.0,
                static_cast<unsigned long long>(probe.received()));
    probe.report_units();
    if (probe.rx_drops()) h.fail("receive dropped " + std::to_string(probe.rx_drops()) + " frames");
    if (!result.baseline) h.fail("output below full rate before the injection, so recovery cannot be measured");
    if (!result.recovered) h.fail("target (d): output never back at full rate");
    else if (result.cycles > kTargetD) h.fail("target (d): " + std::to_string(result.cycles) + " cycles, above 2,000");

    // Counters that follow from the injection
    if (shot == Shot::kCorrected) run.board().expect_counter(kn::kCntEccCorrected, h.read(KN_COUNTER_REG(kn::kCntEccCorrected)));
    if (shot == Shot::kUncorrected) {
      run.board().expect_counter(kn::kCntEccUncorrected, h.read(KN_COUNTER_REG(kn::kCntEccUncorrected)));
    }
    if (shot == Shot::kParity) {
      const uint32_t parity = h.read(KN_COUNTER_REG(kn::kCntParity));
      run.board().expect_counter(kn::kCntParity, parity);
      for (uint32_t i = 0; i < parity; i++) h.model().count_event(kn::kCntParity);
      accept_journal_answers(h, 1);
    }
    h.pop_log();
  };
  std::string measured;
  const bool ok = h.finish(&measured);
  if (summary->empty()) *summary = measured;
  return ok;
}

bool run_recovery(const Options &options, int argc, char **argv, std::string *summary,
                  const std::function<bool(Harness &, std::string *)> &body) {
  Harness h(options, argc, argv);
  if (!h.load_pool(summary)) return false;
  return body(h, summary);
}

ExtraRun recovery_case(const std::string &name, bool (*body)(Harness &, std::string *)) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            return run_recovery(options, argc, argv, summary, body);
          }};
}

ExtraRun target_case(const std::string &name, Shot shot) {
  return {name, true, [name, shot](const Options &options, int argc, char **argv, std::string *summary) {
            return run_recovery(options, argc, argv, summary,
                                [&](Harness &h, std::string *text) { return target_d(h, text, shot, name); });
          }};
}

const ExtraRunAdder adder({
    recovery_case("rec_watchdog_dirty", watchdog_dirty),
    recovery_case("rec_data_uncorrectable", [](Harness &h, std::string *summary) {
      return data_uncorrectable(h, summary, 6, "rec_data_uncorrectable");
    }),
    recovery_case("rec_data_uncorrectable_key", [](Harness &h, std::string *summary) {
      return data_uncorrectable(h, summary, 0, "rec_data_uncorrectable_key");
    }),
    recovery_case("rec_tag_uncorrectable", tag_uncorrectable),
    recovery_case("rec_parity_reissue", parity_reissue),
    recovery_case("rec_dram_read_error", dram_read_error),
    recovery_case("rec_dram_write_error", dram_write_error),
    recovery_case("rec_ecc_pbuf", ecc_pbuf),
    recovery_case("rec_ecc_cache", ecc_cache),
    recovery_case("rec_ecc_meter", ecc_meter),
    recovery_case("rec_pbuf_uncorrectable", pbuf_uncorrectable),
    recovery_case("rec_pinned_set", pinned_set),
    recovery_case("rec_full_pool_reissue", full_pool_reissue),
    recovery_case("rec_random_mix", random_mix),
    recovery_case("rec_evict_in_flight", evict_in_flight),
    recovery_case("rec_bucket_full", bucket_full),
    recovery_case("rec_two_outputs_backpressure", two_outputs_backpressure),
    recovery_case("rec_scrub_fresh", scrub_fresh),
    target_case("target_d_watchdog", Shot::kWatchdog),
    target_case("target_d_ecc_corrected", Shot::kCorrected),
    target_case("target_d_ecc_uncorrected", Shot::kUncorrected),
    target_case("target_d_parity", Shot::kParity),
    target_case("target_d_dram_read", Shot::kDramRead),
    target_case("target_d_dram_write", Shot::kDramWrite),
});

}  // namespace

}  // namespace recovery
}  // namespace systb
}  // namespace kn
