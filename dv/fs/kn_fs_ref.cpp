// Flow-state reference
#include "kn_fs_ref.h"

#include <cstdio>
#include <cstring>
#include <memory>

#include "kn_parse_model.h"

namespace kn {
namespace fs {

namespace {

const char *const kStatusNames[8] = {"HIT",          "NEW",      "NOT_FOUND", "TABLE_FULL",
                                     "LOOKUP_ERROR", "POISONED", "ALIAS",     "NO_FLOW"};

struct Choice {
  unsigned status = 0;
  Line line{};
  bool any_stamp = false;
  bool zero_stamp_too = false;
  bool any_state = false;
  const char *why = "";
};

bool same_line(const Choice &choice, const Line &seen) {
  for (unsigned i = 0; i < 64; i++) {
    const bool stamp = i >= kLineStamp && i < kLineStamp + 4;
    if (choice.any_state && i == kLineHw && (choice.line[i] & 3) == (seen[i] & 3)) continue;
    if (choice.any_state && i > kLineHw) continue;
    if (stamp && choice.any_stamp) continue;
    if (choice.line[i] == seen[i]) continue;
    if (stamp && choice.zero_stamp_too && get32(seen.data() + kLineStamp) == 0) continue;
    return false;
  }
  return true;
}

Line own_key_line(const Key &key) {
  Line line{};
  std::memcpy(line.data(), key.data(), 40);
  return line;
}

}  // namespace

const char *status_name(unsigned status) { return status < 8 ? kStatusNames[status] : "?"; }

const char *age_name(unsigned result) {
  static const char *const names[4] = {"KEPT", "EXPIRED", "SKIPPED", "GONE"};
  return result < 4 ? names[result] : "?";
}

uint32_t stamp_of(uint64_t timestamp) { return uint32_t(timestamp >> 20); }

uint32_t get32(const uint8_t *bytes) {
  return bytes[0] | bytes[1] << 8 | bytes[2] << 16 | uint32_t(bytes[3]) << 24;
}

void put32(uint8_t *bytes, uint32_t value) {
  for (unsigned i = 0; i < 4; i++) bytes[i] = uint8_t(value >> (8 * i));
}

uint64_t get64(const uint8_t *bytes) { return get32(bytes) | uint64_t(get32(bytes + 4)) << 32; }

void put64(uint8_t *bytes, uint64_t value) {
  put32(bytes, uint32_t(value));
  put32(bytes + 4, uint32_t(value >> 32));
}

std::string line_text(const Line &line) {
  std::string text;
  char word[12];
  for (unsigned i = 0; i < 16; i++) {
    std::snprintf(word, sizeof word, "%s%08x", i ? " " : "", get32(line.data() + 4 * i));
    text += word;
  }
  return text;
}

FsRef::FsRef(const FsConfig &config) : config_(config) {}

bool FsRef::exists(const Key &key) const {
  auto found = flows_.find(key);
  return found != flows_.end() && found->second.exists;
}

Line FsRef::newest(const Key &key) const {
  auto found = flows_.find(key);
  return found == flows_.end() ? Line{} : found->second.line;
}

unsigned FsRef::pending() const {
  unsigned count = 0;
  for (const auto &item : records_) count += item.second.retired ? 0 : 1;
  return count;
}

int FsRef::preload(const Key &key, uint64_t hash, const uint32_t state[4], unsigned age_class,
                   uint32_t stamp, bool poison, Line *line, bool reply) {
  const uint32_t bucket_index = bucket_of(hash);
  Bucket &bucket = buckets_[bucket_index];
  std::set<unsigned> used;
  for (const Key &member : bucket.members) {
    if (flows_[member].preload_entry >= 0) used.insert(unsigned(flows_[member].preload_entry & 7));
  }
  if (bucket.members.size() >= 8) return -1;
  unsigned way = 0;
  while (used.count(way)) way++;

  Flow &flow = flows_[key];
  flow = Flow();
  flow.exists = true;
  set_hash(key, flow, hash);
  flow.preload_entry = int(bucket_index * 8 + way);
  flow.line = own_key_line(key);
  flow.line[kLineHw] = uint8_t(kHwValid | (poison ? kHwPoison : 0) | (reply ? kHwReply : 0) | (age_class & 7) << 2);
  put32(flow.line.data() + kLineStamp, stamp);
  for (unsigned i = 0; i < 4; i++) put32(flow.line.data() + kLineState + 4 * i, state[i]);
  flow.history.push_back(flow.line);
  bucket.members.insert(key);
  *line = flow.line;
  return flow.preload_entry;
}

void FsRef::poison(const Key &key) {
  auto found = flows_.find(key);
  if (found == flows_.end() || !found->second.exists) return;
  found->second.line[kLineHw] |= kHwPoison;
  found->second.history.push_back(found->second.line);
}

void FsRef::adopt(const Key &key, uint64_t hash, uint32_t entry, const Line &line) {
  Flow &flow = flows_[key];
  flow = Flow();
  flow.exists = true;
  set_hash(key, flow, hash);
  flow.preload_entry = int(entry);
  flow.line = line;
  flow.history.push_back(line);
  buckets_[bucket_of(hash)].members.insert(key);
}

void FsRef::set_read_error(uint64_t address, bool on) {
  if (on) {
    read_errors_.insert(address & ~63ull);
  } else {
    read_errors_.erase(address & ~63ull);
  }
}

void FsRef::lose_write(const Key &key) {
  Flow &flow = flows_[key];
  flow.line[kLineHw] |= kHwPoison;
  flow.state_open = true;
}

void FsRef::replace_line(const Key &key, const Line &line) {
  Flow &flow = flows_[key];
  flow.line = line;
  flow.history.push_back(line);
}

void FsRef::arrive(const FsPacket &packet, uint64_t cycle) {
  FsRecord &record = records_[packet.id];
  record = FsRecord();
  record.packet = packet;
  record.arrival_cycle = cycle;
  if (packet.flow_key && packet.syn) waiting_syn_.insert(packet.id);
}

bool FsRef::may_error(const FsPacket &packet) const {
  const uint32_t bucket = bucket_of(packet.hash);
  if (read_errors_.count(bucket_address(bucket))) return true;
  for (unsigned way = 0; way < 8; way++) {
    if (read_errors_.count(entry_address(bucket * 8 + way))) return true;
  }
  return false;
}

void FsRef::create(const FsPacket &packet, const uint32_t state[4], unsigned age_class) {
  Flow &flow = flows_[packet.key];
  flow.exists = true;
  set_hash(packet.key, flow, packet.hash);
  flow.stamp_open = false;
  flow.preload_entry = -1;
  flow.line = own_key_line(packet.key);
  flow.line[kLineHw] = uint8_t(kHwValid | (age_class & 7) << 2);
  put32(flow.line.data() + kLineStamp, stamp_of(packet.timestamp));
  for (unsigned i = 0; i < 4; i++) put32(flow.line.data() + kLineState + 4 * i, state[i]);
  flow.history.clear();
  flow.history.push_back(flow.line);
  Bucket &bucket = buckets_[bucket_of(packet.hash)];
  bucket.members.insert(packet.key);
  bucket.recent_inserts++;
  inserts_++;
}

// Index each flow by its lock identity, so that an alias search reads one lock's flows
void FsRef::set_hash(const Key &key, Flow &flow, uint64_t hash) {
  auto indexed = lock_of_.find(key);
  if (indexed != lock_of_.end()) {
    auto members = lock_members_.find(indexed->second);
    members->second.erase(key);
    if (members->second.empty()) lock_members_.erase(members);
  }
  flow.hash = hash;
  lock_of_[key] = hash & kLockMask;
  lock_members_[hash & kLockMask].insert(key);
}

// Visit the flows whose hash shares a lock identity, in key order. Flows created without a hash
// read zero, so lock identity zero searches every flow.
void FsRef::for_lock(uint64_t hash, const std::function<void(const Key &, Flow &)> &visit) {
  const uint64_t lock = hash & kLockMask;
  if (lock == 0) {
    for (auto &item : flows_) {
      if ((item.second.hash & kLockMask) == 0) visit(item.first, item.second);
    }
    return;
  }
  auto members = lock_members_.find(lock);
  if (members == lock_members_.end()) return;
  for (const Key &key : members->second) visit(key, flows_.at(key));
}

void FsRef::erase(const Key &key) {
  Flow &flow = flows_[key];
  flow.exists = false;
  flow.preload_entry = -1;
  Bucket &bucket = buckets_[bucket_of(flow.hash)];
  bucket.members.erase(key);
  bucket.recent_deletes++;
  deletes_++;
}

unsigned FsRef::age_check(const Key &key, uint32_t now, const std::array<uint32_t, 8> &timeout) {
  for (const auto &item : records_) {
    const FsPacket &packet = item.second.packet;
    if (packet.flow_key && packet.key == key && !item.second.retired) return kAgeSkipped;
  }
  if (!exists(key)) return kAgeGone;

  // Compare the idle time with the class timeout, modulo 2^32. A stamp newer than the check's
  // own (a packet that arrived after the check was queued) counts as no idle time.
  const Line &line = flows_.at(key).line;
  const uint32_t difference = now - get32(line.data() + kLineStamp);
  const uint32_t idle = int32_t(difference) < 0 ? 0 : difference;
  if (idle <= timeout[line[kLineHw] >> 2 & 7]) return kAgeKept;
  erase(key);
  return kAgeExpired;
}

unsigned FsRef::age_choices(const Key &key, uint32_t now, const std::array<uint32_t, 8> &timeout) {
  age_branches_.clear();
  std::vector<size_t> mine;
  for (size_t i = 0; i < pending_partners_.size(); i++) {
    if (pending_partners_[i].outcome.key == key) mine.push_back(i);
  }
  if (mine.empty()) return 1u << age_check(key, now, timeout);

  // A command may hold the lock, or the check may come before or after each command
  unsigned mask = 1u << kAgeSkipped;
  for (size_t count = 0; count <= mine.size(); count++) {
    std::shared_ptr<FsRef> branch(new FsRef(*this));
    branch->age_branches_.clear();
    for (size_t n = 0; n < count; n++) branch->run_partner(mine[n] - n, false);
    const unsigned result = branch->age_check(key, now, timeout);
    mask |= 1u << result;
    age_branches_.push_back({result, branch});
  }
  return mask;
}

void FsRef::age_outcome(unsigned result) {
  if (age_branches_.empty() || result == kAgeSkipped) {
    age_branches_.clear();
    return;
  }
  for (const auto &branch : age_branches_) {
    if (branch.first != result) continue;
    const std::shared_ptr<FsRef> chosen = branch.second;
    *this = *chosen;
    age_branches_.clear();
    return;
  }
  age_branches_.clear();
}

void FsRef::settle() {
  for (auto &item : buckets_) {
    item.second.recent_deletes = 0;
    item.second.recent_inserts = 0;
  }
}

std::string FsRef::expect_text(const FsRecord &record,
                               const std::vector<std::pair<unsigned, Line>> &choices,
                               unsigned status, const Line &seen) const {
  char head[96];
  std::snprintf(head, sizeof head, "packet %llu hash %016llx: seen %s",
                (unsigned long long)record.packet.id, (unsigned long long)record.packet.hash,
                status_name(status));
  std::string text = head;
  text += "\n    seen     " + line_text(seen);
  for (const auto &choice : choices) {
    text += "\n    allowed  " + line_text(choice.second) + " as " + status_name(choice.first);
  }
  return text;
}

std::string FsRef::dispatch(uint64_t id, unsigned status, const uint32_t words[16]) {
  auto found = records_.find(id);
  if (found == records_.end() || !found->second.packet.flow_key) return dispatch_now(id, status, words);
  const FsRecord &record = found->second;

  // Find the pending commands on the packet's key. Those recorded before it arrived have
  // entered the lock stage ahead of it and must have run.
  std::vector<size_t> mine;
  size_t required = 0;
  for (size_t i = 0; i < pending_partners_.size(); i++) {
    const PendingPartner &pending = pending_partners_[i];
    if (pending.outcome.key != record.packet.key) continue;
    mine.push_back(i);
    if (pending.recorded && pending.record_cycle < record.arrival_cycle) required = mine.size();
  }
  if (mine.empty()) return dispatch_now(id, status, words);

  // Try each number of commands carried out ahead of the packet, fewest first, and follow the
  // first that allows the dispatch. A command that may fail freely is tried failed as well.
  std::string first_error;
  std::unique_ptr<FsRef> stamp_branch;
  std::string stamp_error;
  for (size_t count = required; count <= mine.size(); count++) {
    for (unsigned failing = 0; failing < 2; failing++) {
      std::unique_ptr<FsRef> branch(new FsRef(*this));
      bool possible = true;
      for (size_t n = 0; n < count && possible; n++) {
        const bool free_failure = failing && branch->may_fail_freely(branch->pending_partners_[mine[n] - n]);
        if (failing && !free_failure) possible = false;
        branch->run_partner(mine[n] - n, free_failure);
      }
      if (!possible || (failing && count == 0)) continue;
      const std::string error = branch->dispatch_now(id, status, words);
      if (branch->records_.at(id).dispatched) {
        if (required == 0) (count == 0 ? branch->free_ahead_ : branch->free_behind_)++;
        if (error.empty()) {
          *this = *branch;
          return "";
        }
        if (!stamp_branch) {
          stamp_branch = std::move(branch);
          stamp_error = error;
        }
      } else if (first_error.empty()) {
        first_error = error;
      }
    }
  }
  if (stamp_branch) {
    *this = *stamp_branch;
    return stamp_error;
  }
  return first_error;
}

std::string FsRef::dispatch_now(uint64_t id, unsigned status, const uint32_t words[16]) {
  auto found = records_.find(id);
  if (found == records_.end()) return "dispatch of a packet that never arrived";
  FsRecord &record = found->second;
  if (record.dispatched) return "second dispatch of one packet";
  const FsPacket &packet = record.packet;
  Line seen{};
  for (unsigned i = 0; i < 16; i++) put32(seen.data() + 4 * i, words[i]);

  // Gather every outcome the specification allows
  std::vector<Choice> choices;
  auto add = [&](unsigned choice_status, const Line &line, const char *why) {
    Choice choice;
    choice.status = choice_status;
    choice.line = line;
    choice.why = why;
    choices.push_back(choice);
    return &choices.back();
  };
  const uint32_t bucket_index = bucket_of(packet.hash);
  Bucket &bucket = buckets_[bucket_index];
  Flow *flow = nullptr;
  if (!packet.flow_key) {
    add(kNoFlow, own_key_line(packet.key), "no flow key");
  } else {
    flow = &flows_[packet.key];
    set_hash(packet.key, *flow, packet.hash);
    if (flow->exists) {
      const bool poisoned = flow->line[kLineHw] & kHwPoison;
      Choice *found_choice = add(poisoned ? kPoisoned : kHit, flow->line, "found");
      found_choice->any_stamp = flow->stamp_open;
      found_choice->any_state = flow->state_open;
    } else if (config_.auto_insert && packet.syn) {
      unsigned others = 0;
      for (uint64_t other_id : waiting_syn_) {
        const FsPacket &other = records_.at(other_id).packet;
        if (other.key == packet.key || bucket_of(other.hash) != bucket_index) continue;
        if (!exists(other.key)) others++;
      }
      const unsigned count = unsigned(bucket.members.size());
      const unsigned low = count > bucket.recent_inserts ? count - bucket.recent_inserts : 0;
      const unsigned high = count + bucket.recent_deletes + others + pending_pairs_in(bucket_index);
      if (low < 8) {
        Line line = own_key_line(packet.key);
        line[kLineHw] = kHwValid;
        put32(line.data() + kLineStamp, stamp_of(packet.timestamp));
        add(kNew, line, "auto-insert")->zero_stamp_too = true;
      }
      if (high >= 8) add(kTableFull, own_key_line(packet.key), "bucket full");
    } else {
      add(kNotFound, own_key_line(packet.key), "not in the table");
    }
    if (may_error(packet)) add(kLookupError, own_key_line(packet.key), "read error");

    // Another flow of the same lock identity may hold the cache line
    for_lock(packet.hash, [&](const Key &key, Flow &other) {
      if (key == packet.key || !other.exists) return;
      add(kAlias, other.line, "alias")->any_stamp = true;
    });
  }

  const Choice *match = nullptr;
  for (const Choice &choice : choices) {
    if (choice.status == status && same_line(choice, seen)) {
      match = &choice;
      break;
    }
  }
  // A choice that differs only in the stamp word is reported, and the run follows it
  std::string stamp_error;
  if (!match) {
    for (const Choice &choice : choices) {
      Choice loose = choice;
      loose.any_stamp = true;
      if (choice.status == status && same_line(loose, seen)) {
        match = &choice;
        char text[160];
        std::snprintf(text, sizeof text,
                      "packet %llu %s: bank word 27 (stamp before the lookup) expected %08x seen %08x",
                      (unsigned long long)packet.id, status_name(status), get32(choice.line.data() + kLineStamp),
                      get32(seen.data() + kLineStamp));
        stamp_error = text;
        break;
      }
    }
  }
  if (!match) {
    std::vector<std::pair<unsigned, Line>> listed;
    for (const Choice &choice : choices) listed.push_back({choice.status, choice.line});
    return expect_text(record, listed, status, seen);
  }

  // Apply the lookup's own effects
  record.dispatched = true;
  waiting_syn_.erase(id);
  record.status = status;
  record.line = seen;
  record.note = match->why;
  switch (status) {
    case kHit:
    case kPoisoned:
      if (flow->state_open) flow->line = seen;
      flow->state_open = false;
      put32(flow->line.data() + kLineStamp, stamp_of(packet.timestamp));
      flow->stamp_open = false;
      flow->history.push_back(flow->line);
      break;
    case kNew: {
      const uint32_t zero[4] = {};
      create(packet, zero, 0);
      break;
    }
    case kAlias:
      for_lock(packet.hash, [&](const Key &key, Flow &other) {
        if (key != packet.key) other.stamp_open = true;
      });
      break;
    default:
      break;
  }
  return stamp_error;
}

void FsRef::retire(uint64_t id, unsigned disposition, unsigned age_class, const uint32_t state[4],
                   bool fault) {
  FsRecord &record = records_.at(id);
  record.retired = true;
  const FsPacket &packet = record.packet;
  if (fault || !packet.flow_key) return;
  if (disposition > kRelearn) disposition = kDiscard;

  switch (record.status) {
    case kHit:
    case kNew:
    case kPoisoned: {
      Flow &flow = flows_[packet.key];
      if (disposition == kDelete) {
        erase(packet.key);
        return;
      }
      if (disposition != kDiscard) {
        for (unsigned i = 0; i < 4; i++) put32(flow.line.data() + kLineState + 4 * i, state[i]);
      }
      if (disposition == kRelearn) flow.line[kLineHw] &= uint8_t(~kHwPoison);
      flow.line[kLineHw] = uint8_t((flow.line[kLineHw] & ~0x1c) | (age_class & 7) << 2);
      put32(flow.line.data() + kLineStamp, stamp_of(packet.timestamp));
      flow.stamp_open = false;
      flow.history.push_back(flow.line);
      return;
    }
    case kNotFound:
    case kTableFull: {
      if (disposition != kInsert) return;

      // An insert of a flow that exists acts as write, and a poisoned entry takes nothing
      if (exists(packet.key)) {
        Flow &flow = flows_[packet.key];
        if (flow.line[kLineHw] & kHwPoison) return;
        for (unsigned i = 0; i < 4; i++) put32(flow.line.data() + kLineState + 4 * i, state[i]);
        flow.line[kLineHw] = uint8_t((flow.line[kLineHw] & ~0x1c) | (age_class & 7) << 2);
        put32(flow.line.data() + kLineStamp, stamp_of(packet.timestamp));
        flow.stamp_open = false;
        flow.state_open = false;
        flow.history.push_back(flow.line);
        return;
      }
      if (buckets_[bucket_of(packet.hash)].members.size() >= 8) return;
      create(packet, state, age_class);
      return;
    }
    default:
      return;
  }
}

// Partner commands
Key FsRef::partner_key(const FsPacket &packet, bool direction, const PartnerCommand &command) const {
  const Key &own = packet.key;
  const bool v4 = own[37] == 1;
  const bool ports = own[36] == 6 || own[36] == 17;
  std::array<uint8_t, 16> src{};
  std::array<uint8_t, 16> dst{};
  const unsigned src_at = direction ? 16 : 0;
  const unsigned dst_at = direction ? 0 : 16;
  std::memcpy(src.data(), own.data() + src_at, 16);
  std::memcpy(dst.data(), own.data() + dst_at, 16);
  unsigned src_port = unsigned(own[direction ? 34 : 32]) << 8 | own[direction ? 35 : 33];
  unsigned dst_port = unsigned(own[direction ? 32 : 34]) << 8 | own[direction ? 33 : 35];

  // Bank words hold addresses as byte strings, first byte lowest
  auto take = [&](std::array<uint8_t, 16> &address, unsigned word) {
    address.fill(0);
    if (v4) {
      put32(address.data() + 12, command.words[word]);
    } else {
      for (unsigned i = 0; i < 4; i++) put32(address.data() + 4 * i, command.words[word + i]);
    }
  };
  if (command.result0 >> 10 & 1) take(src, 0);
  if (command.result0 >> 11 & 1) take(dst, 4);
  if (ports && (command.result0 >> 12 & 1)) src_port = command.words[8] & 0xFFFF;
  if (ports && (command.result0 >> 13 & 1)) dst_port = command.words[8] >> 16;

  // Order the two 18-byte strings as big-endian numbers
  std::array<uint8_t, 18> src_string{};
  std::array<uint8_t, 18> dst_string{};
  std::memcpy(src_string.data(), src.data(), 16);
  std::memcpy(dst_string.data(), dst.data(), 16);
  src_string[16] = uint8_t(src_port >> 8);
  src_string[17] = uint8_t(src_port);
  dst_string[16] = uint8_t(dst_port >> 8);
  dst_string[17] = uint8_t(dst_port);
  const bool swap = src_string > dst_string;
  const auto &a = swap ? dst_string : src_string;
  const auto &b = swap ? src_string : dst_string;
  Key key{};
  std::memcpy(key.data(), a.data(), 16);
  std::memcpy(key.data() + 16, b.data(), 16);
  key[32] = a[16];
  key[33] = a[17];
  key[34] = b[16];
  key[35] = b[17];
  key[36] = own[36];
  key[37] = own[37];
  return key;
}

PartnerOutcome FsRef::partner(uint64_t id, bool direction, const PartnerCommand &command) {
  PartnerOutcome outcome;
  const FsRecord &record = records_.at(id);
  const FsPacket &packet = record.packet;
  if (command.command != kPartnerPair && command.command != kPartnerUnpair) return outcome;
  if (!packet.flow_key) return outcome;
  outcome.made = true;
  if (command.results == 0) {
    outcome.failed = true;
    outcome.what = "no result word";
    partner_outcomes_[id] = outcome;
    return outcome;
  }
  outcome.key = partner_key(packet, direction, command);
  outcome.hash = flow_hash(outcome.key.data(), 40, config_.seed);
  outcome.bucket = bucket_of(outcome.hash);
  outcome.pending = true;
  outcome.what = "pending";

  PendingPartner pending;
  pending.id = id;
  pending.outcome = outcome;
  pending.command = command;
  const bool own_line = record.status == kHit || record.status == kNew || record.status == kPoisoned;
  pending.own_marker = own_line ? (record.line[kLineHw] & kHwReply) : 0;
  pending.stamp = stamp_of(packet.timestamp);
  pending_partners_.push_back(pending);
  partner_outcomes_[id] = outcome;
  return outcome;
}

void FsRef::partner_recorded(uint64_t id, uint64_t cycle) {
  for (PendingPartner &pending : pending_partners_) {
    if (pending.id != id) continue;
    pending.recorded = true;
    pending.record_cycle = cycle;
  }
}

PartnerOutcome FsRef::partner_outcome(uint64_t id) const {
  auto found = partner_outcomes_.find(id);
  return found == partner_outcomes_.end() ? PartnerOutcome() : found->second;
}

void FsRef::run_partners() {
  while (!pending_partners_.empty()) run_partner(0, false);
}

unsigned FsRef::pending_pairs_in(uint32_t bucket) const {
  unsigned count = 0;
  for (const PendingPartner &pending : pending_partners_) {
    count += pending.command.command == kPartnerPair && pending.outcome.bucket == bucket && !exists(pending.outcome.key);
  }
  return count;
}

// A partner lookup ends in ALIAS when a lock twin's line is on chip, and in LOOKUP_ERROR when
// a read of its bucket fails. The reference does not model the cache, so both are free.
bool FsRef::may_fail_freely(const PendingPartner &pending) const {
  FsPacket probe;
  probe.key = pending.outcome.key;
  probe.hash = pending.outcome.hash;
  if (may_error(probe)) return true;
  for (const auto &item : flows_) {
    if (item.first == pending.outcome.key || !item.second.exists) continue;
    if ((item.second.hash & kLockMask) == (pending.outcome.hash & kLockMask)) return true;
  }
  return false;
}

size_t FsRef::run_ahead(size_t at, const std::function<bool(const PendingPartner &)> &which) {
  for (size_t i = 0; i < at;) {
    if (which(pending_partners_[i])) {
      run_partner(i, false);
      at--;
    } else {
      i++;
    }
  }
  return at;
}

bool FsRef::partner_failed(uint64_t id) {
  auto known = partner_outcomes_.find(id);
  if (known == partner_outcomes_.end()) return false;
  if (!known->second.pending) return known->second.failed;

  // Carry out the earlier commands on the same key, then this one as it stands now
  size_t index = 0;
  while (index < pending_partners_.size() && pending_partners_[index].id != id) index++;
  if (index == pending_partners_.size()) return false;
  const PartnerOutcome own = pending_partners_[index].outcome;
  FsRef branch(*this);
  const size_t at = branch.run_ahead(index, [&](const PendingPartner &earlier) { return earlier.outcome.key == own.key; });
  FsRef normal(branch);
  if (normal.run_partner(at, false).failed) {
    *this = normal;
    return true;
  }

  // Earlier pairs into the same bucket may have filled it first
  FsRef filled(branch);
  const size_t filled_at = filled.run_ahead(at, [&](const PendingPartner &earlier) {
    return earlier.outcome.bucket == own.bucket && earlier.command.command == kPartnerPair;
  });
  if (filled.run_partner(filled_at, false).failed) {
    *this = filled;
    return true;
  }
  if (!branch.may_fail_freely(branch.pending_partners_[at])) return false;
  branch.run_partner(at, true);
  *this = branch;
  return true;
}

PartnerOutcome FsRef::run_partner(size_t index, bool free_failure) {
  const PendingPartner pending = pending_partners_[index];
  pending_partners_.erase(pending_partners_.begin() + long(index));
  PartnerOutcome outcome = pending.outcome;
  outcome.pending = false;
  const PartnerCommand &command = pending.command;
  const uint32_t stamp = pending.stamp;

  // A lookup that ended in ALIAS or LOOKUP_ERROR changes nothing in the partner entry
  if (free_failure) {
    outcome.failed = true;
    outcome.what = "alias or read error";
    for_lock(outcome.hash, [&](const Key &key, Flow &other) {
      if (key != outcome.key && other.exists) other.stamp_open = true;
    });
    partner_outcomes_[pending.id] = outcome;
    return outcome;
  }

  Flow &flow = flows_[outcome.key];
  set_hash(outcome.key, flow, outcome.hash);
  if (command.command == kPartnerPair) {
    if (flow.exists && !(flow.line[kLineHw] & (kHwReply | kHwPoison))) {
      // An original-direction entry is left as it was, but the partner lookup stamps it
      put32(flow.line.data() + kLineStamp, stamp);
      flow.stamp_open = false;
      flow.history.push_back(flow.line);
      outcome.failed = true;
      outcome.what = "original-direction entry";
    } else if (!flow.exists && buckets_[outcome.bucket].members.size() >= 8) {
      outcome.failed = true;
      outcome.what = "bucket full";
    } else {
      const bool inserted = !flow.exists;
      if (inserted) {
        FsPacket made = records_.at(pending.id).packet;
        made.key = outcome.key;
        made.hash = outcome.hash;
        create(made, command.state, command.age_class);
        outcome.what = "inserted";
      } else {
        outcome.what = (flow.line[kLineHw] & kHwPoison) ? "relearned" : "replaced";
      }
      Line line{};
      std::memcpy(line.data(), outcome.key.data(), 40);
      line[kLineHw] = uint8_t(kHwValid | kHwReply | (command.age_class & 7) << 2);
      put32(line.data() + kLineStamp, stamp);
      for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, command.state[i]);
      flow.line = line;
      flow.stamp_open = false;
      flow.state_open = false;
      if (inserted) {
        flow.history.back() = line;
      } else {
        flow.history.push_back(line);
      }
    }
    partner_outcomes_[pending.id] = outcome;
    return outcome;
  }

