// Flow-state test cases
#include <cstdio>
#include <map>

#include "kn_fs_bench.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kForever = 1000000000u;

BenchConfig base_config() {
  BenchConfig config;
  config.table.seed = 0x0123456789abcdefull;
  config.table.bucket_log2 = 12;
  config.table.auto_insert = true;
  config.dram.read_latency = 173;
  config.dram.write_latency = 173;
  config.dram.seed = 11;
  return config;
}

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

// Plans by packet, with a default for the rest
struct Plans {
  std::map<uint64_t, Plan> by_id;
  Plan fallback = write_plan(7, 30);

  void install(FsBench &bench) {
    bench.set_policy([this](const BenchPacket &packet, std::mt19937_64 &) {
      auto found = by_id.find(packet.id);
      return found == by_id.end() ? fallback : found->second;
    });
  }
};

bool wait_dispatch(FsBench &bench, uint64_t id) {
  return bench.run_until([&] { return bench.dispatched(id); }, 20000);
}

void status_is(FsBench &bench, uint64_t id, unsigned status, const char *what) {
  const BenchPacket &packet = bench.packet(id);
  bench.expect(packet.dispatched && packet.status == status,
               std::string(what) + ": packet " + std::to_string(id) + " expected " + status_name(status) +
                   " seen " + (packet.dispatched ? status_name(packet.status) : "no dispatch"));
}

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
  status_is(bench, first, kNew, "first SYN");
  for (uint64_t id : ids) status_is(bench, id, kHit, "later packets");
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
    if (!wait_dispatch(bench, first)) return;
    const uint64_t at = uint64_t(int64_t(bench.packet(first).dispatch_cycle + delay) + offset);
    const uint64_t second = bench.send(flow, kTcpAck, at);
    plans.by_id[second] = write_plan(400 + unsigned(offset + 6), 10);
    const uint64_t third = bench.send(flow, kTcpAck, at + 1);
    plans.by_id[third] = write_plan(500, 10, kDiscard);
    bench.drain();
    status_is(bench, second, kHit, "lookup next to the retire");
    status_is(bench, third, kHit, "following packet");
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
    status_is(bench, p2, kHit, "waiter after write");
    status_is(bench, p3, kHit, variant ? "read after kill" : "read after discard");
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
  status_is(bench, a1, kHit, "delete owner");
  status_is(bench, a2, kNotFound, "waiter after delete");
  status_is(bench, b2, kNew, "SYN waiter after delete");
  status_is(bench, b3, kHit, "packet after the re-inserted flow");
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
  status_is(bench, p2, kHit, "reinstalled line");
  status_is(bench, p3, kHit, "waiter");
  status_is(bench, p4, kHit, "later lookup");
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
  status_is(bench, miss, kHit, "miss into a pinned set");
  status_is(bench, insert, kNew, "insert into a pinned set");
  status_is(bench, miss_next, kHit, "waiter behind the pinned-set miss");

  // Release the holders and read every flow once more
  for (uint64_t id : holders) bench.retire_now(id);
  std::vector<uint64_t> after;
  for (const FlowSpec &flow : family) after.push_back(bench.send(flow, kTcpAck));
  finish(bench);
  for (uint64_t id : after) status_is(bench, id, kHit, "after the pinned set drained");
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
    status_is(bench, p3, kHit, "first flow after its twin");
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
  status_is(bench, p1, kTableFull, "SYN into a full bucket");
  status_is(bench, p2, kTableFull, "waiter after a failed insert");

  // Delete one filler; the next SYN takes its slot
  const uint64_t gone = bench.send(fillers[3], kTcpAck | kTcpFin);
  plans.by_id[gone] = write_plan(1412, 20, kDelete);
  bench.drain();
  bench.ref().settle();
  const uint64_t p3 = bench.send(target, kTcpSyn);
  plans.by_id[p3] = write_plan(1413, 20, kWrite);
  finish(bench);
  status_is(bench, gone, kHit, "filler before its delete");
  status_is(bench, p3, kNew, "SYN after a delete freed a slot");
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
  status_is(bench, p4, kHit, "packet after two kills");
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
  if (!wait_dispatch(bench, p1)) return;
  bench.set_read_error(bucket_line, false);
  bench.drain();
  status_is(bench, p1, kLookupError, "bucket read with SLVERR");
  status_is(bench, p2, kHit, "waiter looks up again");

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
  if (!wait_dispatch(bench, q1)) return;
  bench.set_read_error(entry_line, false);
  const uint64_t q2 = bench.send(second, kTcpAck);
  plans.by_id[q2] = write_plan(1621, 20, kDiscard);
  finish(bench);
  status_is(bench, q1, kLookupError, "entry read with SLVERR");
  status_is(bench, q2, kHit, "next packet after the entry error");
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
        status_is(bench, id, kNoFlow, "packet without a flow key");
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
  status_is(bench, p1, kPoisoned, "poisoned entry");
  status_is(bench, p2, kPoisoned, "write keeps the poison");
  status_is(bench, p3, kHit, "relearn clears the poison");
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
  status_is(bench, p1, kNew, "insert");
  status_is(bench, q3, kNotFound, "deleted flow");
  status_is(bench, q4, kNotFound, "deleted fresh insert");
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
}

}  // namespace

struct NamedCase {
  const char *name;
  void (*run)(FsBench &bench);
};

const std::vector<NamedCase> &all_cases() {
  static const std::vector<NamedCase> cases = {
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
      {"random_few_flows", case_random_few},
      {"random_many_flows", case_random_many},
      {"reset_mid_traffic", case_reset},
      {"perf_all_miss", case_perf_miss},
  };
  return cases;
}

}  // namespace fs
}  // namespace kn
