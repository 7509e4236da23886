// Flow lookup test cases
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "kn_fs_bench.h"

namespace kn {
namespace fs {

struct NamedCase {
  const char *name;
  void (*run)(FsBench &bench);
};

namespace {

constexpr unsigned kCounterAxiErrors = 23;
constexpr uint64_t kSetMask = 0x1ff;

BenchConfig lookup_config() {
  BenchConfig config;
  config.table.seed = 0x0123456789abcdefull;
  config.table.bucket_log2 = 12;
  config.table.auto_insert = true;
  config.dram.read_latency = 173;
  config.dram.write_latency = 173;
  config.dram.seed = 23;
  return config;
}

Plan state_plan(uint32_t tag, unsigned delay, unsigned disposition) {
  Plan plan;
  plan.delay = delay;
  plan.disposition = disposition;
  plan.age_class = tag % 8;
  for (unsigned i = 0; i < 4; i++) plan.state[i] = tag * 16 + i;
  return plan;
}

struct PlanTable {
  std::map<uint64_t, Plan> by_id;
  Plan fallback = state_plan(5, 30, kDiscard);

  void install(FsBench &bench) {
    bench.set_policy([this](const BenchPacket &packet, std::mt19937_64 &) {
      auto found = by_id.find(packet.id);
      return found == by_id.end() ? fallback : found->second;
    });
  }
};

void expect_status(FsBench &bench, uint64_t id, unsigned status, const char *what) {
  const BenchPacket &packet = bench.packet(id);
  bench.expect(packet.dispatched && packet.status == status,
               std::string(what) + ": packet " + std::to_string(id) + " expected " + status_name(status) +
                   " seen " + (packet.dispatched ? status_name(packet.status) : "no dispatch"));
}

// Entry index of a flow as DRAM holds it, or -1
int entry_in_dram(FsBench &bench, const FlowSpec &flow) {
  const uint64_t hash = hash_of(flow, bench.ref().config().seed);
  const uint32_t bucket = bench.ref().bucket_of(hash);
  const Line bucket_line = bench.dram().read_line(bench.ref().bucket_address(bucket));
  const Key key = key_of(flow);
  for (unsigned way = 0; way < 8; way++) {
    const uint64_t slot = get64(bucket_line.data() + 8 * way);
    if (!(slot & kSlotValid) || uint32_t(slot) != uint32_t(hash >> 32)) continue;
    const Line entry = bench.dram().read_line(bench.ref().entry_address(bucket * 8 + way));
    bool same = true;
    for (unsigned i = 0; i < 40; i++) same = same && entry[i] == key[i];
    if (same) return int(bucket * 8 + way);
  }
  return -1;
}

uint64_t slot_word(FsBench &bench, unsigned entry) {
  const Line bucket_line = bench.dram().read_line(bench.ref().bucket_address(entry / 8));
  return get64(bucket_line.data() + 8 * (entry % 8));
}

// Push a flow's line out of the cache with dirty lines of its own set and other buckets
void evict_with_set(FsBench &bench, PlanTable &plans, const FlowSpec &flow, uint32_t start) {
  const uint64_t seed = bench.ref().config().seed;
  const uint32_t bucket = bench.ref().bucket_of(hash_of(flow, seed));
  unsigned sent = 0;
  for (const FlowSpec &other : same_bits(flow, seed, kSetMask, 40, start)) {
    if (sent == 12 || bench.ref().bucket_of(hash_of(other, seed)) == bucket) continue;
    const uint64_t id = bench.send(other, kTcpSyn);
    plans.by_id[id] = state_plan(start % 1000 + 3, 10, kWrite);
    sent++;
  }
}

// A DRAM write error on an eviction poisons the flow until a clean write of its entry.
// Variant 1 also fails the poison flag write, so the failed line stays in the write buffer.
void case_write_error(FsBench &bench) {
  for (unsigned variant = 0; variant < 2; variant++) {
    bench.start(lookup_config());
    PlanTable plans;
    plans.install(bench);
    const uint64_t seed = bench.ref().config().seed;
    const FlowSpec flow = numbered_flow(3000 + variant);
    const FlowSpec mate = same_bits(flow, seed, 0xfff, 1, 31000)[0];
    const uint64_t f0 = bench.send(flow, kTcpSyn);
    const uint64_t m0 = bench.send(mate, kTcpSyn);
    plans.by_id[f0] = state_plan(30, 20, kWrite);
    plans.by_id[m0] = state_plan(31, 20, kWrite);
    if (!bench.drain()) return;
    const int entry = entry_in_dram(bench, flow);
    const int mate_entry = entry_in_dram(bench, mate);
    bench.expect(entry >= 0 && mate_entry >= 0, "both flows inserted in DRAM");
    if (entry < 0 || mate_entry < 0) return;
    const uint64_t entry_line = bench.ref().entry_address(unsigned(entry));
    const uint64_t bucket_line = bench.ref().bucket_address(unsigned(entry) / 8);

    const uint64_t f1 = bench.send(flow, kTcpAck);
    plans.by_id[f1] = state_plan(32, 20, kWrite);
    if (!bench.drain()) return;

    // Fail the eviction of the flow's dirty line
    std::printf("    variant %u: flow entry %d, bucket mate entry %d\n", variant, entry, mate_entry);
    const unsigned errors_before = bench.events()[kCounterAxiErrors];
    bench.dram().config().write_errors[entry_line] = sys::kRespSlverr;
    if (variant == 1) bench.dram().config().write_errors[bucket_line] = sys::kRespDecerr;
    bench.ref().lose_write(key_of(flow));
    evict_with_set(bench, plans, flow, 40000 + 100 * variant);
    if (!bench.drain()) return;
    bench.dram().config().write_errors.clear();
    const unsigned logged = bench.events()[kCounterAxiErrors] - errors_before;
    bench.expect(logged >= 1 + variant, "write errors counted: " + std::to_string(logged));
    if (variant == 0) {
      bench.expect(slot_word(bench, unsigned(entry)) & kSlotPoison, "poison flag written to the flow's slot");
    }
    bench.expect(!(slot_word(bench, unsigned(mate_entry)) & kSlotPoison), "bucket mate's slot not flagged");

    // The flow reads as poisoned until relearned, its bucket mate as found
    const uint64_t f2 = bench.send(flow, kTcpAck);
    const uint64_t f3 = bench.send(flow, kTcpAck);
    const uint64_t m1 = bench.send(mate, kTcpAck);
    plans.by_id[f2] = state_plan(33, 20, kWrite);
    plans.by_id[f3] = state_plan(34, 20, kRelearn);
    plans.by_id[m1] = state_plan(35, 20, kDiscard);
    if (!bench.drain()) return;
    expect_status(bench, f2, kPoisoned, "lookup after the failed write");
    expect_status(bench, f3, kPoisoned, "write keeps the poison");
    expect_status(bench, m1, kHit, "bucket mate");

    // A clean eviction of the relearned line clears the flag
    evict_with_set(bench, plans, flow, 41000 + 100 * variant);
    if (!bench.drain()) return;
    bench.expect(!(slot_word(bench, unsigned(entry)) & kSlotPoison), "poison flag cleared by the relearned line");
    const uint64_t f4 = bench.send(flow, kTcpAck);
    const uint64_t m2 = bench.send(mate, kTcpAck);
    plans.by_id[f4] = state_plan(36, 20, kDiscard);
    if (!bench.drain()) return;
    expect_status(bench, f4, kHit, "relearned flow read from DRAM");
    expect_status(bench, m2, kHit, "bucket mate again");
    bench.finish_checks(true);
  }
}

// A poison write of a dirty line whose tag was lost: the line and the slot flag are written,
// the flow reads poisoned until relearned, and a key that is not in DRAM writes nothing
void case_poison_write(FsBench &bench) {
  bench.start(lookup_config());
  PlanTable plans;
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const FlowSpec flow = numbered_flow(3100);
  const FlowSpec mate = same_bits(flow, seed, 0xfff, 1, 32000)[0];
  const FlowSpec absent = numbered_flow(3101);
  const uint32_t state[4] = {0x11, 0x22, 0x33, 0x44};
  bench.preload(flow, state, 2, false);
  bench.preload(mate, state, 3, false);
  const int entry = entry_in_dram(bench, flow);
  const int mate_entry = entry_in_dram(bench, mate);
  bench.expect(entry >= 0 && mate_entry >= 0, "both flows stored in DRAM");
  if (entry < 0 || mate_entry < 0) return;

  // The dirty line as the cache would send it, with new state and the poison bit
  Line line = bench.ref().newest(key_of(flow));
  for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, 0xabc0 + i);
  line[kLineHw] |= kHwPoison;
  std::printf("    poison write of entry %d\n", entry);
  if (!bench.poison_write(line, 5000)) return;
  bench.ref().replace_line(key_of(flow), line);
  if (!bench.drain()) return;
  const Line stored = bench.dram().read_line(bench.ref().entry_address(unsigned(entry)));
  bench.expect(stored == line, "entry line written with the poisoned line\n    seen     " + line_text(stored) +
                                   "\n    expected " + line_text(line));
  bench.expect(slot_word(bench, unsigned(entry)) & kSlotPoison, "poison flag written to the flow's slot");
  bench.expect(!(slot_word(bench, unsigned(mate_entry)) & kSlotPoison), "bucket mate's slot not flagged");

