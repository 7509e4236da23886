// System test cases of receive limits and parser fields
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "kn_bringup.h"
#include "kn_image.h"
#include "kn_regs.h"
#include "kn_sys_bench.h"
#include "kn_sys_trace.h"
#include "kn_ucode.h"

extern "C" const kn_entry_fn kn_dispatch_frames[16];

namespace kn {
namespace systb {
namespace {

constexpr unsigned kOkay = 0;
constexpr uint64_t kDrainLimit = 400000;
constexpr uint32_t kCells = 2048;
constexpr unsigned kSmallLimit = 1000;
constexpr unsigned kLargeLimit = KN_MAX_FRAME_RESET;

// A beat accepted this many cycles after a register write's response sees the new value. The
// specification gives one cycle inside receive and no figure for the register file.
constexpr unsigned kSettle = 8;

// Entries of the test program, by the class whose table slot holds them
constexpr unsigned kEntryPass = 0;
constexpr unsigned kEntryFields = 9;

constexpr unsigned kClassIpv4Icmp = 3;
constexpr unsigned kClassIpv6Tcp = 5;
constexpr unsigned kClassMalformed = 9;
constexpr unsigned kClassSecondEth = 12;
constexpr unsigned kClassTcpEnd = 13;
constexpr unsigned kCodeExtDepth = 12;
constexpr unsigned kCodeL4Csum = 19;
constexpr unsigned kStatusNew = 1;
constexpr uint32_t kEntryIndexMask = (1u << 22) - 1;

// Word of the program that follows the IPv4 TCP word in frames_ucode_tcp_end
constexpr unsigned kWordTcpEnd = 20;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

unsigned get16(const std::vector<uint8_t> &frame, size_t offset) { return frame[offset] << 8 | frame[offset + 1]; }

// Whether the TCP checksum of an untagged IPv4 frame is right, from the frame alone
bool tcp_checksum_good(const std::vector<uint8_t> &frame) {
  const size_t l3 = 14;
  const size_t l4 = l3 + 4 * (frame[l3] & 0xf);
  const size_t end = l3 + get16(frame, l3 + 2);
  uint32_t sum = 6 + uint32_t(end - l4);
  for (size_t i = l3 + 12; i < l3 + 20; i += 2) sum += get16(frame, i);
  for (size_t i = l4; i < end; i += 2) sum += i + 1 < end ? get16(frame, i) : frame[i] << 8;
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return sum == 0xffff;
}

// A pause of one stream at a byte offset of its frame, with an action taken while no beat moves
struct Stop {
  size_t offset = 0;
  unsigned idle = 0;
  std::function<void()> action;
};

struct Item {
  std::vector<uint8_t> frame;
  std::vector<Stop> stops;
};

struct Bank {
  std::array<uint32_t, 32> words{};
};

// One case on its own bench: the test program, one model and scoreboard, and the checks of a
// case run against the reference model
class FrameCase : public OwnBenchCase {
 public:
  FrameCase(VerilatedContext *context, const Options &options, const std::string &name)
      : OwnBenchCase(context, options, name) {
    entries_.fill(nullptr);
    for (unsigned k = 0; k < entries_.size(); k++) entries_[k] = kn_dispatch_frames[k];
    trace_checker().on_dispatch = [this](unsigned, const uint32_t *words) {
      Bank bank;
      std::copy(words, words + bank.words.size(), bank.words.begin());
      banks_.push_back(bank);
    };
  }

  ~FrameCase() { trace_checker().on_dispatch = nullptr; }

  kn::RefModel &model() { return *model_; }

  static kn::RefConfig table(unsigned max_frame) {
    kn::RefConfig config;
    config.app = kn::App::kIpv4Forward;
    config.seed = kSeed;
    config.max_frame = max_frame;
    return config;
  }

  // Reset, bring the block up with the test program, and start the model
  bool bring_up(kn::RefConfig config) {
    kn::sys::DramConfig &dram = bench_.dram().config();
    dram.seed = kSeed ^ std::hash<std::string>()(name_);
    dram.entry_base = config.entry_base;
    dram.entry_bytes = (uint64_t(1) << config.bucket_log2) * 8 * 64;
    bench_.mac_sink().open_pcap(options_.out + "/" + name_ + ".mac.pcap");
    bench_.host_sink().open_pcap(options_.out + "/" + name_ + ".host.pcap");
    bench_.reset(kResetCycles);
    kn::sys::BringUpConfig bring;
    std::string error;
    if (!kn::load_image(options_.fw + "/frames/frames", &bring.image, &error)) {
      fail(error);
      return false;
    }
    image_ = bring.image;
    bring.table = config;
    bring.table_init = true;
    if (!kn::sys::bring_up(bench_, bring, [&](const std::string &text) { note(text); }, &error)) {
      fail("bring-up: " + error);
      return false;
    }
    config.entries = entries_.data();
    model_.reset(new kn::RefModel(config));
    if (!kn::sys::read_counters(bench_, &start_)) fail("counters not readable");
    bench_.on_sent = [this](const SentFrame &sent, bool injected) {
      if (defer_) {
        deferred_.push_back({sent, injected});
        return;
      }
      const kn::RefPacket &packet = model_->receive(sent.bytes, sent.tuser, injected);
      board_.expect(packet, sent.first_cycle);
    };
    return true;
  }

