// Flow-state reference self-test
#include <cstdio>
#include <cstring>
#include <map>
#include <string>

#include "kn_fs_ref.h"
#include "kn_fs_traffic.h"

using namespace kn;
using namespace kn::fs;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("  FAIL %s\n", what.c_str());
  }
}

// CRC-64/ECMA-182 one bit at a time, most significant bit first, preset to the seed
uint64_t crc_bitwise(const uint8_t *bytes, unsigned length, uint64_t seed) {
  uint64_t crc = seed;
  for (unsigned i = 0; i < length; i++) {
    for (int bit = 7; bit >= 0; bit--) {
      const bool in = (bytes[i] >> bit) & 1;
      const bool top = crc >> 63;
      crc <<= 1;
      if (in != top) crc ^= 0x42F0E1EBA9EA3693ull;
    }
  }
  return crc;
}

void words_of(const Line &line, uint32_t words[16]) {
  for (unsigned i = 0; i < 16; i++) words[i] = get32(line.data() + 4 * i);
}

Line key_line(const Key &key) {
  Line line{};
  std::memcpy(line.data(), key.data(), 40);
  return line;
}

struct Harness {
  explicit Harness(const FsConfig &config) : ref(config) {}

  FsPacket send(const FlowSpec &flow, unsigned flags, uint64_t cycle = 0) {
    ParseConfig parse;
    parse.seed = ref.config().seed;
    FsPacket packet = make_frame(flow, flags, timestamp, parse).packet;
    timestamp += 3ull << 20;
    packet.id = next_id++;
    ref.arrive(packet, cycle);
    return packet;
  }

  bool dispatch(const FsPacket &packet, unsigned status, const Line &line) {
    uint32_t words[16];
    words_of(line, words);
    return ref.dispatch(packet.id, status, words).empty();
  }

  FsRef ref;
  uint64_t timestamp = 5ull << 20;
  uint64_t next_id = 1;
};

void test_hash() {
  std::printf("hash: CRC-64 against a bitwise CRC\n");
  for (uint64_t seed : {0ull, 0x0123456789abcdefull, ~0ull}) {
    for (uint32_t n = 0; n < 50; n++) {
      const Key key = key_of(numbered_flow(n * 977));
      const uint64_t expected = crc_bitwise(key.data(), 40, seed);
      check(flow_hash(key.data(), 40, seed) == expected, "flow hash of flow " + std::to_string(n));
    }
  }
  ParseConfig parse;
  parse.seed = 0x1122334455667788ull;
  const Frame frame = make_frame(numbered_flow(3), kTcpSyn, 0, parse);
  check(frame.parse.code == 0, "built frame parses without a malformed code");
  check(frame.packet.flow_key && frame.packet.syn, "SYN frame has a key and may insert");
  check(frame.packet.hash == crc_bitwise(frame.packet.key.data(), 40, parse.seed),
        "parser hash is the seeded CRC");
  check(frame.packet.key[37] == 1 && frame.packet.key[36] == 6, "key type IPv4 and protocol TCP");
}

void test_twins() {
  std::printf("twins: lock identity and set collisions\n");
  const uint64_t seed = 0x5eed;
  const FlowSpec base = numbered_flow(17);
  for (unsigned variant = 0; variant < 8; variant++) {
    const FlowSpec twin = lock_twin(base, seed, variant);
    const uint64_t a = hash_of(base, seed);
    const uint64_t b = hash_of(twin, seed);
    check((a & kLockMask) == (b & kLockMask), "twin shares bits 40:0, variant " + std::to_string(variant));
    check(key_of(base) != key_of(twin), "twin has its own key, variant " + std::to_string(variant));
    check(a != b, "twin differs above bit 40, variant " + std::to_string(variant));
  }
  const auto same_set = same_bits(base, seed, 0x1ff, 9, 1000);
  check(same_set.size() == 9, "nine flows of one cache set");
  for (const FlowSpec &flow : same_set) {
    check((hash_of(flow, seed) & 0x1ff) == (hash_of(base, seed) & 0x1ff), "same set");
  }
}