  // A key that is not in DRAM is answered without a write
  const uint64_t writes_before = bench.dram().writes();
  Line other = line;
  const Key absent_key = key_of(absent);
  for (unsigned i = 0; i < 40; i++) other[i] = absent_key[i];
  if (!bench.poison_write(other, 5000)) return;
  if (!bench.drain()) return;
  bench.expect(bench.dram().writes() == writes_before, "no write for a key that is not in DRAM");

  // The flow reads poisoned until relearned, its bucket mate as found
  const uint64_t f1 = bench.send(flow, kTcpAck);
  const uint64_t f2 = bench.send(flow, kTcpAck);
  const uint64_t f3 = bench.send(flow, kTcpAck);
  const uint64_t m1 = bench.send(mate, kTcpAck);
  plans.by_id[f1] = state_plan(50, 20, kWrite);
  plans.by_id[f2] = state_plan(51, 20, kRelearn);
  plans.by_id[f3] = state_plan(52, 20, kDiscard);
  if (!bench.drain()) return;
  expect_status(bench, f1, kPoisoned, "lookup after the poison write");
  expect_status(bench, f2, kPoisoned, "write keeps the poison");
  expect_status(bench, f3, kHit, "relearned flow");
  expect_status(bench, m1, kHit, "bucket mate");
  bench.finish_checks(true);
}

bool same_bytes(const Line &a, const Line &b) { return a == b; }

// Aging reads of buckets and entry lines: DRAM contents, read errors, and pending writes that
// the answer must already show
void case_age_reads(FsBench &bench) {
  bench.start(lookup_config());
  PlanTable plans;
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const FlowSpec first = numbered_flow(3200);
  const FlowSpec second = same_bits(first, seed, 0xfff, 1, 33000)[0];
  const FlowSpec fresh = numbered_flow(3201);
  const uint32_t state[4] = {5, 6, 7, 8};
  bench.preload(first, state, 1, false);
  bench.preload(second, state, 1, false);
  const int first_entry = entry_in_dram(bench, first);
  const int second_entry = entry_in_dram(bench, second);
  bench.expect(first_entry >= 0 && second_entry >= 0, "both flows stored in DRAM");
  if (first_entry < 0 || second_entry < 0) return;
  const uint32_t bucket = unsigned(first_entry) / 8;
  Line line{};
  bool error = false;

  // Stored lines as DRAM holds them
  if (!bench.age_read(0, bucket, &line, &error, 2000)) return;
  bench.expect(!error && same_bytes(line, bench.dram().read_line(bench.ref().bucket_address(bucket))),
               "bucket read\n    seen " + line_text(line));
  if (!bench.age_read(1, unsigned(first_entry), &line, &error, 2000)) return;
  bench.expect(!error && same_bytes(line, bench.dram().read_line(bench.ref().entry_address(unsigned(first_entry)))),
               "entry read\n    seen " + line_text(line));

  // A read error is flagged
  const uint64_t second_line = bench.ref().entry_address(unsigned(second_entry));
  bench.set_read_error(second_line, true);
  if (!bench.age_read(1, unsigned(second_entry), &line, &error, 2000)) return;
  bench.expect(error, "entry read with SLVERR flagged");
  bench.set_read_error(second_line, false);

  // A delete whose slot write is held in the write buffer shows in the bucket
  bench.dram().config().aw_stall = 1.0;
  const uint64_t p1 = bench.send(first, kTcpAck);
  plans.by_id[p1] = state_plan(60, 20, kDelete);
  if (!bench.run_until([&] { return bench.retired(p1); }, 5000)) return;
  const uint64_t settle = bench.cycle() + 200;
  bench.run_until([&] { return bench.cycle() >= settle; }, 400);
  const Line before = bench.dram().read_line(bench.ref().bucket_address(bucket));
  if (!bench.age_read(0, bucket, &line, &error, 2000)) return;
  Line expected = before;
  for (unsigned i = 0; i < 8; i++) expected[8 * (unsigned(first_entry) % 8) + i] = 0;
  bench.expect(get64(before.data() + 8 * (unsigned(first_entry) % 8)) & kSlotValid,
               "delete still open in DRAM during the read");
  bench.expect(!error && same_bytes(line, expected), "bucket read shows the open delete\n    seen     " +
                                                          line_text(line) + "\n    expected " + line_text(expected));

  // An inserted entry line whose write is held in the write buffer is served from there
  const uint32_t fresh_bucket = bench.ref().bucket_of(hash_of(fresh, seed));
  const uint32_t fresh_entry = fresh_bucket * 8;
  const uint64_t f1 = bench.send(fresh, kTcpSyn);
  plans.by_id[f1] = state_plan(61, 20, kWrite);
  if (!bench.run_until([&] { return bench.retired(f1); }, 5000)) return;
  const Line open_line = bench.dram().read_line(bench.ref().entry_address(fresh_entry));
  if (!bench.age_read(1, fresh_entry, &line, &error, 2000)) return;
  bench.expect(!(open_line[kLineHw] & kHwValid), "insert's entry write still open in DRAM during the read");
  bench.dram().config().aw_stall = 0.0;
  if (!bench.drain()) return;
  const Line landed = bench.dram().read_line(bench.ref().entry_address(fresh_entry));
  bench.expect(!error && same_bytes(line, landed) && (landed[kLineHw] & kHwValid),
               "entry read served from the write buffer\n    seen     " + line_text(line) + "\n    landed   " +
                   line_text(landed));
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_lookup_cases(std::vector<NamedCase> cases) {
  cases.push_back({"write_error_poison", case_write_error});
  cases.push_back({"poison_write_lost_tag", case_poison_write});
  cases.push_back({"age_reads", case_age_reads});
  return cases;
}

}  // namespace fs
}  // namespace kn
