// Flow-state test cases
#include <cstdio>
#include <map>
#include <set>

#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kForever = 1000000000u;

BenchConfig base_config() { return bench_config(11); }

Plan write_plan(uint32_t tag, unsigned delay, unsigned disposition = kWrite) {
  Plan plan;
  plan.delay = delay;
  plan.disposition = disposition;
  plan.age_class = tag % 8;
  for (unsigned i = 0; i < 4; i++) plan.state[i] = tag * 16 + i;
  plan.results = 1 + tag % 2;
  plan.result[0] = 0x100 | (tag & 0xff) << 16 | 1;
  plan.result[1] = 0x200 | 2;
  return plan;
}

// Plans by packet, written with tag 7 for the rest
struct Plans : PacketPlans {
  Plans() : PacketPlans(write_plan(7, 30)) {}
};

void finish(FsBench &bench, bool table = true) {
  bench.drain();
  bench.finish_checks(table);
}

// Each packet sees the line its predecessor left, on one flow
void case_smoke(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(1);
  const uint64_t first = bench.send(flow, kTcpSyn);
  std::vector<uint64_t> ids;
  for (unsigned i = 0; i < 6; i++) {
    const uint64_t id = bench.send(flow, kTcpAck);
    plans.by_id[id] = write_plan(100 + i, 20 + 40 * i, i == 3 ? kDiscard : kWrite);
    ids.push_back(id);
  }
  plans.by_id[first] = write_plan(99, 50, kInsert);
  finish(bench);
  check_status(bench, first, kNew, "first SYN");
  for (uint64_t id : ids) check_status(bench, id, kHit, "later packets");
}

// DR-1: a retire and a new lookup of the flow within a few cycles of each other
void case_dr1(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const unsigned delay = 300;
  for (int offset = -6; offset <= 6; offset++) {
    const FlowSpec flow = numbered_flow(200 + unsigned(offset + 6));
    const uint64_t first = bench.send(flow, kTcpSyn);
    plans.by_id[first] = write_plan(300 + unsigned(offset + 6), delay);
    if (!await_dispatch(bench, first)) return;
    const uint64_t at = uint64_t(int64_t(bench.packet(first).dispatch_cycle + delay) + offset);
    const uint64_t second = bench.send(flow, kTcpAck, at);
    plans.by_id[second] = write_plan(400 + unsigned(offset + 6), 10);
    const uint64_t third = bench.send(flow, kTcpAck, at + 1);
    plans.by_id[third] = write_plan(500, 10, kDiscard);
    bench.drain();
    check_status(bench, second, kHit, "lookup next to the retire");
    check_status(bench, third, kHit, "following packet");
  }
  finish(bench);
}

// DR-2: write, then discard or a kill, then a read sees the write
void case_dr2(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  for (unsigned variant = 0; variant < 2; variant++) {
    const FlowSpec flow = numbered_flow(600 + variant);
    const uint64_t p1 = bench.send(flow, kTcpSyn);
    const uint64_t p2 = bench.send(flow, kTcpAck);
    const uint64_t p3 = bench.send(flow, kTcpAck);
    plans.by_id[p1] = write_plan(610 + variant, 200);
    Plan scratch = write_plan(620 + variant, 20, kDiscard);
    if (variant == 1) scratch.fault = 1;
    plans.by_id[p2] = scratch;
    plans.by_id[p3] = write_plan(630, 20, kDiscard);
    bench.drain();
    check_status(bench, p2, kHit, "waiter after write");
    check_status(bench, p3, kHit, variant ? "read after kill" : "read after discard");
  }
  finish(bench);
}

// DR-3 and R-4: delete with waiters; the waiter looks up again and a SYN waiter is inserted
void case_dr3(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {1, 2, 3, 4};
  const FlowSpec plain = numbered_flow(700);
  const FlowSpec syn = numbered_flow(701);
  bench.preload(plain, state, 1, false);
  bench.preload(syn, state, 1, false);
  const uint64_t a1 = bench.send(plain, kTcpAck | kTcpRst);
  const uint64_t a2 = bench.send(plain, kTcpAck);
  const uint64_t b1 = bench.send(syn, kTcpAck | kTcpRst);
  const uint64_t b2 = bench.send(syn, kTcpSyn);
  const uint64_t b3 = bench.send(syn, kTcpAck);
  plans.by_id[a1] = write_plan(710, 200, kDelete);
  plans.by_id[a2] = write_plan(711, 20, kWrite);
  plans.by_id[b1] = write_plan(720, 200, kDelete);
  plans.by_id[b2] = write_plan(721, 20, kWrite);
  plans.by_id[b3] = write_plan(722, 20, kDiscard);
  finish(bench);
  check_status(bench, a1, kHit, "delete owner");
  check_status(bench, a2, kNotFound, "waiter after delete");
  check_status(bench, b2, kNew, "SYN waiter after delete");
  check_status(bench, b3, kHit, "packet after the re-inserted flow");
}

// Same-set flows for eviction and pinning
std::vector<FlowSpec> set_family(const BenchConfig &config, const FlowSpec &target, unsigned count, uint32_t start) {
  return same_bits(target, config.table.seed, 0x1ff, count, start);
}

// DR-4 and the eviction corner: a dirty line is evicted, reinstalled from the write buffer, updated
void case_dr4(FsBench &bench) {
  BenchConfig config = base_config();
  config.dram.write_latency = 3000;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(800);
  const uint64_t p1 = bench.send(flow, kTcpSyn);
  plans.by_id[p1] = write_plan(801, 20);
  if (!bench.drain(10000) && bench.errors()) return;

  // Fill the set with twelve other dirty flows so that the first is evicted
  for (const FlowSpec &other : set_family(config, flow, 12, 5000)) {
    const uint64_t id = bench.send(other, kTcpSyn);
    plans.by_id[id] = write_plan(802, 10);
  }
  bench.run_until([&] { return bench.dispatched_count() >= 13; }, 20000);

  // The eviction write is still in flight when the flow comes back
  const uint64_t p2 = bench.send(flow, kTcpAck);
  const uint64_t p3 = bench.send(flow, kTcpAck);
  const uint64_t p4 = bench.send(flow, kTcpAck, bench.cycle() + 600);
  plans.by_id[p2] = write_plan(810, 30);
  plans.by_id[p3] = write_plan(811, 30, kDiscard);
  plans.by_id[p4] = write_plan(812, 30, kDiscard);
  finish(bench);
  check_status(bench, p2, kHit, "reinstalled line");
  check_status(bench, p3, kHit, "waiter");
  check_status(bench, p4, kHit, "later lookup");
}

