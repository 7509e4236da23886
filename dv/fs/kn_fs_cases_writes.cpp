// Write channel test cases
#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_cover.h"
#include "kn_fs_cases.h"
#include "kn_ram_backdoor.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kKindLine = 0;
constexpr unsigned kKindInsert = 1;
constexpr unsigned kKindDelete = 2;
constexpr unsigned kKindPoison = 3;
constexpr unsigned kCounterUncorrected = 21;
constexpr uint64_t kSetMask = 0x1ff;

// Write-buffer entries, and the free entries that a line write or a delete must exceed
constexpr unsigned kBufferEntries = 64;
constexpr unsigned kWriteRoom = 8;

// Reads answered after 2,000 cycles keep a wave of misses at the lookup limit, and the wave
// starts once the insert retires' own lookups are under way
constexpr unsigned kWaveReadLatency = 2000;
constexpr uint64_t kWaveDelay = 1500;

// Cycle after the start at which DRAM stops taking read addresses, and for how long
constexpr uint64_t kHoldStart = 600;
constexpr uint64_t kHoldCycles = 1000;
constexpr unsigned kHeldMisses = 8;

// Poison writes of each run. The third has none, because a poison write waiting at the channel
// holds back every miss.
constexpr unsigned kPoisonWrites[3] = {4, 8, 0};

// Cycles between 64-byte frames at 100 Gb/s and 575 MHz
constexpr double kLineRateCycles = 3.86;

const char *const kKindNames[4] = {"line", "insert", "delete", "poison"};

// One write on AXI, its address joined with its data in issue order
struct DramWrite {
  uint64_t cycle;
  uint64_t address;
  uint64_t strobe;
  uint8_t hardware;
};

// A transfer taken on the write channel
struct Transfer {
  uint64_t cycle;
  unsigned kind;
  uint32_t entry;
};

// Watch the write channel, the miss channel and the AXI writes in every cycle
class WriteWatch {
 public:
  explicit WriteWatch(FsBench &bench) : bench_(bench) {
    bench.set_monitor([this] { sample(); });
  }
  ~WriteWatch() { bench_.set_monitor(nullptr); }

  // First cache command of one key and first scrub read taken after arm
  void arm(const Key &key) {
    key_ = key;
    armed_ = true;
    command_cycle = 0;
    scrub_cycle = 0;
  }
  uint64_t command_cycle = 0;
  uint64_t scrub_cycle = 0;

  // Forget the AXI writes that a reset dropped
  void reset_axi() {
    open_ = 0;
    addresses_.clear();
    data_.clear();
  }

  std::vector<Transfer> transfers;
  std::vector<DramWrite> writes;
  unsigned refused[4] = {};
  unsigned taken_after_refusal[4] = {};
  unsigned misses_beside_writes = 0;
  unsigned miss_offered_beside_write = 0;
  unsigned beside_miss[4] = {};
  unsigned full_cycles = 0;
  unsigned open_peak = 0;

  unsigned taken(unsigned kind) const {
    unsigned count = 0;
    for (const Transfer &transfer : transfers) count += transfer.kind == kind;
    return count;
  }

  // Entry-line writes of one entry and slot writes that touch one slot
  unsigned entry_writes(uint32_t entry, uint64_t since = 0) const {
    const uint64_t line = bench_.ref().entry_address(entry);
    unsigned count = 0;
    for (const DramWrite &write : writes) count += write.cycle >= since && write.address == line;
    return count;
  }
  unsigned slot_writes(uint32_t entry, uint64_t mask, uint64_t since = 0) const {
    const uint64_t line = bench_.ref().bucket_address(entry / 8);
    const uint64_t slot = mask << (8 * (entry % 8));
    unsigned count = 0;
    for (const DramWrite &write : writes) {
      count += write.cycle >= since && write.address == line && (write.strobe & slot) && write.strobe != ~0ull;
    }
    return count;
  }