  // Unpair deletes an entry whose reply marker differs from the retiring flow's
  if (!flow.exists) {
    outcome.what = "absent";
  } else if ((flow.line[kLineHw] & kHwReply) != pending.own_marker) {
    erase(outcome.key);
    outcome.what = "deleted";
  } else {
    put32(flow.line.data() + kLineStamp, stamp);
    flow.stamp_open = false;
    flow.history.push_back(flow.line);
    outcome.what = "kept";
  }
  partner_outcomes_[pending.id] = outcome;
  return outcome;
}

std::string FsRef::check_index(uint64_t id, unsigned status, uint32_t index) {
  const FsRecord &record = records_.at(id);
  char text[160];
  if (status != kHit && status != kNew && status != kPoisoned) {
    if (index == 0) return "";
    std::snprintf(text, sizeof text, "packet %llu %s: bank word 26 entry index %u, expected zero",
                  (unsigned long long)id, status_name(status), index);
    return text;
  }
  Flow &flow = flows_[record.packet.key];
  const uint32_t bucket = bucket_of(record.packet.hash);
  if (index / 8 != bucket) {
    std::snprintf(text, sizeof text, "packet %llu %s: entry index %u is not in bucket %u",
                  (unsigned long long)id, status_name(status), index, bucket);
    return text;
  }
  if (flow.preload_entry < 0) {
    flow.preload_entry = int(index);
    return "";
  }
  if (unsigned(flow.preload_entry) == index) return "";
  std::snprintf(text, sizeof text, "packet %llu %s: entry index %u, expected %d", (unsigned long long)id,
                status_name(status), index, flow.preload_entry);
  return text;
}

std::vector<std::string> FsRef::check_dram(const std::function<Line(uint64_t)> &read_line) const {
  std::vector<std::string> errors;
  char text[200];
  for (const auto &item : buckets_) {
    const uint32_t bucket_index = item.first;
    const Line bucket_line = read_line(bucket_address(bucket_index));
    std::set<unsigned> valid;
    for (unsigned way = 0; way < 8; way++) {
      const uint64_t slot = get64(bucket_line.data() + 8 * way);
      if (slot & ~(kSlotValid | kSlotPoison | 0xFFFFFFFFull)) {
        std::snprintf(text, sizeof text, "bucket %u slot %u has reserved bits set (%016llx)",
                      bucket_index, way, (unsigned long long)slot);
        errors.push_back(text);
      }
      if (slot & kSlotValid) valid.insert(way);
    }

    // No bucket holds two entries of one key
    std::map<Key, unsigned> holders;
    for (unsigned way : valid) {
      const Line entry = read_line(entry_address(bucket_index * 8 + way));
      Key key;
      std::memcpy(key.data(), entry.data(), 40);
      if (!(entry[kLineHw] & kHwValid)) continue;
      auto first = holders.emplace(key, way);
      if (!first.second) {
        std::snprintf(text, sizeof text, "bucket %u slots %u and %u hold entries of one key", bucket_index,
                      first.first->second, way);
        errors.push_back(text);
      }
    }

    // Every live flow owns exactly one valid slot whose entry holds its key
    for (const Key &member : item.second.members) {
      const Flow &flow = flows_.at(member);
      std::vector<unsigned> owners;
      for (unsigned way : valid) {
        const uint64_t slot = get64(bucket_line.data() + 8 * way);
        if (uint32_t(slot) != uint32_t(flow.hash >> 32)) continue;
        const Line entry = read_line(entry_address(bucket_index * 8 + way));
        if (std::memcmp(entry.data(), member.data(), 40) == 0) owners.push_back(way);
      }
      if (owners.size() != 1) {
        std::snprintf(text, sizeof text, "bucket %u: flow with hash %016llx has %zu slots", bucket_index,
                      (unsigned long long)flow.hash, owners.size());
        errors.push_back(text);
        continue;
      }
      valid.erase(owners[0]);
      if (flow.preload_entry >= 0 && unsigned(flow.preload_entry) != bucket_index * 8 + owners[0]) {
        std::snprintf(text, sizeof text, "flow with hash %016llx was dispatched with entry index %d but owns entry %u",
                      (unsigned long long)flow.hash, flow.preload_entry, bucket_index * 8 + owners[0]);
        errors.push_back(text);
      }
      const Line entry = read_line(entry_address(bucket_index * 8 + owners[0]));
      bool known = false;
      for (const Line &version : flow.history) {
        Line masked = entry;
        Line expected = version;
        if (flow.stamp_open) {
          put32(masked.data() + kLineStamp, 0);
          put32(expected.data() + kLineStamp, 0);
        }
        if (masked == expected) known = true;
      }
      if (!known) {
        std::snprintf(text, sizeof text, "entry %u holds a line the flow never had",
                      bucket_index * 8 + owners[0]);
        errors.push_back(std::string(text) + "\n    seen    " + line_text(entry) +
                         "\n    newest  " + line_text(flow.line));
      }
    }
    for (unsigned way : valid) {
      std::snprintf(text, sizeof text, "bucket %u slot %u is valid but no live flow owns it",
                    bucket_index, way);
      errors.push_back(text);
    }
  }
  return errors;
}

}  // namespace fs
}  // namespace kn
