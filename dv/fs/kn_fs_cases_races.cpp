// Translated-flow race cases
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr uint8_t kReplyMarker = 0x20;
constexpr uint64_t kSetMask = 0x1ff;
constexpr unsigned kForever = 1000000000u;

BenchConfig race_config() { return bench_config(41); }

Plan race_plan(uint32_t tag, unsigned delay, unsigned disposition) { return state_plan(tag, delay, disposition, 3); }

struct RacePlans : PacketPlans {
  RacePlans() : PacketPlans(race_plan(5, 30, kDiscard)) {}
};

// Find the entry line of a preloaded flow through its bucket
uint64_t entry_address(FsBench &bench, const FlowSpec &flow) {
  const int entry = entry_of(bench, flow);
  if (entry < 0) {
    bench.fail("preloaded flow has no slot in its bucket");
    return 0;
  }
  return bench.ref().entry_address(uint32_t(entry));
}

// Turn a preloaded entry into a reply entry, in DRAM and in the reference
void mark_reply(FsBench &bench, const FlowSpec &flow) {
  const uint64_t address = entry_address(bench, flow);
  Line line = bench.dram().read_line(address);
  line[kLineHw] |= kReplyMarker;
  bench.dram().write_line(address, line);
  bench.ref().replace_line(key_of(flow), line);
}

// Check the reply marker in bank word 26 of a dispatch
void marker_seen(FsBench &bench, uint64_t id, const char *what) {
  const BenchPacket &packet = bench.packet(id);
  const bool dispatched = packet.dispatched && packet.status == kHit;
  const bool marked = (packet.bank[26] & kReplyMarker) != 0;
  bench.expect(dispatched && marked, std::string(what) + ": packet " + std::to_string(id) +
                                         " expected HIT with the reply marker, seen " +
                                         (dispatched ? "HIT" : "no HIT") + (marked ? " marked" : " unmarked"));
  std::printf("    %s: %s\n", what, marked ? "marked" : "unmarked");
}

// T-8: a reply entry keeps its marker through the fill, a write retire, a discard,
// an eviction to DRAM and a second fill
void case_t8_reply_marker(FsBench &bench) {
  BenchConfig config = race_config();
  bench.start(config);
  RacePlans plans;
  plans.install(bench);
  const FlowSpec reply = numbered_flow(3100);
  const uint32_t state[4] = {0x31, 0x32, 0x33, 0x34};
  bench.preload(reply, state, 2, false);
  mark_reply(bench, reply);
  const auto family = same_bits(reply, config.table.seed, kSetMask, 8, 31000);
  for (const FlowSpec &flow : family) bench.preload(flow, state, 1, false);

  // Fill from DRAM and write
  const uint64_t fill = bench.send(reply, kTcpAck);
  plans.by_id[fill] = race_plan(3101, 20, kWrite);
  if (!bench.drain()) return;
  marker_seen(bench, fill, "first fill");

  // Read the written line from the cache and discard
  const uint64_t hit = bench.send(reply, kTcpAck);
  plans.by_id[hit] = race_plan(3102, 20, kDiscard);
  if (!bench.drain()) return;
  marker_seen(bench, hit, "after the write retire");

  // Push the dirty line out with eight flows of its set, then fill it again
  for (unsigned round = 0; round < 2; round++) {
    for (unsigned i = 0; i < family.size(); i++) {
      plans.by_id[bench.send(family[i], kTcpAck)] = race_plan(3110 + i, 20, kWrite);
    }
    if (!bench.drain()) return;
  }
  const Line evicted = bench.dram().read_line(entry_address(bench, reply));
  bench.expect(evicted[kLineHw] & kReplyMarker, "evicted entry line keeps the reply marker in DRAM");
  std::printf("    evicted line: hardware byte %02x\n", evicted[kLineHw]);
  const uint64_t refill = bench.send(reply, kTcpAck);
  plans.by_id[refill] = race_plan(3103, 20, kWrite);
  if (!bench.drain()) return;
  marker_seen(bench, refill, "second fill");
  bench.finish_checks(true);
}

// T-8: a reply entry filled into a fully pinned set runs from the fill, its write retire goes
// through the write buffer, and the marker must survive to DRAM and the next fill
void case_t8_reply_marker_pinned(FsBench &bench) {
  BenchConfig config = race_config();
  bench.start(config);
  RacePlans plans;
  plans.install(bench);
  const FlowSpec reply = numbered_flow(3300);
  const uint32_t state[4] = {0x35, 0x36, 0x37, 0x38};
  bench.preload(reply, state, 2, false);
  mark_reply(bench, reply);
  const auto family = same_bits(reply, config.table.seed, kSetMask, 8, 33000);
  for (const FlowSpec &flow : family) bench.preload(flow, state, 1, false);

  // Pin every way of the set with eight flows whose threads do not finish
  std::vector<uint64_t> holders;
  for (unsigned i = 0; i < family.size(); i++) {
    const uint64_t id = bench.send(family[i], kTcpAck);
    plans.by_id[id] = race_plan(3310 + i, kForever, kDiscard);
    holders.push_back(id);
  }
  if (!bench.run_until([&] { return bench.dispatched_count() >= holders.size(); }, 20000)) {
    bench.fail("pinning packets were not dispatched");
    return;
  }

  // Miss into the pinned set and write through the write buffer, then read it back
  const uint64_t miss = bench.send(reply, kTcpAck);
  plans.by_id[miss] = race_plan(3301, 20, kWrite);
  const uint64_t next = bench.send(reply, kTcpAck);
  plans.by_id[next] = race_plan(3302, 20, kDiscard);
  if (!bench.run_until([&] { return bench.retired(next); }, 30000)) {
    bench.fail("packets of the reply entry did not retire beside the pinned set");
    return;
  }
  marker_seen(bench, miss, "fill into the pinned set");
  marker_seen(bench, next, "after the write-through retire");

  // Release the set and read the entry from DRAM once more
  for (uint64_t id : holders) bench.retire_now(id);
  if (!bench.drain()) return;
  const Line written = bench.dram().read_line(entry_address(bench, reply));
  bench.expect(written[kLineHw] & kReplyMarker, "written-through entry line keeps the reply marker in DRAM");
  std::printf("    written-through line: hardware byte %02x\n", written[kLineHw]);
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_race_cases(std::vector<NamedCase> cases) {
  cases.push_back({"t8_reply_marker", case_t8_reply_marker});
  cases.push_back({"t8_reply_marker_pinned", case_t8_reply_marker_pinned});
  return cases;
}

}  // namespace fs
}  // namespace kn
