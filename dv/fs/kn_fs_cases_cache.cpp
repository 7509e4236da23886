// Flow-state cache test cases
#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <numeric>
#include <set>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_fs_cases.h"
#include "kn_ram_backdoor.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kHitsBit = 12;
constexpr unsigned kMissesBit = 13;

// Cycles between 64-byte frames at 100 Gb/s and 575 MHz
constexpr double kLineRateCycles = 3.86;

BenchConfig cache_config() {
  BenchConfig config = bench_config(23);
  config.table.bucket_log2 = 14;
  config.cycle_limit = 4000000;
  return config;
}

// Firmware that writes most packets and discards the rest, with a run time that lets 64
// threads keep up with line rate
Plan firmware_plan(const BenchPacket &packet, std::mt19937_64 &random) {
  Plan plan;
  plan.delay = 120 + unsigned(random() % 60);
  plan.disposition = random() % 10 < 7 ? kWrite : kDiscard;
  plan.age_class = unsigned(random() % 8);
  for (unsigned i = 0; i < 4; i++) plan.state[i] = uint32_t(random());
  plan.results = 1;
  plan.result[0] = 0x100 | (uint32_t(packet.id) & 0xff) << 16 | 1;
  return plan;
}

struct HitRate {
  unsigned hits = 0;
  unsigned misses = 0;
  double rate() const { return hits + misses ? double(hits) / double(hits + misses) : 0.0; }
};

HitRate hit_rate_since(FsBench &bench, const std::array<unsigned, 32> &before) {
  const auto after = bench.events();
  HitRate rate;
  rate.hits = after[kHitsBit] - before[kHitsBit];
  rate.misses = after[kMissesBit] - before[kMissesBit];
  return rate;
}

// Working set of live flows: every flow opens with a SYN and sends a fixed number of packets,
// and a finished flow is replaced by a new one at once
struct LiveFlows {
  struct Slot {
    uint32_t flow = 0;
    unsigned sent = 0;
    unsigned length = 0;
  };
  std::vector<Slot> slots;
  uint32_t next_flow;
  unsigned packets_per_flow;
  unsigned started = 0;
  unsigned limit = ~0u;

  LiveFlows(unsigned live, unsigned per_flow, uint32_t first) : next_flow(first), packets_per_flow(per_flow) {
    slots.resize(live);
    for (unsigned i = 0; i < live; i++) {
      slots[i].flow = next_flow++;
      slots[i].length = 1 + i % per_flow;
      started++;
    }
  }

  // The next packet of a slot's flow, replacing the flow first when it has finished; zero when
  // the slot's flow has finished and no new flow may start
  unsigned next(unsigned slot, FlowSpec *flow) {
    Slot &entry = slots[slot];
    if (entry.sent == entry.length) {
      if (started == limit) return 0;
      entry.flow = next_flow++;
      entry.sent = 0;
      entry.length = packets_per_flow;
      started++;
    }
    *flow = numbered_flow(entry.flow);
    return entry.sent++ == 0 ? kTcpSyn : kTcpAck;
  }
};

// Target (a) traffic: 10,000 flows of 20 packets, 1,024 of them live at a time, one packet
// every 3.86 cycles, each flow's packets about 1,024 packets apart. The first 1,024 flows start
// with 1 to 20 packets so that new flows open evenly through the run, and their opening SYNs
// are sent as a warm-up before the hit rate is counted.
void case_hit_rate_working_set(FsBench &bench) {
  bench.start(cache_config());
  bench.set_policy(firmware_plan);
  std::mt19937_64 &random = bench.random();
  const unsigned live = 1024;
  LiveFlows flows(live, 20, 300000);
  flows.limit = 10000;

  // Warm up with the opening SYN of every live flow, paced so that every fill is installed
  FlowSpec flow;
  for (unsigned slot = 0; slot < live; slot++) {
    const unsigned flags = flows.next(slot, &flow);
    bench.send(flow, flags, uint64_t(slot * 16));
  }
  bench.drain();
  std::printf("    warm-up: %u flows opened by cycle %llu\n", live, (unsigned long long)bench.cycle());

  // Measured packets in rounds over the live set, shuffled in every round
  const auto before = bench.events();
  const uint64_t start = bench.cycle();
  std::vector<unsigned> order(live);
  std::iota(order.begin(), order.end(), 0u);
  unsigned sent = 0;
  unsigned rounds = 0;
  unsigned syns = 0;
  for (bool any = true; any;) {
    any = false;
    std::shuffle(order.begin(), order.end(), random);
    for (unsigned i = 0; i < live; i++) {
      const unsigned flags = flows.next(order[i], &flow);
      if (!flags) continue;
      any = true;
      syns += flags == kTcpSyn;
      bench.send(flow, flags, start + uint64_t(sent * kLineRateCycles));
      sent++;
    }
    if (++rounds % 20 == 0) {
      bench.run_until([&] { return bench.cycle() + 2000 >= start + uint64_t(sent * kLineRateCycles); }, 4000000);
      const HitRate so_far = hit_rate_since(bench, before);
      std::printf("    %u packets queued, %u hits, %u misses, cycle %llu\n", sent, so_far.hits, so_far.misses,
                  (unsigned long long)bench.cycle());
    }
  }
  bench.drain(2000000);
  bench.finish_checks(true);

  // Packets that queued behind their flow's lock take the line at handoff and make no lookup
  const HitRate rate = hit_rate_since(bench, before);
  std::printf("    %u flows, %u measured packets with %u SYNs: %u hits, %u misses, %u handed over, hit rate %.4f\n",
              flows.started, sent, syns, rate.hits, rate.misses, sent - rate.hits - rate.misses, rate.rate());
  bench.expect(rate.hits + rate.misses <= sent, "no more lookups counted than packets sent");
  bench.expect(rate.misses >= syns, "every SYN of a new flow counted as a miss");
  bench.expect(rate.rate() >= 0.95, "hit rate " + std::to_string(rate.rate()) + " below 0.95");
}