  // Send packets of a class to another entry of the test program, in the block and the model
  void route_class(unsigned packet_class, unsigned entry) {
    expect_write(KN_DISPATCH_REG(packet_class), image_.dispatch.at(entry), "DISPATCH");
    entries_[packet_class] = kn_dispatch_frames[entry];
  }

  // Load a parser program with receive disabled, read it back and enable receive again
  void load_program(const std::vector<uint32_t> &program) {
    const uint32_t control = KN_BIT(KN_CTRL_AUTO_INSERT);
    expect_write(KN_REG_CTRL, control, "disable receive");
    for (unsigned i = 0; i < KN_UCODE_WORDS; i++) {
      expect_write(KN_UCODE_ADDR(i), i < program.size() ? program[i] : 0, "microcode");
    }
    unsigned wrong = 0;
    for (unsigned i = 0; i < program.size(); i++) {
      uint32_t value = 0;
      bench_.read(KN_UCODE_ADDR(i), &value);
      if (value != program[i] && wrong++ < 4) {
        fail("microcode word " + std::to_string(i) + " reads " + hex(value) + ", written " + hex(program[i]));
      }
    }
    expect_write(KN_REG_CTRL, control | KN_BIT(KN_CTRL_RX_ENABLE), "enable receive");
    if (!wrong) kn_cover("program_loaded");
    note("parser program of " + std::to_string(program.size()) + " words loaded");
  }

  void expect_write(uint32_t address, uint32_t data, const std::string &what) {
    const unsigned resp = bench_.write(address, data);
    if (resp != kOkay) fail(what + ": write of " + hex(address) + " answered " + std::to_string(resp));
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (bench_.read(address, &value) != kOkay) fail("read of " + hex(address) + " not answered OKAY");
    return value;
  }

  uint32_t counter(unsigned index) { return read(KN_COUNTER_REG(index)); }

  // Write MAX_FRAME while both streams hold still, tell the model after how many bytes of
  // each stream's frame it takes effect, and let the new value settle before the next beat
  void write_limit(unsigned value) {
    const unsigned before = limit_;
    const size_t mac = bench_.mac_source().offset();
    const size_t inject = bench_.host_source().offset();
    expect_write(KN_REG_MAX_FRAME, value, "MAX_FRAME");
    model_->change_max_frame(value, mac, inject);
    limit_ = value;
    bench_.wait(kSettle);
    const size_t held = std::max(mac, inject);
    note("MAX_FRAME " + std::to_string(before) + " -> " + std::to_string(value) + " with " + std::to_string(held) +
         " bytes of the frame received");
    if (held == 0) return;
    if (value > before && held > before) kn_cover("limit_raised_past_old_limit");
    if (value < before && held > value) kn_cover("limit_lowered_past_new_limit");
    if (value < before && held <= value) kn_cover("limit_lowered_before_new_limit");
  }

  void set_limit(unsigned value) { limit_ = value; }

  void collect() {
    for (auto *sink : {&bench_.mac_sink(), &bench_.host_sink()}) {
      while (!sink->frames().empty()) {
        if (sink == &bench_.mac_sink()) board_.mac_frame(sink->frames().front());
        else board_.host_frame(sink->frames().front());
        sink->frames().pop_front();
        last_output_ = bench_.cycle();
      }
    }
  }

  // Cycles between frame starts at a fraction of 100 Gb/s, with preamble, gap and FCS
  static uint64_t spacing(size_t bytes, double load) {
    return uint64_t(double(bytes + 24) * 8.0 / 100.0 * 0.575 / load) + 1;
  }

