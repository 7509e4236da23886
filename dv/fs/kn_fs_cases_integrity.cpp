// Flow-table integrity test cases
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kCounterAxiErrors = 23;
constexpr uint64_t kSetMask = 0x1ff;

// Cycles between 64-byte frames at 100 Gb/s and 575 MHz
constexpr double kLineRateCycles = 3.86;

BenchConfig integrity_config() { return bench_config(41); }

uint64_t slot_word(FsBench &bench, unsigned entry) {
  const Line bucket_line = bench.dram().read_line(bench.ref().bucket_address(entry / 8));
  return get64(bucket_line.data() + 8 * (entry % 8));
}

bool state_is(FsBench &bench, uint64_t id, uint32_t tag) {
  const BenchPacket &packet = bench.packet(id);
  for (unsigned i = 0; i < 4; i++) {
    if (packet.bank[28 + i] != tag * 16 + i) return false;
  }
  return true;
}

// Send twelve written flows of other buckets into the cache set of each target. They are sent
// six cycles apart, because sent all at once most of them left the set's older dirty lines in
// place.
std::vector<uint64_t> evict_sets(FsBench &bench, PacketPlans &plans, const std::vector<FlowSpec> &targets,
                                 uint32_t start) {
  std::vector<uint64_t> ids;
  const uint64_t seed = bench.ref().config().seed;
  const uint64_t first = bench.cycle() + 20;
  for (unsigned t = 0; t < targets.size(); t++) {
    const uint32_t bucket = bench.ref().bucket_of(hash_of(targets[t], seed));
    unsigned sent = 0;
    for (const FlowSpec &other : same_bits(targets[t], seed, kSetMask, 40, start + 100 * t)) {
      if (sent == 12 || bench.ref().bucket_of(hash_of(other, seed)) == bucket) continue;
      const uint64_t id = bench.send(other, kTcpSyn, first + 6 * (sent * targets.size() + t));
      plans.by_id[id] = state_plan(start % 1000 + 3, 20, kWrite, 1);
      ids.push_back(id);
      sent++;
    }
  }
  return ids;
}

// An insert retire of a key that DRAM holds when its decision is made. The key is added to DRAM
// while the first packet runs, as software adds a flow, so the insert meets an existing entry.
void case_insert_existing(FsBench &bench) {
  struct Variant {
    const char *name;
    bool auto_insert;
    unsigned others;
    bool add;
    bool poisoned;
    bool syn_waiter;
  };
  const Variant variants[] = {
      {"entry added while the insert runs", false, 0, true, false, false},
      {"full bucket that holds the key", false, 7, true, false, false},
      {"poisoned entry added while the insert runs", false, 0, true, true, false},
      {"SYN of the key waits behind the insert of a new flow", true, 0, false, false, true},
      {"SYN of the key waits behind an insert that finds the entry", true, 3, true, false, true},
  };
  unsigned index = 0;
  for (const Variant &variant : variants) {
    std::printf("    %s\n", variant.name);
    BenchConfig config = integrity_config();
    config.table.bucket_log2 = 8;
    config.table.auto_insert = variant.auto_insert;
    bench.start(config);
    PacketPlans plans(state_plan(5, 30, kDiscard, 0));
    plans.install(bench);
    const uint64_t seed = bench.ref().config().seed;
    const FlowSpec target = numbered_flow(5000 + index);
    const uint32_t other_state[4] = {7, 7, 7, 7};
    for (const FlowSpec &flow : same_bits(target, seed, 0xff, variant.others, 50000 + 100 * index)) {
      bench.preload(flow, other_state, 0, false);
    }

    // Look the key up while DRAM does not hold it, then add it before the retire
    const uint32_t tag = 60 + index;
    const uint64_t p1 = bench.send(target, kTcpAck);
    const uint64_t p2 = bench.send(target, variant.syn_waiter ? kTcpSyn : kTcpAck);
    plans.by_id[p1] = state_plan(tag, 600, kInsert, 2);
    plans.by_id[p2] = state_plan(tag + 20, 20, kWrite, 1);
    if (!await_dispatch(bench, p1)) return;
    check_status(bench, p1, kNotFound, "lookup before the key is stored");
    int stored = -1;
    if (variant.add) {
      const uint32_t state[4] = {0x51, 0x52, 0x53, 0x54};
      bench.preload(target, state, 3, variant.poisoned);
      stored = entry_of(bench, target);
      bench.expect(stored >= 0, "key stored in DRAM while the insert runs");
    }
    if (!bench.drain()) return;

    // The waiter sees the insert's line, or looks the poisoned entry up on its own
    if (variant.poisoned) {
      check_status(bench, p2, kPoisoned, "waiter behind an insert onto a poisoned entry");
    } else {
      check_status(bench, p2, kHit, "waiter behind the insert");
      bench.expect(state_is(bench, p2, tag), "waiter handed the insert's state words");
    }
    const int entry = entry_of(bench, target);
    bench.expect(entry >= 0, "key in DRAM after the insert");
    if (variant.add) bench.expect(entry == stored, "insert kept the stored entry " + std::to_string(stored));

    // The next packet reads the key once more
    const uint64_t p3 = bench.send(target, kTcpAck);
    plans.by_id[p3] = state_plan(tag + 40, 20, kDiscard, 1);
    if (!bench.drain()) return;
    check_status(bench, p3, variant.poisoned ? kPoisoned : kHit, "key after the insert");
    bench.finish_checks(true);
    index++;
  }
}