// Line-rate command acceptance with a share of new flows, each opening with a SYN
void rate_case(FsBench &bench, unsigned new_percent) {
  BenchConfig config = cache_config();
  config.dram.read_latency = 40;
  config.dram.write_latency = 40;
  bench.start(config);
  bench.set_policy(firmware_plan);
  std::mt19937_64 &random = bench.random();
  const unsigned packets = 12000;
  const unsigned live = 256;
  LiveFlows flows(live, new_percent ? 100 / new_percent : 1, 500000 + new_percent * 20000);
  FlowSpec flow;

  // Open the live flows first, outside the measurement
  if (new_percent < 100) {
    for (unsigned slot = 0; slot < live; slot++) {
      flows.slots[slot].length = 100 / new_percent;
      flows.slots[slot].sent = unsigned(random() % flows.slots[slot].length);
      bench.preload(numbered_flow(flows.slots[slot].flow), std::array<uint32_t, 4>{1, 2, 3, 4}.data(), 0, false);
      if (flows.slots[slot].sent == 0) flows.slots[slot].sent = 1;
    }
    // Pace the warm-up so that every fill is installed
    for (unsigned slot = 0; slot < live; slot++) {
      bench.send(numbered_flow(flows.slots[slot].flow), kTcpAck, uint64_t(slot * 16));
    }
    bench.drain();
  }
  const auto before = bench.events();
  const FsBench::Issue issue_before = bench.issue();
  const uint64_t start = bench.cycle();
  unsigned syns = 0;
  for (unsigned sent = 0; sent < packets; sent++) {
    const unsigned flags = flows.next(unsigned(random() % live), &flow);
    syns += flags == kTcpSyn;
    bench.send(flow, flags, start + uint64_t(sent * kLineRateCycles));
  }
  bench.run_until([&] { return bench.cycle() >= start + uint64_t(packets * kLineRateCycles); }, 4000000);
  const FsBench::Issue issue = bench.issue() - issue_before;
  const uint64_t cycles = bench.cycle() - start;
  bench.drain(2000000);
  bench.finish_checks(true);
  const HitRate rate = hit_rate_since(bench, before);

  // Issue slots that a SYN's install takes from the dispatcher, beyond its two commands
  const double per_cycle = double(issue.taken) / double(cycles);
  const double syn_slots = syns ? 2.0 + double(issue.install + issue.held) / double(syns) : 0.0;
  std::printf("    %u%% new flows: %u packets, %u SYNs in %llu cycles, %llu commands offered, %llu taken "
              "(%.3f per cycle), %llu refused, %llu refused for installs\n",
              new_percent, packets, syns, (unsigned long long)cycles, (unsigned long long)issue.offered_cycles,
              (unsigned long long)issue.taken, per_cycle, (unsigned long long)issue.refused,
              (unsigned long long)issue.refused_install);
  std::printf("    installs issued %llu, issue held %llu cycles: a SYN miss costs %.2f issue slots, hit rate %.4f\n",
              (unsigned long long)issue.install, (unsigned long long)issue.held, syn_slots, rate.rate());
  bench.expect(issue.taken > 0, "commands taken during the measurement");
  bench.expect(issue.refused_install == 0,
               std::to_string(issue.refused_install) + " offered commands refused because of installs");
}

// Plans by packet, with a discard for the rest
Plan plain_discard() {
  Plan plan;
  plan.delay = 30;
  plan.disposition = kDiscard;
  return plan;
}

struct PlanTable : PacketPlans {
  PlanTable() : PacketPlans(plain_discard()) {}
};

Plan disposition_plan(unsigned disposition, uint32_t tag) { return state_plan(tag, 30, disposition, tag % 8); }

// Way of the cache's tag row that holds the flow, or -1
int cached_way(KnRamBackdoor &tags, uint64_t hash) {
  const uint32_t set = uint32_t(hash) & 511;
  const uint32_t tag = uint32_t(hash >> 9);
  for (unsigned way = 0; way < 8; way++) {
    uint32_t seen = 0;
    for (unsigned bit = 0; bit < 32; bit++) seen |= uint32_t(tags.get(set, way * 72 + bit)) << bit;
    if (seen == tag) return int(way);
  }
  return -1;
}