void test_order() {
  std::printf("order: each packet sees the line its predecessor left\n");
  FsConfig config;
  config.seed = 77;
  Harness h(config);
  const FlowSpec flow = numbered_flow(5);
  const Key key = key_of(flow);
  const uint64_t hash = hash_of(flow, config.seed);

  // Preloaded flow hits with its DRAM line
  const uint32_t state0[4] = {1, 2, 3, 4};
  Line line;
  const int entry = h.ref.preload(key, hash, state0, 2, 9, false, &line);
  check(entry == int((uint32_t(hash) & 0xfff) * 8), "preload takes slot 0");
  FsPacket p1 = h.send(flow, kTcpAck);
  Line wrong = line;
  wrong[kLineState] ^= 1;
  check(!h.dispatch(p1, kHit, wrong), "a wrong state word is refused");
  check(!h.dispatch(p1, kNotFound, key_line(key)), "NOT_FOUND for a stored flow is refused");
  check(h.dispatch(p1, kHit, line), "HIT with the preloaded line");
  check(!h.dispatch(p1, kHit, line), "a second dispatch is refused");

  // Write, then the next packet sees the written state with the first packet's stamp
  const uint32_t state1[4] = {0x11, 0x22, 0x33, 0x44};
  h.ref.retire(p1.id, kWrite, 5, state1, false);
  FsPacket p2 = h.send(flow, kTcpAck);
  Line expected = key_line(key);
  expected[kLineHw] = kHwValid | 5 << 2;
  put32(expected.data() + kLineStamp, stamp_of(p1.timestamp));
  for (unsigned i = 0; i < 4; i++) put32(expected.data() + kLineState + 4 * i, state1[i]);
  check(!h.dispatch(p2, kHit, line), "the stale line is refused after a write");
  Line own_stamp = expected;
  put32(own_stamp.data() + kLineStamp, stamp_of(p2.timestamp));
  {
    Harness copy = h;
    check(!copy.dispatch(p2, kHit, own_stamp), "the packet's own stamp in word 27 is refused");
  }
  check(h.dispatch(p2, kHit, expected), "HIT with the written line");

  // Discard keeps the state and stores the class; a fault keeps the class too
  const uint32_t scratch[4] = {9, 9, 9, 9};
  h.ref.retire(p2.id, kDiscard, 3, scratch, false);
  FsPacket p3 = h.send(flow, kTcpAck);
  expected[kLineHw] = kHwValid | 3 << 2;
  put32(expected.data() + kLineStamp, stamp_of(p2.timestamp));
  check(h.dispatch(p3, kHit, expected), "discard hands on the unchanged state");
  h.ref.retire(p3.id, kWrite, 6, scratch, true);
  FsPacket p4 = h.send(flow, kTcpAck);
  put32(expected.data() + kLineStamp, stamp_of(p3.timestamp));
  check(h.dispatch(p4, kHit, expected), "a fault leaves the state as it was");

  // Delete: a plain waiter is NOT_FOUND, a SYN waiter is inserted with zero state
  h.ref.retire(p4.id, kDelete, 0, scratch, false);
  FsPacket p5 = h.send(flow, kTcpAck);
  check(!h.dispatch(p5, kHit, expected), "HIT after delete is refused");
  check(h.dispatch(p5, kNotFound, key_line(key)), "NOT_FOUND after delete");
  h.ref.retire(p5.id, kWrite, 0, scratch, false);
  check(!h.ref.exists(key), "a write after NOT_FOUND leaves no entry");
  FsPacket p6 = h.send(flow, kTcpSyn);
  Line inserted = key_line(key);
  inserted[kLineHw] = kHwValid;
  put32(inserted.data() + kLineStamp, stamp_of(p6.timestamp));
  check(h.dispatch(p6, kNew, inserted), "SYN after delete is auto-inserted");
  h.ref.retire(p6.id, kInsert, 1, state1, false);
  FsPacket p7 = h.send(flow, kTcpAck);
  Line after = inserted;
  after[kLineHw] = kHwValid | 1 << 2;
  for (unsigned i = 0; i < 4; i++) put32(after.data() + kLineState + 4 * i, state1[i]);
  check(h.dispatch(p7, kHit, after), "insert on an existing flow acts as write");
  check(h.ref.inserts() == 1 && h.ref.deletes() == 1, "one insert and one delete counted");
}

