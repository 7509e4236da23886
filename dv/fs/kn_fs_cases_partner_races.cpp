// Partner-command race cases
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kOwnClass = 3;
constexpr unsigned kReplyClass = 6;
constexpr unsigned kForever = 1000000000u;
constexpr uint64_t kSetMask = 0x1ff;

BenchConfig races_config() {
  BenchConfig config = bench_config(43);
  config.table.seed = 0x5eed0000feedbeefull;
  return config;
}

Plan own_state(uint32_t tag, unsigned disposition) { return state_plan(tag, 30, disposition, kOwnClass); }

Plan pair_plan(uint32_t n, uint32_t tag, unsigned disposition) {
  return translated_plan(n, tag, disposition, kPartnerPair, kOwnClass, kReplyClass);
}

uint32_t pair_state(uint32_t tag) { return 0x70000000u + tag * 16; }

// Check a packet's status, reply marker and first state word
void expect_line(FsBench &bench, uint64_t id, unsigned status, bool reply, uint32_t state0, const std::string &what) {
  check_status(bench, id, status, what);
  const BenchPacket &packet = bench.packet(id);
  const bool marked = packet.bank[26] & kHwReply;
  bench.expect(marked == reply && packet.bank[28] == state0,
               what + ": packet " + std::to_string(id) + " reply marker " + (marked ? "set" : "clear") +
                   ", state word 0 " + std::to_string(packet.bank[28]) + ", expected " + std::to_string(state0));
}

// The reference's decision for a packet's partner command once it has run
bool pair_failed(FsBench &bench, uint64_t id) {
  for (const BenchPartner &made : bench.partners()) {
    if (made.id != id) continue;
    std::printf("    packet %llu partner command: %s\n", (unsigned long long)id, made.outcome.what);
    return made.outcome.failed;
  }
  bench.fail("packet " + std::to_string(id) + " made no partner command");
  return true;
}

// Send a packet of a background flow every fourth cycle, about the line rate, whenever the
// parser side has nothing queued
struct Background {
  std::vector<FlowSpec> flows;
  unsigned next = 0;
  unsigned sent = 0;

  void feed(FsBench &bench) {
    if (flows.empty() || bench.queued() || bench.cycle() % 4) return;
    bench.send(flows[next], kTcpAck);
    next = (next + 1) % unsigned(flows.size());
    sent++;
  }
};

// T-10: a reply offered in the cycle after its SYN's sequence number is released queues behind
// the pair and sees its line, while other flows arrive at about the line rate
void case_t10_reply_same_cycle(FsBench &bench) {
  for (unsigned variant = 0; variant < 2; variant++) {
    BenchConfig config = races_config();
    config.table.auto_insert = variant == 0;
    std::printf("    variant %u: SYN %s\n", variant, variant == 0 ? "auto-inserted" : "inserted at retire");
    bench.start(config);
    PacketPlans plans(own_state(1, kDiscard));
    plans.install(bench);
    const uint32_t state[4] = {1, 2, 3, 4};
    Background background;
    for (uint32_t n = 0; n < 200; n++) {
      background.flows.push_back(numbered_flow(52000 + n));
      bench.preload(background.flows.back(), state, 1, false);
    }

    for (uint32_t n = 20; n < 24; n++) {
      const uint64_t syn = bench.send(translated_original(n), kTcpSyn);
      plans.by_id[syn] = pair_plan(n, 100 + n, variant == 0 ? kWrite : kInsert);
      if (!bench.run_until(
              [&] {
                background.feed(bench);
                return bench.packet(syn).recorded;
              },
              30000)) {
        return;
      }

      // Queue the reply at once, ahead of the background packets
      const uint64_t recorded_at = bench.cycle();
      const uint64_t reply = bench.send(translated_reply(n), kTcpAck);
      plans.by_id[reply] = own_state(200 + n, kWrite);
      if (!bench.run_until(
              [&] {
                background.feed(bench);
                return bench.dispatched(reply);
              },
              30000)) {
        return;
      }
      // The reply waits only for a context and for a background packet already offered
      const uint64_t arrived = bench.ref().record(reply).arrival_cycle;
      std::printf("    connection %u: reply handed over %llu cycles after the SYN's record\n", n,
                  (unsigned long long)(arrived + 1 - recorded_at));
      bench.expect(arrived + 1 > recorded_at && arrived < recorded_at + 8, "reply handed over just after the record");
      expect_line(bench, reply, kHit, true, pair_state(100 + n), "reply offered after the record");
    }
    if (!bench.drain()) return;
    std::printf("    %u background packets\n", background.sent);
    for (uint32_t n = 20; n < 24; n++) bench.expect(bench.ref().exists(key_of(translated_reply(n))), "reply entry exists");
    bench.finish_checks(true);
  }
}