// A double-bit error in the tag word of a dirty line: the line goes to DRAM poisoned, and the
// flow's next packet sees POISONED with the state that the line held, until a relearn
void case_tag_error_dirty(FsBench &bench) {
  bench.start(cache_config());
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(700000);
  const uint32_t state[4] = {7, 7, 7, 7};
  bench.preload(flow, state, 1, false);
  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kWrite, 7001);
  bench.drain();

  // Flip two bits of the flow's tag word
  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const int way = cached_way(tags, hash);
  bench.expect(way >= 0, "flow's line found in its tag row");
  if (way < 0) return;
  tags.flip(uint32_t(hash) & 511, unsigned(way) * 72 + 3);
  tags.flip(uint32_t(hash) & 511, unsigned(way) * 72 + 17);
  std::printf("    tag word of set %u way %d has two flipped bits\n", unsigned(hash & 511), way);
  bench.ref().poison(key_of(flow));

  const auto before = bench.events();
  const uint64_t p2 = bench.send(flow, kTcpAck);
  const uint64_t p3 = bench.send(flow, kTcpAck);
  plans.by_id[p2] = disposition_plan(kRelearn, 7002);
  plans.by_id[p3] = disposition_plan(kDiscard, 7003);
  bench.drain();
  bench.finish_checks(true);
  const auto after = bench.events();
  check_status(bench, p2, kPoisoned, "packet after the tag error");
  check_status(bench, p3, kHit, "packet after the relearn");
  bench.expect(after[21] - before[21] == 1, "one ECC_UNCORRECTED for the tag word, seen " +
                                                std::to_string(after[21] - before[21]));
}

// Lost tag words of dirty lines in three sets, found close together by two lookups and a
// scrub read while the poison writes of the first set are still under way. Every line must
// reach DRAM poisoned, so each flow's next packet sees POISONED and its relearn is kept. The
// scrub read is offered at a different cycle in each round, from the lookups' own cycle on.
void case_tag_error_three_sets(FsBench &bench) {
  bench.start(cache_config());
  PlanTable plans;
  plans.install(bench);
  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  const unsigned offsets[] = {0, 1, 2, 3, 4, 6, 8, 12, 20, 40};
  uint32_t next_flow = 760000;
  std::set<uint32_t> used_sets;
  unsigned round = 0;
  for (unsigned offset : offsets) {
    // Pick three flows in sets not used before
    std::vector<FlowSpec> flows;
    std::vector<uint32_t> sets;
    while (flows.size() < 3) {
      const FlowSpec flow = numbered_flow(next_flow++);
      const uint32_t set = uint32_t(hash_of(flow, cache_config().table.seed)) & 511;
      if (used_sets.count(set)) continue;
      used_sets.insert(set);
      flows.push_back(flow);
      sets.push_back(set);
    }

    // Make each line dirty with a write retire
    for (unsigned i = 0; i < 3; i++) {
      const uint32_t state[4] = {round, i, 1, 2};
      bench.preload(flows[i], state, i, false);
      plans.by_id[bench.send(flows[i], kTcpAck)] = disposition_plan(kWrite, 7600 + 10 * round + i);
    }
    bench.drain();

    // Flip two bits of each flow's tag word
    bool placed = true;
    for (unsigned i = 0; i < 3; i++) {
      const int way = cached_way(tags, hash_of(flows[i], cache_config().table.seed));
      bench.expect(way >= 0, "flow's line found in its tag row");
      if (way < 0) {
        placed = false;
        continue;
      }
      tags.flip(sets[i], unsigned(way) * 72 + 6);
      tags.flip(sets[i], unsigned(way) * 72 + 25);
      bench.ref().poison(key_of(flows[i]));
    }
    if (!placed) return;
    std::printf("    round %u: lost tag words in sets %u, %u and %u, scrub offered %u cycles after the lookups\n",
                round, sets[0], sets[1], sets[2], offset);

    // Two lookups back to back, and a scrub read of the third set's tag row
    const auto before = bench.events();
    const uint64_t start = bench.cycle() + 2;
    std::vector<uint64_t> first(3);
    for (unsigned i = 0; i < 2; i++) {
      first[i] = bench.send(flows[i], kTcpAck, start);
      plans.by_id[first[i]] = disposition_plan(kRelearn, 7700 + 10 * round + i);
    }
    bench.run_until([&] { return bench.cycle() >= start + offset; }, 1000);
    bench.scrub(sets[2] * 8);
    bench.run_until([&] { return !bench.scrubs_pending(); }, 20000);
    bench.expect(!bench.scrubs_pending(), "scrub read of set " + std::to_string(sets[2]) + " taken");
    first[2] = bench.send(flows[2], kTcpAck);
    plans.by_id[first[2]] = disposition_plan(kRelearn, 7702 + 10 * round);
    bench.drain();
    const auto after = bench.events();
    bench.expect(after[21] - before[21] == 3,
                 "three ECC_UNCORRECTED for the tag words, seen " + std::to_string(after[21] - before[21]));

    // The relearned state is kept
    std::vector<uint64_t> second(3);
    for (unsigned i = 0; i < 3; i++) {
      second[i] = bench.send(flows[i], kTcpAck);
      plans.by_id[second[i]] = disposition_plan(kDiscard, 7800 + 10 * round + i);
    }
    bench.drain();
    for (unsigned i = 0; i < 3; i++) {
      check_status(bench, first[i], kPoisoned, "round " + std::to_string(round) + " flow " + std::to_string(i) +
                                                   " after its tag word was lost");
      check_status(bench, second[i], kHit, "round " + std::to_string(round) + " flow " + std::to_string(i) +
                                               " after its relearn");
    }
    round++;
  }
  bench.finish_checks(true);
}

