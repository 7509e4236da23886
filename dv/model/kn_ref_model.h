// System reference model
#ifndef KN_REF_MODEL_H
#define KN_REF_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "kn_iss.h"
#include "kn_mtr_model.h"
#include "kn_traffic.h"

extern "C" {
typedef void (*kn_entry_fn)(void);
}

namespace kn {

struct RefPacket;
class RefModel;

using Line = std::array<uint8_t, 64>;

// Counter indices of the register map
enum RefCounter : unsigned {
  kCntRxFrames = 0,
  kCntRxDropMacError = 1,
  kCntRxDropNoCell = 2,
  kCntRxDropRunt = 3,
  kCntRxDropOversize = 4,
  kCntRxDropDisabled = 5,
  kCntInjectFrames = 6,
  kCntMalformed = 7,
  kCntTableFull = 8,
  kCntLookupError = 9,
  kCntInserts = 10,
  kCntDeletes = 11,
  kCntCacheHits = 12,
  kCntCacheMisses = 13,
  kCntTxFrames = 14,
  kCntTxAborted = 15,
  kCntPuntFrames = 16,
  kCntPuntDrops = 17,
  kCntOutDrops = 18,
  kCntThreadFaults = 19,
  kCntEccCorrected = 20,
  kCntEccUncorrected = 21,
  kCntParity = 22,
  kCntAxiErrors = 23,
  kCntAged = 24,
  kCntMeterOps = 25,
  kCounters = 32,
};

const char *counter_name(unsigned index);

// Counters whose value follows from the traffic alone
bool counter_exact(unsigned index);

struct RefConfig {
  App app = App::kIpv4Forward;
  uint64_t seed = 0;
  unsigned bucket_log2 = 10;
  uint64_t bucket_base = 0x0000100000ull;
  uint64_t entry_base = 0x0001000000ull;
  bool auto_insert = true;
  bool rx_enable = true;
  uint64_t malformed_actions = 0;
  unsigned min_frame = 60;
  unsigned max_frame = 9216;

  // A WATCHDOG of 1 kills every thread on its first instruction
  bool watchdog_kills_all = false;

  // 64-byte lines whose DRAM reads return an error
  std::set<uint64_t> read_error_lines;

  // Firmware entries to run instead of the application's, and packets whose thread the
  // hardware kills (the fault code, or 0 to run the firmware)
  const kn_entry_fn *entries = nullptr;
  std::function<unsigned(const RefPacket &)> fault_rule;

  // Carry out the partner commands of done (the specification's translated flows); without
  // it their bits act as zero
  bool partner_commands = true;

  // A parser program other than the standard one: changes the class and bank words 0 to 15
  // that the standard program gives a packet
  std::function<void(RefPacket &)> program_rule;
};

struct MeterConfig {
  uint32_t cir = 0;
  uint32_t cbs = 0;
  uint32_t ebs = 0;
  bool aware = false;
};

enum class Outcome {
  kRxDrop,         // dropped and counted by receive
  kMalformedDrop,  // malformed action 2
  kHardwarePunt,   // malformed action 3 or a thread fault
  kFirmware,       // ran firmware, zero to two outputs
};

struct RefOutput {
  unsigned dest = 0;  // 1 MAC, 2 host
  unsigned reason = 0;
  uint64_t tuser = 0;
  std::vector<uint8_t> frame;

  // Checksum fields where 0x0000 and 0xFFFF are both right
  std::vector<unsigned> either_zero;
};

struct RefPacket {
  uint64_t index = 0;
  bool injected = false;
  std::vector<uint8_t> frame;
  uint64_t tuser = 0;
  uint64_t timestamp = 0;

  Outcome outcome = Outcome::kRxDrop;
  unsigned rx_counter = 0;
  unsigned seq = 0;

  unsigned code = 0;
  unsigned packet_class = 0;
  unsigned status = 0;
  bool flow_key = false;
  std::array<uint8_t, 40> key{};
  uint64_t hash = 0;
  int entry = -1;
  uint64_t generation = 0;
  uint64_t version = 0;

  uint32_t bank[32] = {};
  Retire retire;
  std::vector<MeterRequest> meter_requests;
  std::vector<unsigned> colors;

  std::vector<RefOutput> outputs;

  // Outputs for every other meter color, accepted when the packet's meter is shared by
  // several flows and the order of their operations is free
  std::vector<std::vector<RefOutput>> alternatives;
  bool meter_order_free = false;

  // The specification leaves the outcome open (for example an alias or a hit on a line
  // whose DRAM read would fail), so the packet cannot be checked
  std::string uncertain;

  // Partner command of the retire: its key, the entry it acted on and whether it failed
  unsigned partner = 0;
  std::array<uint8_t, 40> partner_key{};
  uint64_t partner_hash = 0;
  int partner_entry = -1;
  bool partner_failed = false;