// T-6: the pair keeps its packet's context, so a SYN waiting for the last context gets it only
// after the pair has ended
void case_t6_context_reuse(FsBench &bench) {
  BenchConfig config = races_config();
  config.stall_limit = 40000;
  bench.start(config);
  PacketPlans plans(own_state(2, kDiscard));
  plans.install(bench);
  const uint32_t state[4] = {5, 6, 7, 8};
  const FlowSpec original = translated_original(30);
  const FlowSpec holder = numbered_flow(53000);
  const FlowSpec syn_flow = numbered_flow(53001);
  bench.preload(original, state, kOwnClass, false);
  bench.preload(holder, state, 1, false);

  // O and the holder run until released, and 254 waiters of the holder take the other contexts
  const uint64_t o = bench.send(original, kTcpAck);
  Plan o_plan = pair_plan(30, 300, kWrite);
  o_plan.delay = kForever;
  plans.by_id[o] = o_plan;
  const uint64_t head = bench.send(holder, kTcpAck);
  plans.by_id[head] = state_plan(301, kForever, kDiscard, 1);
  for (unsigned i = 0; i < 254; i++) bench.send(holder, kTcpAck);
  if (!bench.run_until([&] { return bench.dispatched(o) && bench.dispatched(head) && bench.free_contexts() == 0; },
                       30000)) {
    return;
  }
  const uint64_t syn = bench.send(syn_flow, kTcpSyn);
  if (!bench.run_until([&] { return bench.cycle() > bench.packet(head).dispatch_cycle + 2000; }, 5000)) return;
  bench.expect(bench.queued() == 1, "the SYN waits for a context");

  // Watch the partner command's cache commands and the context handed to the SYN
  uint64_t last_partner = 0;
  uint64_t partner_commands = 0;
  uint64_t context_given = 0;
  Vkn_fs_tb *top = bench.top();
  bench.set_monitor([&] {
    if (top->fsc_cmd_valid && top->fsc_cmd_ready && top->dsp_fsc_partner) {
      last_partner = bench.cycle();
      partner_commands++;
      bench.expect(context_given == 0, "partner command after a context was handed out");
    }
    if (top->dsp_fex_ctx_valid && top->dsp_fex_ctx_ready && !context_given) context_given = bench.cycle();
  });
  bench.retire_now(o);
  if (!bench.run_until([&] { return bench.dispatched(syn); }, 20000)) return;
  std::printf("    partner cache commands %llu, last at cycle %llu, context handed out at cycle %llu\n",
              (unsigned long long)partner_commands, (unsigned long long)last_partner,
              (unsigned long long)context_given);
  bench.expect(partner_commands > 0 && context_given > last_partner, "the SYN got its context after the pair ended");
  bench.expect(bench.packet(syn).context == bench.packet(o).context, "the SYN took the pair's context");
  check_status(bench, syn, kNew, "SYN after the pair");
  bench.set_monitor(nullptr);

  // Release the holder and its waiters, then read both new entries
  bench.retire_now(head);
  if (!bench.drain()) return;
  const uint64_t reply = bench.send(translated_reply(30), kTcpAck);
  plans.by_id[reply] = own_state(302, kDiscard);
  const uint64_t next = bench.send(syn_flow, kTcpAck);
  if (!bench.drain()) return;
  bench.expect(!pair_failed(bench, o), "the pair inserted the reply entry");
  expect_line(bench, reply, kHit, true, pair_state(300), "reply after the pair");
  check_status(bench, next, kHit, "packet of the SYN's flow");
  bench.finish_checks(true);
}