// Offer scrub reads of every line of a set and wait until they are taken
void scrub_set(FsBench &bench, uint32_t set) {
  for (unsigned way = 0; way < 8; way++) bench.scrub(set * 8 + way);
  bench.run_until([&] { return !bench.scrubs_pending(); }, 2000);
  bench.expect(!bench.scrubs_pending(), "scrub reads of set " + std::to_string(set) + " taken");
  for (unsigned i = 0; i < 20; i++) bench.step();
}

// Scrub reads correct, count and rewrite single-bit errors in the data, stamp, class and tag
// rows of a cached line, under traffic on other flows
void case_scrub_corrects(FsBench &bench) {
  bench.start(cache_config());
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(710000);
  const uint32_t state[4] = {5, 5, 5, 5};
  bench.preload(flow, state, 2, false);
  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kWrite, 7101);
  bench.drain();

  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  KnRamBackdoor data(bench.context(), "TOP.kn_fs_tb.u_fsc.u_data");
  KnRamBackdoor stamps(bench.context(), "TOP.kn_fs_tb.u_fsc.u_stamps");
  KnRamBackdoor classes(bench.context(), "TOP.kn_fs_tb.u_fsc.u_classes");
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const uint32_t set = uint32_t(hash) & 511;
  const int way = cached_way(tags, hash);
  bench.expect(way >= 0, "flow's line found in its tag row");
  if (way < 0) return;
  const uint32_t line = set * 8 + unsigned(way);

  // One flipped bit in each of the four rows
  data.flip(line, 2 * 72 + 9);
  stamps.flip(line, 4);
  classes.flip(line, 1);
  tags.flip(set, unsigned(way) * 72 + 40);

  // Keep other flows busy while the set is scrubbed
  for (unsigned i = 0; i < 40; i++) {
    const FlowSpec other = numbered_flow(720000 + i % 8);
    if (i < 8) bench.preload(other, state, 0, false);
    bench.send(other, kTcpAck, bench.cycle() + 3 * i);
  }
  const auto before = bench.events();
  scrub_set(bench, set);
  bench.drain();
  const auto after = bench.events();
  std::printf("    set %u scrubbed: %u corrected, %u uncorrectable\n", set, after[20] - before[20],
              after[21] - before[21]);
  bench.expect(after[20] - before[20] == 4, "four corrected rows counted, seen " + std::to_string(after[20] - before[20]));
  bench.expect(after[21] == before[21], "no uncorrectable row counted");

  // Every corrected row is rewritten, so a second pass finds nothing
  const auto again = bench.events();
  scrub_set(bench, set);
  bench.drain();
  const auto last = bench.events();
  bench.expect(last[20] == again[20], "second pass finds every row rewritten, seen " +
                                          std::to_string(last[20] - again[20]) + " corrections");
  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kDiscard, 7102);
  bench.drain();
  bench.finish_checks(true);
}

// An uncorrectable data row found by scrub poisons the line as a demand read would
void case_scrub_poisons(FsBench &bench) {
  bench.start(cache_config());
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(730000);
  const uint32_t state[4] = {6, 6, 6, 6};
  bench.preload(flow, state, 3, false);
  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kWrite, 7301);
  bench.drain();

  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  KnRamBackdoor data(bench.context(), "TOP.kn_fs_tb.u_fsc.u_data");
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const uint32_t set = uint32_t(hash) & 511;
  const int way = cached_way(tags, hash);
  bench.expect(way >= 0, "flow's line found in its tag row");
  if (way < 0) return;

  // Two flipped check bits leave the data intact but the word uncorrectable
  const uint32_t line = set * 8 + unsigned(way);
  data.flip(line, 5 * 72 + 64);
  data.flip(line, 5 * 72 + 66);
  const auto before = bench.events();
  scrub_set(bench, set);
  const auto after = bench.events();
  bench.expect(after[21] - before[21] == 1, "one uncorrectable row counted, seen " + std::to_string(after[21] - before[21]));
  bench.ref().poison(key_of(flow));

  const uint64_t p2 = bench.send(flow, kTcpAck);
  const uint64_t p3 = bench.send(flow, kTcpAck);
  plans.by_id[p2] = disposition_plan(kRelearn, 7302);
  plans.by_id[p3] = disposition_plan(kDiscard, 7303);
  bench.drain();
  bench.finish_checks(true);
  check_status(bench, p2, kPoisoned, "packet after the scrub found the error");
  check_status(bench, p3, kHit, "packet after the relearn");
}