  // Send items on one stream one frame at a time, pausing at their stops, until every
  // predicted output has been seen
  void play(const std::vector<Item> &items, bool injected, double load = 0.5) {
    kn::sys::StreamSource &source = injected ? bench_.host_source() : bench_.mac_source();
    const Item *current = nullptr;
    size_t stop = 0;
    size_t next = 0;
    uint64_t next_start = bench_.cycle() + 16;
    source.hold = [&](uint64_t, size_t offset) {
      return current && stop < current->stops.size() && current->stops[stop].offset == offset;
    };
    const uint64_t limit = bench_.cycle() + kDrainLimit;
    last_output_ = bench_.cycle();
    while (true) {
      if (current && source.idle() && stop >= current->stops.size()) current = nullptr;
      if (!current && next < items.size() && source.idle() && bench_.cycle() >= next_start) {
        current = &items[next++];
        stop = 0;
        source.push({current->frame, 0, false}, bench_.cycle());
        next_start = bench_.cycle() + spacing(current->frame.size(), load);
      }
      bench_.tick();
      collect();

      // Take the action of a stop once the stream is held at it
      if (current && stop < current->stops.size() && source.active() &&
          source.offset() == current->stops[stop].offset) {
        const Stop &here = current->stops[stop];
        if (here.action) here.action();
        bench_.wait(here.idle);
        stop++;
      }

      const bool idle = source.idle() && !current && next >= items.size();
      if (idle && board_.outstanding() == 0) break;
      if (idle && bench_.cycle() - last_output_ > kStallLimit) {
        fail("no output for " + std::to_string(kStallLimit) + " cycles with " +
             std::to_string(board_.outstanding()) + " outputs outstanding");
        break;
      }
      if (bench_.cycle() > limit) {
        fail("cycle watchdog in traffic");
        break;
      }
    }
    source.hold = nullptr;
  }

  // Let the block drain, then check everything a case run checks, and the free cells
  void finish() {
    bench_.wait(2000);
    collect();
    kn::sys::FinalState state;
    state.drained = kn::sys::poll(bench_, KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED), KN_BIT(KN_STATUS_DRAINED), 200, 50);
    for (unsigned i = 0; i < 20000 && !bench_.dram().idle(); i++) bench_.tick();
    std::array<uint32_t, kn::kCounters> end{};
    if (!kn::sys::read_counters(bench_, &end)) fail("counters not readable");
    for (unsigned n = 0; n < kn::kCounters; n++) state.counters[n] = end[n] - start_[n];
    bench_.read(KN_REG_LOG_COUNT, &state.log_count);
    state.dram_error_responses = bench_.dram().error_responses();
    board_.finish(*model_, state);
    for (const auto &message : board_.messages()) fail(message);
    for (const auto &error : bench_.mac_sink().errors()) fail(error);
    for (const auto &error : bench_.host_sink().errors()) fail(error);
    for (const auto &error : bench_.dram().errors()) fail(error);
    for (const auto &error : bench_.reset_errors()) fail(error);
    if (bench_.rx_stalls()) fail("receive stream backpressured for " + std::to_string(bench_.rx_stalls()) + " cycles");
    for (const auto &fault : model_->check_invariants()) fail("model: " + fault);
    if (model_->uncertain_packets()) fail(std::to_string(model_->uncertain_packets()) + " packets the model cannot decide");

    // Print the receive counters and check that every cell is back on the free list
    const auto &want = model_->counters();
    note("RX_FRAMES " + std::to_string(state.counters[kn::kCntRxFrames]) + " (model " +
         std::to_string(want[kn::kCntRxFrames]) + "), INJECT_FRAMES " + std::to_string(state.counters[kn::kCntInjectFrames]) +
         " (model " + std::to_string(want[kn::kCntInjectFrames]) + "), RX_DROP_OVERSIZE " +
         std::to_string(state.counters[kn::kCntRxDropOversize]) + " (model " + std::to_string(want[kn::kCntRxDropOversize]) +
         "), " + std::to_string(board_.mac_frames()) + " MAC and " + std::to_string(board_.host_frames()) + " host frames");
    const uint32_t cells = read(KN_REG_FREE_CELLS);
    if (cells != kCells) fail("FREE_CELLS reads " + std::to_string(cells) + " at the end, expected " + std::to_string(kCells));
    note(std::to_string(board_.checks()) + " scoreboard checks, FREE_CELLS " + std::to_string(cells));
  }

  // The bank of the dispatch that the probe saw with the packet's ingress timestamp
  const Bank *seen_bank(const kn::RefPacket &packet) const {
    const Bank *seen = nullptr;
    for (const Bank &bank : banks_) {
      if (bank.words[2] == packet.bank[2] && (bank.words[3] & 0xffff) == (packet.bank[3] & 0xffff)) seen = &bank;
    }
    return seen;
  }