void test_full_and_errors() {
  std::printf("table: full bucket, insert at retire, read errors, poison\n");
  FsConfig config;
  config.seed = 3;
  config.bucket_log2 = 4;
  Harness h(config);
  const FlowSpec target = numbered_flow(100);
  const uint64_t hash = hash_of(target, config.seed);
  const auto fillers = same_bits(target, config.seed, 0xf, 8, 2000);
  const uint32_t zero[4] = {};
  Line line;
  for (const FlowSpec &flow : fillers) {
    check(h.ref.preload(key_of(flow), hash_of(flow, config.seed), zero, 0, 1, false, &line) >= 0,
          "filler preloaded");
  }
  check(h.ref.preload(key_of(target), hash, zero, 0, 1, false, &line) < 0, "ninth preload refused");
  FsPacket p1 = h.send(target, kTcpSyn);
  check(!h.dispatch(p1, kNew, key_line(key_of(target))), "NEW into a full bucket is refused");
  check(h.dispatch(p1, kTableFull, key_line(key_of(target))), "TABLE_FULL");
  h.ref.retire(p1.id, kInsert, 0, zero, false);
  check(!h.ref.exists(key_of(target)), "insert retire into a full bucket leaves no entry");

  // A read error makes LOOKUP_ERROR allowed, and the flow is untouched by the retire
  const FlowSpec other = numbered_flow(7);
  const uint64_t other_hash = hash_of(other, config.seed);
  h.ref.set_read_error(h.ref.bucket_address(h.ref.bucket_of(other_hash)), true);
  FsPacket p2 = h.send(other, kTcpSyn);
  check(h.dispatch(p2, kLookupError, key_line(key_of(other))), "LOOKUP_ERROR on a bucket read error");
  h.ref.retire(p2.id, kInsert, 0, zero, false);
  check(!h.ref.exists(key_of(other)), "no insert after LOOKUP_ERROR");
  h.ref.set_read_error(h.ref.bucket_address(h.ref.bucket_of(other_hash)), false);
  FsPacket p3 = h.send(other, kTcpAck);
  check(!h.dispatch(p3, kLookupError, key_line(key_of(other))), "LOOKUP_ERROR without an error is refused");

  // Poison stays through a write and is cleared by relearn
  FsConfig clean;
  Harness g(clean);
  const FlowSpec sick = numbered_flow(9);
  const uint32_t state[4] = {5, 6, 7, 8};
  g.ref.preload(key_of(sick), hash_of(sick, 0), state, 1, 2, true, &line);
  FsPacket q1 = g.send(sick, kTcpAck);
  check(!g.dispatch(q1, kHit, line), "HIT on a poisoned line is refused");
  check(g.dispatch(q1, kPoisoned, line), "POISONED");
  g.ref.retire(q1.id, kWrite, 1, state, false);
  FsPacket q2 = g.send(sick, kTcpAck);
  put32(line.data() + kLineStamp, stamp_of(q1.timestamp));
  check(g.dispatch(q2, kPoisoned, line), "a write keeps the poison");
  g.ref.retire(q2.id, kRelearn, 1, state, false);
  FsPacket q3 = g.send(sick, kTcpAck);
  line[kLineHw] &= uint8_t(~kHwPoison);
  put32(line.data() + kLineStamp, stamp_of(q2.timestamp));
  check(g.dispatch(q3, kHit, line), "relearn clears the poison");
}