// Inserts of keys that DRAM holds, as firmware asks for them: after a fill of a line that was
// evicted, and after LOOKUP_ERROR
void case_insert_dram_only(FsBench &bench) {
  for (unsigned variant = 0; variant < 2; variant++) {
    std::printf("    %s\n", variant == 0 ? "flow evicted, insert after its fill" : "insert after LOOKUP_ERROR");
    bench.start(integrity_config());
    PacketPlans plans(state_plan(5, 30, kDiscard, 0));
    plans.install(bench);
    const uint64_t seed = bench.ref().config().seed;
    const FlowSpec target = numbered_flow(5200 + variant);
    const uint32_t state[4] = {0x61, 0x62, 0x63, 0x64};
    bench.preload(target, state, 2, false);
    const int stored = entry_of(bench, target);
    const uint64_t bucket_line = bench.ref().bucket_address(bench.ref().bucket_of(hash_of(target, seed)));

    uint64_t p1 = 0;
    if (variant == 0) {
      // Bring the flow on chip with a write, then push it out to DRAM
      const uint64_t p0 = bench.send(target, kTcpAck);
      plans.by_id[p0] = state_plan(90, 20, kWrite, 1);
      if (!bench.drain()) return;
      evict_sets(bench, plans, {target}, 52000);
      if (!bench.drain()) return;
      p1 = bench.send(target, kTcpAck);
      plans.by_id[p1] = state_plan(91, 40, kInsert, 3);
      if (!bench.drain()) return;
      check_status(bench, p1, kHit, "insert packet of a flow only in DRAM");
    } else {
      bench.set_read_error(bucket_line, true);
      p1 = bench.send(target, kTcpAck);
      plans.by_id[p1] = state_plan(91, 40, kInsert, 3);
      if (!await_dispatch(bench, p1)) return;
      bench.set_read_error(bucket_line, false);
      if (!bench.drain()) return;
      check_status(bench, p1, kLookupError, "insert packet with a bucket read error");
    }

    // One entry of the key, with the insert's state after a fill and the stored one after the error
    const uint64_t p2 = bench.send(target, kTcpAck);
    plans.by_id[p2] = state_plan(92, 20, kDiscard, 1);
    if (!bench.drain()) return;
    check_status(bench, p2, kHit, "next packet of the key");
    if (variant == 0) bench.expect(state_is(bench, p2, 91), "insert acted as write");
    bench.expect(entry_of(bench, target) == stored, "key keeps its entry " + std::to_string(stored));
    bench.finish_checks(true);
  }
}