// DR-7 and claim visibility: inserts into one bucket whose reads return after later writes
void case_dr7(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 6;
  config.dram.write_latency = 4;
  config.dram.jitter = 300;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  for (unsigned round = 0; round < 4; round++) {
    const FlowSpec target = numbered_flow(900 + round);
    auto family = same_bits(target, config.table.seed, (1u << config.table.bucket_log2) - 1, 8, 10000 + round * 4000);
    family.insert(family.begin(), target);
    std::vector<uint64_t> ids;
    for (const FlowSpec &flow : family) ids.push_back(bench.send(flow, kTcpSyn));
    bench.drain();
    unsigned inserted = 0;
    unsigned full = 0;
    for (uint64_t id : ids) {
      inserted += bench.packet(id).status == kNew;
      full += bench.packet(id).status == kTableFull;
    }
    bench.expect(inserted == 8 && full == 1, "nine SYNs into one bucket: " + std::to_string(inserted) +
                                                 " NEW and " + std::to_string(full) + " TABLE_FULL");
    bench.ref().settle();
  }
  finish(bench);
}

// DR-12: eight locked flows in one cache set, then a ninth that misses and a ninth that inserts
void case_dr12(FsBench &bench) {
  BenchConfig config = base_config();
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec anchor = numbered_flow(1200);
  auto family = set_family(config, anchor, 9, 20000);
  family.insert(family.begin(), anchor);
  const uint32_t state[4] = {5, 6, 7, 8};
  bench.preload(family[8], state, 2, false);

  // Lock eight flows of the set and keep their threads
  std::vector<uint64_t> holders;
  for (unsigned i = 0; i < 8; i++) {
    const uint64_t id = bench.send(family[i], kTcpSyn);
    plans.by_id[id] = write_plan(1210 + i, kForever);
    holders.push_back(id);
  }
  bench.run_until([&] { return bench.dispatched_count() >= 8; }, 20000);
  const uint64_t miss = bench.send(family[8], kTcpAck);
  const uint64_t insert = bench.send(family[9], kTcpSyn);
  const uint64_t miss_next = bench.send(family[8], kTcpAck);
  plans.by_id[miss] = write_plan(1220, 40);
  plans.by_id[insert] = write_plan(1221, 40, kInsert);
  plans.by_id[miss_next] = write_plan(1222, 40, kDiscard);
  bench.run_until([&] { return bench.retired(miss_next) && bench.retired(insert); }, 30000);
  check_status(bench, miss, kHit, "miss into a pinned set");
  check_status(bench, insert, kNew, "insert into a pinned set");
  check_status(bench, miss_next, kHit, "waiter behind the pinned-set miss");

  // Release the holders and read every flow once more
  for (uint64_t id : holders) bench.retire_now(id);
  std::vector<uint64_t> after;
  for (const FlowSpec &flow : family) after.push_back(bench.send(flow, kTcpAck));
  finish(bench);
  for (uint64_t id : after) check_status(bench, id, kHit, "after the pinned set drained");
}

// two flows that share bits 40:0 of their hash and so share a lock
void case_r5(FsBench &bench) {
  BenchConfig config = base_config();
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {0xa, 0xb, 0xc, 0xd};
  for (unsigned variant = 0; variant < 3; variant++) {
    const FlowSpec first = numbered_flow(1300 + variant);
    const FlowSpec twin = lock_twin(first, config.table.seed, variant);
    bench.preload(first, state, 3, false);
    const uint64_t p1 = bench.send(first, kTcpAck);
    const uint64_t p2 = bench.send(twin, variant == 2 ? kTcpSyn : kTcpAck);
    const uint64_t p3 = bench.send(first, kTcpAck);
    plans.by_id[p1] = write_plan(1310 + variant, 200);
    plans.by_id[p2] = write_plan(1320 + variant, 20, variant == 2 ? kWrite : kInsert);
    plans.by_id[p3] = write_plan(1330, 20, kDiscard);
    bench.drain();
    const BenchPacket &seen = bench.packet(p2);
    bench.expect(seen.dispatched && seen.status != kHit && seen.status != kPoisoned,
                 "twin waiter must not be dispatched with the first flow's line as its own");
    check_status(bench, p3, kHit, "first flow after its twin");
  }
  finish(bench);
}

// A full bucket on insert, then room again after a delete
void case_table_full(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 8;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec target = numbered_flow(1400);
  auto fillers = same_bits(target, config.table.seed, 0xff, 8, 30000);
  const uint32_t state[4] = {1, 1, 1, 1};
  for (const FlowSpec &flow : fillers) bench.preload(flow, state, 0, false);
  const uint64_t p1 = bench.send(target, kTcpSyn);
  const uint64_t p2 = bench.send(target, kTcpSyn);
  plans.by_id[p1] = write_plan(1410, 100, kInsert);
  plans.by_id[p2] = write_plan(1411, 20, kDiscard);
  bench.drain();
  check_status(bench, p1, kTableFull, "SYN into a full bucket");
  check_status(bench, p2, kTableFull, "waiter after a failed insert");

  // Delete one filler; the next SYN takes its slot
  const uint64_t gone = bench.send(fillers[3], kTcpAck | kTcpFin);
  plans.by_id[gone] = write_plan(1412, 20, kDelete);
  bench.drain();
  bench.ref().settle();
  const uint64_t p3 = bench.send(target, kTcpSyn);
  plans.by_id[p3] = write_plan(1413, 20, kWrite);
  finish(bench);
  check_status(bench, gone, kHit, "filler before its delete");
  check_status(bench, p3, kNew, "SYN after a delete freed a slot");
}