  // Compare bank words 0 to words - 1 of every dispatch that the probe saw with the model's
  // bank of the packet with the same ingress timestamp, for packets of the given classes,
  // leaving out the bits that the parser model leaves open
  void compare_banks(const std::vector<unsigned> &classes, const std::map<unsigned, uint32_t> &open = {},
                     unsigned words = 16) {
    unsigned compared = 0;
    for (const kn::RefPacket &packet : model_->packets()) {
      if (packet.outcome != kn::Outcome::kFirmware) continue;
      const unsigned packet_class = (packet.bank[0] >> 4) & 0xf;
      if (std::find(classes.begin(), classes.end(), packet_class) == classes.end()) continue;
      const Bank *seen = seen_bank(packet);
      const std::string name = "packet " + std::to_string(packet.index);
      if (!seen) {
        fail(name + ": no dispatch with its timestamp seen by the probe");
        continue;
      }
      compared++;
      kn_cover("bank_compared");
      if (((seen->words[0] >> 8) & 0xff) == kCodeExtDepth) kn_cover("dispatch_ext_depth");
      if (((seen->words[0] >> 4) & 0xf) == kClassSecondEth) kn_cover("dispatch_class_12");
      if (((seen->words[0] >> 4) & 0xf) == kClassTcpEnd) kn_cover("dispatch_class_13");
      for (unsigned w = 0; w < words; w++) {
        const auto left = open.find(w);
        const uint32_t mask = left == open.end() ? 0xffffffffu : ~left->second;
        if ((seen->words[w] & mask) != (packet.bank[w] & mask)) {
          fail(name + " bank word " + std::to_string(w) + " is " + hex(seen->words[w] & mask) + ", expected " +
               hex(packet.bank[w] & mask));
        }
      }
    }
    note(std::to_string(compared) + " dispatched banks compared with the model, words 0 to " + std::to_string(words - 1));
    if (compared == 0) fail("no dispatched bank compared");
  }

  // Compare the flow table in DRAM with the model's, and require at most one valid entry of
  // a key in every bucket whatever the model says
  void check_table() {
    const auto mismatches = model_->compare_table([&](uint64_t address) {
      const kn::sys::LineBytes bytes = bench_.dram().read_line(address);
      kn::Line line;
      std::copy(bytes.begin(), bytes.end(), line.begin());
      return line;
    });
    for (const auto &mismatch : mismatches) fail("flow table: " + mismatch);
    const DuplicateScan scan =
        scan_duplicate_keys(bench_.dram(), *model_, [this](const std::string &text) { fail(text); });
    note(std::to_string(mismatches.size()) + " flow table lines differ from the model, " + std::to_string(scan.valid) +
         " valid slots in DRAM, " + std::to_string(scan.duplicates) + " of them a second entry of a key");
  }

  // One frame whose MAX_FRAME write races its beats. The write starts once start_offset bytes
  // are accepted and the stream does not stop. The outcome is free while the write is in
  // flight, so the case accepts either allowed outcome, then tells the model which it was.
  void race(const std::vector<uint8_t> &frame, size_t start_offset, unsigned value) {
    kn::sys::StreamSource &source = bench_.mac_source();
    const unsigned before = limit_;
    const bool raise = value > before;

    // Find the beat that decides: the last beat when lowering, the first beat past the old
    // limit when raising
    const size_t deciding = raise ? (before / kn::sys::kBeatBytes) * kn::sys::kBeatBytes : ((frame.size() - 1) / 64) * 64;
    const uint32_t frames_before = counter(kn::kCntRxFrames);
    const uint32_t oversize_before = counter(kn::kCntRxDropOversize);
    collect();
    defer_ = true;
    deferred_.clear();
    const uint64_t sent_before = source.frames_sent();
    uint64_t deciding_cycle = 0;
    bench_.on_tick = [&]() {
      const bool past = source.frames_sent() > sent_before || (source.active() && source.offset() > deciding);
      if (!deciding_cycle && past) deciding_cycle = bench_.cycle();
    };
    source.push({frame, 0, false}, bench_.cycle());
    while (!(source.active() && source.offset() >= start_offset) && source.frames_sent() == sent_before) bench_.tick();
    const uint64_t write_start = bench_.cycle();
    expect_write(KN_REG_MAX_FRAME, value, "MAX_FRAME");
    const uint64_t write_end = bench_.cycle();
    limit_ = value;
    while (!source.idle()) bench_.tick();
    bench_.wait(3000);
    bench_.on_tick = nullptr;
    defer_ = false;

    // Require exactly one of the two outcomes, and the one that the timing requires when it does
    const uint32_t frames = counter(kn::kCntRxFrames) - frames_before;
    const uint32_t oversize = counter(kn::kCntRxDropOversize) - oversize_before;
    const bool sent = frames == 1 && oversize == 0;
    const bool dropped = frames == 0 && oversize == 1;
    const bool late = deciding_cycle >= write_end + kSettle;
    const bool early = deciding_cycle <= write_start;
    const bool new_limit_drops = frame.size() > value;
    std::string text = std::to_string(frame.size()) + "-byte frame, MAX_FRAME " + std::to_string(before) + " -> " +
                       std::to_string(value) + " from " + std::to_string(start_offset) + " bytes: write in cycles " +
                       std::to_string(write_start) + " to " + std::to_string(write_end) + ", deciding beat in cycle " +
                       std::to_string(deciding_cycle) + ", ";
    note(text + (sent ? "sent" : dropped ? "dropped as oversize" : "neither outcome"));
    if (!sent && !dropped) {
      fail("race: RX_FRAMES grew by " + std::to_string(frames) + " and RX_DROP_OVERSIZE by " + std::to_string(oversize) +
           ", expected one of the two");
    }
    if (late && sent == new_limit_drops) fail("race: the new limit was in force at the deciding beat and was not applied");
    if (early && dropped != (frame.size() > before || raise)) {
      fail("race: the deciding beat came before the write and the new limit was applied");
    }
    kn_cover(sent ? "race_sent" : "race_dropped");

    // Give the model the outcome that was seen
    if (deferred_.size() != 1) {
      fail("race: " + std::to_string(deferred_.size()) + " frames ended, expected 1");
      return;
    }
    const SentFrame seen = deferred_.front().first;
    const bool apply_first = dropped != raise;
    if (apply_first) model_->change_max_frame(value, 0, 0);
    const kn::RefPacket &packet = model_->receive(seen.bytes, seen.tuser, false);
    board_.expect(packet, seen.first_cycle);
    if (!apply_first) model_->change_max_frame(value, 0, 0);
    collect();
  }