  // Model that decided the packet, for the scoreboard's slot-order choices
  RefModel *owner = nullptr;
};

// One flow entry as the table should hold it, with every version it went through
struct RefEntry {
  bool valid = false;
  std::array<uint8_t, 40> key{};
  std::vector<Line> history;
  bool inexact = false;
  bool reply = false;
};

// Inserts of one bucket whose order the specification leaves free ("Flow order"): an
// auto-insert and the retire-time inserts and pairs of other keys just before it in the
// model's order, or a retire-time insert or pair and the auto-inserts just before it. The
// model decided the last insert last; in the other order it is decided before the others,
// takes the first one's slot and moves each of them one slot up.
struct SlotMove {
  uint64_t packet = 0;
  unsigned kind = 0;
  unsigned from = 0;
  unsigned to = 0;
};

struct SlotChoice {
  uint32_t bucket = 0;
  std::vector<SlotMove> moves;
};

class RefModel {
 public:
  explicit RefModel(const RefConfig &config);

  const RefConfig &config() const { return config_; }
  void configure_meter(unsigned index, const MeterConfig &meter);

  // Process one received or injected frame, in the order of sequence assignment
  const RefPacket &receive(const std::vector<uint8_t> &frame, uint64_t tuser, bool injected);

  // A new MAX_FRAME takes effect on each stream after the given bytes of the frame it is
  // receiving (0 between frames), and a frame whose length passed the limit in force at any
  // of its beats is oversize
  void change_max_frame(unsigned value, size_t mac_bytes, size_t inject_bytes);

  // Bucket line that the lookup of a frame reads first, or 0 when it has no flow key
  uint64_t bucket_line_of(const std::vector<uint8_t> &frame) const;

  // Write a flow into the table before traffic, as software would; not counted as an insert.
  // A flow that the table already holds is left as it is, and false is returned.
  bool preload(const std::vector<uint8_t> &frame, const uint32_t state[4], unsigned age_class);

  const std::vector<RefPacket> &packets() const { return packets_; }
  const std::array<uint64_t, kCounters> &counters() const { return counters_; }

  // Flow table as the specification lays it out in DRAM
  const std::map<uint64_t, Line> &table() const { return table_; }
  const std::map<uint32_t, RefEntry> &entries() const { return entries_; }
  uint64_t bucket_address(uint32_t bucket) const;
  uint64_t entry_address(uint32_t entry) const;
  uint32_t buckets() const { return 1u << config_.bucket_log2; }

  const MeterModel &meters() const { return meters_; }
  const std::set<unsigned> &meters_used() const { return meters_used_; }
  bool meter_shared(unsigned index) const;

  // Compare a DRAM image with the model's table; each mismatch is one line of text
  std::vector<std::string> compare_table(
      const std::function<Line(uint64_t address)> &read_line) const;

  // The invariants the model keeps by construction, checked again from its own records
  std::vector<std::string> check_invariants() const;

  unsigned uncertain_packets() const;

  // Recovery cases: firmware, faults and injected errors
  using Key = std::array<uint8_t, 40>;
  void set_firmware(const kn_entry_fn *entries) {
    journal_.push_back([entries](RefModel &model) { model.set_firmware(entries); });
    config_.entries = entries;
  }
  void set_fault_rule(const std::function<unsigned(const RefPacket &)> &rule) {
    journal_.push_back([rule](RefModel &model) { model.set_fault_rule(rule); });
    config_.fault_rule = rule;
  }
  bool key_of(const std::vector<uint8_t> &frame, Key *key, uint64_t *hash) const;
  int find_entry(const Key &key) const;

  // The flow's state is lost: its line, and with slot set its bucket slot, carry the poison
  // bit until a relearn. Whether a relearn writes the slot's poison bit back clean is not
  // specified, so that bit is not compared for the entry afterwards.
  bool poison(const Key &key, bool slot);

  // The next lookup of the flow that reads DRAM fails
  void fail_next_lookup(const Key &key) {
    journal_.push_back([key](RefModel &model) { model.fail_next_lookup(key); });
    failing_lookups_.insert(key);
  }

  // A counter event that follows from an injection, such as an aborted transmit
  void count_event(unsigned counter) {
    journal_.push_back([counter](RefModel &model) { model.count_event(counter); });
    counters_[counter]++;
  }

  // The flow's bucket slot may carry the poison bit in DRAM at the end
  // Translated flows: partner commands on, and the partner key of a retired packet
  void set_partner_commands(bool on) {
    journal_.push_back([on](RefModel &model) { model.set_partner_commands(on); });
    config_.partner_commands = on;
  }
  bool partner_key_of(const RefPacket &packet, Key *key, uint64_t *hash) const;

  // CTRL.AUTO_INSERT written between packets
  void set_auto_insert(bool on) {
    journal_.push_back([on](RefModel &model) { model.set_auto_insert(on); });
    config_.auto_insert = on;
  }

