// Partner command test cases
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "kn_fs_bench.h"

namespace kn {
namespace fs {

struct NamedCase {
  const char *name;
  void (*run)(FsBench &bench);
};

namespace {

constexpr unsigned kOwnClass = 3;
constexpr unsigned kPairClass = 6;
constexpr uint32_t kResultNat = 1u | 1u << 10 | 1u << 12;

BenchConfig partner_config() {
  BenchConfig config;
  config.table.seed = 0x5eed0000feedbeefull;
  config.table.bucket_log2 = 12;
  config.table.auto_insert = true;
  config.dram.read_latency = 173;
  config.dram.write_latency = 173;
  config.dram.seed = 41;
  return config;
}

// The original direction of connection n and its reply after source translation
FlowSpec original_flow(uint32_t n) {
  FlowSpec flow;
  flow.src = 0x0a000000 + n;
  flow.dst = 0xc0a80001;
  flow.sport = uint16_t(1024 + n);
  flow.dport = 80;
  return flow;
}

uint32_t translated_address(uint32_t n) { return 0xac100000 + (n & 0xffff); }
uint16_t translated_port(uint32_t n) { return uint16_t(40000 + n); }

FlowSpec reply_flow(uint32_t n) {
  const FlowSpec original = original_flow(n);
  FlowSpec flow;
  flow.src = original.dst;
  flow.dst = translated_address(n);
  flow.sport = original.dport;
  flow.dport = translated_port(n);
  return flow;
}

// Bank word 8 holds the new IPv4 source address as a byte string, first byte lowest
uint32_t address_word(uint32_t address) {
  return (address >> 24 & 0xff) | (address >> 16 & 0xff) << 8 | (address >> 8 & 0xff) << 16 |
         (address & 0xff) << 24;
}

Plan own_plan(uint32_t tag, unsigned disposition) {
  Plan plan;
  plan.delay = 30;
  plan.disposition = disposition;
  plan.age_class = kOwnClass;
  for (unsigned i = 0; i < 4; i++) plan.state[i] = tag * 16 + i;
  return plan;
}

// A retire of connection n that translates its source and carries a partner command
Plan nat_plan(uint32_t n, uint32_t tag, unsigned disposition, unsigned command) {
  Plan plan = own_plan(tag, disposition);
  plan.results = 1;
  plan.result[0] = kResultNat;
  plan.edits_given = true;
  for (unsigned i = 0; i < 9; i++) plan.edit[i] = 0x5a5a0000u + i;
  plan.edit[0] = address_word(translated_address(n));
  plan.edit[8] = translated_port(n) | 0xbeefu << 16;
  plan.partner = command;
  plan.partner_class = kPairClass;
  for (unsigned i = 0; i < 4; i++) plan.partner_state[i] = 0x70000000u + tag * 16 + i;
  return plan;
}

struct PartnerPlans {
  std::map<uint64_t, Plan> by_id;
  Plan fallback = own_plan(1, kDiscard);