// T-2 and T-5: the partner key shares the lock of the retiring flow, with a second packet of
// that flow waiting. With O's line on chip the pair's lookup may end in ALIAS, so the pair
// fails or inserts; after a delete there is no line, and the pair must insert.
void case_t2_partner_lock_twin(FsBench &bench) {
  for (unsigned variant = 0; variant < 2; variant++) {
    BenchConfig config = races_config();
    std::printf("    variant %u: O retires %s\n", variant, variant == 0 ? "write" : "delete");
    bench.start(config);
    PacketPlans plans(own_state(3, kDiscard));
    plans.install(bench);
    const uint32_t state[4] = {9, 10, 11, 12};
    const FlowSpec original = numbered_flow(54000 + variant);
    const FlowSpec twin = lock_twin(original, config.table.seed, variant);
    bench.expect((hash_of(twin, config.table.seed) & kLockMask) == (hash_of(original, config.table.seed) & kLockMask) &&
                     key_of(twin) != key_of(original),
                 "twin key shares the lock identity");
    bench.preload(original, state, kOwnClass, false);

    // The first result word rewrites both addresses and ports to the twin's
    Plan o_plan = own_state(400 + variant, variant == 0 ? kWrite : kDelete);
    o_plan.delay = 200;
    o_plan.results = 1;
    o_plan.result[0] = 1u | 0xfu << 10;
    o_plan.edits_given = true;
    for (unsigned i = 0; i < 9; i++) o_plan.edit[i] = 0x5a5a0000u + i;
    o_plan.edit[0] = address_bytes(twin.src);
    o_plan.edit[4] = address_bytes(twin.dst);
    o_plan.edit[8] = twin.sport | uint32_t(twin.dport) << 16;
    o_plan.partner = kPartnerPair;
    o_plan.partner_class = kReplyClass;
    for (unsigned i = 0; i < 4; i++) o_plan.partner_state[i] = pair_state(410 + variant) + i;
    const uint64_t o = bench.send(original, kTcpAck);
    plans.by_id[o] = o_plan;
    const uint64_t second = bench.send(original, kTcpAck);
    plans.by_id[second] = own_state(420 + variant, kDiscard);
    if (!bench.run_until([&] { return bench.packet(o).recorded; }, 20000)) return;
    const uint64_t reply = bench.send(twin, kTcpAck);
    plans.by_id[reply] = own_state(430 + variant, kDiscard);
    if (!bench.drain()) return;

    if (variant == 0) {
      expect_line(bench, second, kHit, false, (400 + variant) * 16, "second O packet");
      const bool failed = pair_failed(bench, o);
      const BenchPacket &seen = bench.packet(reply);
      std::printf("    reply %s, pair %s\n", status_name(seen.status), failed ? "failed" : "inserted");
      if (failed) {
        expect_line(bench, reply, kAlias, false, (400 + variant) * 16, "reply after a pair that met O's line");
      } else {
        expect_line(bench, reply, kHit, true, pair_state(410 + variant), "reply after the pair");
      }
    } else {
      check_status(bench, second, kNotFound, "second O packet after the delete");
      bench.expect(!pair_failed(bench, o), "pair with no line of its lock on chip inserts");
      expect_line(bench, reply, kHit, true, pair_state(410 + variant), "reply after the pair");
    }
    bench.finish_checks(true);
  }
}