  void loosen_slot_poison(const Key &key) {
    journal_.push_back([key](RefModel &model) { model.loosen_slot_poison(key); });
    const int entry = find_entry(key);
    if (entry >= 0) loose_slot_poison_.insert(uint32_t(entry));
  }

  // Slot-order choices met so far, and a model that replays every input with one of them taken
  // the other way (and every choice taken before kept), or null when the inputs cannot be
  // replayed. Packets further apart than kMeetWindow in sequence are not taken to meet.
  static constexpr uint64_t kMeetWindow = 1024;
  const std::vector<SlotChoice> &slot_choices() const { return choices_; }
  std::unique_ptr<RefModel> with_choice(const SlotChoice &choice) const;

  // Take over another model, as the one that decides the packets from now on
  void adopt(RefModel &&other);

 private:
  struct Lookup {
    unsigned status = 0;
    int entry = -1;
    Line line{};
  };

  // Insert kinds: the packet's own insert (auto-insert or retire) and its partner's
  static constexpr unsigned kInsertOwn = 0;
  static constexpr unsigned kInsertPartner = 1;
  static constexpr unsigned kInsertNone = 2;

  struct InsertEvent {
    uint64_t packet = 0;
    unsigned kind = 0;
    bool at_lookup = false;
    unsigned way = 0;
  };

  Lookup lookup(const RefPacket &packet, bool syn);
  bool insert(const RefPacket &packet, const uint32_t state[4], unsigned age_class, int *entry,
              uint64_t owner = 0, unsigned kind = kInsertNone, bool at_lookup = false);
  void note_insert(uint32_t bucket, const InsertEvent &event);
  void retire(RefPacket &packet);
  void run_firmware(RefPacket &packet);
  void partner_command(RefPacket &packet);
  int find_by_hash(const Key &key, uint64_t hash);
  std::vector<RefOutput> outputs_of(const RefPacket &packet, const Retire &retire) const;

  Line &line_at(uint64_t address);
  uint64_t slot(uint32_t bucket, unsigned way);
  void set_slot(uint32_t bucket, unsigned way, uint64_t value);
  void record_version(int entry);

  RefConfig config_;
  std::vector<RefPacket> packets_;
  std::array<uint64_t, kCounters> counters_{};
  std::map<uint64_t, Line> table_;
  std::map<uint32_t, RefEntry> entries_;
  std::map<uint32_t, uint64_t> versions_;
  std::map<uint32_t, uint64_t> generations_;
  std::map<uint64_t, std::array<uint8_t, 40>> lock_keys_;
  MeterModel meters_;
  std::set<unsigned> meters_used_;
  std::map<unsigned, std::set<std::string>> meter_users_;
  unsigned next_seq_ = 0;
  std::set<Key> failing_lookups_;

  // MAX_FRAME at the first beat of each stream's frame, and the changes within it
  std::array<unsigned, 2> frame_max_{};
  std::array<std::vector<std::pair<size_t, unsigned>>, 2> max_changes_;

  std::set<uint32_t> loose_slot_poison_;

  // Inputs in order, for a replay with other slot choices, and the choices themselves. A model
  // that aging changed behind its inputs cannot be replayed.
  std::vector<std::function<void(RefModel &)>> journal_;
  bool replayable_ = true;
  RefConfig initial_config_;
  std::map<uint32_t, std::vector<InsertEvent>> recent_inserts_;
  std::vector<SlotChoice> choices_;
  std::map<std::pair<uint64_t, unsigned>, unsigned> forced_slots_;

  // Aging of entries (kn_ref_age.h)
  friend class RefAging;
};

// Partner commands in the done operand, the reply marker and the PAIR_FAILED counter
constexpr unsigned kPartnerNone = 0;
constexpr unsigned kPartnerPair = 1;
constexpr unsigned kPartnerUnpair = 2;
constexpr uint8_t kHwReply = 0x20;
constexpr unsigned kCntPairFailed = 29;

// Meter calls of one packet that are charged and journaled, and the color of every later call
constexpr unsigned kMeterCallsCharged = 4;
constexpr unsigned kMeterRefused = 3;

// Stamp kept in an entry line: ingress timestamp bits 51:20
uint32_t stamp_of(uint64_t timestamp);

// Editor model, built in its own file because its header clashes with the parser model's
RefOutput edit_output(const std::vector<uint8_t> &frame, uint32_t result, const uint32_t edit[16]);
RefOutput punt_output(const std::vector<uint8_t> &frame, unsigned reason);
bool output_matches(const RefOutput &expected, const std::vector<uint8_t> &seen,
                    std::string *difference);

// tuser fields
uint64_t make_tuser(unsigned port, bool error, unsigned reason, uint64_t timestamp);
unsigned tuser_port(uint64_t tuser);
bool tuser_error(uint64_t tuser);
unsigned tuser_reason(uint64_t tuser);
uint64_t tuser_timestamp(uint64_t tuser);

}  // namespace kn

#endif
