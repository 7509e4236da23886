// Data-integrity cases of the system test
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "kn_image.h"
#include "kn_regs.h"
#include "kn_sys_recovery.h"

extern "C" {
extern const kn_entry_fn kn_dispatch_integrity[16];
}

namespace kn {
namespace systb {
namespace recovery {
namespace {

constexpr unsigned kRespSlverr = kn::sys::kRespSlverr;
constexpr unsigned kTtlOffset = 22;
constexpr unsigned kTtlNoMeter = 9;
constexpr unsigned kTtlSixCalls = 6;
constexpr unsigned kTtlMarkFirst = 11;
constexpr unsigned kTtlMarkLast = 12;
constexpr uint32_t kMarkLui = 0x5a5a5037;
constexpr uint32_t kLuiMask = 0xfffff07f;
constexpr unsigned kSpareEngine = 15;
constexpr unsigned kSeqNumbers = 512;
constexpr size_t kLogEntries = 32;
constexpr unsigned kScrubPolls = 400;
constexpr unsigned kScrubPollCycles = 256;

using FlowList = std::vector<std::pair<unsigned, Kind>>;

Frames frames_of(const Pool &pool, const FlowList &list) {
  Frames frames;
  for (const auto &[flow, kind] : list) frames.push_back(pool.frame(flow, kind));
  return frames;
}

FlowList each(const std::vector<unsigned> &flows, Kind kind) {
  FlowList list;
  for (unsigned flow : flows) list.push_back({flow, kind});
  return list;
}

// A copy of an IPv4 frame with another TTL and its header checksum recomputed
std::vector<uint8_t> with_ttl(std::vector<uint8_t> frame, unsigned ttl) {
  const size_t header = 14;
  const size_t length = 4u * (frame[header] & 0xfu);
  frame[kTtlOffset] = uint8_t(ttl);
  frame[header + 10] = 0;
  frame[header + 11] = 0;
  uint32_t sum = 0;
  for (size_t i = 0; i < length; i += 2) sum += uint32_t(frame[header + i]) << 8 | frame[header + i + 1];
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  frame[header + 10] = uint8_t(~sum >> 8);
  frame[header + 11] = uint8_t(~sum);
  return frame;
}

// Valid slots of the flow's bucket in DRAM whose entry line holds the flow's key
unsigned copies_in_dram(Harness &h, const Flow &flow) {
  const uint32_t bucket = flow.bucket(h.run().item().bucket_log2);
  const kn::sys::LineBytes slots = h.bench().dram().read_line(h.model().bucket_address(bucket));
  unsigned copies = 0;
  for (unsigned way = 0; way < kWays; way++) {
    if (!(slots[8 * way + 4] & 1)) continue;
    const kn::sys::LineBytes entry = h.bench().dram().read_line(h.model().entry_address(bucket * kWays + way));
    copies += std::equal(flow.key.begin(), flow.key.end(), entry.begin());
  }
  return copies;
}

void expect_one_copy(Harness &h, const Flow &flow, const std::string &name) {
  for (unsigned i = 0; i < 20000 && !h.bench().dram().idle(); i++) h.bench().tick();
  const unsigned copies = copies_in_dram(h, flow);
  if (copies != 1) h.fail(name + " has " + std::to_string(copies) + " valid entries in its bucket in DRAM");
  else h.note(name + " has one valid entry in its bucket in DRAM");
}

// Token counts of every meter that one flow used, read through the meter window
void compare_meters(Harness &h, const std::string &when) {
  unsigned compared = 0;
  for (unsigned index : h.model().meters_used()) {
    if (h.model().meter_shared(index)) continue;
    kn::sys::MeterReadback seen;
    const kn::MeterState &want = h.model().meters().state(index);
    if (!kn::sys::read_meter(h.bench(), index, &seen)) {
      h.fail("meter " + std::to_string(index) + " not readable");
      continue;
    }
    if (seen.tc != want.tc || seen.te != want.te || seen.last != want.last) {
      char text[192];
      std::snprintf(text, sizeof text, "%s, meter %u: Tc %llu Te %llu last %llu, expected %llu %llu %llu",
                    when.c_str(), index, static_cast<unsigned long long>(seen.tc),
                    static_cast<unsigned long long>(seen.te), static_cast<unsigned long long>(seen.last),
                    static_cast<unsigned long long>(want.tc), static_cast<unsigned long long>(want.te),
                    static_cast<unsigned long long>(want.last));
      h.fail(text);
    }
    compared++;
  }
  h.note(when + ": " + std::to_string(compared) + " meters read back");
}

// imem word of the marker's LUI, fetched only by packets that call the marker
uint32_t mark_word(const Harness &h) {
  for (uint32_t i = 0; i < h.image().imem.size(); i++) {
    if ((h.image().imem[i] & kLuiMask) == kMarkLui) return i;
  }
  return 0;
}

// Corrupt the marker in every engine but the spare one, so a marked packet fails on each engine
// it meets there and finishes on the spare
bool flip_mark(Harness &h) {
  const uint32_t word = mark_word(h);
  if (word == 0) {
    h.fail("no marker in the integrity test program");
    return false;
  }
  for (unsigned engine = 0; engine < kSpareEngine; engine++) {
    auto imem = h.ram("g_engine[" + std::to_string(engine) + "].u_eng.u_imem");
    if (!imem) return false;
    imem->flip(word, 0);
  }
  h.note("marker word " + std::to_string(word) + " flipped in engines 0 to 14");
  return true;
}

// Count the parity events of the reissues into the model, and meter answers beyond the model's
// charged calls: journaled answers and refused calls may count in METER_OPS
void account_reissues(Harness &h, unsigned refused, bool need_parity) {
  const uint32_t failed = h.read(KN_REG_ENG_FAILED);
  const uint32_t parity = h.read(KN_COUNTER_REG(kn::kCntParity));
  char text[96];
  std::snprintf(text, sizeof text, "ENG_FAILED 0x%04x, PARITY %u", failed, parity);
  h.note(text);
  if (need_parity && parity == 0) h.fail("no marked packet met a corrupted engine, so nothing was reissued");
  if (failed & KN_BIT(kSpareEngine)) h.fail("engine 15, which has no error, was quarantined");
  h.run().board().expect_counter(kn::kCntParity, parity);
  for (uint32_t i = 0; i < parity; i++) h.model().count_event(kn::kCntParity);

  unsigned engines = 0;
  for (unsigned engine = 0; engine < 16; engine++) engines += (failed >> engine) & 1;
  const uint32_t seen = h.read(KN_COUNTER_REG(kn::kCntMeterOps));
  const uint64_t charged = h.model().counters()[kn::kCntMeterOps];
  const uint64_t most = refused + uint64_t(engines) * 4 * kMeterCalls;
  if (seen < charged || seen - charged > most) {
    h.fail("METER_OPS is " + std::to_string(seen) + " for " + std::to_string(charged) + " charged calls, beyond " +
           std::to_string(most) + " refused or journaled answers");
    return;
  }
  h.note(std::to_string(seen - charged) + " meter answers counted beyond the charged calls");
  for (uint64_t i = charged; i < seen; i++) h.model().count_event(kn::kCntMeterOps);
  for (const LogEntry &entry : h.pop_log()) {
    if (entry.code() != KN_EV_PARITY) h.fail("unexpected log entry code " + std::to_string(entry.code()));
  }
}

unsigned refused_calls(const kn::RefModel &model) {
  unsigned refused = 0;
  for (const auto &packet : model.packets()) {
    refused += unsigned(std::count(packet.colors.begin(), packet.colors.end(), kn::kMeterRefused));
  }
  return refused;
}

// Write error entries of the log, which holds 32 entries: more events than fit must have set
// the lost-entry cause bit
void expect_write_log(Harness &h, size_t expected) {
  const auto log = h.pop_log();
  size_t writes = 0;
  for (const LogEntry &entry : log) {
    if (entry.code() == KN_EV_AXI_WR_ERR) writes++;
    else if (entry.code() != KN_EV_POISON_WRITE) h.fail("unexpected log entry code " + std::to_string(entry.code()));
  }
  const uint32_t cause = h.read(KN_REG_IRQ_CAUSE);
  const bool lost = cause & KN_BIT(KN_IRQ_LOG_OVERFLOW);
  h.note(std::to_string(writes) + " write errors in " + std::to_string(log.size()) + " log entries" +
         (lost ? ", entries lost to a full log" : ""));
  if (writes > expected || (writes < expected && !(lost && log.size() == kLogEntries))) {
    h.fail(std::to_string(writes) + " write errors logged for " + std::to_string(expected) + " failed writes");
  }
  h.write(KN_REG_IRQ_CAUSE, cause);
}

// An insert retire of a flow that is only in DRAM, its line evicted by sixteen set-mates, acts
// as write: the next packets count on and the bucket holds one entry of the key
bool insert_evicted(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto sets = pool.by_set();
  const auto &set = sets[77];
  const unsigned f = set[0];
  FlowList mates;
  for (size_t i = 1; i < set.size() && mates.size() < 16; i++) mates.push_back({set[i], kAck});
  SysCase item = h.base("int_insert_evicted");
  item.bucket_log2 = 12;
  item.preload = true;
  CaseRun &run = h.begin(item, frames_of(pool, {{f, kAck}, {f, kAck}}));
  run.after_traffic = [&](CaseRun &) {
    for (unsigned round = 0; round < 2; round++) {
      const Frames evict = frames_of(pool, mates);
      h.preload(evict);
      h.send(evict, 0.2);
      h.bench().wait(3000);
      h.note("F evicted by sixteen set-mates, round " + std::to_string(round + 1));
      h.send(frames_of(pool, {{f, kAck}, {f, kAck}}), 0.1);
      expect_one_copy(h, pool.flow(f), "F");
    }
  };
  return h.finish(summary);
}

// An insert retire after LOOKUP_ERROR, of flows that exist in DRAM, acts as discard: one flow's
// bucket read fails and another's entry read
bool insert_lookup_error(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 12;
  const unsigned a = 300;
  unsigned b = 301;
  while (pool.flow(b).bucket(kLog2) == pool.flow(a).bucket(kLog2)) b++;
  const FlowList list = {{a, kAck}, {b, kAck}, {a, kAck}, {b, kAck}, {a, kAck}, {b, kAck}};
  SysCase item = h.base("int_insert_lookup_error");
  item.bucket_log2 = kLog2;
  item.preload = true;
  item.load = 0.02;
  const Frames frames = frames_of(pool, list);
  h.begin(item, frames);

  // Entry lines as the preload places them
  kn::RefModel scratch(kn::sys::case_config(item, frames));
  const uint32_t state[4] = {2, 0, 0, 0};
  for (const auto &frame : frames) scratch.preload(frame, state, 2);
  auto &errors = h.bench().dram().config();
  errors.read_errors_next[scratch.bucket_address(pool.flow(a).bucket(kLog2))].push_back(kRespSlverr);
  const int entry = scratch.find_entry(pool.flow(b).key);
  errors.read_errors_next[scratch.entry_address(uint32_t(entry))].push_back(kRespSlverr);
  h.model().fail_next_lookup(pool.flow(a).key);
  h.model().fail_next_lookup(pool.flow(b).key);
  h.run().after_traffic = [&](CaseRun &) {
    if (h.bench().dram().error_events().size() != 2) {
      h.fail(std::to_string(h.bench().dram().error_events().size()) + " DRAM errors taken, expected 2");
    }
    expect_one_copy(h, pool.flow(a), "the flow of the bucket read error");
    expect_one_copy(h, pool.flow(b), "the flow of the entry read error");
    h.pop_log();
    h.write(KN_REG_IRQ_CAUSE, h.read(KN_REG_IRQ_CAUSE));
  };
  return h.finish(summary);
}

// A full bucket that holds the key: insert retires of its eight flows, found in DRAM and then
// on chip, act as write, and a ninth flow finds the bucket full
bool insert_full_bucket(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 4;
  const auto buckets = pool.by_bucket(kLog2);
  const auto &bucket = buckets[5];
  FlowList list;
  for (unsigned round = 0; round < 2; round++) {
    for (unsigned i = 0; i < kWays; i++) list.push_back({bucket[i], kAck});
  }
  SysCase item = h.base("int_insert_full_bucket");
  item.bucket_log2 = kLog2;
  item.preload = true;
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    const unsigned extra = bucket[kWays];
    h.send(frames_of(pool, {{extra, kSyn}, {extra, kAck}}), 0.05);
    FlowList again;
    for (unsigned i = 0; i < kWays; i++) again.push_back({bucket[i], kAck});
    h.send(frames_of(pool, again), 0.3);
    for (unsigned i = 0; i < kWays; i++) expect_one_copy(h, pool.flow(bucket[i]), "flow " + std::to_string(i));
  };
  return h.finish(summary);
}

// An insert retire of a flow found in DRAM while the eight lock holders of its set hang, so its
// fill finds the set fully pinned and is not installed: the insert still acts as write
bool insert_pinned(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const auto sets = pool.by_set();
  const auto &set = sets[200];
  std::vector<unsigned> pinners;
  unsigned f = pool.flows();
  for (unsigned flow : set) {
    if (flow < pool.base_flows() && pinners.size() < kWays) pinners.push_back(flow);
    else if (flow >= pool.base_flows() && f == pool.flows()) f = flow;
  }
  SysCase item = h.base("int_insert_pinned");
  item.bucket_log2 = 12;
  item.preload = true;
  item.load = 0.05;
  CaseRun &run = h.begin(item, frames_of(pool, each(pinners, kAck)));
  run.after_traffic = [&](CaseRun &) {
    const Frames flow_f = frames_of(pool, {{f, kAck}});
    h.preload(flow_f);
    FlowList phase = each(pinners, kHang);
    phase.push_back({f, kAck});
    phase.push_back({f, kAck});
    const FlowList again = each(pinners, kAck);
    phase.insert(phase.end(), again.begin(), again.end());
    phase.push_back({f, kAck});
    h.send(frames_of(pool, phase), 0.3);
    expect_one_copy(h, pool.flow(f), "F");
    h.pop_log();
    h.write(KN_REG_IRQ_CAUSE, h.read(KN_REG_IRQ_CAUSE));
  };
  return h.finish(summary);
}

// A reissued packet whose failed runs made no meter call, in the context and with the 9-bit
// sequence number of an earlier packet that did: its call is charged, not answered from the
// earlier packet's journal. The flow is on chip and its frames go one at a time, far enough
// apart that each leaves before the next arrives, so that contexts are reused in a short cycle.
bool journal_reuse(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  const unsigned a = 40;
  SysCase item = h.base("int_journal_reuse");
  item.meter = {16, 300, 300, false};
  CaseRun &run = h.begin(item, frames_of(pool, {{a, kSyn}}));
  run.after_traffic = [&](CaseRun &) {
    Frames frames = {pool.frame(a, kAck)};
    const auto quiet = with_ttl(pool.frame(a, kAck), kTtlNoMeter);
    while (frames.size() < kSeqNumbers) frames.push_back(quiet);
    h.send(frames, 0.008);
    compare_meters(h, "after one packet with a meter call and 511 without");
    if (!flip_mark(h)) return;
    const auto marked = with_ttl(pool.frame(a, kAck), kTtlMarkFirst);
    h.send({marked}, 0.008);
    account_reissues(h, refused_calls(h.model()), true);
    compare_meters(h, "after the reissued packet");
  };
  return h.finish(summary);
}

// Six meter calls: the first four are charged, the others answered 3 without a charge, on a
// first run and on a reissue after the calls
bool meter_six_calls(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kFirst = 60;
  constexpr unsigned kFlows = 8;
  FlowList list;
  for (unsigned i = 0; i < kFlows; i++) list.push_back({kFirst + i, kSyn});
  SysCase item = h.base("int_meter_six_calls");
  item.meter = {16, 300, 300, false};
  CaseRun &run = h.begin(item, frames_of(pool, list));
  run.after_traffic = [&](CaseRun &) {
    compare_meters(h, "after the SYNs");
    Frames six;
    for (unsigned round = 0; round < 2; round++) {
      for (unsigned i = 0; i < kFlows; i++) six.push_back(with_ttl(pool.frame(kFirst + i, kAck), kTtlSixCalls));
    }
    h.send(six, 0.1);
    compare_meters(h, "after sixteen packets of six calls");
    if (!flip_mark(h)) return;
    Frames marked;
    for (unsigned i = 0; i < kFlows; i++) marked.push_back(with_ttl(pool.frame(kFirst + i, kAck), kTtlMarkLast));
    h.send(marked, 0.1);
    account_reissues(h, refused_calls(h.model()), true);
    compare_meters(h, "after eight marked packets of six calls");
  };
  return h.finish(summary);
}

// Victims in sets and buckets of their own, each with sixteen set-mates that evict it
struct Victims {
  std::vector<unsigned> flows;
  FlowList mates;
  std::set<unsigned> sets;
};

Victims choose_victims(const Pool &pool, unsigned count, unsigned log2, unsigned first_set) {
  Victims victims;
  const auto sets = pool.by_set();
  std::set<unsigned> buckets;
  for (unsigned set = first_set; set < kSets && victims.flows.size() < count; set++) {
    unsigned victim = pool.flows();
    for (unsigned flow : sets[set]) {
      if (flow < pool.base_flows() && !buckets.count(pool.flow(flow).bucket(log2))) {
        victim = flow;
        break;
      }
    }
    if (victim == pool.flows()) continue;
    unsigned mates = 0;
    for (unsigned flow : sets[set]) {
      if (flow >= pool.base_flows() && mates < 16) {
        victims.mates.push_back({flow, kAck});
        mates++;
      }
    }
    if (mates < 16) continue;
    victims.flows.push_back(victim);
    victims.sets.insert(set);
    buckets.insert(pool.flow(victim).bucket(log2));
  }
  return victims;
}

// Uncorrectable tags of every way of three sets, each way a dirty line, found by three lookups
// back to back at line rate or by one scrub pass at interval 1, which reads the rows of the three
// sets in consecutive visits: every line is written back poisoned, and each flow reads POISONED
// until relearned
bool tag_three_sets(Harness &h, std::string *summary, bool scrub) {
  const Pool &pool = h.pool();
  const auto sets = pool.by_set();
  const unsigned first_set = 120;
  std::vector<unsigned> flows;
  for (unsigned set = first_set; set < first_set + 3; set++) {
    for (unsigned flow : sets[set]) {
      if (flow < pool.base_flows() && flows.size() < kWays * (set - first_set + 1)) flows.push_back(flow);
    }
  }
  if (flows.size() != 3 * kWays) {
    *summary = "sets 120 to 122 do not hold eight pool flows each";
    return false;
  }
  SysCase item = h.base(scrub ? "int_tag_three_sets_scrub" : "int_tag_three_sets");
  CaseRun &run = h.begin(item, frames_of(pool, each(flows, kSyn)));
  auto tags = h.ram("u_fsc.u_tags");
  run.after_traffic = [&](CaseRun &) {
    if (!tags) return;
    if (tags->tile_width() < kWays * kTagCodeword) {
      h.fail("tag row is " + std::to_string(tags->tile_width()) + " bits, not eight 72-bit codewords");
      return;
    }
    h.send(frames_of(pool, each(flows, kAck)), 0.3);
    for (unsigned set = first_set; set < first_set + 3; set++) {
      for (unsigned way = 0; way < kWays; way++) {
        tags->flip(set, way * kTagCodeword + 5);
        tags->flip(set, way * kTagCodeword + 30);
      }
    }
    for (unsigned flow : flows) h.model().poison(pool.flow(flow).key, true);
    h.note("two bits flipped in the tag of every way of sets 120 to 122, 24 dirty lines");
    if (scrub) {
      const uint32_t passes = h.read(KN_COUNTER_REG(KN_CNT_SCRUB_PASSES));
      h.write(KN_REG_SCRUB_CTRL, KN_BIT(KN_SCRUB_CTRL_ENABLE) | 1u);
      bool done = false;
      for (unsigned i = 0; i < kScrubPolls && !done; i++) {
        h.bench().wait(kScrubPollCycles);
        done = h.read(KN_COUNTER_REG(KN_CNT_SCRUB_PASSES)) != passes;
      }
      h.write(KN_REG_SCRUB_CTRL, 1u);
      if (!done) h.fail("no scrub pass ended within " + std::to_string(kScrubPolls * kScrubPollCycles) + " cycles");
      else h.note("one scrub pass at interval 1 ended");
    } else {
      h.send(frames_of(pool, {{flows[0], kAck}, {flows[kWays], kAck}, {flows[2 * kWays], kAck}}), 1.0);
    }
    FlowList relearn = each(flows, kAck);
    const FlowList syns = each(flows, kSyn);
    const FlowList acks = each(flows, kAck);
    relearn.insert(relearn.end(), syns.begin(), syns.end());
    relearn.insert(relearn.end(), acks.begin(), acks.end());
    h.send(frames_of(pool, relearn), 0.1);

    // Each bad tag is found at least once, and may be counted again by later reads
    const uint32_t uncorrected = h.read(KN_COUNTER_REG(kn::kCntEccUncorrected));
    if (uncorrected < 3) h.fail("ECC_UNCORRECTED is " + std::to_string(uncorrected) + " for three sets of bad tags");
    run.board().expect_counter(kn::kCntEccUncorrected, uncorrected);
    const auto log = h.pop_log();
    unsigned events = 0;
    for (const LogEntry &entry : log) {
      if (entry.code() == KN_EV_ECC_UNCORR) events++;
      else if (entry.code() != KN_EV_POISON_WRITE) h.fail("unexpected log entry code " + std::to_string(entry.code()));
    }
    h.note("ECC_UNCORRECTED " + std::to_string(uncorrected) + ", " + std::to_string(events) + " uncorrectable events logged");
    if (events < 3) h.fail(std::to_string(events) + " uncorrectable ECC events logged for three sets of bad tags");
    h.write(KN_REG_IRQ_CAUSE, h.read(KN_REG_IRQ_CAUSE));
  };
  return h.finish(summary);
}

// Wait until the block has taken every armed write error, then poison the victims in the model
bool take_write_errors(Harness &h, const std::vector<unsigned> &flows, const std::set<uint64_t> &lines) {
  std::set<uint64_t> taken;
  for (unsigned i = 0; i < 200000 && taken.size() < lines.size(); i++) {
    h.bench().tick();
    h.collect();
    for (const auto &event : h.bench().dram().error_events()) {
      if (event.write && lines.count(event.address)) taken.insert(event.address);
    }
  }
  h.note(std::to_string(taken.size()) + " of " + std::to_string(lines.size()) + " armed entry line writes failed");
  if (taken.size() != lines.size()) {
    h.fail("not every victim's line was written back, so not every write error was injected");
    return false;
  }
  for (unsigned flow : flows) h.model().poison(h.pool().flow(flow).key, true);
  return true;
}

// 64 flows poisoned through their slots' poison flags after failed write-backs, relearned while
// on chip, then hit once on chip and once more from DRAM after another eviction
bool relearn_64(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 12;
  const Victims victims = choose_victims(pool, 64, kLog2, 8);
  if (victims.flows.size() < 64) {
    *summary = "not enough victims with sets and buckets of their own";
    return false;
  }
  SysCase item = h.base("int_relearn_64");
  item.bucket_log2 = kLog2;
  item.preload = true;
  CaseRun &run = h.begin(item, frames_of(pool, each(victims.flows, kAck)));
  run.after_traffic = [&](CaseRun &) {
    std::set<uint64_t> lines;
    for (unsigned flow : victims.flows) {
      const uint64_t line = h.model().entry_address(uint32_t(h.model().find_entry(pool.flow(flow).key)));
      h.bench().dram().config().write_errors_next[line].push_back(kRespSlverr);
      lines.insert(line);
    }
    const Frames evict = frames_of(pool, victims.mates);
    h.preload(evict);
    h.send(evict, 0.3);
    if (!take_write_errors(h, victims.flows, lines)) return;
    h.bench().wait(3000);
    h.send(frames_of(pool, each(victims.flows, kAck)), 0.1);
    h.note("every victim answered; relearning them");
    h.send(frames_of(pool, each(victims.flows, kSyn)), 0.1);
    h.send(frames_of(pool, each(victims.flows, kAck)), 0.1);
    h.send(evict, 0.3);
    h.bench().wait(3000);
    h.note("victims evicted again; one more packet each from DRAM");
    h.send(frames_of(pool, each(victims.flows, kAck)), 0.1);

    expect_write_log(h, lines.size());
  };
  return h.finish(summary);
}

// Output rate of the MAC frames seen since an index, as a fraction of the rate at which frames
// were offered
double rate_since(Harness &h, size_t first, const Frames &offered, double load) {
  const auto &cycles = h.run().board().mac_cycles();
  const auto starts = kn::sys::pace(offered, load, 0);
  if (cycles.size() < first + 64 || starts.size() < 2) return 0.0;
  const double seen = double(cycles.back() - cycles[first]) / double(cycles.size() - 1 - first);
  const double sent = double(starts.back() - starts.front()) / double(starts.size() - 1);
  return seen > 0.0 ? sent / seen : 0.0;
}

// 100 failed write-backs of distinct flows, and of the poison flags of half of them, among hits
// at line rate: the block keeps the rate, each flow reads POISONED until relearned, and the block
// drains with every free count back at its reset value
bool write_errors_100(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 12;
  constexpr unsigned kHot = 256;
  constexpr double kLineRate = 1.0;
  const Victims victims = choose_victims(pool, 100, kLog2, 0);
  if (victims.flows.size() < 100) {
    *summary = "not enough victims with sets and buckets of their own";
    return false;
  }
  std::vector<unsigned> hot;
  for (unsigned flow = 0; flow < pool.base_flows() && hot.size() < kHot; flow++) {
    if (!victims.sets.count(pool.flow(flow).set())) hot.push_back(flow);
  }
  SysCase item = h.base("int_write_errors_100");
  item.bucket_log2 = kLog2;
  item.preload = true;
  FlowList warm = each(victims.flows, kAck);
  const FlowList hot_acks = each(hot, kAck);
  warm.insert(warm.end(), hot_acks.begin(), hot_acks.end());
  CaseRun &run = h.begin(item, frames_of(pool, warm));
  run.after_traffic = [&](CaseRun &) {
    std::set<uint64_t> lines;
    std::set<uint64_t> flags;
    for (size_t i = 0; i < victims.flows.size(); i++) {
      const int entry = h.model().find_entry(pool.flow(victims.flows[i]).key);
      const uint64_t line = h.model().entry_address(uint32_t(entry));
      h.bench().dram().config().write_errors_next[line].push_back(kRespSlverr);
      lines.insert(line);
      if (i >= victims.flows.size() / 2) {
        const uint64_t bucket = h.model().bucket_address(uint32_t(entry) / kWays);
        h.bench().dram().config().write_errors_next[bucket].push_back(kRespSlverr);
        flags.insert(bucket);
      }
    }

    // Misses that evict the victims, one in four frames, among hits at line rate. Send the hits
    // with the no-meter TTL, because the counting path of 72 instructions holds a thread for
    // about 290 cycles, and 64 threads allow a packet only 247 cycles at the line rate.
    const Frames evict = frames_of(pool, victims.mates);
    h.preload(evict);
    Frames mixed;
    size_t next_hot = 0;
    for (const auto &frame : evict) {
      mixed.push_back(frame);
      for (unsigned k = 0; k < 3; k++) {
        mixed.push_back(with_ttl(pool.frame(hot[next_hot++ % hot.size()], kAck), kTtlNoMeter));
      }
    }
    h.send(mixed, kLineRate);
    if (!take_write_errors(h, victims.flows, lines)) return;
    h.bench().wait(3000);
    unsigned flag_errors = 0;
    for (const auto &event : h.bench().dram().error_events()) flag_errors += event.write && flags.count(event.address);
    for (uint64_t bucket : flags) h.bench().dram().config().write_errors_next.erase(bucket);
    h.note(std::to_string(flag_errors) + " of " + std::to_string(flags.size()) + " armed poison flag writes failed");

    // Hits at line rate again
    Frames hits;
    for (unsigned round = 0; round < 16; round++) {
      for (unsigned flow : hot) hits.push_back(with_ttl(pool.frame(flow, kAck), kTtlNoMeter));
    }
    const size_t first = h.run().board().mac_cycles().size();
    h.send(hits, kLineRate);
    const double rate = rate_since(h, first, hits, kLineRate);
    char text[96];
    std::snprintf(text, sizeof text, "hits after the errors left at %.3f of the offered line rate", rate);
    h.note(text);
    if (rate < 0.95) h.fail("the block is not back at full rate after the write errors");

    // Every victim reads POISONED until its relearn
    h.send(frames_of(pool, each(victims.flows, kAck)), 0.1);
    h.send(frames_of(pool, each(victims.flows, kSyn)), 0.1);
    h.send(frames_of(pool, each(victims.flows, kAck)), 0.1);
    expect_write_log(h, lines.size() + flag_errors);
  };
  return h.finish(summary);
}

bool run_integrity(const Options &options, int argc, char **argv, std::string *summary,
                   bool (*body)(Harness &, std::string *)) {
  Harness h(options, argc, argv);
  h.use_program("integrity", kn_dispatch_integrity);
  if (!h.load_pool(summary)) return false;
  return body(h, summary);
}

ExtraRun integrity_case(const std::string &name, bool (*body)(Harness &, std::string *)) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            return run_integrity(options, argc, argv, summary, body);
          }};
}

const ExtraRunAdder adder({
    integrity_case("int_insert_evicted", insert_evicted),
    integrity_case("int_insert_lookup_error", insert_lookup_error),
    integrity_case("int_insert_full_bucket", insert_full_bucket),
    integrity_case("int_insert_pinned", insert_pinned),
    integrity_case("int_journal_reuse", journal_reuse),
    integrity_case("int_meter_six_calls", meter_six_calls),
    integrity_case("int_tag_three_sets", [](Harness &h, std::string *summary) { return tag_three_sets(h, summary, false); }),
    integrity_case("int_tag_three_sets_scrub", [](Harness &h, std::string *summary) { return tag_three_sets(h, summary, true); }),
    integrity_case("int_relearn_64", relearn_64),
    integrity_case("int_write_errors_100", write_errors_100),
});

}  // namespace
}  // namespace recovery
}  // namespace systb
}  // namespace kn