// Ports of the cache seen by the cases below: commands with their key and sequence number,
// answers with their entry field, miss requests and log entries
struct CachePorts {
  struct Answer {
    unsigned op = 0;
    unsigned ctx = 0;
    unsigned status = 0;
    uint32_t entry = 0;
    Key key{};
  };
  struct Miss {
    unsigned ctx = 0;
    unsigned seq = 0;
  };
  struct LogEntry {
    unsigned code = 0;
    uint32_t row = 0;
    unsigned seq = 0;
  };
  std::array<Key, 256> ctx_key{};
  std::vector<Answer> answers;
  std::vector<Miss> misses;
  std::vector<LogEntry> log;
  FsBench *watched = nullptr;

  ~CachePorts() {
    if (watched) watched->set_monitor(nullptr);
  }

  void watch(FsBench &bench) {
    watched = &bench;
    bench.set_monitor([this, &bench] {
      Vkn_fs_tb *top = bench.top();
      // A retire's line starts with the key, so every command names its flow
      if (top->fsc_cmd_valid && top->fsc_cmd_ready) {
        Key key{};
        for (unsigned i = 0; i < 40; i++) key[i] = uint8_t(top->fsc_cmd_key[i / 4] >> (8 * (i % 4)));
        ctx_key[top->fsc_cmd_ctx] = key;
      }
      if (top->fsc_ans_valid) {
        Answer answer;
        answer.op = top->fsc_ans_op;
        answer.ctx = top->fsc_ans_ctx;
        answer.status = top->fsc_ans_status;
        answer.entry = top->fsc_ans_entry;
        answer.key = ctx_key[answer.ctx];
        answers.push_back(answer);
      }
      if (top->fsc_miss_taken) misses.push_back({unsigned(top->fsc_miss_ctx), unsigned(top->fsc_miss_seq)});
      if (top->ev_fsc_valid) log.push_back({unsigned(top->ev_fsc_code), top->ev_fsc_row, unsigned(top->ev_fsc_seq)});
    });
  }
};

// Valid entry index with every lookup answer of a line and every retire outcome of an existing
// entry, and each miss request with its packet's sequence number
void case_entry_index_seq(FsBench &bench) {
  bench.start(cache_config());
  CachePorts ports;
  ports.watch(bench);
  PlanTable plans;
  plans.install(bench);
  std::map<Key, uint64_t> hashes;
  const uint32_t state[4] = {3, 1, 4, 1};
  std::vector<FlowSpec> flows;
  for (unsigned i = 0; i < 24; i++) {
    const FlowSpec flow = numbered_flow(740000 + i);
    flows.push_back(flow);
    hashes[key_of(flow)] = hash_of(flow, cache_config().table.seed);
    if (i < 16) bench.preload(flow, state, 1, false);
  }

  // Three packets of each flow back to back, so later ones wait for the lock and are handed
  // the line by a retire outcome; the new flows open with a SYN and the last two are inserts
  std::vector<uint64_t> first_packets;
  for (unsigned i = 0; i < flows.size(); i++) {
    for (unsigned n = 0; n < 3; n++) {
      const bool opens = i >= 16 && n == 0;
      const bool inserted = i >= 22 && n == 0;
      const uint64_t id = bench.send(flows[i], opens && !inserted ? kTcpSyn : kTcpAck, bench.cycle() + 4 * n);
      if (n == 0) first_packets.push_back(id);
      plans.by_id[id] = disposition_plan(inserted ? kInsert : (n == 1 ? kWrite : kDiscard), 7400 + i * 4 + n);
    }
  }
  bench.drain();
  bench.finish_checks(true);

  unsigned indexed = 0;
  unsigned outcomes = 0;
  for (const auto &answer : ports.answers) {
    const bool carries = (answer.op == 0 && (answer.status == kHit || answer.status == kNew || answer.status == kPoisoned)) ||
                         (answer.op == 1 && answer.status == kHit);
    auto hash = hashes.find(answer.key);
    if (!carries || hash == hashes.end()) continue;
    const int entry = entry_of(bench, answer.key, hash->second);
    const bool valid = (answer.entry >> 22) & 1;
    const uint32_t index = answer.entry & ((1u << 22) - 1);
    bench.expect(entry >= 0 && valid && index == uint32_t(entry),
                 "answer to context " + std::to_string(answer.ctx) + " carries entry " + (valid ? "" : "(not valid) ") +
                     std::to_string(index) + ", the flow's entry is " + std::to_string(entry));
    indexed++;
    outcomes += answer.op == 1;
  }
  std::printf("    %zu answers, %u with an entry index (%u retire outcomes), %zu miss requests\n",
              ports.answers.size(), indexed, outcomes, ports.misses.size());
  bench.expect(indexed >= 24 && outcomes >= 2, "indexed lookup answers and retire outcomes seen");

  // Every flow's first packet misses, with its own sequence number and context
  for (uint64_t id : first_packets) {
    const BenchPacket &packet = bench.packet(id);
    unsigned found = 0;
    for (const auto &miss : ports.misses) {
      if (miss.seq != packet.seq) continue;
      found++;
      bench.expect(miss.ctx == packet.context, "miss with sequence number " + std::to_string(packet.seq) +
                                                   " from context " + std::to_string(miss.ctx) + ", expected " +
                                                   std::to_string(packet.context));
    }
    bench.expect(found >= 1, "miss request of packet " + std::to_string(id) + " with sequence number " +
                                 std::to_string(packet.seq));
  }
}