 private:
  void sample() {
    Vkn_fs_tb *top = bench_.top();
    const uint64_t cycle = bench_.cycle();
    const bool poison_valid = top->tb_poison_valid;
    const bool poison_taken = poison_valid && top->tb_poison_ready;
    const bool cache_write = top->flk_write_taken || top->flk_write_stall;
    const bool miss_valid = top->fsc_miss_taken || top->flk_miss_stall;

    // Check that no miss is taken while a write is offered
    if ((cache_write || poison_valid) && top->fsc_miss_taken) {
      misses_beside_writes++;
      if (misses_beside_writes <= 4) {
        bench_.fail("miss taken in cycle " + std::to_string(cycle) + " while a write of kind " +
                    std::to_string(cache_write ? unsigned(top->flk_write_kind) : kKindPoison) + " was offered");
      }
    }
    if ((cache_write || poison_valid) && miss_valid) {
      const unsigned kind = cache_write ? unsigned(top->flk_write_kind) : kKindPoison;
      miss_offered_beside_write++;
      beside_miss[kind]++;
      kn_cover("miss_beside_write");
      kn_cover(std::string(kKindNames[kind]) + "_write_beside_miss");
    }

    // Count refusals and takes of each kind
    if (top->flk_write_stall) {
      refused[top->flk_write_kind]++;
      waiting_[top->flk_write_kind] = true;
      kn_cover(std::string(kKindNames[top->flk_write_kind]) + "_write_refused");
    }
    if (poison_valid && !cache_write && !poison_taken) {
      refused[kKindPoison]++;
      waiting_[kKindPoison] = true;
      kn_cover("poison_write_refused");
    }
    auto take = [&](unsigned kind, uint32_t entry) {
      transfers.push_back({cycle, kind, entry});
      if (waiting_[kind]) {
        taken_after_refusal[kind]++;
        kn_cover(std::string(kKindNames[kind]) + "_write_taken_after_refusal");
      }
      waiting_[kind] = false;

      // A line write or a delete needs more than eight free entries, and every write open on
      // AXI holds one
      if ((kind == kKindLine || kind == kKindDelete) && open_ + kWriteRoom >= kBufferEntries) {
        bench_.fail(std::string(kKindNames[kind]) + " write taken in cycle " + std::to_string(cycle) + " with " +
                    std::to_string(open_) + " writes open on AXI");
      }
    };
    if (top->flk_write_taken) take(top->flk_write_kind, top->flk_write_entry);
    if (poison_taken) take(kKindPoison, 0);
    if (open_ + kWriteRoom >= kBufferEntries) {
      full_cycles++;
      kn_cover("write_buffer_near_full");
    }

    // Note the first command of the armed key and the first scrub read
    if (armed_ && top->fsc_cmd_valid && top->fsc_cmd_ready && !command_cycle) {
      Key key{};
      for (unsigned i = 0; i < 40; i++) key[i] = uint8_t(top->fsc_cmd_key[i / 4] >> (8 * (i % 4)));
      if (key == key_) command_cycle = cycle;
    }
    if (armed_ && top->fsc_scrub_valid && top->fsc_scrub_ready && !scrub_cycle) scrub_cycle = cycle;

    // Join AXI write addresses and data in issue order
    if (top->m_axi_awvalid && top->m_axi_awready) addresses_.push_back(top->m_axi_awaddr & ~63ull);
    if (top->m_axi_wvalid && top->m_axi_wready) {
      const uint32_t word = top->m_axi_wdata[kLineHw / 4];
      data_.push_back({top->m_axi_wstrb, uint8_t(word >> (8 * (kLineHw % 4)))});
    }
    while (!addresses_.empty() && !data_.empty()) {
      writes.push_back({cycle, addresses_.front(), data_.front().first, data_.front().second});
      addresses_.pop_front();
      data_.pop_front();
    }
    if (top->m_axi_awvalid && top->m_axi_awready) open_++;
    if (top->m_axi_bvalid && top->m_axi_bready && open_) open_--;
    open_peak = std::max(open_peak, open_);
  }

  FsBench &bench_;
  Key key_{};
  bool armed_ = false;
  bool waiting_[4] = {};
  unsigned open_ = 0;
  std::deque<uint64_t> addresses_;
  std::deque<std::pair<uint64_t, uint8_t>> data_;
};

struct WritePlans : PacketPlans {
  WritePlans() : PacketPlans(state_plan(9, 30, kDiscard, 1)) {}
};

// Flows numbered from start in buckets that are not yet used, each added to used, and outside
// one cache set when avoid_set is given
std::vector<FlowSpec> fresh_buckets(FsBench &bench, uint32_t start, unsigned count, std::set<uint32_t> &used,
                                    int avoid_set = -1) {
  const uint64_t seed = bench.ref().config().seed;
  std::vector<FlowSpec> flows;
  for (uint32_t n = start; flows.size() < count; n++) {
    const FlowSpec flow = numbered_flow(n);
    const uint64_t hash = hash_of(flow, seed);
    if (int(hash & kSetMask) == avoid_set) continue;
    if (used.insert(bench.ref().bucket_of(hash)).second) flows.push_back(flow);
  }
  return flows;
}

// The line a cache would send for a dirty flow whose tag was lost, with new state and the
// poison bit
Line poisoned_line(FsBench &bench, const FlowSpec &flow, uint32_t tag) {
  Line line = bench.ref().newest(key_of(flow));
  for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, tag * 16 + i);
  line[kLineHw] |= kHwPoison;
  return line;
}

void offer_poison(FsBench &bench, const Line &line) {
  for (unsigned i = 0; i < 16; i++) bench.top()->tb_poison_line[i] = get32(line.data() + 4 * i);
  bench.top()->tb_poison_valid = 1;
}

// Print what the channel did
void report(const WriteWatch &watch) {
  std::printf("    taken: %u line, %u insert, %u delete, %u poison; refused cycles: %u, %u, %u, %u\n",
              watch.taken(kKindLine), watch.taken(kKindInsert), watch.taken(kKindDelete), watch.taken(kKindPoison),
              watch.refused[0], watch.refused[1], watch.refused[2], watch.refused[3]);
  std::printf("    taken after a refusal: %u, %u, %u, %u; %u cycles with the buffer near full, %u writes open at most\n",
              watch.taken_after_refusal[0], watch.taken_after_refusal[1], watch.taken_after_refusal[2],
              watch.taken_after_refusal[3], watch.full_cycles, watch.open_peak);
  std::printf("    %u cycles with a miss and a write offered together (%u line, %u insert, %u delete, %u poison)\n",
              watch.miss_offered_beside_write, watch.beside_miss[0], watch.beside_miss[1], watch.beside_miss[2],
              watch.beside_miss[3]);
}