// A fault retire: state as before, lock passed on, packet punted
void case_fault(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(1500);
  const uint64_t p1 = bench.send(flow, kTcpSyn);
  const uint64_t p2 = bench.send(flow, kTcpAck);
  const uint64_t p3 = bench.send(flow, kTcpAck);
  plans.by_id[p1] = write_plan(1510, 30);
  Plan killed = write_plan(1511, 150, kWrite);
  killed.fault = 1;
  plans.by_id[p2] = killed;
  Plan illegal = write_plan(1512, 20, kDelete);
  illegal.fault = 2;
  plans.by_id[p3] = illegal;
  const uint64_t p4 = bench.send(flow, kTcpAck);
  plans.by_id[p4] = write_plan(1513, 20, kDiscard);
  finish(bench);
  check_status(bench, p4, kHit, "packet after two kills");
}

// A lookup that gets SLVERR, and the next packet looks up again
void case_lookup_error(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {9, 8, 7, 6};
  const FlowSpec flow = numbered_flow(1600);
  const FlowSpec second = numbered_flow(1601);
  bench.preload(flow, state, 1, false);
  bench.preload(second, state, 1, false);
  const uint64_t hash = hash_of(flow, base_config().table.seed);
  const uint64_t bucket_line = bench.ref().bucket_address(bench.ref().bucket_of(hash));
  bench.set_read_error(bucket_line, true);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  const uint64_t p2 = bench.send(flow, kTcpAck);
  plans.by_id[p1] = write_plan(1610, 300, kWrite);
  plans.by_id[p2] = write_plan(1611, 20, kDiscard);
  if (!await_dispatch(bench, p1)) return;
  bench.set_read_error(bucket_line, false);
  bench.drain();
  check_status(bench, p1, kLookupError, "bucket read with SLVERR");
  check_status(bench, p2, kHit, "waiter looks up again");

  // An error on the entry line read
  const uint64_t hash2 = hash_of(second, base_config().table.seed);
  uint64_t entry_line = 0;
  for (unsigned way = 0; way < 8; way++) {
    const uint32_t entry = bench.ref().bucket_of(hash2) * 8 + way;
    const Line line = bench.dram().read_line(bench.ref().entry_address(entry));
    if (line[kLineHw] & kHwValid && line[0] == key_of(second)[0] && line[13] == key_of(second)[13]) {
      entry_line = bench.ref().entry_address(entry);
    }
  }
  bench.set_read_error(entry_line, true);
  const uint64_t q1 = bench.send(second, kTcpAck);
  plans.by_id[q1] = write_plan(1620, 20, kInsert);
  if (!await_dispatch(bench, q1)) return;
  bench.set_read_error(entry_line, false);
  const uint64_t q2 = bench.send(second, kTcpAck);
  plans.by_id[q2] = write_plan(1621, 20, kDiscard);
  finish(bench);
  check_status(bench, q1, kLookupError, "entry read with SLVERR");
  check_status(bench, q2, kHit, "next packet after the entry error");
}

// Packets without a flow key and the four malformed actions
void case_malformed(FsBench &bench) {
  for (unsigned setup = 0; setup < 2; setup++) {
    BenchConfig config = base_config();
    const unsigned l4_action = setup ? 2 : 1;
    const unsigned ip_action = setup ? 1 : 3;
    config.malformed_actions = uint64_t(l4_action) << (2 * 19) | uint64_t(ip_action) << (2 * 6);
    bench.start(config);
    Plans plans;
    plans.install(bench);
    std::vector<uint64_t> ids;
    for (unsigned i = 0; i < 6; i++) {
      const FlowSpec flow = numbered_flow(1700 + i);
      std::vector<uint8_t> bytes = build_frame(flow, kTcpAck, 64);
      if (i % 3 == 0) spoil_ipv4_checksum(bytes);
      if (i % 3 == 1) spoil_l4_checksum(bytes);
      if (i % 3 == 2) {
        bytes[12] = 0x08;
        bytes[13] = 0x06;
      }
      ids.push_back(bench.send_frame(bytes, false));
      ids.push_back(bench.send(flow, kTcpSyn));
    }
    finish(bench);
    for (uint64_t id : ids) {
      const BenchPacket &packet = bench.packet(id);
      const unsigned code = packet.frame.parse.code;
      const unsigned action = code ? unsigned(config.malformed_actions >> (2 * code)) & 3 : 0;
      if (action >= 2) {
        bench.expect(!packet.dispatched && packet.recorded, "malformed drop or punt without dispatch");
      } else if (!packet.frame.packet.flow_key) {
        check_status(bench, id, kNoFlow, "packet without a flow key");
      }
    }
  }
}

// Poison in DRAM, kept by write, cleared by relearn
void case_poison(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {3, 3, 3, 3};
  const FlowSpec flow = numbered_flow(1800);
  bench.preload(flow, state, 4, true);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  const uint64_t p2 = bench.send(flow, kTcpAck);
  const uint64_t p3 = bench.send(flow, kTcpAck);
  plans.by_id[p1] = write_plan(1810, 20, kWrite);
  plans.by_id[p2] = write_plan(1811, 20, kRelearn);
  plans.by_id[p3] = write_plan(1812, 20, kDiscard);
  finish(bench);
  check_status(bench, p1, kPoisoned, "poisoned entry");
  check_status(bench, p2, kPoisoned, "write keeps the poison");
  check_status(bench, p3, kHit, "relearn clears the poison");
}

