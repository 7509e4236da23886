// Age check test cases
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kAgeClass = 5;
constexpr uint32_t kTimeout = 40;

BenchConfig age_config() { return bench_config(31); }

Plan age_plan(uint32_t tag, unsigned delay, unsigned disposition) {
  return state_plan(tag, delay, disposition, kAgeClass);
}

struct AgePlans : PacketPlans {
  AgePlans() : PacketPlans(age_plan(3, 30, kDiscard)) {}
};

// Run one check to its outcome and compare it with the rule's answer
bool run_check(FsBench &bench, const FlowSpec &flow, uint32_t now, unsigned expected, const char *what) {
  bench.age_check(flow, now);
  if (!bench.run_until([&] { return bench.age_checked(); }, 20000)) return false;
  bench.expect(bench.age_result() == int(expected), std::string(what) + ": expected " + age_name(expected) +
                                                         " seen " + age_name(unsigned(bench.age_result())));
  std::printf("    %s: %s at cycle %llu\n", what, age_name(unsigned(bench.age_result())),
              (unsigned long long)bench.age_result_cycle());
  return true;
}

// Bring a flow on chip with one written packet, then let the block drain
uint64_t warm(FsBench &bench, AgePlans &plans, const FlowSpec &flow, uint32_t tag) {
  return send_alone(bench, plans, flow, kTcpAck, age_plan(tag, 20, kWrite));
}

// An idle flow on chip expires and is deleted; the next packet misses and a SYN inserts it
void case_age_expire(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {1, 2, 3, 4};
  const FlowSpec flow = numbered_flow(2100);
  bench.preload(flow, state, kAgeClass, false);
  const uint64_t p1 = warm(bench, plans, flow, 2101);
  check_status(bench, p1, kHit, "warm-up packet");

  // Check at the edge of the timeout first, then past it
  if (!run_check(bench, flow, bench.stamp_now() + kTimeout, kAgeKept, "idle for exactly the timeout")) return;
  if (!run_check(bench, flow, bench.stamp_now() + kTimeout + 1, kAgeExpired, "idle past the timeout")) return;
  if (!bench.drain()) return;
  bench.expect(!bench.ref().exists(key_of(flow)), "expired flow deleted in the reference");

  const uint64_t p2 = bench.send(flow, kTcpAck);
  plans.by_id[p2] = age_plan(2102, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, p2, kNotFound, "packet after the expiry");
  const uint64_t p3 = bench.send(flow, kTcpSyn);
  plans.by_id[p3] = age_plan(2103, 20, kWrite);
  if (!bench.drain()) return;
  check_status(bench, p3, kNew, "SYN after the expiry");
  bench.finish_checks(true);
}

// A flow within its timeout is kept with its stamp and class as they were
void case_age_keep(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {5, 6, 7, 8};
  const FlowSpec flow = numbered_flow(2200);
  bench.preload(flow, state, 2, false);
  warm(bench, plans, flow, 2201);
  const Line before = bench.ref().newest(key_of(flow));
  if (!run_check(bench, flow, bench.stamp_now() + 3, kAgeKept, "recently seen flow")) return;

  // Check a class with a zero timeout too, whose flow expires one stamp after its last packet
  bench.set_age_timeout(kAgeClass, 0);
  if (!run_check(bench, flow, bench.stamp_now(), kAgeKept, "zero timeout, same stamp")) return;
  if (!bench.drain()) return;
  const Line after = bench.ref().newest(key_of(flow));
  bench.expect(before == after, "reference line unchanged by kept checks");

  // The next packet sees the line as it was; the reference compares the stamp, class and state
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint64_t p2 = bench.send(flow, kTcpAck);
  plans.by_id[p2] = age_plan(2202, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, p2, kHit, "packet after the kept checks");
  bench.finish_checks(true);
}