void test_alias_and_dram() {
  std::printf("alias and DRAM image\n");
  FsConfig config;
  config.seed = 0xabc;
  config.bucket_log2 = 6;
  Harness h(config);
  const FlowSpec a = numbered_flow(40);
  const FlowSpec b = lock_twin(a, config.seed, 1);
  const uint32_t state[4] = {1, 1, 1, 1};
  Line line_a;
  h.ref.preload(key_of(a), hash_of(a, config.seed), state, 0, 4, false, &line_a);
  FsPacket p = h.send(b, kTcpAck);
  check(!h.dispatch(p, kHit, line_a), "HIT with the twin's line is refused");
  check(h.dispatch(p, kAlias, line_a), "ALIAS with the twin's line");
  h.ref.retire(p.id, kWrite, 0, state, false);
  check(!h.ref.exists(key_of(b)), "an ALIAS write changes nothing");

  // DRAM image built by hand from the table the reference expects
  std::map<uint64_t, Line> dram;
  FsPacket q = h.send(b, kTcpSyn);
  Line inserted = key_line(key_of(b));
  inserted[kLineHw] = kHwValid;
  put32(inserted.data() + kLineStamp, stamp_of(q.timestamp));
  check(h.dispatch(q, kNew, inserted), "twin inserted");
  const uint32_t state_b[4] = {7, 7, 7, 7};
  h.ref.retire(q.id, kWrite, 2, state_b, false);

  const uint32_t bucket_a = h.ref.bucket_of(hash_of(a, config.seed));
  const uint32_t bucket_b = h.ref.bucket_of(hash_of(b, config.seed));
  auto set_slot = [&](uint32_t bucket, unsigned way, uint64_t value) {
    Line &row = dram[h.ref.bucket_address(bucket)];
    put64(row.data() + 8 * way, value);
  };
  set_slot(bucket_a, 0, kSlotValid | (hash_of(a, config.seed) >> 32));
  dram[h.ref.entry_address(bucket_a * 8)] = line_a;
  const unsigned way_b = bucket_a == bucket_b ? 1 : 0;
  set_slot(bucket_b, way_b, kSlotValid | (hash_of(b, config.seed) >> 32));
  dram[h.ref.entry_address(bucket_b * 8 + way_b)] = inserted;
  auto reader = [&](uint64_t address) {
    auto found = dram.find(address);
    return found == dram.end() ? Line{} : found->second;
  };
  auto errors = h.ref.check_dram(reader);
  check(errors.empty(), "an older version of a line is accepted");
  for (const auto &error : errors) std::printf("    %s\n", error.c_str());

  dram[h.ref.entry_address(bucket_b * 8 + way_b)][kLineState] ^= 0x80;
  check(h.ref.check_dram(reader).size() == 1, "a line the flow never had is reported");
  dram[h.ref.entry_address(bucket_b * 8 + way_b)][kLineState] ^= 0x80;
  set_slot(bucket_a, 5, kSlotValid | 0x1234);
  check(h.ref.check_dram(reader).size() == 1, "a leaked slot is reported");
  set_slot(bucket_a, 5, 0);
  set_slot(bucket_b, way_b, 0);
  check(h.ref.check_dram(reader).size() == 1, "a missing slot is reported");
}


