// System reference model
#include "kn_ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "kn_native.h"
#include "kn_parse_model.h"

namespace kn {

namespace {

constexpr unsigned kStatusHit = 0;
constexpr unsigned kStatusNew = 1;
constexpr unsigned kStatusNotFound = 2;
constexpr unsigned kStatusTableFull = 3;
constexpr unsigned kStatusLookupError = 4;
constexpr unsigned kStatusPoisoned = 5;
constexpr unsigned kStatusNoFlow = 7;

constexpr unsigned kDispWrite = 0;
constexpr unsigned kDispInsert = 2;
constexpr unsigned kDispDelete = 3;
constexpr unsigned kDispRelearn = 4;

constexpr unsigned kActionDropCode = 2;
constexpr unsigned kActionPuntCode = 3;
constexpr unsigned kPuntFault = 0x80;
constexpr unsigned kPuntMalformed = 0xC0;

constexpr unsigned kLineHw = 40;
constexpr unsigned kLineStamp = 44;
constexpr unsigned kLineState = 48;
constexpr uint8_t kHwValid = 0x01;
constexpr uint8_t kHwPoison = 0x02;
constexpr uint8_t kHwClassMask = 0x1c;

constexpr uint32_t kEntryIndexMask = (1u << 22) - 1;
constexpr uint64_t kSlotValid = 1ull << 32;
constexpr uint64_t kSlotPoison = 1ull << 33;
constexpr uint64_t kLockMask = (1ull << 41) - 1;

constexpr uint8_t kProtoTcp = 6;
constexpr uint8_t kProtoUdp = 17;
constexpr unsigned kResultSrcAddr = 1u << 10;
constexpr unsigned kResultDstAddr = 1u << 11;
constexpr unsigned kResultSrcPort = 1u << 12;
constexpr unsigned kResultDstPort = 1u << 13;
constexpr unsigned kInfoDirection = 1u << 20;
constexpr uint8_t kTcpSyn = 0x02;
constexpr uint8_t kTcpAck = 0x10;

constexpr size_t kBeatBytes = 64;
constexpr size_t kFrameLengthLimit = 16383;

const char *const kCounterNames[kCounters] = {
    "RX_FRAMES",      "RX_DROP_MAC_ERROR", "RX_DROP_NO_CELL", "RX_DROP_RUNT",
    "RX_DROP_OVERSIZE", "RX_DROP_DISABLED", "INJECT_FRAMES",  "MALFORMED",
    "TABLE_FULL",     "LOOKUP_ERROR",      "INSERTS",         "DELETES",
    "CACHE_HITS",     "CACHE_MISSES",      "TX_FRAMES",       "TX_ABORTED",
    "PUNT_FRAMES",    "PUNT_DROPS",        "OUT_DROPS",       "THREAD_FAULTS",
    "ECC_CORRECTED",  "ECC_UNCORRECTED",   "PARITY",          "AXI_ERRORS",
    "AGED",           "METER_OPS",         "COUNTER26",       "COUNTER27",
    "COUNTER28",      "COUNTER29",         "COUNTER30",       "COUNTER31",
};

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

const kn_entry_fn *dispatch_table(App app) {
  switch (app) {
    case App::kIpv4Forward:
      return kn_dispatch_ipv4_fwd;
    case App::kSrtcm:
      return kn_dispatch_srtcm;
    default:
      return kn_dispatch_firewall;
  }
}

// Fields of the headers that passed their checks before a malformed one. The parser model
// leaves every field but the descriptor's open once a header fails, and the parser guide
// ("Fields and key") records the fields of every header that passed, so they are put back
// here. Codes 6 and 19 keep the parser model's words, because every header was parsed, and
// code 21 has no header to trust.
void record_passed_headers(const std::vector<uint8_t> &frame, const ParseResult &parsed, uint32_t *words) {
  const unsigned code = parsed.code;
  if (code == kMalL2Trunc || code == kMalVlanDepth || code == kMalIpv4Csum || code == kMalL4Csum ||
      code == kMalBufferError) {
    return;
  }
  auto byte = [&](size_t offset) -> uint32_t { return offset < frame.size() ? frame[offset] : 0; };
  auto be16 = [&](size_t offset) { return byte(offset) << 8 | byte(offset + 1); };

  // Ethernet and VLAN tags
  const unsigned tags = parsed.vlan_tags;
  const size_t l3 = 14 + 4 * tags;
  const uint32_t ether_type = be16(l3 - 2);
  words[0] = (words[0] & ~(3u << 24)) | tags << 24;
  words[1] = (words[1] & 0xffffu) | ether_type << 16;
  if (tags > 0) words[3] = (words[3] & 0xffffu) | be16(14) << 16;
  if (tags > 1) words[4] = (words[4] & ~0xffffu) | be16(18);
  words[5] = (words[5] & ~(0xffu << 16)) | uint32_t(l3) << 16;

  // IPv4 or IPv6 header, which the parser model records only when it passed
  if (parsed.l3_offset != l3) return;
  if (ether_type == 0x0800) {
    const unsigned ihl = byte(l3) & 0xf;
    const uint32_t flags = be16(l3 + 6);
    if (ihl > 5) words[0] |= 1u << 26;
    if (flags & 0x3fff) words[0] |= 1u << 27;
    words[4] = (words[4] & 0xffffu) | byte(l3 + 8) << 16 | byte(l3 + 1) << 24;
    words[8] = get32(frame.data() + l3 + 12);
    words[12] = get32(frame.data() + l3 + 16);
  } else if (ether_type == 0x86DD) {
    const uint32_t traffic_class = (be16(l3) >> 4) & 0xff;
    words[4] = (words[4] & 0xffffu) | byte(l3 + 7) << 16 | traffic_class << 24;
    for (unsigned i = 0; i < 4; i++) {
      words[8 + i] = get32(frame.data() + l3 + 8 + 4 * i);
      words[12 + i] = get32(frame.data() + l3 + 24 + 4 * i);
    }
  }

  // Protocol and L4 offset once the whole IP header chain passed
  if (parsed.header_chain_passed) {
    words[5] = (words[5] & 0x00ffff00u) | (parsed.protocol & 0xffu) | (parsed.l4_offset & 0xffu) << 24;
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

const char *counter_name(unsigned index) { return index < kCounters ? kCounterNames[index] : "?"; }

bool counter_exact(unsigned index) {
  switch (index) {
    case kCntCacheHits:
    case kCntCacheMisses:
    case kCntAxiErrors:
    case kCntEccCorrected:
    case kCntEccUncorrected:
    case kCntRxDropNoCell:
    case kCntPuntDrops:
    case kCntPuntFrames:
      return false;
    default:
      return index <= kCntMeterOps;
  }
}

uint32_t stamp_of(uint64_t timestamp) { return uint32_t(timestamp >> 20); }

uint64_t make_tuser(unsigned port, bool error, unsigned reason, uint64_t timestamp) {
  return (port & 0xfu) | (error ? 0x10u : 0u) | uint64_t(reason & 0xffu) << 8 |
         (timestamp & ((1ull << 48) - 1)) << 16;
}

unsigned tuser_port(uint64_t tuser) { return tuser & 0xf; }
bool tuser_error(uint64_t tuser) { return (tuser >> 4) & 1; }
unsigned tuser_reason(uint64_t tuser) { return (tuser >> 8) & 0xff; }
uint64_t tuser_timestamp(uint64_t tuser) { return tuser >> 16; }

RefModel::RefModel(const RefConfig &config) : config_(config), initial_config_(config) {
  frame_max_.fill(config.max_frame);
}

void RefModel::change_max_frame(unsigned value, size_t mac_bytes, size_t inject_bytes) {
  journal_.push_back([value, mac_bytes, inject_bytes](RefModel &model) {
    model.change_max_frame(value, mac_bytes, inject_bytes);
  });
  config_.max_frame = value;
  const size_t bytes[2] = {mac_bytes, inject_bytes};
  for (unsigned source = 0; source < 2; source++) {
    if (bytes[source] == 0) frame_max_[source] = value;
    else max_changes_[source].push_back({bytes[source], value});
  }
}

void RefModel::configure_meter(unsigned index, const MeterConfig &meter) {
  journal_.push_back([index, meter](RefModel &model) { model.configure_meter(index, meter); });
  meters_.configure(index, meter.cir, meter.cbs, meter.ebs, meter.aware);
}

uint64_t RefModel::bucket_address(uint32_t bucket) const {
  return config_.bucket_base + 64ull * bucket;
}

uint64_t RefModel::entry_address(uint32_t entry) const {
  return config_.entry_base + 64ull * entry;
}

Line &RefModel::line_at(uint64_t address) {
  auto found = table_.find(address);
  if (found == table_.end()) found = table_.emplace(address, Line{}).first;
  return found->second;
}

uint64_t RefModel::slot(uint32_t bucket, unsigned way) {
  return get64(line_at(bucket_address(bucket)).data() + 8 * way);
}

void RefModel::set_slot(uint32_t bucket, unsigned way, uint64_t value) {
  // A slot freed in the bucket ends every choice with the inserts before it
  if ((slot(bucket, way) & kSlotValid) && !(value & kSlotValid)) recent_inserts_.erase(bucket);
  put64(line_at(bucket_address(bucket)).data() + 8 * way, value);
}

void RefModel::record_version(int entry) {
  entries_[entry].history.push_back(line_at(entry_address(entry)));
  versions_[entry]++;
}

bool RefModel::meter_shared(unsigned index) const {
  auto found = meter_users_.find(index);
  return found != meter_users_.end() && found->second.size() > 1;
}

unsigned RefModel::uncertain_packets() const {
  unsigned count = 0;
  for (const RefPacket &packet : packets_) count += !packet.uncertain.empty();
  return count;
}

const RefPacket &RefModel::receive(const std::vector<uint8_t> &frame, uint64_t tuser,
                                   bool injected) {
  journal_.push_back([frame, tuser, injected](RefModel &model) { model.receive(frame, tuser, injected); });
  packets_.emplace_back();
  RefPacket &packet = packets_.back();
  packet.owner = this;
  packet.index = packets_.size() - 1;
  packet.injected = injected;
  packet.frame = frame;
  packet.tuser = tuser;
  packet.timestamp = tuser_timestamp(tuser);

  // Oversize: the bytes received by any beat passed the MAX_FRAME of that beat, or the frame
  // is longer than 16,383 bytes whatever MAX_FRAME says
  const size_t length = frame.size();
  const unsigned source = injected ? 1 : 0;
  bool oversize = length > kFrameLengthLimit;
  unsigned limit = frame_max_[source];
  size_t change = 0;
  for (size_t start = 0; start < length; start += kBeatBytes) {
    const auto &changes = max_changes_[source];
    for (; change < changes.size() && changes[change].first <= start; change++) limit = changes[change].second;
    if (std::min(start + kBeatBytes, length) > limit) oversize = true;
  }
  max_changes_[source].clear();
  frame_max_[source] = config_.max_frame;

  // Receive drops, first reason in specification order
  int drop = -1;
  if (!config_.rx_enable) drop = kCntRxDropDisabled;
  else if (tuser_error(tuser)) drop = kCntRxDropMacError;
  else if (length < config_.min_frame) drop = kCntRxDropRunt;
  else if (oversize) drop = kCntRxDropOversize;
  if (drop >= 0) {
    packet.outcome = Outcome::kRxDrop;
    packet.rx_counter = drop;
    counters_[drop]++;
    return packet;
  }
  counters_[injected ? kCntInjectFrames : kCntRxFrames]++;
  packet.seq = next_seq_++ & 511;

  // Parse
  FrameInfo info;
  info.port = injected ? 15 : tuser_port(tuser);
  info.timestamp = packet.timestamp;
  ParseConfig parse_config;
  parse_config.seed = config_.seed;
  parse_config.malformed_actions = config_.malformed_actions;
  const ParseResult parsed = parse_frame(frame, info, parse_config);
  packet.code = parsed.code;
  packet.packet_class = parsed.packet_class;
  if (parsed.code != kMalNone) counters_[kCntMalformed]++;

  // Malformed actions that bypass firmware
  const unsigned action = parse_config.action(parsed.code);
  if (parsed.code != kMalNone && action == kActionDropCode) {
    packet.outcome = Outcome::kMalformedDrop;
    counters_[kCntOutDrops]++;
    return packet;
  }
  if (parsed.code != kMalNone && action == kActionPuntCode) {
    packet.outcome = Outcome::kHardwarePunt;
    packet.outputs.push_back(punt_output(frame, kPuntMalformed + parsed.code));
    packet.outputs.back().tuser = make_tuser(0, false, kPuntMalformed + parsed.code, packet.timestamp);
    counters_[kCntPuntFrames]++;
    return packet;
  }

  // Flow lookup
  for (unsigned i = 0; i < kFieldWords; i++) packet.bank[i] = parsed.words[i];
  if (parsed.code != kMalNone) record_passed_headers(frame, parsed, packet.bank);
  if (config_.program_rule) config_.program_rule(packet);
  packet.flow_key = parsed.flow_key;
  packet.key = parsed.key;
  packet.hash = parsed.hash;
  Lookup found;
  if (!packet.flow_key) {
    found.status = kStatusNoFlow;
  } else {
    auto known = lock_keys_.emplace(packet.hash & kLockMask, packet.key).first;
    if (known->second != packet.key) packet.uncertain = "lock identity shared with another key";
    const uint32_t fields = packet.bank[5];
    const bool syn = (fields & 0xff) == kProtoTcp && ((fields >> 8) & (kTcpSyn | kTcpAck)) == kTcpSyn;
    found = lookup(packet, syn);
  }
  packet.status = found.status;
  packet.entry = found.entry;
  if (found.entry >= 0) {
    packet.generation = generations_[found.entry];
    packet.version = versions_[found.entry];
  }

  // Bank words 16 to 31
  packet.bank[0] = (packet.bank[0] & ~0xfu) | packet.status;
  const bool has_line = found.status == kStatusHit || found.status == kStatusNew ||
                        found.status == kStatusPoisoned;
  if (has_line) {
    for (unsigned i = 0; i < 16; i++) packet.bank[16 + i] = get32(found.line.data() + 4 * i);

    // Entry index in bytes 41 to 43 of the hardware word, which are zero in DRAM
    packet.bank[26] = (packet.bank[26] & ~(kEntryIndexMask << 8)) | (uint32_t(found.entry) & kEntryIndexMask) << 8;
  } else {
    for (unsigned i = 0; i < 10; i++) packet.bank[16 + i] = get32(packet.key.data() + 4 * i);
  }

  run_firmware(packet);
  return packet;
}

uint64_t RefModel::bucket_line_of(const std::vector<uint8_t> &frame) const {
  ParseConfig parse_config;
  parse_config.seed = config_.seed;
  parse_config.malformed_actions = config_.malformed_actions;
  const ParseResult parsed = parse_frame(frame, FrameInfo(), parse_config);
  if (!parsed.flow_key) return 0;
  return bucket_address(uint32_t(parsed.hash) & (buckets() - 1));
}

bool RefModel::preload(const std::vector<uint8_t> &frame, const uint32_t state[4],
                       unsigned age_class) {
  const std::array<uint32_t, 4> words = {state[0], state[1], state[2], state[3]};
  journal_.push_back([frame, words, age_class](RefModel &model) { model.preload(frame, words.data(), age_class); });
  ParseConfig parse_config;
  parse_config.seed = config_.seed;
  const ParseResult parsed = parse_frame(frame, FrameInfo(), parse_config);
  if (!parsed.flow_key) return false;

  // Software writes each flow once, so a frame of a flow already in the table adds nothing
  if (find_by_hash(parsed.key, parsed.hash) >= 0) return false;
  RefPacket packet;
  packet.key = parsed.key;
  packet.hash = parsed.hash;
  int entry = -1;
  const uint64_t inserts = counters_[kCntInserts];
  const uint64_t full = counters_[kCntTableFull];
  const bool placed = insert(packet, state, age_class, &entry);
  counters_[kCntInserts] = inserts;
  counters_[kCntTableFull] = full;
  lock_keys_.emplace(packet.hash & kLockMask, packet.key);
  return placed;
}

RefModel::Lookup RefModel::lookup(const RefPacket &packet, bool syn) {
  Lookup result;

  // An injected read error ends this lookup alone
  if (failing_lookups_.erase(packet.key)) {
    result.status = kStatusLookupError;
    counters_[kCntLookupError]++;
    return result;
  }
  const uint32_t bucket = uint32_t(packet.hash) & (buckets() - 1);
  const uint32_t signature = uint32_t(packet.hash >> 32);
  const auto &errors = config_.read_error_lines;
  bool error = errors.count(bucket_address(bucket)) != 0;

  // Walk the matching slots in order until the key matches
  for (unsigned way = 0; way < 8 && result.entry < 0; way++) {
    const uint64_t value = slot(bucket, way);
    if (!(value & kSlotValid) || uint32_t(value) != signature) continue;
    const uint32_t entry = bucket * 8 + way;
    const Line &line = line_at(entry_address(entry));
    if (errors.count(entry_address(entry))) error = true;
    if (std::memcmp(line.data(), packet.key.data(), 40) == 0) result.entry = entry;
  }

  if (error && result.entry < 0) {
    result.status = kStatusLookupError;
    counters_[kCntLookupError]++;
    return result;
  }
  if (error) {
    const_cast<RefPacket &>(packet).uncertain = "hit on a flow whose DRAM read would fail";
  }

  // Found: the lookup refreshes the last-seen stamp
  if (result.entry >= 0) {
    Line &line = line_at(entry_address(result.entry));
    const bool poisoned = (line[kLineHw] & kHwPoison) || (slot(bucket, result.entry & 7) & kSlotPoison);
    put32(line.data() + kLineStamp, stamp_of(packet.timestamp));
    result.status = poisoned ? kStatusPoisoned : kStatusHit;
    result.line = line;
    return result;
  }

  // Not found: auto-insert a TCP SYN
  if (config_.auto_insert && syn) {
    const uint32_t state[4] = {};
    int entry = -1;
    if (!insert(packet, state, 0, &entry, packet.index, kInsertOwn, true)) {
      result.status = kStatusTableFull;
      return result;
    }
    result.status = kStatusNew;
    result.entry = entry;
    result.line = line_at(entry_address(entry));
    return result;
  }
  result.status = kStatusNotFound;
  return result;
}

bool RefModel::insert(const RefPacket &packet, const uint32_t state[4], unsigned age_class,
                      int *entry, uint64_t owner, unsigned kind, bool at_lookup) {
  const uint32_t bucket = uint32_t(packet.hash) & (buckets() - 1);

  // Take the slot of a choice taken the other way, when it is free
  int forced = -1;
  auto found = kind == kInsertNone ? forced_slots_.end() : forced_slots_.find({owner, kind});
  if (found != forced_slots_.end()) {
    if (slot(bucket, found->second) & kSlotValid) replayable_ = false;
    else forced = int(found->second);
  }
  for (unsigned way = forced < 0 ? 0 : unsigned(forced); way < 8; way++) {
    if (slot(bucket, way) & kSlotValid) continue;
    if (kind != kInsertNone) note_insert(bucket, {owner, kind, at_lookup, way});

    // Entry line first, then the slot
    const uint32_t index = bucket * 8 + way;
    Line &line = line_at(entry_address(index));
    line.fill(0);
    std::memcpy(line.data(), packet.key.data(), 40);
    line[kLineHw] = uint8_t(kHwValid | (age_class & 7) << 2);
    put32(line.data() + kLineStamp, stamp_of(packet.timestamp));
    for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, state[i]);
    set_slot(bucket, way, kSlotValid | uint32_t(packet.hash >> 32));

    RefEntry &record = entries_[index];
    record.valid = true;
    record.key = packet.key;
    record.history.clear();
    record.inexact = false;
    record.reply = false;
    generations_[index]++;
    record_version(index);
    counters_[kCntInserts]++;
    *entry = index;
    return true;
  }
  counters_[kCntTableFull]++;
  return false;
}

// Each insert into a bucket can be decided before the run of inserts of the other kind just
// before it, back to the last freed slot. Without a freed slot the slots follow the order of
// decision, so the inserts are kept in slot order.
void RefModel::note_insert(uint32_t bucket, const InsertEvent &event) {
  std::vector<InsertEvent> &recent = recent_inserts_[bucket];
  auto position = recent.begin();
  while (position != recent.end() && position->way < event.way) ++position;
  const size_t end = size_t(position - recent.begin());
  recent.insert(position, event);

  size_t start = end;
  while (start > 0) {
    const InsertEvent &before = recent[start - 1];
    const uint64_t distance = event.packet > before.packet ? event.packet - before.packet : before.packet - event.packet;
    if (before.at_lookup == event.at_lookup || before.packet == event.packet || distance >= kMeetWindow) break;
    start--;
    SlotChoice choice;
    choice.bucket = bucket;
    choice.moves.push_back({event.packet, event.kind, event.way, recent[start].way});
    for (size_t k = start; k < end; k++) {
      const unsigned to = k + 1 < end ? recent[k + 1].way : event.way;
      choice.moves.push_back({recent[k].packet, recent[k].kind, recent[k].way, to});
    }
    choices_.push_back(choice);
  }
}

std::unique_ptr<RefModel> RefModel::with_choice(const SlotChoice &choice) const {
  if (!replayable_) return nullptr;
  std::unique_ptr<RefModel> model(new RefModel(initial_config_));
  model->forced_slots_ = forced_slots_;
  for (const SlotMove &move : choice.moves) model->forced_slots_[{move.packet, move.kind}] = move.to;
  for (const auto &step : journal_) step(*model);
  if (!model->replayable_ || model->packets_.size() != packets_.size()) return nullptr;
  return model;
}

void RefModel::adopt(RefModel &&other) {
  *this = std::move(other);
  for (RefPacket &packet : packets_) packet.owner = this;
}

void RefModel::run_firmware(RefPacket &packet) {
  const kn_entry_fn *table = config_.entries ? config_.entries : dispatch_table(config_.app);
  std::string identity = packet.flow_key ? "flow " + hex(packet.hash & kLockMask)
                                         : "packet " + std::to_string(packet.index);

  // Meter operations take effect in model order. A packet's first kMeterCallsCharged calls are
  // charged, and every later call is refused without touching a meter.
  Thread::MeterHandler meter = [&](const MeterRequest &request) {
    if (packet.colors.size() >= kMeterCallsCharged) {
      packet.colors.push_back(kMeterRefused);
      return kMeterRefused;
    }
    meters_used_.insert(request.index);
    meter_users_[request.index].insert(identity);
    counters_[kCntMeterOps]++;
    const unsigned color =
        meters_.apply(request.index, request.timestamp, request.bytes, request.color);
    packet.colors.push_back(color);
    return color;
  };
  const unsigned forced = config_.fault_rule ? config_.fault_rule(packet) : kFaultNone;
  if (config_.watchdog_kills_all) {
    packet.retire.fault = kFaultWatchdog;
  } else if (forced != kFaultNone) {
    packet.retire.fault = forced;
  } else {
    packet.retire = run_native(table, packet.bank, meter, &packet.meter_requests);
  }
  for (const MeterRequest &request : packet.meter_requests) {
    if (meter_shared(request.index)) packet.meter_order_free = true;
  }

  // A fault punts the frame unmodified and leaves the flow as it was
  if (packet.retire.fault != kFaultNone) {
    packet.outcome = Outcome::kHardwarePunt;
    counters_[kCntThreadFaults]++;
    counters_[kCntPuntFrames]++;
    const unsigned reason = kPuntFault + packet.retire.fault;
    packet.outputs.push_back(punt_output(packet.frame, reason));
    packet.outputs.back().tuser = make_tuser(0, false, reason, packet.timestamp);
    return;
  }

  packet.outcome = Outcome::kFirmware;
  packet.outputs = outputs_of(packet, packet.retire);
  for (const RefOutput &output : packet.outputs) {
    counters_[output.dest == 1 ? kCntTxFrames : kCntPuntFrames]++;
  }
  if (packet.outputs.empty()) counters_[kCntOutDrops]++;

  // Outputs for the other colors of a single meter operation
  if (packet.meter_requests.size() == 1) {
    for (unsigned color = 0; color < 3; color++) {
      Thread::MeterHandler forced = [color](const MeterRequest &) { return color; };
      const Retire other = run_native(table, packet.bank, forced, nullptr);
      packet.alternatives.push_back(outputs_of(packet, other));
    }
  }

  retire(packet);
  partner_command(packet);
}

std::vector<RefOutput> RefModel::outputs_of(const RefPacket &packet, const Retire &retire) const {
  std::vector<RefOutput> outputs;
  for (unsigned i = 0; i < retire.results && i < 2; i++) {
    RefOutput output = edit_output(packet.frame, retire.result[i], &retire.bank[8]);
    if (output.dest != 1 && output.dest != 2) continue;
    output.tuser = make_tuser(0, false, output.dest == 2 ? output.reason : 0, packet.timestamp);
    outputs.push_back(output);
  }
  return outputs;
}

void RefModel::retire(RefPacket &packet) {
  const unsigned status = packet.status;
  const unsigned disposition = packet.retire.done & 7;
  const unsigned age_class = (packet.retire.done >> 4) & 7;
  if (status == kStatusNoFlow) return;

  // Not found: only an insert has an effect
  if (status == kStatusNotFound) {
    if (disposition != kDispInsert) return;
    uint32_t state[4];
    for (unsigned i = 0; i < 4; i++) state[i] = packet.retire.bank[28 + i];
    int entry = -1;
    insert(packet, state, age_class, &entry, packet.index, kInsertOwn, false);
    return;
  }
  // After LOOKUP_ERROR the flow's entry may exist, so every disposition acts as discard
  if (status == kStatusLookupError) return;
  if (status == kStatusTableFull) {
    if (disposition == kDispInsert) packet.uncertain = "insert after a lookup that found no slot";
    return;
  }

  // The flow exists
  const int entry = packet.entry;
  if (entry < 0) return;
  if (disposition == kDispDelete) {
    set_slot(entry / 8, entry % 8, 0);
    entries_[entry].valid = false;
    counters_[kCntDeletes]++;
    return;
  }
  Line &line = line_at(entry_address(entry));
  if (disposition == kDispWrite || disposition == kDispInsert || disposition == kDispRelearn) {
    for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, packet.retire.bank[28 + i]);
  }
  if (disposition == kDispRelearn) {
    line[kLineHw] &= uint8_t(~kHwPoison);
    set_slot(entry / 8, entry % 8, slot(entry / 8, entry % 8) & ~kSlotPoison);
  }
  line[kLineHw] = uint8_t((line[kLineHw] & ~kHwClassMask) | age_class << 2);
  put32(line.data() + kLineStamp, stamp_of(packet.timestamp));
  if (packet.meter_order_free) entries_[entry].inexact = true;
  record_version(entry);
}

std::vector<std::string> RefModel::compare_table(
    const std::function<Line(uint64_t address)> &read_line) const {
  std::vector<std::string> mismatches;

  // A choice of slot order that no output showed may have gone either way: the block's table
  // then holds the moved entries in their other slots
  std::map<uint32_t, uint32_t> moved;
  std::map<uint32_t, uint32_t> moved_to;
  for (const SlotChoice &choice : choices_) {
    const uint64_t address = bucket_address(choice.bucket);
    auto known = table_.find(address);
    if (known == table_.end()) continue;
    const Line seen = read_line(address);
    bool fits = true;
    for (const SlotMove &move : choice.moves) {
      const uint64_t want = get64(known->second.data() + 8 * move.from);
      fits &= (want & kSlotValid) && get64(seen.data() + 8 * move.to) == want && !moved.count(choice.bucket * 8 + move.to);
    }
    if (!fits) continue;
    for (const SlotMove &move : choice.moves) {
      moved[choice.bucket * 8 + move.to] = choice.bucket * 8 + move.from;
      moved_to[choice.bucket * 8 + move.from] = choice.bucket * 8 + move.to;
    }
  }
  auto place = [&](uint32_t entry) {
    auto found = moved.find(entry);
    return found == moved.end() ? entry : found->second;
  };

  // Every bucket: slot valid and poison bits, and the signature of a valid slot
  for (uint32_t bucket = 0; bucket < buckets(); bucket++) {
    const uint64_t address = bucket_address(bucket);
    auto known = table_.find(address);
    const Line expected = known == table_.end() ? Line{} : known->second;
    const Line seen = read_line(address);
    for (unsigned way = 0; way < 8; way++) {
      const uint32_t from = place(bucket * 8 + way) % 8;
      const uint64_t want = get64(expected.data() + 8 * from);
      const uint64_t have = get64(seen.data() + 8 * way);
      uint64_t mask = (want & kSlotValid) ? (kSlotValid | kSlotPoison | 0xffffffffull)
                                          : (kSlotValid | kSlotPoison);
      if (loose_slot_poison_.count(bucket * 8 + way)) mask &= ~kSlotPoison;
      if ((want & mask) != (have & mask)) {
        mismatches.push_back("bucket " + std::to_string(bucket) + " slot " + std::to_string(way) +
                             " is " + hex(have) + ", expected " + hex(want));
      }
    }
  }

  // Every live entry: its key, and a stamp, class and state that the flow has had
  for (const auto &[entry, record] : entries_) {
    if (!record.valid) continue;
    auto target = moved_to.find(entry);
    const Line seen = read_line(entry_address(target == moved_to.end() ? entry : target->second));
    const std::string name = "entry " + std::to_string(entry);
    if (std::memcmp(seen.data(), record.key.data(), 40) != 0) {
      mismatches.push_back(name + ": key differs");
      continue;
    }
    if (!(seen[kLineHw] & kHwValid)) mismatches.push_back(name + ": valid bit clear");
    if (bool(seen[kLineHw] & kHwReply) != record.reply) {
      mismatches.push_back(name + (record.reply ? ": reply marker clear" : ": reply marker set"));
    }
    bool stamp = false;
    bool age_class = false;
    bool state = record.inexact;
    for (const Line &version : record.history) {
      stamp |= get32(seen.data() + kLineStamp) == get32(version.data() + kLineStamp);
      age_class |= (seen[kLineHw] & kHwClassMask) == (version[kLineHw] & kHwClassMask);
      state |= std::memcmp(seen.data() + kLineState, version.data() + kLineState, 16) == 0;
    }
    if (!stamp) mismatches.push_back(name + ": stamp " + hex(get32(seen.data() + kLineStamp)) + " never held");
    if (!age_class) mismatches.push_back(name + ": aging class never held");
    if (!state) mismatches.push_back(name + ": state never held by the flow");
  }
  return mismatches;
}

std::vector<std::string> RefModel::check_invariants() const {
  std::vector<std::string> faults;
  std::map<int, const RefPacket *> last_of_entry;
  unsigned expected_seq = 0;

  for (const RefPacket &packet : packets_) {
    const std::string name = "packet " + std::to_string(packet.index);
    if (packet.outcome == Outcome::kRxDrop) {
      if (!packet.outputs.empty()) faults.push_back(name + ": receive drop with outputs");
      continue;
    }

    // One sequence number each, in arrival order
    if (packet.seq != expected_seq) faults.push_back(name + ": sequence number out of order");
    expected_seq = (expected_seq + 1) & 511;

    // One outcome: outputs only from firmware or a hardware punt, at most two
    if (packet.outputs.size() > 2) faults.push_back(name + ": more than two outputs");
    if (packet.outcome == Outcome::kMalformedDrop && !packet.outputs.empty()) {
      faults.push_back(name + ": dropped packet with outputs");
    }
    if (packet.outcome == Outcome::kHardwarePunt &&
        (packet.outputs.size() != 1 || packet.outputs[0].dest != 2 ||
         packet.outputs[0].frame != packet.frame)) {
      faults.push_back(name + ": hardware punt is not one unmodified host frame");
    }

    // Each packet of a flow sees the version its predecessor left
    if (packet.entry < 0 || packet.outcome != Outcome::kFirmware) continue;
    auto previous = last_of_entry.find(packet.entry);
    if (previous != last_of_entry.end()) {
      const RefPacket &before = *previous->second;
      const unsigned disposition = before.retire.done & 7;
      const bool wrote = before.status != kStatusNoFlow && disposition != kDispDelete &&
                         before.retire.fault == kFaultNone;
      const uint64_t next = before.version + (wrote ? 1 : 0);
      if (before.generation == packet.generation && packet.version != next) {
        faults.push_back(name + ": saw state version " + std::to_string(packet.version) +
                         ", expected " + std::to_string(next));
      }
    }
    last_of_entry[packet.entry] = &packet;
  }

  // Meter state within its configured bounds
  for (unsigned index : meters_used_) {
    const MeterState &meter = meters_.state(index);
    if (meter.tc > (uint64_t(meter.cbs) << 16) || meter.te > (uint64_t(meter.ebs) << 16)) {
      faults.push_back("meter " + std::to_string(index) + ": tokens above the burst size");
    }
  }
  return faults;
}

// Recovery cases

bool RefModel::key_of(const std::vector<uint8_t> &frame, Key *key, uint64_t *hash) const {
  ParseConfig parse_config;
  parse_config.seed = config_.seed;
  parse_config.malformed_actions = config_.malformed_actions;
  const ParseResult parsed = parse_frame(frame, FrameInfo(), parse_config);
  if (!parsed.flow_key) return false;
  *key = parsed.key;
  *hash = parsed.hash;
  return true;
}

int RefModel::find_entry(const Key &key) const {
  for (const auto &[entry, record] : entries_) {
    if (record.valid && record.key == key) return int(entry);
  }
  return -1;
}

bool RefModel::poison(const Key &key, bool slot_too) {
  journal_.push_back([key, slot_too](RefModel &model) { model.poison(key, slot_too); });
  const int entry = find_entry(key);
  if (entry < 0) return false;
  line_at(entry_address(entry))[kLineHw] |= kHwPoison;
  if (slot_too) {
    set_slot(entry / 8, entry % 8, slot(entry / 8, entry % 8) | kSlotPoison);
    loose_slot_poison_.insert(uint32_t(entry));
  }
  return true;
}

// Translated flows

// Key of the packet's first output as edited: the packet's key with the addresses and ports
// that the first result word rewrites, ordered in the canonical way
bool RefModel::partner_key_of(const RefPacket &packet, Key *key, uint64_t *hash) const {
  if (!packet.flow_key || packet.retire.results == 0) return false;
  const uint32_t result = packet.retire.result[0];
  const uint32_t *edit = packet.retire.bank;
  const bool ipv4 = packet.key[37] == 1;
  const bool ports = packet.key[36] == kProtoTcp || packet.key[36] == kProtoUdp;

  // Endpoints as 18-byte strings: address, then port, big-endian
  std::array<uint8_t, 18> a{}, b{};
  std::memcpy(a.data(), packet.key.data(), 16);
  std::memcpy(b.data(), packet.key.data() + 16, 16);
  std::memcpy(a.data() + 16, packet.key.data() + 32, 2);
  std::memcpy(b.data() + 16, packet.key.data() + 34, 2);
  const bool swapped = packet.bank[0] & kInfoDirection;
  std::array<uint8_t, 18> &source = swapped ? b : a;
  std::array<uint8_t, 18> &destination = swapped ? a : b;

  auto put_address = [&](std::array<uint8_t, 18> &end, unsigned word) {
    uint8_t bytes[16];
    for (unsigned i = 0; i < 4; i++) put32(bytes + 4 * i, edit[word + i]);
    if (ipv4) {
      std::memset(end.data(), 0, 12);
      std::memcpy(end.data() + 12, bytes, 4);
    } else {
      std::memcpy(end.data(), bytes, 16);
    }
  };
  auto put_port = [](std::array<uint8_t, 18> &end, uint32_t port) {
    end[16] = uint8_t(port >> 8);
    end[17] = uint8_t(port);
  };
  if (result & kResultSrcAddr) put_address(source, 8);
  if (result & kResultDstAddr) put_address(destination, 12);
  if (ports && (result & kResultSrcPort)) put_port(source, edit[16] & 0xffff);
  if (ports && (result & kResultDstPort)) put_port(destination, edit[16] >> 16);

  const bool order = std::memcmp(source.data(), destination.data(), 18) <= 0;
  const std::array<uint8_t, 18> &first = order ? source : destination;
  const std::array<uint8_t, 18> &second = order ? destination : source;
  key->fill(0);
  std::memcpy(key->data(), first.data(), 16);
  std::memcpy(key->data() + 16, second.data(), 16);
  std::memcpy(key->data() + 32, first.data() + 16, 2);
  std::memcpy(key->data() + 34, second.data() + 16, 2);
  (*key)[36] = packet.key[36];
  (*key)[37] = packet.key[37];
  *hash = flow_hash(key->data(), key->size(), config_.seed);
  return true;
}

// Entry of a key, found as a lookup finds it: matching signatures in slot order
int RefModel::find_by_hash(const Key &key, uint64_t hash) {
  const uint32_t bucket = uint32_t(hash) & (buckets() - 1);
  const uint32_t signature = uint32_t(hash >> 32);
  for (unsigned way = 0; way < 8; way++) {
    const uint64_t value = slot(bucket, way);
    if (!(value & kSlotValid) || uint32_t(value) != signature) continue;
    const uint32_t entry = bucket * 8 + way;
    if (std::memcmp(line_at(entry_address(entry)).data(), key.data(), 40) == 0) return int(entry);
  }
  return -1;
}

// A pair inserts the partner entry or replaces a reply or poisoned entry of its key, and fails
// on a full bucket or an original-direction entry. An unpair deletes the partner entry when its reply
// marker differs from the retiring flow's.
void RefModel::partner_command(RefPacket &packet) {
  const unsigned command = (packet.retire.done >> 8) & 3;
  if (!config_.partner_commands || command == kPartnerNone || command > kPartnerUnpair) return;
  packet.partner = command;
  if (packet.status == kStatusNoFlow) {
    packet.uncertain = "partner command of a packet without a flow key";
    return;
  }
  Key key{};
  uint64_t hash = 0;
  if (!partner_key_of(packet, &key, &hash)) {
    packet.partner_failed = true;
    counters_[kCntPairFailed]++;
    return;
  }
  packet.partner_key = key;
  packet.partner_hash = hash;
  auto known = lock_keys_.emplace(hash & kLockMask, key).first;
  if (known->second != key) packet.uncertain = "partner key shares its lock identity with another key";

  const int entry = find_by_hash(key, hash);
  packet.partner_entry = entry;
  const bool reply = entry >= 0 && (line_at(entry_address(entry))[kLineHw] & kHwReply);

  // A command that changes nothing may still refresh the entry's stamp with its lookup
  auto refresh = [&](int found) {
    Line stamped = line_at(entry_address(found));
    put32(stamped.data() + kLineStamp, stamp_of(packet.timestamp));
    entries_[found].history.push_back(stamped);
  };

  if (command == kPartnerUnpair) {
    const bool retiring_reply = (packet.status == kStatusHit || packet.status == kStatusPoisoned ||
                                 packet.status == kStatusNew) && (packet.bank[26] & kHwReply);
    if (packet.status == 6) packet.uncertain = "unpair of a packet dispatched as ALIAS";
    if (entry < 0) return;
    if (reply == retiring_reply) {
      refresh(entry);
      return;
    }
    set_slot(uint32_t(entry) / 8, entry % 8, 0);
    entries_[entry].valid = false;
    counters_[kCntDeletes]++;
    return;
  }

  // Pair: the line the retire supplies
  const unsigned age_class = (packet.retire.done >> 12) & 7;
  uint32_t state[4];
  for (unsigned i = 0; i < 4; i++) state[i] = packet.retire.bank[22 + i];
  // A partner lookup that answers POISONED (line or slot poison) relearns the entry whatever
  // marker the lost line held
  int target = entry;
  const bool poisoned = entry >= 0 && ((line_at(entry_address(entry))[kLineHw] & kHwPoison) ||
                                       (slot(uint32_t(entry) / 8, entry % 8) & kSlotPoison));
  if (entry >= 0 && !reply && !poisoned) {
    refresh(entry);
    packet.partner_failed = true;
    counters_[kCntPairFailed]++;
    return;
  }
  if (entry < 0) {
    RefPacket partner;
    partner.key = key;
    partner.hash = hash;
    partner.timestamp = packet.timestamp;
    if (!insert(partner, state, age_class, &target, packet.index, kInsertPartner, false)) {
      packet.partner_failed = true;
      counters_[kCntPairFailed]++;
      return;
    }
    packet.partner_entry = target;
  }
  Line &line = line_at(entry_address(target));
  line.fill(0);
  std::memcpy(line.data(), key.data(), 40);
  line[kLineHw] = uint8_t(kHwValid | kHwReply | (age_class & 7) << 2);
  put32(line.data() + kLineStamp, stamp_of(packet.timestamp));
  for (unsigned i = 0; i < 4; i++) put32(line.data() + kLineState + 4 * i, state[i]);
  const uint32_t bucket = uint32_t(target) / 8;
  set_slot(bucket, target % 8, slot(bucket, target % 8) & ~kSlotPoison);
  // A replaced line starts a new generation, so that the packets of the reply key are not
  // checked for one version step across it. DRAM may still hold the replaced versions.
  RefEntry &record = entries_[target];
  record.reply = true;
  if (entry < 0) record.history.pop_back();
  generations_[target]++;
  record_version(target);
}

}  // namespace kn
