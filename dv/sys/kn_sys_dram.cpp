// DRAM slave cases of the system test
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

#include "kn_regs.h"
#include "kn_sys_recovery.h"

namespace kn {
namespace systb {
namespace recovery {
namespace {

using kn::sys::ReadOrder;

constexpr unsigned kRespSlverr = kn::sys::kRespSlverr;
constexpr uint64_t kSlotValid = uint64_t{1} << 32;
constexpr uint64_t kSlotPoison = uint64_t{1} << 33;
constexpr unsigned kSlaveReadLatency = 20;

// A flow of the recovery pools or of the DRAM pool, with its SYN and ACK
struct PoolFlow {
  std::vector<uint8_t> syn;
  std::vector<uint8_t> ack;
  Key key{};
  uint64_t hash = 0;
  unsigned set() const { return unsigned(hash & (kSets - 1)); }
  uint32_t bucket(unsigned log2) const { return uint32_t(hash) & ((1u << log2) - 1); }
  uint32_t signature() const { return uint32_t(hash >> 32); }
};

using FlowList = std::vector<const PoolFlow *>;

// Every flow of the recovery pools, then those of the DRAM pool
bool load_flows(const Harness &h, const Options &options, std::vector<PoolFlow> *flows, std::string *summary) {
  const Pool &pool = h.pool();
  for (unsigned index = 0; index < pool.flows(); index++) {
    PoolFlow flow;
    flow.syn = pool.frame(index, kSyn);
    flow.ack = pool.frame(index, kAck);
    flow.key = pool.flow(index).key;
    flow.hash = pool.flow(index).hash;
    flows->push_back(flow);
  }

  std::string error;
  const Frames extra = read_frames(options.cases + "/dram_pool.pcap", &error);
  if (extra.empty() || extra.size() % 2 != 0) {
    *summary = error.empty() ? "dram_pool.pcap holds no whole set of flows" : error;
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }
  const kn::RefModel scratch(kn::sys::case_config(SysCase(), {}));
  for (size_t i = 0; i < extra.size(); i += 2) {
    PoolFlow flow;
    flow.syn = extra[i];
    flow.ack = extra[i + 1];
    if (!scratch.key_of(flow.ack, &flow.key, &flow.hash)) {
      *summary = "DRAM pool flow " + std::to_string(i / 2) + " has no flow key";
      std::printf("  FAIL %s\n", summary->c_str());
      return false;
    }
    flows->push_back(flow);
  }
  return true;
}

// Flows with buckets of their own, taken in pool order from those that pass the filter
FlowList distinct_buckets(const std::vector<PoolFlow> &flows, unsigned log2, size_t count,
                          std::set<uint32_t> *used, const std::function<bool(const PoolFlow &)> &filter) {
  FlowList chosen;
  for (const PoolFlow &flow : flows) {
    if (chosen.size() == count) break;
    if (!filter(flow) || used->count(flow.bucket(log2))) continue;
    used->insert(flow.bucket(log2));
    chosen.push_back(&flow);
  }
  return chosen;
}

Frames syns_of(const FlowList &flows) {
  Frames frames;
  for (const PoolFlow *flow : flows) frames.push_back(flow->syn);
  return frames;
}

Frames acks_of(const FlowList &flows) {
  Frames frames;
  for (const PoolFlow *flow : flows) frames.push_back(flow->ack);
  return frames;
}

// Print what the DRAM slave saw of the reads, and check its own limits
void check_reads(Harness &h, unsigned accept, ReadOrder order) {
  const kn::sys::DramModel &dram = h.bench().dram();
  h.note(std::to_string(dram.reads()) + (dram.reads() == 1 ? " read" : " reads") + ", at most " + std::to_string(dram.max_outstanding_reads()) +
         " held at once, " + std::to_string(dram.reordered_reads()) + " answered out of order, " +
         std::to_string(dram.r_held_behind_ar()) + " cycles with an answer waiting for rready behind a waiting read address");
  if (dram.max_outstanding_reads() > accept) {
    h.fail("the DRAM slave held " + std::to_string(dram.max_outstanding_reads()) + " reads, more than its " +
           std::to_string(accept));
  }
  if (order == ReadOrder::kYoungest && dram.reordered_reads() == 0) h.fail("no read was answered out of order");
}

// Set the slave's read acceptance and order for a case, before it runs
void limit_reads(Harness &h, unsigned accept, ReadOrder order) {
  kn::sys::DramConfig &config = h.bench().dram().config();
  config.read_latency = kSlaveReadLatency;
  config.accept_reads = accept;
  config.read_order = order;
  h.note("DRAM slave accepts " + std::to_string(accept) + (accept == 1 ? " read" : " reads") + " at a time, answered " +
         (order == ReadOrder::kOldest ? "in order" : order == ReadOrder::kYoungest ? "youngest due first" : "in any order") +
         " after " + std::to_string(kSlaveReadLatency) + " cycles");
}

// A slave that holds few reads keeps arready low until it has answered one, and AXI4 lets it
// wait for rready meanwhile, so the master must not hold rready low while its read address
// waits. 16 ACKs of flows that are not on chip arrive back to back, so the block has more
// reads to issue than the slave takes. Every lookup must end NOT_FOUND and the block drain.
bool few_reads(Harness &h, const Options &options, std::string *summary, const std::string &name, unsigned accept,
               ReadOrder order, unsigned jitter) {
  std::vector<PoolFlow> flows;
  if (!load_flows(h, options, &flows, summary)) return false;
  constexpr unsigned kLog2 = 10;
  std::set<uint32_t> used;
  const FlowList chosen = distinct_buckets(flows, kLog2, 16, &used, [](const PoolFlow &) { return true; });

  SysCase item = h.base(name);
  item.bucket_log2 = kLog2;
  item.load = 1.0;
  item.dram_jitter = jitter;
  h.begin(item, acks_of(chosen));
  limit_reads(h, accept, order);
  h.run().after_traffic = [&, accept, order](CaseRun &) { check_reads(h, accept, order); };
  return h.finish(summary);
}

// Pick 17 flows of each of twelve cache sets, each flow in a bucket of its own
constexpr unsigned kSetsUsed = 12;
constexpr unsigned kPerSet = 17;

bool set_flows(const std::vector<PoolFlow> &flows, unsigned log2, FlowList *chosen, std::string *summary) {
  std::set<uint32_t> used;
  for (unsigned set = 0; set < kSetsUsed; set++) {
    const unsigned target = 37 * set + 5;
    const FlowList part = distinct_buckets(flows, log2, kPerSet, &used,
                                           [target](const PoolFlow &flow) { return flow.set() == target; });
    if (part.size() < kPerSet) {
      *summary = "cache set " + std::to_string(target) + " has " + std::to_string(part.size()) +
                 " pool flows with buckets of their own";
      std::printf("  FAIL %s\n", summary->c_str());
      return false;
    }
    chosen->insert(chosen->end(), part.begin(), part.end());
  }
  return true;
}

// The same slave under 200 flows of twelve cache sets, half of them preloaded. The first
// ACK of each flow hits in DRAM or misses and is inserted at retire, and the second misses on
// chip for most flows, because each set holds more flows than ways, and hits in DRAM. A lookup
// takes about two reads and the slave answers at most accept reads per 21 cycles, so both
// rounds are offered below that rate (load and second_load). Faster traffic holds the parser
// back, and receive then drops frames as NO_CELL, which the model cannot predict, so the case
// fails on any such drop.
bool few_reads_heavy(Harness &h, const Options &options, std::string *summary, const std::string &name,
                     unsigned accept, ReadOrder order, unsigned jitter, double load, double second_load) {
  std::vector<PoolFlow> flows;
  if (!load_flows(h, options, &flows, summary)) return false;

  // 16,384 buckets, so the tables are not initialized and the preload stays in DRAM
  constexpr unsigned kLog2 = 14;
  FlowList chosen;
  if (!set_flows(flows, kLog2, &chosen, summary)) return false;
  chosen.resize(200);
  FlowList preloaded;
  for (size_t i = 0; i < chosen.size(); i += 2) preloaded.push_back(chosen[i]);

  SysCase item = h.base(name);
  item.bucket_log2 = kLog2;
  item.load = load;
  item.dram_jitter = jitter;
  h.begin(item, acks_of(chosen));
  limit_reads(h, accept, order);
  h.preload(acks_of(preloaded));
  h.note(std::to_string(preloaded.size()) + " of " + std::to_string(chosen.size()) + " flows preloaded");
  h.run().after_traffic = [&, accept, order, second_load](CaseRun &) {
    h.send(acks_of(chosen), second_load);
    check_reads(h, accept, order);
    const uint32_t drops = h.read(KN_COUNTER_REG(kn::kCntRxDropNoCell));
    if (drops) h.fail("receive dropped " + std::to_string(drops) + " frames as NO_CELL");
  };
  return h.finish(summary);
}

// Wait until DRAM has answered every transfer
void settle_writes(Harness &h) {
  for (unsigned i = 0; i < 40000 && !h.bench().dram().idle(); i++) h.bench().tick();
  if (!h.bench().dram().idle()) h.fail("DRAM transfers still open 40,000 cycles after the traffic");
}

// Refused entry-line writes of inserted flows. DRAM answers DECERR to the first write of each
// entry line, which is the insert's own, and to every write of a line while a refused write
// of it is unanswered, which catches a write-back of a flow evicted soon after its insert.
// The failed insert write is written again and the flow is not poisoned. A failed write-back
// poisons the flow, unless a later write of the line was queued before its response, in which
// case it is dropped. That queueing is not seen at the ports, so a flow with a refused
// write-back may read either HIT or POISONED, while a flow whose only refused write was its
// insert's must read HIT. A poisoned flow has its slot's poison flag written, so the case
// takes the outcome from the flag in DRAM, fails a flag the refused writes do not allow, and
// gives the model the poison of the others. A flow never reads NOT_FOUND, and every bucket
// holds exactly one valid slot with each flow's signature.
//
// A flow's line is dirty only after its retire, well over 100 cycles after its insert's write,
// so the write-back of an evicted flow meets that write only when both wait in the write
// buffer. The held variant keeps awready and wready low from the first SYN for hold cycles, and
// the writes then reach DRAM back to back, each write-back behind its flow's insert.
bool refused_entry_lines(Harness &h, const Options &options, std::string *summary, const std::string &name,
                         uint64_t hold) {
  std::vector<PoolFlow> flows;
  if (!load_flows(h, options, &flows, summary)) return false;

  // Flows of one cache set with buckets of their own: 20 targets, 12 that evict them and 8
  // preloaded ones that push the last lines out at the end
  constexpr unsigned kLog2 = 16;
  constexpr unsigned kTargets = 20;
  constexpr unsigned kOthers = 12;
  constexpr unsigned kSweepers = 8;
  std::map<unsigned, std::set<uint32_t>> set_buckets;
  for (const PoolFlow &flow : flows) set_buckets[flow.set()].insert(flow.bucket(kLog2));
  unsigned set = 0;
  for (const auto &[index, buckets] : set_buckets) {
    if (buckets.size() > set_buckets[set].size()) set = index;
  }
  std::set<uint32_t> used;
  const FlowList group = distinct_buckets(flows, kLog2, kTargets + kOthers + kSweepers, &used,
                                          [set](const PoolFlow &flow) { return flow.set() == set; });
  if (group.size() < kTargets + kOthers + kSweepers) {
    *summary = "cache set " + std::to_string(set) + " has " + std::to_string(group.size()) +
               " pool flows with buckets of their own";
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }
  const FlowList targets(group.begin(), group.begin() + kTargets);
  const FlowList others(group.begin() + kTargets, group.begin() + kTargets + kOthers);
  const FlowList sweepers(group.begin() + kTargets + kOthers, group.end());
  FlowList inserted = targets;
  inserted.insert(inserted.end(), others.begin(), others.end());

  SysCase item = h.base(name);
  item.bucket_log2 = kLog2;
  item.load = 1.0;
  h.begin(item, syns_of(targets));
  kn::sys::DramConfig &config = h.bench().dram().config();
  config.write_latency = 100;
  config.refuse_new_entry_lines = true;
  h.note("cache set " + std::to_string(set) + ", DRAM writes answered after 100 cycles, DECERR on new entry lines");

  // Hold the write channels from the first SYN on
  uint64_t opens = 0;
  bool released = hold == 0;
  h.on_tick = [&, hold]() {
    if (released || h.bench().mac_source().frames_sent() == 0) return;
    if (!opens) {
      opens = h.bench().cycle() + hold;
      h.note("awready and wready held low for " + std::to_string(hold) + " cycles");
    }
    released = h.bench().cycle() >= opens;
    config.aw_stall = config.w_stall = released ? 0.0 : 1.0;
  };

  // Exactly one valid slot of the flow's signature in its bucket, or -1
  auto slot_of = [&](const PoolFlow &flow, const std::string &when) {
    const kn::sys::LineBytes line = h.bench().dram().read_line(h.model().bucket_address(flow.bucket(kLog2)));
    int way = -1;
    unsigned found = 0;
    for (unsigned w = 0; w < 8; w++) {
      uint64_t value = 0;
      for (unsigned b = 0; b < 8; b++) value |= uint64_t(line[8 * w + b]) << (8 * b);
      if ((value & kSlotValid) && uint32_t(value) == flow.signature()) {
        way = int(w);
        found++;
      }
    }
    if (found != 1) {
      h.fail(when + ": bucket " + std::to_string(flow.bucket(kLog2)) + " holds " + std::to_string(found) +
             " valid slots with the signature of one flow");
      return -1;
    }
    return way;
  };

  h.run().after_traffic = [&](CaseRun &) {
    h.send(syns_of(others), 1.0);
    settle_writes(h);
    h.bench().wait(5000);

    // Refused writes of each entry line, by the line's write count
    std::map<uint64_t, std::set<unsigned>> refused;
    for (const auto &event : h.bench().dram().error_events()) {
      if (event.write) refused[event.address].insert(event.line_writes);
    }
    unsigned write_backs = 0;
    unsigned poisoned = 0;
    for (const PoolFlow *flow : inserted) {
      const int way = slot_of(*flow, "after the inserts");
      if (way < 0) continue;
      const uint32_t entry = flow->bucket(kLog2) * 8 + unsigned(way);
      if (int(entry) != h.model().find_entry(flow->key)) {
        h.fail("flow of bucket " + std::to_string(flow->bucket(kLog2)) + " took slot " + std::to_string(way) +
               ", not the lowest free one");
      }
      const std::set<unsigned> &counts = refused[h.model().entry_address(entry)];
      if (!counts.count(1)) {
        h.fail("the first write of the entry line of bucket " + std::to_string(flow->bucket(kLog2)) + " was not refused");
      }
      const bool write_back = !counts.empty() && *counts.rbegin() > 1;
      const kn::sys::LineBytes line = h.bench().dram().read_line(h.model().bucket_address(flow->bucket(kLog2)));
      const bool flag = line[8 * way + 4] & (kSlotPoison >> 32);
      write_backs += write_back;
      if (flag && !write_back) {
        h.fail("the flow of bucket " + std::to_string(flow->bucket(kLog2)) +
               " has its poison flag set, but only its insert's write of the entry line was refused");
      }
      if (flag) {
        h.model().poison(flow->key, true);
        poisoned++;
      }
    }
    h.note(std::to_string(inserted.size()) + " flows inserted, " + std::to_string(write_backs) +
           " with a refused write after the insert's, " + std::to_string(poisoned) + " poisoned");
    if (hold && !write_backs) h.fail("no write of a line met its insert's refused write, so the case missed its situation");

    // Later packets of each flow, a second SYN and one more ACK
    Frames later = acks_of(inserted);
    const Frames again = syns_of(inserted);
    later.insert(later.end(), again.begin(), again.end());
    const Frames last = acks_of(inserted);
    later.insert(later.end(), last.begin(), last.end());
    h.send(later, 0.5);

    // Push the last lines of the set out, so that DRAM holds every flow's newest line
    h.preload(acks_of(sweepers));
    h.send(acks_of(sweepers), 0.5);
    settle_writes(h);
    for (const PoolFlow *flow : inserted) slot_of(*flow, "at the end");
  };
  return h.finish(summary);
}

// Word 2 of a DRAM error's log entry is the line address of the failed transfer, byte address
// bits 37:6. The tables sit above 4 GB with address bits 39 and 38 set, so every bit of the
// word is seen and the two bits above it must be left out.
bool log_line_address(Harness &h, const Options &options, std::string *summary, bool write) {
  std::vector<PoolFlow> flows;
  if (!load_flows(h, options, &flows, summary)) return false;
  constexpr unsigned kLog2 = 10;
  std::set<uint32_t> used;
  const FlowList chosen = distinct_buckets(flows, kLog2, 1, &used, [](const PoolFlow &) { return true; });

  SysCase item = h.base(write ? "dram_log_write_line" : "dram_log_read_line");
  item.bucket_log2 = kLog2;
  item.bucket_base = 0xE480000000ull;
  item.entry_base = 0xDB00000000ull;
  const PoolFlow &flow = *chosen[0];
  h.begin(item, {write ? flow.syn : flow.ack});

  // A zeroed table, so the insert takes slot 0
  uint64_t line = 0;
  kn::sys::DramConfig &config = h.bench().dram().config();
  if (write) {
    line = h.model().entry_address(flow.bucket(kLog2) * 8);
    config.write_errors_next[line].push_back(kRespSlverr);
  } else {
    line = h.model().bucket_address(flow.bucket(kLog2));
    config.read_errors_next[line].push_back(kRespSlverr);
    h.model().fail_next_lookup(flow.key);
  }
  char text[96];
  std::snprintf(text, sizeof text, "SLVERR on the next %s of line 0x%010llx", write ? "write" : "read",
                static_cast<unsigned long long>(line));
  h.note(text);

  h.run().after_traffic = [&, write, line](CaseRun &) {
    h.send({flow.ack}, 0.3);
    const auto &events = h.bench().dram().error_events();
    if (events.size() != 1 || events[0].write != write || events[0].address != line) {
      h.fail(std::to_string(events.size()) + " DRAM error responses taken, expected one on the chosen line");
      return;
    }
    const uint32_t want = uint32_t(events[0].address >> 6);
    const auto log = h.pop_log();
    unsigned entries = 0;
    for (const LogEntry &entry : log) {
      if (entry.code() != (write ? KN_EV_AXI_WR_ERR : KN_EV_AXI_RD_ERR)) {
        h.fail("unexpected log entry code " + std::to_string(entry.code()));
        continue;
      }
      entries++;
      std::snprintf(text, sizeof text, "code %u entry, word 2 0x%08x, line address bits 37:6 0x%08x", entry.code(),
                    entry.word[2], want);
      h.note(text);
      if (entry.word[2] != want) h.fail(std::string("word 2 differs: ") + text);
    }
    if (entries != 1) h.fail(std::to_string(entries) + " DRAM error entries logged, expected 1");
  };
  return h.finish(summary);
}

// Slave and traffic of a read-channel case
struct ReadShape {
  unsigned accept = 0;
  ReadOrder order = ReadOrder::kAny;
  unsigned latency = kSlaveReadLatency;
  unsigned jitter = 0;
  unsigned write_latency = 173;