// An insert retire of a key that was stored after its lookup acts as write, a poisoned entry
// takes nothing, and two entries of one key in a bucket are reported
void test_insert_existing() {
  std::printf("insert retire: an existing entry of the key is written, never doubled\n");
  FsConfig config;
  config.seed = 11;
  Harness h(config);
  const FlowSpec flow = numbered_flow(21);
  const Key key = key_of(flow);
  const uint64_t hash = hash_of(flow, config.seed);
  const uint32_t stored[4] = {1, 1, 1, 1};
  const uint32_t written[4] = {2, 3, 4, 5};
  FsPacket p1 = h.send(flow, kTcpAck);
  check(h.dispatch(p1, kNotFound, key_line(key)), "NOT_FOUND before the key is stored");
  Line line;
  const int entry = h.ref.preload(key, hash, stored, 0, 4, false, &line);
  h.ref.retire(p1.id, kInsert, 2, written, false);
  FsPacket p2 = h.send(flow, kTcpAck);
  Line expected = key_line(key);
  expected[kLineHw] = kHwValid | 2 << 2;
  put32(expected.data() + kLineStamp, stamp_of(p1.timestamp));
  for (unsigned i = 0; i < 4; i++) put32(expected.data() + kLineState + 4 * i, written[i]);
  check(!h.dispatch(p2, kHit, line), "the stored line is refused after the insert");
  check(h.dispatch(p2, kHit, expected), "insert over the stored entry acts as write");
  check(h.ref.inserts() == 0, "no insert counted");

  // A poisoned entry stored meanwhile keeps its line
  const FlowSpec sick = numbered_flow(22);
  FsPacket q1 = h.send(sick, kTcpAck);
  check(h.dispatch(q1, kNotFound, key_line(key_of(sick))), "NOT_FOUND before the poisoned key is stored");
  Line sick_line;
  h.ref.preload(key_of(sick), hash_of(sick, config.seed), stored, 1, 4, true, &sick_line);
  h.ref.retire(q1.id, kInsert, 2, written, false);
  FsPacket q2 = h.send(sick, kTcpAck);
  check(h.dispatch(q2, kPoisoned, sick_line), "insert onto a poisoned entry changes nothing");

  // A bucket with two entries of the key
  std::map<uint64_t, Line> dram;
  const uint32_t bucket = h.ref.bucket_of(hash);
  Line &row = dram[h.ref.bucket_address(bucket)];
  put64(row.data() + 8 * (entry % 8), kSlotValid | (hash >> 32));
  put64(row.data() + 8 * (entry % 8 + 1), kSlotValid | (hash >> 32));
  dram[h.ref.entry_address(unsigned(entry))] = expected;
  dram[h.ref.entry_address(unsigned(entry) + 1)] = expected;
  const uint32_t sick_bucket = h.ref.bucket_of(hash_of(sick, config.seed));
  put64(dram[h.ref.bucket_address(sick_bucket)].data(), kSlotValid | (hash_of(sick, config.seed) >> 32));
  dram[h.ref.entry_address(sick_bucket * 8)] = sick_line;
  auto reader = [&](uint64_t address) {
    auto found = dram.find(address);
    return found == dram.end() ? Line{} : found->second;
  };
  bool doubled = false;
  for (const std::string &error : h.ref.check_dram(reader)) {
    if (error.find("entries of one key") != std::string::npos) doubled = true;
  }
  check(doubled, "two entries of one key in a bucket are reported");
  put64(dram[h.ref.bucket_address(bucket)].data() + 8 * (entry % 8 + 1), 0);
  const auto errors = h.ref.check_dram(reader);
  check(errors.empty(), "one entry of each key is accepted");
  for (const auto &error : errors) std::printf("    %s\n", error.c_str());
}