// 64 flows whose slots carry the poison flag are relearned while on chip, pushed out to DRAM
// and then looked up once each
void case_relearn_many_poisoned(FsBench &bench) {
  bench.start(integrity_config());
  PacketPlans plans(state_plan(5, 30, kDiscard, 0));
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;

  // Store 64 flows of distinct cache sets, poisoned and with a flagged slot
  std::vector<FlowSpec> flows;
  std::set<uint64_t> sets;
  for (uint32_t n = 0; flows.size() < 64; n++) {
    const FlowSpec flow = numbered_flow(54000 + n);
    if (sets.insert(hash_of(flow, seed) & kSetMask).second) flows.push_back(flow);
  }
  const uint32_t state[4] = {0x71, 0x72, 0x73, 0x74};
  std::vector<int> entries;
  for (const FlowSpec &flow : flows) {
    bench.preload(flow, state, 1, true);
    const int entry = entry_of(bench, flow);
    entries.push_back(entry);
    if (entry < 0) continue;
    const uint64_t bucket_address = bench.ref().bucket_address(unsigned(entry) / 8);
    Line row = bench.dram().read_line(bucket_address);
    put64(row.data() + 8 * (entry % 8), get64(row.data() + 8 * (entry % 8)) | kSlotPoison);
    bench.dram().write_line(bucket_address, row);
  }
  std::printf("    %zu flows stored with a flagged slot\n", flows.size());

  // Each flow reads POISONED and is relearned while its line is on chip
  std::vector<uint64_t> first;
  for (unsigned i = 0; i < flows.size(); i++) {
    const uint64_t id = bench.send(flows[i], kTcpAck);
    plans.by_id[id] = state_plan(100 + i, 30, kRelearn, 2);
    first.push_back(id);
  }
  if (!bench.drain()) return;
  for (uint64_t id : first) check_status(bench, id, kPoisoned, "flagged flow before its relearn");

  // Push every relearned line out to DRAM in rounds of new flows in the sets that still hold one,
  // then look each flow up once
  unsigned flagged = 0;
  unsigned written = 0;
  for (unsigned round = 0; round < 10 && written < flows.size(); round++) {
    std::vector<FlowSpec> held;
    for (unsigned i = 0; i < flows.size(); i++) {
      const Line line = bench.dram().read_line(bench.ref().entry_address(unsigned(entries[i])));
      if (entries[i] >= 0 && (line[kLineHw] & kHwPoison)) held.push_back(flows[i]);
    }
    evict_sets(bench, plans, held, 300000 + 40000 * round);
    if (!bench.drain()) return;
    flagged = 0;
    written = 0;
    for (int entry : entries) {
      if (entry < 0) continue;
      if (slot_word(bench, unsigned(entry)) & kSlotPoison) flagged++;
      if (!(bench.dram().read_line(bench.ref().entry_address(unsigned(entry)))[kLineHw] & kHwPoison)) written++;
    }
    std::printf("    round %u: %u relearned lines written back, %u slots flagged\n", round, written, flagged);
  }
  bench.expect(written == flows.size(), "every relearned line written back");
  bench.expect(flagged == 0, std::to_string(flagged) + " slots still flagged after the relearned lines were written");
  std::vector<uint64_t> second;
  for (unsigned i = 0; i < flows.size(); i++) {
    const uint64_t id = bench.send(flows[i], kTcpAck);
    plans.by_id[id] = state_plan(200 + i, 30, kDiscard, 2);
    second.push_back(id);
  }
  if (!bench.drain()) return;
  unsigned hits = 0;
  for (unsigned i = 0; i < second.size(); i++) {
    check_status(bench, second[i], kHit, "relearned flow read again");
    if (bench.packet(second[i]).status == kHit && state_is(bench, second[i], 100 + i)) hits++;
  }
  std::printf("    %u of %zu relearned flows hit with their relearned state\n", hits, flows.size());
  bench.expect(hits == flows.size(), "every relearned flow hit with its relearned state");
  bench.finish_checks(true);
}

// Send packets at the line rate and return the cycles per dispatch over the burst
double line_rate_burst(FsBench &bench, PacketPlans &plans, const std::vector<FlowSpec> &flows, unsigned count) {
  const uint64_t start = bench.cycle() + 20;
  std::vector<uint64_t> ids;
  for (unsigned i = 0; i < count; i++) {
    const uint64_t id = bench.send(flows[i % flows.size()], kTcpAck, start + uint64_t(i * kLineRateCycles));
    plans.by_id[id] = state_plan(300 + i % flows.size(), 40, kDiscard, 1);
    ids.push_back(id);
  }
  if (!bench.drain()) return 0.0;
  uint64_t last = 0;
  for (uint64_t id : ids) last = std::max(last, bench.packet(id).dispatch_cycle);
  return double(last - start) / double(count);
}

