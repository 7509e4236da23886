// Flow lookup test cases
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kCounterAxiErrors = 23;
constexpr unsigned kCounterInserts = 10;
constexpr unsigned kEventReadError = 4;
constexpr uint64_t kSetMask = 0x1ff;

// Cycles between 64-byte frames at 100 Gb/s and 575 MHz
constexpr double kLineRateCycles = 3.86;

// Regression floors (expect_cycles_floor, expect_rate_floor)
constexpr double kStatedInsertCycles = 5.99;
constexpr double kStatedFastInsertCycles = 3.86;
constexpr double kStatedAgeLookupCycles = 3.72;
constexpr double kStatedAgeReadsBeside = 0.0434;
constexpr double kStatedAgeReadsAlone = 0.0447;

// First flow number of the insert-rate traffic
uint32_t insert_flow_base = 700000;

BenchConfig lookup_config() { return bench_config(23); }

// A retire whose aging class follows its tag
Plan tagged_plan(uint32_t tag, unsigned delay, unsigned disposition) {
  return state_plan(tag, delay, disposition, tag % 8);
}

struct PlanTable : PacketPlans {
  PlanTable() : PacketPlans(tagged_plan(5, 30, kDiscard)) {}
};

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
    plans.by_id[id] = tagged_plan(start % 1000 + 3, 10, kWrite);
    sent++;
  }
}

// A DRAM write error on an eviction poisons the flow until a clean write of its entry.
// Variant 1 also fails the poison flag write twice, so the flag is written again until DRAM
// takes it.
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
    plans.by_id[f0] = tagged_plan(30, 20, kWrite);
    plans.by_id[m0] = tagged_plan(31, 20, kWrite);
    if (!bench.drain()) return;
    const int entry = entry_of(bench, flow);
    const int mate_entry = entry_of(bench, mate);
    bench.expect(entry >= 0 && mate_entry >= 0, "both flows inserted in DRAM");
    if (entry < 0 || mate_entry < 0) return;
    const uint64_t entry_line = bench.ref().entry_address(unsigned(entry));
    const uint64_t bucket_line = bench.ref().bucket_address(unsigned(entry) / 8);

    const uint64_t f1 = bench.send(flow, kTcpAck);
    plans.by_id[f1] = tagged_plan(32, 20, kWrite);
    if (!bench.drain()) return;

    // Fail the eviction of the flow's dirty line
    std::printf("    variant %u: flow entry %d, bucket mate entry %d\n", variant, entry, mate_entry);
    const unsigned errors_before = bench.events()[kCounterAxiErrors];
    bench.dram().config().write_errors[entry_line] = sys::kRespSlverr;
    if (variant == 1) bench.dram().config().write_errors_next[bucket_line] = {sys::kRespDecerr, sys::kRespDecerr};
    bench.ref().lose_write(key_of(flow));
    evict_with_set(bench, plans, flow, 40000 + 100 * variant);
    if (!bench.drain()) return;
    bench.dram().config().write_errors.clear();
    const unsigned logged = bench.events()[kCounterAxiErrors] - errors_before;
    bench.expect(logged == 1 + 2 * variant, "write errors counted: " + std::to_string(logged));
    bench.expect(slot_word(bench, unsigned(entry)) & kSlotPoison, "poison flag written to the flow's slot");
    bench.expect(!(slot_word(bench, unsigned(mate_entry)) & kSlotPoison), "bucket mate's slot not flagged");

    // The flow reads as poisoned until relearned, its bucket mate as found
    const uint64_t f2 = bench.send(flow, kTcpAck);
    const uint64_t f3 = bench.send(flow, kTcpAck);
    const uint64_t m1 = bench.send(mate, kTcpAck);
    plans.by_id[f2] = tagged_plan(33, 20, kWrite);
    plans.by_id[f3] = tagged_plan(34, 20, kRelearn);
    plans.by_id[m1] = tagged_plan(35, 20, kDiscard);
    if (!bench.drain()) return;
    check_status(bench, f2, kPoisoned, "lookup after the failed write");
    check_status(bench, f3, kPoisoned, "write keeps the poison");
    check_status(bench, m1, kHit, "bucket mate");

    // A clean eviction of the relearned line clears the flag
    evict_with_set(bench, plans, flow, 41000 + 100 * variant);
    if (!bench.drain()) return;
    bench.expect(!(slot_word(bench, unsigned(entry)) & kSlotPoison), "poison flag cleared by the relearned line");
    const uint64_t f4 = bench.send(flow, kTcpAck);
    const uint64_t m2 = bench.send(mate, kTcpAck);
    plans.by_id[f4] = tagged_plan(36, 20, kDiscard);
    if (!bench.drain()) return;
    check_status(bench, f4, kHit, "relearned flow read from DRAM");
    check_status(bench, m2, kHit, "bucket mate again");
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
  const int entry = entry_of(bench, flow);
  const int mate_entry = entry_of(bench, mate);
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
  plans.by_id[f1] = tagged_plan(50, 20, kWrite);
  plans.by_id[f2] = tagged_plan(51, 20, kRelearn);
  plans.by_id[f3] = tagged_plan(52, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, f1, kPoisoned, "lookup after the poison write");
  check_status(bench, f2, kPoisoned, "write keeps the poison");
  check_status(bench, f3, kHit, "relearned flow");
  check_status(bench, m1, kHit, "bucket mate");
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
  const int first_entry = entry_of(bench, first);
  const int second_entry = entry_of(bench, second);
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
  plans.by_id[p1] = tagged_plan(60, 20, kDelete);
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
  plans.by_id[f1] = tagged_plan(61, 20, kWrite);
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