  // Answer reads only at multiples of this many cycles, every read accepted before then at once
  unsigned release_period = 0;
  double load = 1.0;
  double second_load = 1.0;

  // Offer the second ACK of each flow right behind the first round instead of after the drain
  bool back_to_back = false;

  // Every flow preloaded, and the sets taking turns one flow each, so that in the second round
  // each flow is looked up soon after a set-mate evicts it
  bool evict = false;
  unsigned flows = 200;

  // Transmit backpressure, and a reset of the block and the slave while the first batch of
  // answers streams in, before any packet has retired
  double mac_stall = 0.0;
  unsigned mac_burst = 0;
  bool reset_in_burst = false;

  // First lookups of this many flows spread over the traffic that take SLVERR or DECERR,
  // alternately on the bucket read and on the entry read
  unsigned read_errors = 0;

  // Least of each that the case must reach, or it missed its situation
  unsigned min_batch = 0;
  unsigned min_outstanding = 0;
  unsigned min_run = 0;
  unsigned min_served = 0;
  bool reordered = false;
};

// What the R and AR channels saw, sampled after every clock edge
struct ReadWatch {
  uint64_t taken = 0;
  uint64_t beats = 0;
  unsigned run = 0;
  unsigned longest_run = 0;
  uint64_t offered_not_taken = 0;
  unsigned stall = 0;
  unsigned longest_stall = 0;
  uint64_t largest_batch = 0;
  bool ar_valid = false;
  unsigned ar_id = 0;
  uint64_t ar_addr = 0;
  std::map<uint64_t, unsigned> line_reads;
  unsigned entry_reads_behind_writes = 0;
};

// Bring the block up, offer the frames and reset the block and the slave after the first
// answers of a batch have been taken, while more of the batch wait. No packet has retired by
// then, so DRAM has taken no write and still agrees with the model. Then check the register
// port in the first cycles after reset.
bool reset_in_burst(Harness &h, const Frames &frames, ReadWatch &seen) {
  Bench &bench = h.bench();
  kn::sys::BringUpConfig config;
  config.image = h.image();
  config.table = h.model().config();
  config.table_init = h.model().buckets() <= 4096;
  std::string error;
  auto progress = [&h](const std::string &text) { h.note(text); };
  if (!kn::sys::bring_up(bench, config, progress, &error)) {
    h.fail("bring-up before the reset: " + error);
    return false;
  }
  const auto starts = kn::sys::pace(frames, 1.0, bench.cycle() + 16);
  for (size_t i = 0; i < frames.size(); i++) bench.mac_source().push({frames[i], 0, false}, starts[i]);

  // Wait for a batch, then for some of its answers to be taken
  kn::sys::DramModel &dram = bench.dram();
  const uint64_t limit = bench.cycle() + 20000;
  uint64_t taken_at_batch = 0;
  bool batch = false;
  while (bench.cycle() < limit) {
    bench.tick();
    const uint64_t taken = dram.reads() - dram.outstanding_reads();
    if (!batch && dram.response().r_valid && dram.outstanding_reads() >= 16) {
      batch = true;
      taken_at_batch = taken;
    }
    if (batch && taken >= taken_at_batch + 4 && dram.response().r_valid) break;
  }
  if (bench.cycle() >= limit) {
    h.fail("no batch of 16 answers streamed in before the reset");
    return false;
  }
  h.note("reset with " + std::to_string(bench.mac_source().frames_sent()) + " frames sent and " +
         std::to_string(dram.outstanding_reads()) + " reads unanswered");
  if (dram.writes()) h.fail(std::to_string(dram.writes()) + " DRAM writes before the reset, so the model no longer holds");
  bench.assert_reset();
  bench.wait(kResetCycles);
  bench.release_reset();
  seen = ReadWatch();
  seen.taken = dram.reads();

  // The register port answers right after reset, with receive disabled and every engine
  // quarantined again
  check_after_reset(bench, [&h](const std::string &text) { h.fail(text); });
  kn_cover("reset_in_traffic");
  return true;
}

// Flows of twelve cache sets as in few_reads_heavy with a slave of the given shape, and every
// output, the table in DRAM and the drained counts checked as in every case. A lookup of a
// preloaded flow reads its bucket and then takes its entry line from DRAM or, while the write
// buffer holds a write of that line, from the buffer, so the bucket reads of those flows less
// their entry reads count the lines served from the buffer. The buffer keeps a line until its
// B response and issues no read of it meanwhile, so a read of an entry line that first appears
// on AR while DRAM holds an unanswered write of that line fails the case.
bool shaped_reads(Harness &h, const Options &options, std::string *summary, const std::string &name,
                  const ReadShape &shape) {
  std::vector<PoolFlow> flows;
  if (!load_flows(h, options, &flows, summary)) return false;

  // Pick 17 flows of each of twelve cache sets, each in a bucket of its own
  constexpr unsigned kLog2 = 14;
  FlowList chosen;
  if (!set_flows(flows, kLog2, &chosen, summary)) return false;
  FlowList preloaded;
  if (shape.evict) {
    FlowList turns;
    for (unsigned k = 0; k < kPerSet; k++) {
      for (unsigned set = 0; set < kSetsUsed; set++) turns.push_back(chosen[set * kPerSet + k]);
    }
    turns.resize(std::min<size_t>(shape.flows, turns.size()));
    chosen = turns;
    preloaded = chosen;
  } else {
    chosen.resize(shape.flows);
    for (size_t i = 0; i < chosen.size(); i += 2) preloaded.push_back(chosen[i]);
  }
  Frames first = acks_of(chosen);
  if (shape.back_to_back) {
    const Frames again = acks_of(chosen);
    first.insert(first.end(), again.begin(), again.end());
  }

  // Start the traffic
  SysCase item = h.base(name);
  item.bucket_log2 = kLog2;
  item.load = shape.load;
  item.dram_jitter = shape.jitter;
  item.mac_stall = shape.mac_stall;
  item.mac_burst = shape.mac_burst;
  h.begin(item, first);
  kn::sys::DramModel &dram = h.bench().dram();
  kn::sys::DramConfig &config = dram.config();
  config.read_latency = shape.latency;
  config.accept_reads = shape.accept;
  config.read_order = shape.order;
  config.write_latency = shape.write_latency;
  std::string slave = "DRAM slave holds ";
  slave += shape.accept ? "at most " + std::to_string(shape.accept) : std::string("any number of");
  slave += " reads, answered ";
  slave += shape.order == ReadOrder::kOldest ? "in order" : shape.order == ReadOrder::kYoungest ? "youngest due first" : "in any order";
  if (shape.release_period) slave += " in batches every " + std::to_string(shape.release_period) + " cycles";
  else if (shape.latency == 0 && shape.jitter == 0) slave += " in the cycle after their address";
  else slave += " after " + std::to_string(shape.latency) + " to " + std::to_string(shape.latency + shape.jitter) + " cycles";
  slave += ", writes answered after " + std::to_string(shape.write_latency) + (shape.write_latency == 1 ? " cycle" : " cycles");
  h.note(slave);
  h.preload(acks_of(preloaded));
  h.note(std::to_string(preloaded.size()) + " of " + std::to_string(chosen.size()) + " flows preloaded");

  // Fail the first lookup of every eighth preloaded flow
  std::set<const PoolFlow *> failing;
  for (unsigned i = 0; i < shape.read_errors && 8 * i + 3 < preloaded.size(); i++) {
    const PoolFlow &flow = *preloaded[8 * i + 3];
    failing.insert(&flow);
    const int entry = h.model().find_entry(flow.key);
    const uint64_t line = i % 2 == 0 || entry < 0 ? h.model().bucket_address(flow.bucket(kLog2))
                                                  : h.model().entry_address(uint32_t(entry));
    config.read_errors_next[line].push_back(i % 4 < 2 ? kRespSlverr : kn::sys::kRespDecerr);
    h.model().fail_next_lookup(flow.key);
  }

  // Watch both read channels after every edge
  auto watch = std::make_shared<ReadWatch>();
  const uint64_t entry_base = h.model().entry_address(0);
  const uint64_t entry_end = entry_base + uint64_t(h.model().buckets()) * 8 * 64;
  h.on_tick = [&h, &dram, &config, watch, shape, entry_base, entry_end]() {
    ReadWatch &seen = *watch;
    const uint64_t now = h.bench().cycle();

    // Make every read accepted before the next multiple of the period due at that multiple
    if (shape.release_period) {
      if (now % shape.release_period == 0) seen.largest_batch = std::max<uint64_t>(seen.largest_batch, dram.outstanding_reads());
      config.read_latency = unsigned(shape.release_period - now % shape.release_period);
    }

    // Count R beats taken and offered in the cycle just ended
    const uint64_t taken = dram.reads() - dram.outstanding_reads();
    const bool take = taken != seen.taken;
    seen.taken = taken;
    seen.beats += take;
    seen.run = take ? seen.run + 1 : 0;
    seen.longest_run = std::max(seen.longest_run, seen.run);
    const bool waiting = dram.response().r_valid && !take;
    seen.offered_not_taken += waiting;
    seen.stall = waiting ? seen.stall + 1 : 0;
    seen.longest_stall = std::max(seen.longest_stall, seen.stall);

    // Check each new read address against the open writes of its lines
    const Vkn_top &top = h.bench().top();
    const bool valid = top.m_axi_arvalid;
    const unsigned id = top.m_axi_arid;
    const uint64_t address = top.m_axi_araddr;
    const bool fresh = valid && (!seen.ar_valid || id != seen.ar_id || address != seen.ar_addr);
    seen.ar_valid = valid;
    seen.ar_id = id;
    seen.ar_addr = address;
    if (!fresh) return;
    if (address >= entry_base && address < entry_end && dram.write_open(address)) {
      if (seen.entry_reads_behind_writes++ < 5) {
        char text[120];
        std::snprintf(text, sizeof text, "read of entry line 0x%010llx issued while DRAM holds its unanswered write",
                      static_cast<unsigned long long>(address));
        h.fail(text);
      }
    }
    seen.line_reads[address]++;
  };

  if (shape.reset_in_burst && !reset_in_burst(h, first, *watch)) return h.finish(summary);

  h.run().after_traffic = [&h, &dram, &chosen, &preloaded, &failing, watch, shape](CaseRun &) {
    if (!shape.back_to_back) h.send(acks_of(chosen), shape.second_load);
    settle_writes(h);
    check_reads(h, shape.accept ? shape.accept : 128, shape.order);

    // Count the entry lines of preloaded flows served from the write buffer
    ReadWatch &seen = *watch;
    unsigned bucket_reads = 0;
    unsigned served = 0;
    for (const PoolFlow *flow : preloaded) {
      const int entry = h.model().find_entry(flow->key);
      if (entry < 0 || failing.count(flow)) continue;
      const unsigned buckets = seen.line_reads[h.model().bucket_address(flow->bucket(kLog2))];
      const unsigned entries = seen.line_reads[h.model().entry_address(uint32_t(entry))];
      bucket_reads += buckets;
      served += buckets > entries ? buckets - entries : 0;
    }

    // Report and check what the case reached
    h.note(std::to_string(seen.beats) + " R beats taken, longest run " + std::to_string(seen.longest_run) +
           " in consecutive cycles, " + std::to_string(seen.offered_not_taken) + " cycles with rvalid and no take, longest " +
           std::to_string(seen.longest_stall) + (shape.release_period ? ", largest batch " + std::to_string(seen.largest_batch) : "") +
           ", " + std::to_string(served) + " of " + std::to_string(bucket_reads) +
           " lookups of preloaded flows in DRAM served their entry line from the write buffer");
    if (seen.largest_batch < shape.min_batch) {
      h.fail("largest batch of reads due at once " + std::to_string(seen.largest_batch) + ", below " + std::to_string(shape.min_batch));
    }
    if (dram.max_outstanding_reads() < shape.min_outstanding) {
      h.fail("at most " + std::to_string(dram.max_outstanding_reads()) + " reads held at once, below " +
             std::to_string(shape.min_outstanding));
    }
    if (seen.longest_run < shape.min_run) {
      h.fail("longest run of R beats taken in consecutive cycles " + std::to_string(seen.longest_run) + ", below " +
             std::to_string(shape.min_run));
    }
    if (served < shape.min_served) {
      h.fail(std::to_string(served) + " entry lines served from the write buffer, below " + std::to_string(shape.min_served));
    }
    if (shape.reordered && dram.reordered_reads() == 0) h.fail("no read was answered out of order");

    // Each failed read is logged once
    if (shape.read_errors) {
      unsigned logged = 0;
      for (const LogEntry &entry : h.pop_log()) logged += entry.code() == KN_EV_AXI_RD_ERR;
      const size_t taken = dram.error_events().size();
      h.note(std::to_string(taken) + " read errors taken, " + std::to_string(logged) + " logged");
      if (taken != shape.read_errors || logged != shape.read_errors) {
        h.fail(std::to_string(taken) + " read errors taken and " + std::to_string(logged) + " logged, expected " +
               std::to_string(shape.read_errors));
      }
    }
    const uint32_t drops = h.read(KN_COUNTER_REG(kn::kCntRxDropNoCell));
    if (drops) h.fail("receive dropped " + std::to_string(drops) + " frames as NO_CELL");
  };
  return h.finish(summary);
}

ExtraRun dram_case(const std::string &name, const std::function<bool(Harness &, const Options &, std::string *)> &body) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            Harness h(options, argc, argv);
            if (!h.load_pool(summary)) return false;
            return body(h, options, summary);
          }};
}

ExtraRun reads_case(const std::string &name, unsigned accept, ReadOrder order, unsigned jitter) {
  return dram_case(name, [=](Harness &h, const Options &options, std::string *summary) {
    return few_reads(h, options, summary, name, accept, order, jitter);
  });
}

ExtraRun heavy_case(const std::string &name, unsigned accept, ReadOrder order, unsigned jitter, double load,
                    double second_load) {
  return dram_case(name, [=](Harness &h, const Options &options, std::string *summary) {
    return few_reads_heavy(h, options, summary, name, accept, order, jitter, load, second_load);
  });
}

ExtraRun shaped_case(const std::string &name, const ReadShape &shape) {
  return dram_case(name, [=](Harness &h, const Options &options, std::string *summary) {
    return shaped_reads(h, options, summary, name, shape);
  });
}

// Slaves of the read-channel cases
ReadShape batched_shape() {
  ReadShape shape;
  shape.release_period = 512;
  shape.write_latency = 800;
  shape.evict = true;
  shape.load = shape.second_load = 0.3;
  shape.min_batch = 48;
  shape.min_run = 32;
  shape.min_served = 10;
  shape.reordered = true;
  return shape;
}

ReadShape batched_reset_shape() {
  ReadShape shape = batched_shape();
  shape.reset_in_burst = true;
  return shape;
}

ReadShape batched_backpressure_shape() {
  ReadShape shape = batched_shape();
  shape.mac_stall = 0.5;
  shape.mac_burst = 50;
  return shape;
}

ReadShape batched_errors_shape() {
  ReadShape shape = batched_shape();
  shape.read_errors = 16;
  return shape;
}

ReadShape zero_latency_shape(unsigned accept, ReadOrder order, double load) {
  ReadShape shape;
  shape.accept = accept;
  shape.order = order;
  shape.latency = 0;
  shape.write_latency = 1;
  shape.load = shape.second_load = load;
  shape.back_to_back = true;
  return shape;
}

ReadShape held_full_shape() {
  ReadShape shape;
  shape.accept = 112;
  shape.latency = 400;
  shape.jitter = 400;
  shape.write_latency = 200;
  shape.evict = true;
  shape.flows = 144;
  shape.min_outstanding = 112;
  shape.reordered = true;
  return shape;
}

const ExtraRunAdder adder({
    reads_case("dram_reads_one", 1, ReadOrder::kOldest, 0),
    reads_case("dram_reads_four_in_order", 4, ReadOrder::kOldest, 0),
    reads_case("dram_reads_four_reordered", 4, ReadOrder::kYoungest, 40),
    heavy_case("dram_reads_one_heavy", 1, ReadOrder::kOldest, 0, 0.08, 0.05),
    heavy_case("dram_reads_four_heavy", 4, ReadOrder::kYoungest, 40, 0.15, 0.10),
    shaped_case("dram_reads_batched", batched_shape()),
    shaped_case("dram_reads_batched_reset", batched_reset_shape()),
    shaped_case("dram_reads_batched_backpressure", batched_backpressure_shape()),
    shaped_case("dram_reads_batched_errors", batched_errors_shape()),
    shaped_case("dram_reads_zero_latency", zero_latency_shape(0, ReadOrder::kAny, 1.0)),
    shaped_case("dram_reads_one_zero_latency", zero_latency_shape(1, ReadOrder::kOldest, 0.3)),
    shaped_case("dram_reads_held_full", held_full_shape()),
    dram_case("dram_refused_entry_lines",
              [](Harness &h, const Options &options, std::string *summary) {
                return refused_entry_lines(h, options, summary, "dram_refused_entry_lines", 0);
              }),
    dram_case("dram_refused_entry_lines_held",
              [](Harness &h, const Options &options, std::string *summary) {
                return refused_entry_lines(h, options, summary, "dram_refused_entry_lines_held", 1200);
              }),
    dram_case("dram_log_read_line",
              [](Harness &h, const Options &options, std::string *summary) {
                return log_line_address(h, options, summary, false);
              }),
    dram_case("dram_log_write_line",
              [](Harness &h, const Options &options, std::string *summary) {
                return log_line_address(h, options, summary, true);
              }),
});

// Cover points of the cases above
const struct CoverPoints {
  CoverPoints() {
    KN_COVER_DECLARE("kn_sys_bench", {
        {"dram_reads_one", "dram_read_held_at_limit", "output_status_not_found"},
        {"dram_reads_four_in_order", "dram_read_held_at_limit", "output_status_not_found"},
        {"dram_reads_four_reordered", "dram_read_held_at_limit", "dram_read_reordered"},
        {"dram_reads_one_heavy", "dram_read_held_at_limit", "output_status_hit"},
        {"dram_reads_four_heavy", "dram_read_held_at_limit", "dram_read_reordered", "output_status_hit"},
        {"dram_reads_batched", "dram_read_reordered", "output_status_hit"},
        {"dram_reads_batched_reset", "reset_in_traffic", "dram_read_reordered", "output_status_hit"},
        {"dram_reads_batched_backpressure", "mac_stall", "dram_read_reordered", "output_status_hit"},
        {"dram_reads_batched_errors", "dram_read_slverr", "dram_read_decerr", "log_read_error", "punt_reason_3"},
        {"dram_reads_zero_latency", "output_status_hit", "output_status_not_found"},
        {"dram_reads_one_zero_latency", "dram_read_held_at_limit", "output_status_not_found"},
        {"dram_reads_held_full", "dram_read_held_at_limit", "dram_read_reordered", "output_status_hit"},
        {"dram_refused_entry_lines", "dram_entry_line_first_write_refused"},
        {"dram_refused_entry_lines_held", "dram_entry_line_first_write_refused", "dram_write_behind_refused_write",
         "output_status_poisoned"},
        {"dram_log_read_line", "dram_read_slverr", "log_read_error"},
        {"dram_log_write_line", "dram_write_slverr", "log_write_error"},
    });
  }
} cover_points;

}  // namespace
}  // namespace recovery
}  // namespace systb
}  // namespace kn