// Every write kind beside misses while DRAM holds its write responses back for 1,500 cycles
// (800 in the second run, with the poison writes back to back), so that the write buffer fills
// and the channel is refused. In the third run the insert retires meet a wave of slow misses at
// the lookup limit. Each line write and delete must reach AXI exactly once, line writes in
// channel order, and each insert and poison write must write its entry line and slot once.
void held_responses_run(FsBench &bench, unsigned variant) {
  BenchConfig config = bench_config(71 + variant);
  config.dram.write_latency = variant == 1 ? 800 : 1500;
  if (variant == 2) config.dram.read_latency = kWaveReadLatency;
  config.cycle_limit = 1000000;
  bench.start(config);
  WritePlans plans;
  plans.install(bench);
  const uint64_t seed = config.table.seed;
  std::set<uint32_t> buckets;

  // Pick 20 stored flows in each of four cache sets, and the other flows in buckets of their own
  std::vector<FlowSpec> dirty;
  std::vector<FlowSpec> pushers;
  for (unsigned set = 0; set < 4; set++) {
    const FlowSpec anchor = numbered_flow(820000 + set);
    const std::vector<FlowSpec> mates = same_bits(anchor, seed, kSetMask, 20, 821000 + 1000 * set);
    for (size_t i = 0; i < mates.size(); i++) {
      buckets.insert(bench.ref().bucket_of(hash_of(mates[i], seed)));
      (i < 8 ? dirty : pushers).push_back(mates[i]);
    }
  }
  const std::vector<FlowSpec> poisoned = fresh_buckets(bench, 829000, kPoisonWrites[variant], buckets);
  const std::vector<FlowSpec> inserted = fresh_buckets(bench, 830000, 24, buckets);
  const std::vector<FlowSpec> opened = fresh_buckets(bench, 831000, 24, buckets);
  for (size_t i = 0; i < dirty.size(); i++) {
    const uint32_t state[4] = {uint32_t(i), 1, 2, 3};
    bench.preload(dirty[i], state, 1, false);
  }
  for (size_t i = 0; i < pushers.size(); i++) {
    const uint32_t state[4] = {uint32_t(i), 4, 5, 6};
    bench.preload(pushers[i], state, 2, false);
  }
  for (size_t i = 0; i < poisoned.size(); i++) {
    const uint32_t state[4] = {uint32_t(i), 7, 8, 9};
    bench.preload(poisoned[i], state, 3, false);
  }
  std::vector<FlowSpec> readers;
  if (variant == 2) readers = fresh_buckets(bench, 832000, 96, buckets);
  for (size_t i = 0; i < readers.size(); i++) {
    const uint32_t state[4] = {uint32_t(i), 10, 11, 12};
    bench.preload(readers[i], state, 4, false);
  }
  bench.expect(dirty.size() == 32 && pushers.size() == 48, "20 flows found in each of four cache sets");

  // Make 32 lines dirty on chip
  for (size_t i = 0; i < dirty.size(); i++) {
    plans.by_id[bench.send(dirty[i], kTcpAck)] = state_plan(100 + uint32_t(i), 20, kWrite, 1);
  }
  if (!bench.drain()) return;
  std::printf("    variant %u: writes answered after %u cycles, %zu dirty lines in four cache sets\n", variant,
              config.dram.write_latency, dirty.size());

  // Mix evictions, deletes, insert retires and SYNs, sent at the line rate
  struct Item {
    FlowSpec flow;
    unsigned flags;
    Plan plan;
  };
  std::vector<Item> items;
  std::vector<Item> early;
  for (size_t i = 0; i < pushers.size(); i++) items.push_back({pushers[i], kTcpAck, state_plan(200 + uint32_t(i), 40, kWrite, 2)});
  for (size_t i = 0; i < dirty.size(); i += 4) items.push_back({dirty[i], kTcpAck, state_plan(300 + uint32_t(i), 40, kDelete, 1)});
  for (size_t i = 0; i < inserted.size(); i++) {
    (variant == 2 ? early : items).push_back({inserted[i], kTcpAck, state_plan(400 + uint32_t(i), 40, kInsert, 4)});
  }
  for (size_t i = 0; i < opened.size(); i++) items.push_back({opened[i], kTcpSyn, state_plan(500 + uint32_t(i), 40, kWrite, 5)});
  for (size_t i = 0; i < readers.size(); i++) items.push_back({readers[i], kTcpAck, state_plan(550 + uint32_t(i), 40, kDiscard, 6)});
  std::mt19937_64 shuffle(71 + variant);
  std::shuffle(items.begin(), items.end(), shuffle);
  WriteWatch watch(bench);
  const uint64_t start = bench.cycle();
  const uint64_t wave = variant == 2 ? kWaveDelay : 0;
  for (size_t i = 0; i < early.size(); i++) {
    plans.by_id[bench.send(early[i].flow, early[i].flags, start + uint64_t(double(i) * kLineRateCycles))] = early[i].plan;
  }
  for (size_t i = 0; i < items.size(); i++) {
    const uint64_t id = bench.send(items[i].flow, items[i].flags, start + wave + uint64_t(double(i) * kLineRateCycles));
    plans.by_id[id] = items[i].plan;
  }
  while (bench.cycle() < start + wave) bench.step();

  // Offer the poison writes one after another while the traffic runs
  std::vector<Line> poison_lines;
  for (size_t i = 0; i < poisoned.size(); i++) poison_lines.push_back(poisoned_line(bench, poisoned[i], 600 + uint32_t(i)));
  const uint64_t end = bench.cycle() + 60000;
  for (size_t i = 0; i < poisoned.size(); i++) {
    const unsigned taken_before = watch.taken(kKindPoison);
    offer_poison(bench, poison_lines[i]);
    while (watch.taken(kKindPoison) == taken_before && bench.cycle() < end) bench.step();
    bench.top()->tb_poison_valid = 0;
    bench.expect(watch.taken(kKindPoison) > taken_before, "poison write " + std::to_string(i) + " taken");
    for (unsigned wait = 0; wait < (variant == 1 ? 0u : 40u); wait++) bench.step();
  }
  if (!bench.drain(200000)) return;
  for (size_t i = 0; i < poisoned.size(); i++) bench.ref().replace_line(key_of(poisoned[i]), poison_lines[i]);
  report(watch);
  if (variant < 2) {
    bench.expect(watch.taken_after_refusal[kKindLine] > 0, "a line write refused and then taken");
    bench.expect(watch.taken_after_refusal[kKindDelete] > 0, "a delete refused and then taken");
  } else {
    bench.expect(watch.taken_after_refusal[kKindInsert] > 0, "an insert refused and then taken");
  }
  bench.expect(watch.taken(kKindInsert) == inserted.size(), "one insert for each insert retire, seen " +
                                                               std::to_string(watch.taken(kKindInsert)));
  bench.expect(watch.taken(kKindPoison) == poisoned.size(), "one transfer for each poison write");

  // Find the entries that inserts and SYNs claimed, which also carry the claim's line
  std::set<uint32_t> claimed;
  for (const FlowSpec &flow : inserted) {
    const int entry = entry_of(bench, flow);
    if (entry >= 0) claimed.insert(uint32_t(entry));
  }
  for (const FlowSpec &flow : opened) {
    const int entry = entry_of(bench, flow);
    if (entry >= 0) claimed.insert(uint32_t(entry));
  }

  // Check that each line write reaches AXI once and in channel order
  std::map<uint32_t, unsigned> line_writes;
  std::vector<uint32_t> channel_order;
  for (const Transfer &transfer : watch.transfers) {
    if (transfer.kind != kKindLine) continue;
    line_writes[transfer.entry]++;
    if (!claimed.count(transfer.entry)) channel_order.push_back(transfer.entry);
  }
  std::map<uint64_t, uint32_t> line_entry;
  for (const auto &item : line_writes) {
    if (!claimed.count(item.first)) line_entry[bench.ref().entry_address(item.first)] = item.first;
  }
  std::vector<uint32_t> axi_order;
  for (const DramWrite &write : watch.writes) {
    const auto found = line_entry.find(write.address);
    if (found != line_entry.end()) axi_order.push_back(found->second);
  }
  for (const auto &item : line_writes) {
    const unsigned expected = item.second + unsigned(claimed.count(item.first));
    const unsigned seen = watch.entry_writes(item.first);
    bench.expect(seen == expected, "entry " + std::to_string(item.first) + ": " + std::to_string(expected) +
                                       " writes expected, " + std::to_string(seen) + " seen");
  }
  bench.expect(axi_order == channel_order, "line writes issued in channel order (" + std::to_string(axi_order.size()) +
                                               " on AXI, " + std::to_string(channel_order.size()) + " taken)");

  // Check the slot write of each delete
  for (const Transfer &transfer : watch.transfers) {
    if (transfer.kind != kKindDelete) continue;
    const unsigned seen = watch.slot_writes(transfer.entry, 0xff);
    bench.expect(seen == 1, "delete of entry " + std::to_string(transfer.entry) + " written " + std::to_string(seen) + " times");
  }

  // Check the writes of each insert and poison write
  for (const FlowSpec &flow : inserted) {
    const int entry = entry_of(bench, flow);
    bench.expect(entry >= 0, "inserted flow stored");
    if (entry < 0) continue;
    const unsigned evictions = line_writes.count(uint32_t(entry)) ? line_writes[uint32_t(entry)] : 0;
    bench.expect(watch.entry_writes(uint32_t(entry)) == 1 + evictions && watch.slot_writes(uint32_t(entry), 0xff) == 1,
                 "insert of entry " + std::to_string(entry) + " written once");
  }
  for (size_t i = 0; i < poisoned.size(); i++) {
    const int entry = entry_of(bench, poisoned[i]);
    bench.expect(entry >= 0, "poisoned flow still stored");
    if (entry < 0) continue;
    const Line stored = bench.dram().read_line(bench.ref().entry_address(uint32_t(entry)));
    bench.expect(stored == poison_lines[i], "poison write of entry " + std::to_string(entry) + " stored");
    bench.expect(watch.entry_writes(uint32_t(entry)) == 1, "poison line of entry " + std::to_string(entry) + " written once");
    bench.expect(watch.slot_writes(uint32_t(entry), 0x10) == 1, "poison flag of entry " + std::to_string(entry) + " written once");
  }
  bench.finish_checks(true);

  // Read every flow again
  std::vector<uint64_t> after;
  for (const FlowSpec &flow : pushers) after.push_back(bench.send(flow, kTcpAck));
  for (const FlowSpec &flow : dirty) after.push_back(bench.send(flow, kTcpAck));
  for (const FlowSpec &flow : inserted) after.push_back(bench.send(flow, kTcpAck));
  for (const FlowSpec &flow : poisoned) after.push_back(bench.send(flow, kTcpAck));
  if (!bench.drain(200000)) return;
  for (size_t i = 0; i < poisoned.size(); i++) check_status(bench, after[after.size() - poisoned.size() + i], kPoisoned, "poisoned flow");
  bench.finish_checks(true);
}

