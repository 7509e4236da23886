// Back-end testbench
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_be_tb.h"
#include "kn_coverage.h"
#include "kn_be_frames.h"
#include "kn_edit_cases.h"
#include "kn_edit_model.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

using kn::Bytes;

constexpr unsigned kCells = 2048;
constexpr unsigned kSeqSlots = 512;
constexpr uint64_t kWatchdogCycles = 6000000;
constexpr unsigned kStallLimit = 30000;
constexpr unsigned kCellBudget = 1600;
constexpr unsigned kPacketBudget = 480;
constexpr double kBytesPerCycle = 12.5 * 1.739;
constexpr unsigned kWireOverhead = 24;

// Counter indices
constexpr unsigned kCntRxDropNoCell = 2;
constexpr unsigned kCntTxFrames = 14;
constexpr unsigned kCntTxAborted = 15;
constexpr unsigned kCntPuntFrames = 16;
constexpr unsigned kCntOutDrops = 18;
constexpr unsigned kCntEccCorrected = 20;
constexpr unsigned kCntEccUncorrected = 21;

// Error event code of an aborted frame
constexpr unsigned kEvTxAbort = 8;

enum Stream : unsigned { kMac = 0, kHost = 1 };

struct Output {
  unsigned stream = kMac;
  unsigned packet = 0;
  kn::EditedFrame expected;
  bool aborted = false;
  bool done = false;
};

struct Packet {
  Bytes frame;
  uint64_t timestamp = 0;
  unsigned port = 0;
  uint32_t desc[4] = {0, 0, 0, 0};
  unsigned seq = 0;
  unsigned results = 0;
  uint32_t result[2] = {0, 0};
  kn::EditWords edit{};
  unsigned punt_reason = 0;
  unsigned uncorrectable_cell = ~0u;
  unsigned uncorrectable_half = 0;
  bool single_error = false;
  bool received = false;
  bool written = false;
  bool released = false;
  unsigned outputs_left = 0;
  std::vector<unsigned> cells;
};

// Outputs that the test asks of one packet
struct Plan {
  unsigned results = 0;
  uint32_t result[2] = {0, 0};
  kn::EditWords edit{};
  unsigned punt_reason = 0;
};

struct StreamMonitor {
  Bytes frame;
  bool in_frame = false;
  uint64_t tuser_first = 0;
  uint64_t tuser_last = 0;
  bool tuser_steady = true;
  unsigned output = 0;

  // Values held by the last beat that was not taken
  bool stalled = false;
  uint32_t data[16] = {};
  uint64_t keep = 0;
  uint64_t user = 0;
  bool last = false;

  // Backpressure pattern
  unsigned mode = 0;
  unsigned hold = 0;
  bool ready = true;
  uint64_t frames = 0;
  uint64_t last_beat = 0;
};

unsigned get_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return static_cast<unsigned>(value);
}

