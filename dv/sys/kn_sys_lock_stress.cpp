// Lock handoff stress cases of the system test
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <set>

#include "kn_regs.h"
#include "kn_sys_perf.h"
#include "kn_sys_recovery.h"

namespace kn {
namespace systb {
namespace recovery {
namespace {

constexpr unsigned kLockUnit = 3;
constexpr unsigned kThreadUnit = 8;
constexpr unsigned kReadyUnit = 7;
constexpr int kMeetLow = -16;
constexpr int kMeetHigh = 24;
constexpr uint32_t kNeverIdle = 0x7fffffffu;
constexpr unsigned kCntAgeChecks = 26;
constexpr unsigned kCntAgeSkipped = 27;

// A frame and the cycle, counted from the start of its phase, before which it is not sent
struct Timed {
  std::vector<uint8_t> frame;
  uint64_t offset = 0;
};

using Schedule = std::vector<Timed>;

Frames frames_in(const Schedule &schedule) {
  Frames frames;
  for (const Timed &timed : schedule) frames.push_back(timed.frame);
  return frames;
}

// Send a phase no faster than line rate and wait until every output has left
void send_timed(Harness &h, Schedule schedule, const std::string &what) {
  constexpr double kByteNs = 0.08;
  constexpr unsigned kOverhead = 24;
  std::stable_sort(schedule.begin(), schedule.end(),
                   [](const Timed &a, const Timed &b) { return a.offset < b.offset; });
  h.configure_meters(frames_in(schedule));
  const uint64_t base = h.bench().cycle() + 16;
  double wire_free = double(base) * kn::sys::kCycleNs;
  uint64_t last = base;
  for (const Timed &timed : schedule) {
    const double wanted = double(base + timed.offset) * kn::sys::kCycleNs;
    const double start = std::max(wanted, wire_free);
    last = static_cast<uint64_t>(start / kn::sys::kCycleNs + 0.999999);
    h.bench().mac_source().push({timed.frame, 0, false}, last);
    wire_free = start + double(timed.frame.size() + kOverhead) * kByteNs;
  }
  h.note(what + ": " + std::to_string(schedule.size()) + " frames over " + std::to_string(last - base) + " cycles");
  h.settle();
}

// Line-rate offsets for a list of frames, starting at a given cycle
Schedule at_line_rate(const Frames &frames, uint64_t offset) {
  Schedule schedule;
  for (const auto &frame : frames) schedule.push_back({frame, offset});
  return schedule;
}

// Consecutive packets of one flow: cycles from the earlier packet's reorder record to the
// later packet's entry into the dispatcher, from the stage probe. The lock is released a few
// cycles after the record, so small values are the packets whose arrival met the release.
struct Meetings {
  std::map<int, unsigned> histogram;
  unsigned pairs = 0;
  unsigned unmeasured = 0;
};

Meetings measure_meetings(Harness &h, const std::set<Key> &only = {}) {
  Meetings meetings;
  const PerfProbe &probe = PerfProbe::get();
  std::map<Key, uint64_t> previous;
  for (const kn::RefPacket &packet : h.model().packets()) {
    if (!packet.flow_key || (!only.empty() && !only.count(packet.key))) continue;
    auto found = previous.find(packet.key);
    if (found != previous.end()) {
      const PacketStages *earlier = probe.stages(found->second);
      const PacketStages *later = probe.stages(packet.index);
      if (!earlier || !later || !earlier->retire || !later->parsed) {
        meetings.unmeasured++;
      } else {
        meetings.pairs++;
        const int64_t delta = int64_t(later->parsed) - int64_t(earlier->retire);
        if (delta >= kMeetLow && delta <= kMeetHigh) meetings.histogram[int(delta)]++;
      }
    }
    previous[packet.key] = packet.index;
  }
  return meetings;
}

// Print the meeting histogram, and fail when a value of the window was not met often enough
void report_meetings(Harness &h, const Meetings &meetings, int low, int high, unsigned least) {
  std::string line;
  unsigned near = 0;
  for (int delta = kMeetLow; delta <= kMeetHigh; delta++) {
    auto found = meetings.histogram.find(delta);
    const unsigned count = found == meetings.histogram.end() ? 0 : found->second;
    line += " " + std::to_string(delta) + ":" + std::to_string(count);
    if (delta >= low && delta <= high) near += count;
  }
  h.note(std::to_string(meetings.pairs) + " same-flow pairs measured, " + std::to_string(meetings.unmeasured) +
         " not, " + std::to_string(near) + " with the later entry " + std::to_string(low) + " to " +
         std::to_string(high) + " cycles after the earlier record");
  h.note("entry less record, cycles:count" + line);
  if (meetings.pairs == 0) h.fail("the stage probe measured no same-flow pair");
  for (int delta = low; least && delta <= high; delta++) {
    auto found = meetings.histogram.find(delta);
    const unsigned count = found == meetings.histogram.end() ? 0 : found->second;
    if (count < least) {
      h.fail("only " + std::to_string(count) + " same-flow pairs met at " + std::to_string(delta) +
             " cycles, fewer than " + std::to_string(least));
    }
  }
}

// Occupancy peaks, and receive drops, which the model cannot place
void report_units(Harness &h) {
  const uint32_t drops = h.read(KN_COUNTER_REG(kn::kCntRxDropNoCell));
  if (drops) h.fail("receive dropped " + std::to_string(drops) + " frames for lack of a cell, context or queue entry");
  const auto &units = PerfProbe::get().units();
  char text[160];
  std::snprintf(text, sizeof text, "peak lock table %llu, ready list %llu, threads %llu",
                static_cast<unsigned long long>(units[kLockUnit].peak),
                static_cast<unsigned long long>(units[kReadyUnit].peak),
                static_cast<unsigned long long>(units[kThreadUnit].peak));
  h.note(text);
}

// Flows of the base pool in buckets that hold at least count of them, count from each
std::vector<std::vector<unsigned>> bucket_groups(const Pool &pool, unsigned log2, unsigned buckets, unsigned count,
                                                 unsigned first) {
  std::vector<std::vector<unsigned>> groups;
  for (const auto &members : pool.by_bucket(log2)) {
    std::vector<unsigned> group;
    for (unsigned flow : members) {
      if (flow >= first && flow < pool.base_flows() && group.size() < count) group.push_back(flow);
    }
    if (group.size() == count) groups.push_back(group);
    if (groups.size() == buckets) break;
  }
  return groups;
}

// A packet kind of a running flow: mostly plain ACKs, with discard retires, two outputs and
// long frames mixed in
Kind running_kind(std::mt19937_64 &random) {
  const unsigned pick = unsigned(random() % 100);
  if (pick < 76) return kAck;
  if (pick < 86) return kDiscard;
  if (pick < 93) return kTwice;
  return kLong;
}

// Release meets arrival: pairs of one flow whose gap is swept one cycle at a time across the
// whole life of the first packet, so that the second one arrives before, at and after the
// first one's release. The second and third passes add background traffic of other flows.
bool sweep_release(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kFlows = 48;
  constexpr unsigned kBackground = 96;
  constexpr uint64_t kFirstGap = 100;
  constexpr uint64_t kLastGap = 500;
  constexpr uint64_t kTrialSpacing = 200;
  std::mt19937_64 random(0x6c6f636b73776565ull);
  std::vector<unsigned> flows;
  for (unsigned i = 0; i < kFlows; i++) flows.push_back(200 + 7 * i);
  std::vector<unsigned> background;
  for (unsigned i = 0; i < kBackground; i++) background.push_back(1200 + 5 * i);

  // Open every flow with a SYN
  Frames opening;
  for (unsigned flow : flows) opening.push_back(pool.frame(flow, kSyn));
  for (unsigned flow : background) opening.push_back(pool.frame(flow, kSyn));
  SysCase item = h.base("lock_sweep_release");
  item.load = 0.2;
  CaseRun &run = h.begin(item, opening);

  run.after_traffic = [&](CaseRun &) {
    for (unsigned pass = 0; pass < 3; pass++) {
      Schedule schedule;
      unsigned trial = 0;
      for (uint64_t gap = kFirstGap; gap <= kLastGap; gap++, trial++) {
        const unsigned flow = flows[trial % kFlows];
        const uint64_t start = trial * kTrialSpacing;
        const Kind first = random() % 4 == 0 ? kLong : kAck;
        schedule.push_back({pool.frame(flow, first), start});
        schedule.push_back({pool.frame(flow, running_kind(random)), start + gap});
      }
      if (pass > 0) {
        const uint64_t span = trial * kTrialSpacing;
        const uint64_t spread = pass == 1 ? 12 : 4;
        for (uint64_t offset = 0; offset < span; offset += 4 + random() % spread) {
          schedule.push_back({pool.frame(background[random() % kBackground], kAck), offset});
        }
      }
      send_timed(h, schedule, pass ? "sweep with background traffic" : "quiet sweep");
    }
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 2);

    // The swept pairs alone skip some values, because a thread issues once in four cycles
    std::set<Key> swept;
    for (unsigned flow : flows) swept.insert(pool.flow(flow).key);
    h.note("the swept flows alone:");
    report_meetings(h, measure_meetings(h, swept), -4, 12, 0);
  };
  return h.finish(summary);
}

// Insert decision meets arrival: the first packet of a new flow is an ACK, which is inserted at
// retire and releases its lock only once the insert is decided, and a second packet of the
// flow follows 200 to 1,200 cycles later, the gap growing by one cycle a trial. The range
// spans the lookup, the thread and the decision, so some second packets arrive in the cycle
// that the decided insert enters the lock stage.
bool sweep_insert(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr uint64_t kFirstGap = 200;
  constexpr uint64_t kLastGap = 1200;
  constexpr uint64_t kTrialSpacing = 150;
  constexpr unsigned kFirstFlow = 100;
  std::mt19937_64 random(0x6c6f636b696e7331ull);
  SysCase item = h.base("lock_sweep_insert");
  item.bucket_log2 = 12;
  CaseRun &run = h.begin(item, {pool.frame(kFirstFlow - 1, kSyn)});

  run.after_traffic = [&](CaseRun &) {
    Schedule schedule;
    unsigned trial = 0;
    for (uint64_t gap = kFirstGap; gap <= kLastGap; gap++, trial++) {
      const unsigned flow = kFirstFlow + trial;
      const uint64_t start = trial * kTrialSpacing;
      schedule.push_back({pool.frame(flow, kAck), start});
      schedule.push_back({pool.frame(flow, running_kind(random)), start + gap});
    }
    send_timed(h, schedule, "insert sweep");
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 0);
  };
  return h.finish(summary);
}

// Few flows back to back at line rate among hits of many others, in bursts that the block
// drains in between. Each hot flow opens in its own way: preloaded in DRAM, by a SYN that is
// auto-inserted, or by an ACK that is inserted at retire while its followers wait. Only some
// engines stay in service, so the ready list backs up and a handed-on lock waits for a thread.
bool back_to_back(Harness &h, std::string *summary, const std::string &name, bool pressure) {
  const Pool &pool = h.pool();
  constexpr unsigned kHot = 6;
  constexpr unsigned kCold = 128;
  constexpr unsigned kBursts = 4;
  constexpr unsigned kBurstFrames = 200;
  const uint32_t quarantine = pressure ? 0xfffcu : 0xfff0u;
  std::mt19937_64 random(pressure ? 0x627032625f707265ull : 0x627032625f636c65ull);
  std::vector<unsigned> hot;
  for (unsigned i = 0; i < kHot; i++) hot.push_back(300 + 11 * i);
  std::vector<unsigned> cold;
  for (unsigned i = 0; i < kCold; i++) cold.push_back(2000 + 3 * i);

  // The cold flows open with SYNs at a low load
  Frames opening;
  for (unsigned flow : cold) opening.push_back(pool.frame(flow, kSyn));
  SysCase item = h.base(name);
  item.load = 0.2;
  if (pressure) {
    item.mac_stall = 0.4;
    item.mac_burst = 30;
    item.host_stall = 0.3;
    item.dram_jitter = 200;
    item.dram_stall = 0.3;
  }
  CaseRun &run = h.begin(item, opening);

  run.after_traffic = [&](CaseRun &) {
    h.preload({pool.frame(hot[0], kAck), pool.frame(hot[1], kAck)});
    h.write(KN_REG_QUARANTINE, quarantine);
    std::vector<bool> opened(kHot, false);
    for (unsigned burst = 0; burst < kBursts; burst++) {
      Frames frames;
      while (frames.size() < kBurstFrames) {
        if (random() % 3) {
          frames.push_back(pool.frame(cold[random() % kCold], kAck));
          continue;
        }
        const unsigned pick = unsigned(random() % kHot);
        const unsigned length = 1 + unsigned(random() % 12);
        for (unsigned i = 0; i < length && frames.size() < kBurstFrames; i++) {
          Kind kind = running_kind(random);
          if (!opened[pick]) kind = pick >= 4 ? kAck : (pick >= 2 ? kSyn : kind);
          opened[pick] = true;
          frames.push_back(pool.frame(hot[pick], kind));
        }
      }
      send_timed(h, at_line_rate(frames, 0), "burst " + std::to_string(burst + 1));
    }
    h.write(KN_REG_QUARANTINE, 0);
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 0);
  };
  return h.finish(summary);
}

// Inserts on shared buckets: SYN bursts with auto-inserts and ACKs inserted at retire, eight
// flows to a bucket in eight buckets of a 32-bucket table, each first packet followed closely
// by more of its flow. The first round opens six flows of each bucket: two SYNs, three ACKs
// and a SYN that arrives while the three inserts at retire wait for their decisions, so its
// auto-insert can take the lowest slot. The specification leaves that order free, and the
// model accepts one such overtaking SYN per run of inserts, so each bucket has only one. A
// second round adds an ACK and a SYN to each bucket among hits of the first six.
bool insert_buckets(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 5;
  constexpr unsigned kBuckets = 8;
  constexpr unsigned kPerBucket = 8;
  const std::vector<Kind> first_kinds = {kSyn, kSyn, kAck, kAck, kAck, kSyn};
  const std::vector<Kind> second_kinds = {kAck, kSyn};
  std::mt19937_64 random(0x696e736572746275ull);
  const auto groups = bucket_groups(pool, kLog2, kBuckets, kPerBucket, 100);
  if (groups.size() < kBuckets) {
    *summary = "not enough pool flows in shared buckets";
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }

  // One flow of another bucket opens the case
  unsigned outsider = 0;
  for (unsigned flow = 100; flow < pool.base_flows(); flow++) {
    bool used = false;
    for (const auto &group : groups) used |= pool.flow(flow).bucket(kLog2) == pool.flow(group[0]).bucket(kLog2);
    if (!used) {
      outsider = flow;
      break;
    }
  }
  SysCase item = h.base("lock_insert_buckets");
  item.bucket_log2 = kLog2;
  CaseRun &run = h.begin(item, {pool.frame(outsider, kSyn)});

  // First packets of new flows, one of each bucket in turn, each with up to three followers a
  // few frames behind it and with hits of known flows between them
  auto opening_round = [&](size_t first, const std::vector<Kind> &kinds, const std::vector<unsigned> &known) {
    Frames frames;
    std::vector<std::pair<size_t, unsigned>> followers;
    std::vector<size_t> buckets(groups.size());
    for (size_t b = 0; b < buckets.size(); b++) buckets[b] = b;
    for (size_t position = 0; position < kinds.size(); position++) {
      std::shuffle(buckets.begin(), buckets.end(), random);
      for (size_t bucket : buckets) {
        const unsigned flow = groups[bucket][first + position];
        frames.push_back(pool.frame(flow, kinds[position]));
        const unsigned count = unsigned(random() % 4);
        for (unsigned i = 0; i < count; i++) followers.push_back({frames.size() + random() % 6, flow});
        if (!known.empty() && random() % 2) frames.push_back(pool.frame(known[random() % known.size()], kAck));
      }
    }
    std::stable_sort(followers.begin(), followers.end());
    Frames merged;
    size_t next = 0;
    for (size_t i = 0; i <= frames.size(); i++) {
      while (next < followers.size() && followers[next].first <= i) {
        merged.push_back(pool.frame(followers[next].second, running_kind(random)));
        next++;
      }
      if (i < frames.size()) merged.push_back(frames[i]);
    }
    return merged;
  };

  run.after_traffic = [&](CaseRun &) {
    std::vector<unsigned> first;
    std::vector<unsigned> second;
    for (const auto &group : groups) {
      first.insert(first.end(), group.begin(), group.begin() + first_kinds.size());
      second.insert(second.end(), group.begin() + first_kinds.size(), group.end());
    }
    send_timed(h, at_line_rate(opening_round(0, first_kinds, {}), 0), "first insert round");

    // Count the late SYNs whose auto-insert took a lower slot than the model's order gives
    for (unsigned i = 0; i < 20000 && !h.bench().dram().idle(); i++) h.bench().tick();
    unsigned overtaking = 0;
    for (const auto &group : groups) {
      const Flow &late = pool.flow(group[first_kinds.size() - 1]);
      const int entry = h.model().find_entry(late.key);
      const kn::sys::LineBytes slots = h.bench().dram().read_line(h.model().bucket_address(late.bucket(kLog2)));
      for (unsigned way = 0; entry >= 0 && way < kWays; way++) {
        uint64_t slot = 0;
        for (unsigned b = 0; b < 8; b++) slot |= uint64_t(slots[8 * way + b]) << (8 * b);
        if ((slot >> 32 & 1) && uint32_t(slot) == uint32_t(late.hash >> 32) && way < unsigned(entry) % kWays) overtaking++;
      }
    }
    h.note(std::to_string(overtaking) + " of " + std::to_string(groups.size()) +
           " late SYNs took a lower slot than the inserts at retire before them");
    send_timed(h, at_line_rate(opening_round(first_kinds.size(), second_kinds, first), 0), "second insert round");
    h.note(std::to_string(h.model().slot_choices().size()) + " slot orders left open between an auto-insert and inserts at retire");

    // Every flow again, back to back, so each bucket's flows hit while the others retire
    Frames frames;
    std::vector<unsigned> all = first;
    all.insert(all.end(), second.begin(), second.end());
    for (unsigned round = 0; round < 3; round++) {
      std::shuffle(all.begin(), all.end(), random);
      for (unsigned flow : all) frames.push_back(pool.frame(flow, running_kind(random)));
    }
    send_timed(h, at_line_rate(frames, 0), "hits on the full buckets");
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 0);
  };
  return h.finish(summary);
}