// Flows of the cache set of a hash, other than the given one
std::vector<FlowSpec> set_mates(uint64_t hash, unsigned count, uint32_t first) {
  std::vector<FlowSpec> mates;
  for (uint32_t n = first; mates.size() < count; n++) {
    const FlowSpec flow = numbered_flow(n);
    const uint64_t other = hash_of(flow, cache_config().table.seed);
    if ((other & 511) == (hash & 511) && other != hash) mates.push_back(flow);
  }
  return mates;
}

// Log entries of corrected rows: a demand read carries the packet's sequence number, a scrub
// or eviction read carries zero, and the stamp and class rows are logged and rewritten
void case_log_seq(FsBench &bench) {
  bench.start(cache_config());
  CachePorts ports;
  ports.watch(bench);
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(750000);
  const uint32_t state[4] = {8, 8, 8, 8};
  bench.preload(flow, state, 2, false);
  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kWrite, 7501);
  bench.drain();

  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  KnRamBackdoor data(bench.context(), "TOP.kn_fs_tb.u_fsc.u_data");
  KnRamBackdoor stamps(bench.context(), "TOP.kn_fs_tb.u_fsc.u_stamps");
  KnRamBackdoor classes(bench.context(), "TOP.kn_fs_tb.u_fsc.u_classes");
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const uint32_t set = uint32_t(hash) & 511;
  const int way = cached_way(tags, hash);
  bench.expect(way >= 0, "flow's line found in its tag row");
  if (way < 0) return;
  const uint32_t line = set * 8 + unsigned(way);

  // Check the log entries since a mark: their count, code, row and sequence number
  auto expect_log = [&](size_t mark, uint32_t row, unsigned seq, const char *what) {
    const size_t count = ports.log.size() - mark;
    bench.expect(count >= 1, std::string(what) + ": a log entry");
    if (count == 0) return;
    const CachePorts::LogEntry &entry = ports.log[mark];
    std::printf("    %s: code %u row %08x sequence number %u\n", what, entry.code, entry.row, entry.seq);
    bench.expect(entry.code == 0 && entry.row == row && entry.seq == seq,
                 std::string(what) + ": logged code " + std::to_string(entry.code) + " row " + std::to_string(entry.row) +
                     " sequence number " + std::to_string(entry.seq) + ", expected code 0 row " + std::to_string(row) +
                     " sequence number " + std::to_string(seq));
  };

  // Data row, corrected in a lookup's answer
  data.flip(line, 3 * 72 + 11);
  size_t mark = ports.log.size();
  uint64_t id = bench.send(flow, kTcpAck);
  plans.by_id[id] = disposition_plan(kDiscard, 7502);
  bench.drain();
  expect_log(mark, line, bench.packet(id).seq, "data row read by a lookup");

  // Class row, read with the hit
  classes.flip(line, 2);
  mark = ports.log.size();
  id = bench.send(flow, kTcpAck);
  plans.by_id[id] = disposition_plan(kDiscard, 7503);
  bench.drain();
  expect_log(mark, line, bench.packet(id).seq, "class row read by a lookup");

  // Tag row, read by the lookup's command
  tags.flip(set, unsigned(way) * 72 + 5);
  mark = ports.log.size();
  id = bench.send(flow, kTcpAck);
  plans.by_id[id] = disposition_plan(kDiscard, 7504);
  bench.drain();
  expect_log(mark, 0x80000000u | set, bench.packet(id).seq, "tag row read by a lookup");

  // Stamp row, found by scrub, then rewritten so that a second pass finds nothing
  stamps.flip(line, 6);
  mark = ports.log.size();
  const auto before = bench.events();
  bench.scrub(line);
  bench.run_until([&] { return !bench.scrubs_pending(); }, 2000);
  for (unsigned i = 0; i < 20; i++) bench.step();
  expect_log(mark, line, 0, "stamp row read by scrub");
  bench.scrub(line);
  bench.run_until([&] { return !bench.scrubs_pending(); }, 2000);
  for (unsigned i = 0; i < 20; i++) bench.step();
  const auto after = bench.events();
  bench.expect(after[20] - before[20] == 1, "stamp row corrected once and rewritten, seen " +
                                                std::to_string(after[20] - before[20]) + " corrections");

  // Stamp row, read when set-mates evict the line
  stamps.flip(line, 9);
  mark = ports.log.size();
  for (const FlowSpec &mate : set_mates(hash, 12, 760000)) {
    plans.by_id[bench.send(mate, kTcpSyn)] = disposition_plan(kDiscard, 7505);
  }
  bench.drain();
  bench.expect(cached_way(tags, hash) < 0, "flow's line evicted by its set-mates");
  expect_log(mark, line, 0, "stamp row read by an eviction");
  bench.finish_checks(true);
}