// A check of a flow whose packet holds the lock is skipped, and the packet goes on as usual
void case_age_skip(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, 0);
  const uint32_t state[4] = {9, 10, 11, 12};
  const FlowSpec flow = numbered_flow(2300);
  bench.preload(flow, state, kAgeClass, false);
  const uint64_t p1 = bench.send(flow, kTcpAck);
  plans.by_id[p1] = age_plan(2301, 3000, kWrite);
  if (!bench.run_until([&] { return bench.dispatched(p1); }, 20000)) return;
  if (!run_check(bench, flow, bench.stamp_now() + 1000, kAgeSkipped, "flow whose packet runs")) return;
  bench.expect(!bench.retired(p1), "packet still running when the check was skipped");
  if (!bench.drain()) return;
  check_status(bench, p1, kHit, "packet holding the lock");
  bench.expect(bench.ref().exists(key_of(flow)), "skipped flow still in the table");
  bench.finish_checks(true);
}

// A packet that arrives while the check holds the lock waits and sees the check's outcome
void case_age_waiter(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {13, 14, 15, 16};

  // Variants: kept then HIT, expired then NOT_FOUND, expired then SYN inserted
  struct Variant {
    uint32_t flow;
    uint32_t idle;
    unsigned flags;
    unsigned outcome;
    unsigned status;
    const char *what;
  };
  const Variant variants[] = {
      {2400, 2, kTcpAck, kAgeKept, kHit, "packet behind a kept check"},
      {2401, kTimeout + 5, kTcpAck, kAgeExpired, kNotFound, "packet behind an expiry"},
      {2402, kTimeout + 5, kTcpSyn, kAgeExpired, kNew, "SYN behind an expiry"},
  };
  for (const Variant &variant : variants) {
    const FlowSpec flow = numbered_flow(variant.flow);

    // The flow is only in DRAM, so the check holds the lock for a DRAM read
    bench.preload(flow, state, kAgeClass, false);
    bench.age_check(flow, bench.stamp_now() + variant.idle);
    if (!bench.run_until([&] { return !bench.age_offered(); }, 20000)) return;
    const uint64_t taken = bench.age_taken_cycle();
    const uint64_t id = bench.send(flow, variant.flags);
    plans.by_id[id] = age_plan(variant.flow, 20, kWrite);
    if (!bench.run_until([&] { return bench.age_checked(); }, 20000)) return;
    if (!bench.drain()) return;
    bench.expect(bench.age_result() == int(variant.outcome),
                 std::string(variant.what) + ": check expected " + age_name(variant.outcome) + " seen " +
                     age_name(unsigned(bench.age_result())));
    const BenchPacket &packet = bench.packet(id);
    std::printf("    %s: check taken at %llu, answered at %llu, packet dispatched at %llu\n", variant.what,
                (unsigned long long)taken, (unsigned long long)bench.age_result_cycle(),
                (unsigned long long)packet.dispatch_cycle);
    bench.expect(packet.dispatch_cycle > bench.age_result_cycle(),
                 std::string(variant.what) + ": packet dispatched before the check released the lock");
    check_status(bench, id, variant.status, variant.what);
  }
  bench.finish_checks(true);
}

// A check of a flow only in DRAM, kept and then expired, and a check of an unknown key
void case_age_dram(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {17, 18, 19, 20};
  const FlowSpec flow = numbered_flow(2500);
  bench.preload(flow, state, kAgeClass, false);
  const uint32_t stamp = bench.stamp_now();
  if (!run_check(bench, flow, stamp + kTimeout, kAgeKept, "DRAM flow within the timeout")) return;
  if (!run_check(bench, flow, stamp + kTimeout + 1, kAgeExpired, "DRAM flow past the timeout")) return;
  if (!bench.drain()) return;
  const uint64_t p1 = bench.send(flow, kTcpAck);
  plans.by_id[p1] = age_plan(2501, 20, kDiscard);
  if (!bench.drain()) return;
  check_status(bench, p1, kNotFound, "packet after the DRAM expiry");

  // A key that was never in the table
  if (!run_check(bench, numbered_flow(2510), stamp + 1000, kAgeGone, "unknown key")) return;
  if (!bench.drain()) return;
  bench.finish_checks(true);
}