void case_writes_held_responses(FsBench &bench) {
  for (unsigned variant = 0; variant < 3; variant++) held_responses_run(bench, variant);
}

// Every write kind offered while a miss waits at the channel. DRAM takes no read address for
// 1,000 cycles, so the bucket read queue fills and kn_flk refuses misses and inserts. Meanwhile
// a flow of a pinned set writes its line through, cached flows retire delete, NOT_FOUND flows
// retire insert, and a poison write is offered. Few misses are sent, so that the cache's miss
// queue never fills and holds its retires back. Each write must land once.
void case_writes_beside_refused_miss(FsBench &bench) {
  BenchConfig config = bench_config(74);
  bench.start(config);
  WritePlans plans;
  plans.install(bench);
  const uint64_t seed = config.table.seed;
  std::set<uint32_t> buckets;

  // Pick nine stored flows of one cache set, and the rest outside it
  const FlowSpec anchor = numbered_flow(870000);
  const int pinned_set = int(hash_of(anchor, seed) & kSetMask);
  const std::vector<FlowSpec> set_flows = same_bits(anchor, seed, kSetMask, 9, 871000);
  for (const FlowSpec &flow : set_flows) buckets.insert(bench.ref().bucket_of(hash_of(flow, seed)));
  const std::vector<FlowSpec> holders(set_flows.begin(), set_flows.begin() + 8);
  const FlowSpec through = set_flows[8];
  const std::vector<FlowSpec> doomed = fresh_buckets(bench, 872000, 8, buckets, pinned_set);
  const std::vector<FlowSpec> inserted = fresh_buckets(bench, 873000, 8, buckets, pinned_set);
  const std::vector<FlowSpec> waiting = fresh_buckets(bench, 874000, kHeldMisses, buckets, pinned_set);
  const std::vector<FlowSpec> poisoned = fresh_buckets(bench, 875000, 1, buckets, pinned_set);
  const uint32_t state[4] = {3, 1, 4, 1};
  for (const FlowSpec &flow : set_flows) bench.preload(flow, state, 1, false);
  for (const FlowSpec &flow : doomed) bench.preload(flow, state, 2, false);
  for (const FlowSpec &flow : waiting) bench.preload(flow, state, 3, false);
  for (const FlowSpec &flow : poisoned) bench.preload(flow, state, 4, false);

  // Cache the flows that will retire delete
  for (size_t i = 0; i < doomed.size(); i++) plans.by_id[bench.send(doomed[i], kTcpAck)] = state_plan(900 + uint32_t(i), 20, kWrite, 2);
  if (!bench.drain()) return;

  // Pin the set, and time the retires to fall while reads are held
  WriteWatch watch(bench);
  const uint64_t start = bench.cycle();
  std::vector<uint64_t> holder_ids;
  for (size_t i = 0; i < holders.size(); i++) {
    holder_ids.push_back(bench.send(holders[i], kTcpAck, start));
    plans.by_id[holder_ids.back()] = state_plan(910 + uint32_t(i), 3000, kWrite, 1);
  }
  const uint64_t through_id = bench.send(through, kTcpAck, start + 40);
  plans.by_id[through_id] = state_plan(920, 700, kWrite, 1);
  for (size_t i = 0; i < doomed.size(); i++) {
    plans.by_id[bench.send(doomed[i], kTcpAck, start + 60 + 4 * i)] = state_plan(930 + uint32_t(i), 1100, kDelete, 2);
  }
  for (size_t i = 0; i < inserted.size(); i++) {
    plans.by_id[bench.send(inserted[i], kTcpAck, start + 100 + 4 * i)] = state_plan(940 + uint32_t(i), 900, kInsert, 3);
  }

  // Hold read addresses and send misses behind them
  while (bench.cycle() < start + kHoldStart) bench.step();
  bench.dram().config().ar_stall = 1.0;
  for (size_t i = 0; i < waiting.size(); i++) {
    const uint64_t id = bench.send(waiting[i], kTcpAck, start + kHoldStart + 10 + uint64_t(double(i) * kLineRateCycles));
    plans.by_id[id] = state_plan(950 + uint32_t(i), 40, kDiscard, 3);
  }
  while (bench.cycle() < start + kHoldStart + kHoldCycles - 100) bench.step();

  // Offer the poison write last, because once taken it closes intake until its bucket read leaves
  const Line poison_line = poisoned_line(bench, poisoned[0], 990);
  offer_poison(bench, poison_line);
  while (bench.cycle() < start + 20000) {
    if (bench.cycle() == start + kHoldStart + kHoldCycles) bench.dram().config().ar_stall = 0.0;
    bench.step();
    if (watch.taken(kKindPoison)) bench.top()->tb_poison_valid = 0;
    if (watch.taken(kKindPoison) && bench.cycle() > start + kHoldStart + kHoldCycles) break;
  }
  bench.top()->tb_poison_valid = 0;
  bench.expect(watch.taken(kKindPoison) == 1, "poison write taken");
  if (!bench.drain()) return;
  bench.ref().replace_line(key_of(poisoned[0]), poison_line);
  report(watch);
  check_status(bench, through_id, kHit, "flow of the pinned set");

  // Every kind must have met a waiting miss
  for (unsigned kind = 0; kind < 4; kind++) {
    bench.expect(watch.beside_miss[kind] > 0, std::string(kKindNames[kind]) + " write offered beside a miss");
  }

  // Check that each write landed once
  std::map<uint32_t, unsigned> line_writes;
  for (const Transfer &transfer : watch.transfers) {
    if (transfer.kind == kKindLine) line_writes[transfer.entry]++;
    if (transfer.kind != kKindDelete) continue;
    const unsigned seen = watch.slot_writes(transfer.entry, 0xff);
    bench.expect(seen == 1, "delete of entry " + std::to_string(transfer.entry) + " written " + std::to_string(seen) + " times");
  }
  for (const auto &item : line_writes) {
    const unsigned seen = watch.entry_writes(item.first);
    bench.expect(seen == item.second, "entry " + std::to_string(item.first) + ": " + std::to_string(item.second) +
                                          " line writes taken, " + std::to_string(seen) + " written");
  }
  const int through_entry = entry_of(bench, through);
  bench.expect(through_entry >= 0 && line_writes.count(uint32_t(through_entry)), "pinned set's flow written through");
  for (const FlowSpec &flow : inserted) {
    const int entry = entry_of(bench, flow);
    bench.expect(entry >= 0, "inserted flow stored");
    if (entry < 0) continue;
    bench.expect(watch.entry_writes(uint32_t(entry)) == 1 && watch.slot_writes(uint32_t(entry), 0xff) == 1,
                 "insert of entry " + std::to_string(entry) + " written once");
  }
  const int poisoned_entry = entry_of(bench, poisoned[0]);
  bench.expect(poisoned_entry >= 0, "poisoned flow still stored");
  if (poisoned_entry >= 0) {
    bench.expect(watch.entry_writes(uint32_t(poisoned_entry)) == 1, "poison line written once");
    bench.expect(watch.slot_writes(uint32_t(poisoned_entry), 0x10) == 1, "poison flag written once");
  }
  bench.finish_checks(true);

  // Read every flow again
  std::vector<uint64_t> after;
  for (const FlowSpec &flow : set_flows) after.push_back(bench.send(flow, kTcpAck));
  for (const FlowSpec &flow : doomed) after.push_back(bench.send(flow, kTcpAck));
  for (const FlowSpec &flow : inserted) after.push_back(bench.send(flow, kTcpAck));
  const uint64_t poisoned_after = bench.send(poisoned[0], kTcpAck);
  if (!bench.drain()) return;
  check_status(bench, poisoned_after, kPoisoned, "poisoned flow");
  bench.finish_checks(true);
}

