// Aging in the system reference model
#ifndef KN_REF_AGE_H
#define KN_REF_AGE_H

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <vector>

#include "kn_ref_model.h"

namespace kn {

constexpr unsigned kAgeClasses = 8;
constexpr unsigned kCntAgeChecks = 26;
constexpr unsigned kCntAgeSkipped = 27;
constexpr unsigned kCntScrubPasses = 28;

// Last-seen stamp and aging class of an entry line
uint32_t line_stamp(const Line &line);
unsigned line_class(const Line &line);

// The expiry rule of "Stamps and aging" applied to the model's table. The model does not
// know when the walk reaches a flow, so the case says when an age check of every live entry
// has been made at one stamp (expire), or hands over a frame whose flow an age check may meet
// in either order (receive_either, then resolve once the block's output shows the order).
class RefAging {
 public:
  using Timeouts = std::array<uint32_t, kAgeClasses>;

  RefAging() { timeouts_.fill(0); }
  explicit RefAging(const Timeouts &timeouts) : timeouts_(timeouts) {}
  const Timeouts &timeouts() const { return timeouts_; }

  // Idle time at stamp now, zero for a stamp newer than now
  static uint32_t idle(const Line &line, uint32_t now);
  bool expires(const Line &line, uint32_t now) const;

  // Stamp of the newest frame the model received, as the block's current stamp follows it
  static uint32_t newest_stamp(const RefModel &model);

  // Live entries, and those that an age check at stamp now deletes
  static std::vector<uint32_t> live(const RefModel &model);
  std::vector<uint32_t> expired(const RefModel &model, uint32_t now) const;
  static const Line &line(const RefModel &model, uint32_t entry);

  // An age check of every live entry at stamp now; returns the number deleted
  unsigned expire(RefModel &model, uint32_t now) const;

  // Delete one entry as an expiring age check does, counted in AGED and DELETES
  static void age_out(RefModel &model, uint32_t entry);

  // A frame of the flow of entry whose age check may come first or second
  const RefPacket &receive_either(RefModel &model, uint32_t entry, const std::vector<uint8_t> &frame,
                                  uint64_t tuser);
  void resolve(RefModel &model, uint64_t packet, bool expired);
  size_t unresolved() const { return branches_.size(); }

  // Stamp of a preloaded entry, as software wrote it
  static void set_stamp(RefModel &model, uint32_t entry, uint32_t stamp);

  // Table initialization: every bucket zero and every entry gone
  static void clear_table(RefModel &model);

 private:
  struct Branch {
    std::unique_ptr<RefModel> expired;
    std::array<uint64_t, kCounters> kept_counters{};
    std::vector<uint32_t> entries;
  };

  static void copy_entry(const RefModel &from, RefModel &to, uint32_t entry);

  Timeouts timeouts_;
  std::map<uint64_t, Branch> branches_;
};

}  // namespace kn

#endif