// Delete and insert racing on one slot with slow writes (protocol model's delete rules)
void case_delete_races(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 4;
  config.dram.write_latency = 1500;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec target = numbered_flow(1900);
  auto family = same_bits(target, config.table.seed, 0xf, 3, 40000);

  // An inserted flow deleted before its entry line lands
  const uint64_t p1 = bench.send(target, kTcpSyn);
  plans.by_id[p1] = write_plan(1910, 5, kDelete);

  // A slot freed by a delete whose write is still pending, claimed again at once
  const uint64_t q1 = bench.send(family[0], kTcpSyn);
  plans.by_id[q1] = write_plan(1911, 5, kDelete);
  const uint64_t q2 = bench.send(family[1], kTcpSyn, 400);
  const uint64_t q3 = bench.send(family[0], kTcpAck, 450);
  const uint64_t q4 = bench.send(target, kTcpAck, 500);
  plans.by_id[q2] = write_plan(1912, 5, kWrite);
  finish(bench);
  check_status(bench, p1, kNew, "insert");
  check_status(bench, q3, kNotFound, "deleted flow");
  check_status(bench, q4, kNotFound, "deleted fresh insert");
}

// Random traffic over a few flows or many flows
void random_traffic(FsBench &bench, unsigned flows, unsigned packets, unsigned max_delay, bool reset) {
  BenchConfig config = base_config();
  config.dram.jitter = 80;
  config.dram.ar_stall = 0.1;
  config.dram.aw_stall = 0.1;
  config.dram.w_stall = 0.1;
  config.cycle_limit = 4000000;
  config.seed = flows * 31 + packets;
  bench.start(config);
  bench.set_policy([max_delay](const BenchPacket &packet, std::mt19937_64 &random) {
    Plan plan;
    plan.delay = 4 + unsigned(random() % max_delay);
    const unsigned pick = unsigned(random() % 100);
    plan.disposition = pick < 45 ? kWrite : pick < 75 ? kDiscard : pick < 85 ? kInsert : pick < 92 ? kRelearn : kDelete;
    if (packet.status == kAlias && plan.disposition == kDelete) plan.disposition = kDiscard;
    plan.age_class = unsigned(random() % 8);
    for (unsigned i = 0; i < 4; i++) plan.state[i] = uint32_t(random());
    plan.fault = random() % 100 < 3 ? 1 + unsigned(random() % 7) : 0;
    plan.results = unsigned(random() % 3);
    plan.result[0] = uint32_t(random());
    plan.result[1] = uint32_t(random());
    return plan;
  });
  std::mt19937_64 &random = bench.random();
  const uint32_t state[4] = {1, 2, 3, 4};
  for (unsigned f = 0; f < flows; f += 2) bench.preload(numbered_flow(60000 + f), state, 0, false);
  uint64_t at = 0;
  for (unsigned i = 0; i < packets; i++) {
    const FlowSpec flow = numbered_flow(60000 + unsigned(random() % flows));
    const unsigned pick = unsigned(random() % 10);
    const unsigned flags = pick < 3 ? kTcpSyn : pick < 4 ? kTcpAck | kTcpFin : kTcpAck;
    at += random() % 8;
    bench.send(flow, flags, at);
    if (reset && i == packets / 2) {
      bench.run_until([&] { return bench.cycle() >= at; }, 2000000);
      bench.reset_in_traffic(5);
    }
    if (i % 2000 == 1999) std::printf("    %u packets queued, %u dispatched, cycle %llu\n", i + 1,
                                      bench.dispatched_count(), (unsigned long long)bench.cycle());
  }
  finish(bench);
  std::printf("    %u dispatched, at most %llu sequence numbers in flight\n", bench.dispatched_count(),
              (unsigned long long)bench.peak_in_flight());
}

void case_random_few(FsBench &bench) { random_traffic(bench, 8, 1500, 300, false); }
void case_random_many(FsBench &bench) { random_traffic(bench, 6000, 12000, 120, false); }
void case_reset(FsBench &bench) { random_traffic(bench, 200, 3000, 150, true); }

// Lookups per cycle with every lookup missing at 173 cycles of DRAM latency
void case_perf_miss(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 14;
  config.cycle_limit = 2000000;
  bench.start(config);
  Plans plans;
  plans.fallback = write_plan(5, 60);
  plans.install(bench);
  const unsigned flows = 6000;
  const uint32_t state[4] = {1, 1, 1, 1};
  for (unsigned f = 0; f < flows; f++) bench.preload(numbered_flow(100000 + f), state, 0, false);
  for (unsigned f = 0; f < flows; f++) bench.send(numbered_flow(100000 + f), kTcpAck);
  finish(bench);
  const auto &cycles = bench.dispatch_cycles();
  if (cycles.size() < flows) return;
  const uint64_t from = cycles[flows / 10];
  const uint64_t to = cycles[flows - flows / 10];
  const double per_packet = double(to - from) / double(flows - 2 * (flows / 10));
  std::printf("    all-miss: one lookup per %.2f cycles (%.1f Mpps), peak %llu reads, peak %llu writes open\n",
              per_packet, 575.0 / per_packet, (unsigned long long)bench.peak_reads(),
              (unsigned long long)bench.peak_writes());
  bench.expect(per_packet <= 7.67, "all-miss rate below 75 Mpps");

  // Hold the rate to the one reached before kn_flk took read data ahead of the read address
  // channel
  expect_cycles_floor(bench, "all-miss lookup", per_packet, 3.64);
}