// A poison write offered through a reset and in the first cycle after it, the cache's writes
// as soon as packets retire after it, the same after a reset that meets a full write buffer,
// and a poison write offered during table initialization
void case_writes_after_reset(FsBench &bench) {
  BenchConfig config = bench_config(72);
  bench.start(config);
  WritePlans plans;
  plans.install(bench);
  const uint64_t seed = config.table.seed;
  std::set<uint32_t> buckets;
  const std::vector<FlowSpec> singles = fresh_buckets(bench, 840000, 5, buckets);
  const FlowSpec target = singles[0];
  const FlowSpec doomed = singles[1];
  const FlowSpec fresh = singles[2];
  const FlowSpec opener = singles[3];
  const FlowSpec late = singles[4];
  const std::vector<FlowSpec> mates = same_bits(target, seed, kSetMask, 12, 841000);
  const uint32_t state[4] = {1, 2, 3, 4};
  bench.preload(target, state, 1, false);
  bench.preload(doomed, state, 1, false);
  bench.preload(late, state, 1, false);
  for (const FlowSpec &flow : mates) bench.preload(flow, state, 2, false);

  // Leave dirty lines on chip, which the reset drops
  for (size_t i = 0; i < mates.size(); i += 2) plans.by_id[bench.send(mates[i], kTcpAck)] = state_plan(700 + uint32_t(i), 20, kWrite, 2);
  if (!bench.drain()) return;
  WriteWatch watch(bench);

  // Hold a poison write valid through the reset, which must not take it
  const Line poison_line = poisoned_line(bench, target, 710);
  offer_poison(bench, poison_line);
  bench.top()->rst_n = 0;
  unsigned ready_in_reset = 0;
  for (unsigned i = 0; i < 8; i++) {
    bench.step();
    ready_in_reset += bench.top()->tb_poison_ready;
  }
  bench.expect(ready_in_reset == 0 && watch.taken(kKindPoison) == 0, "no poison write taken in reset");
  bench.reset_in_traffic(2);
  watch.reset_axi();

  // Offer it again in the first cycle after the reset, beside packets that make every cache write
  const uint64_t reset_end = bench.cycle();
  offer_poison(bench, poison_line);
  for (size_t i = 0; i < mates.size(); i++) plans.by_id[bench.send(mates[i], kTcpAck, reset_end)] = state_plan(720 + uint32_t(i), 20, kWrite, 2);
  plans.by_id[bench.send(doomed, kTcpAck, reset_end)] = state_plan(740, 20, kDelete, 1);
  const uint64_t insert_id = bench.send(fresh, kTcpAck, reset_end);
  plans.by_id[insert_id] = state_plan(741, 20, kInsert, 3);
  while (watch.taken(kKindPoison) == 0 && bench.cycle() < reset_end + 5000) bench.step();
  bench.top()->tb_poison_valid = 0;
  bench.expect(watch.taken(kKindPoison) == 1, "poison write taken after the reset");
  if (watch.taken(kKindPoison)) {
    std::printf("    poison write offered from the first cycle after the reset, taken %llu cycles later\n",
                (unsigned long long)(watch.transfers.front().cycle - reset_end));
  }
  if (watch.taken(kKindPoison) == 1 && watch.transfers.front().cycle == reset_end) kn_cover("poison_write_first_cycle");
  if (!bench.drain()) return;
  bench.ref().replace_line(key_of(target), poison_line);
  report(watch);
  bench.expect(watch.taken(kKindLine) > 0 && watch.taken(kKindInsert) == 1 && watch.taken(kKindDelete) == 1,
               "line writes, one insert and one delete taken after the reset");
  const int target_entry = entry_of(bench, target);
  bench.expect(target_entry >= 0, "poisoned flow still stored");
  if (target_entry >= 0) {
    const Line stored = bench.dram().read_line(bench.ref().entry_address(uint32_t(target_entry)));
    bench.expect(stored == poison_line, "poison line stored after the reset");
    bench.expect(watch.slot_writes(uint32_t(target_entry), 0x10) == 1, "poison flag written once");
  }
  bench.finish_checks(true);
  const uint64_t target_after = bench.send(target, kTcpAck);
  const uint64_t fresh_after = bench.send(fresh, kTcpAck);
  plans.by_id[target_after] = state_plan(742, 20, kRelearn, 1);
  if (!bench.drain()) return;
  check_status(bench, target_after, kPoisoned, "poisoned flow after the reset");
  check_status(bench, fresh_after, kHit, "flow inserted after the reset");

  // Reset again while held write responses fill the buffer and a line write is refused
  bench.dram().config().write_latency = 1500;
  const FlowSpec crowd_anchor = numbered_flow(842000);
  const std::vector<FlowSpec> crowd = same_bits(crowd_anchor, seed, kSetMask, 40, 843000);
  const uint64_t crowd_start = bench.cycle();
  for (size_t i = 0; i < crowd.size(); i++) {
    const uint64_t id = bench.send(crowd[i], kTcpSyn, crowd_start + uint64_t(double(i) * kLineRateCycles));
    plans.by_id[id] = state_plan(770 + uint32_t(i), 20, kWrite, 2);
  }
  const unsigned refused_before = watch.refused[kKindLine];
  bench.run_until([&] { return watch.refused[kKindLine] > refused_before; }, 20000);
  bench.expect(watch.refused[kKindLine] > refused_before, "a line write refused before the second reset");
  bench.reset_in_traffic(4);
  watch.reset_axi();
  bench.dram().config().write_latency = config.dram.write_latency;

  // Offer a poison write and the crowd's packets again from the first cycle after it
  const uint64_t second_end = bench.cycle();
  const size_t poison_count = watch.taken(kKindPoison);
  const Line late_line = poisoned_line(bench, late, 790);
  offer_poison(bench, late_line);
  for (size_t i = 0; i < crowd.size(); i++) {
    plans.by_id[bench.send(crowd[i], kTcpAck, second_end)] = state_plan(800 + uint32_t(i), 20, kWrite, 2);
  }
  while (watch.taken(kKindPoison) == poison_count && bench.cycle() < second_end + 5000) bench.step();
  bench.top()->tb_poison_valid = 0;
  bench.expect(watch.taken(kKindPoison) == poison_count + 1, "poison write taken after the second reset");
  if (watch.taken(kKindPoison) > poison_count) {
    std::printf("    poison write offered from the first cycle after the second reset, taken %llu cycles later\n",
                (unsigned long long)(watch.transfers.back().cycle - second_end));
  }
  if (!bench.drain()) return;
  bench.ref().replace_line(key_of(late), late_line);
  bench.finish_checks(true);
  const uint64_t late_after = bench.send(late, kTcpAck);
  plans.by_id[late_after] = state_plan(830, 20, kRelearn, 1);
  if (!bench.drain()) return;
  check_status(bench, late_after, kPoisoned, "poisoned flow after the second reset");

  // Offer a poison write of a stored key during table initialization
  const Line init_line = poisoned_line(bench, fresh, 750);
  const uint64_t writes_before = watch.writes.size();
  bench.top()->cfg_table_init_start = 1;
  bench.step();
  bench.top()->cfg_table_init_start = 0;
  unsigned wait = 0;
  while (!bench.top()->flk_init_busy && wait++ < 20) bench.step();
  bench.expect(bench.top()->flk_init_busy, "flk_init_busy rose");
  const size_t poison_before = watch.taken(kKindPoison);
  offer_poison(bench, init_line);
  uint64_t busy_end = 0;
  while (bench.cycle() < reset_end + 400000) {
    const bool busy = bench.top()->flk_init_busy;
    bench.step();
    if (busy && watch.taken(kKindPoison) > poison_before) {
      bench.fail("poison write taken during table initialization");
      break;
    }
    if (!busy && !busy_end) busy_end = bench.cycle() - 1;
    if (watch.taken(kKindPoison) > poison_before) break;
  }
  bench.top()->tb_poison_valid = 0;
  bench.expect(watch.taken(kKindPoison) == poison_before + 1, "poison write taken after table initialization");
  if (watch.taken(kKindPoison) > poison_before) {
    kn_cover("poison_write_offered_in_init");
    std::printf("    poison write offered during table initialization, taken %llu cycles after it ended\n",
                (unsigned long long)(watch.transfers.back().cycle - busy_end));
  }
  if (!bench.drain()) return;
  const uint64_t zero_lines = watch.writes.size() - writes_before;
  bench.expect(zero_lines == (1u << config.table.bucket_log2),
               "only the zero lines written: " + std::to_string(zero_lines) + " writes");
  unsigned nonzero = 0;
  for (uint32_t bucket = 0; bucket < (1u << config.table.bucket_log2); bucket++) {
    const Line row = bench.dram().read_line(bench.ref().bucket_address(bucket));
    for (uint8_t byte : row) nonzero += byte != 0;
  }
  bench.expect(nonzero == 0, "every bucket zero after table initialization");
  bench.ref() = FsRef(config.table);

  // Run packets on the empty table
  const uint64_t syn = bench.send(opener, kTcpSyn);
  const uint64_t again = bench.send(fresh, kTcpAck);
  plans.by_id[syn] = state_plan(760, 20, kWrite, 1);
  plans.by_id[again] = state_plan(761, 20, kInsert, 1);
  if (!bench.drain()) return;
  check_status(bench, syn, kNew, "SYN after table initialization");
  check_status(bench, again, kNotFound, "old flow after table initialization");
  bench.finish_checks(true);
}

