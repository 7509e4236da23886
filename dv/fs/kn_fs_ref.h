// Flow-state reference
#ifndef KN_FS_REF_H
#define KN_FS_REF_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

namespace kn {
namespace fs {

using Line = std::array<uint8_t, 64>;
using Key = std::array<uint8_t, 40>;

enum Status : unsigned {
  kHit = 0,
  kNew = 1,
  kNotFound = 2,
  kTableFull = 3,
  kLookupError = 4,
  kPoisoned = 5,
  kAlias = 6,
  kNoFlow = 7,
};

enum Disposition : unsigned {
  kWrite = 0,
  kDiscard = 1,
  kInsert = 2,
  kDelete = 3,
  kRelearn = 4,
};

enum AgeResult : unsigned {
  kAgeKept = 0,
  kAgeExpired = 1,
  kAgeSkipped = 2,
  kAgeGone = 3,
};

constexpr uint64_t kLockMask = (1ull << 41) - 1;
constexpr unsigned kLineHw = 40;
constexpr unsigned kLineStamp = 44;
constexpr unsigned kLineState = 48;
constexpr uint8_t kHwValid = 1;
constexpr uint8_t kHwPoison = 2;
constexpr uint64_t kSlotValid = 1ull << 32;
constexpr uint64_t kSlotPoison = 1ull << 33;

const char *status_name(unsigned status);
const char *age_name(unsigned result);
uint32_t stamp_of(uint64_t timestamp);
uint32_t get32(const uint8_t *bytes);
void put32(uint8_t *bytes, uint32_t value);
uint64_t get64(const uint8_t *bytes);
void put64(uint8_t *bytes, uint64_t value);
std::string line_text(const Line &line);

// Partner commands: done bits 9:8 and 14:12 with the retire bank words they read
constexpr uint8_t kHwReply = 0x20;
constexpr unsigned kPartnerNone = 0;
constexpr unsigned kPartnerPair = 1;
constexpr unsigned kPartnerUnpair = 2;

struct PartnerCommand {
  unsigned command = kPartnerNone;
  unsigned age_class = 0;
  unsigned results = 0;
  uint32_t result0 = 0;
  uint32_t words[9] = {};
  uint32_t state[4] = {};
};

struct PartnerOutcome {
  bool made = false;
  bool pending = false;
  bool failed = false;
  uint32_t bucket = 0;
  Key key{};
  uint64_t hash = 0;
  const char *what = "";
};

struct FsConfig {
  uint64_t seed = 0;
  unsigned bucket_log2 = 12;
  uint64_t bucket_base = 0x0000100000ull;
  uint64_t entry_base = 0x0001000000ull;
  bool auto_insert = true;
};

// One packet as the parser hands it to the dispatcher
struct FsPacket {
  uint64_t id = 0;
  Key key{};
  uint64_t hash = 0;
  bool flow_key = false;
  bool syn = false;
  uint64_t timestamp = 0;
};

// What a packet was dispatched with, and what its retire did
struct FsRecord {
  FsPacket packet;
  bool dispatched = false;
  bool retired = false;
  unsigned status = 0;
  Line line{};
  std::string note;
  uint64_t arrival_cycle = 0;
};

class FsRef {
 public:
  explicit FsRef(const FsConfig &config);

  const FsConfig &config() const { return config_; }
  uint32_t bucket_of(uint64_t hash) const { return uint32_t(hash) & ((1u << config_.bucket_log2) - 1); }
  uint64_t bucket_address(uint32_t bucket) const { return config_.bucket_base + 64ull * bucket; }
  uint64_t entry_address(uint32_t entry) const { return config_.entry_base + 64ull * entry; }

  // Put a flow into DRAM before traffic; returns the entry index, or -1 when its bucket is full
  int preload(const Key &key, uint64_t hash, const uint32_t state[4], unsigned age_class,
              uint32_t stamp, bool poison, Line *line, bool reply = false);

  // Take a flow found in DRAM as it is, for a restart after reset
  void adopt(const Key &key, uint64_t hash, uint32_t entry, const Line &line);

  // A dirty line lost on chip with its tag is written back poisoned
  void poison(const Key &key);

  // 64-byte lines whose reads the DRAM answers with an error
  void set_read_error(uint64_t address, bool on);

  // A write of the flow's entry will fail: it reads as poisoned with any state until relearned
  void lose_write(const Key &key);

  // The flow's entry was rewritten outside a packet, as a poison write does
  void replace_line(const Key &key, const Line &line);

  // A packet has been handed to the dispatcher
  void arrive(const FsPacket &packet, uint64_t cycle = 0);

  // Check a dispatch against the flow's newest state. Returns an empty string when the status
  // and bank words 16 to 31 are allowed, and otherwise the expected and seen values.
  std::string dispatch(uint64_t id, unsigned status, const uint32_t words[16]);