// DR-9 and the lost write of DR-2: an engine fails under a lock owner or under a waiter
void case_dr9(FsBench &bench) {
  bench.start(base_config());
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {0x91, 0x92, 0x93, 0x94};

  // Fail the owner while two waiters queue behind it
  const FlowSpec owner_flow = numbered_flow(2000);
  bench.preload(owner_flow, state, 1, false);
  const uint64_t warm = bench.send(owner_flow, kTcpAck);
  plans.by_id[warm] = write_plan(2001, 20);
  bench.drain();
  const uint64_t p0 = bench.send(owner_flow, kTcpAck);
  const uint64_t p1 = bench.send(owner_flow, kTcpAck);
  const uint64_t p2 = bench.send(owner_flow, kTcpAck);
  Plan failing = write_plan(2010, 200);
  failing.fault = kFaultParity;
  plans.by_id[p0] = failing;
  plans.by_id[p1] = write_plan(2011, 30);
  plans.by_id[p2] = write_plan(2012, 30, kDiscard);
  bench.drain();
  std::printf("    owner reissued, waiters dispatched at cycles %llu and %llu\n",
              (unsigned long long)bench.packet(p1).dispatch_cycle, (unsigned long long)bench.packet(p2).dispatch_cycle);
  bench.expect(bench.packet(p0).runs == 2, "owner on the failed engine must run exactly twice, ran " +
                                               std::to_string(bench.packet(p0).runs) + " times");
  bench.expect(bench.packet(p1).dispatch_cycle > bench.packet(p0).retire_cycle,
               "waiter dispatched before the reissued owner retired");
  check_status(bench, p0, kHit, "failed owner");
  check_status(bench, p1, kHit, "first waiter");
  check_status(bench, p2, kHit, "second waiter");

  // Fail the waiter that was handed a written line, so its rerun must see the same line
  const FlowSpec waiter_flow = numbered_flow(2002);
  bench.preload(waiter_flow, state, 2, false);
  const uint64_t q0 = bench.send(waiter_flow, kTcpAck);
  const uint64_t q1 = bench.send(waiter_flow, kTcpAck);
  const uint64_t q2 = bench.send(waiter_flow, kTcpAck);
  plans.by_id[q0] = write_plan(2020, 200);
  Plan lost = write_plan(2021, 60);
  lost.fault = kFaultParity;
  plans.by_id[q1] = lost;
  plans.by_id[q2] = write_plan(2022, 30, kDiscard);
  bench.drain();
  bench.expect(bench.packet(q1).runs == 2, "waiter on the failed engine must run exactly twice");
  bench.expect(bench.packet(q2).dispatch_cycle > bench.packet(q1).retire_cycle,
               "next packet dispatched before the reissued waiter retired");
  check_status(bench, q1, kHit, "failed waiter");
  check_status(bench, q2, kHit, "packet after the failed waiter");

  // Fail a newly inserted owner with no waiters, then read the flow
  const FlowSpec alone = numbered_flow(2003);
  const uint64_t r0 = bench.send(alone, kTcpSyn);
  Plan inserted = write_plan(2030, 80, kInsert);
  inserted.fault = kFaultParity;
  plans.by_id[r0] = inserted;
  bench.drain();
  const uint64_t r1 = bench.send(alone, kTcpAck);
  plans.by_id[r1] = write_plan(2031, 20, kDiscard);
  finish(bench);
  bench.expect(bench.packet(r0).runs == 2, "lone owner on the failed engine must run exactly twice");
  check_status(bench, r0, kNew, "failed new flow");
  check_status(bench, r1, kHit, "flow after its reissued insert");
}

// Table initialization clears the buckets and the cache without write-back
void case_table_init(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 10;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {4, 4, 4, 4};
  const FlowSpec inserted = numbered_flow(2100);
  const FlowSpec cached = numbered_flow(2101);
  const FlowSpec stored = numbered_flow(2102);
  const FlowSpec fresh = numbered_flow(2103);
  bench.preload(cached, state, 1, false);
  bench.preload(stored, state, 1, false);
  const uint64_t a = bench.send(inserted, kTcpSyn);
  const uint64_t b = bench.send(cached, kTcpAck);
  plans.by_id[a] = write_plan(2110, 30);
  plans.by_id[b] = write_plan(2111, 30);
  bench.drain();
  check_status(bench, a, kNew, "SYN before initialization");
  check_status(bench, b, kHit, "stored flow before initialization");
  if (!bench.table_init(100000)) return;

  // Nothing of the old table comes back, and a new flow is inserted as usual
  std::vector<uint64_t> gone;
  for (const FlowSpec &flow : {inserted, cached, stored}) {
    gone.push_back(bench.send(flow, kTcpAck));
    plans.by_id[gone.back()] = write_plan(2120, 20, kDiscard);
  }
  const uint64_t f1 = bench.send(fresh, kTcpSyn);
  const uint64_t f2 = bench.send(fresh, kTcpAck);
  plans.by_id[f1] = write_plan(2121, 40);
  plans.by_id[f2] = write_plan(2122, 20, kDiscard);
  finish(bench);
  for (uint64_t id : gone) check_status(bench, id, kNotFound, "flow after table initialization");
  check_status(bench, f1, kNew, "SYN after table initialization");
  check_status(bench, f2, kHit, "packet after that SYN");
}