// A pair whose reply arrives before the pairing packet's record may run before or after it
void test_partner_pending() {
  std::printf("partner commands: free before the record, fixed after it\n");
  FsConfig config;
  config.seed = 0x5eed;
  config.bucket_log2 = 6;
  const FlowSpec original = numbered_flow(70);
  FlowSpec reply;
  reply.src = original.dst;
  reply.dst = 0xac100046;
  reply.sport = original.dport;
  reply.dport = 40070;
  const uint32_t state[4] = {1, 2, 3, 4};

  PartnerCommand command;
  command.command = kPartnerPair;
  command.age_class = 6;
  command.results = 1;
  command.result0 = 1u | 1u << 10 | 1u << 12;
  command.words[0] = 0x460010ac;
  command.words[8] = 40070;
  for (unsigned i = 0; i < 4; i++) command.state[i] = 0x700 + i;

  for (unsigned order = 0; order < 3; order++) {
    Harness h(config);
    Line line;
    h.ref.preload(key_of(original), hash_of(original, config.seed), state, 3, 4, false, &line);
    FsPacket o = h.send(original, kTcpAck, 10);
    check(h.dispatch(o, kHit, line), "original found");
    h.ref.retire(o.id, kWrite, 3, state, false);
    const PartnerOutcome made = h.ref.partner(o.id, false, command);
    check(made.made && made.pending && made.key == key_of(reply), "pair pending under the reply key");

    // The reply arrives before the record (orders 0 and 1) or after it (order 2)
    FsPacket r = h.send(reply, kTcpAck, order < 2 ? 20 : 40);
    h.ref.partner_recorded(o.id, 30);
    Line pair_line = key_line(key_of(reply));
    pair_line[kLineHw] = uint8_t(kHwValid | kHwReply | 6 << 2);
    put32(pair_line.data() + kLineStamp, stamp_of(o.timestamp));
    for (unsigned i = 0; i < 4; i++) put32(pair_line.data() + kLineState + 4 * i, 0x700 + i);
    if (order == 0) {
      check(h.dispatch(r, kNotFound, key_line(key_of(reply))), "early reply ahead of the pair");
      check(h.ref.partners_pending() == 1, "pair still pending behind the early reply");
    } else if (order == 1) {
      check(h.dispatch(r, kHit, pair_line), "early reply behind the pair");
      check(h.ref.partners_pending() == 0, "pair carried out before the early reply");
    } else {
      check(!h.dispatch(r, kNotFound, key_line(key_of(reply))), "late reply ahead of the pair is refused");
      check(h.dispatch(r, kHit, pair_line), "late reply behind the pair");
    }
    h.ref.retire(r.id, kDiscard, 6, state, false);
    h.ref.run_partners();
    check(!h.ref.partner_outcome(o.id).failed && h.ref.exists(key_of(reply)), "pair inserted the reply entry");
    check(!h.ref.partner_failed(o.id), "a failure log of a pair that inserted is refused");
  }

  // Two pairs into the last free slot: the later one may fail once the earlier has run
  FsConfig single = config;
  single.bucket_log2 = 0;
  Harness h(single);
  Line line;
  for (const FlowSpec &flow : same_bits(original, single.seed, 0, 7, 71000)) {
    h.ref.preload(key_of(flow), hash_of(flow, single.seed), state, 1, 4, false, &line);
  }
  uint64_t ids[2] = {};
  for (unsigned n = 0; n < 2; n++) {
    FsPacket o = h.send(numbered_flow(72000 + n), kTcpAck);
    check(h.dispatch(o, kNotFound, key_line(o.key)), "pairing packet not found");
    h.ref.retire(o.id, kDiscard, 0, state, false);
    PartnerCommand second = command;
    second.words[0] = 0x500010ac + (n << 24);
    h.ref.partner(o.id, false, second);
    ids[n] = o.id;
  }
  check(h.ref.partner_failed(ids[1]), "the later pair fails after the earlier filled the bucket");
  check(h.ref.partners_pending() == 0 && !h.ref.partner_outcome(ids[0]).failed, "the earlier pair inserted");

  // A pair onto a lock twin of a live flow may fail on ALIAS
  Harness t(config);
  const FlowSpec twin = lock_twin(original, config.seed, 0);
  t.ref.preload(key_of(original), hash_of(original, config.seed), state, 3, 4, false, &line);
  FsPacket o = t.send(original, kTcpAck);
  check(t.dispatch(o, kHit, line), "original found");
  t.ref.retire(o.id, kWrite, 3, state, false);
  PartnerCommand to_twin = command;
  to_twin.result0 = 1u | 0xfu << 10;
  to_twin.words[0] = twin.src >> 24 | (twin.src >> 16 & 0xff) << 8 | (twin.src >> 8 & 0xff) << 16 | (twin.src & 0xff) << 24;
  to_twin.words[4] = twin.dst >> 24 | (twin.dst >> 16 & 0xff) << 8 | (twin.dst >> 8 & 0xff) << 16 | (twin.dst & 0xff) << 24;
  to_twin.words[8] = twin.sport | uint32_t(twin.dport) << 16;
  check(t.ref.partner(o.id, false, to_twin).key == key_of(twin), "partner key is the twin's key");
  check(t.ref.partner_failed(o.id), "a pair onto a lock twin may fail");
  check(!t.ref.exists(key_of(twin)), "the failed pair changed nothing");
}

}  // namespace

int main() {
  test_hash();
  test_twins();
  test_order();
  test_full_and_errors();
  test_alias_and_dram();
  test_insert_existing();
  test_partner_pending();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