  // A retire of a dispatched packet; fault set means killed (state left as it was)
  void retire(uint64_t id, unsigned disposition, unsigned age_class, const uint32_t state[4],
              bool fault);

  // The partner command of a retired packet. direction is bank word 0 bit 20 at dispatch. The
  // command is left pending, because packets of the partner key that arrived before the
  // retiring packet's record may take the partner lock ahead of it. It is carried out when a
  // dispatch or an age check shows that it has run, when its failure is logged, or by
  // run_partners once the block has drained.
  PartnerOutcome partner(uint64_t id, bool direction, const PartnerCommand &command);

  // The retiring packet's reorder record was written in this cycle
  void partner_recorded(uint64_t id, uint64_t cycle);

  // The design logged the packet's partner command as failed. Returns false when the
  // specification allows no failure for it.
  bool partner_failed(uint64_t id);

  // The outcome of a packet's partner command, pending or carried out
  PartnerOutcome partner_outcome(uint64_t id) const;

  // Carry out every pending partner command, oldest first
  void run_partners();
  unsigned partners_pending() const { return unsigned(pending_partners_.size()); }

  // Dispatches of a partner key whose order against a pending command was free, split by
  // whether the packet went ahead of the command or behind it
  unsigned free_orders_ahead() const { return free_ahead_; }
  unsigned free_orders_behind() const { return free_behind_; }

  // The canonical key of the packet's first output as edited
  Key partner_key(const FsPacket &packet, bool direction, const PartnerCommand &command) const;

  // Check the entry index of bank word 26 at dispatch; empty when allowed
  std::string check_index(uint64_t id, unsigned status, uint32_t index);

  // An age check taken by the dispatcher at stamp now. A flow with a packet between arrival
  // and retire is skipped, and an expired flow is deleted.
  unsigned age_check(const Key &key, uint32_t now, const std::array<uint32_t, 8> &timeout);

  // The outcomes an age check may have, as a mask of results. With no partner command pending
  // on the key it is age_check. Otherwise the check may come before or after each command, or
  // meet one holding the lock, and age_outcome applies the result that the check gave.
  unsigned age_choices(const Key &key, uint32_t now, const std::array<uint32_t, 8> &timeout);
  void age_outcome(unsigned result);

  // The design has drained, so no insert or delete of the past is still in flight
  void settle();

  // Compare a drained DRAM image with the table; each mismatch is one line of text
  std::vector<std::string> check_dram(const std::function<Line(uint64_t)> &read_line) const;

  const FsRecord &record(uint64_t id) const { return records_.at(id); }
  bool exists(const Key &key) const;
  Line newest(const Key &key) const;
  unsigned flows() const { return unsigned(flows_.size()); }
  unsigned inserts() const { return inserts_; }
  unsigned deletes() const { return deletes_; }
  unsigned pending() const;

 private:
  struct Flow {
    bool exists = false;
    Line line{};
    uint64_t hash = 0;
    std::vector<Line> history;
    bool stamp_open = false;
    bool state_open = false;
    int preload_entry = -1;
  };
  struct Bucket {
    std::set<Key> members;
    unsigned recent_deletes = 0;
    unsigned recent_inserts = 0;
  };

  struct PendingPartner {
    uint64_t id = 0;
    PartnerOutcome outcome;
    PartnerCommand command;
    uint8_t own_marker = 0;
    uint32_t stamp = 0;
    bool recorded = false;
    uint64_t record_cycle = 0;
  };

  std::string dispatch_now(uint64_t id, unsigned status, const uint32_t words[16]);
  PartnerOutcome run_partner(size_t index, bool free_failure);
  size_t run_ahead(size_t at, const std::function<bool(const PendingPartner &)> &which);
  bool may_fail_freely(const PendingPartner &pending) const;
  unsigned pending_pairs_in(uint32_t bucket) const;

  std::string expect_text(const FsRecord &record, const std::vector<std::pair<unsigned, Line>> &choices,
                          unsigned status, const Line &seen) const;
  bool may_error(const FsPacket &packet) const;
  void create(const FsPacket &packet, const uint32_t state[4], unsigned age_class);
  void erase(const Key &key);

  FsConfig config_;
  std::map<uint64_t, FsRecord> records_;
  std::map<Key, Flow> flows_;
  std::map<uint32_t, Bucket> buckets_;
  std::set<uint64_t> read_errors_;
  std::set<uint64_t> waiting_syn_;
  std::deque<PendingPartner> pending_partners_;
  std::map<uint64_t, PartnerOutcome> partner_outcomes_;
  std::vector<std::pair<unsigned, std::shared_ptr<FsRef>>> age_branches_;
  unsigned inserts_ = 0;
  unsigned deletes_ = 0;
  unsigned free_ahead_ = 0;
  unsigned free_behind_ = 0;
};

}  // namespace fs
}  // namespace kn

#endif