  bool done(std::string *summary) {
    *summary = std::to_string(failures_) + " failures";
    std::printf("case %s: %s\n", name_.c_str(), failures_ ? "FAIL" : "pass");
    return failures_ == 0;
  }

 private:
  kn::Image image_;
  std::array<kn_entry_fn, 16> entries_{};
  std::unique_ptr<kn::RefModel> model_;
  kn::sys::Scoreboard board_;
  std::array<uint32_t, kn::kCounters> start_{};
  std::vector<Bank> banks_;
  std::vector<std::pair<SentFrame, bool>> deferred_;
  bool defer_ = false;
  unsigned limit_ = kLargeLimit;
  uint64_t last_output_ = 0;
};

std::vector<Item> plain(const std::vector<std::vector<uint8_t>> &frames) {
  std::vector<Item> items;
  for (const auto &frame : frames) items.push_back({frame, {}});
  return items;
}

void append(std::vector<Item> *items, const std::vector<Item> &more) { items->insert(items->end(), more.begin(), more.end()); }

// MAX_FRAME of 1,000 raised to 9,216 after the 20th beat of a 3,000-byte frame, whose length
// passed 1,000 at its 16th beat. Receive stopped storing its cells there, so the frame must be
// dropped and counted as oversize at its last beat, although 3,000 is below the new limit.
bool limit_raised(const Options &options, int argc, char **argv, std::string *summary, bool injected) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, injected ? "frames_max_raised_inject" : "frames_max_raised");
  const auto longs = run.frames("frames_long.pcap");
  const auto ordinary = run.frames("frames_ordinary.pcap");
  const auto edges = run.frames("frames_edges.pcap");
  if (longs.size() < 3 || ordinary.empty() || edges.size() < 6) return run.done(summary);
  if (run.bring_up(FrameCase::table(kSmallLimit))) {
    run.set_limit(kSmallLimit);
    std::vector<Item> items = plain(ordinary);
    append(&items, plain({edges[0], edges[1]}));

    // Pause between some beats, and write the new limit after beat 20 (1,280 bytes)
    Item big{longs[0], {}};
    big.stops.push_back({320, 3, nullptr});
    big.stops.push_back({704, 1, nullptr});
    big.stops.push_back({1280, 0, [&]() { run.write_limit(kLargeLimit); }});
    big.stops.push_back({2048, 2, nullptr});
    items.push_back(big);

    // Send ordinary frames and the edges of the new limit
    append(&items, plain(ordinary));
    append(&items, plain(edges));
    run.play(items, injected);
    run.finish();
  }
  return run.done(summary);
}

// MAX_FRAME lowered in mid-frame, where the specification fixes the outcome:
// - after the length passed the new limit, and raised again two beats later: dropped, because
//   the frame stopped storing cells when its length passed the limit;
// - before the length reached the new limit: dropped when it passes it;
// - after the last beat: the frame is sent, and the next frames meet the new limit.
bool limit_lowered(const Options &options, int argc, char **argv, std::string *summary, bool injected) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, injected ? "frames_max_lowered_inject" : "frames_max_lowered");
  const auto longs = run.frames("frames_long.pcap");
  const auto ordinary = run.frames("frames_ordinary.pcap");
  const auto edges = run.frames("frames_edges.pcap");
  if (longs.size() < 3 || ordinary.size() < 2 || edges.size() < 6) return run.done(summary);
  if (run.bring_up(FrameCase::table(kLargeLimit))) {
    std::vector<Item> items = plain(ordinary);

    // Lower the limit past the length at 1,280 bytes, raise it again at 1,408
    Item passed{longs[0], {}};
    passed.stops.push_back({1280, 0, [&]() { run.write_limit(kSmallLimit); }});
    passed.stops.push_back({1408, 0, [&]() { run.write_limit(kLargeLimit); }});
    items.push_back(passed);
    append(&items, plain(ordinary));

    // Lower it at 320 bytes and keep it for the edge frames
    Item before{longs[1], {}};
    before.stops.push_back({320, 0, [&]() { run.write_limit(kSmallLimit); }});
    items.push_back(before);
    append(&items, plain({edges[0], edges[1], ordinary[0]}));

    // Raise it between frames, then lower it after the last beat of a 3,000-byte frame
    items.push_back({longs[2], {{0, 0, [&]() { run.write_limit(kLargeLimit); }}}});
    items.push_back({longs[0], {}});
    items.push_back({ordinary[1], {{0, 0, [&]() { run.write_limit(kSmallLimit); }}}});
    append(&items, plain({edges[4], longs[1]}));

    // Go back to 9,216 for the edges of the reset limit
    std::vector<Item> last = plain(edges);
    last[0].stops.push_back({0, 0, [&]() { run.write_limit(kLargeLimit); }});
    append(&items, last);
    run.play(items, injected);
    run.finish();
  }
  return run.done(summary);
}