// T-3 and T-4: replies run back to back, each retiring write, while the pair replaces their
// stale entry. Replies that arrived before O left may see either line; later ones see the pair
// line or a later write.
void case_partner_meets_reply_traffic(FsBench &bench) {
  BenchConfig config = races_config();
  bench.start(config);
  PacketPlans plans(own_state(4, kDiscard));
  plans.install(bench);
  const uint32_t state[4] = {13, 14, 15, 16};
  const uint32_t stale[4] = {0xdead0001, 0xdead0002, 0xdead0003, 0xdead0004};
  const uint32_t n = 40;
  bench.preload(translated_original(n), state, kOwnClass, false);
  bench.preload(translated_reply(n), stale, 1, false, true);

  // Thirty replies, one every 25 cycles, with O sent among the first of them
  const uint64_t start = bench.cycle();
  std::vector<uint64_t> replies;
  uint64_t o = 0;
  for (unsigned i = 0; i < 30; i++) {
    const uint64_t id = bench.send(translated_reply(n), kTcpAck, start + 25 * i);
    plans.by_id[id] = own_state(500 + i, kWrite);
    replies.push_back(id);
    if (i == 3) {
      o = bench.send(translated_original(n), kTcpAck, start + 25 * i);
      plans.by_id[o] = pair_plan(n, 540, kWrite);
    }
  }
  if (!bench.drain()) return;
  bench.expect(!pair_failed(bench, o), "the pair replaced the reply entry");

  // Count the replies that arrived before O's record
  const uint64_t o_left = bench.packet(o).record_cycle;
  unsigned before = 0;
  int first_pair = -1;
  for (unsigned i = 0; i < replies.size(); i++) {
    const BenchPacket &packet = bench.packet(replies[i]);
    check_status(bench, replies[i], kHit, "reply");
    bench.expect(packet.bank[26] & kHwReply, "reply " + std::to_string(i) + " keeps the reply marker");
    if (first_pair < 0 && packet.bank[28] == pair_state(540)) first_pair = int(i);
    before += bench.ref().record(replies[i]).arrival_cycle <= o_left;
  }
  const unsigned after = unsigned(replies.size()) - before;
  std::printf("    %u replies arrived before O's record, %u after; the first to see the pair line is reply %d\n",
              before, after, first_pair);
  bench.expect(first_pair >= 0, "some reply saw the pair line");
  bench.expect(before > 0 && after > 0, "replies arrived on both sides of O's record");
  bench.finish_checks(true);
}

// Hazard rule 3 for partner commands: the pair looks up a reply entry whose dirty line is in
// the write buffer, and must replace the newest line
void case_partner_meets_eviction(FsBench &bench) {
  BenchConfig config = races_config();
  config.dram.write_latency = 3000;
  config.cycle_limit = 800000;
  bench.start(config);
  PacketPlans plans(own_state(5, kDiscard));
  plans.install(bench);
  const uint32_t state[4] = {17, 18, 19, 20};
  const uint32_t n = 50;
  const FlowSpec reply = translated_reply(n);
  bench.preload(translated_original(n), state, kOwnClass, false);
  bench.preload(reply, state, kReplyClass, false, true);
  const std::vector<FlowSpec> family = same_bits(reply, config.table.seed, kSetMask, 12, 55000);
  for (const FlowSpec &flow : family) bench.preload(flow, state, 1, false);

  // Make the reply line dirty, then push it out with twelve dirty lines of its set
  const uint64_t write = bench.send(reply, kTcpAck);
  plans.by_id[write] = own_state(600, kWrite);
  if (!bench.run_until([&] { return bench.packet(write).recorded; }, 20000)) return;
  for (unsigned i = 0; i < family.size(); i++) {
    plans.by_id[bench.send(family[i], kTcpAck)] = own_state(610 + i, kWrite);
  }
  const int entry = entry_of(bench, reply);
  const uint64_t entry_address = bench.ref().entry_address(uint32_t(entry));
  uint64_t evicted_at = 0;
  Vkn_fs_tb *top = bench.top();
  bench.set_monitor([&] {
    if (top->m_axi_awvalid && top->m_axi_awready && top->m_axi_awaddr == entry_address && !evicted_at) {
      evicted_at = bench.cycle();
    }
  });
  if (!bench.run_until([&] { return evicted_at && bench.queued() == 0 && bench.dram().outstanding_reads() == 0; },
                       20000)) {
    return;
  }

  // Pair while the eviction's write is still open, then read the entry back
  const uint64_t o = bench.send(translated_original(n), kTcpAck);
  plans.by_id[o] = pair_plan(n, 620, kWrite);
  if (!bench.run_until([&] { return bench.packet(o).recorded; }, 20000)) return;
  std::printf("    reply line evicted at cycle %llu, pair recorded at cycle %llu\n", (unsigned long long)evicted_at,
              (unsigned long long)bench.cycle());
  bench.expect(bench.cycle() < evicted_at + config.dram.write_latency, "pair ran while the eviction's write was open");
  bench.set_monitor(nullptr);
  const uint64_t next = bench.send(reply, kTcpAck);
  plans.by_id[next] = own_state(621, kDiscard);
  if (!bench.run_until([&] { return bench.dispatched(next); }, 20000)) return;
  expect_line(bench, next, kHit, true, pair_state(620), "reply after the pair over the evicted line");
  if (!bench.drain(400000)) return;
  bench.expect(!pair_failed(bench, o), "the pair replaced the reply entry");
  bench.finish_checks(true);
}