// Inserts at line rate: every packet is the SYN of a new flow, and each is auto-inserted. The
// rate is taken over the middle 80% of the dispatches. Returns the cycles per insert, or zero
// when the run did not measure it.
double insert_rate(FsBench &bench, unsigned write_latency) {
  BenchConfig config = lookup_config();
  config.table.bucket_log2 = 16;
  config.dram.write_latency = write_latency;
  config.cycle_limit = 2000000;
  bench.start(config);
  PlanTable plans;
  plans.fallback = tagged_plan(7, 100, kWrite);
  plans.install(bench);
  const unsigned flows = 2000;
  const auto before = bench.events();
  const FsBench::Stalls stalls_before = bench.stalls();
  const uint64_t writes_before = bench.dram().writes();
  const uint64_t start = bench.cycle() + 10;
  std::vector<uint64_t> ids;
  for (unsigned f = 0; f < flows; f++) {
    ids.push_back(bench.send(numbered_flow(insert_flow_base + f), kTcpSyn, start + uint64_t(f * kLineRateCycles)));
  }
  std::printf("    %u SYNs of new flows from flow %u, one per %.2f cycles, writes answered after %u cycles\n",
              flows, insert_flow_base, kLineRateCycles, write_latency);
  if (!bench.drain(2000000)) return 0.0;
  bench.finish_checks(true);
  unsigned answered_new = 0;
  for (uint64_t id : ids) answered_new += bench.packet(id).dispatched && bench.packet(id).status == kNew;
  const unsigned inserts = bench.events()[kCounterInserts] - before[kCounterInserts];
  bench.expect(answered_new == flows, std::to_string(answered_new) + " of " + std::to_string(flows) + " SYNs answered NEW");
  bench.expect(inserts == flows, std::to_string(inserts) + " inserts counted");
  const auto &cycles = bench.dispatch_cycles();
  if (cycles.size() < flows) return 0.0;
  const uint64_t from = cycles[flows / 10];
  const uint64_t to = cycles[flows - flows / 10];
  const double per_insert = double(to - from) / double(flows - 2 * (flows / 10));
  std::printf("    one insert per %.2f cycles (%.3f per cycle, %.1f Mpps), last dispatch %llu cycles after the "
              "first SYN, peak %llu reads and %llu writes open\n",
              per_insert, 1.0 / per_insert, 575.0 / per_insert, (unsigned long long)(cycles.back() - start),
              (unsigned long long)bench.peak_reads(), (unsigned long long)bench.peak_writes());
  const FsBench::Stalls stalls = bench.stalls();
  std::printf("    %.2f DRAM writes per insert\n", double(bench.dram().writes() - writes_before) / double(flows));
  std::printf("    cycles refused: miss %llu, fill %llu, write %llu, R %llu\n",
              (unsigned long long)(stalls.miss - stalls_before.miss), (unsigned long long)(stalls.fill - stalls_before.fill),
              (unsigned long long)(stalls.write - stalls_before.write),
              (unsigned long long)(stalls.read_data - stalls_before.read_data));
  std::printf("    longest read wait %llu cycles, %llu cycles with a packet due and every sequence number in "
              "flight\n",
              (unsigned long long)bench.longest_read_wait(),
              (unsigned long long)(stalls.sequence - stalls_before.sequence));
  return per_insert;
}