// The reply marker (bit 5 of the hardware byte) of a reply entry survives the fill, the
// install, the rebuilt hardware byte of a hit, the eviction and the poison write of a line
// whose tag was lost
void case_reply_marker(FsBench &bench) {
  bench.start(cache_config());
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(770000);
  const uint32_t state[4] = {9, 9, 9, 9};
  bench.preload(flow, state, 3, false);
  const Key key = key_of(flow);
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const int entry = entry_of(bench, key, hash);
  bench.expect(entry >= 0, "reply entry preloaded");
  if (entry < 0) return;
  Line stored = bench.dram().read_line(bench.ref().entry_address(unsigned(entry)));
  stored[kLineHw] |= 0x20;
  bench.dram().write_line(bench.ref().entry_address(unsigned(entry)), stored);
  bench.ref().replace_line(key, stored);

  auto marker_in_dram = [&](const char *what) {
    const Line line = bench.dram().read_line(bench.ref().entry_address(unsigned(entry)));
    bench.expect(line[kLineHw] & 0x20, std::string(what) + ": reply marker in the DRAM line, hardware byte " +
                                           std::to_string(line[kLineHw]));
    bench.expect(line[41] == 0 && line[42] == 0 && line[43] == 0, std::string(what) + ": bytes 41 to 43 zero in DRAM");
  };
  auto marker_at_dispatch = [&](uint64_t id, const char *what) {
    const BenchPacket &packet = bench.packet(id);
    bench.expect(packet.dispatched && (packet.bank[26] & 0x20),
                 std::string(what) + ": reply marker in bank word 26 at dispatch");
  };

  // Fill, then a hit on the installed line
  uint64_t first = bench.send(flow, kTcpAck);
  plans.by_id[first] = disposition_plan(kDiscard, 7701);
  bench.drain();
  uint64_t second = bench.send(flow, kTcpAck);
  plans.by_id[second] = disposition_plan(kDiscard, 7702);
  bench.drain();
  marker_at_dispatch(first, "answer from the fill");
  marker_at_dispatch(second, "answer from the cache");

  // Eviction by set-mates, then a fill from DRAM
  for (const FlowSpec &mate : set_mates(hash, 12, 780000)) {
    plans.by_id[bench.send(mate, kTcpSyn)] = disposition_plan(kDiscard, 7703);
  }
  bench.drain();
  {
    KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
    bench.expect(cached_way(tags, hash) < 0, "reply entry's line evicted by its set-mates");
  }
  marker_in_dram("eviction");
  uint64_t third = bench.send(flow, kTcpAck);
  plans.by_id[third] = disposition_plan(kDiscard, 7704);
  bench.drain();
  marker_at_dispatch(third, "answer after the eviction");

  // A lost tag word of the dirty line sends it to DRAM by the poison write
  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  const int way = cached_way(tags, hash);
  bench.expect(way >= 0, "flow's line cached again");
  if (way >= 0) {
    tags.flip(uint32_t(hash) & 511, unsigned(way) * 72 + 2);
    tags.flip(uint32_t(hash) & 511, unsigned(way) * 72 + 20);
    bench.ref().poison(key);
    const uint64_t fourth = bench.send(flow, kTcpAck);
    plans.by_id[fourth] = disposition_plan(kDiscard, 7705);
    bench.drain();
    check_status(bench, fourth, kPoisoned, "packet after the tag error");
    marker_in_dram("poison write");
    marker_at_dispatch(fourth, "poisoned answer");
  }
  bench.finish_checks(true);
}