// 100 DRAM write errors on the writes of distinct flows under line-rate traffic. Every failed
// write must leave the write buffer, the flows must read as the specification says, and the
// block must drain and run at the line rate again.
void case_write_errors_free_entries(FsBench &bench) {
  bench.start(integrity_config());
  PacketPlans plans(state_plan(5, 30, kDiscard, 0));
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const unsigned errors_before = bench.events()[kCounterAxiErrors];

  // New flows in buckets of their own, so each insert claims slot 0 of its bucket
  std::vector<FlowSpec> fresh;
  std::set<uint32_t> buckets;
  for (uint32_t n = 0; fresh.size() < 1200; n++) {
    const FlowSpec flow = numbered_flow(80000 + n);
    if (buckets.insert(bench.ref().bucket_of(hash_of(flow, seed))).second) fresh.push_back(flow);
  }

  // Fail the entry line of 60 inserts and the slot word of 20 more, once each
  unsigned armed = 0;
  for (unsigned i = 0; i < fresh.size(); i += 15) {
    const uint32_t bucket = bench.ref().bucket_of(hash_of(fresh[i], seed));
    const uint64_t address = (armed % 4 == 3) ? bench.ref().bucket_address(bucket) : bench.ref().entry_address(bucket * 8);
    bench.dram().config().write_errors_next[address] = {armed % 2 ? sys::kRespDecerr : sys::kRespSlverr};
    armed++;
  }
  std::printf("    %u inserts armed to fail once, SYNs offered at the line rate\n", armed);
  const uint64_t start = bench.cycle() + 20;
  for (unsigned i = 0; i < fresh.size(); i++) {
    const uint64_t id = bench.send(fresh[i], kTcpSyn, start + uint64_t(i * kLineRateCycles));
    plans.by_id[id] = state_plan(400 + i, 40, kWrite, 1);
  }
  if (!bench.drain()) return;
  const unsigned insert_errors = bench.events()[kCounterAxiErrors] - errors_before;
  bench.expect(insert_errors == armed, std::to_string(insert_errors) + " insert write errors counted");
  bench.expect(bench.top()->flk_idle, "write buffer empty after the failed inserts");

  // Fail the eviction of 20 written flows of distinct cache sets
  std::vector<FlowSpec> evicted;
  std::set<uint64_t> sets;
  for (unsigned i = 1; i < fresh.size() && evicted.size() < 20; i += 15) {
    const uint64_t set = hash_of(fresh[i], seed) & kSetMask;
    if (sets.insert(set).second) evicted.push_back(fresh[i]);
  }
  for (unsigned i = 0; i < evicted.size(); i++) {
    const uint64_t id = bench.send(evicted[i], kTcpAck);
    plans.by_id[id] = state_plan(500 + i, 20, kWrite, 1);
  }
  if (!bench.drain()) return;
  std::vector<uint64_t> evicted_lines;
  for (const FlowSpec &flow : evicted) {
    const uint32_t bucket = bench.ref().bucket_of(hash_of(flow, seed));
    evicted_lines.push_back(bench.ref().entry_address(bucket * 8));
    bench.dram().config().write_errors_next[evicted_lines.back()] = {sys::kRespSlverr};
  }
  // Push the written flows out in rounds. A flow whose eviction took its error reads as
  // poisoned from then on.
  auto &armed_lines = bench.dram().config().write_errors_next;
  std::vector<bool> taken(evicted.size(), false);
  for (unsigned round = 0; round < 12; round++) {
    std::vector<FlowSpec> held;
    for (unsigned i = 0; i < evicted.size(); i++) {
      if (!taken[i]) held.push_back(evicted[i]);
    }
    if (held.empty()) break;
    evict_sets(bench, plans, held, 300000 + 40000 * round);
    if (!bench.drain()) return;
    unsigned count = 0;
    for (unsigned i = 0; i < evicted.size(); i++) {
      if (!taken[i] && armed_lines.count(evicted_lines[i]) == 0) {
        taken[i] = true;
        bench.ref().lose_write(key_of(evicted[i]));
      }
      count += taken[i];
    }
    std::printf("    round %u: %u of %zu evictions failed\n", round, count, evicted.size());
  }
  for (unsigned i = 0; i < evicted.size(); i++) {
    bench.expect(taken[i], "eviction of written flow " + std::to_string(i) + " took its write error");
    if (!taken[i]) armed_lines.erase(evicted_lines[i]);
  }
  const unsigned errors = bench.events()[kCounterAxiErrors] - errors_before;
  std::printf("    %u write errors in all, %u on inserts and %u on evictions\n", errors, insert_errors,
              errors - insert_errors);
  bench.expect(errors == armed + evicted.size(), std::to_string(errors) + " write errors counted");
  for (const FlowSpec &flow : evicted) {
    const int entry = entry_of(bench, flow);
    bench.expect(entry >= 0 && (slot_word(bench, unsigned(entry)) & kSlotPoison), "evicted flow's slot flagged");
  }

  // The block has drained, every free count is back at its reset value
  bench.expect(bench.top()->status_drained, "STATUS.DRAINED after the write errors");
  bench.expect(bench.top()->flk_idle, "write buffer empty after the write errors");
  bench.expect(bench.top()->flk_free_slots == kReadSlots, "every read slot free");
  bench.expect(bench.free_locks() == 256, "every lock free");

  // The inserted flows read as stored, the evicted ones as POISONED until relearned
  std::vector<uint64_t> checks;
  for (unsigned i = 0; i < fresh.size(); i += 15) {
    const uint64_t id = bench.send(fresh[i], kTcpAck);
    plans.by_id[id] = state_plan(600 + i, 20, kDiscard, 1);
    checks.push_back(id);
  }
  std::vector<uint64_t> relearns;
  for (unsigned i = 0; i < evicted.size(); i++) {
    const uint64_t id = bench.send(evicted[i], kTcpAck);
    plans.by_id[id] = state_plan(700 + i, 20, kRelearn, 1);
    relearns.push_back(id);
  }
  if (!bench.drain()) return;
  for (uint64_t id : checks) check_status(bench, id, kHit, "insert whose write failed once");
  for (unsigned i = 0; i < relearns.size(); i++) {
    if (taken[i]) check_status(bench, relearns[i], kPoisoned, "flow whose eviction failed");
  }

  // Hits at the line rate run at the line rate again
  std::vector<FlowSpec> hot(fresh.end() - 200, fresh.end());
  line_rate_burst(bench, plans, hot, 200);
  const double cycles = line_rate_burst(bench, plans, hot, 2000);
  std::printf("    2000 hits after the errors: one dispatch per %.2f cycles\n", cycles);
  bench.expect(cycles > 0.0 && cycles <= kLineRateCycles * 1.02,
               "hits after the write errors: one per " + std::to_string(cycles) + " cycles");
  bench.finish_checks(true);
}