// MAX_FRAME writes that race the beats that decide a frame's outcome. The specification does
// not say in which cycle a write reaches receive, so while the write is in flight the frame
// may be sent whole or dropped and counted as oversize, and nothing else. A deciding beat 8 or
// more cycles after the write's response must see the new limit, and one before the write
// the old one.
bool limit_race(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, "frames_max_race");
  const auto longs = run.frames("frames_long.pcap");
  if (longs.size() < 3) return run.done(summary);
  const auto &frame = longs[2];
  if (run.bring_up(FrameCase::table(kLargeLimit))) {
    for (size_t offset : {64, 1088, 1216, 1344, 1408}) {
      run.race(frame, offset, kSmallLimit);
      run.expect_write(KN_REG_MAX_FRAME, kLargeLimit, "MAX_FRAME");
      run.model().change_max_frame(kLargeLimit, 0, 0);
      run.set_limit(kLargeLimit);
    }
    run.expect_write(KN_REG_MAX_FRAME, kSmallLimit, "MAX_FRAME");
    run.model().change_max_frame(kSmallLimit, 0, 0);
    run.set_limit(kSmallLimit);
    for (size_t offset : {64, 832, 896, 960, 1024}) {
      run.race(frame, offset, kLargeLimit);
      run.expect_write(KN_REG_MAX_FRAME, kSmallLimit, "MAX_FRAME");
      run.model().change_max_frame(kSmallLimit, 0, 0);
      run.set_limit(kSmallLimit);
    }
    run.finish();
  }
  return run.done(summary);
}

// IPv6 TCP with Hop-by-Hop, Destination Options and Routing headers gets code 12 and is
// dispatched without a flow. The IPv6 header passed its checks, so its addresses, hop limit
// and traffic class are recorded, while the protocol and L4 offset stay zero. The test program
// writes those fields into the output's MAC addresses, and the probe's bank is compared too.
bool ext_fields(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, "frames_ext_fields");
  const auto frames = run.frames("frames_ext.pcap");
  if (frames.empty()) return run.done(summary);
  kn::RefConfig config = FrameCase::table(kLargeLimit);
  config.malformed_actions = kn::sys::malformed_action(kCodeExtDepth, 1);
  if (run.bring_up(config)) {
    run.route_class(kClassIpv6Tcp, kEntryFields);
    run.play(plain(frames), false, 0.3);
    run.compare_banks({kClassMalformed, kClassIpv6Tcp});
    run.finish();
  }
  return run.done(summary);
}

// The standard program with CSUM set on the IPv4 ICMP word. The L4 checksum is skipped for ICMP
// over IPv4 whatever the word says, so every echo, with a right or a wrong checksum, has code 0
// and class 3.
bool ucode_icmp(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, "frames_ucode_icmp_csum");
  const auto frames = run.frames("frames_icmp.pcap");
  if (frames.empty()) return run.done(summary);
  if (run.bring_up(FrameCase::table(kLargeLimit))) {
    std::vector<uint32_t> program(kn_ucode_program, kn_ucode_program + KN_UC_PROGRAM_LEN);
    program[KN_UC_IPV4_ICMP] |= KN_UC_CSUM;
    run.load_program(program);
    run.route_class(kClassIpv4Icmp, kEntryFields);
    run.play(plain(frames), false, 0.3);
    // Leave out bits 31:16 of word 6, which an echo leaves open
    run.compare_banks({kClassIpv4Icmp, kClassMalformed}, {{6, 0xffff0000u}});
    run.finish();
  }
  return run.done(summary);
}