// Require the line rate of inserts and the floor of the write latency, each with a message of
// its own, so that a floor miss stands out from the listed line-rate miss
void line_rate_inserts(FsBench &bench, unsigned write_latency, double floor) {
  const double per_insert = insert_rate(bench, write_latency);
  bench.expect(per_insert > 0.0, "no insert rate measured");
  if (per_insert == 0.0) return;
  char text[128];
  std::snprintf(text, sizeof text, "inserts fall behind the line rate: one per %.2f cycles against %.2f", per_insert,
                kLineRateCycles);
  bench.expect(per_insert <= kLineRateCycles + 0.1, text);
  expect_cycles_floor(bench, "insert", per_insert, floor);
}

// At the specification's DRAM latency for writes as well as reads
void case_insert_rate(FsBench &bench) { line_rate_inserts(bench, 173, kStatedInsertCycles); }

// With writes answered early, so that the write buffer does not limit the rate
void case_insert_rate_fast_writes(FsBench &bench) { line_rate_inserts(bench, 40, kStatedFastInsertCycles); }

// The traffic of insert_rate, run again on its own and held to the floor only, because
// insert_rate is listed for its line rate
void case_insert_rate_stated(FsBench &bench) {
  const double per_insert = insert_rate(bench, 173);
  bench.expect(per_insert > 0.0, "no insert rate measured");
  if (per_insert == 0.0) return;
  expect_cycles_floor(bench, "insert", per_insert, kStatedInsertCycles);
}

// A DRAM read error is logged with the sequence number of the lookup's packet
void case_read_error_seq(FsBench &bench) {
  bench.start(lookup_config());
  PlanTable plans;
  plans.install(bench);
  const uint32_t state[4] = {3, 4, 5, 6};
  const FlowSpec flow = numbered_flow(3300);
  bench.preload(flow, state, 1, false);
  const uint64_t hash = hash_of(flow, bench.ref().config().seed);
  const uint64_t bucket_line = bench.ref().bucket_address(bench.ref().bucket_of(hash));

  // Move the sequence numbers away from zero first
  for (unsigned i = 0; i < 5; i++) bench.send(numbered_flow(3310 + i), kTcpAck);
  if (!bench.drain()) return;
  bench.set_read_error(bucket_line, true);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  if (!bench.run_until([&] { return bench.dispatched(p1); }, 5000)) return;
  bench.set_read_error(bucket_line, false);
  if (!bench.drain()) return;
  check_status(bench, p1, kLookupError, "bucket read with SLVERR");
  unsigned logged = 0;
  for (const FsBench::LogEntry &entry : bench.flk_log()) {
    if (entry.code != kEventReadError) continue;
    logged++;
    bench.expect(entry.seq == bench.packet(p1).seq, "read error logged with sequence number " +
                                                        std::to_string(entry.seq) + ", packet's is " +
                                                        std::to_string(bench.packet(p1).seq));
  }
  bench.expect(logged == 1, std::to_string(logged) + " read errors logged");
  bench.finish_checks(true);
}

