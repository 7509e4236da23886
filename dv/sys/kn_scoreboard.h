// Output scoreboard against the reference model
#ifndef KN_SCOREBOARD_H
#define KN_SCOREBOARD_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "kn_ref_model.h"
#include "kn_sys_models.h"

namespace kn {
namespace sys {

struct LatencyStats {
  uint64_t count = 0;
  uint64_t total = 0;
  uint64_t minimum = 0;
  uint64_t maximum = 0;
  std::vector<uint64_t> samples;

  void add(uint64_t value);
  uint64_t percentile(double fraction) const;
  double mean() const { return count ? double(total) / double(count) : 0.0; }
};

// What the block reports at the end of a run
struct FinalState {
  std::array<uint32_t, kCounters> counters{};
  bool drained = false;
  uint32_t log_count = 0;
  uint64_t dram_error_responses = 0;
};

class Scoreboard {
 public:
  // Queue the outputs that the model predicts for a packet, with its first ingress cycle
  void expect(const RefPacket &packet, uint64_t ingress_cycle);

  void mac_frame(const SentFrame &frame);
  void host_frame(const SentFrame &frame);

  size_t outstanding() const { return mac_.size() + host_.size(); }
  void finish(const RefModel &model, const FinalState &state);

  unsigned checks() const { return checks_; }
  unsigned failures() const { return failures_; }
  const std::vector<std::string> &messages() const { return messages_; }

  const LatencyStats &mac_latency() const { return mac_latency_; }
  const std::vector<std::pair<uint64_t, uint64_t>> &packet_latency() const { return packet_latency_; }
  const std::vector<uint64_t> &mac_cycles() const { return mac_cycles_; }
  uint64_t mac_frames() const { return mac_frames_; }
  uint64_t host_frames() const { return host_frames_; }
  uint64_t first_output_cycle() const { return first_output_; }
  uint64_t last_output_cycle() const { return last_output_; }
  uint64_t punts_skipped() const { return punts_skipped_; }
  uint64_t order_free_resolved() const { return order_free_resolved_; }
  uint64_t slot_choices_taken() const { return slot_choices_taken_; }

  // Recovery cases: counters whose value the case works out from its injections, in place
  // of the value seen at the ports or zero
  void expect_counter(unsigned index, uint64_t value) { counter_overrides_[index] = value; }

  // The packet's MAC outputs leave aborted: error bit set, data not compared. False when
  // none of them is still expected.
  bool expect_aborted(uint64_t packet);

 private:
  struct Expected {
    uint64_t packet = 0;
    unsigned output = 0;
    uint64_t ingress_cycle = 0;
    std::vector<RefOutput> candidates;
    bool optional = false;  // an order-free meter color can leave this output out
    bool model_sends = true;
    bool aborted = false;
  };

  void check(bool ok, const std::string &text);
  void match(std::deque<Expected> &queue, const SentFrame &frame, unsigned dest);
  std::vector<Expected> expected_of(const RefPacket &packet, unsigned dest, uint64_t ingress_cycle) const;

  // Take the other order of a slot choice of the model when that explains a frame the model
  // does not give, and predict every pending output again from that order
  bool take_slot_choice(const Expected &expected, const SentFrame &frame, unsigned dest);
  void refresh();

  std::deque<Expected> mac_;
  std::deque<Expected> host_;
  unsigned checks_ = 0;
  unsigned failures_ = 0;
  std::vector<std::string> messages_;
  LatencyStats mac_latency_;
  std::vector<std::pair<uint64_t, uint64_t>> packet_latency_;
  std::vector<uint64_t> mac_cycles_;
  uint64_t mac_frames_ = 0;
  uint64_t host_frames_ = 0;
  uint64_t first_output_ = 0;
  uint64_t last_output_ = 0;
  uint64_t punts_skipped_ = 0;
  uint64_t order_free_resolved_ = 0;
  int64_t drop_adjust_ = 0;
  int64_t tx_adjust_ = 0;
  std::map<unsigned, uint64_t> counter_overrides_;
  RefModel *model_ = nullptr;
  uint64_t slot_choices_taken_ = 0;
  std::set<std::vector<uint64_t>> choices_tried_;
};

}  // namespace sys
}  // namespace kn

#endif