// Scrub checks the stamp and class rows of a line and the tag word of every way, empty ones
// included, and logs every row it reports, also when a line and its set's tag row report in
// the same cycle
void case_scrub_rows(FsBench &bench) {
  bench.start(cache_config());
  bench.drain();
  bench.expect(bench.table_init(200000), "table initialization finished");
  CachePorts ports;
  ports.watch(bench);
  PlanTable plans;
  plans.install(bench);
  const FlowSpec flow = numbered_flow(790000);
  const uint64_t hash = hash_of(flow, cache_config().table.seed);
  const uint32_t set = uint32_t(hash) & 511;
  const uint32_t state[4] = {6, 6, 6, 6};

  // Fill all eight ways of the flow's set, so that way 0 holds a line
  std::vector<FlowSpec> members = set_mates(hash, 7, 791000);
  members.push_back(flow);
  for (const FlowSpec &member : members) {
    bench.preload(member, state, 2, false);
    plans.by_id[bench.send(member, kTcpAck)] = disposition_plan(kDiscard, 7901);
  }
  bench.drain();
  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  KnRamBackdoor data(bench.context(), "TOP.kn_fs_tb.u_fsc.u_data");
  KnRamBackdoor stamps(bench.context(), "TOP.kn_fs_tb.u_fsc.u_stamps");
  KnRamBackdoor classes(bench.context(), "TOP.kn_fs_tb.u_fsc.u_classes");
  std::set<int> ways;
  for (const FlowSpec &member : members) ways.insert(cached_way(tags, hash_of(member, cache_config().table.seed)));
  bench.expect(ways.size() == 8 && !ways.count(-1), "eight lines cached in set " + std::to_string(set) + ", seen " +
                                                        std::to_string(ways.size() - ways.count(-1)));
  if (ways.size() != 8 || ways.count(-1)) return;

  // Plant the errors: a data row and a tag word read by one scrub read, a stamp and a class
  // row of one line, a single-bit error in an empty set and a double-bit error in another
  const uint32_t first_line = set * 8;
  const uint32_t line = set * 8 + 3;
  const uint32_t empty_set = (set + 1) % 512;
  const uint32_t lost_set = (set + 2) % 512;
  data.flip(first_line, 9);
  tags.flip(set, 1 * 72 + 40);
  stamps.flip(line, 1);
  classes.flip(line, 0);
  tags.flip(empty_set, 3);
  tags.flip(lost_set, 5 * 72 + 5);
  tags.flip(lost_set, 5 * 72 + 30);
  std::printf("    set %u full, errors planted in lines %u and %u and in the tag rows of empty sets %u and %u\n", set,
              first_line, line, empty_set, lost_set);

  const std::vector<uint32_t> rows = {first_line, line, empty_set * 8, lost_set * 8};
  auto pass = [&] {
    for (uint32_t row : rows) bench.scrub(row);
    bench.run_until([&] { return !bench.scrubs_pending(); }, 2000);
    bench.expect(!bench.scrubs_pending(), "scrub reads taken");
    for (unsigned i = 0; i < 40; i++) bench.step();
  };

  // First pass: every row reported, counted and logged once
  size_t mark = ports.log.size();
  auto before = bench.events();
  pass();
  auto after = bench.events();
  std::printf("    first pass: %u corrected, %u uncorrectable, %zu log entries\n", after[20] - before[20],
              after[21] - before[21], ports.log.size() - mark);
  bench.expect(after[20] - before[20] == 5, "five corrected rows counted, seen " + std::to_string(after[20] - before[20]));
  bench.expect(after[21] - before[21] == 1, "one uncorrectable row counted, seen " + std::to_string(after[21] - before[21]));
  std::multiset<std::pair<unsigned, uint32_t>> expected = {
      {0, first_line}, {0, 0x80000000u | set}, {0, line}, {0, line}, {0, 0x80000000u | empty_set},
      {1, 0x80000000u | lost_set}};
  std::multiset<std::pair<unsigned, uint32_t>> seen;
  for (size_t i = mark; i < ports.log.size(); i++) {
    seen.insert({ports.log[i].code, ports.log[i].row});
    std::printf("    logged code %u row %08x\n", ports.log[i].code, ports.log[i].row);
    bench.expect(ports.log[i].seq == 0, "scrub event logged with sequence number 0");
  }
  bench.expect(seen == expected, "one log entry for each reported row, " + std::to_string(seen.size()) + " logged, " +
                                     std::to_string(expected.size()) + " expected");

  // Second pass: every row was rewritten, the lost empty word as an empty one
  mark = ports.log.size();
  before = bench.events();
  pass();
  after = bench.events();
  std::printf("    second pass: %u corrected, %u uncorrectable, %zu log entries\n", after[20] - before[20],
              after[21] - before[21], ports.log.size() - mark);
  bench.expect(after[20] == before[20] && after[21] == before[21], "second pass finds every row rewritten");
  bench.expect(ports.log.size() == mark, "second pass logs nothing");
  bool empty_word = true;
  for (unsigned bit = 0; bit < 72; bit++) empty_word = empty_word && !tags.get(lost_set, 5 * 72 + bit);
  bench.expect(empty_word, "lost tag word of an empty way rewritten empty");

  plans.by_id[bench.send(flow, kTcpAck)] = disposition_plan(kDiscard, 7902);
  bench.drain();
  bench.finish_checks(true);
}

void case_rate_new_5(FsBench &bench) { rate_case(bench, 5); }
void case_rate_new_100(FsBench &bench) { rate_case(bench, 100); }

}  // namespace

const std::vector<NamedCase> &cache_cases() {
  static const std::vector<NamedCase> cases = {
      {"cache_hit_rate_working_set", case_hit_rate_working_set},
      {"cache_rate_new_5", case_rate_new_5},
      {"cache_rate_new_100", case_rate_new_100},
      {"cache_tag_error_dirty", case_tag_error_dirty},
      {"cache_tag_error_three_sets", case_tag_error_three_sets},
      {"cache_scrub_corrects", case_scrub_corrects},
      {"cache_scrub_poisons", case_scrub_poisons},
      {"cache_entry_index_seq", case_entry_index_seq},
      {"cache_log_seq", case_log_seq},
      {"cache_reply_marker", case_reply_marker},
      {"cache_scrub_rows", case_scrub_rows},
  };
  return cases;
}

}  // namespace fs
}  // namespace kn