// A program whose IPv4 word jumps on selector 3 to an ETH word that stops on every selector
// with class 12. ETH always reads offset 0, so a GRE frame, a non-first fragment and ESP end
// with class 12 and the Ethernet fields of the frame (EtherType 0x0800, the VLAN count and the
// L3 offset), and keep the IPv4 fields. Only the class differs from the standard program.
bool ucode_eth_again(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, "frames_ucode_eth_again");
  const auto frames = run.frames("frames_gre.pcap");
  if (frames.empty()) return run.done(summary);
  kn::RefConfig config = FrameCase::table(kLargeLimit);
  config.program_rule = [](kn::RefPacket &packet) {
    if (packet.packet_class != 4) return;
    packet.packet_class = kClassSecondEth;
    packet.bank[0] = (packet.bank[0] & ~0xf0u) | kClassSecondEth << 4;
  };
  if (run.bring_up(config)) {
    std::vector<uint32_t> program(kn_ucode_program, kn_ucode_program + KN_UC_PROGRAM_LEN);
    program[KN_UC_IPV4] = KN_UC_INSN(KN_UC_OP_IPV4, KN_UC_IPV4_TCP, 0, KN_UC_CLASS_IPV4_OTHER, 0);
    program[KN_UC_IPV4_OTHER] = KN_UC_INSN(KN_UC_OP_ETH, KN_UC_IPV4, 0xffu, kClassSecondEth, 0);
    run.load_program(program);
    run.play(plain(frames), false, 0.3);

    // Leave out the L4 offset, which the parser model leaves open without a known L4 header
    run.compare_banks({kClassSecondEth}, {{5, 0xff000000u}});
    run.finish();
  }
  return run.done(summary);
}

// The standard program with its IPv4 TCP word going on to an END with class 13 at word 20.
// Only the class of a packet with code 0 may differ from the standard program: the TCP fields,
// the ports in the key, the checksum check and the insert of a SYN stay those of the TCP header.
// The flows of each address pair differ only in one port, so a key without ports would put
// them on one entry.
bool ucode_tcp_end(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  FrameCase run(context.get(), options, "frames_ucode_tcp_end");
  const auto frames = run.frames("frames_tcp_end.pcap");
  if (frames.empty()) return run.done(summary);
  kn::RefConfig config = FrameCase::table(kLargeLimit);
  config.program_rule = [](kn::RefPacket &packet) {
    if (packet.packet_class != KN_UC_CLASS_IPV4_TCP) return;
    packet.packet_class = kClassTcpEnd;
    packet.bank[0] = (packet.bank[0] & ~0xf0u) | kClassTcpEnd << 4;
  };
  if (!run.bring_up(config)) return run.done(summary);

  // Load the program and forward every packet
  std::vector<uint32_t> program(kn_ucode_program, kn_ucode_program + KN_UC_PROGRAM_LEN);
  program.resize(kWordTcpEnd + 1, 0);
  program[KN_UC_IPV4_TCP] =
      KN_UC_INSN(KN_UC_OP_TCP, kWordTcpEnd, 0, KN_UC_CLASS_IPV4_TCP, KN_UC_CSUM | KN_UC_PORTS);
  program[kWordTcpEnd] = KN_UC_INSN(KN_UC_OP_END, 0, 0, kClassTcpEnd, 0);
  run.load_program(program);
  run.route_class(kClassTcpEnd, kEntryPass);
  run.route_class(kClassMalformed, kEntryPass);
  const uint32_t inserts_before = run.counter(KN_CNT_INSERTS);
  run.play(plain(frames), false, 0.3);
  run.compare_banks({kClassTcpEnd, kClassMalformed}, {}, 26);

  // Check class, code, TCP fields and the insert of every SYN of a new flow from the frame
  kn::RefModel &model = run.model();
  kn::sys::DramModel &dram = run.bench().dram();
  std::set<std::vector<uint8_t>> flows;
  std::set<uint32_t> entries;
  unsigned syns = 0;
  unsigned wrong = 0;
  for (const kn::RefPacket &packet : model.packets()) {
    const Bank *seen = run.seen_bank(packet);
    if (!seen) continue;
    const std::vector<uint8_t> &frame = packet.frame;
    const bool first = flows.insert(std::vector<uint8_t>(frame.begin() + 26, frame.begin() + 38)).second;
    const bool good = tcp_checksum_good(frame);
    const bool syn = (frame[47] & 0x12) == 0x02;
    const uint32_t info = seen->words[0];
    const std::string name = "packet " + std::to_string(packet.index) + (syn ? " (SYN" : " (ACK") +
                             (good ? ")" : ", wrong checksum)");
    const unsigned want_class = good ? kClassTcpEnd : kClassMalformed;
    const unsigned want_code = good ? 0 : kCodeL4Csum;
    if (((info >> 4) & 0xf) != want_class || ((info >> 8) & 0xff) != want_code) {
      run.fail(name + " has class " + std::to_string((info >> 4) & 0xf) + " and code " +
               std::to_string((info >> 8) & 0xff) + ", expected " + std::to_string(want_class) + " and " +
               std::to_string(want_code));
    }
    wrong += !good;
    const uint32_t ports = get16(frame, 34) | get16(frame, 36) << 16;
    const uint32_t sequence = get16(frame, 38) << 16 | get16(frame, 40);
    if (((seen->words[5] >> 8) & 0xff) != frame[47] || seen->words[6] != ports || seen->words[7] != sequence) {
      run.fail(name + " has TCP flags " + hex((seen->words[5] >> 8) & 0xff) + ", ports " + hex(seen->words[6]) +
               " and sequence " + hex(seen->words[7]) + ", expected " + hex(frame[47]) + ", " + hex(ports) + " and " +
               hex(sequence));
    }
    if (!first || !syn) continue;

    // A SYN of a new flow is inserted into its own entry
    syns++;
    if ((info & 0xf) != kStatusNew) {
      run.fail(name + " of a new flow is dispatched with status " + std::to_string(info & 0xf) + ", expected " +
               std::to_string(kStatusNew) + " (NEW)");
      continue;
    }
    const uint32_t entry = (seen->words[26] >> 8) & kEntryIndexMask;
    const uint32_t bucket = uint32_t(packet.hash) & (model.buckets() - 1);
    if (!entries.insert(entry).second) run.fail(name + " is inserted at entry " + std::to_string(entry) + " of another flow");
    if (entry / 8 != bucket) {
      run.fail(name + " is inserted at entry " + std::to_string(entry) + ", outside its bucket " + std::to_string(bucket));
    }
    const kn::sys::LineBytes line = dram.read_line(model.entry_address(entry));
    if (!std::equal(packet.key.begin(), packet.key.end(), line.begin())) {
      run.fail(name + ": entry " + std::to_string(entry) + " in DRAM does not hold the flow's key");
    }
    const kn::sys::LineBytes slots = dram.read_line(model.bucket_address(entry / 8));
    uint64_t slot = 0;
    for (unsigned b = 0; b < 8; b++) slot |= uint64_t(slots[8 * (entry % 8) + b]) << (8 * b);
    if (!(slot >> 32 & 1) || uint32_t(slot) != uint32_t(packet.hash >> 32)) {
      run.fail(name + ": the slot of entry " + std::to_string(entry) + " reads " + hex(slot) +
               ", expected valid with signature " + hex(uint32_t(packet.hash >> 32)));
    }
  }
  const uint32_t inserts = run.counter(KN_CNT_INSERTS) - inserts_before;
  run.note(std::to_string(syns) + " SYNs of new flows on " + std::to_string(entries.size()) + " entries, " +
           std::to_string(wrong) + " frames with a wrong checksum, INSERTS " + std::to_string(inserts));
  if (inserts != syns) run.fail("INSERTS grew by " + std::to_string(inserts) + ", expected " + std::to_string(syns));
  if (syns == 0 || wrong == 0) run.fail("the traffic holds no SYN of a new flow or no wrong checksum");
  run.finish();
  run.check_table();
  return run.done(summary);
}