// A check of a key that shares its lock with a cached flow sees ALIAS and deletes nothing
void case_age_twin(FsBench &bench) {
  const BenchConfig config = age_config();
  bench.start(config);
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {25, 26, 27, 28};
  for (unsigned variant = 0; variant < 2; variant++) {
    const FlowSpec first = numbered_flow(2800 + variant);
    const FlowSpec twin = lock_twin(first, config.table.seed, variant);
    bench.preload(first, state, kAgeClass, false);

    // Variant 0 has the first flow on chip, variant 1 only in DRAM
    if (variant == 0) warm(bench, plans, first, 2810);
    const std::string what = variant ? "lock twin of a DRAM flow" : "lock twin of a cached flow";
    if (!run_check(bench, twin, bench.stamp_now() + 1000, kAgeGone, what.c_str())) return;
    if (!bench.drain()) return;
    const uint64_t id = bench.send(first, kTcpAck);
    plans.by_id[id] = age_plan(2820 + variant, 20, kDiscard);
    if (!bench.drain()) return;
    check_status(bench, id, kHit, "first flow after its twin's check");
  }
  bench.finish_checks(true);
}

// A flow whose packets only retire discard keeps its newest stamp through evictions
void case_age_discard_evicted(FsBench &bench) {
  const BenchConfig config = age_config();
  bench.start(config);
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {29, 30, 31, 32};
  const FlowSpec flow = numbered_flow(2900);
  bench.preload(flow, state, kAgeClass, false);
  const std::vector<FlowSpec> mates = same_bits(flow, config.table.seed, 0x1ff, 12, 7000);

  // Each round sends one discard packet of the flow, then twelve packets of flows of its set
  uint32_t last_stamp = 0;
  for (unsigned round = 0; round < 4; round++) {
    const uint64_t id = bench.send(flow, kTcpAck);
    plans.by_id[id] = age_plan(2901, 20, kDiscard);
    last_stamp = bench.stamp_now();
    if (!bench.drain()) return;
    check_status(bench, id, kHit, "discard packet");
    for (const FlowSpec &mate : mates) {
      const uint64_t other = bench.send(mate, round == 0 ? kTcpSyn : kTcpAck);
      plans.by_id[other] = age_plan(2902, 10, round == 0 ? kInsert : kWrite);
    }
    if (!bench.drain()) return;
  }
  std::printf("    flow last seen at stamp %u, now %u\n", last_stamp, bench.stamp_now());
  if (!run_check(bench, flow, last_stamp + kTimeout, kAgeKept, "discard-only flow at its timeout")) return;
  if (!run_check(bench, flow, last_stamp + kTimeout + 1, kAgeExpired, "discard-only flow past it")) return;
  if (!bench.drain()) return;
  bench.finish_checks(true);
}