// Age checks at interval 1 on flows that keep sending, in a 16-bucket table so that the walk
// comes back to each flow every few thousand cycles. No timeout is reached, so each check
// keeps its flow or is skipped on a held lock, and a packet behind a kept check looks its flow
// up again. Every output is the model's without aging.
bool age_walk(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kLog2 = 4;
  constexpr unsigned kBuckets = 8;
  constexpr unsigned kPerBucket = 3;
  constexpr unsigned kFrames = 1600;
  std::mt19937_64 random(0x61676577616c6b31ull);
  std::vector<unsigned> flows;
  for (const auto &group : bucket_groups(pool, kLog2, kBuckets, kPerBucket, 400)) {
    flows.insert(flows.end(), group.begin(), group.end());
  }
  const unsigned kFlows = unsigned(flows.size());
  if (kFlows < kBuckets * kPerBucket) {
    *summary = "not enough pool flows in shared buckets";
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }
  Frames opening;
  for (unsigned flow : flows) opening.push_back(pool.frame(flow, kAck));
  SysCase item = h.base("lock_age_walk");
  item.bucket_log2 = kLog2;
  item.preload = true;
  CaseRun &run = h.begin(item, opening);

  run.after_traffic = [&](CaseRun &) {
    const uint32_t checks_before = h.read(KN_COUNTER_REG(kCntAgeChecks));
    const uint32_t skipped_before = h.read(KN_COUNTER_REG(kCntAgeSkipped));
    const uint32_t aged_before = h.read(KN_COUNTER_REG(kn::kCntAged));
    for (unsigned c = 0; c < KN_AGE_CLASSES; c++) h.write(KN_AGE_TIMEOUT_REG(c), kNeverIdle);
    h.write(KN_REG_AGE_CTRL, KN_BIT(KN_AGE_CTRL_ENABLE) | 1);

    // Runs of one flow at line rate, and gaps of every length up to 800 cycles
    Schedule schedule;
    uint64_t offset = 0;
    while (schedule.size() < kFrames) {
      const unsigned flow = flows[random() % kFlows];
      const unsigned length = 1 + unsigned(random() % 6);
      for (unsigned i = 0; i < length; i++) schedule.push_back({pool.frame(flow, running_kind(random)), offset});
      const unsigned pick = unsigned(random() % 10);
      offset += pick < 5 ? 0 : (pick < 8 ? random() % 200 : 200 + random() % 600);
    }
    send_timed(h, schedule, "traffic with aging at interval 1");

    // The walk keeps STATUS.DRAINED clear, so aging stops before the final checks
    h.write(KN_REG_AGE_CTRL, 1);
    if (!kn::sys::poll(h.bench(), KN_REG_STATUS, KN_BIT(KN_STATUS_AGE_BUSY), 0, 2000, 8)) {
      h.fail("STATUS.AGE_BUSY still set after aging was disabled");
    }
    const uint32_t checks = h.read(KN_COUNTER_REG(kCntAgeChecks)) - checks_before;
    const uint32_t skipped = h.read(KN_COUNTER_REG(kCntAgeSkipped)) - skipped_before;
    const uint32_t aged = h.read(KN_COUNTER_REG(kn::kCntAged)) - aged_before;
    h.note(std::to_string(checks) + " age checks, " + std::to_string(skipped) + " skipped on a held lock, " +
           std::to_string(aged) + " aged");
    if (checks <= skipped) h.fail("no age check took a flow's lock");
    if (skipped == 0) h.fail("no age check met a held lock");
    if (aged != 0) h.fail("AGED grew by " + std::to_string(aged) + " with no timeout reached");
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 0);
  };
  return h.finish(summary);
}