// Cover points, declared beside those of the other case files
struct FrameCover {
  FrameCover() {
    KN_COVER_DECLARE("kn_sys_bench", {
        {"frames_max_raised", "limit_raised_past_old_limit", "counter_RX_DROP_OVERSIZE"},
        {"frames_max_raised_inject", "limit_raised_past_old_limit", "injected_output"},
        {"frames_max_lowered", "limit_lowered_past_new_limit", "limit_lowered_before_new_limit"},
        {"frames_max_lowered_inject", "limit_lowered_past_new_limit", "limit_lowered_before_new_limit"},
        {"frames_max_race", "race_sent", "race_dropped"},
        {"frames_ext_fields", "dispatch_ext_depth", "bank_compared"},
        {"frames_ucode_icmp_csum", "program_loaded", "bank_compared"},
        {"frames_ucode_eth_again", "program_loaded", "dispatch_class_12"},
        {"frames_ucode_tcp_end", "program_loaded", "dispatch_class_13"},
    });
  }
};

const FrameCover frame_cover;

const ExtraRunAdder frame_runs({
    {"frames_max_raised", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return limit_raised(options, argc, argv, summary, false);
     }},
    {"frames_max_raised_inject", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return limit_raised(options, argc, argv, summary, true);
     }},
    {"frames_max_lowered", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return limit_lowered(options, argc, argv, summary, false);
     }},
    {"frames_max_lowered_inject", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return limit_lowered(options, argc, argv, summary, true);
     }},
    {"frames_max_race", false, limit_race},
    {"frames_ext_fields", false, ext_fields},
    {"frames_ucode_icmp_csum", false, ucode_icmp},
    {"frames_ucode_eth_again", false, ucode_eth_again},
    {"frames_ucode_tcp_end", false, ucode_tcp_end},
});

}  // namespace
}  // namespace systb
}  // namespace kn