  void install(FsBench &bench) {
    bench.set_policy([this](const BenchPacket &packet, std::mt19937_64 &) {
      auto found = by_id.find(packet.id);
      return found == by_id.end() ? fallback : found->second;
    });
  }
};

void status_is(FsBench &bench, uint64_t id, unsigned status, const char *what) {
  const BenchPacket &packet = bench.packet(id);
  bench.expect(packet.dispatched && packet.status == status,
               std::string(what) + ": packet " + std::to_string(id) + " expected " + status_name(status) +
                   " seen " + (packet.dispatched ? status_name(packet.status) : "no dispatch"));
}

// Check the reference's decision for the partner command of a packet
void partner_is(FsBench &bench, uint64_t id, bool failed, const char *what) {
  for (const BenchPartner &made : bench.partners()) {
    if (made.id != id) continue;
    std::printf("    packet %llu partner command: %s\n", (unsigned long long)id, made.outcome.what);
    bench.expect(made.outcome.failed == failed, std::string(what) + ": partner command " +
                                                    (made.outcome.failed ? "failed" : "succeeded") + " (" +
                                                    made.outcome.what + ")");
    return;
  }
  bench.fail(std::string(what) + ": packet " + std::to_string(id) + " made no partner command");
}

void reply_marker_is(FsBench &bench, uint64_t id, bool reply, const char *what) {
  const BenchPacket &packet = bench.packet(id);
  const bool seen = packet.bank[26] & kHwReply;
  bench.expect(seen == reply, std::string(what) + ": packet " + std::to_string(id) + " reply marker " +
                                  (seen ? "set" : "clear"));
}

// Send one packet and let the block drain
uint64_t send_one(FsBench &bench, PartnerPlans &plans, const FlowSpec &flow, unsigned flags, const Plan &plan) {
  const uint64_t id = bench.send(flow, flags);
  plans.by_id[id] = plan;
  bench.drain();
  return id;
}

// A pair into an empty bucket inserts the reply entry, and replies then find it
void case_pair_empty(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {1, 2, 3, 4};
  bench.preload(original_flow(1), state, kOwnClass, false);
  const uint64_t p1 = send_one(bench, plans, original_flow(1), kTcpAck, nat_plan(1, 11, kWrite, kPartnerPair));
  status_is(bench, p1, kHit, "original packet");
  partner_is(bench, p1, false, "pair into an empty bucket");
  bench.expect(bench.ref().exists(key_of(reply_flow(1))), "reply entry exists in the reference");

  const uint64_t r1 = send_one(bench, plans, reply_flow(1), kTcpAck, own_plan(12, kWrite));
  status_is(bench, r1, kHit, "first reply");
  reply_marker_is(bench, r1, true, "first reply");
  const uint64_t r2 = send_one(bench, plans, reply_flow(1), kTcpAck, own_plan(13, kDiscard));
  status_is(bench, r2, kHit, "second reply from the cache");
  reply_marker_is(bench, r2, true, "second reply from the cache");
  const uint64_t p2 = send_one(bench, plans, original_flow(1), kTcpAck, own_plan(14, kDiscard));
  reply_marker_is(bench, p2, false, "original packet after the pair");
  bench.finish_checks(true);
}

// A pair replaces an existing reply entry of its key
void case_pair_replace(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {5, 6, 7, 8};
  const uint32_t stale[4] = {0xdead0001, 0xdead0002, 0xdead0003, 0xdead0004};
  bench.preload(original_flow(2), state, kOwnClass, false);
  bench.preload(reply_flow(2), stale, 1, false, true);
  const uint64_t p1 = send_one(bench, plans, original_flow(2), kTcpAck, nat_plan(2, 21, kWrite, kPartnerPair));
  partner_is(bench, p1, false, "pair over a stale reply entry");
  const uint64_t r1 = send_one(bench, plans, reply_flow(2), kTcpAck, own_plan(22, kDiscard));
  status_is(bench, r1, kHit, "reply after the replacement");
  reply_marker_is(bench, r1, true, "reply after the replacement");
  bench.expect(bench.packet(r1).bank[28] == 0x70000000u + 21 * 16, "reply sees the pair's state words");

  // Pair again while the reply entry is on chip
  const uint64_t p2 = send_one(bench, plans, original_flow(2), kTcpAck, nat_plan(2, 23, kWrite, kPartnerPair));
  partner_is(bench, p2, false, "pair over a cached reply entry");
  const uint64_t r2 = send_one(bench, plans, reply_flow(2), kTcpAck, own_plan(24, kDiscard));
  status_is(bench, r2, kHit, "reply after the second pair");
  bench.finish_checks(true);
}

// A pair whose bucket is full fails, is counted and logged, and changes nothing
void case_pair_full(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {9, 10, 11, 12};
  bench.preload(original_flow(3), state, kOwnClass, false);
  const BenchConfig config = partner_config();
  const std::vector<FlowSpec> fillers =
      same_bits(reply_flow(3), config.table.seed, (1ull << config.table.bucket_log2) - 1, 8, 500000);
  for (const FlowSpec &filler : fillers) bench.preload(filler, state, 1, false);
  const uint64_t p1 = send_one(bench, plans, original_flow(3), kTcpAck, nat_plan(3, 31, kWrite, kPartnerPair));
  partner_is(bench, p1, true, "pair into a full bucket");
  bench.expect(bench.pair_failed_events() == 1, "PAIR_FAILED counted once");
  const uint64_t r1 = send_one(bench, plans, reply_flow(3), kTcpAck, own_plan(32, kDiscard));
  status_is(bench, r1, kNotFound, "reply after the failed pair");
  bench.finish_checks(true);
}

// A pair into the one bucket that its own SYN has just filled, then a reply
void case_pair_own_full(FsBench &bench) {
  BenchConfig config = partner_config();
  config.table.bucket_log2 = 0;
  bench.start(config);
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {9, 10, 11, 12};
  const std::vector<FlowSpec> fillers =
      same_bits(reply_flow(5), config.table.seed, (1ull << config.table.bucket_log2) - 1, 8, 510000);
  for (unsigned i = 0; i < 7; i++) bench.preload(fillers[i], state, 1, false);
  const uint64_t p1 = send_one(bench, plans, original_flow(5), kTcpSyn, nat_plan(5, 51, kWrite, kPartnerPair));
  partner_is(bench, p1, true, "pair into a full bucket");
  const uint64_t r1 = send_one(bench, plans, reply_flow(5), kTcpAck, own_plan(52, kDiscard));
  status_is(bench, r1, kNotFound, "reply after the failed pair");
  bench.finish_checks(true);
}

// Three SYNs at once fill the one bucket with their own entries and pairs, so the last insert
// decided finds it full, and every reply goes through. The replies follow at once, or just
// after their SYNs retire, and the SYNs are auto-inserted or inserted at retire.
void case_pair_race_full(FsBench &bench) {
  for (unsigned variant = 0; variant < 4; variant++) {
    BenchConfig config = partner_config();
    config.table.bucket_log2 = 0;
    config.table.auto_insert = variant < 2;
    std::printf("    variant %u\n", variant);
    bench.start(config);
    PartnerPlans plans;
    plans.install(bench);
    const uint32_t state[4] = {9, 10, 11, 12};
    const std::vector<FlowSpec> fillers = same_bits(reply_flow(6), config.table.seed, 0, 3, 530000);
    for (const FlowSpec &filler : fillers) bench.preload(filler, state, 1, false);

    // Send the SYNs back to back, then one reply each
    std::vector<uint64_t> ids;
    for (uint32_t n = 6; n < 9; n++) {
      const uint64_t id = bench.send(original_flow(n), kTcpSyn);
      plans.by_id[id] = nat_plan(n, 60 + n, variant < 2 ? kWrite : kInsert, kPartnerPair);
      ids.push_back(id);
    }
    for (uint32_t n = 6; n < 9; n++) {
      uint64_t at = 0;
      if (variant % 2) {
        const uint64_t syn = ids[n - 6];
        if (!bench.run_until([&] { return bench.dispatched(syn); }, 20000)) return;
        at = bench.packet(syn).dispatch_cycle + 60;
      }
      const uint64_t id = bench.send(reply_flow(n), kTcpAck, at);
      plans.by_id[id] = own_plan(70 + n, kWrite);
      ids.push_back(id);
    }
    if (!bench.drain()) return;
    for (uint64_t id : ids) bench.expect(bench.packet(id).dispatched, "packet " + std::to_string(id) + " dispatched");
    bench.expect(bench.pair_failed_events() == 1, "PAIR_FAILED " + std::to_string(bench.pair_failed_events()));
    bench.finish_checks(true);
  }
}

// A pair onto an original-direction entry fails and leaves the entry as it was
void case_pair_original(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {13, 14, 15, 16};
  const uint32_t other[4] = {0x0bad0001, 0x0bad0002, 0x0bad0003, 0x0bad0004};
  bench.preload(original_flow(4), state, kOwnClass, false);
  bench.preload(reply_flow(4), other, 2, false);
  const uint64_t p1 = send_one(bench, plans, original_flow(4), kTcpAck, nat_plan(4, 41, kWrite, kPartnerPair));
  partner_is(bench, p1, true, "pair onto an original entry");
  const uint64_t r1 = send_one(bench, plans, reply_flow(4), kTcpAck, own_plan(42, kDiscard));
  status_is(bench, r1, kHit, "packet of the original entry");
  reply_marker_is(bench, r1, false, "packet of the original entry");
  bench.expect(bench.packet(r1).bank[28] == other[0], "original entry keeps its state");
  bench.finish_checks(true);
}

// Unpair deletes a reply entry, and leaves an entry whose marker equals its own flow's
void case_unpair(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {17, 18, 19, 20};
  bench.preload(original_flow(5), state, kOwnClass, false);
  bench.preload(reply_flow(5), state, kPairClass, false, true);
  bench.preload(original_flow(6), state, kOwnClass, false);
  bench.preload(reply_flow(6), state, kPairClass, false);
  const uint64_t p1 = send_one(bench, plans, original_flow(5), kTcpAck | kTcpFin, nat_plan(5, 51, kDelete, kPartnerUnpair));
  partner_is(bench, p1, false, "unpair of a reply entry");
  bench.expect(!bench.ref().exists(key_of(reply_flow(5))), "reply entry deleted in the reference");
  const uint64_t r1 = send_one(bench, plans, reply_flow(5), kTcpAck, own_plan(52, kDiscard));
  status_is(bench, r1, kNotFound, "reply after the unpair");
  const uint64_t p2 = send_one(bench, plans, original_flow(6), kTcpAck, nat_plan(6, 53, kWrite, kPartnerUnpair));
  partner_is(bench, p2, false, "unpair of an entry with the same marker");
  const uint64_t r2 = send_one(bench, plans, reply_flow(6), kTcpAck, own_plan(54, kDiscard));
  status_is(bench, r2, kHit, "entry with the same marker kept");
  bench.expect(bench.pair_failed_events() == 0, "unpair counts no failure");
  bench.finish_checks(true);
}

// A reply arriving right after the pairing packet left queues behind the command
void case_after_record(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {21, 22, 23, 24};
  for (uint32_t n = 7; n < 11; n++) bench.preload(original_flow(n), state, kOwnClass, false);
  for (uint32_t n = 7; n < 11; n++) {
    const uint64_t p = bench.send(original_flow(n), kTcpAck);
    plans.by_id[p] = nat_plan(n, 60 + n, kWrite, kPartnerPair);
    if (!bench.run_until([&] { return bench.packet(p).recorded; }, 20000)) return;
    const uint64_t r = bench.send(reply_flow(n), kTcpAck);
    plans.by_id[r] = own_plan(70 + n, kWrite);
    if (!bench.drain()) return;
    partner_is(bench, p, false, "pair ahead of its reply");
    status_is(bench, r, kHit, "reply sent right after the record");
    reply_marker_is(bench, r, true, "reply sent right after the record");
  }
  bench.finish_checks(true);
}

// A relearn carries a pair that replaces a poisoned reply entry
void case_relearn_pair(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {25, 26, 27, 28};
  bench.preload(original_flow(12), state, kOwnClass, true);
  bench.preload(reply_flow(12), state, kPairClass, true, true);
  const uint64_t p1 = send_one(bench, plans, original_flow(12), kTcpAck, nat_plan(12, 81, kRelearn, kPartnerPair));
  status_is(bench, p1, kPoisoned, "poisoned original");
  partner_is(bench, p1, false, "pair over a poisoned reply entry");
  const uint64_t r1 = send_one(bench, plans, reply_flow(12), kTcpAck, own_plan(82, kDiscard));
  status_is(bench, r1, kHit, "reply after the relearn");
  const uint64_t p2 = send_one(bench, plans, original_flow(12), kTcpAck, own_plan(83, kDiscard));
  status_is(bench, p2, kHit, "original after the relearn");
  bench.finish_checks(true);
}

// A reissued packet makes its command once, at its own retire; a killed packet makes none
void case_reissue_kill(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {29, 30, 31, 32};
  bench.preload(original_flow(13), state, kOwnClass, false);
  bench.preload(original_flow(14), state, kOwnClass, false);
  Plan reissued = nat_plan(13, 91, kWrite, kPartnerPair);
  reissued.fault = kFaultParity;
  const uint64_t p1 = send_one(bench, plans, original_flow(13), kTcpAck, reissued);
  bench.expect(bench.packet(p1).runs == 2, "packet ran twice");
  partner_is(bench, p1, false, "pair of a reissued packet");
  const uint64_t r1 = send_one(bench, plans, reply_flow(13), kTcpAck, own_plan(92, kDiscard));
  status_is(bench, r1, kHit, "reply after the reissued pair");

  Plan killed = nat_plan(14, 93, kWrite, kPartnerPair);
  killed.fault = 1;
  send_one(bench, plans, original_flow(14), kTcpAck, killed);
  bench.expect(!bench.ref().exists(key_of(reply_flow(14))), "killed packet made no reply entry");
  const uint64_t r2 = send_one(bench, plans, reply_flow(14), kTcpAck, own_plan(94, kDiscard));
  status_is(bench, r2, kNotFound, "reply of a killed packet's connection");

  // A pair without a result word has no partner key and fails
  Plan silent = nat_plan(14, 95, kWrite, kPartnerPair);
  silent.results = 0;
  const uint64_t p3 = send_one(bench, plans, original_flow(14), kTcpAck, silent);
  partner_is(bench, p3, true, "pair without a result word");
  bench.finish_checks(true);
}

// Fill the lock table with packets whose retires all carry partner commands
void case_lock_table_full(FsBench &bench) {
  // Each insert is decided at the head of the retire queue, so the pairs drain slowly
  BenchConfig config = partner_config();
  config.cycle_limit = 600000;
  config.stall_limit = 100000;
  bench.start(config);
  PartnerPlans plans;
  plans.fallback = own_plan(2, kDiscard);
  plans.install(bench);
  std::vector<uint64_t> ids;
  for (uint32_t n = 0; n < 300; n++) {
    const uint64_t id = bench.send(original_flow(1000 + n), kTcpAck);
    Plan plan = nat_plan(1000 + n, 100 + n, kDiscard, n % 5 == 4 ? kPartnerUnpair : kPartnerPair);
    plan.delay = 1500 + 7 * (n % 13);
    plans.by_id[id] = plan;
    ids.push_back(id);
  }
  unsigned fewest_locks = 256;
  const bool drained = bench.run_until(
      [&] {
        fewest_locks = std::min(fewest_locks, bench.free_locks());
        bool all = true;
        for (uint64_t id : ids) all = all && bench.packet(id).recorded;
        return all;
      },
      400000);
  std::printf("    fewest free locks %u\n", fewest_locks);
  bench.expect(fewest_locks == 0, "lock table reached 256 entries");
  if (!drained || !bench.drain()) return;
  unsigned paired = 0;
  for (const BenchPartner &made : bench.partners()) paired += !made.outcome.failed;
  std::printf("    %zu partner commands, %u carried out\n", bench.partners().size(), paired);
  bench.expect(bench.partners().size() == ids.size(), "every packet made a partner command");
  bench.finish_checks(true);
}


// A pair into a bucket that other flows filled, with a reply of the partner key queued
// behind the command, so the failed insert hands the lock to the reply
void case_pair_full_waiter(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {33, 34, 35, 36};
  const BenchConfig config = partner_config();
  bench.preload(original_flow(15), state, kOwnClass, false);
  const std::vector<FlowSpec> fillers =
      same_bits(reply_flow(15), config.table.seed, (1ull << config.table.bucket_log2) - 1, 8, 540000);
  for (const FlowSpec &filler : fillers) bench.preload(filler, state, 1, false);
  const uint64_t p1 = bench.send(original_flow(15), kTcpAck);
  plans.by_id[p1] = nat_plan(15, 101, kWrite, kPartnerPair);
  if (!bench.run_until([&] { return bench.packet(p1).recorded; }, 20000)) return;
  const uint64_t r1 = bench.send(reply_flow(15), kTcpAck);
  plans.by_id[r1] = own_plan(102, kWrite);
  if (!bench.drain()) return;
  partner_is(bench, p1, true, "pair into a full bucket");
  status_is(bench, r1, kNotFound, "reply queued behind the failed pair");
  bench.finish_checks(true);
}

// Three SYNs of one bucket auto-inserted with a pair each, each reply sent once its SYN has
// left the block, so the pair that finds the bucket full has its reply queued behind it
void case_pair_full_after_record(FsBench &bench) {
  BenchConfig config = partner_config();
  config.table.bucket_log2 = 0;
  bench.start(config);
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {9, 10, 11, 12};
  const std::vector<FlowSpec> fillers = same_bits(reply_flow(16), config.table.seed, 0, 3, 550000);
  for (const FlowSpec &filler : fillers) bench.preload(filler, state, 1, false);
  std::vector<uint64_t> syns;
  for (uint32_t n = 16; n < 19; n++) {
    const uint64_t id = bench.send(original_flow(n), kTcpSyn);
    plans.by_id[id] = nat_plan(n, 100 + n, kWrite, kPartnerPair);
    syns.push_back(id);
  }
  std::vector<uint64_t> replies(3, 0);
  const bool sent = bench.run_until(
      [&] {
        bool all = true;
        for (unsigned i = 0; i < 3; i++) {
          if (!replies[i] && bench.packet(syns[i]).recorded) {
            replies[i] = bench.send(reply_flow(16 + i), kTcpAck);
            plans.by_id[replies[i]] = own_plan(120 + i, kWrite);
          }
          all = all && replies[i];
        }
        return all;
      },
      20000);
  if (!sent || !bench.drain()) return;
  unsigned failed = 0;
  for (unsigned i = 0; i < 3; i++) {
    for (const BenchPartner &made : bench.partners()) {
      if (made.id != syns[i]) continue;
      failed += made.outcome.failed;
      status_is(bench, replies[i], made.outcome.failed ? kNotFound : kHit, "reply sent after its SYN left");
    }
  }
  bench.expect(failed == 1, "one pair failed, " + std::to_string(failed) + " seen");
  bench.finish_checks(true);
}

// A release behind an insert that waits for its decision goes ahead of it, so the next packet
// of that flow runs before the inserted flow's own next packet
void case_insert_not_held(FsBench &bench) {
  BenchConfig config = partner_config();
  config.table.auto_insert = false;
  bench.start(config);
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {37, 38, 39, 40};
  bench.preload(original_flow(20), state, kOwnClass, false);
  send_one(bench, plans, original_flow(20), kTcpAck, own_plan(130, kWrite));

  // Insert flow 21 at retire while flow 20, now on chip, retires late with a waiter
  const uint64_t a1 = bench.send(original_flow(21), kTcpSyn);
  plans.by_id[a1] = own_plan(131, kInsert);
  const uint64_t a2 = bench.send(original_flow(21), kTcpAck);
  plans.by_id[a2] = own_plan(132, kDiscard);
  const uint64_t b2 = bench.send(original_flow(20), kTcpAck);
  Plan late = own_plan(133, kWrite);
  late.delay = 300;
  plans.by_id[b2] = late;
  const uint64_t b3 = bench.send(original_flow(20), kTcpAck);
  plans.by_id[b3] = own_plan(134, kDiscard);
  if (!bench.drain()) return;
  status_is(bench, a1, kNotFound, "inserted flow");
  status_is(bench, a2, kHit, "packet behind the insert");
  status_is(bench, b3, kHit, "packet behind the late retire");
  std::printf("    late retire %llu, its waiter dispatched %llu, insert's waiter dispatched %llu\n",
              (unsigned long long)bench.packet(b2).retire_cycle, (unsigned long long)bench.packet(b3).dispatch_cycle,
              (unsigned long long)bench.packet(a2).dispatch_cycle);
  bench.expect(bench.packet(b2).retire_cycle > bench.packet(a1).retire_cycle, "late retire follows the insert");
  bench.expect(bench.packet(b3).dispatch_cycle < bench.packet(a2).dispatch_cycle,
               "waiter of the late retire runs before the insert is decided");
  bench.finish_checks(true);
}

// Long-running packets of many flows take every thread, because the room kept in the retire
// queue for the running threads never holds a packet back while a thread is free
void case_dispatch_every_thread(FsBench &bench) {
  bench.start(partner_config());
  PartnerPlans plans;
  plans.install(bench);
  const uint32_t state[4] = {41, 42, 43, 44};
  std::vector<uint64_t> ids;
  for (uint32_t n = 0; n < 80; n++) {
    bench.preload(original_flow(2000 + n), state, kOwnClass, false);
    const uint64_t id = bench.send(original_flow(2000 + n), kTcpAck);
    Plan plan = own_plan(140 + n, kWrite);
    plan.delay = 3000;
    plans.by_id[id] = plan;
    ids.push_back(id);
  }
  unsigned peak = 0;
  const bool done = bench.run_until(
      [&] {
        unsigned running = 0;
        bool all = true;
        for (uint64_t id : ids) {
          running += bench.packet(id).dispatched && !bench.packet(id).retired;
          all = all && bench.packet(id).retired;
        }
        peak = std::max(peak, running);
        return all;
      },
      100000);
  std::printf("    at most %u packets running at once\n", peak);
  if (!done || !bench.drain()) return;
  bench.expect(peak == 64, "every thread ran a packet at once, " + std::to_string(peak) + " seen");
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_partner_cases(std::vector<NamedCase> cases) {
  cases.push_back({"partner_pair_empty", case_pair_empty});
  cases.push_back({"partner_pair_replace", case_pair_replace});
  cases.push_back({"partner_pair_full", case_pair_full});
  cases.push_back({"partner_pair_own_full", case_pair_own_full});
  cases.push_back({"partner_pair_race_full", case_pair_race_full});
  cases.push_back({"partner_pair_original", case_pair_original});
  cases.push_back({"partner_unpair", case_unpair});
  cases.push_back({"partner_after_record", case_after_record});
  cases.push_back({"partner_relearn_pair", case_relearn_pair});
  cases.push_back({"partner_reissue_kill", case_reissue_kill});
  cases.push_back({"partner_lock_table_full", case_lock_table_full});
  cases.push_back({"partner_pair_full_waiter", case_pair_full_waiter});
  cases.push_back({"partner_pair_full_after_record", case_pair_full_after_record});
  cases.push_back({"partner_insert_not_held", case_insert_not_held});
  cases.push_back({"dispatch_every_thread", case_dispatch_every_thread});
  return cases;
}

}  // namespace fs
}  // namespace kn