// An age check meets the pair holding the reply key's lock and is skipped, and a check that
// expires the original flow leaves the reply entry
void case_partner_age_check(FsBench &bench) {
  BenchConfig config = races_config();
  bench.start(config);
  PacketPlans plans(own_state(6, kDiscard));
  plans.install(bench);
  const uint32_t state[4] = {21, 22, 23, 24};
  const uint32_t n = 60;
  const FlowSpec original = translated_original(n);
  const FlowSpec reply = translated_reply(n);
  bench.preload(original, state, kOwnClass, false);
  bench.preload(reply, state, 1, false, true);
  bench.set_age_timeout(kOwnClass, 40);

  // The reply entry is only in DRAM, so the pair's lookup holds the lock for two reads
  const uint64_t o = bench.send(original, kTcpAck);
  plans.by_id[o] = pair_plan(n, 700, kWrite);
  if (!bench.run_until([&] { return bench.packet(o).recorded; }, 20000)) return;
  const uint64_t recorded_at = bench.cycle();
  bench.age_check(reply, bench.stamp_now());
  if (!bench.run_until([&] { return bench.age_checked(); }, 20000)) return;
  std::printf("    check of the reply key taken %llu cycles after the record: %s\n",
              (unsigned long long)(bench.age_taken_cycle() - recorded_at), age_name(unsigned(bench.age_result())));
  bench.expect(bench.age_taken_cycle() < recorded_at + config.dram.read_latency,
               "check taken before the pair's bucket read can have returned");
  bench.expect(bench.age_result() == int(kAgeSkipped), "check of the reply key while the pair holds its lock");
  if (!bench.drain()) return;

  // Expire the original flow, then read both directions
  const uint32_t o_stamp = stamp_of(bench.packet(o).frame.packet.timestamp);
  bench.age_check(original, o_stamp + 41);
  if (!bench.run_until([&] { return bench.age_checked(); }, 20000)) return;
  bench.expect(bench.age_result() == int(kAgeExpired), "check of the original flow past its timeout");
  const uint64_t r = bench.send(reply, kTcpAck);
  plans.by_id[r] = own_state(701, kDiscard);
  const uint64_t again = bench.send(original, kTcpAck);
  if (!bench.drain()) return;
  expect_line(bench, r, kHit, true, pair_state(700), "reply after the original expired");
  check_status(bench, again, kNotFound, "original after its expiry");
  bench.finish_checks(true);
}

// T-9: a pair whose partner lookup answers POISONED relearns the entry, whatever marker the
// lost line held, from DRAM or from the cache, after a write or a relearn of O
void case_t9_pair_poisoned(FsBench &bench) {
  struct Variant {
    const char *what;
    bool marked;
    bool on_chip;
    unsigned disposition;
  };
  const Variant variants[] = {
      {"reply entry in DRAM, O writes", true, false, kWrite},
      {"unmarked entry in DRAM, O writes", false, false, kWrite},
      {"reply entry on chip, O writes", true, true, kWrite},
      {"unmarked entry on chip, O relearns", false, true, kRelearn},
  };
  for (unsigned v = 0; v < 4; v++) {
    const Variant &variant = variants[v];
    std::printf("    variant %u: %s\n", v, variant.what);
    bench.start(races_config());
    PacketPlans plans(own_state(7, kDiscard));
    plans.install(bench);
    const uint32_t state[4] = {25, 26, 27, 28};
    const uint32_t n = 70 + v;
    const FlowSpec reply = translated_reply(n);
    bench.preload(translated_original(n), state, kOwnClass, variant.disposition == kRelearn);
    bench.preload(reply, state, 1, true, variant.marked);

    // Bring the poisoned line on chip with a packet that discards
    if (variant.on_chip) {
      const uint64_t first = bench.send(reply, kTcpAck);
      plans.by_id[first] = own_state(800 + v, kDiscard);
      if (!bench.drain()) return;
      check_status(bench, first, kPoisoned, "reply packet before the pair");
    }
    const uint64_t o = bench.send(translated_original(n), kTcpAck);
    plans.by_id[o] = pair_plan(n, 810 + v, variant.disposition);
    if (!bench.drain()) return;
    bench.expect(!pair_failed(bench, o), "the pair relearned the poisoned entry");
    const uint64_t r = bench.send(reply, kTcpAck);
    plans.by_id[r] = own_state(820 + v, kDiscard);
    const uint64_t again = bench.send(translated_original(n), kTcpAck);
    if (!bench.drain()) return;
    expect_line(bench, r, kHit, true, pair_state(810 + v), "reply after the pair");
    expect_line(bench, again, kHit, false, (810 + v) * 16, "original after its retire");
    bench.finish_checks(true);
  }
}