// Counter events of the cache and flow lookup, one step at a time
void case_counters(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 8;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  struct Counted {
    unsigned bit;
    const char *name;
  };
  const Counted counted[] = {{8, "TABLE_FULL"}, {9, "LOOKUP_ERROR"}, {10, "INSERTS"},   {11, "DELETES"},
                             {12, "CACHE_HITS"}, {13, "CACHE_MISSES"}, {20, "ECC_CORRECTED"},
                             {21, "ECC_UNCORRECTED"}, {23, "AXI_ERRORS"}};

  // Expected increments in the order of counted[]; -1 where the specification leaves it open
  auto step = [&](const char *what, std::vector<int> expected) {
    const auto before = bench.events();
    bench.drain();
    const auto after = bench.events();
    for (unsigned i = 0; i < expected.size(); i++) {
      if (expected[i] < 0) continue;
      const unsigned seen = after[counted[i].bit] - before[counted[i].bit];
      bench.expect(seen == unsigned(expected[i]), std::string(what) + ": " + counted[i].name + " expected " +
                                                      std::to_string(expected[i]) + " seen " + std::to_string(seen));
    }
    std::printf("    %s: counted\n", what);
  };
  const uint32_t state[4] = {6, 6, 6, 6};

  // Miss, then hit on a stored flow
  const FlowSpec stored = numbered_flow(2200);
  bench.preload(stored, state, 0, false);
  plans.by_id[bench.send(stored, kTcpAck)] = write_plan(2201, 20, kDiscard);
  step("stored flow, first packet", {0, 0, 0, 0, 0, 1, 0, 0, 0});
  plans.by_id[bench.send(stored, kTcpAck)] = write_plan(2202, 20, kDiscard);
  step("stored flow, second packet", {0, 0, 0, 0, 1, 0, 0, 0, 0});

  // Auto-insert, then a delete
  const FlowSpec syn = numbered_flow(2203);
  plans.by_id[bench.send(syn, kTcpSyn)] = write_plan(2204, 20);
  step("auto-insert", {0, 0, 1, 0, 0, 1, 0, 0, 0});
  plans.by_id[bench.send(syn, kTcpAck | kTcpFin)] = write_plan(2205, 20, kDelete);
  step("delete", {0, 0, 0, 1, 1, 0, 0, 0, 0});

  // A full bucket
  const FlowSpec target = numbered_flow(2206);
  for (const FlowSpec &flow : same_bits(target, config.table.seed, 0xff, 8, 50000)) bench.preload(flow, state, 0, false);
  plans.by_id[bench.send(target, kTcpSyn)] = write_plan(2207, 20, kDiscard);
  step("full bucket", {1, 0, 0, 0, 0, 1, 0, 0, 0});

  // A bucket read with SLVERR
  const FlowSpec failing = numbered_flow(2208);
  bench.preload(failing, state, 0, false);
  const uint64_t bucket_line = bench.ref().bucket_address(bench.ref().bucket_of(hash_of(failing, config.table.seed)));
  bench.set_read_error(bucket_line, true);
  const uint64_t errored = bench.send(failing, kTcpAck);
  plans.by_id[errored] = write_plan(2209, 20, kDiscard);
  step("bucket read error", {0, 1, 0, 0, 0, 1, 0, 0, 1});
  bench.set_read_error(bucket_line, false);
  check_status(bench, errored, kLookupError, "bucket read with SLVERR");

  // An insert at retire, then a hit on the line it installed
  const FlowSpec later = numbered_flow(2210);
  plans.by_id[bench.send(later, kTcpAck)] = write_plan(2211, 20, kInsert);
  step("insert at retire", {0, 0, 1, 0, 0, -1, 0, 0, 0});
  plans.by_id[bench.send(later, kTcpAck)] = write_plan(2212, 20, kDiscard);
  step("packet after the insert", {0, 0, 0, 0, 1, 0, 0, 0, 0});
  finish(bench);
}

// DR-4 search order: a re-inserted line in the cache beats the delete still in the write buffer
void case_dr4_search_order(FsBench &bench) {
  BenchConfig config = base_config();
  config.dram.write_latency = 3000;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {0x41, 0x42, 0x43, 0x44};
  const FlowSpec flow = numbered_flow(2400);
  bench.preload(flow, state, 1, false);
  const uint64_t warm = bench.send(flow, kTcpAck);
  plans.by_id[warm] = write_plan(2401, 20);
  if (!await_dispatch(bench, warm)) return;
  bench.run_until([&] { return bench.retired(warm); }, 20000);

  // Delete with a waiter that inserts the flow again
  const uint64_t p0 = bench.send(flow, kTcpAck | kTcpRst);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  plans.by_id[p0] = write_plan(2402, 100, kDelete);
  plans.by_id[p1] = write_plan(2403, 100, kInsert);
  if (!bench.run_until([&] { return bench.retired(p1); }, 20000)) return;

  // The delete's slot write takes 3,000 cycles, so this lookup meets it in the write buffer
  const uint64_t p2 = bench.send(flow, kTcpAck, bench.cycle() + 50);
  plans.by_id[p2] = write_plan(2404, 20, kDiscard);
  if (!await_dispatch(bench, p2)) return;
  std::printf("    lookup at cycle %llu, %llu writes open\n", (unsigned long long)bench.packet(p2).dispatch_cycle,
              (unsigned long long)bench.peak_writes());
  finish(bench);
  check_status(bench, p1, kNotFound, "waiter behind the delete");
  check_status(bench, p2, kHit, "lookup after the re-insert");
}

// DR-4 by key and the delete during an insert: a fresh insert deleted before its entry lands
void case_dr4_buffer_by_key(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 6;
  config.dram.write_latency = 1500;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {7, 7, 7, 7};
  const FlowSpec flow = numbered_flow(2450);
  const FlowSpec neighbour = same_bits(flow, config.table.seed, 0x3f, 1, 52000)[0];
  bench.preload(neighbour, state, 0, false);
  const uint64_t p0 = bench.send(flow, kTcpSyn);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  plans.by_id[p0] = write_plan(2451, 5, kDelete);
  plans.by_id[p1] = write_plan(2452, 20, kWrite);
  const uint64_t q0 = bench.send(neighbour, kTcpAck, 200);
  plans.by_id[q0] = write_plan(2453, 20, kDiscard);
  finish(bench);
  check_status(bench, p0, kNew, "SYN");
  check_status(bench, p1, kNotFound, "waiter behind the delete of a fresh insert");
  check_status(bench, q0, kHit, "other flow of the bucket");
}

// DR-7: the waiter's bucket read and the delete's slot write in both orders
void case_dr7_delete_read(FsBench &bench) {
  const unsigned read_latency[2] = {400, 100};
  const unsigned write_latency[2] = {60, 600};
  for (unsigned variant = 0; variant < 2; variant++) {
    BenchConfig config = base_config();
    config.dram.read_latency = read_latency[variant];
    config.dram.write_latency = write_latency[variant];
    bench.start(config);
    Plans plans;
    plans.install(bench);
    std::printf("    reads %u cycles, writes %u cycles\n", read_latency[variant], write_latency[variant]);
    const uint32_t state[4] = {0x71, 0x72, 0x73, 0x74};
    const FlowSpec flow = numbered_flow(2470 + variant);
    bench.preload(flow, state, 1, false);
    const uint64_t warm = bench.send(flow, kTcpAck);
    plans.by_id[warm] = write_plan(2472, 20);
    bench.drain();
    const uint64_t p0 = bench.send(flow, kTcpAck | kTcpRst);
    const uint64_t p1 = bench.send(flow, kTcpAck);
    plans.by_id[p0] = write_plan(2473, 50, kDelete);
    plans.by_id[p1] = write_plan(2474, 20, kWrite);
    const uint64_t p2 = bench.send(flow, kTcpAck, 3000);
    plans.by_id[p2] = write_plan(2475, 20, kDiscard);
    finish(bench);
    check_status(bench, p1, kNotFound, "waiter behind the delete");
    check_status(bench, p2, kNotFound, "later packet of the deleted flow");
  }
}

