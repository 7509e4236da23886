// Front-end testbench environment
#include "kn_fe_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vkn_fe_tb.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "kn_ucode.h"
#include "verilated.h"

namespace kn {

namespace {

constexpr unsigned kBeatBytes = 64;
constexpr unsigned kHalfBytes = 64;
constexpr double kClockMhz = 575.0;
constexpr double kLineGbps = 100.0;
constexpr unsigned kWireOverhead = 24;
constexpr unsigned kMaxErrorsShown = 25;

// Descriptor fields
constexpr unsigned kDescHead = 0;
constexpr unsigned kDescLength = 11;
constexpr unsigned kDescPort = 25;
constexpr unsigned kDescTimestamp = 29;
constexpr unsigned kDescSeq = 77;
constexpr unsigned kDescSum = 86;
constexpr unsigned kDescHost = 102;

template <typename Wide>
uint64_t get_bits(const Wide &wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    value |= uint64_t((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename Wide>
void set_bits(Wide &wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

double wire_cycles(size_t length) {
  return double(length + kWireOverhead) * 8.0 * kClockMhz / (kLineGbps * 1000.0);
}

double RateSample::cycles_per_packet() const {
  if (packets < 2) return 0;
  return double(last_out - first_out) / double(packets - 1);
}

Bench::Bench(VerilatedContext *context, uint64_t seed)
    : top_(new Vkn_fe_tb(context)), context_(context), random_(seed) {
  host_.host = true;
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() {
  top_->final();
  kn_coverage_write(context_);
  delete top_;
}

void Bench::error(const std::string &text) {
  errors_++;
  if (errors_ <= kMaxErrorsShown) std::printf("  ERROR @%llu: %s\n", (unsigned long long)cycle_, text.c_str());
}

void Bench::clear_state() {
  mac_ = Source();
  host_ = Source();
  host_.host = true;
  next_seq_ = 0;
  cells_held_ = 0;
  seqs_in_flight_ = 0;
  expected_.clear();
  free_contexts_.clear();
  for (unsigned context = 0; context < kContexts; context++) free_contexts_.push_back(context);
  parser_contexts_.clear();
  returning_contexts_.clear();
  reissues_.clear();
  reissue_expected_.clear();
  tx_jobs_.clear();
  tx_current_.reset();
  tx_waiting_ = false;
  read_issue_.clear();
  read_pending_.clear();
  free_queue_.clear();
  release_queue_.clear();
  freeing_cells_.clear();
  expected_counters_.fill(0);
  seen_counters_.fill(0);
  buffer_events_.clear();
}

void Bench::reset(unsigned cycles) {
  if (mac_.active && mac_.beat > 0) kn_cover("reset_in_mac_frame");
  if (host_.active && host_.beat > 0) kn_cover("reset_in_injected_frame");
  if (!expected_.empty()) kn_cover("reset_with_packets_waiting");
  clear_state();
  rx_enable = false;
  top_->rst_n = 0;
  for (unsigned i = 0; i < cycles; i++) step();
  top_->rst_n = 1;
}

bool Bench::init_done() const { return top_->init_done; }

bool Bench::wait_init(uint64_t limit) {
  return run_until([this] { return init_done(); }, limit);
}

void Bench::load_microcode() {
  load_program(std::vector<uint32_t>(kn_ucode_program, kn_ucode_program + KN_UC_PROGRAM_LEN));
}

void Bench::load_program(const std::vector<uint32_t> &program) {
  for (unsigned address = 0; address < kUcodeWords; address++) {
    top_->csr_ucode_we = 1;
    top_->csr_ucode_addr = address;
    top_->csr_ucode_wdata = address < program.size() ? program[address] : 0;
    step();
  }
  top_->csr_ucode_we = 0;
  step();

  // Read the store back through the same port
  for (unsigned address = 0; address < kUcodeWords; address++) {
    const uint32_t expected = address < program.size() ? program[address] : 0;
    top_->csr_ucode_re = 1;
    top_->csr_ucode_addr = address;
    step();
    top_->csr_ucode_re = 0;
    unsigned wait = 0;
    while (!top_->fex_csr_rvalid && wait < 8) {
      step();
      wait++;
    }
    if (!top_->fex_csr_rvalid) {
      error("microcode read of word " + std::to_string(address) + " gave no answer");
      break;
    }
    if (top_->fex_csr_rdata != expected) {
      error("microcode word " + std::to_string(address) + " reads " + hex(top_->fex_csr_rdata) + " expected " + hex(expected));
    }
    step();
  }
}

unsigned Bench::free_count() const { return top_->pbuf_free_count; }

void Bench::send(const FrameSpec &frame, bool host) {
  Source &source = host ? host_ : mac_;
  if (!source.active && source.queue.empty()) {
    source.idle_until = std::max(source.idle_until, cycle_ + frame.idle_before);
  }
  source.queue.push_back(frame);
}

void Bench::reissue(const std::shared_ptr<Packet> &packet, bool buffer_error) {
  if (free_contexts_.empty()) {
    error("no free context for a reissue");
    return;
  }
  Reissue request;
  request.packet = packet;
  request.context = free_contexts_.back();
  request.buffer_error = buffer_error;
  free_contexts_.pop_back();
  reissues_.push_back(request);
}

void Bench::step() {
  drive();
  top_->clk = 0;
  top_->eval();
  sample();
  top_->clk = 1;
  top_->eval();
  cycle_++;
  if (cycle_ == cycle_limit_) error("cycle watchdog expired");
}

uint32_t Bench::age_now() const { return top_->rx_age_now; }

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Bench::run_until(const std::function<bool()> &done, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  return done();
}

bool Bench::quiet() const {
  return mac_.queue.empty() && !mac_.active && host_.queue.empty() && !host_.active &&
         expected_.empty() && reissues_.empty() && reissue_expected_.empty() &&
         (hold_tx || (tx_jobs_.empty() && !tx_current_)) && (hold_frees || free_queue_.empty()) &&
         (hold_releases || release_queue_.empty()) && freeing_cells_.empty() &&
         read_pending_.empty() && (hold_contexts || returning_contexts_.empty());
}

bool Bench::drain(uint64_t limit) {
  if (run_until([this] { return quiet(); }, limit)) {
    run(64);
    return true;
  }
  for (const auto &packet : expected_) {
    std::printf("  not delivered: %s (seq %u, %s, last beat @%llu)\n", packet->frame.name.c_str(), packet->seq,
                packet->host ? "injected" : "MAC", (unsigned long long)packet->last_beat_cycle);
  }
  error("drain timed out: " + std::to_string(expected_.size()) + " packets not delivered, " +
        std::to_string(tx_jobs_.size()) + " transmit jobs, " + std::to_string(free_queue_.size()) +
        " frees waiting");
  return false;
}

// Drive every input for the coming clock edge
void Bench::drive() {
  const bool in_reset = !top_->rst_n;
  top_->cfg_rx_enable = rx_enable;
  top_->cfg_min_frame = min_frame;
  top_->cfg_max_frame = max_frame;
  top_->cfg_seed = parse.seed;
  top_->cfg_mal_action = parse.malformed_actions;

  drive_source(mac_);
  drive_source(host_);
  if (in_reset) {
    top_->s_mac_tvalid = 0;
    top_->s_inj_tvalid = 0;
  }

  // Return contexts whose packets have retired
  while (!returning_contexts_.empty() && returning_contexts_.begin()->first <= cycle_ && !hold_contexts) {
    free_contexts_.push_back(returning_contexts_.begin()->second);
    returning_contexts_.erase(returning_contexts_.begin());
  }
  top_->dsp_fex_ctx_valid = !in_reset && !hold_contexts && !free_contexts_.empty();
  top_->dsp_fex_ctx = free_contexts_.empty() ? 0 : free_contexts_.front();

  top_->dsp_fex_rei_valid = !in_reset && !reissues_.empty();
  if (!reissues_.empty()) {
    top_->dsp_fex_rei_ctx = reissues_.front().context;
    for (unsigned i = 0; i < 4; i++) top_->dsp_fex_rei_desc[i] = reissues_.front().packet->desc[i];
  }

  std::uniform_real_distribution<double> chance(0.0, 1.0);
  out_ready_ = !in_reset && chance(random_) < out_ready_probability;
  top_->fex_dsp_ready = out_ready_;

  // Transmit reads, frees and releases
  advance_tx();
  top_->tx_pbuf_rd_valid = !in_reset && !read_issue_.empty();
  top_->tx_pbuf_rd_cell = read_issue_.empty() ? 0 : read_issue_.front().cell;

  top_->tx_pbuf_free_valid = !in_reset && !hold_frees && !free_queue_.empty();
  if (!free_queue_.empty()) {
    top_->tx_pbuf_free_head = free_queue_.front()->head;
    top_->tx_pbuf_free_cells = free_queue_.front()->cells;
  }

  top_->ord_rx_release = !in_reset && !hold_releases && !release_queue_.empty();
}

void Bench::drive_source(Source &source) {
  auto &valid = source.host ? top_->s_inj_tvalid : top_->s_mac_tvalid;
  valid = 0;
  if (!source.active) {
    if (source.queue.empty() || double(cycle_) < source.next_start || cycle_ < source.idle_until) return;
    if (!top_->rst_n || !top_->init_done) return;
    const FrameSpec &frame = source.queue.front();
    source.active = true;
    source.beat = 0;
    // Keep the fractional schedule while frames follow each other, and restart it after a gap
    const double base = double(cycle_) < source.next_start + 1.0 ? source.next_start : double(cycle_);
    switch (frame.pace) {
      case Pace::kLine:
        source.next_start = base + wire_cycles(frame.data.size());
        break;
      case Pace::kFixed:
        source.next_start = base + frame.interval;
        break;
      case Pace::kBackToBack:
        source.next_start = double(cycle_);
        break;
    }
  }

  // Wait between beats while held, but never take back a beat already offered
  const bool hold = source.host ? hold_inject : hold_mac;
  if (hold && !source.offered) return;

  const FrameSpec &frame = source.queue.front();
  const size_t offset = size_t(source.beat) * kBeatBytes;
  const size_t bytes = std::min<size_t>(kBeatBytes, frame.data.size() - offset);
  const bool last = offset + bytes >= frame.data.size();
  const uint64_t user = uint64_t(frame.port & 0xF) | uint64_t(frame.mac_error) << 4 |
                        (frame.timestamp & 0xFFFFFFFFFFFFull) << 16;
  const uint64_t keep = bytes == 64 ? ~0ull : (1ull << bytes) - 1;

  // Fill the data word, leaving lanes past the end of the frame zero
  if (source.host) {
    for (unsigned i = 0; i < 16; i++) top_->s_inj_tdata[i] = 0;
    for (size_t i = 0; i < bytes; i++) top_->s_inj_tdata[i / 4] |= uint32_t(frame.data[offset + i]) << (8 * (i % 4));
    top_->s_inj_tkeep = keep;
    top_->s_inj_tlast = last;
    top_->s_inj_tuser = user;
  } else {
    for (unsigned i = 0; i < 16; i++) top_->s_mac_tdata[i] = 0;
    for (size_t i = 0; i < bytes; i++) top_->s_mac_tdata[i / 4] |= uint32_t(frame.data[offset + i]) << (8 * (i % 4));
    top_->s_mac_tkeep = keep;
    top_->s_mac_tlast = last;
    top_->s_mac_tuser = user;
  }
  valid = 1;
  source.offered = true;
}

// Record every transfer made at this clock edge
void Bench::sample() {
  const bool in_reset = !top_->rst_n;

  // Receive ready is low in reset and initialization and high after
  if ((in_reset || !top_->init_done) && (top_->s_mac_tready || top_->s_inj_tready)) {
    error("stream ready high before initialization is done");
  }
  if (!in_reset && top_->init_done && !top_->s_mac_tready) {
    ready_violations_++;
    if (ready_violations_ <= 3) error("s_mac_tready low after initialization");
  }
  if (in_reset) return;

  // A MAC beat always wins, so inject ready is low while MAC valid is high
  if (top_->s_mac_tvalid && top_->s_inj_tready) {
    inject_ready_violations_++;
    if (inject_ready_violations_ <= 3) error("s_inj_tready high in a cycle with s_mac_tvalid high");
  }

  sample_source(mac_);
  sample_source(host_);

  // Count unit events
  const uint32_t events[3] = {top_->rx_cnt_event, top_->pbuf_cnt_event, top_->fex_cnt_event};
  for (uint32_t event : events) {
    for (unsigned index = 0; index < kCounters; index++) {
      if ((event >> index) & 1) seen_counters_[index]++;
    }
  }

  if (top_->pbuf_err_valid) {
    buffer_events_.push_back(BufferEvent{cycle_, unsigned(top_->pbuf_err_code), unsigned(top_->pbuf_err_row)});
  }

  // Free contexts taken by the parser
  if (top_->dsp_fex_ctx_valid && top_->dsp_fex_ctx_ready) {
    const unsigned context = free_contexts_.front();
    free_contexts_.pop_front();
    if (!parser_contexts_.insert(context).second) error("context " + std::to_string(context) + " taken twice");
  }
  if (top_->dsp_fex_rei_valid && top_->dsp_fex_rei_ready) {
    const Reissue request = reissues_.front();
    reissues_.pop_front();
    reissue_expected_[request.context] = request;
    parser_contexts_.insert(request.context);
  }

  sample_output();
  sample_read_answer();

  if (top_->tx_pbuf_rd_valid) {
    if (top_->tx_pbuf_rd_ready) {
      reads_issued_++;
      read_pending_.push_back(read_issue_.front());
      read_issue_.pop_front();
    } else {
      read_stalls_++;
      kn_cover("transmit_read_stall");
    }
  }

  if (top_->tx_pbuf_free_valid && top_->tx_pbuf_free_ready) {
    const auto packet = free_queue_.front();
    free_queue_.pop_front();
    freeing_cells_.emplace(cycle_ + packet->cells + 1, packet->cells);
  }
  while (!freeing_cells_.empty() && freeing_cells_.begin()->first <= cycle_) {
    cells_held_ -= freeing_cells_.begin()->second;
    freeing_cells_.erase(freeing_cells_.begin());
  }

  if (top_->ord_rx_release) {
    release_queue_.pop_front();
    seqs_in_flight_--;
  }
}

void Bench::sample_source(Source &source) {
  const bool valid = source.host ? top_->s_inj_tvalid : top_->s_mac_tvalid;
  const bool ready = source.host ? top_->s_inj_tready : top_->s_mac_tready;
  if (!valid || !ready) return;
  source.offered = false;
  if (source.beat == 0) {
    source.enable_at_first = rx_enable;
    source.max_at_first = max_frame;
    source.over = false;
  }
  source.beats_accepted++;
  const FrameSpec &frame = source.queue.front();
  const size_t end = size_t(source.beat + 1) * kBeatBytes;

  // Compare the length before this beat, and the whole length at the last beat, with the maximum
  const size_t before = size_t(source.beat) * kBeatBytes;
  if (before > max_frame || (end >= frame.data.size() && frame.data.size() > max_frame)) source.over = true;
  if (end < frame.data.size()) {
    source.beat++;
    return;
  }
  frame_done(source, frame);
  source.queue.pop_front();
  source.active = false;
  source.frames_done++;
  if (!source.queue.empty()) source.idle_until = cycle_ + 1 + source.queue.front().idle_before;
}

void Bench::frame_done(Source &source, const FrameSpec &frame) {
  const size_t length = frame.data.size();
  const unsigned cells = cells_for(length);

  // Decide the drop reason in the order of the specification
  int drop = -1;
  if (!source.enable_at_first) {
    drop = kCntDropDisabled;
  } else if (frame.mac_error) {
    drop = kCntDropMacError;
  } else if (length < min_frame) {
    drop = kCntDropRunt;
  } else if (source.over) {
    drop = kCntDropOversize;
  } else if (cells > kCells - cells_held_ || seqs_in_flight_ >= kSeqSlots) {
    if (!strict_capacity) error("frame " + frame.name + " meets a full buffer outside a capacity test");
    drop = kCntDropNoCell;
  }
  cover_frame_end(source, frame, drop);
  if (drop >= 0) {
    expected_counters_[drop]++;
    return;
  }

  auto packet = std::make_shared<Packet>();
  packet->id = next_id_++;
  packet->frame = frame;
  packet->host = source.host;
  packet->seq = next_seq_;
  packet->cells = cells;
  packet->last_beat_cycle = cycle_;
  next_seq_ = (next_seq_ + 1) % kSeqSlots;
  cells_held_ += cells;
  seqs_in_flight_++;

  FrameInfo info;
  info.port = source.host ? kHostPort : frame.port;
  info.timestamp = frame.timestamp;
  packet->expect = parse_frame(frame.data, info, parse);
  if (adjust_expect) adjust_expect(frame, packet->expect);
  expected_counters_[source.host ? kCntInjectFrames : kCntRxFrames]++;
  if (packet->expect.code != kMalNone) expected_counters_[kCntMalformed]++;
  expected_.push_back(packet);
}

void Bench::sample_output() {
  if (!top_->fex_dsp_valid || !out_ready_) return;
  const unsigned context = top_->fex_dsp_ctx;
  if (!parser_contexts_.erase(context)) error("output carries context " + std::to_string(context) + " that the parser does not hold");

  if (top_->fex_dsp_reissue) {
    auto found = reissue_expected_.find(context);
    if (found == reissue_expected_.end()) {
      error("reissue output with unknown context " + std::to_string(context));
      return;
    }
    const Reissue request = found->second;
    reissue_expected_.erase(found);
    compare_output(request.packet, true, request.buffer_error);
    free_contexts_.push_back(context);
    return;
  }

  if (expected_.empty()) {
    error("unexpected parser output, seq " + std::to_string(get_bits(top_->fex_dsp_desc, kDescSeq, 9)));
    returning_contexts_.emplace(cycle_ + context_return_delay, context);
    return;
  }
  // Find the frame by its descriptor so that an order fault is reported once
  const auto &desc = top_->fex_dsp_desc;
  auto matches = [&](const std::shared_ptr<Packet> &candidate) {
    return get_bits(desc, kDescLength, 14) == candidate->frame.data.size() &&
           get_bits(desc, kDescTimestamp, 48) == (candidate->frame.timestamp & 0xFFFFFFFFFFFFull) &&
           get_bits(desc, kDescHost, 1) == uint64_t(candidate->host);
  };
  auto found = expected_.begin();
  if (!matches(*found)) {
    found = std::find_if(expected_.begin(), expected_.end(), matches);
    if (found == expected_.end()) {
      found = expected_.begin();
    } else if (!expected_.front()->reported_late) {
      const auto &skipped = expected_.front();
      skipped->reported_late = true;
      error("new packets out of order: " + (*found)->frame.name + (((*found)->host) ? " (injected" : " (MAC") +
            ", last beat @" + std::to_string((*found)->last_beat_cycle) + ") came out before " + skipped->frame.name +
            (skipped->host ? " (injected" : " (MAC") + ", last beat @" + std::to_string(skipped->last_beat_cycle) + ")");
    }
  }
  auto packet = *found;
  expected_.erase(found);
  packet->out_cycle = cycle_;
  for (unsigned i = 0; i < 4; i++) packet->desc[i] = top_->fex_dsp_desc[i];
  packet->head = unsigned(get_bits(top_->fex_dsp_desc, kDescHead, 11));
  compare_output(packet, false, false);
  delivered_.push_back(packet);
  tx_jobs_.push_back(packet);
  std::uniform_int_distribution<unsigned> delay(1, context_return_delay * 2 + 1);
  returning_contexts_.emplace(cycle_ + delay(random_), context);
}

void Bench::compare_output(const std::shared_ptr<Packet> &packet, bool reissued, bool buffer_error) {
  const std::string name = packet->frame.name + " (seq " + std::to_string(packet->seq) + (reissued ? ", reissue)" : ")");
  ParseResult expect = packet->expect;
  if (reissued) {
    FrameInfo info;
    info.port = packet->host ? kHostPort : packet->frame.port;
    info.timestamp = packet->frame.timestamp;
    info.reissued = true;
    info.buffer_error = buffer_error;
    expect = parse_frame(packet->frame.data, info, parse);
    if (adjust_expect) adjust_expect(packet->frame, expect);
  }
  if (!!top_->fex_dsp_reissue != reissued) error(name + ": reissue flag " + std::to_string(top_->fex_dsp_reissue));

  // Descriptor
  const auto &desc = top_->fex_dsp_desc;
  const uint64_t seq = get_bits(desc, kDescSeq, 9);
  const uint64_t length = get_bits(desc, kDescLength, 14);
  const uint64_t port = get_bits(desc, kDescPort, 4);
  const uint64_t stamp = get_bits(desc, kDescTimestamp, 48);
  const uint64_t sum = get_bits(desc, kDescSum, 16);
  const uint64_t host = get_bits(desc, kDescHost, 1);
  const uint64_t head = get_bits(desc, kDescHead, 11);
  const uint16_t expected_sum = frame_sum(packet->frame.data.data(), packet->frame.data.size());
  const unsigned want_port = packet->host ? kHostPort : packet->frame.port;
  if (seq != packet->seq) error(name + ": descriptor seq " + std::to_string(seq));
  if (length != packet->frame.data.size()) error(name + ": descriptor length " + std::to_string(length) + " expected " + std::to_string(packet->frame.data.size()));
  if (port != want_port) error(name + ": descriptor port " + std::to_string(port) + " expected " + std::to_string(want_port));
  if (stamp != (packet->frame.timestamp & 0xFFFFFFFFFFFFull)) error(name + ": descriptor timestamp " + hex(stamp));
  if (!ones_equal(uint16_t(sum), expected_sum)) error(name + ": descriptor frame sum " + hex(sum) + " expected " + hex(expected_sum));
  if (host != packet->host) error(name + ": descriptor host flag " + std::to_string(host));
  if (head >= kCells) error(name + ": head cell " + std::to_string(head));

  // Field vector, key and hash
  std::array<uint32_t, kFieldWords> words{};
  std::array<uint8_t, kKeyBytes> key{};
  for (unsigned i = 0; i < kFieldWords; i++) words[i] = top_->fex_dsp_fields[i];
  for (unsigned i = 0; i < kKeyBytes; i++) key[i] = uint8_t(top_->fex_dsp_key[i / 4] >> (8 * (i % 4)));
  if (!reissued) cover_output(*packet, expect);
  if (reissued && expect.code == kMalNone && expect.packet_class >= 11 && expect.packet_class <= 15 &&
      expect.l4_checksum_checked) {
    kn_cover("reissue_end_after_l4");
  }
  const auto mismatches = compare_parse(expect, words, key, top_->fex_dsp_hash);
  for (const auto &mismatch : mismatches) {
    error(name + ": " + mismatch.name + " expected " + hex(mismatch.expected) + " seen " + hex(mismatch.seen) +
          " (code " + malformed_name(expect.code) + ")");
  }
}

void Bench::cover_frame_end(const Source &source, const FrameSpec &frame, int drop) {
  const size_t length = frame.data.size();
  if (drop == kCntDropMacError) kn_cover("drop_mac_error");
  if (drop == kCntDropRunt) kn_cover("drop_runt");
  if (drop == kCntDropOversize) kn_cover("drop_oversize");
  if (drop == kCntDropDisabled) kn_cover("drop_disabled");
  if (drop < 0 && length == min_frame) kn_cover("taken_at_min_frame");
  if (drop < 0 && length == max_frame) kn_cover("taken_at_max_frame");
  if (source.enable_at_first != rx_enable) kn_cover("enable_changed_in_frame");

  // Oversize by a maximum that changed before the last beat
  if (drop == kCntDropOversize && length <= max_frame) {
    kn_cover(source.host ? "raised_after_injected_oversize" : "raised_after_oversize");
  }
  if (drop == kCntDropOversize && length <= source.max_at_first) {
    kn_cover(source.host ? "lowered_in_injected_frame" : "lowered_in_frame");
  }

  // Aging time moved by a dropped frame or moved back
  const uint32_t age = uint32_t((frame.timestamp & 0xFFFFFFFFFFFFull) >> 20);
  if (drop >= 0 && age != last_age_) kn_cover("age_from_dropped_frame");
  if (age < last_age_) kn_cover("age_moves_back");
  last_age_ = age;
}

void Bench::cover_output(const Packet &packet, const ParseResult &expect) {
  const auto &data = packet.frame.data;
  const unsigned code = expect.code;
  const bool malformed = code != kMalNone;
  const unsigned action = malformed ? parse.action(code) : kActionFlow;

  // Header chain and checks
  if (!malformed && expect.vlan_tags == 2) kn_cover("clean_two_tags");
  if (!malformed && expect.l4_checksum_checked) kn_cover("clean_l4_checked");
  if (code == kMalIpv4Csum) kn_cover("ipv4_checksum_bad");
  if (code == kMalL4Csum) kn_cover("l4_checksum_bad");
  if (code == kMalBeyondWindow) kn_cover("beyond_window");
  if (code >= kMalTcpTrunc && code <= kMalIcmpTrunc) kn_cover("l4_header_malformed");
  if ((code == kMalIpv6ExtDepth || code == kMalIpv6ExtTrunc || code == kMalBeyondWindow) &&
      !expect.header_chain_passed && expect.words[1] >> 16 == 0x86DD) {
    kn_cover("ipv6_ext_failed");
  }
  if ((code == kMalIpv6ExtTrunc || code == kMalBeyondWindow) && expect.words[1] >> 16 == 0x0800 &&
      expect.words[8] != 0) {
    kn_cover("ipv4_ext_failed");
  }
  if (!malformed && expect.packet_class == kClassIpv4Icmp) kn_cover("ipv4_icmp_out");
  if (expect.packet_class == 12) kn_cover("class_12_out");

  // Classes 11 to 15 come only from changed programs, so a keyed L4 packet with one went on
  // after its L4 header
  const unsigned protocol = expect.words[5] & 0xFF;
  const unsigned l4_type = (expect.words[5] >> 8) & 0xFF;
  if (!malformed && expect.packet_class >= 11 && expect.packet_class <= 15 && expect.key_type != kKeyNone) {
    if (protocol == 6 && expect.l4_checksum_checked) kn_cover("end_after_tcp");
    if (protocol == 6 && expect.l4_checksum_checked && (l4_type & 0x12) == 0x02) kn_cover("end_after_tcp_syn");
    if (protocol == 17 && expect.l4_checksum_checked) kn_cover("end_after_udp");
    if (protocol == 1 && (l4_type == 0 || l4_type == 8)) kn_cover("end_after_icmp_echo");
    if (protocol == 58 && (l4_type == 128 || l4_type == 129) && expect.l4_checksum_checked) {
      kn_cover("end_after_icmp6_echo");
    }
  }
  if (malformed && action == kActionNoFlow) kn_cover("no_flow_action");
  if (malformed && action == kActionPunt) kn_cover("punt_action");
  if (malformed && action == kActionDrop) kn_cover("drop_action");
  if (malformed && data.size() < 60) kn_cover("short_frame_malformed");
  if (packet.host) kn_cover("injected_out");
  if (packet.host && malformed) kn_cover("injected_malformed");
  if (data.size() >= 9000) kn_cover("jumbo_out");

  // L3 end inside the frame, and the IPv6 chain
  const size_t l3 = 14 + 4 * size_t(expect.vlan_tags);
  if (data.size() >= l3 + 40) {
    const unsigned ethertype = unsigned(data[l3 - 2]) << 8 | data[l3 - 1];
    size_t end = 0;
    if (ethertype == 0x0800) end = l3 + (unsigned(data[l3 + 2]) << 8 | data[l3 + 3]);
    if (ethertype == 0x86DD) end = l3 + 40 + (unsigned(data[l3 + 4]) << 8 | data[l3 + 5]);
    if (end > l3 && end < data.size() && expect.l4_checksum_checked) kn_cover("l4_checked_before_trailer");
    if (ethertype == 0x86DD && data[l3 + 6] == 43 && expect.l4_checksum_checked) kn_cover("ipv6_routing_l4_checked");
    if (ethertype == 0x86DD && data[l3 + 6] == 44 && !malformed && expect.key_type == kKeyNone) {
      kn_cover("ipv6_later_fragment");
    }
  }

  // Same flow back to back, and the output spacing
  if (expect.key_type != kKeyNone && expect.key == last_out_key_ && data.size() != last_out_length_) {
    kn_cover("same_flow_back_to_back");
  }
  if (last_out_cycle_ && cycle_ - last_out_cycle_ <= 3) kn_cover("output_within_3_cycles");
  if (last_out_cycle_ && cycle_ - last_out_cycle_ <= 6) kn_cover("output_within_6_cycles");
  last_out_cycle_ = cycle_;
  last_out_key_ = expect.key;
  last_out_length_ = data.size();
}

void Bench::sample_read_answer() {
  if (!top_->pbuf_tx_rd_valid) return;
  if (read_pending_.empty()) {
    error("read answer without a request");
    return;
  }
  const ReadRequest request = read_pending_.front();
  read_pending_.pop_front();
  if (request.flood) return;

  const auto &packet = request.packet;
  const unsigned uncorrectable = top_->pbuf_tx_rd_uncorr & 3;
  auto marked = packet->uncorrectable.find(request.position);
  const unsigned expected_uncorrectable = marked == packet->uncorrectable.end() ? 0 : marked->second;
  const std::string name = packet->frame.name + " (seq " + std::to_string(packet->seq) + ") cell " + std::to_string(request.position);
  if (uncorrectable != expected_uncorrectable) {
    error(name + ": uncorrectable flags " + std::to_string(uncorrectable) + " expected " + std::to_string(expected_uncorrectable));
  }

  // Compare every frame byte of the cell outside a flagged half
  const size_t base = size_t(request.position) * kCellBytes;
  const size_t end = std::min(packet->frame.data.size(), base + kCellBytes);
  unsigned wrong = 0;
  size_t first_wrong = 0;
  for (size_t offset = base; offset < end; offset++) {
    const unsigned lane = unsigned(offset - base);
    if ((expected_uncorrectable >> (lane / kHalfBytes)) & 1) continue;
    const uint8_t seen = uint8_t(top_->pbuf_tx_rd_data[lane / 4] >> (8 * (lane % 4)));
    if (seen != packet->frame.data[offset]) {
      if (!wrong) first_wrong = offset;
      wrong++;
    }
  }
  if (wrong) error(name + ": " + std::to_string(wrong) + " bytes differ from the frame, first at byte " + std::to_string(first_wrong));

  tx_next_cell_ = top_->pbuf_tx_rd_next;
  tx_position_++;
  tx_waiting_ = false;
}

void Bench::advance_tx() {
  if (read_flood_ && read_issue_.empty()) {
    ReadRequest request;
    request.flood = true;
    request.cell = flood_cell_;
    read_issue_.push_back(request);
  }
  if (read_flood_) return;

  if (!tx_current_) {
    if (hold_tx || tx_jobs_.empty()) return;
    tx_current_ = tx_jobs_.front();
    tx_jobs_.pop_front();
    tx_position_ = 0;
    tx_next_cell_ = tx_current_->head;
    tx_waiting_ = false;
  }
  if (tx_waiting_) return;

  if (read_cells && tx_position_ < tx_current_->cells) {
    ReadRequest request;
    request.packet = tx_current_;
    request.position = tx_position_;
    request.cell = tx_next_cell_;
    read_issue_.push_back(request);
    tx_waiting_ = true;
    return;
  }

  // Hand the finished frame to the free and release queues
  free_queue_.push_back(tx_current_);
  release_queue_.push_back(tx_current_);
  tx_current_.reset();
}

std::vector<std::shared_ptr<Packet>> Bench::held_packets() const {
  std::vector<std::shared_ptr<Packet>> held(tx_jobs_.begin(), tx_jobs_.end());
  return held;
}

bool Bench::corrupt_cell(unsigned cell, unsigned bits, unsigned half) {
  if (!buffer_ram_) {
    // Take the widest RAM model below the packet buffer instance
    std::string best;
    unsigned best_width = 0;
    for (const auto &entry : *context_->scopeNameMap()) {
      const std::string scope = entry.first;
      const std::string suffix = ".g_flop";
      if (scope.find(".u_pbuf.") == std::string::npos) continue;
      if (scope.size() < suffix.size() || scope.compare(scope.size() - suffix.size(), suffix.size(), suffix)) continue;
      VerilatedVar *var = entry.second->varFind("mem");
      if (!var || var->elements(1) != kCells) continue;
      if (unsigned(var->entBits()) > best_width) {
        best_width = unsigned(var->entBits());
        best = scope.substr(0, scope.size() - suffix.size());
      }
    }
    if (best.empty()) {
      error("no packet buffer RAM model found for error injection");
      return false;
    }
    std::printf("  backdoor: %s, %u bits per row\n", best.c_str(), best_width);
    buffer_ram_.reset(new KnRamBackdoor(context_, best));
  }

  // Bits 0 to 1 and 600 to 601 sit in the first codeword of each half for either row layout.
  const unsigned first = half ? 600 : 0;
  for (unsigned i = 0; i < bits; i++) buffer_ram_->flip(cell, first + i);
  return true;
}

void Bench::check_counters() {
  for (unsigned index = 0; index < kCounters; index++) {
    if (seen_counters_[index] != expected_counters_[index]) {
      std::printf("  counter %u counted %llu expected %llu\n", index, (unsigned long long)seen_counters_[index],
                  (unsigned long long)expected_counters_[index]);
      error("counter " + std::to_string(index) + " counted " + std::to_string(seen_counters_[index]) +
            " expected " + std::to_string(expected_counters_[index]));
    }
  }
}

RateSample Bench::rate(int first_id, int last_id) const {
  RateSample sample;
  for (const auto &packet : delivered_) {
    if (packet->id < first_id || packet->id > last_id) continue;
    const uint64_t latency = packet->out_cycle - packet->last_beat_cycle;
    if (!sample.packets) {
      sample.first_out = packet->out_cycle;
      sample.first_latency = latency;
    }
    sample.last_out = packet->out_cycle;
    sample.last_latency = latency;
    sample.packets++;
  }
  return sample;
}

}  // namespace kn