// Aging reads of buckets offered back to back beside all-miss lookups of stored flows. Every
// packet discards, so no bucket changes and each answer must equal the bucket in DRAM. The
// lookups must run as fast as they do without aging reads, and the lookups beside aging reads
// and the aging reads themselves must keep their floors.
void case_age_read_rate(FsBench &bench) {
  const unsigned flows = 3000;
  const unsigned reads = 2000;
  double per_lookup[2] = {0.0, 0.0};
  for (unsigned variant = 0; variant < 2; variant++) {
    BenchConfig config = lookup_config();
    config.table.bucket_log2 = 14;
    config.cycle_limit = 2000000;
    bench.start(config);
    PlanTable plans;
    plans.fallback = tagged_plan(9, 60, kDiscard);
    plans.install(bench);
    const uint32_t state[4] = {1, 2, 3, 4};
    for (unsigned f = 0; f < flows; f++) bench.preload(numbered_flow(800000 + f), state, 0, false);
    const unsigned buckets = 1u << config.table.bucket_log2;
    const unsigned offered = variant ? reads : 0;
    for (unsigned i = 0; i < offered; i++) bench.age_stream(0, (i * 7) % buckets);
    const uint64_t start = bench.cycle();
    for (unsigned f = 0; f < flows; f++) bench.send(numbered_flow(800000 + f), kTcpAck);
    if (!bench.run_until([&] { return bench.dispatched_count() >= flows; }, 1000000)) return;
    const uint64_t traffic_end = bench.cycle();
    const size_t during = bench.age_answers().size();
    if (!bench.run_until([&] { return bench.age_answers().size() >= offered; }, 1000000)) return;
    const uint64_t alone_end = bench.cycle();
    if (!bench.drain()) return;
    bench.finish_checks(true);

    const auto &cycles = bench.dispatch_cycles();
    if (cycles.size() < flows) return;
    per_lookup[variant] = double(cycles[flows - flows / 10] - cycles[flows / 10]) / double(flows - 2 * (flows / 10));
    std::printf("    %s: one lookup per %.2f cycles\n", variant ? "with aging reads" : "lookups alone",
                per_lookup[variant]);
    if (!variant) continue;

    // Answers in request order, each the stored bucket
    unsigned wrong = 0;
    for (unsigned i = 0; i < offered && i < bench.age_answers().size(); i++) {
      const FsBench::AgeAnswer &answer = bench.age_answers()[i];
      const uint32_t bucket = (i * 7) % buckets;
      if (answer.error || answer.line != bench.dram().read_line(bench.ref().bucket_address(bucket))) {
        if (wrong++ < 3) bench.fail("aging read " + std::to_string(i) + " of bucket " + std::to_string(bucket) +
                                    "\n    seen " + line_text(answer.line));
      }
    }
    bench.expect(bench.age_answers().size() == offered, std::to_string(bench.age_answers().size()) + " of " +
                                                             std::to_string(offered) + " aging reads answered");
    const double with_traffic = double(during) / double(traffic_end - start);
    const double alone = double(offered - during) / double(alone_end - traffic_end);
    std::printf("    aging reads: %.4f per cycle beside the lookups (%zu), %.4f per cycle alone, up to %u open\n",
                with_traffic, during, alone, bench.age_reads_open_peak());
    bench.expect(bench.age_reads_open_peak() > 1, "aging reads served one at a time");
    bench.expect(during > 0, "no aging read answered while lookups ran");

    // Hold the aging reads to their floors
    expect_rate_floor(bench, "aging reads beside the lookups", with_traffic, kStatedAgeReadsBeside);
    expect_rate_floor(bench, "aging reads alone", alone, kStatedAgeReadsAlone);
  }
  bench.expect(per_lookup[1] <= per_lookup[0] * 1.01,
               "lookups slowed by aging reads: one per " + std::to_string(per_lookup[1]) + " cycles against " +
                   std::to_string(per_lookup[0]));

  // Hold the lookups beside aging reads to their floor
  expect_cycles_floor(bench, "lookup beside aging reads", per_lookup[1], kStatedAgeLookupCycles);
}