// A claimed slot is visible to lookups while its fill could not be installed
void case_claimed_slot(FsBench &bench) {
  BenchConfig config = base_config();
  config.dram.write_latency = 2000;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(2480);

  // Pin every way of the flow's set
  std::vector<uint64_t> holders;
  for (const FlowSpec &other : set_family(config, flow, 8, 54000)) {
    const uint64_t id = bench.send(other, kTcpSyn);
    plans.by_id[id] = write_plan(2481, kForever);
    holders.push_back(id);
  }
  bench.run_until([&] { return bench.dispatched_count() >= 8; }, 20000);

  // Kill the inserting packet and let its waiter look up before the entry write lands
  const uint64_t p0 = bench.send(flow, kTcpSyn);
  const uint64_t p2 = bench.send(flow, kTcpAck);
  Plan killed = write_plan(2482, 20);
  killed.fault = 1;
  plans.by_id[p0] = killed;
  plans.by_id[p2] = write_plan(2483, 20, kDiscard);
  bench.run_until([&] { return bench.retired(p2); }, 20000);
  const bool early = bench.packet(p2).dispatch_cycle < bench.packet(p0).dispatch_cycle + 1500;
  bench.expect(early, "waiter looked up after the entry write had landed, so the case proves nothing");
  for (uint64_t id : holders) bench.retire_now(id);
  finish(bench);
  check_status(bench, p0, kNew, "SYN into a pinned set");
  check_status(bench, p2, kHit, "waiter after the kill");
}

// An insert into a full bucket whose slot is being deleted
void case_delete_full_bucket(FsBench &bench) {
  const unsigned read_latency[2] = {173, 400};
  const unsigned write_latency[2] = {800, 50};
  for (unsigned variant = 0; variant < 2; variant++) {
    BenchConfig config = base_config();
    config.table.bucket_log2 = 6;
    config.dram.read_latency = read_latency[variant];
    config.dram.write_latency = write_latency[variant];
    bench.start(config);
    Plans plans;
    plans.install(bench);
    std::printf("    reads %u cycles, writes %u cycles\n", read_latency[variant], write_latency[variant]);
    const uint32_t state[4] = {0x51, 0x52, 0x53, 0x54};
    const FlowSpec flow = numbered_flow(2490 + variant);
    auto family = same_bits(flow, config.table.seed, 0x3f, 8, 56000 + 1000 * variant);
    bench.preload(flow, state, 1, false);
    for (unsigned i = 0; i < 7; i++) bench.preload(family[i], state, 1, false);
    const uint64_t warm = bench.send(flow, kTcpAck);
    plans.by_id[warm] = write_plan(2492, 20);
    bench.drain();

    // The SYN reads the bucket while the delete's slot write is in flight
    const uint64_t p0 = bench.send(flow, kTcpAck | kTcpRst);
    plans.by_id[p0] = write_plan(2493, 20, kDelete);
    if (!await_dispatch(bench, p0)) return;
    const uint64_t p1 = bench.send(family[7], kTcpSyn, bench.cycle() + 10);
    plans.by_id[p1] = write_plan(2494, 20, kDiscard);
    bench.drain();
    const unsigned status = bench.packet(p1).status;
    std::printf("    SYN got %s\n", status_name(status));
    bench.expect(status == kNew || status == kTableFull, "SYN beside a pending delete got " + std::string(status_name(status)));
    const uint64_t p2 = bench.send(family[7], kTcpAck);
    plans.by_id[p2] = write_plan(2495, 20, kDiscard);
    finish(bench);
    check_status(bench, p2, status == kNew ? kHit : kNotFound, "packet after the SYN");
  }
}

// Two insert retires race for the last slot of a bucket, and the earlier retire must win
void case_insert_retire_order(FsBench &bench) {
  BenchConfig config = base_config();
  config.table.bucket_log2 = 6;
  config.dram.jitter = 400;
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const uint32_t state[4] = {0x31, 0x32, 0x33, 0x34};
  std::set<uint32_t> buckets;
  uint32_t number = 2600;
  for (unsigned round = 0; round < 6; round++) {
    // Take a bucket of its own for each round and leave one slot free
    while (!buckets.insert(uint32_t(hash_of(numbered_flow(number), config.table.seed)) & 0x3f).second) number++;
    const FlowSpec first = numbered_flow(number++);
    auto family = same_bits(first, config.table.seed, 0x3f, 8, 58000 + 1000 * round);
    for (unsigned i = 0; i < 7; i++) bench.preload(family[i], state, 0, false);
    const FlowSpec &second = family[7];

    // Hold both threads, then retire them three cycles apart
    const uint64_t p1 = bench.send(first, kTcpAck);
    const uint64_t p2 = bench.send(second, kTcpAck);
    plans.by_id[p1] = write_plan(2610 + round, kForever, kInsert);
    plans.by_id[p2] = write_plan(2620 + round, kForever, kInsert);
    if (!bench.run_until([&] { return bench.dispatched(p1) && bench.dispatched(p2); }, 20000)) return;
    bench.retire_now(p1);
    const uint64_t at = bench.cycle() + 3;
    bench.run_until([&] { return bench.cycle() >= at; }, 100);
    bench.retire_now(p2);
    bench.drain();

    // Read both flows back
    const uint64_t q1 = bench.send(first, kTcpAck);
    const uint64_t q2 = bench.send(second, kTcpAck);
    plans.by_id[q1] = write_plan(2630, 20, kDiscard);
    plans.by_id[q2] = write_plan(2631, 20, kDiscard);
    bench.drain();
    std::printf("    round %u: first flow %s, second flow %s\n", round, status_name(bench.packet(q1).status),
                status_name(bench.packet(q2).status));
    check_status(bench, q1, kHit, "flow of the earlier insert retire");
    check_status(bench, q2, kNotFound, "flow of the later insert retire");
  }
  finish(bench);
}