// A full lock table: one ACK each of 264 flows on chip, back to back at line rate while only
// engine 0 is in service, so the packets wait on the ready list with their locks held and
// almost every context holds a lock of its own. Contexts free as slowly as the four threads
// retire, so the burst stays within the 256 contexts and the eight frames of the descriptor
// queue and no frame is dropped. Its last frames are more packets of its first flows. Then
// every flow again with every engine in service, in runs of one flow at line rate.
bool table_full(Harness &h, std::string *summary) {
  const Pool &pool = h.pool();
  constexpr unsigned kFlows = 264;
  constexpr unsigned kRepeats = 4;
  constexpr uint32_t kEngineZeroOnly = 0xfffeu;
  constexpr unsigned kLeastPeak = 224;
  std::mt19937_64 random(0x66756c6c6c6f636bull);
  std::vector<unsigned> flows;
  for (unsigned i = 0; i < kFlows; i++) flows.push_back(600 + i);
  Frames opening;
  for (unsigned flow : flows) opening.push_back(pool.frame(flow, kSyn));
  SysCase item = h.base("lock_table_full");
  item.bucket_log2 = 12;
  item.load = 0.2;
  CaseRun &run = h.begin(item, opening);

  run.after_traffic = [&](CaseRun &) {
    h.write(KN_REG_QUARANTINE, kEngineZeroOnly);
    Frames burst;
    for (unsigned flow : flows) burst.push_back(pool.frame(flow, kAck));
    for (unsigned i = 0; i < kRepeats; i++) burst.push_back(pool.frame(flows[i], running_kind(random)));
    send_timed(h, at_line_rate(burst, 0), "lock table burst on one engine");
    const uint64_t peak = PerfProbe::get().units()[kLockUnit].peak;
    h.note("lock table peak " + std::to_string(peak) + " of 256 entries");
    if (peak < kLeastPeak) h.fail("the lock table held at most " + std::to_string(peak) + " entries");
    h.write(KN_REG_QUARANTINE, 0);

    Frames frames;
    for (unsigned round = 0; round < 2; round++) {
      std::shuffle(flows.begin(), flows.end(), random);
      for (unsigned flow : flows) {
        const unsigned length = 1 + unsigned(random() % 3);
        for (unsigned i = 0; i < length; i++) frames.push_back(pool.frame(flow, running_kind(random)));
      }
    }
    for (size_t first = 0; first < frames.size(); first += 240) {
      const size_t last = std::min(frames.size(), first + 240);
      send_timed(h, at_line_rate(Frames(frames.begin() + first, frames.begin() + last), 0), "hits");
    }
    report_units(h);
    report_meetings(h, measure_meetings(h), -4, 12, 0);
  };
  return h.finish(summary);
}

ExtraRun stress_case(const std::string &name, const std::function<bool(Harness &, std::string *)> &body) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            Harness h(options, argc, argv);
            if (!h.load_pool(summary)) return false;
            return body(h, summary);
          }};
}

const ExtraRunAdder adder({
    stress_case("lock_sweep_release", sweep_release),
    stress_case("lock_sweep_insert", sweep_insert),
    stress_case("lock_back_to_back",
                [](Harness &h, std::string *summary) { return back_to_back(h, summary, "lock_back_to_back", false); }),
    stress_case("lock_back_to_back_pressure",
                [](Harness &h, std::string *summary) {
                  return back_to_back(h, summary, "lock_back_to_back_pressure", true);
                }),
    stress_case("lock_insert_buckets", insert_buckets),
    stress_case("lock_age_walk", age_walk),
    stress_case("lock_table_full", table_full),
});

}  // namespace
}  // namespace recovery
}  // namespace systb
}  // namespace kn