// A lost tag word of a dirty line found by a scrub read at offsets around the lookup of the
// same flow. The poison write must be sent once, land once, and the flow's packet must see
// POISONED with the written state, while a flow of the same set still hits.
void case_poison_races_lookup(FsBench &bench) {
  BenchConfig config = bench_config(73);
  config.table.bucket_log2 = 14;
  config.cycle_limit = 4000000;
  bench.start(config);
  WritePlans plans;
  plans.install(bench);
  const uint64_t seed = config.table.seed;
  KnRamBackdoor tags(bench.context(), "TOP.kn_fs_tb.u_fsc.u_tags");
  WriteWatch watch(bench);
  const int offsets[] = {-40, -24, -16, -12, -9, -8, -7, -6, -5, -4, -3, -2, 0, 8};
  std::set<uint32_t> sets;
  uint32_t next = 850000;
  unsigned round = 0;
  for (int offset : offsets) {
    FlowSpec flow;
    uint32_t set = 0;
    do {
      flow = numbered_flow(next++);
      set = uint32_t(hash_of(flow, seed)) & kSetMask;
    } while (!sets.insert(set).second);
    const FlowSpec mate = same_bits(flow, seed, kSetMask, 1, 860000 + 100 * round)[0];
    const uint32_t state[4] = {round, 1, 1, 1};
    bench.preload(flow, state, 1, false);
    bench.preload(mate, state, 2, false);
    plans.by_id[bench.send(flow, kTcpAck)] = state_plan(800 + round, 20, kWrite, 1);
    plans.by_id[bench.send(mate, kTcpAck)] = state_plan(820 + round, 20, kDiscard, 2);
    if (!bench.drain()) return;

    // Lose the flow's tag word
    const uint64_t hash = hash_of(flow, seed);
    int way = -1;
    for (unsigned candidate = 0; candidate < 8 && way < 0; candidate++) {
      uint32_t seen = 0;
      for (unsigned bit = 0; bit < 32; bit++) seen |= uint32_t(tags.get(set, candidate * 72 + bit)) << bit;
      if (seen == uint32_t(hash >> 9)) way = int(candidate);
    }
    bench.expect(way >= 0, "flow's line found in its tag row");
    if (way < 0) return;
    tags.flip(set, unsigned(way) * 72 + 4);
    tags.flip(set, unsigned(way) * 72 + 19);
    bench.ref().poison(key_of(flow));
    const int entry = entry_of(bench, flow);

    // Scrub the set and look the flow and its mate up around it
    const auto before = bench.events();
    const size_t transfers_before = watch.transfers.size();
    const uint64_t since = bench.cycle();
    const uint64_t base = bench.cycle() + 4 + uint64_t(std::max(0, -offset));
    const uint64_t packet = bench.send(flow, kTcpAck, base + uint64_t(offset));
    const uint64_t next_packet = bench.send(flow, kTcpAck, base + uint64_t(offset));
    const uint64_t mate_packet = bench.send(mate, kTcpAck, base + uint64_t(offset));
    watch.arm(key_of(flow));
    plans.by_id[packet] = state_plan(840 + round, 20, kRelearn, 3);
    plans.by_id[next_packet] = state_plan(860 + round, 20, kDiscard, 3);
    bench.run_until([&] { return bench.cycle() >= base; }, 1000);
    bench.scrub(set * 8);
    if (!bench.drain()) return;
    const auto after = bench.events();
    const long long lead = (long long)watch.command_cycle - (long long)watch.scrub_cycle;
    std::printf("    round %u: set %u, entry %d, packet sent %d cycles after the scrub offer, lookup %lld cycles after the scrub read\n",
                round, set, entry, offset, lead);
    check_status(bench, packet, kPoisoned, "flow whose tag word was lost");
    check_status(bench, next_packet, kHit, "flow after its relearn");
    check_status(bench, mate_packet, kHit, "flow of the same set");
    const unsigned uncorrected = after[kCounterUncorrected] - before[kCounterUncorrected];
    bench.expect(uncorrected >= 1 && uncorrected <= 2, "tag row counted once for each read that found it, seen " +
                                                           std::to_string(uncorrected));
    unsigned poison_writes = 0;
    for (size_t i = transfers_before; i < watch.transfers.size(); i++) poison_writes += watch.transfers[i].kind == kKindPoison;
    bench.expect(poison_writes == 1, "one poison write sent, seen " + std::to_string(poison_writes));
    if (entry >= 0) {
      bench.expect(watch.entry_writes(uint32_t(entry), since) == 1, "poisoned line written once");
      bench.expect(watch.slot_writes(uint32_t(entry), 0x10, since) >= 1, "poison flag written");
      bool poisoned_on_axi = false;
      for (const DramWrite &write : watch.writes) {
        poisoned_on_axi |= write.cycle >= since && write.address == bench.ref().entry_address(uint32_t(entry)) &&
                           (write.hardware & kHwPoison);
      }
      bench.expect(poisoned_on_axi, "line written with its poison bit");
    }
    if (watch.command_cycle && watch.scrub_cycle) {
      if (lead > 0) kn_cover("scrub_before_lookup");
      if (lead < 0) kn_cover("lookup_before_scrub");
      if (lead >= -2 && lead <= 2) kn_cover("lookup_near_scrub");
    }
    round++;
  }
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_write_cases(std::vector<NamedCase> cases) {
  cases.push_back({"writes_held_responses", case_writes_held_responses});
  cases.push_back({"writes_beside_refused_miss", case_writes_beside_refused_miss});
  cases.push_back({"writes_after_reset", case_writes_after_reset});
  cases.push_back({"poison_races_lookup", case_poison_races_lookup});
  return cases;
}

}  // namespace fs
}  // namespace kn