// An insert retire into a full bucket, without auto-insert, then the next packet of the key
void case_insert_full_bucket(FsBench &bench) {
  BenchConfig config = lookup_config();
  config.table.bucket_log2 = 8;
  config.table.auto_insert = false;
  bench.start(config);
  PlanTable plans;
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const FlowSpec target = numbered_flow(3300);
  const uint32_t state[4] = {3, 3, 3, 3};
  for (const FlowSpec &flow : same_bits(target, seed, 0xff, 8, 33000)) bench.preload(flow, state, 0, false);

  // Send the insert and a packet that waits on its lock
  const uint64_t p1 = bench.send(target, kTcpAck);
  const uint64_t p2 = bench.send(target, kTcpAck);
  plans.by_id[p1] = tagged_plan(40, 100, kInsert);
  plans.by_id[p2] = tagged_plan(41, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, p1, kNotFound, "insert into a full bucket");
  check_status(bench, p2, kNotFound, "waiter after the failed insert");
  bench.expect(entry_of(bench, target) < 0, "failed insert left an entry in DRAM");

  // Look the key up once more after the drain
  const uint64_t p3 = bench.send(target, kTcpAck);
  plans.by_id[p3] = tagged_plan(42, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, p3, kNotFound, "key after the failed insert");
  bench.finish_checks(true);
}

// The same with auto-insert on and a bucket filled by SYNs just before, so its slot words are
// still recent. Two SYNs find the bucket full, then the flows send one packet each, spaced.
void case_insert_recent_full_bucket(FsBench &bench) {
  BenchConfig config = lookup_config();
  config.table.bucket_log2 = 4;
  bench.start(config);
  PlanTable plans;
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const FlowSpec first = numbered_flow(3400);
  std::vector<FlowSpec> flows = {first};
  for (const FlowSpec &flow : same_bits(first, seed, 0xf, 10, 34000)) flows.push_back(flow);

  // Send each packet alone, so every insert is decided before the next lookup
  std::vector<std::pair<uint64_t, unsigned>> sent;
  auto one = [&](unsigned index, unsigned flags, unsigned status) {
    const uint64_t id = bench.send(flows[index], flags);
    const unsigned disposition = status == kNotFound ? kInsert : (status == kTableFull ? kDiscard : kWrite);
    plans.by_id[id] = tagged_plan(50 + index, 20, disposition);
    sent.push_back({id, status});
    return bench.drain();
  };
  for (unsigned i = 0; i < 10; i++) {
    if (!one(i, kTcpSyn, i < 8 ? kNew : kTableFull)) return;
  }
  for (unsigned i = 0; i < 11; i++) {
    if (!one(i, kTcpAck, i < 8 ? kHit : kNotFound)) return;
  }
  for (unsigned i = 7; i < 11; i++) {
    if (!one(i, kTcpAck, i < 8 ? kHit : kNotFound)) return;
  }
  for (const auto &item : sent) check_status(bench, item.first, item.second, "packet of the full bucket");
  bench.finish_checks(true);
}

}  // namespace

void set_insert_flow_base(uint32_t base) { insert_flow_base = base; }

std::vector<NamedCase> with_lookup_cases(std::vector<NamedCase> cases) {
  cases.push_back({"write_error_poison", case_write_error});
  cases.push_back({"poison_write_lost_tag", case_poison_write});
  cases.push_back({"age_reads", case_age_reads});
  cases.push_back({"insert_rate", case_insert_rate});
  cases.push_back({"insert_rate_stated", case_insert_rate_stated});
  cases.push_back({"insert_rate_fast_writes", case_insert_rate_fast_writes});
  cases.push_back({"read_error_seq", case_read_error_seq});
  cases.push_back({"age_read_rate", case_age_read_rate});
  cases.push_back({"insert_full_bucket", case_insert_full_bucket});
  cases.push_back({"insert_recent_full_bucket", case_insert_recent_full_bucket});
  return cases;
}

}  // namespace fs
}  // namespace kn