// Both directions of sixteen connections at random times, with pairs and unpairs from the
// original side and replies that write, discard or insert, checked packet by packet
void partner_random_run(FsBench &bench, uint64_t seed) {
  BenchConfig config = races_config();
  config.seed = seed;
  config.dram.seed = seed;
  std::printf("    seed %llu\n", (unsigned long long)seed);
  bench.start(config);
  const uint32_t state[4] = {29, 30, 31, 32};
  const uint32_t first = 80;
  const unsigned connections = 16;
  for (uint32_t n = first; n < first + connections; n++) bench.preload(translated_original(n), state, kOwnClass, false);

  // Originals pair, unpair or neither, and a few replies insert when not found
  std::map<uint64_t, std::pair<uint32_t, bool>> sent;
  uint32_t tag = 900;
  bench.set_policy([&](const BenchPacket &packet, std::mt19937_64 &random) {
    const auto &item = sent.at(packet.id);
    const unsigned roll = unsigned(random() % 10);
    Plan plan;
    if (item.second) {
      const unsigned command = roll < 7 ? kPartnerPair : (roll < 8 ? kPartnerUnpair : kPartnerNone);
      plan = translated_plan(item.first, tag++, packet.status == kNotFound ? kInsert : kWrite, command, kOwnClass,
                             kReplyClass);
    } else if (packet.status == kNotFound) {
      plan = own_state(tag++, random() % 64 == 0 ? kInsert : kDiscard);
    } else {
      plan = own_state(tag++, roll < 6 ? kWrite : kDiscard);
    }
    plan.delay = 20 + unsigned(random() % 180);
    return plan;
  });

  // Send 600 packets, three in four of them replies, a few cycles apart
  std::mt19937_64 &random = bench.random();
  uint64_t at = bench.cycle();
  unsigned replies = 0;
  for (unsigned i = 0; i < 600; i++) {
    const uint32_t n = first + uint32_t(random() % connections);
    const bool original = random() % 4 == 0;
    at += random() % 12;
    const uint64_t id = bench.send(original ? translated_original(n) : translated_reply(n), kTcpAck, at);
    sent[id] = {n, original};
    replies += !original;
  }
  if (!bench.drain(400000)) return;

  unsigned made = 0;
  unsigned failed = 0;
  unsigned hits = 0;
  for (const BenchPartner &command : bench.partners()) {
    made++;
    failed += command.outcome.failed;
  }
  for (const auto &item : sent) hits += !item.second.second && bench.packet(item.first).status == kHit;
  std::printf("    %u replies, %u of them HIT; %u partner commands, %u failed; %u replies went ahead of a pending "
              "command and %u behind it\n",
              replies, hits, made, failed, bench.ref().free_orders_ahead(), bench.ref().free_orders_behind());
  bench.expect(hits > replies / 4 && made > 50, "replies found the entries that pairs made");
  bench.finish_checks(true);
}

void case_partner_random(FsBench &bench) {
  for (uint64_t seed = 7; seed < 10; seed++) partner_random_run(bench, seed);
}

}  // namespace

std::vector<NamedCase> with_partner_race_cases(std::vector<NamedCase> cases) {
  cases.push_back({"t10_reply_same_cycle", case_t10_reply_same_cycle});
  cases.push_back({"t6_context_reuse", case_t6_context_reuse});
  cases.push_back({"t2_partner_lock_twin", case_t2_partner_lock_twin});
  cases.push_back({"partner_meets_reply_traffic", case_partner_meets_reply_traffic});
  cases.push_back({"partner_meets_eviction", case_partner_meets_eviction});
  cases.push_back({"partner_age_check", case_partner_age_check});
  cases.push_back({"t9_pair_poisoned", case_t9_pair_poisoned});
  cases.push_back({"partner_random", case_partner_random});
  return cases;
}

}  // namespace fs
}  // namespace kn