// A fill into a set of eight valid, unpinned lines evicts one and is installed
void case_full_set_install(FsBench &bench) {
  BenchConfig config = base_config();
  bench.start(config);
  Plans plans;
  plans.install(bench);
  const FlowSpec anchor = numbered_flow(2700);
  auto family = set_family(config, anchor, 8, 64000);
  family.insert(family.begin(), anchor);
  const uint32_t state[4] = {0x61, 0x62, 0x63, 0x64};
  for (const FlowSpec &flow : family) bench.preload(flow, state, 1, false);

  // Count hits and misses over one drained step
  auto step = [&](const char *what, unsigned hits, unsigned misses) {
    const auto before = bench.events();
    bench.drain();
    const auto after = bench.events();
    const unsigned seen_hits = after[12] - before[12];
    const unsigned seen_misses = after[13] - before[13];
    bench.expect(seen_hits == hits && seen_misses == misses,
                 std::string(what) + ": CACHE_HITS expected " + std::to_string(hits) + " seen " +
                     std::to_string(seen_hits) + ", CACHE_MISSES expected " + std::to_string(misses) + " seen " +
                     std::to_string(seen_misses));
    std::printf("    %s: %u hits, %u misses\n", what, seen_hits, seen_misses);
  };

  // Fill every way of the set and free every lock
  for (unsigned i = 0; i < 8; i++) plans.by_id[bench.send(family[i], kTcpAck)] = write_plan(2710 + i, 20 + 10 * i);
  step("eight flows fill the set", 0, 8);

  // Confirm that all eight lines stayed on chip
  for (unsigned i = 0; i < 8; i++) plans.by_id[bench.send(family[i], kTcpAck)] = write_plan(2720 + i, 20, kDiscard);
  step("eight flows read again", 8, 0);

  // Bring in the ninth flow, then read it with nothing in between
  const uint64_t first = bench.send(family[8], kTcpAck);
  plans.by_id[first] = write_plan(2730, 40);
  step("ninth flow, first packet", 0, 1);
  const uint64_t second = bench.send(family[8], kTcpAck);
  plans.by_id[second] = write_plan(2731, 20, kDiscard);
  step("ninth flow, second packet", 1, 0);

  // Exactly one of the eight was evicted for it
  for (unsigned i = 0; i < 8; i++) plans.by_id[bench.send(family[i], kTcpAck)] = write_plan(2740 + i, 20, kDiscard);
  step("eight flows after the install", 7, 1);
  finish(bench);

  check_status(bench, first, kHit, "ninth flow from DRAM");
  check_status(bench, second, kHit, "ninth flow after its write");
  const BenchPacket &seen = bench.packet(second);
  for (unsigned i = 0; i < 4; i++) {
    bench.expect(seen.bank[28 + i] == plans.by_id[first].state[i],
                 "ninth flow state word " + std::to_string(i) + " expected " + std::to_string(plans.by_id[first].state[i]) +
                     " seen " + std::to_string(seen.bank[28 + i]));
  }
}

}  // namespace

void expect_cycles_floor(FsBench &bench, const std::string &item, double cycles, double floor) {
  std::printf("    floor: one %s per %.2f cycles\n", item.c_str(), floor);
  char text[160];
  std::snprintf(text, sizeof text, "slower than the floor: one %s per %.2f cycles against %.2f", item.c_str(), cycles,
                floor);
  bench.expect(cycles > 0.0 && cycles < floor + 0.005, text);
}

void expect_rate_floor(FsBench &bench, const std::string &item, double per_cycle, double floor) {
  std::printf("    floor: %s %.4f per cycle\n", item.c_str(), floor);
  char text[160];
  std::snprintf(text, sizeof text, "below the floor: %s %.4f per cycle against %.4f", item.c_str(), per_cycle, floor);
  bench.expect(per_cycle > floor - 0.00005, text);
}

const std::vector<NamedCase> &all_cases() {
  static std::vector<NamedCase> cases = with_lookup_cases({
      {"smoke", case_smoke},
      {"dr1_adjacent_retire", case_dr1},
      {"dr2_write_discard_read", case_dr2},
      {"dr3_delete_waiters", case_dr3},
      {"dr4_evicted_reinstall", case_dr4},
      {"dr7_bucket_inserts", case_dr7},
      {"dr12_pinned_set", case_dr12},
      {"r5_lock_twins", case_r5},
      {"table_full", case_table_full},
      {"fault_retire", case_fault},
      {"lookup_error", case_lookup_error},
      {"malformed_no_flow", case_malformed},
      {"poison_relearn", case_poison},
      {"delete_races", case_delete_races},
      {"dr9_reissue", case_dr9},
      {"table_init", case_table_init},
      {"counters", case_counters},
      {"dr4_search_order", case_dr4_search_order},
      {"dr4_buffer_by_key", case_dr4_buffer_by_key},
      {"dr7_delete_read", case_dr7_delete_read},
      {"claimed_slot_visible", case_claimed_slot},
      {"delete_full_bucket", case_delete_full_bucket},
      {"insert_retire_order", case_insert_retire_order},
      {"full_set_install", case_full_set_install},
      {"random_few_flows", case_random_few},
      {"random_many_flows", case_random_many},
      {"reset_mid_traffic", case_reset},
      {"perf_all_miss", case_perf_miss},
  });
  static const bool joined = [] {
    for (const NamedCase &item : cache_cases()) cases.push_back(item);
    cases = with_age_cases(cases);
    cases = with_race_cases(cases);
    cases = with_partner_cases(cases);
    cases = with_partner_race_cases(cases);
    cases = with_integrity_cases(cases);
    cases = with_dram_cases(cases);
    cases = with_write_cases(cases);
    return true;
  }();
  (void)joined;
  return cases;
}

}  // namespace fs
}  // namespace kn