uint64_t get_bits64(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

class BackEndBench {
 public:
  BackEndBench(VerilatedContext* context, const std::string& out_dir)
      : context_(context),
        top_(new Vkn_be_tb(context)),
        random_(20261221),
        out_dir_(out_dir),
        mac_pcap_(out_dir + "/be_mac.pcap"),
        host_pcap_(out_dir + "/be_host.pcap"),
        good_pcap_(out_dir + "/be_well_formed.pcap"),
        broken_pcap_(out_dir + "/be_checksum_errors.pcap") {}

  ~BackEndBench() {
    top_->final();
    kn_coverage_write(context_);
  }

  unsigned passed() const { return passed_; }
  unsigned failed() const { return failed_; }
  uint64_t cycle() const { return cycle_; }

  void check(bool condition, const char* what, const std::string& detail = "") {
    if (condition) {
      passed_++;
      return;
    }
    failed_++;
    if (++failure_kinds_[what] <= 4) std::printf("FAIL cycle %" PRIu64 " %s %s\n", cycle_, what, detail.c_str());
  }

  void failure_summary() const {
    for (const auto& entry : failure_kinds_) std::printf("  %u failed: %s\n", entry.second, entry.first.c_str());
  }

  // Reset and initialization
  void power_on() {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    reset();
  }

  void reset() {
    assert_reset();
    release_reset();
  }

  void assert_reset() {
    if (monitors_[kMac].in_frame || monitors_[kHost].in_frame) kn_cover("reset_in_output_frame");
    if (complete_prefix_ < outputs_.size()) kn_cover("reset_with_outputs_pending");
    top_->rst_n = 0;
    top_->cfg_rx_enable = 0;
    top_->s_mac_tvalid = 0;
    top_->dsp_ord_valid = 0;
    top_->rx_fex_ready = 0;
    top_->m_mac_tready = 1;
    top_->tx_hif_tready = 1;
    for (unsigned i = 0; i < 6; i++) {
      step();
      check(!top_->m_mac_tvalid && !top_->tx_hif_tvalid && !top_->s_mac_tready, "stream handshakes low in reset");
    }
    events_lost_to_reset_ += expected_events_.size();
    expected_events_.clear();
    event_stream_.clear();
    packets_.clear();
    outputs_.clear();
    pool_.clear();
    send_queue_.clear();
    received_ = 0;
    complete_prefix_ = 0;
    beat_ = 0;
    for (auto& monitor : monitors_) monitor = StreamMonitor{};
    expected_seq_ = 0;
    stream_next_[kMac] = 0;
    stream_next_[kHost] = 0;
    beat_taken_ = false;
    started_frame_ = false;
    next_start_ = 0;
    cells_in_flight_ = 0;
    packets_in_flight_ = 0;
    release_next_ = 0;
  }

  void release_reset() {
    top_->rst_n = 1;
    top_->cfg_rx_enable = 1;
    top_->rx_fex_ready = 1;
    unsigned waited = 0;
    while (!top_->rx_init_done && waited++ < 10000) {
      step();
      check(top_->ord_idle, "reorder buffer idle before any retire record");
    }
    check(top_->rx_init_done, "receive initialized");
  }

  // One clock. Everything is sampled just before the rising edge.
  void step() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    sample();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    drive();
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL watchdog: %" PRIu64 " cycles\n", cycle_);
      std::printf("%u passed, %u failed\n", passed_, failed_ + 1);
      std::exit(1);
    }
  }

  void sample() {
    if (!top_->rst_n) return;
    for (unsigned bit = 0; bit < 32; bit++) counts_[bit] += (top_->cnt_event >> bit) & 1;
    if ((top_->cnt_event >> kCntOutDrops) & 1) kn_cover("out_drop_counted");
    if ((top_->cnt_event >> kCntTxAborted) & 1) kn_cover("tx_aborted_counted");
    if ((top_->cnt_event >> kCntPuntFrames) & 1) kn_cover("punt_frame_counted");
    if (top_->tx_ev_valid) check_abort_event();

    // Cell writes give each frame's chain
    if (top_->rx_pbuf_wr_valid) link_[top_->rx_pbuf_wr_cell] = top_->rx_pbuf_wr_next;

    // MAC beat taken
    if (top_->s_mac_tvalid && top_->s_mac_tready) beat_taken_ = true;

    // Descriptor for the dispatcher
    if (top_->rx_fex_valid && top_->rx_fex_ready) take_descriptor();

    sample_stream(kMac, top_->m_mac_tvalid, top_->m_mac_tready, top_->m_mac_tdata.data(), top_->m_mac_tkeep,
                  top_->m_mac_tlast, top_->m_mac_tuser);
    sample_stream(kHost, top_->tx_hif_tvalid, top_->tx_hif_tready, top_->tx_hif_tdata.data(), top_->tx_hif_tkeep,
                  top_->tx_hif_tlast, top_->tx_hif_tuser);
  }

  // Inputs for the next cycle, set just after the rising edge
  void drive() {
    top_->dsp_ord_valid = 0;
    if (!top_->rst_n) return;
    drive_mac();
    drive_records();
    drive_ready(kMac);
    drive_ready(kHost);
  }

  // MAC source
  void drive_mac() {
    if (beat_taken_) {
      beat_taken_ = false;
      beat_++;
      const Packet& packet = packets_[send_queue_.front()];
      if (beat_ * 64 >= packet.frame.size()) {
        send_queue_.pop_front();
        beat_ = 0;
      }
    }
    top_->s_mac_tvalid = 0;
    if (send_queue_.empty() || static_cast<double>(cycle_) < next_start_) return;
    Packet& packet = packets_[send_queue_.front()];
    if (beat_ == 0 && !started_frame_) {
      // Receive drops what the buffer cannot hold, so the source never offers more
      const unsigned cells = (static_cast<unsigned>(packet.frame.size()) + 127) / 128;
      if (cells_in_flight_ + cells > kCellBudget || packets_in_flight_ >= kPacketBudget) return;
      cells_in_flight_ += cells;
      packets_in_flight_++;
      started_frame_ = true;
      const unsigned beats = (static_cast<unsigned>(packet.frame.size()) + 63) / 64;
      const double wire = (packet.frame.size() + kWireOverhead) / kBytesPerCycle;
      const double earliest = std::max<double>(next_start_, static_cast<double>(cycle_));
      next_start_ = pace_line_rate_ ? earliest + std::max<double>(wire, beats) : static_cast<double>(cycle_) + beats;
    }
    const unsigned offset = beat_ * 64;
    const unsigned size = static_cast<unsigned>(packet.frame.size());
    const unsigned count = std::min(64u, size - offset);
    for (unsigned word = 0; word < 16; word++) {
      uint32_t value = 0;
      for (unsigned byte = 0; byte < 4; byte++) {
        const unsigned index = offset + word * 4 + byte;
        if (index < size && word * 4 + byte < count) value |= static_cast<uint32_t>(packet.frame[index]) << (8 * byte);
      }
      top_->s_mac_tdata[word] = value;
    }
    top_->s_mac_tkeep = count == 64 ? ~uint64_t{0} : ((uint64_t{1} << count) - 1);
    top_->s_mac_tlast = offset + count >= size;
    top_->s_mac_tuser = (packet.port & 0xf) | (packet.timestamp << 16);
    top_->s_mac_tvalid = 1;
    if (top_->s_mac_tlast) started_frame_ = false;
  }

  // Outputs of a frame that never reached the back end are no longer expected
  void cancel(unsigned index) {
    Packet& packet = packets_[index];
    for (Output& output : outputs_) {
      if (output.packet == index) output.done = true;
    }
    while (complete_prefix_ < outputs_.size() && outputs_[complete_prefix_].done) complete_prefix_++;
    packet.received = true;
    release(packet);
  }

  // Cells come back in sequence order, because a drop is freed only when its turn comes
  void release_in_order() {
    while (release_next_ < packets_.size()) {
      Packet& packet = packets_[release_next_];
      if (!packet.released && !(packet.written && packet.outputs_left == 0)) break;
      release(packet);
      release_next_++;
    }
  }

  void release(Packet& packet) {
    if (packet.released) return;
    packet.released = true;
    cells_in_flight_ -= (static_cast<unsigned>(packet.frame.size()) + 127) / 128;
    packets_in_flight_--;
  }

  // Dispatcher
  void take_descriptor() {
    const uint32_t* words = top_->rx_fex_desc.data();

    // Frames are matched by their unique timestamps, and any skipped frame was lost
    const uint64_t stamp = get_bits64(words, 29, 48);
    unsigned match = received_;
    while (match < packets_.size() && packets_[match].timestamp != stamp) match++;
    if (match >= packets_.size()) {
      check(false, "descriptor for a frame that was not sent");
      return;
    }
    while (received_ < match) {
      char text[128];
      std::snprintf(text, sizeof text, "packet %u of %zu bytes, %u cells and %u packets held, %u cells free", received_,
                    packets_[received_].frame.size(), cells_in_flight_, packets_in_flight_,
                    static_cast<unsigned>(top_->pbuf_free_count));
      check(false, "frame dropped by receive", text);
      cancel(received_++);
    }
    Packet& packet = packets_[received_];
    for (unsigned i = 0; i < 4; i++) packet.desc[i] = words[i];
    const unsigned head = get_bits(words, 0, 11);
    const unsigned length = get_bits(words, 11, 14);
    const uint64_t timestamp = get_bits64(words, 29, 48);
    packet.seq = get_bits(words, 77, 9);
    char text[160];
    std::snprintf(text, sizeof text, "packet %u length %u expected %zu, seq %u expected %u", received_, length,
                  packet.frame.size(), packet.seq, expected_seq_);
    check(length == packet.frame.size() && timestamp == packet.timestamp && packet.seq == expected_seq_ &&
              get_bits(words, 25, 4) == packet.port,
          "descriptor", text);
    expected_seq_ = (expected_seq_ + 1) % kSeqSlots;

    // Cell chain, from the writes that kn_rx made
    const unsigned cells = (length + 127) / 128;
    unsigned cell = head;
    for (unsigned i = 0; i < cells; i++) {
      packet.cells.push_back(cell);
      cell = link_[cell];
    }
    packet.received = true;
    pool_.push_back(received_);
    received_++;
  }

  void drive_records() {
    if (pool_.empty() || hold_records_) return;
    if (random_() % 100 >= record_percent_) return;

    // Random order within a window, oldest first once the window is full
    size_t pick = random_() % pool_.size();
    if (pool_.size() > record_window_) pick = 0;
    const unsigned index = pool_[pick];
    pool_.erase(pool_.begin() + static_cast<long>(pick));
    write_record(packets_[index]);
  }

  void write_record(Packet& packet) {
    plant_errors(packet);
    top_->dsp_ord_valid = 1;
    top_->dsp_ord_seq = packet.seq;
    for (unsigned i = 0; i < 4; i++) top_->dsp_ord_desc[i] = packet.desc[i];
    top_->dsp_ord_results = packet.results;
    top_->dsp_ord_result0 = packet.result[0];
    top_->dsp_ord_result1 = packet.result[1];
    for (unsigned i = 0; i < 16; i++) top_->dsp_ord_edit[i] = packet.edit[i];
    top_->dsp_ord_hdr_info = header_info(packet.frame);
    top_->dsp_ord_punt_reason = packet.punt_reason;
    packet.written = true;
    release_in_order();
  }

  // Protocol and header offsets of bank word 5 in bits 23:0, and bits 27:21 of bank word 0
  // in bits 31:25, as the parser fills them. A non-first fragment has no key type.
  static uint32_t header_info(const Bytes& frame) {
    const kn::HeaderInfo info = kn::parse_headers(frame);
    const bool ip = info.key_type != kn::kKeyNone;
    const unsigned key_type = info.later_fragment ? 0 : info.key_type;
    const bool ipv4_fragment = info.key_type == kn::kKeyIpv4 && info.fragment;
    uint32_t word = (info.l3_offset & 0xff) << 8;
    if (ip) word |= (info.protocol & 0xff) | ((info.l4_offset & 0xff) << 16);
    word |= key_type << 25;
    word |= info.vlans << 28;
    word |= static_cast<uint32_t>(info.options) << 30;
    word |= static_cast<uint32_t>(ipv4_fragment) << 31;
    return word;
  }

  // Errors in the buffer RAM, placed before the record so that transmit reads them
  void plant_errors(Packet& packet) {
    if (packet.uncorrectable_cell != ~0u || packet.single_error) {
      if (!row_ram_) find_row_ram();
    }
    if (packet.cells.size() != (packet.frame.size() + 127) / 128) {
      check(false, "cell chain known before planting an error");
      return;
    }
    if (packet.uncorrectable_cell != ~0u) {
      const unsigned index = packet.uncorrectable_cell;
      const unsigned row = packet.cells[index];
      const unsigned bytes_in_cell = std::min<unsigned>(128, static_cast<unsigned>(packet.frame.size()) - index * 128);
      const unsigned word = random_() % ((bytes_in_cell + 7) / 8);
      packet.uncorrectable_half = 2 * index + (word >= 8 ? 1 : 0);
      row_ram_->flip(row, 72 * word);
      row_ram_->flip(row, 72 * word + 1);
    }
    if (packet.single_error) {
      const unsigned row = packet.cells[random_() % packet.cells.size()];
      row_ram_->flip(row, 72 * (random_() % 16) + 5 + random_() % 60);
    }
  }

  // The cell row array is the one RAM of 2,048 rows wide enough for 16 codewords
  void find_row_ram() {
    std::string best;
    uint32_t best_width = 0;
    for (const auto& entry : *context_->scopeNameMap()) {
      const std::string name = entry.first;
      VerilatedVar* var = entry.second->varFind("mem");
      if (!var || name.find("u_pbuf") == std::string::npos) continue;
      const std::string suffix = ".g_flop";
      if (name.size() < suffix.size() || name.compare(name.size() - suffix.size(), suffix.size(), suffix) != 0) continue;
      if (var->elements(1) == kCells && var->entBits() >= 1152 && var->entBits() > best_width) {
        best = name.substr(0, name.size() - suffix.size());
        best_width = var->entBits();
      }
    }
    if (best.empty()) {
      std::printf("FAIL no packet buffer row RAM found\n");
      std::printf("%u passed, %u failed\n", passed_, failed_ + 1);
      std::exit(1);
    }
    std::printf("  buffer rows at %s, %u bits\n", best.c_str(), best_width);
    row_ram_.reset(new KnRamBackdoor(context_, best));
  }

  // Transmit backpressure
  void drive_ready(unsigned stream) {
    StreamMonitor& monitor = monitors_[stream];
    switch (monitor.mode) {
      case 0:
        monitor.ready = true;
        break;
      case 1:
        monitor.ready = random_() % 100 < 60;
        break;
      default:
        if (monitor.hold > 0) {
          monitor.hold--;
        } else {
          monitor.ready = !monitor.ready;
          monitor.hold = monitor.ready ? random_() % 200 : 100 + random_() % 700;
        }
        break;
    }
    if (stream == kMac) top_->m_mac_tready = monitor.ready;
    else top_->tx_hif_tready = monitor.ready;
  }

  // Output streams
  void sample_stream(unsigned stream, bool valid, bool ready, const uint32_t* data, uint64_t keep, bool last,
                     uint64_t user) {
    StreamMonitor& monitor = monitors_[stream];
    const char* name = stream == kMac ? "MAC" : "punt";

    // A beat that was offered must stay until taken
    if (monitor.stalled) {
      bool same = valid && keep == monitor.keep && user == monitor.user && last == monitor.last;
      for (unsigned i = 0; i < 16 && same; i++) same = data[i] == monitor.data[i];
      check(same, "stream holds its beat", name);
    }
    monitor.stalled = valid && !ready;
    if (monitor.stalled) kn_cover("stream_stalled");
    if (monitor.stalled) {
      for (unsigned i = 0; i < 16; i++) monitor.data[i] = data[i];
      monitor.keep = keep;
      monitor.user = user;
      monitor.last = last;
    }
    if (!valid || !ready) return;

    // Beat taken
    if (!monitor.in_frame && monitor.frames && monitor.last_beat + 1 == cycle_) kn_cover("frame_back_to_back");
    if (!monitor.in_frame) start_output(stream, user);
    if (stream == kMac && measuring_ && measure_first_ == 0) measure_first_ = cycle_;
    monitor.in_frame = true;
    monitor.last_beat = cycle_;
    if (user != monitor.tuser_first) monitor.tuser_steady = false;
    monitor.tuser_last = user;
    const bool full = keep == ~uint64_t{0};
    const bool contiguous = (keep & (keep + 1)) == 0 && keep != 0;
    check(last ? contiguous : full, "tkeep", name);
    for (unsigned byte = 0; byte < 64; byte++) {
      if ((keep >> byte) & 1) monitor.frame.push_back(static_cast<uint8_t>(data[byte / 4] >> (8 * (byte % 4))));
    }
    if (last) finish_output(stream);
  }

  void start_output(unsigned stream, uint64_t user) {
    StreamMonitor& monitor = monitors_[stream];
    monitor.frame.clear();
    monitor.tuser_first = user;
    monitor.tuser_steady = true;

    // Next expected output of this stream, which must follow every earlier output in full
    unsigned index = stream_next_[stream];
    while (index < outputs_.size() && (outputs_[index].stream != stream || outputs_[index].done)) index++;
    stream_next_[stream] = index;
    monitor.output = index;
    if (index >= outputs_.size()) return;
    const Output& output = outputs_[index];
    char text[120];
    std::snprintf(text, sizeof text, "output %u of packet %u starts with output %zu unfinished", index, output.packet,
                  complete_prefix_);
    check(complete_prefix_ == index, "outputs in sequence order", text);
  }

  // Each aborted frame is reported to the error manager in the cycle after its last beat
  void check_abort_event() {
    char text[200];
    if (expected_events_.empty()) {
      std::snprintf(text, sizeof text, "seq %u cell %u", unsigned(top_->tx_ev_seq), unsigned(top_->tx_ev_addr));
      check(false, "abort event without an aborted frame", text);
      return;
    }
    const Packet& packet = packets_[expected_events_.front()];
    const unsigned stream = event_stream_.front();
    expected_events_.pop_front();
    event_stream_.pop_front();
    const uint32_t syndrome = top_->tx_ev_syndrome;
    std::snprintf(text, sizeof text,
                  "code %u seq %u cell %u syndrome 0x%08x, expected seq %u cell %u half %u stream %u",
                  unsigned(top_->tx_ev_code), unsigned(top_->tx_ev_seq), unsigned(top_->tx_ev_addr), syndrome,
                  packet.seq, packet.cells.empty() ? 0u : packet.cells[0], packet.uncorrectable_half, stream);
    check(top_->tx_ev_code == kEvTxAbort && top_->tx_ev_seq == packet.seq && !packet.cells.empty() &&
              top_->tx_ev_addr == packet.cells[0] && (syndrome & 0x1ff) == packet.uncorrectable_half &&
              ((syndrome >> 16) & 1) == stream && (syndrome & ~0x101ffu) == 0,
          "abort event", text);
    abort_events_++;
  }

  void finish_output(unsigned stream) {
    StreamMonitor& monitor = monitors_[stream];
    monitor.in_frame = false;
    monitor.frames++;
    const unsigned index = monitor.output;
    const char* name = stream == kMac ? "MAC" : "punt";
    if (index >= outputs_.size()) {
      check(false, "frame that no packet asked for", name);
      return;
    }
    Output& output = outputs_[index];
    const Packet& packet = packets_[output.packet];
    stream_next_[stream] = index + 1;
    output.done = true;
    while (complete_prefix_ < outputs_.size() && outputs_[complete_prefix_].done) complete_prefix_++;
    packets_[output.packet].outputs_left--;
    release_in_order();

    char text[200];
    const bool error = (monitor.tuser_last >> 4) & 1;
    if (output.aborted) {
      std::snprintf(text, sizeof text, "packet %u seq %u on %s", output.packet, packet.seq, name);
      check(error, "aborted frame ends with tuser.error", text);
      aborted_seen_++;
      expected_events_.push_back(output.packet);
      event_stream_.push_back(stream);
      return;
    }

    // Data, then tuser
    std::string difference;
    const bool same = kn::edit_matches(output.expected, monitor.frame, &difference);
    std::snprintf(text, sizeof text, "packet %u seq %u result 0x%08x on %s: %s", output.packet, packet.seq,
                  output.expected.dest == kn::kDestHost && packet.punt_reason ? packet.punt_reason : packet.result[0],
                  name, difference.c_str());
    check(same, "edited frame", text);
    if (!same && dumps_ < 3) dump(packet, output, monitor.frame);
    const uint64_t user = monitor.tuser_first;
    const unsigned reason = (user >> 8) & 0xff;
    std::snprintf(text, sizeof text, "packet %u tuser 0x%016" PRIx64 " reason %u expected %u", output.packet, user, reason,
                  output.expected.reason);
    check(monitor.tuser_steady && !error && (user >> 16) == packet.timestamp, "tuser", text);
    const bool pair = (index > 0 && outputs_[index - 1].packet == output.packet) ||
                      (index + 1 < outputs_.size() && outputs_[index + 1].packet == output.packet);
    if (same && pair && packet.outputs_left == 0) kn_cover("second_output_of_pair");
    if (same && stream == kHost && packet.punt_reason) kn_cover("hardware_punt_out");
    if (same && monitor.frame.size() >= 9000) kn_cover("jumbo_output");
    if (stream == kMac) check((user & 0xf) == 0 && reason == 0, "MAC tuser port and reason", text);
    else check(reason == output.expected.reason, "punt reason", text);

    // Captures for tshark
    (stream == kMac ? mac_pcap_ : host_pcap_).write(monitor.frame, cycle_);
    const kn::HeaderInfo info = kn::parse_headers(monitor.frame);
    if (!info.fragment) (output.expected.well_formed ? good_pcap_ : broken_pcap_).write(monitor.frame, cycle_);
  }

  void dump(const Packet& packet, const Output& output, const Bytes& seen) {
    dumps_++;
    auto hex = [](const Bytes& bytes) {
      std::string text;
      char pair[4];
      for (uint8_t value : bytes) {
        std::snprintf(pair, sizeof pair, "%02x", value);
        text += pair;
      }
      return text;
    };
    std::printf("  input    %s\n", hex(packet.frame).c_str());
    std::printf("  expected %s\n", hex(output.expected.frame).c_str());
    std::printf("  seen     %s\n", hex(seen).c_str());
    std::printf("  results %u words 0x%08x 0x%08x punt 0x%02x edit", packet.results, packet.result[0],
                packet.result[1], packet.punt_reason);
    for (uint32_t word : packet.edit) std::printf(" %08x", word);
    std::printf("\n");
  }

  // Queues a frame with the outputs a plan asks for
  void send(const Bytes& frame, const Plan& plan, bool uncorrectable = false, bool single_error = false) {
    Packet packet;
    packet.frame = frame;
    packet.port = random_() % 15;
    timestamp_ = std::max<uint64_t>(timestamp_ + 1, cycle_ * 1739 / 1000);
    packet.timestamp = timestamp_;
    packet.results = plan.results;
    packet.result[0] = plan.result[0];
    packet.result[1] = plan.result[1];
    packet.edit = plan.edit;
    packet.punt_reason = plan.punt_reason;
    packet.single_error = single_error;
    if (uncorrectable) packet.uncorrectable_cell = random_() % ((frame.size() + 127) / 128);
    const unsigned index = static_cast<unsigned>(packets_.size());

    // Expected outputs in emit order
    std::vector<kn::EditedFrame> expected;
    if (plan.punt_reason != 0) {
      expected.push_back(kn::punt_frame(frame, plan.punt_reason));
    } else {
      for (unsigned i = 0; i < plan.results; i++) expected.push_back(kn::edit_frame(frame, plan.result[i], plan.edit));
    }
    bool any = false;
    for (const kn::EditedFrame& item : expected) {
      if (item.dest == kn::kDestDrop) continue;
      Output output;
      output.stream = item.dest == kn::kDestMac ? kMac : kHost;
      output.packet = index;
      output.expected = item;
      output.aborted = uncorrectable;
      outputs_.push_back(output);
      packet.outputs_left++;
      any = true;
      (output.stream == kMac ? expected_mac_ : expected_host_)++;
      if (uncorrectable) expected_aborted_++;
    }
    if (!any) expected_drops_++;
    two_outputs_ += outputs_.size() >= 2 && packet.outputs_left == 2;
    hardware_punts_ += plan.punt_reason != 0;
    packets_.push_back(packet);
    send_queue_.push_back(index);
  }

  Plan random_plan() {
    Plan plan;
    const unsigned roll = random_() % 100;
    plan.edit = kn::random_edit_words(random_);
    if (roll < 5) {
      const unsigned code = 1 + random_() % 7;
      plan.punt_reason = random_() % 2 ? 0x80 + code : 0xc0 + 1 + random_() % 21;
      return plan;
    }
    plan.results = roll < 12 ? 0 : (roll < 70 ? 1 : 2);
    plan.result[0] = kn::random_result(random_);
    plan.result[1] = kn::random_result(random_);
    if (plan.results < 2) plan.result[1] = static_cast<uint32_t>(random_());
    if (plan.results < 1) plan.result[0] = static_cast<uint32_t>(random_());
    return plan;
  }

  unsigned random_length() {
    switch (random_() % 10) {
      case 0: return 60;
      case 1: return 64;
      case 2: return 60 + random_() % 200;
      case 3: return 1400 + random_() % 119;
      case 4: return 2000 + random_() % 7217;
      case 5: return 124 + random_() % 12;
      default: return 60 + random_() % 1459;
    }
  }

  // Runs until every queued output is out and the buffer is whole again
  void run_to_completion(const char* phase) {
    unsigned idle = 0;
    uint64_t last_progress = cycle_;
    size_t last_prefix = complete_prefix_;
    while (true) {
      step();
      if (complete_prefix_ != last_prefix || !send_queue_.empty()) {
        last_prefix = complete_prefix_;
        last_progress = cycle_;
      }
      const bool outputs_done = complete_prefix_ == outputs_.size();
      const bool records_done = pool_.empty() && received_ == packets_.size();
      if (outputs_done && records_done && send_queue_.empty()) {
        if (++idle > 400) break;
      } else {
        idle = 0;
      }
      if (cycle_ - last_progress > kStallLimit) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: %zu of %zu outputs done, %zu records waiting, %u of %zu descriptors",
                      phase, complete_prefix_, outputs_.size(), pool_.size(), received_, packets_.size());
        check(false, "progress", text);
        break;
      }
    }
    char text[96];
    std::snprintf(text, sizeof text, "%s: %u cells free", phase, static_cast<unsigned>(top_->pbuf_free_count));
    check(top_->pbuf_free_count == kCells, "every cell freed", text);
  }

  void set_backpressure(unsigned mac_mode, unsigned host_mode) {
    monitors_[kMac].mode = mac_mode;
    monitors_[kHost].mode = host_mode;
  }

  // Cases
  void directed_cases(const std::string& path) {
    std::printf("case directed_edits\n");
    std::vector<kn::EditCase> cases;
    check(kn::load_edit_cases(path, &cases), "edit cases loaded", path);
    set_backpressure(0, 0);
    record_percent_ = 100;
    record_window_ = 4;
    for (const kn::EditCase& item : cases) {
      Plan plan;
      plan.results = 1;
      plan.result[0] = item.result;
      plan.edit = item.edit;
      send(item.input, plan);
    }

    // Two outputs from one frame, each edited from the original
    for (unsigned i = 0; i + 1 < cases.size(); i += 3) {
      Plan plan;
      plan.results = 2;
      plan.result[0] = cases[i].result;
      plan.result[1] = cases[i + 1].result | (1u << 23);
      plan.edit = cases[i].edit;
      send(cases[i].input, plan);
    }

    // Hardware punts, sent unmodified
    for (unsigned i = 0; i < cases.size(); i += 5) {
      Plan plan;
      plan.punt_reason = 0x80 + 1 + i % 7;
      plan.result[0] = cases[i].result;
      plan.results = 1;
      plan.edit = cases[i].edit;
      send(cases[i].input, plan);
    }
    run_to_completion("directed_edits");
  }

  void random_traffic(const char* name, unsigned frames, unsigned mac_mode, unsigned host_mode, unsigned window) {
    std::printf("case %s: %u frames\n", name, frames);
    set_backpressure(mac_mode, host_mode);
    record_percent_ = 70;
    record_window_ = window;
    pace_line_rate_ = false;
    const kn::FrameMix mix;
    for (unsigned i = 0; i < frames; i++) {
      send(kn::random_frame(random_, random_length(), mix), random_plan());
      if (send_queue_.size() > 64) drain_sends();
    }
    run_to_completion(name);
  }

  void drain_sends() {
    while (send_queue_.size() > 16) step();
  }

  void buffer_errors() {
    std::printf("case buffer_errors\n");
    set_backpressure(1, 1);
    record_percent_ = 60;
    record_window_ = 16;
    const kn::FrameMix mix;
    const uint64_t corrected_before = counts_[kCntEccCorrected];
    const uint64_t uncorrected_before = counts_[kCntEccUncorrected];
    unsigned planted_single = 0;
    unsigned planted_double = 0;
    for (unsigned i = 0; i < 300; i++) {
      Plan plan = random_plan();
      const bool uncorrectable = i % 4 == 1;
      const bool single = i % 4 == 3;
      if (uncorrectable && plan.punt_reason == 0 && plan.results == 0) {
        plan.results = 1;
        plan.result[0] = 1;
      }
      send(kn::random_frame(random_, random_length(), mix), plan, uncorrectable, single);
      planted_single += single;
      planted_double += uncorrectable;
      if (send_queue_.size() > 32) drain_sends();
    }
    run_to_completion("buffer_errors");
    check(counts_[kCntEccCorrected] > corrected_before, "corrected errors counted");
    check(counts_[kCntEccUncorrected] > uncorrected_before, "uncorrectable errors counted");
    std::printf("  %u single and %u double errors planted\n", planted_single, planted_double);
  }

  // Output rate with every record held back and then written at once
  void line_rate(const char* name, unsigned length, unsigned frames) {
    std::printf("case %s\n", name);
    set_backpressure(0, 0);
    pace_line_rate_ = true;
    hold_records_ = true;
    record_percent_ = 100;
    record_window_ = 1u << 30;
    kn::FrameMix clean;
    clean.bad_ip_percent = 0;
    clean.bad_l4_percent = 0;
    clean.fragment_percent = 0;
    clean.plain = true;
    const uint64_t mac_frames = monitors_[kMac].frames;
    for (unsigned i = 0; i < frames; i++) {
      Plan plan;
      plan.results = 1;
      plan.result[0] = (kn::random_result(random_) & ~3u & ~(1u << 22)) | kn::kDestMac;
      plan.edit = kn::random_edit_words(random_);
      send(kn::random_frame(random_, length, clean), plan);
    }
    unsigned waited = 0;
    while ((received_ < packets_.size()) && waited++ < 200000) step();
    hold_records_ = false;
    measuring_ = true;
    measure_first_ = 0;
    run_to_completion(name);
    measuring_ = false;
    pace_line_rate_ = false;

    // From the first beat of the first frame to the last beat of the last
    const uint64_t sent = monitors_[kMac].frames - mac_frames;
    const double cycles = static_cast<double>(monitors_[kMac].last_beat - measure_first_ + 1);
    const double per_frame = cycles / std::max<double>(1.0, static_cast<double>(sent));
    const double target = (length + kWireOverhead) / kBytesPerCycle;
    std::printf("  %" PRIu64 " frames of %u bytes, %.2f cycles per frame, line rate %.2f\n", sent, length, per_frame,
                target);
    char text[96];
    std::snprintf(text, sizeof text, "%.2f cycles per frame against %.2f", per_frame, target);
    check(sent == frames && per_frame <= target, "transmit at line rate", text);
  }

  void check_counters() {
    std::printf("case counters\n");
    char text[128];
    std::snprintf(text, sizeof text, "TX_FRAMES %" PRIu64 " expected %" PRIu64, counts_[kCntTxFrames], expected_mac_);
    check(counts_[kCntTxFrames] == expected_mac_, "TX_FRAMES", text);
    std::snprintf(text, sizeof text, "PUNT_FRAMES %" PRIu64 " expected %" PRIu64, counts_[kCntPuntFrames], expected_host_);
    check(counts_[kCntPuntFrames] == expected_host_, "PUNT_FRAMES", text);
    std::snprintf(text, sizeof text, "TX_ABORTED %" PRIu64 " expected %" PRIu64, counts_[kCntTxAborted], expected_aborted_);
    check(counts_[kCntTxAborted] == expected_aborted_, "TX_ABORTED", text);
    std::snprintf(text, sizeof text, "OUT_DROPS %" PRIu64 " expected %" PRIu64, counts_[kCntOutDrops], expected_drops_);
    check(counts_[kCntOutDrops] == expected_drops_, "OUT_DROPS", text);
    check(counts_[kCntRxDropNoCell] == 0, "no frame dropped for lack of cells");

    // The cases above must have reached every kind of outcome
    std::printf("  %" PRIu64 " MAC, %" PRIu64 " punt, %" PRIu64 " aborted outputs, %" PRIu64 " dropped packets, %" PRIu64
                " packets with two outputs, %" PRIu64 " hardware punts\n",
                expected_mac_, expected_host_, aborted_seen_, expected_drops_, two_outputs_, hardware_punts_);
    check(aborted_seen_ > 0 && aborted_seen_ == expected_aborted_, "aborted outputs seen");
    std::snprintf(text, sizeof text, "%" PRIu64 " abort events and %" PRIu64 " cut off by reset for %" PRIu64
                  " aborted outputs", abort_events_, events_lost_to_reset_, aborted_seen_);
    std::printf("  %s\n", text);
    check(abort_events_ + events_lost_to_reset_ == aborted_seen_ && expected_events_.empty(),
          "one abort event per aborted output", text);
    check(two_outputs_ > 0 && hardware_punts_ > 0 && expected_drops_ > 0 && expected_host_ > 0, "every outcome reached");
  }

  // Outputs are checked by tshark as well as by the model
  void tshark(const std::string& file, bool expect_good, unsigned frames) {
    if (frames == 0) return;
    const std::string command = "tshark -r " + file +
                                " -o ip.check_checksum:TRUE -o tcp.check_checksum:TRUE -o udp.check_checksum:TRUE"
                                " -T fields -E separator=, -e frame.number -e ip.checksum.status"
                                " -e tcp.checksum.status -e udp.checksum.status -e icmp.checksum.status"
                                " -e icmpv6.checksum.status 2>/dev/null";
    std::FILE* pipe = popen(command.c_str(), "r");
    if (!pipe) {
      check(false, "tshark runs", file);
      return;
    }
    char line[256];
    unsigned lines = 0;
    unsigned wrong = 0;
    std::string first_wrong;
    while (std::fgets(line, sizeof line, pipe)) {
      lines++;
      bool bad = false;
      std::string text(line);
      size_t start = text.find(',');
      while (start != std::string::npos) {
        const size_t end = text.find(',', start + 1);
        const std::string field = text.substr(start + 1, end == std::string::npos ? std::string::npos : end - start - 1);
        if (field.find('0') == 0) bad = true;
        start = end;
      }
      const bool right = expect_good ? !bad : bad;
      if (right) kn_cover(expect_good ? "tshark_good_checksums" : "tshark_planted_error");
      if (!right) {
        wrong++;
        if (first_wrong.empty()) first_wrong = text;
      }
    }
    const int status = pclose(pipe);
    char text[200];
    std::snprintf(text, sizeof text, "%s: %u of %u frames decoded (exit %d), %u wrong, first %s", file.c_str(), lines,
                  frames, status, wrong, first_wrong.c_str());
    std::printf("  tshark %s\n", text);
    check(status == 0 && lines == frames && wrong == 0, expect_good ? "tshark finds good checksums" : "tshark finds the planted errors", text);
  }

  void run_tshark() {
    std::printf("case tshark_checksums\n");
    const unsigned good = good_pcap_.count();
    const unsigned broken = broken_pcap_.count();
    good_pcap_.close();
    broken_pcap_.close();
    mac_pcap_.close();
    host_pcap_.close();
    const int present = std::system("command -v tshark > /dev/null 2>&1");
    check(present == 0, "tshark is installed");
    if (present != 0) return;
    tshark(out_dir_ + "/be_well_formed.pcap", true, good);
    tshark(out_dir_ + "/be_checksum_errors.pcap", false, broken);
  }

  // Reset with frames in every stage, then traffic again
  void reset_in_traffic() {
    std::printf("case reset_in_traffic\n");
    set_backpressure(2, 2);
    record_percent_ = 50;
    record_window_ = 32;
    const kn::FrameMix mix;
    for (unsigned i = 0; i < 120; i++) send(kn::random_frame(random_, random_length(), mix), random_plan());
    for (unsigned i = 0; i < 3000; i++) step();
    assert_reset();

    // The first frame is offered in the first cycle out of reset
    set_backpressure(1, 1);
    for (unsigned i = 0; i < 100; i++) send(kn::random_frame(random_, random_length(), mix), random_plan());
    release_reset();
    run_to_completion("after_reset");
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vkn_be_tb> top_;
  std::mt19937_64 random_;
  std::string out_dir_;
  kn::PcapWriter mac_pcap_;
  kn::PcapWriter host_pcap_;
  kn::PcapWriter good_pcap_;
  kn::PcapWriter broken_pcap_;
  std::unique_ptr<KnRamBackdoor> row_ram_;

  std::vector<Packet> packets_;
  std::vector<Output> outputs_;
  std::deque<unsigned> send_queue_;
  std::vector<unsigned> pool_;
  unsigned link_[kCells] = {};
  unsigned received_ = 0;
  unsigned expected_seq_ = 0;
  size_t complete_prefix_ = 0;
  unsigned stream_next_[2] = {0, 0};
  StreamMonitor monitors_[2];

  unsigned beat_ = 0;
  bool beat_taken_ = false;
  bool started_frame_ = false;
  unsigned cells_in_flight_ = 0;
  unsigned packets_in_flight_ = 0;
  size_t release_next_ = 0;
  double next_start_ = 0;
  bool pace_line_rate_ = false;
  uint64_t timestamp_ = 0;

  bool hold_records_ = false;
  bool measuring_ = false;
  uint64_t measure_first_ = 0;
  unsigned record_percent_ = 70;
  size_t record_window_ = 16;

  uint64_t counts_[32] = {};
  uint64_t expected_mac_ = 0;
  uint64_t expected_host_ = 0;
  uint64_t expected_aborted_ = 0;
  uint64_t expected_drops_ = 0;
  uint64_t aborted_seen_ = 0;
  uint64_t abort_events_ = 0;
  uint64_t events_lost_to_reset_ = 0;
  std::deque<unsigned> expected_events_;
  std::deque<unsigned> event_stream_;
  uint64_t two_outputs_ = 0;
  uint64_t hardware_punts_ = 0;
  unsigned dumps_ = 0;
  uint64_t cycle_ = 0;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
  std::map<std::string, unsigned> failure_kinds_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  std::string out_dir = "build/be";
  std::string cases = "build/be/cases/edit_cases.txt";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--out=", 0) == 0) out_dir = arg.substr(6);
    if (arg.rfind("--cases=", 0) == 0) cases = arg.substr(8);
  }
  BackEndBench bench(context.get(), out_dir);
  KN_COVER_DECLARE("kn_be_bench", {
      {"directed_edits", "second_output_of_pair", "hardware_punt_out"},
      {"random_no_backpressure", "second_output_of_pair", "hardware_punt_out", "jumbo_output", "out_drop_counted"},
      {"random_backpressure", "stream_stalled", "second_output_of_pair", "out_drop_counted"},
      {"line_rate_64", "frame_back_to_back"},
      {"line_rate_1518", "frame_back_to_back"},
      {"line_rate_9000", "frame_back_to_back"},
      {"any", "out_drop_counted", "tx_aborted_counted", "punt_frame_counted"},
      {"tshark_checksums", "tshark_good_checksums", "tshark_planted_error"},
      {"reset_in_traffic", "reset_in_output_frame", "reset_with_outputs_pending"},
  });

  bench.power_on();
  kn_cover_case("directed_edits");
  bench.directed_cases(cases);
  kn_cover_case("random_no_backpressure");
  bench.random_traffic("random_no_backpressure", 3000, 0, 0, 8);
  kn_cover_case("random_backpressure");
  bench.random_traffic("random_backpressure", 3000, 1, 1, 64);
  kn_cover_case("long_stalls");
  bench.random_traffic("long_stalls", 2000, 2, 2, 200);
  kn_cover_case("buffer_errors");
  bench.buffer_errors();
  kn_cover_case("line_rate_64");
  bench.line_rate("line_rate_64", 60, 450);
  kn_cover_case("line_rate_1518");
  bench.line_rate("line_rate_1518", 1514, 100);
  kn_cover_case("line_rate_9000");
  bench.line_rate("line_rate_9000", 9000, 20);
  kn_cover_case("counters");
  bench.check_counters();
  kn_cover_case("tshark_checksums");
  bench.run_tshark();
  kn_cover_case("reset_in_traffic");
  bench.reset_in_traffic();

  bench.failure_summary();
  std::printf("%" PRIu64 " cycles\n", bench.cycle());
  std::printf("%u passed, %u failed\n", bench.passed(), bench.failed());
  return bench.failed() ? 1 : 0;
}