// A check queued before the flow's newest packet arrived carries an older stamp than the
// flow's own, on chip and after the line was evicted, and must keep the flow
void case_age_newer_stamp(FsBench &bench) {
  const BenchConfig config = age_config();
  bench.start(config);
  AgePlans plans;
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {33, 34, 35, 36};
  const FlowSpec flow = numbered_flow(3000);
  bench.preload(flow, state, kAgeClass, false);
  const std::vector<FlowSpec> mates = same_bits(flow, config.table.seed, 0x1ff, 12, 7100);

  // Send one discard packet, then check with the stamp just before it
  const uint64_t first = bench.send(flow, kTcpAck);
  plans.by_id[first] = age_plan(3001, 20, kDiscard);
  uint32_t last_stamp = bench.stamp_now();
  if (!bench.drain()) return;
  check_status(bench, first, kHit, "discard packet");
  if (!run_check(bench, flow, last_stamp - 1, kAgeKept, "check one stamp behind a cached flow")) return;

  // Evict the line with writes of twelve set-mates, send again and check behind it
  for (const FlowSpec &mate : mates) {
    const uint64_t other = bench.send(mate, kTcpSyn);
    plans.by_id[other] = age_plan(3002, 10, kInsert);
  }
  if (!bench.drain()) return;
  const uint64_t second = bench.send(flow, kTcpAck);
  plans.by_id[second] = age_plan(3003, 20, kDiscard);
  last_stamp = bench.stamp_now();
  if (!bench.drain()) return;
  check_status(bench, second, kHit, "discard packet after the evictions");
  for (const FlowSpec &mate : mates) {
    const uint64_t other = bench.send(mate, kTcpAck);
    plans.by_id[other] = age_plan(3004, 10, kWrite);
  }
  if (!bench.drain()) return;
  if (!run_check(bench, flow, last_stamp - 1, kAgeKept, "check one stamp behind an evicted flow")) return;
  if (!run_check(bench, flow, last_stamp - kTimeout, kAgeKept, "check a timeout behind an evicted flow")) return;
  if (!run_check(bench, flow, last_stamp + kTimeout + 1, kAgeExpired, "evicted flow past its timeout")) return;
  if (!bench.drain()) return;
  bench.finish_checks(true);
}

// Checks of flows only in DRAM taken in the gaps of traffic on other flows
void case_age_traffic(FsBench &bench) {
  bench.start(age_config());
  AgePlans plans;
  plans.fallback = age_plan(4, 60, kWrite);
  plans.install(bench);
  bench.set_age_timeout(kAgeClass, kTimeout);
  const uint32_t state[4] = {21, 22, 23, 24};
  std::vector<FlowSpec> traffic;
  for (uint32_t n = 0; n < 20; n++) {
    traffic.push_back(numbered_flow(2700 + n));
    bench.preload(traffic.back(), state, 1, false);
  }
  std::vector<FlowSpec> aged;
  for (uint32_t n = 0; n < 16; n++) {
    aged.push_back(numbered_flow(2600 + n));
    bench.preload(aged.back(), state, n % 2 ? kAgeClass : 6, false);
  }
  const uint32_t now = bench.stamp_now() + 100000;
  std::vector<uint64_t> ids;
  for (unsigned i = 0; i < 600; i++) ids.push_back(bench.send(traffic[i % 20], kTcpAck, 3 * i));

  // Odd flows are in the class with the short timeout
  unsigned taken_in_traffic = 0;
  for (uint32_t n = 0; n < 16; n++) {
    bench.age_check(aged[n], now);
    if (!bench.run_until([&] { return bench.age_checked(); }, 20000)) return;
    bench.expect(bench.age_result() == int(n % 2 ? kAgeExpired : kAgeKept),
                 "check " + std::to_string(n) + " in traffic: " + age_name(unsigned(bench.age_result())));
    if (bench.dispatched_count() < ids.size()) taken_in_traffic++;
  }
  std::printf("    %u of 16 checks answered while traffic was dispatched\n", taken_in_traffic);
  bench.expect(taken_in_traffic > 0, "some checks answered during traffic");
  if (!bench.drain()) return;
  for (uint64_t id : ids) check_status(bench, id, kHit, "traffic packet");
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_age_cases(std::vector<NamedCase> cases) {
  cases.push_back({"age_expire", case_age_expire});
  cases.push_back({"age_keep", case_age_keep});
  cases.push_back({"age_skip_locked", case_age_skip});
  cases.push_back({"age_waiter", case_age_waiter});
  cases.push_back({"age_dram_only", case_age_dram});
  cases.push_back({"age_lock_twin", case_age_twin});
  cases.push_back({"age_discard_evicted", case_age_discard_evicted});
  cases.push_back({"age_in_traffic", case_age_traffic});
  cases.push_back({"age_newer_stamp", case_age_newer_stamp});
  return cases;
}

}  // namespace fs
}  // namespace kn