// SYNs of 20 new flows in one cache set, with DRAM refusing the first write of every entry line
// and every write of a line while a refused write of it is unanswered. Eight flows hold the
// set's ways, so the lines of the other twelve are written through at their retires, while
// their insert lines are still unanswered. Three of them are killed (their dispatched line is
// written through), three retire write, three are followed at once by a packet that retires
// write (a chain of three writes), and three by a packet that retires delete. A later SYN of
// each flow must read HIT with its state, or NEW after the delete, and no bucket may hold two
// slots of one key.
void case_insert_write_refused_twice(FsBench &bench) {
  enum Group { kKilled, kWritten, kChained, kDeleted };
  static const char *const group_names[4] = {"killed", "written", "chained", "deleted"};
  const unsigned log2_sizes[2] = {12, 16};
  for (unsigned run = 0; run < 2; run++) {
    std::printf("    %u buckets, entry writes answered after 100 cycles\n", 1u << log2_sizes[run]);
    BenchConfig config = integrity_config();
    config.table.bucket_log2 = log2_sizes[run];
    config.dram.write_latency = 100;
    config.refuse_entry_writes = true;
    bench.start(config);
    PacketPlans plans(state_plan(5, 30, kDiscard, 0));
    plans.install(bench);
    const uint64_t seed = bench.ref().config().seed;
    const unsigned errors_before = bench.events()[kCounterAxiErrors];

    // Hold every way of the set with eight flows
    const FlowSpec anchor = numbered_flow(91000 + 100 * run);
    std::vector<FlowSpec> flows = same_bits(anchor, seed, kSetMask, 19, 92000 + 5000 * run);
    flows.insert(flows.begin(), anchor);
    std::vector<uint64_t> holders;
    for (unsigned i = 0; i < 8; i++) {
      const uint64_t id = bench.send(flows[i], kTcpSyn);
      plans.by_id[id] = state_plan(800 + i, 1000000000u, kWrite, 1);
      holders.push_back(id);
    }
    if (!bench.run_until([&] { return bench.dispatched_count() >= 8; }, 20000)) return;

    // Send the other twelve SYNs 40 cycles apart, with a second packet right behind some
    std::vector<uint64_t> first;
    std::vector<uint64_t> follow;
    for (unsigned i = 8; i < flows.size(); i++) {
      const unsigned group = (i - 8) % 4;
      const uint64_t at = bench.cycle() + 20 + 40 * (i - 8);
      const uint64_t id = bench.send(flows[i], kTcpSyn, at);
      Plan plan = state_plan(800 + i, 20, kWrite, 1);
      plan.fault = group == kKilled ? 1 : 0;
      plans.by_id[id] = plan;
      first.push_back(id);
      if (group == kChained || group == kDeleted) {
        const uint64_t next = bench.send(flows[i], kTcpAck, at + 1);
        plans.by_id[next] = state_plan(850 + i, 20, group == kDeleted ? kDelete : kWrite, 1);
        follow.push_back(next);
      }
    }
    if (!bench.run_until([&] { return bench.retired(first.back()) && bench.retired(follow.back()); }, 40000)) return;
    for (uint64_t id : holders) bench.retire_now(id);
    if (!bench.drain()) return;
    for (uint64_t id : holders) check_status(bench, id, kNew, "SYN of a flow that holds a way");
    for (uint64_t id : first) check_status(bench, id, kNew, "SYN into the held set");
    for (uint64_t id : follow) check_status(bench, id, kHit, "packet right behind a SYN");

    // Count the refusals, and the lines of each group refused behind an earlier refusal
    std::map<uint64_t, unsigned> refusals;
    for (const auto &event : bench.dram().error_events()) {
      if (event.write) refusals[event.address]++;
    }
    unsigned refused = 0;
    for (const auto &line : refusals) refused += line.second;
    unsigned again[4] = {};
    unsigned most[4] = {};
    for (unsigned i = 8; i < flows.size(); i++) {
      const unsigned group = (i - 8) % 4;
      const unsigned entry = bench.packet(first[i - 8]).bank[26] >> 8 & 0x3fffff;
      const unsigned count = refusals[bench.ref().entry_address(entry)];
      again[group] += count > 1;
      most[group] = std::max(most[group], count);
    }
    const unsigned errors = bench.events()[kCounterAxiErrors] - errors_before;
    std::printf("    %u entry line writes refused\n", refused);
    for (unsigned group = 0; group < 4; group++) {
      std::printf("    %s: %u of 3 lines refused more than once, at most %u times\n", group_names[group],
                  again[group], most[group]);
    }
    bench.expect(errors == refused, std::to_string(errors) + " write errors counted for " + std::to_string(refused) +
                                        " refusals");
    bench.expect(again[kKilled] > 0 && again[kWritten] > 0 && again[kDeleted] > 0 && most[kChained] > 2,
                 "a group's line writes were not refused behind its insert line, so the case proves nothing");
    bench.expect(bench.top()->flk_idle, "write buffer empty after the refusals");

    // A SYN of every flow must find it with its state and insert nothing, or insert it again
    // after the delete
    std::vector<uint64_t> second;
    for (unsigned i = 0; i < flows.size(); i++) {
      const uint64_t id = bench.send(flows[i], kTcpSyn);
      plans.by_id[id] = state_plan(900 + i, 20, kDiscard, 1);
      second.push_back(id);
    }
    if (!bench.drain()) return;
    unsigned found = 0;
    for (unsigned i = 0; i < flows.size(); i++) {
      const int group = i < 8 ? -1 : int((i - 8) % 4);
      const unsigned want = group == kDeleted ? kNew : kHit;
      const BenchPacket &packet = bench.packet(second[i]);
      bench.expect(packet.status == want, "second SYN of flow " + std::to_string(i) + " expected " +
                                              status_name(want) + " seen " + status_name(packet.status));
      const uint32_t tag = group == kChained ? 850 + i : 800 + i;
      if (packet.status == want && (group == kKilled || group == kDeleted || state_is(bench, second[i], tag))) found++;
    }
    std::printf("    %u of %zu flows read as expected\n", found, flows.size());
    bench.expect(found == flows.size(), std::to_string(found) + " flows read as expected");
    bench.finish_checks(true);
  }
}

}  // namespace

std::vector<NamedCase> with_integrity_cases(std::vector<NamedCase> cases) {
  cases.push_back({"insert_existing_entry", case_insert_existing});
  cases.push_back({"insert_dram_only", case_insert_dram_only});
  cases.push_back({"relearn_many_poisoned", case_relearn_many_poisoned});
  cases.push_back({"write_errors_free_entries", case_write_errors_free_entries});
  cases.push_back({"insert_write_refused_twice", case_insert_write_refused_twice});
  return cases;
}

}  // namespace fs
}  // namespace kn
