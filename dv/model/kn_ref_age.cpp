// Aging in the system reference model
#include "kn_ref_age.h"

#include <cstring>

namespace kn {

namespace {

constexpr unsigned kLineHw = 40;
constexpr unsigned kLineStamp = 44;
constexpr unsigned kClassShift = 2;
constexpr unsigned kClassMask = 7;
constexpr unsigned kWays = 8;

uint32_t get32(const uint8_t *bytes) {
  return bytes[0] | bytes[1] << 8 | bytes[2] << 16 | uint32_t(bytes[3]) << 24;
}

const Line kEmptyLine{};

}  // namespace

uint32_t line_stamp(const Line &line) { return get32(line.data() + kLineStamp); }

unsigned line_class(const Line &line) { return (line[kLineHw] >> kClassShift) & kClassMask; }

uint32_t RefAging::idle(const Line &line, uint32_t now) {
  const uint32_t difference = now - line_stamp(line);
  return int32_t(difference) < 0 ? 0 : difference;
}

bool RefAging::expires(const Line &line, uint32_t now) const {
  return idle(line, now) > timeouts_[line_class(line)];
}

uint32_t RefAging::newest_stamp(const RefModel &model) {
  uint32_t newest = 0;
  for (const RefPacket &packet : model.packets_) {
    const uint32_t stamp = stamp_of(packet.timestamp);
    if (int32_t(stamp - newest) > 0) newest = stamp;
  }
  return newest;
}

std::vector<uint32_t> RefAging::live(const RefModel &model) {
  std::vector<uint32_t> entries;
  for (const auto &[entry, record] : model.entries_) {
    if (record.valid) entries.push_back(entry);
  }
  return entries;
}

const Line &RefAging::line(const RefModel &model, uint32_t entry) {
  auto found = model.table_.find(model.entry_address(entry));
  return found == model.table_.end() ? kEmptyLine : found->second;
}

std::vector<uint32_t> RefAging::expired(const RefModel &model, uint32_t now) const {
  std::vector<uint32_t> entries;
  for (uint32_t entry : live(model)) {
    if (expires(line(model, entry), now)) entries.push_back(entry);
  }
  return entries;
}

unsigned RefAging::expire(RefModel &model, uint32_t now) const {
  const auto entries = expired(model, now);
  for (uint32_t entry : entries) age_out(model, entry);
  return unsigned(entries.size());
}

void RefAging::age_out(RefModel &model, uint32_t entry) {
  model.replayable_ = false;
  model.set_slot(entry / kWays, entry % kWays, 0);
  model.entries_[entry].valid = false;
  model.counters_[kCntDeletes]++;
  model.counters_[kCntAged]++;
}

// Both orders: the model keeps the flow, and a copy of it taken before the frame deletes the
// flow first and gives the alternative outputs and the entry as that order leaves it
const RefPacket &RefAging::receive_either(RefModel &model, uint32_t entry, const std::vector<uint8_t> &frame,
                                          uint64_t tuser) {
  Branch branch;
  branch.expired.reset(new RefModel(model));
  age_out(*branch.expired, entry);
  const RefPacket &gone = branch.expired->receive(frame, tuser, false);
  model.receive(frame, tuser, false);
  RefPacket &kept = model.packets_.back();
  kept.alternatives.assign(1, gone.outputs);
  kept.meter_order_free = true;
  branch.kept_counters = model.counters_;
  branch.entries.push_back(entry);
  if (gone.entry >= 0 && uint32_t(gone.entry) != entry) branch.entries.push_back(uint32_t(gone.entry));
  const uint64_t index = kept.index;
  branches_[index] = std::move(branch);
  return model.packets_.back();
}

void RefAging::copy_entry(const RefModel &from, RefModel &to, uint32_t entry) {
  const uint64_t address = from.entry_address(entry);
  auto line = from.table_.find(address);
  if (line != from.table_.end()) to.table_[address] = line->second;
  const uint64_t bucket = from.bucket_address(entry / kWays);
  auto slots = from.table_.find(bucket);
  if (slots != from.table_.end()) {
    std::memcpy(to.line_at(bucket).data() + 8 * (entry % kWays), slots->second.data() + 8 * (entry % kWays), 8);
  }
  auto record = from.entries_.find(entry);
  if (record != from.entries_.end()) to.entries_[entry] = record->second;
  else to.entries_.erase(entry);
  auto version = from.versions_.find(entry);
  if (version != from.versions_.end()) to.versions_[entry] = version->second;
  auto generation = from.generations_.find(entry);
  if (generation != from.generations_.end()) to.generations_[entry] = generation->second;
}

// The expired order replaces the flow's entry, the packet's record and the counter growth
void RefAging::resolve(RefModel &model, uint64_t packet, bool expired) {
  auto found = branches_.find(packet);
  if (found == branches_.end()) return;
  model.replayable_ = false;
  if (expired) {
    const Branch &branch = found->second;
    const RefModel &gone = *branch.expired;
    for (uint32_t entry : branch.entries) copy_entry(gone, model, entry);
    for (unsigned n = 0; n < kCounters; n++) model.counters_[n] += gone.counters_[n] - branch.kept_counters[n];
    if (packet < model.packets_.size() && packet < gone.packets_.size()) {
      model.packets_[packet] = gone.packets_[packet];
      model.packets_[packet].alternatives.clear();
    }
  }
  branches_.erase(found);
}

void RefAging::set_stamp(RefModel &model, uint32_t entry, uint32_t stamp) {
  model.replayable_ = false;
  Line &line = model.line_at(model.entry_address(entry));
  for (unsigned i = 0; i < 4; i++) line[kLineStamp + i] = uint8_t(stamp >> (8 * i));
  RefEntry &record = model.entries_[entry];
  if (!record.history.empty()) record.history.back() = line;
}

void RefAging::clear_table(RefModel &model) {
  model.replayable_ = false;
  model.table_.clear();
  for (auto &[entry, record] : model.entries_) record.valid = false;
}

}  // namespace kn
