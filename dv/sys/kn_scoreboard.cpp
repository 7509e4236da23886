// Output scoreboard against the reference model
#include "kn_scoreboard.h"

#include <algorithm>
#include <cstdio>

#include "../common/kn_cover.h"

namespace kn {
namespace sys {

namespace {

constexpr unsigned kDestMac = 1;
constexpr unsigned kDestHost = 2;
constexpr uint64_t kPortMask = 0xf;

std::vector<const RefOutput *> outputs_to(const std::vector<RefOutput> &outputs, unsigned dest) {
  std::vector<const RefOutput *> selected;
  for (const RefOutput &output : outputs) {
    if (output.dest == dest) selected.push_back(&output);
  }
  return selected;
}

const char *const kStatusNames[8] = {"hit", "new", "not_found", "table_full",
                                     "lookup_error", "poisoned", "alias", "no_flow"};

// Count the cover events of an output that matched the model
void cover_output(const RefPacket *packet, const RefOutput &output, unsigned dest, bool aborted, unsigned index) {
  if (aborted) kn_cover("aborted_output");
  if (index == 1) kn_cover("second_output");
  if (dest == kDestHost) {
    kn_cover("punt_reason_" + std::to_string(output.reason));
    if (output.reason >= 0xC0) kn_cover("punt_malformed");
  }
  if (packet == nullptr) return;
  if (packet->status < 8 && packet->outcome == Outcome::kFirmware) {
    kn_cover(std::string("output_status_") + kStatusNames[packet->status]);
  }
  if (packet->injected) kn_cover("injected_output");
  for (unsigned color : packet->colors) kn_cover("output_meter_color_" + std::to_string(color));
  for (const MeterRequest &request : packet->meter_requests) {
    if (request.color) kn_cover("output_precolored_meter_call");
  }
}

}  // namespace

void LatencyStats::add(uint64_t value) {
  minimum = count ? std::min(minimum, value) : value;
  maximum = std::max(maximum, value);
  count++;
  total += value;
  samples.push_back(value);
}

uint64_t LatencyStats::percentile(double fraction) const {
  if (samples.empty()) return 0;
  std::vector<uint64_t> sorted = samples;
  std::sort(sorted.begin(), sorted.end());
  const size_t index = std::min(sorted.size() - 1, size_t(fraction * double(sorted.size())));
  return sorted[index];
}

void Scoreboard::check(bool ok, const std::string &text) {
  checks_++;
  if (ok) return;
  failures_++;
  if (messages_.size() < 40) messages_.push_back(text);
}

std::vector<Scoreboard::Expected> Scoreboard::expected_of(const RefPacket &packet, unsigned dest,
                                                           uint64_t ingress_cycle) const {
  // Every list of outputs the packet may have, the model's own first
  std::vector<std::vector<const RefOutput *>> lists;
  lists.push_back(outputs_to(packet.outputs, dest));
  if (packet.meter_order_free) {
    for (const auto &alternative : packet.alternatives) lists.push_back(outputs_to(alternative, dest));
  }
  size_t most = 0;
  for (const auto &list : lists) most = std::max(most, list.size());

  std::vector<Expected> outputs;
  for (size_t k = 0; k < most; k++) {
    Expected expected;
    expected.packet = packet.index;
    expected.output = unsigned(k);
    expected.ingress_cycle = ingress_cycle;
    expected.model_sends = k < lists[0].size();
    for (const auto &list : lists) {
      if (k < list.size()) expected.candidates.push_back(*list[k]);
      else expected.optional = true;
    }
    outputs.push_back(expected);
  }
  return outputs;
}

void Scoreboard::expect(const RefPacket &packet, uint64_t ingress_cycle) {
  if (packet.owner) model_ = packet.owner;
  if (packet.outcome == Outcome::kRxDrop) kn_cover("model_rx_drop");
  if (packet.outcome == Outcome::kMalformedDrop) kn_cover("model_malformed_drop");
  if (packet.outcome == Outcome::kHardwarePunt) kn_cover("model_hardware_punt");
  if (packet.outputs.size() == 2) kn_cover("model_two_outputs");
  if (packet.outcome == Outcome::kFirmware && packet.outputs.empty() && packet.status < 8) {
    kn_cover(std::string("model_firmware_drop_") + kStatusNames[packet.status]);
  }
  for (unsigned dest : {kDestMac, kDestHost}) {
    std::deque<Expected> &queue = dest == kDestMac ? mac_ : host_;
    for (const Expected &expected : expected_of(packet, dest, ingress_cycle)) queue.push_back(expected);
  }
}

// Outputs already seen must stay as the model gave them, so a choice is taken only when every
// packet before the first pending one keeps its outputs
bool Scoreboard::take_slot_choice(const Expected &pending, const SentFrame &frame, unsigned dest) {
  if (!model_) return false;
  uint64_t first_pending = pending.packet;
  for (const auto *queue : {&mac_, &host_}) {
    if (!queue->empty()) first_pending = std::min(first_pending, queue->front().packet);
  }
  const auto &choices = model_->slot_choices();
  unsigned tries = 0;
  for (size_t i = choices.size(); i-- > 0 && tries < 8;) {
    const SlotChoice &choice = choices[i];
    uint64_t first = pending.packet + 1;
    std::vector<uint64_t> identity = {choice.bucket};
    for (const SlotMove &move : choice.moves) {
      first = std::min(first, move.packet);
      identity.insert(identity.end(), {move.packet, move.kind, move.to});
    }
    if (first > pending.packet || !choices_tried_.insert(identity).second) continue;
    tries++;
    std::unique_ptr<RefModel> other = model_->with_choice(choice);
    if (!other) continue;

    // The frame must be the packet's output in the other order
    const RefPacket &packet = other->packets()[pending.packet];
    const auto outputs = expected_of(packet, dest, pending.ingress_cycle);
    bool same = false;
    if (pending.output < outputs.size()) {
      for (const RefOutput &candidate : outputs[pending.output].candidates) {
        std::string why;
        same |= output_matches(candidate, frame.bytes, &why) && ((frame.tuser ^ candidate.tuser) & ~kPortMask) == 0;
      }
    }
    if (!same) continue;
    bool kept = true;
    for (uint64_t n = std::min(first, first_pending); n < first_pending && kept; n++) {
      const auto &before = model_->packets()[n].outputs;
      const auto &after = other->packets()[n].outputs;
      kept = before.size() == after.size();
      for (size_t k = 0; kept && k < before.size(); k++) kept = before[k].frame == after[k].frame;
    }
    if (!kept) continue;

    std::string moves;
    for (const SlotMove &move : choice.moves) {
      moves += " packet " + std::to_string(move.packet) + (move.kind ? " pair " : " insert ") +
               std::to_string(move.from) + " to " + std::to_string(move.to) + ",";
    }
    moves.pop_back();
    std::printf("  slot order of bucket %u taken the other way:%s\n", choice.bucket, moves.c_str());
    model_->adopt(std::move(*other));
    slot_choices_taken_++;
    kn_cover("slot_choice_taken");
    refresh();
    return true;
  }
  return false;
}

// Predict every pending output again, keeping what was already matched of each packet
void Scoreboard::refresh() {
  for (unsigned dest : {kDestMac, kDestHost}) {
    std::deque<Expected> &queue = dest == kDestMac ? mac_ : host_;
    std::deque<Expected> rebuilt;
    for (size_t i = 0; i < queue.size();) {
      const uint64_t packet = queue[i].packet;
      const unsigned first = queue[i].output;
      const uint64_t ingress = queue[i].ingress_cycle;
      const bool aborted = queue[i].aborted;
      while (i < queue.size() && queue[i].packet == packet) i++;
      for (Expected expected : expected_of(model_->packets()[packet], dest, ingress)) {
        if (expected.output < first) continue;
        expected.aborted = aborted;
        rebuilt.push_back(expected);
      }
    }
    queue.swap(rebuilt);
  }
}

void Scoreboard::match(std::deque<Expected> &queue, const SentFrame &frame, unsigned dest) {
  const char *stream = dest == kDestMac ? "MAC" : "host";
  const uint64_t count = dest == kDestMac ? mac_frames_ : host_frames_;
  if (first_output_ == 0) first_output_ = frame.first_cycle;
  last_output_ = frame.last_cycle;
  if (queue.empty()) {
    check(false, std::string("unexpected ") + stream + " frame " + std::to_string(count) + " of " +
                     std::to_string(frame.bytes.size()) + " bytes at cycle " +
                     std::to_string(frame.first_cycle));
    return;
  }

  // Look past entries that may be left out: punts dropped for a full punt queue and outputs
  // that an order-free meter color removes
  const uint64_t mask = dest == kDestMac ? ~uint64_t{0} : ~kPortMask;
  std::string difference;
  size_t found = queue.size();
  size_t choice = 0;
  for (size_t i = 0; i < queue.size() && i < 64 && found == queue.size(); i++) {
    for (size_t j = 0; j < queue[i].candidates.size(); j++) {
      const RefOutput &candidate = queue[i].candidates[j];
      std::string why;
      bool same = output_matches(candidate, frame.bytes, &why);
      if (queue[i].aborted) {
        same = tuser_error(frame.tuser) && ((frame.tuser ^ candidate.tuser) & mask & ~kUserError) == 0;
        if (!same) why = "aborted frame without the error bit or with another tuser";
      } else if (same && (frame.tuser & mask) != (candidate.tuser & mask)) {
        char text[96];
        std::snprintf(text, sizeof text, "tuser 0x%016llx, expected 0x%016llx",
                      static_cast<unsigned long long>(frame.tuser),
                      static_cast<unsigned long long>(candidate.tuser));
        why = text;
        same = false;
      }
      if (i == 0 && difference.empty()) difference = why;
      if (same) {
        found = i;
        choice = j;
        break;
      }
    }
    if (!queue[i].optional && dest != kDestHost) break;
  }

  if (found == queue.size() && take_slot_choice(queue.front(), frame, dest)) {
    match(queue, frame, dest);
    return;
  }
  if (found == queue.size()) {
    const Expected &expected = queue.front();
    check(false, std::string(stream) + " frame " + std::to_string(count) + " (packet " +
                     std::to_string(expected.packet) + " output " + std::to_string(expected.output) +
                     "): " + difference);
    queue.pop_front();
    return;
  }

  // Account for the entries passed over, then take the match
  for (size_t i = 0; i < found; i++) {
    if (queue.front().optional) order_free_resolved_++;
    else punts_skipped_++;
    queue.pop_front();
  }
  const Expected expected = queue.front();
  queue.pop_front();
  check(true, "");
  const RefPacket *packet = nullptr;
  if (model_ && expected.packet < model_->packets().size() &&
      model_->packets()[expected.packet].index == expected.packet) {
    packet = &model_->packets()[expected.packet];
  }
  cover_output(packet, expected.candidates[choice], dest, expected.aborted, expected.output);
  if (!expected.model_sends || choice != 0) order_free_resolved_++;
  if (dest == kDestMac) {
    mac_latency_.add(frame.first_cycle - expected.ingress_cycle);
    packet_latency_.push_back({expected.packet, frame.first_cycle - expected.ingress_cycle});
  }
}

void Scoreboard::mac_frame(const SentFrame &frame) {
  mac_cycles_.push_back(frame.first_cycle);
  match(mac_, frame, kDestMac);
  mac_frames_++;
}

void Scoreboard::host_frame(const SentFrame &frame) {
  match(host_, frame, kDestHost);
  host_frames_++;
}

void Scoreboard::finish(const RefModel &model, const FinalState &state) {
  // Outputs that never came
  unsigned missing = 0;
  for (const Expected &expected : mac_) {
    if (expected.optional) continue;
    missing++;
    if (missing <= 5) check(false, "missing MAC output of packet " + std::to_string(expected.packet));
  }
  for (const Expected &expected : host_) {
    if (!expected.optional) punts_skipped_++;
  }
  if (missing > 5) check(false, std::to_string(missing - 5) + " more MAC outputs missing");
  mac_.clear();
  host_.clear();

  // Counters that follow from the traffic
  const auto &expected = model.counters();
  for (unsigned n = 0; n < kCounters; n++) {
    if (!counter_exact(n)) continue;
    if (n == kCntOutDrops && order_free_resolved_ > 0) continue;
    if (n == kCntTxFrames && order_free_resolved_ > 0) continue;
    const uint32_t want = uint32_t(expected[n]);
    char text[96];
    std::snprintf(text, sizeof text, "counter %s is %u, expected %u", counter_name(n),
                  state.counters[n], want);
    check(state.counters[n] == want, text);
  }

  // Counters that follow from what was seen at the ports
  const struct {
    unsigned index;
    uint64_t want;
  } seen[] = {
      {kCntTxFrames, mac_frames_},
      {kCntPuntFrames, host_frames_},
      {kCntPuntDrops, punts_skipped_},
      {kCntAxiErrors, state.dram_error_responses},
      {kCntRxDropNoCell, 0},
      {kCntEccCorrected, 0},
      {kCntEccUncorrected, 0},
      {kCntParity, 0},
  };
  for (auto item : seen) {
    auto override = counter_overrides_.find(item.index);
    if (override != counter_overrides_.end()) item.want = override->second;
    char text[96];
    std::snprintf(text, sizeof text, "counter %s is %u, expected %llu", counter_name(item.index),
                  state.counters[item.index], static_cast<unsigned long long>(item.want));
    check(state.counters[item.index] == uint32_t(item.want), text);
  }

  // Count the counters that the block raised, and its log
  for (unsigned n = 0; n < kCounters; n++) {
    if (state.counters[n]) kn_cover(std::string("counter_") + counter_name(n));
  }
  if (state.log_count) kn_cover("error_log_entries");

  // Nothing left in flight, and no error logged by a clean run
  check(state.drained, "STATUS.DRAINED is clear at the end");
  if (state.dram_error_responses == 0 && expected[kCntThreadFaults] == 0 && counter_overrides_.empty()) {
    check(state.log_count == 0, "error log holds " + std::to_string(state.log_count) + " entries");
  }
}

// Recovery cases

bool Scoreboard::expect_aborted(uint64_t packet) {
  bool found = false;
  for (Expected &expected : mac_) {
    if (expected.packet != packet) continue;
    expected.aborted = true;
    found = true;
  }
  return found;
}

}  // namespace sys
}  // namespace kn
