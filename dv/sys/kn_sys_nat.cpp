// Translated-flow cases of the system test
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>

#include "kn_image.h"
#include "kn_iss.h"
#include "kn_ram_backdoor.h"
#include "kn_ref_age.h"
#include "kn_regs.h"
#include "kn_sys_bench.h"

extern "C" {
extern uint32_t kn_host_bank[32];
void kn_host_emit(uint32_t word);
void kn_host_done(uint32_t operand);
}

namespace kn {
namespace systb {
namespace {

using Frames = std::vector<std::vector<uint8_t>>;

// Untagged IPv4 TCP frame
constexpr size_t kIpHeader = 14;
constexpr size_t kIpChecksum = 24;
constexpr size_t kIpSource = 26;
constexpr size_t kIpDestination = 30;
constexpr size_t kTcpHeader = 34;
constexpr size_t kTcpChecksum = kTcpHeader + 16;
constexpr size_t kEndpointBytes = 6;
constexpr uint8_t kProtoTcp = 6;
constexpr uint8_t kTcpFin = 0x01;
constexpr uint8_t kTcpSyn = 0x02;
constexpr uint8_t kTcpRst = 0x04;

constexpr unsigned kDestMac = 1;
constexpr uint32_t kOkay = 0;
constexpr unsigned kMeterMask = 0x3fff;
constexpr unsigned kWatchdogReset = 256;
constexpr uint64_t kGateLimit = 20000;

// Lookup status, disposition and aging class of the firewall's closing entries
constexpr unsigned kStatusHit = 0;
constexpr unsigned kStatusNotFound = 2;
constexpr unsigned kAgeClosing = 3;
constexpr uint32_t kDoneKeep = 7u << KN_DONE_DISP_LSB | 7u << KN_DONE_CLASS_LSB;

// Disposition and aging class of a done operand
constexpr uint32_t retire_with(uint32_t disposition, uint32_t age_class) {
  return disposition << KN_DONE_DISP_LSB | age_class << KN_DONE_CLASS_LSB;
}

// Aging cases run ingress time at 4,096 ns a cycle, so the stamp (bits 51:20) steps every 256
// cycles. Every class but the closing one never expires.
constexpr double kAgeNsPerCycle = 4096.0;
constexpr unsigned kCyclesPerStamp = 256;
constexpr uint32_t kNeverIdle = 0x7fffffffu;
constexpr uint32_t kClosingTimeout = 16;
constexpr uint32_t kWalkInterval = 16;
constexpr uint64_t kPassBound = 600000;
constexpr uint64_t kStopBound = 20000;

// One line of a step file
struct Step {
  unsigned frame = 0;
  unsigned stream = 0;
  int after = -1;
  uint64_t wait = 0;
  int reply_to = -1;
  unsigned phase = 0;
};

bool read_steps(const std::string &path, size_t frames, std::vector<Step> *steps, std::string *error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot read " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    Step step;
    if (!(fields >> step.frame >> step.stream >> step.after >> step.wait >> step.reply_to >> step.phase) ||
        step.frame >= frames || step.after >= int(frames) || step.reply_to >= int(frames)) {
      *error = path + ": cannot parse \"" + line + "\"";
      return false;
    }
    steps->push_back(step);
  }
  if (steps->empty()) *error = path + " holds no steps";
  return !steps->empty();
}

bool is_tcp4(const std::vector<uint8_t> &frame) {
  return frame.size() >= kTcpHeader + 20 && frame[12] == 0x08 && frame[13] == 0x00 &&
         (frame[kIpHeader] >> 4) == 4 && (frame[kIpHeader] & 0xf) == 5 && frame[kIpHeader + 9] == kProtoTcp;
}

uint32_t ones(const uint8_t *data, size_t length, uint32_t sum = 0) {
  for (size_t i = 0; i + 1 < length; i += 2) sum += uint32_t(data[i]) << 8 | data[i + 1];
  if (length & 1) sum += uint32_t(data[length - 1]) << 8;
  return sum;
}

uint16_t fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return uint16_t(~sum);
}

// Recompute the IPv4 header and TCP checksums of a frame built by the generator
void fix_checksums(std::vector<uint8_t> &frame) {
  const size_t total = size_t(frame[kIpHeader + 2]) << 8 | frame[kIpHeader + 3];
  frame[kIpChecksum] = frame[kIpChecksum + 1] = 0;
  const uint16_t header = fold(ones(&frame[kIpHeader], 20));
  frame[kIpChecksum] = uint8_t(header >> 8);
  frame[kIpChecksum + 1] = uint8_t(header);

  const size_t segment = total - 20;
  frame[kTcpChecksum] = frame[kTcpChecksum + 1] = 0;
  uint32_t sum = ones(&frame[kIpSource], 8) + kProtoTcp + uint32_t(segment);
  const uint16_t tcp = fold(ones(&frame[kTcpHeader], segment, sum));
  frame[kTcpChecksum] = uint8_t(tcp >> 8);
  frame[kTcpChecksum + 1] = uint8_t(tcp);
}

// A UDP frame that the firewall passes by its class rule, sent before the scheduled traffic
std::vector<uint8_t> lead_frame() {
  std::vector<uint8_t> frame(60, 0);
  const uint8_t header[] = {0x02, 0x4b, 0x4e, 0x00, 0x00, 0x01, 0x02, 0x00, 0x00, 0x00, 0x10, 0x01, 0x08, 0x00,
                            0x45, 0x00, 0x00, 0x2e, 0x00, 0x01, 0x00, 0x00, 0x40, 0x11, 0x00, 0x00,
                            10, 7, 9, 9, 8, 8, 8, 8, 0x00, 0x09, 0x00, 0x35, 0x00, 0x1a, 0x00, 0x00};
  std::copy(std::begin(header), std::end(header), frame.begin());
  const uint16_t checksum = fold(ones(&frame[kIpHeader], 20));
  frame[kIpChecksum] = uint8_t(checksum >> 8);
  frame[kIpChecksum + 1] = uint8_t(checksum);
  return frame;
}

// Source or destination address and port of a frame, as 6 bytes
std::vector<uint8_t> endpoint(const std::vector<uint8_t> &frame, bool source) {
  std::vector<uint8_t> bytes(kEndpointBytes);
  std::copy_n(frame.begin() + (source ? kIpSource : kIpDestination), 4, bytes.begin());
  std::copy_n(frame.begin() + kTcpHeader + (source ? 0 : 2), 2, bytes.begin() + 4);
  return bytes;
}

std::string endpoint_text(const std::vector<uint8_t> &bytes) {
  char text[32];
  std::snprintf(text, sizeof text, "%u.%u.%u.%u:%u", bytes[0], bytes[1], bytes[2], bytes[3],
                unsigned(bytes[4]) << 8 | bytes[5]);
  return text;
}

// Published service of the firewall and the inside server behind it
const std::vector<uint8_t> kServicePublic = {198, 51, 100, 1, 0, 80};
const std::vector<uint8_t> kServiceInside = {10, 0, 0, 80, 0x1f, 0x90};

struct LogEntry {
  uint32_t word[4] = {};
  unsigned code() const { return word[0] & 0x1f; }
  unsigned unit() const { return (word[0] >> 8) & 0xf; }
  unsigned engine() const { return (word[0] >> 16) & 0xf; }
  unsigned seq() const { return word[1] & 0x1ff; }
};

// One case: the block, a case run with one lead frame, and the scheduled traffic that runs
// once that frame has left
class NatCase {
 public:
  NatCase(const Options &options, int argc, char **argv, const std::string &name)
      : options_(options), argc_(argc), argv_(argv) {
    item.name = name;
    item.pcap = name + ".pcap";
    item.app = kn::App::kFirewall;
    item.meter = {8192, 3000, 6000, false};
    item.load = 0.9;
  }

  SysCase item;

  bool load(const std::string &traffic, std::string *summary) {
    std::string error;
    frames_ = read_frames(options_.cases + "/" + traffic + ".pcap", &error);
    if (frames_.empty() || !read_steps(options_.cases + "/" + traffic + ".steps", frames_.size(), &steps_, &error)) {
      if (error.empty()) error = traffic + ".pcap holds no frames";
      std::printf("  FAIL %s\n", error.c_str());
      *summary = error;
      return false;
    }
    return true;
  }

  CaseRun &start() {
    context_ = make_context(argc_, argv_);
    bench_.reset(new Bench(context_.get()));
    run_.reset(new CaseRun(*bench_, options_, item, Frames{lead_frame()}, true));
    model().set_partner_commands(true);
    return *run_;
  }

  // Run the case, then confirm the transmitted checksums with tshark
  bool finish(std::string *summary) {
    const bool passed = run_->run(summary);
    const unsigned failures = run_->failures();
    run_.reset();
    bench_.reset();
    context_.reset();
    const std::string pcap = options_.out + "/" + item.name + ".mac.pcap";
    const std::string command = "sh dv/sys/check_checksums.sh " + pcap;
    std::printf("  checking transmitted checksums with tshark\n");
    std::fflush(stdout);

    // The script counts no bad frame when tshark itself is missing, so look for it first
    if (std::system("command -v tshark > /dev/null") != 0) {
      std::printf("  FAIL tshark is not installed, so the checksums cannot be checked\n");
      *summary = "tshark missing";
      return false;
    }
    if (std::system(command.c_str()) != 0) {
      std::printf("  FAIL tshark found bad checksums in %s or could not read it\n", pcap.c_str());
      if (summary->empty() || passed) *summary = "bad checksums in " + pcap;
      return false;
    }
    return passed && failures == 0;
  }

  Bench &bench() { return *bench_; }
  CaseRun &run() { return *run_; }
  kn::RefModel &model() { return dry_ ? *dry_ : run_->model(); }
  const kn::RefModel &model() const { return dry_ ? *dry_ : run_->model(); }
  VerilatedContext *context() { return context_.get(); }
  const Frames &frames() const { return frames_; }
  const std::vector<Step> &steps() const { return steps_; }
  unsigned dry_failures() const { return dry_failures_; }

  void fail(const std::string &text) {
    if (run_) {
      run_->fail(text);
      return;
    }
    dry_failures_++;
    std::printf("  FAIL %s: %s\n", item.name.c_str(), text.c_str());
  }

  void note(const std::string &text) {
    if (!bench_) {
      std::printf("  %s: %s\n", item.name.c_str(), text.c_str());
      return;
    }
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_->cycle()), text.c_str());
  }

  // Run the traffic through the model alone, stream by stream in file order, with every reply
  // addressed from the model's own output
  void dry_send(const std::function<unsigned(const kn::RefPacket &)> &fault_rule = nullptr) {
    dry_.reset(new kn::RefModel(kn::sys::case_config(item, frames_)));
    dry_->set_partner_commands(true);
    if (fault_rule) dry_->set_fault_rule(fault_rule);
    packet_of_.assign(frames_.size(), -1);
    uint64_t time = 100000;
    for (const Step &step : steps_) {
      packet_of_[step.frame] = int(dry_->packets().size());
      dry_->receive(build(step), kn::make_tuser(0, false, 0, time), false);
      time += 300;
    }
    for (const auto &fault : dry_->check_invariants()) fail("model: " + fault);
    if (dry_->uncertain_packets()) fail(std::to_string(dry_->uncertain_packets()) + " packets the model cannot decide");
    note(std::to_string(dry_->packets().size()) + " packets through the model, " +
         std::to_string(dry_->counters()[kn::kCntPairFailed]) + " failed pairs");
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (bench_->read(address, &value) != kOkay) fail("register read not answered OKAY");
    return value;
  }

  void write(uint32_t address, uint32_t value) {
    if (bench_->write(address, value) != kOkay) fail("register write not answered OKAY");
  }

  std::vector<LogEntry> pop_log() {
    std::vector<LogEntry> entries;
    const uint32_t count = read(KN_REG_LOG_COUNT);
    for (uint32_t i = 0; i < count; i++) {
      LogEntry entry;
      for (unsigned w = 0; w < 4; w++) entry.word[w] = read(KN_LOG_DATA_REG(w));
    kn::systb::cover_log_entry(entry.word[0]);
      write(KN_REG_LOG_POP, 1);
      entries.push_back(entry);
    }
    return entries;
  }

  // Configure every meter that a TCP frame of the traffic selects by its source port, in the
  // block and in the model. Replies select the server's port, which their frames carry.
  void configure_meters() {
    std::set<unsigned> indices;
    for (const auto &frame : frames_) {
      if (is_tcp4(frame)) indices.insert((unsigned(frame[kTcpHeader]) << 8 | frame[kTcpHeader + 1]) & kMeterMask);
    }
    for (unsigned index : indices) {
      if (!configured_.insert(index).second) continue;
      write(KN_REG_MTR_INDEX, index);
      write(KN_REG_MTR_CIR, item.meter.cir);
      write(KN_REG_MTR_CBS, item.meter.cbs);
      write(KN_REG_MTR_EBS, item.meter.ebs);
      write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_WRITE));
      if (!kn::sys::poll(*bench_, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
        fail("meter command " + std::to_string(index) + " stayed busy");
      }
      model().configure_meter(index, item.meter);
    }
    note(std::to_string(configured_.size()) + " meters configured");
  }

  // Send every step. A step waits for its stream's previous step and for its gate frame to
  // have left the block, and a reply frame is addressed to its session's translated tuple.
  void send(double load, unsigned phase = 0) {
    configure_meters();
    if (phase == 0) packet_of_.assign(frames_.size(), -1);
    const size_t base = model().packets().size();
    size_t pushed = 0;
    std::map<unsigned, std::vector<size_t>> streams;
    for (size_t i = 0; i < steps_.size(); i++) {
      if (steps_[i].phase == phase) streams[steps_[i].stream].push_back(i);
    }
    std::map<unsigned, size_t> next;
    std::vector<uint64_t> opened(steps_.size(), 0);
    std::vector<uint64_t> cumulative;
    uint64_t next_slot = bench_->cycle();
    uint64_t last_progress = bench_->cycle();
    size_t remaining = 0;
    for (const auto &stream : streams) remaining += stream.second.size();
    uint64_t missing = 0;
    unsigned turn = 0;
    note("sending " + std::to_string(remaining) + " frames in " + std::to_string(streams.size()) + " streams");

    while (true) {
      collect(&last_progress);
      const auto &packets = model().packets();
      while (cumulative.size() < packets.size()) {
        const uint64_t before = cumulative.empty() ? 0 : cumulative.back();
        cumulative.push_back(before + packets[cumulative.size()].outputs.size());
      }
      const uint64_t seen = run_->board().mac_frames() + run_->board().host_frames() + missing;

      // A gate opens once its frame's outputs have all left, in sequence order. A gate whose
      // outputs the block has not sent while it was idle is opened anyway, so that a failing
      // case still sends all its traffic.
      auto ready = [&](size_t index) {
        const Step &step = steps_[index];
        if (step.after < 0) return true;
        if (!opened[index]) {
          const int packet = packet_of_[step.after];
          if (packet < 0 || size_t(packet) >= cumulative.size()) return false;
          if (seen < cumulative[packet]) {
            if (bench_->cycle() - last_progress < kGateLimit || !bench_->mac_source().idle()) return false;
            fail("frame " + std::to_string(step.after) + " has not left the block " + std::to_string(kGateLimit) +
                 " cycles after the last output, so frame " + std::to_string(step.frame) + " is sent anyway");
            missing += cumulative[packet] - seen;
            last_progress = bench_->cycle();
          }
          opened[index] = bench_->cycle();
        }
        return bench_->cycle() >= opened[index] + step.wait;
      };

      if (remaining && bench_->mac_source().queued() < 2 && bench_->cycle() >= next_slot) {
        auto stream = streams.begin();
        std::advance(stream, turn % streams.size());
        for (size_t tries = 0; tries < streams.size(); tries++) {
          size_t &position = next[stream->first];
          if (position < stream->second.size() && ready(stream->second[position])) {
            const Step &step = steps_[stream->second[position]];
            std::vector<uint8_t> frame = build(step);
            packet_of_[step.frame] = int(base + pushed);
            pushed++;
            position++;
            remaining--;
            const double cycles = double(frame.size() + 24) * 0.08 / load / kn::sys::kCycleNs;
            next_slot = bench_->cycle() + uint64_t(cycles + 0.999);
            bench_->mac_source().push({frame, 0, false}, bench_->cycle());
            turn = unsigned(std::distance(streams.begin(), stream)) + 1;
            break;
          }
          if (++stream == streams.end()) stream = streams.begin();
        }
      }

      const bool idle = bench_->mac_source().idle() && bench_->host_source().idle();
      if (!remaining && idle && run_->board().outstanding() == 0) break;
      if (bench_->cycle() - last_progress > kStallLimit) {
        fail("no progress for " + std::to_string(kStallLimit) + " cycles with " + std::to_string(remaining) +
             " frames not sent and " + std::to_string(run_->board().outstanding()) + " outputs outstanding");
        break;
      }
      bench_->tick();
    }
    for (unsigned i = 0; i < 400; i++) {
      bench_->tick();
      collect(&last_progress);
    }
    note("every frame sent and every output seen");
  }

  // Model packet of a frame in the last send, or null
  const kn::RefPacket *packet(int frame) const {
    if (frame < 0 || packet_of_[frame] < 0) return nullptr;
    const auto &packets = model().packets();
    return size_t(packet_of_[frame]) < packets.size() ? &packets[packet_of_[frame]] : nullptr;
  }

  // The model's MAC output of a frame, or null
  const std::vector<uint8_t> *mac_output(int frame) const {
    const kn::RefPacket *record = packet(frame);
    if (!record || record->outputs.empty() || record->outputs[0].dest != kDestMac) return nullptr;
    return &record->outputs[0].frame;
  }

  // Independent of the block and of the entry index: every reply that the model forwards is
  // translated back to the tuple its session's SYN came from, every client frame that it
  // forwards keeps the SYN's translated tuple, and live sessions have distinct tuples
  unsigned check_translation(bool distinct) {
    unsigned checked = 0;
    std::set<int> syns;
    for (const Step &step : steps_) {
      if (step.reply_to >= 0) syns.insert(step.reply_to);
    }
    std::map<std::vector<uint8_t>, int> session_of;
    std::map<std::vector<uint8_t>, int> tuples;
    for (const Step &step : steps_) {
      const int frame = int(step.frame);
      const std::string name = "frame " + std::to_string(frame);
      if (syns.count(frame)) session_of[endpoint(frames_[frame], true)] = frame;

      // Frames of the published service, where every pair succeeds
      const std::vector<uint8_t> *forwarded = mac_output(frame);
      if (distinct && forwarded && endpoint(frames_[frame], false) == kServicePublic) {
        if (endpoint(*forwarded, false) != kServiceInside) fail(name + ": service request not sent to the inside server");
        checked++;
      }
      if (distinct && forwarded && endpoint(frames_[frame], true) == kServiceInside) {
        if (endpoint(*forwarded, true) != kServicePublic) fail(name + ": service answer not sent from the public address");
        checked++;
      }

      // The session of a reply is its SYN, and that of a client frame the latest SYN from
      // the same address and port
      int syn = step.reply_to;
      if (syn < 0) {
        auto found = session_of.find(endpoint(frames_[frame], true));
        if (found == session_of.end()) continue;
        syn = found->second;
      }
      const std::vector<uint8_t> &original = frames_[syn];
      const std::vector<uint8_t> *translated = mac_output(syn);
      const std::vector<uint8_t> *output = mac_output(frame);
      if (!output || !translated) continue;
      if (step.reply_to >= 0 && endpoint(*output, false) == endpoint(original, true)) kn_cover("reply_translated_back");
      if (step.reply_to >= 0) {
        if (endpoint(*output, false) != endpoint(original, true)) {
          fail(name + ": reply sent to " + endpoint_text(endpoint(*output, false)) + ", not to the session's " +
               endpoint_text(endpoint(original, true)));
        }
      } else if (endpoint(*output, true) != endpoint(*translated, true)) {
        fail(name + ": client frame sent from " + endpoint_text(endpoint(*output, true)) + ", its SYN from " +
             endpoint_text(endpoint(*translated, true)));
      }
      checked++;
      // A SYN that opens its own closed connection again keeps that connection's tuple
      if (distinct && frame == syn) {
        auto placed = tuples.emplace(endpoint(*translated, true), syn);
        if (!placed.second && endpoint(frames_[placed.first->second], true) != endpoint(original, true)) {
          fail(name + ": translated tuple " + endpoint_text(endpoint(*translated, true)) + " also given to frame " +
               std::to_string(placed.first->second));
        }
      }
    }
    note(std::to_string(checked) + " translated outputs checked against their sessions");
    return checked;
  }

  // PAIR_FAILED against the model, and the log entries of failed pairs
  void check_pairs(uint32_t pair_failed_before, const std::vector<LogEntry> &log, const std::set<unsigned> &allowed) {
    const uint32_t seen = read(KN_COUNTER_REG(kn::kCntPairFailed)) - pair_failed_before;
    const uint64_t want = model().counters()[kn::kCntPairFailed];
    if (seen != want) fail("PAIR_FAILED is " + std::to_string(seen) + ", expected " + std::to_string(want));
    std::multiset<std::pair<unsigned, unsigned>> expected;
    for (const auto &record : model().packets()) {
      if (record.partner_failed) expected.insert({record.seq, uint32_t(record.partner_hash) & (model().buckets() - 1)});
    }
    std::multiset<std::pair<unsigned, unsigned>> logged;
    for (const LogEntry &entry : log) {
      if (entry.code() == KN_EV_PAIR_FAILED) {
        if (entry.unit() != KN_UNIT_DSP) fail("failed pair logged with unit " + std::to_string(entry.unit()));
        logged.insert({entry.seq(), entry.word[2]});
      } else if (!allowed.count(entry.code())) {
        char text[96];
        std::snprintf(text, sizeof text, "unexpected log entry code %u unit %u (0x%08x 0x%08x 0x%08x)", entry.code(),
                      entry.unit(), entry.word[0], entry.word[1], entry.word[2]);
        fail(text);
      }
    }
    if (logged != expected) {
      fail(std::to_string(logged.size()) + " failed pairs logged with their sequence number and bucket, " +
           std::to_string(expected.size()) + " expected");
    }
    note("PAIR_FAILED " + std::to_string(seen) + ", " + std::to_string(want) + " expected");
  }

  // Frames of each session stream in step order, stream 0 (background) left out
  std::map<unsigned, std::vector<int>> session_frames(unsigned phase) const {
    std::map<unsigned, std::vector<int>> streams;
    for (const Step &step : steps_) {
      if (step.stream && step.phase == phase) streams[step.stream].push_back(int(step.frame));
    }
    return streams;
  }

  // Every frame of a session up to its RST is forwarded to the MAC by the model, which the
  // scoreboard holds the block to, and every frame after the RST finds no entry
  unsigned expect_forwarded(const std::map<unsigned, std::vector<int>> &streams) {
    unsigned forwarded = 0;
    unsigned dropped = 0;
    for (const auto &[stream, frames] : streams) {
      bool reset = false;
      for (int frame : frames) {
        const std::string name = "session " + std::to_string(stream) + ": frame " + std::to_string(frame);
        const kn::RefPacket *record = packet(frame);
        if (reset) {
          if (!record || record->status != kStatusNotFound || !record->outputs.empty()) {
            fail(name + " after the RST is not dropped as NOT_FOUND");
          } else {
            dropped++;
          }
          continue;
        }
        if (mac_output(frame)) {
          forwarded++;
        } else {
          fail(name + " is not forwarded");
        }
        const auto &bytes = frames_[size_t(frame)];
        reset = is_tcp4(bytes) && (bytes[kTcpHeader + 13] & kTcpRst);
      }
    }
    note(std::to_string(forwarded) + " session frames forwarded, " + std::to_string(dropped) + " after an RST dropped");
    return forwarded;
  }

  // Aging class of a live entry in the model, or -1 when the key has no entry
  int entry_class(const kn::RefModel::Key &key) const {
    const int entry = model().find_entry(key);
    return entry < 0 ? -1 : int(kn::line_class(kn::RefAging::line(model(), uint32_t(entry))));
  }

  // Let ingress time run past the closing timeout, send the phase that moves the block's stamp,
  // then make one whole walk of the table with aging enabled and age the model at that stamp.
  // The block's table must then match the model's, and AGED the model's count.
  void age_closing(unsigned phase) {
    kn::RefAging::Timeouts timeouts;
    timeouts.fill(kNeverIdle);
    timeouts[kAgeClosing] = kClosingTimeout;
    const kn::RefAging aging(timeouts);
    for (unsigned c = 0; c < kn::kAgeClasses; c++) write(KN_AGE_TIMEOUT_REG(c), timeouts[c]);
    const uint32_t aged_before = read(KN_COUNTER_REG(kn::kCntAged));
    const uint64_t model_aged = model().counters()[kn::kCntAged];
    bench_->wait((kClosingTimeout + 4) * kCyclesPerStamp);
    send(0.5, phase);
    const uint32_t stamp = kn::RefAging::newest_stamp(model());

    // Watch the walk's bucket reads at the DRAM port for a pass from bucket 0 to the last
    const uint64_t bucket_base = model().config().bucket_base;
    const uint32_t buckets = model().buckets();
    bool counting = false;
    bool done = false;
    uint32_t next = 0;
    bench_->dram().on_read = [&](uint64_t address, uint64_t) {
      if (address < bucket_base || address >= bucket_base + 64ull * buckets) return;
      const uint32_t bucket = uint32_t((address - bucket_base) / 64);
      if ((!counting && bucket == 0) || (counting && bucket == next)) {
        counting = true;
        next = bucket + 1;
        if (next == buckets) done = true;
      }
    };
    write(KN_REG_AGE_CTRL, KN_BIT(KN_AGE_CTRL_ENABLE) | kWalkInterval);
    const uint64_t start = bench_->cycle();
    while (!done && bench_->cycle() - start < kPassBound) bench_->tick();
    write(KN_REG_AGE_CTRL, kWalkInterval);
    bench_->dram().on_read = nullptr;
    if (!done) {
      fail("the walk made no whole pass in " + std::to_string(kPassBound) + " cycles");
      return;
    }
    note("the walk read every bucket in " + std::to_string(bench_->cycle() - start) + " cycles at stamp " +
         std::to_string(stamp));
    if (!kn::sys::poll(*bench_, KN_REG_STATUS, KN_BIT(KN_STATUS_AGE_BUSY), 0, kStopBound / 8, 8)) {
      fail("STATUS.AGE_BUSY still set after aging was disabled");
    }

    // Age the model, then compare the counters and the table in DRAM
    const unsigned deleted = aging.expire(model(), stamp);
    const uint32_t aged = read(KN_COUNTER_REG(kn::kCntAged)) - aged_before;
    note("the model ages out " + std::to_string(deleted) + " entries, the block " + std::to_string(aged));
    if (aged != model().counters()[kn::kCntAged] - model_aged) {
      fail("AGED grew by " + std::to_string(aged) + ", the model aged " + std::to_string(deleted));
    }
    bench_->wait(2000);
    const auto mismatches = model().compare_table([&](uint64_t address) {
      const kn::sys::LineBytes bytes = bench_->dram().read_line(address);
      kn::Line line;
      std::copy(bytes.begin(), bytes.end(), line.begin());
      return line;
    });
    for (const auto &mismatch : mismatches) fail("flow table after aging: " + mismatch);
  }

 private:
  std::vector<uint8_t> build(const Step &step) {
    std::vector<uint8_t> frame = frames_[step.frame];
    if (step.reply_to < 0) return frame;

    // Address the reply to the tuple that the SYN left with. Without a translated output
    // the placeholder destination stays, and the reply finds no flow.
    const std::vector<uint8_t> *output = mac_output(step.reply_to);
    if (!output || !is_tcp4(*output) || !is_tcp4(frame)) return frame;
    std::copy_n(output->begin() + kIpSource, 4, frame.begin() + kIpDestination);
    std::copy_n(output->begin() + kTcpHeader, 2, frame.begin() + kTcpHeader + 2);
    fix_checksums(frame);
    return frame;
  }

  void collect(uint64_t *last_progress) {
    for (auto *sink : {&bench_->mac_sink(), &bench_->host_sink()}) {
      while (!sink->frames().empty()) {
        if (sink == &bench_->mac_sink()) run_->board().mac_frame(sink->frames().front());
        else run_->board().host_frame(sink->frames().front());
        sink->frames().pop_front();
        *last_progress = bench_->cycle();
      }
    }
  }

  const Options &options_;
  int argc_;
  char **argv_;
  Frames frames_;
  std::vector<Step> steps_;
  std::vector<int> packet_of_;
  std::set<unsigned> configured_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Bench> bench_;
  std::unique_ptr<CaseRun> run_;
  std::unique_ptr<kn::RefModel> dry_;
  unsigned dry_failures_ = 0;
};

// Translated sessions at line rate among untranslated sessions and background frames
bool sessions(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_sessions");
  if (!nat.load("nat_sessions", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(1.0);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// The model's own outcome of the full-bucket traffic: two failed pairs
void expect_full_bucket(NatCase &nat) {
  nat.check_translation(false);
  if (nat.model().counters()[kn::kCntPairFailed] != 2) {
    nat.fail("the model failed " + std::to_string(nat.model().counters()[kn::kCntPairFailed]) +
             " pairs, the traffic is built for 2");
  }
}

// The model's own outcome of the reuse traffic: the two SYNs leave with one tuple
void expect_reuse(NatCase &nat) {
  if (nat.check_translation(false) == 0) nat.fail("no translated output to check");
  std::vector<int> syns;
  for (const Step &step : nat.steps()) {
    if (step.reply_to >= 0 && std::find(syns.begin(), syns.end(), step.reply_to) == syns.end()) {
      syns.push_back(step.reply_to);
    }
  }
  const auto *first = syns.size() == 2 ? nat.mac_output(syns[0]) : nullptr;
  const auto *second = syns.size() == 2 ? nat.mac_output(syns[1]) : nullptr;
  if (!first || !second || endpoint(*first, true) != endpoint(*second, true)) {
    nat.fail("the model did not give the second connection the first one's translated tuple");
  }
}

// One bucket: a pair onto an original-direction entry and a pair into the full bucket fail
bool full_bucket(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_full_bucket");
  nat.item.bucket_log2 = 0;
  if (!nat.load("nat_full_bucket", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.5);
    expect_full_bucket(nat);
    nat.check_pairs(pair_failed, nat.pop_log(), {KN_EV_TABLE_FULL});
  };
  return nat.finish(summary);
}

// One bucket: two translated SYNs back to back, so that the second SYN's auto-insert can take
// its slot before the first SYN's pair, and the second connection's server answer
bool full_bucket_min(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_full_bucket_min");
  nat.item.bucket_log2 = 0;
  if (!nat.load("nat_full_bucket_min", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(1.0);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// Cache data rows of one SECDED-protected 64-byte line, data first in each 72-bit codeword
constexpr unsigned kCacheSets = 512;
constexpr unsigned kCacheWays = 8;
constexpr unsigned kCodeword = 72;
constexpr unsigned kStateCodeword = 6;

// The cache row that holds a flow's line, found by the key in its first 40 bytes, or -1
int cache_row(KnRamBackdoor &data, const kn::RefModel::Key &key, uint64_t hash) {
  const unsigned set = unsigned(hash & (kCacheSets - 1));
  for (unsigned way = 0; way < kCacheWays; way++) {
    const uint32_t row = set * kCacheWays + way;
    bool same = true;
    for (unsigned byte = 0; byte < key.size() && same; byte++) {
      unsigned value = 0;
      for (unsigned bit = 0; bit < 8; bit++) value |= unsigned(data.get(row, kCodeword * (byte / 8) + 8 * (byte % 8) + bit)) << bit;
      same = value == key[byte];
    }
    if (same) return int(row);
  }
  return -1;
}

// A translated connection whose reply entry, and then its original entry, take a double-bit
// error in their cache lines. The server's next frame finds the reply entry poisoned, and the
// client's SYN relearns the original entry with a pair that relearns the reply entry.
bool poisoned_reply(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_poisoned_reply");
  if (!nat.load("nat_poisoned_reply", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    const uint32_t uncorrected = nat.read(KN_COUNTER_REG(kn::kCntEccUncorrected));
    nat.send(0.5, 0);

    // Frames of the case: the first and second SYN, and the server frame of phase 1
    std::vector<int> syns;
    int lost = -1;
    for (const Step &step : nat.steps()) {
      if (step.reply_to >= 0 && std::find(syns.begin(), syns.end(), step.reply_to) == syns.end()) syns.push_back(step.reply_to);
      if (step.phase == 1 && lost < 0) lost = int(step.frame);
    }
    const kn::RefPacket *first = syns.empty() ? nullptr : nat.packet(syns[0]);
    if (!first || first->partner != kn::kPartnerPair || first->partner_failed || first->partner_entry < 0) {
      nat.fail("the first SYN made no pair in the model");
      return;
    }
    const kn::RefModel::Key reply_key = first->partner_key;
    const uint64_t reply_hash = first->partner_hash;
    const int reply_entry = first->partner_entry;
    const kn::RefModel::Key original_key = first->key;
    const uint64_t original_hash = first->hash;

    // Two bits of the state codeword of each line, the reply entry's first
    KnRamBackdoor data(nat.context(), KnRamBackdoor::find(nat.context(), "u_fsc.u_data"));
    auto poison = [&](const kn::RefModel::Key &key, uint64_t hash, const std::string &name) {
      const int row = cache_row(data, key, hash);
      if (row < 0) {
        nat.fail("the " + name + " is not in the cache, so its line cannot be poisoned");
        return false;
      }
      data.flip(uint32_t(row), kCodeword * kStateCodeword + 3);
      data.flip(uint32_t(row), kCodeword * kStateCodeword + 17);
      nat.model().poison(key, false);
      nat.note("two bits flipped in cache row " + std::to_string(row) + ", the " + name + "'s line");
      return true;
    };
    if (!poison(reply_key, reply_hash, "reply entry")) return;
    nat.send(0.5, 1);
    const kn::RefPacket *dropped = nat.packet(lost);
    if (!dropped || dropped->status != 5 || !dropped->outputs.empty()) {
      nat.fail("the model does not drop the server frame as POISONED");
    }
    if (!poison(original_key, original_hash, "original entry")) return;
    nat.send(0.5, 2);

    // The second SYN relearns its entry, and its pair relearns the reply entry in its slot
    const kn::RefPacket *second = syns.size() == 2 ? nat.packet(syns[1]) : nullptr;
    if (!second || second->status != 5 || (second->retire.done & 7) != KN_DISP_RELEARN ||
        second->partner != kn::kPartnerPair || second->partner_failed || second->partner_entry != reply_entry ||
        second->partner_key != reply_key) {
      nat.fail("the model does not relearn both entries with the second SYN");
    } else {
      nat.note("the second SYN relearned entry " + std::to_string(second->entry) + " and its pair entry " +
               std::to_string(reply_entry));
    }
    // The relearned connection keeps its translated tuple, so both SYNs leave with one tuple
    if (nat.check_translation(false) == 0) nat.fail("no translated output to check");
    const auto *before = nat.mac_output(syns[0]);
    const auto *after = syns.size() == 2 ? nat.mac_output(syns[1]) : nullptr;
    if (!before || !after || endpoint(*before, true) != endpoint(*after, true)) {
      nat.fail("the second SYN does not leave with the first one's translated tuple");
    }

    // Both errors counted and logged
    const uint32_t counted = nat.read(KN_COUNTER_REG(kn::kCntEccUncorrected)) - uncorrected;
    if (counted < 2) nat.fail("ECC_UNCORRECTED grew by " + std::to_string(counted) + " for two poisoned lines");
    nat.run().board().expect_counter(kn::kCntEccUncorrected, counted);
    const auto log = nat.pop_log();
    unsigned events = 0;
    for (const LogEntry &entry : log) events += entry.code() == KN_EV_ECC_UNCORR;
    if (events < 2) nat.fail(std::to_string(events) + " uncorrectable ECC events logged for two poisoned lines");
    nat.check_pairs(pair_failed, log, {KN_EV_ECC_UNCORR, KN_EV_POISON_WRITE});
  };
  return nat.finish(summary);
}

// The SYN of a session stream, its original key and, when its pair succeeded, its reply key
struct Connection {
  const kn::RefPacket *syn = nullptr;
  kn::RefModel::Key original{};
  kn::RefModel::Key reply{};
  bool paired = false;
};

Connection connection_of(NatCase &nat, const std::string &name, int syn_frame) {
  Connection connection;
  connection.syn = nat.packet(syn_frame);
  if (!connection.syn || connection.syn->entry < 0) {
    nat.fail(name + ": the SYN has no entry in the model");
    connection.syn = nullptr;
    return connection;
  }
  connection.original = connection.syn->key;
  connection.paired = connection.syn->partner == kn::kPartnerPair && !connection.syn->partner_failed;
  connection.reply = connection.syn->partner_key;
  return connection;
}

// A translated connection after its close: both entries are still there, in the closing class
void expect_closing(NatCase &nat, const std::string &name, const Connection &connection) {
  if (!connection.paired) {
    nat.fail(name + ": the SYN made no pair");
    return;
  }
  const int original = nat.entry_class(connection.original);
  const int reply = nat.entry_class(connection.reply);
  if (original != int(kAgeClosing) || reply != int(kAgeClosing)) {
    nat.fail(name + ": after the close the original entry's class is " + std::to_string(original) +
             " and the reply entry's " + std::to_string(reply) + " (-1 for none), both should be closing");
  }
}

// Connections closed by both FINs in either order, the outside host's first in three of them.
// Every frame of each connection is forwarded, including the last ACKs and a later ACK of the
// client. Every entry, the untranslated connection's too, stays in the closing class after its
// last ACK until a walk with a short closing timeout ages it out, and ACKs sent after that find
// no entry.
bool fin_outside_first(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_fin_outside_first");
  if (!nat.load("nat_fin_outside_first", summary)) return false;
  CaseRun &run = nat.start();
  nat.bench().mac_source().ns_per_cycle = kAgeNsPerCycle;
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.9, 0);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    const auto streams = nat.session_frames(0);
    nat.expect_forwarded(streams);

    // The last ACK of each connection retires in the closing class. Only the other side's last
    // ACK would delete an untranslated connection's entry, and an ordinary close has none.
    unsigned closing = 0;
    unsigned plain = 0;
    for (const auto &[stream, frames] : streams) {
      const std::string name = "session " + std::to_string(stream);
      const Connection connection = connection_of(nat, name, frames.front());
      if (!connection.syn) continue;
      const kn::RefPacket *last = nat.packet(frames.back());
      const bool translated = connection.syn->partner == kn::kPartnerPair;
      const uint32_t want = retire_with(KN_DISP_WRITE, kAgeClosing);
      if (!last || last->status != kStatusHit || (last->retire.done & kDoneKeep) != want) {
        nat.fail(name + ": the last frame does not retire with write in the closing class");
      }
      if (translated) {
        expect_closing(nat, name, connection);
        closing++;
      } else if (nat.entry_class(connection.original) != int(kAgeClosing)) {
        nat.fail(name + ": the untranslated connection's entry is not closing after its last ACK");
      } else {
        plain++;
      }
    }
    nat.note(std::to_string(closing) + " translated and " + std::to_string(plain) + " untranslated connections closing");

    // Age out the closing entries: none is left
    nat.age_closing(1);
    const auto left = kn::RefAging::live(nat.model());
    if (!left.empty()) nat.fail(std::to_string(left.size()) + " entries left after the closing entries aged out");
    if (nat.model().counters()[kn::kCntAged] != 2 * closing + plain) {
      nat.fail("the model aged " + std::to_string(nat.model().counters()[kn::kCntAged]) + " entries, " +
               std::to_string(2 * closing + plain) + " expected");
    }

    // ACKs after aging find no entry and are dropped
    nat.send(0.5, 2);
    unsigned dropped = 0;
    for (const auto &[stream, frames] : nat.session_frames(2)) {
      for (int frame : frames) {
        const kn::RefPacket *late = nat.packet(frame);
        if (!late || late->status != kStatusNotFound || !late->outputs.empty()) {
          nat.fail("session " + std::to_string(stream) + ": frame " + std::to_string(frame) +
                   " after aging is not dropped as NOT_FOUND");
        } else {
          dropped++;
        }
      }
    }
    nat.note(std::to_string(dropped) + " frames after aging dropped");
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// The first FIN of a stream's frames, its side given by its source
int first_fin(NatCase &nat, const std::vector<int> &frames) {
  for (int frame : frames) {
    const auto &bytes = nat.frames()[size_t(frame)];
    if (is_tcp4(bytes) && (bytes[kTcpHeader + 13] & kTcpFin)) return frame;
  }
  return -1;
}

// Half-closed connections: after one side's FIN the other side's data and the closer's ACKs of
// it are all forwarded and translated, and the closer's frames retire in the closing class. An
// RST of the server ends one of them, and the client's next ACK finds no entry.
bool half_close(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_half_close");
  if (!nat.load("nat_half_close", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.9);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    const auto streams = nat.session_frames(0);
    nat.expect_forwarded(streams);

    unsigned acks = 0;
    for (const auto &[stream, frames] : streams) {
      const std::string name = "session " + std::to_string(stream);
      const Connection connection = connection_of(nat, name, frames.front());
      const int fin = first_fin(nat, frames);
      if (!connection.syn || fin < 0) continue;
      const bool translated = connection.syn->partner == kn::kPartnerPair;

      // Frames of the closer after its FIN, up to the last one, keep its entry closing
      const auto closer = endpoint(nat.frames()[size_t(fin)], true);
      for (size_t i = size_t(std::find(frames.begin(), frames.end(), fin) - frames.begin()) + 1; i + 1 < frames.size(); i++) {
        if (endpoint(nat.frames()[size_t(frames[i])], true) != closer) continue;
        const kn::RefPacket *ack = nat.packet(frames[i]);
        if (!ack || ack->status != kStatusHit || (ack->retire.done & kDoneKeep) != retire_with(KN_DISP_WRITE, kAgeClosing)) {
          nat.fail(name + ": frame " + std::to_string(frames[i]) + " of the closing side does not retire in the closing class");
        }
        acks++;
      }
      // An RST deletes both entries of the closing connection at once
      const bool reset = std::any_of(frames.begin(), frames.end(), [&](int frame) {
        const auto &bytes = nat.frames()[size_t(frame)];
        return is_tcp4(bytes) && (bytes[kTcpHeader + 13] & kTcpRst);
      });
      if (reset) {
        if (nat.model().find_entry(connection.original) >= 0 ||
            (connection.paired && nat.model().find_entry(connection.reply) >= 0)) {
          nat.fail(name + ": an entry is left after the RST");
        }
      } else if (translated) {
        expect_closing(nat, name, connection);
      } else if (nat.entry_class(connection.original) != int(kAgeClosing)) {
        nat.fail(name + ": the untranslated connection's entry is not closing after its last ACK");
      }
    }
    nat.note(std::to_string(acks) + " frames of a half-closed side checked");
    if (acks == 0) nat.fail("no frame of a half-closed side to check");
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// FINs that cross: every frame is forwarded, and the client's SYN opens its closing connection
// again with the same translated tuple, replacing the reply entry in its slot
bool simultaneous_close(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_simultaneous_close");
  if (!nat.load("nat_simultaneous_close", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.9);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    const auto streams = nat.session_frames(0);
    nat.expect_forwarded(streams);

    unsigned reopened = 0;
    for (const auto &[stream, frames] : streams) {
      const std::string name = "session " + std::to_string(stream);
      std::vector<int> syns;
      for (const Step &step : nat.steps()) {
        if (step.stream == stream && step.reply_to >= 0 &&
            std::find(syns.begin(), syns.end(), step.reply_to) == syns.end()) {
          syns.push_back(step.reply_to);
        }
      }
      if (syns.empty()) syns.push_back(frames.front());
      for (int frame : frames) {
        const auto &bytes = nat.frames()[size_t(frame)];
        if (frame != syns.front() && is_tcp4(bytes) && bytes[kTcpHeader + 13] == kTcpSyn &&
            std::find(syns.begin(), syns.end(), frame) == syns.end()) {
          syns.push_back(frame);
        }
      }
      const Connection first = connection_of(nat, name, syns.front());
      const kn::RefPacket *again = syns.size() == 2 ? nat.packet(syns[1]) : nullptr;
      if (!first.syn || !again) {
        nat.fail(name + ": the traffic holds no second SYN");
        continue;
      }
      if (again->status != kStatusHit || again->entry != first.syn->entry || again->partner != kn::kPartnerPair ||
          again->partner_failed || again->partner_entry != first.syn->partner_entry || again->partner_key != first.reply) {
        nat.fail(name + ": the second SYN does not open the closing connection again in both of its entries");
        continue;
      }
      const auto *before = nat.mac_output(syns[0]);
      const auto *after = nat.mac_output(syns[1]);
      if (!before || !after || endpoint(*before, true) != endpoint(*after, true) ||
          endpoint(*before, false) != endpoint(*after, false)) {
        nat.fail(name + ": the second SYN does not leave with the first one's tuple");
        continue;
      }
      expect_closing(nat, name, first);
      reopened++;
    }
    nat.note(std::to_string(reopened) + " of " + std::to_string(streams.size()) + " connections opened again");
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// Untranslated connections whose FINs cross: both last ACKs are forwarded, the first one keeps
// the entry closing with its side marked, and the second one deletes it. An ordinary close
// leaves the entry closing, and the client's next SYN opens it again as a hit.
void expect_plain_close(NatCase &nat, const std::map<unsigned, std::vector<int>> &streams) {
  unsigned crossed = 0;
  unsigned reopened = 0;
  for (const auto &[stream, frames] : streams) {
    const std::string name = "session " + std::to_string(stream);
    const Connection connection = connection_of(nat, name, frames.front());
    if (!connection.syn || frames.size() < 2) continue;
    if (connection.syn->partner != kn::kPartnerNone) {
      nat.fail(name + ": the SYN of an untranslated connection made a partner command");
      continue;
    }
    const auto &last_bytes = nat.frames()[size_t(frames.back())];
    const bool reset = is_tcp4(last_bytes) && (last_bytes[kTcpHeader + 13] & kTcpRst);

    // The ordinary close: the client's SYN after it finds the closing entry
    if (reset) {
      int again = -1;
      for (size_t i = 1; i < frames.size(); i++) {
        const auto &bytes = nat.frames()[size_t(frames[i])];
        if (is_tcp4(bytes) && bytes[kTcpHeader + 13] == kTcpSyn) again = frames[i];
      }
      const kn::RefPacket *syn = again < 0 ? nullptr : nat.packet(again);
      if (!syn || syn->status != kStatusHit || syn->entry != connection.syn->entry) {
        nat.fail(name + ": the SYN after the close does not find the closing entry");
      } else {
        reopened++;
      }
      if (nat.model().find_entry(connection.original) >= 0) nat.fail(name + ": an entry is left after the RST");
      continue;
    }

    // The crossed close: the earlier last ACK keeps the entry, the later one deletes it
    const kn::RefPacket *first = nat.packet(frames[frames.size() - 2]);
    const kn::RefPacket *second = nat.packet(frames.back());
    if (!first || first->status != kStatusHit ||
        (first->retire.done & kDoneKeep) != retire_with(KN_DISP_WRITE, kAgeClosing)) {
      nat.fail(name + ": the first last ACK does not retire with write in the closing class");
    }
    if (!second || second->status != kStatusHit || (second->retire.done & 7u) != KN_DISP_DELETE) {
      nat.fail(name + ": the second last ACK does not find the entry and delete it");
    }
    if (nat.model().find_entry(connection.original) >= 0) nat.fail(name + ": the entry is left after both last ACKs");
    crossed++;
  }
  nat.note(std::to_string(crossed) + " crossed closes and " + std::to_string(reopened) + " reopened connections checked");
  if (crossed != 3 || reopened != 1) nat.fail("expected 3 crossed closes and 1 reopened connection");
}

bool simultaneous_close_plain(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_simultaneous_close_plain");
  if (!nat.load("nat_simultaneous_close_plain", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.9);
    const auto streams = nat.session_frames(0);
    nat.expect_forwarded(streams);
    expect_plain_close(nat, streams);
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// One bucket: the next connection takes the slot of one that ended by RST and is given the
// same translated tuple towards the same server
bool reuse(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_reuse");
  nat.item.bucket_log2 = 0;
  if (!nat.load("nat_reuse", summary)) return false;
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));
    nat.send(0.5);
    expect_reuse(nat);
    nat.check_pairs(pair_failed, nat.pop_log(), {});
  };
  return nat.finish(summary);
}

// Watchdog decisions from the instruction-set simulator: a packet is killed when the
// firewall runs more instructions on it than the limit
class WatchdogRule {
 public:
  bool load(const Options &options, std::string *error) {
    if (!kn::load_image(options.fw + "/firewall", &image_, error)) return false;
    imem_.load(image_.imem);
    return true;
  }

  // Run a packet, giving its instruction count and the count when it called the meter
  unsigned run(const kn::RefPacket &packet, unsigned limit, uint64_t *count, uint64_t *meter_at) {
    kn::Thread thread(&imem_);
    thread.load_dmem(image_.dmem);
    thread.set_watchdog(limit);
    *meter_at = 0;
    thread.set_meter_handler([&](const kn::MeterRequest &) {
      if (!*meter_at) *meter_at = thread.instructions();
      return 0u;
    });
    uint32_t bank[kn::kBankWords];
    std::copy(packet.bank, packet.bank + kn::kBankWords, bank);
    thread.dispatch(bank, image_.dispatch[packet.packet_class & 15]);
    *count = thread.run(nullptr);
    return thread.retire().fault;
  }

  unsigned operator()(const kn::RefPacket &packet) {
    uint64_t count = 0;
    uint64_t meter_at = 0;
    const unsigned fault = run(packet, limit, &count, &meter_at);
    if (fault != kn::kFaultNone) {
      kills++;
      if (meter_at) metered_kills++;
    }
    return fault;
  }

  unsigned limit = kWatchdogReset;
  unsigned kills = 0;
  unsigned metered_kills = 0;

 private:
  kn::Image image_;
  kn::Imem imem_;
};

// Choose the limit from a dry run of the traffic: every packet without a pair runs to done,
// and every one with a pair is killed before its meter call
bool choose_limit(NatCase &nat, WatchdogRule *rule, std::string *error) {
  kn::RefModel dry(kn::sys::case_config(nat.item, nat.frames()));
  dry.set_partner_commands(true);
  uint64_t time = 100000;
  for (const Step &step : nat.steps()) {
    dry.receive(nat.frames()[step.frame], kn::make_tuser(0, false, 0, time), false);
    time += 200;
  }
  uint64_t longest = 0;
  uint64_t earliest_meter = ~uint64_t{0};
  for (const auto &record : dry.packets()) {
    if (record.outcome != kn::Outcome::kFirmware) continue;
    uint64_t count = 0;
    uint64_t meter_at = 0;
    rule->run(record, kWatchdogReset, &count, &meter_at);
    if (record.partner == kn::kPartnerPair) earliest_meter = std::min(earliest_meter, meter_at ? meter_at : count);
    else longest = std::max(longest, count);
  }
  rule->limit = unsigned(longest);
  std::printf("  longest run without a pair %llu instructions, earliest meter call of one with a pair at %llu\n",
              static_cast<unsigned long long>(longest), static_cast<unsigned long long>(earliest_meter));
  if (earliest_meter <= longest + 2) {
    *error = "no watchdog limit kills the pairs before their meter call and spares the rest";
    return false;
  }
  return true;
}

bool watchdog(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_watchdog");
  if (!nat.load("nat_watchdog", summary)) return false;
  auto rule = std::make_shared<WatchdogRule>();
  std::string error;
  if (!rule->load(options, &error) || !choose_limit(nat, rule.get(), &error)) {
    std::printf("  FAIL %s\n", error.c_str());
    *summary = error;
    return false;
  }
  nat.item.watchdog = rule->limit;
  CaseRun &run = nat.start();
  nat.model().set_fault_rule([rule](const kn::RefPacket &packet) { return (*rule)(packet); });
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));

    // Killed SYNs make no pair, and their sessions never open
    nat.note("WATCHDOG is " + std::to_string(rule->limit));
    nat.send(0.9);
    nat.note(std::to_string(rule->kills) + " packets killed by the watchdog");
    if (rule->kills == 0) nat.fail("no packet was killed, so the case tests nothing");
    if (rule->metered_kills) {
      nat.fail(std::to_string(rule->metered_kills) + " killed packets metered first, which the model cannot charge");
    }

    // The same sessions again under the reset limit: their entries exist with zero state
    nat.write(KN_REG_WATCHDOG, kWatchdogReset);
    nat.model().set_fault_rule(nullptr);
    nat.send(0.9);
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    nat.check_pairs(pair_failed, nat.pop_log(), {KN_EV_THREAD_FAULT});
  };
  return nat.finish(summary);
}

// The imem words of the firewall that store bank word 22, which only a pair executes
std::vector<uint32_t> pair_store_words(const kn::Image &image) {
  std::vector<uint32_t> words;
  for (uint32_t i = 0; i < image.imem.size(); i++) {
    const uint32_t word = image.imem[i];
    const uint32_t offset = (word >> 25) << 5 | ((word >> 7) & 0x1f);
    if ((word & 0x7f) == 0x23 && ((word >> 12) & 7) == 2 && offset == 4 * 22) words.push_back(i);
  }
  return words;
}

constexpr unsigned kParityEngines = 4;

bool parity(const Options &options, int argc, char **argv, std::string *summary) {
  NatCase nat(options, argc, argv, "nat_parity");
  if (!nat.load("nat_parity", summary)) return false;
  kn::Image image;
  std::string error;
  const std::vector<uint32_t> words =
      kn::load_image(options.fw + "/firewall", &image, &error) ? pair_store_words(image) : std::vector<uint32_t>();
  if (words.empty()) {
    if (error.empty()) error = "no store of bank word 22 in the firewall image";
    std::printf("  FAIL %s\n", error.c_str());
    *summary = error;
    return false;
  }
  CaseRun &run = nat.start();
  run.after_traffic = [&](CaseRun &) {
    const uint32_t pair_failed = nat.read(KN_COUNTER_REG(kn::kCntPairFailed));

    // Flip the words in the first engines, so that the pairs that run there are reissued
    for (unsigned engine = 0; engine < kParityEngines; engine++) {
      const std::string path = "g_engine[" + std::to_string(engine) + "].u_eng.u_imem";
      KnRamBackdoor imem(nat.context(), KnRamBackdoor::find(nat.context(), path));
      for (uint32_t word : words) imem.set(word, 0, !imem.get(word, 0));
    }
    nat.note(std::to_string(words.size()) + " imem words flipped in engines 0 to 3");
    nat.send(0.9);

    const uint32_t failed = nat.read(KN_REG_ENG_FAILED);
    if (!failed || (failed >> kParityEngines)) nat.fail("ENG_FAILED is " + std::to_string(failed));
    const auto log = nat.pop_log();
    unsigned events = 0;
    for (const LogEntry &entry : log) events += entry.code() == KN_EV_PARITY;
    const uint32_t counted = nat.read(KN_COUNTER_REG(kn::kCntParity));
    if (events == 0 || counted != events) {
      nat.fail("PARITY is " + std::to_string(counted) + " with " + std::to_string(events) + " parity events logged");
    }
    nat.run().board().expect_counter(kn::kCntParity, counted);
    for (uint32_t i = 0; i < counted; i++) nat.model().count_event(kn::kCntParity);

    // Packets of a failed engine that had metered get their colors from the journal
    const uint32_t meter_ops = nat.read(KN_COUNTER_REG(kn::kCntMeterOps));
    const uint64_t charged = nat.model().counters()[kn::kCntMeterOps];
    const unsigned engines = unsigned(__builtin_popcount(failed));
    if (meter_ops < charged || meter_ops - charged > 4ull * engines) {
      nat.fail("METER_OPS is " + std::to_string(meter_ops) + " for " + std::to_string(charged) + " calls");
    }
    for (uint64_t i = charged; i < meter_ops; i++) nat.model().count_event(kn::kCntMeterOps);
    nat.note(std::to_string(__builtin_popcount(failed)) + " engines failed, " + std::to_string(counted) +
             " parity errors counted");
    if (nat.check_translation(true) == 0) nat.fail("no translated output to check");
    nat.check_pairs(pair_failed, log, {KN_EV_PARITY});
  };
  return nat.finish(summary);
}

// Result word bits and the done operand
constexpr uint32_t kResultMac = 1;
constexpr uint32_t kResultSrcAddr = 1u << 10;
constexpr uint32_t kResultDstAddr = 1u << 11;
constexpr uint32_t kResultSrcPort = 1u << 12;
constexpr uint32_t kResultDstPort = 1u << 13;

constexpr uint32_t done_operand(uint32_t disposition, uint32_t partner, uint32_t partner_class) {
  return disposition << KN_DONE_DISP_LSB | partner << KN_DONE_PARTNER_LSB | partner_class << KN_DONE_PARTNER_CLASS_LSB;
}

// Test firmware for the model's partner commands: one result word with the chosen edits,
// then done with the chosen operand
struct PartnerProgram {
  uint32_t result = 0;
  uint32_t address = 0;
  uint32_t ports = 0;
  uint32_t state = 0;
  uint32_t done = 0;
};

PartnerProgram partner_program;

extern "C" void partner_entry() {
  const PartnerProgram &program = partner_program;
  for (unsigned i = 0; i < 4; i++) kn_host_bank[22 + i] = program.state + i;
  kn_host_bank[8] = kn_host_bank[12] = program.address;
  kn_host_bank[16] = program.ports;
  if (program.result) kn_host_emit(program.result);
  kn_host_done(program.done);
}

const kn_entry_fn partner_entries[16] = {partner_entry, partner_entry, partner_entry, partner_entry,
                                         partner_entry, partner_entry, partner_entry, partner_entry,
                                         partner_entry, partner_entry, partner_entry, partner_entry,
                                         partner_entry, partner_entry, partner_entry, partner_entry};

// An untagged IPv4 TCP frame with good checksums
std::vector<uint8_t> tcp_frame(const std::vector<uint8_t> &source, const std::vector<uint8_t> &destination,
                               uint8_t flags) {
  std::vector<uint8_t> frame = lead_frame();
  frame[kIpHeader + 3] = 40;
  frame[kIpHeader + 9] = kProtoTcp;
  std::copy_n(source.begin(), 4, frame.begin() + kIpSource);
  std::copy_n(destination.begin(), 4, frame.begin() + kIpDestination);
  std::fill(frame.begin() + kTcpHeader, frame.end(), 0);
  std::copy_n(source.begin() + 4, 2, frame.begin() + kTcpHeader);
  std::copy_n(destination.begin() + 4, 2, frame.begin() + kTcpHeader + 2);
  frame[kTcpHeader + 12] = 0x50;
  frame[kTcpHeader + 13] = flags;
  frame[kTcpHeader + 15] = 0xff;
  fix_checksums(frame);
  return frame;
}

// The partner commands of the model on hand-made cases: insert, replace, a pair onto an
// original-direction entry, a pair without a result word, a pair into a full bucket, and
// unpairs with equal and differing reply markers
unsigned check_partner_model() {
  unsigned failures = 0;
  auto check = [&](bool ok, const std::string &what) {
    if (!ok) {
      failures++;
      std::printf("  FAIL partner model: %s\n", what.c_str());
    }
  };
  kn::RefConfig config = kn::sys::case_config(SysCase(), {});
  config.bucket_log2 = 0;
  config.partner_commands = true;
  config.entries = partner_entries;
  kn::RefModel model(config);
  uint64_t time = 100000;
  auto receive = [&](const std::vector<uint8_t> &frame, const PartnerProgram &program) -> const kn::RefPacket & {
    partner_program = program;
    time += 1000;
    return model.receive(frame, kn::make_tuser(0, false, 0, time), false);
  };
  auto entry_of = [&](const std::vector<uint8_t> &frame) {
    kn::RefModel::Key key{};
    uint64_t hash = 0;
    return model.key_of(frame, &key, &hash) ? model.find_entry(key) : -1;
  };
  auto line_of = [&](int entry) { return model.table().at(model.entry_address(uint32_t(entry))); };

  // Inside 10.9.0.1:1000 to 203.0.113.5:80, sent from 198.51.100.200:5000
  const std::vector<uint8_t> inside = {10, 9, 0, 1, 0x03, 0xe8};
  const std::vector<uint8_t> server = {203, 0, 113, 5, 0, 80};
  const std::vector<uint8_t> outside = {198, 51, 100, 200, 0x13, 0x88};
  const auto syn = tcp_frame(inside, server, 0x02);
  const auto reply = tcp_frame(server, outside, 0x12);
  PartnerProgram pair;
  pair.result = kResultMac | kResultSrcAddr | kResultSrcPort;
  pair.address = uint32_t(198) | 51u << 8 | 100u << 16 | 200u << 24;
  pair.ports = 5000;
  pair.state = 0x100;
  pair.done = done_operand(KN_DISP_INSERT, KN_PARTNER_PAIR, 4);

  // A pair inserts the reply entry with the reply marker, its class and its state words
  const kn::RefPacket &first = receive(syn, pair);
  const int reply_entry = entry_of(reply);
  check(first.partner == kn::kPartnerPair && !first.partner_failed && reply_entry >= 0, "pair did not insert");
  if (reply_entry >= 0) {
    const auto line = line_of(reply_entry);
    check(line[40] == (0x01 | kn::kHwReply | 4 << 2), "reply entry's hardware byte");
    check(line[48] == 0x00 && line[49] == 0x01 && line[52] == 0x01 && line[53] == 0x01, "reply entry's state words");
  }

  // A second pair replaces it without a new insert
  const uint64_t inserts = model.counters()[kn::kCntInserts];
  pair.state = 0x200;
  receive(syn, pair);
  check(model.counters()[kn::kCntInserts] == inserts && entry_of(reply) == reply_entry, "second pair inserted again");
  if (reply_entry >= 0) check(line_of(reply_entry)[49] == 0x02, "second pair did not replace the state");

  // The reply sees its entry as found, with the marker in bank word 26
  PartnerProgram plain;
  plain.result = kResultMac;
  plain.done = done_operand(KN_DISP_DISCARD, KN_PARTNER_NONE, 0);
  const kn::RefPacket &answer = receive(reply, plain);
  check(answer.status == 0 && (answer.bank[26] & kn::kHwReply) && ((answer.bank[26] >> 8) == uint32_t(reply_entry)),
        "reply not found with its marker and index");

  // A pair whose key belongs to an original-direction entry fails and counts
  PartnerProgram onto = pair;
  onto.result = kResultMac;
  const uint64_t failed = model.counters()[kn::kCntPairFailed];
  const kn::RefPacket &refused = receive(syn, onto);
  check(refused.partner_failed && model.counters()[kn::kCntPairFailed] == failed + 1, "pair onto an original succeeded");

  // A pair without a result word fails
  PartnerProgram silent = pair;
  silent.result = 0;
  check(receive(syn, silent).partner_failed, "pair without a result word succeeded");

  // An unpair from the reply entry of its own partner key changes nothing, and one from the
  // original deletes the reply entry
  PartnerProgram unpair = pair;
  unpair.done = done_operand(KN_DISP_DISCARD, KN_PARTNER_UNPAIR, 0);
  PartnerProgram back = unpair;
  back.result = kResultMac | kResultDstAddr | kResultDstPort;
  back.address = uint32_t(198) | 51u << 8 | 100u << 16 | 200u << 24;
  back.ports = uint32_t(5000) << 16;
  receive(reply, back);
  check(entry_of(reply) == reply_entry, "unpair with equal markers deleted the entry");
  const uint64_t deletes = model.counters()[kn::kCntDeletes];
  receive(syn, unpair);
  check(entry_of(reply) < 0 && model.counters()[kn::kCntDeletes] == deletes + 1, "unpair did not delete the reply entry");

  // Fill the one bucket with originals, then a pair finds it full
  for (unsigned host = 2; host < 20 && !model.counters()[kn::kCntTableFull]; host++) {
    PartnerProgram open;
    open.result = kResultMac;
    open.done = done_operand(KN_DISP_INSERT, KN_PARTNER_NONE, 0);
    receive(tcp_frame({10, 9, 0, uint8_t(host), 0x03, 0xe8}, server, 0x02), open);
  }
  const uint64_t full = model.counters()[kn::kCntTableFull];
  const kn::RefPacket &late = receive(syn, pair);
  check(late.partner_failed && model.counters()[kn::kCntTableFull] == full + 1, "pair into a full bucket");
  for (const auto &fault : model.check_invariants()) check(false, "model: " + fault);
  std::printf("  partner model: %u failures\n", failures);
  return failures;
}

// The scoreboard's slot choices on two translated SYNs of one bucket back to back: the second
// SYN's output with the port of the slot that the first SYN's pair took is accepted and kept,
// and one with a port that no slot order gives fails
unsigned check_slot_choices() {
  unsigned failures = 0;
  auto check = [&](bool ok, const std::string &what) {
    if (!ok) {
      failures++;
      std::printf("  FAIL slot choices: %s\n", what.c_str());
    }
  };
  const std::vector<uint8_t> first_client = {10, 4, 1, 4, 0xa0, 0x29};
  const std::vector<uint8_t> second_client = {10, 4, 2, 4, 0xa0, 0x2a};
  const std::vector<uint8_t> first_server = {203, 0, 113, 41, 0x0b, 0xb9};
  const std::vector<uint8_t> second_server = {203, 0, 113, 42, 0x0b, 0xba};
  for (unsigned port_low : {1u, 5u}) {
    kn::RefConfig config = kn::sys::case_config(SysCase(), {});
    config.app = kn::App::kFirewall;
    config.bucket_log2 = 0;
    config.partner_commands = true;
    kn::RefModel model(config);
    kn::sys::Scoreboard board;
    uint64_t time = 100000;
    for (const auto *client : {&first_client, &second_client}) {
      const auto &server = client == &first_client ? first_server : second_server;
      time += 300;
      board.expect(model.receive(tcp_frame(*client, server, 0x02), kn::make_tuser(0, false, 0, time), false), time);
    }
    const kn::RefPacket &first = model.packets()[0];
    const kn::RefPacket &second = model.packets()[1];
    check(first.entry == 0 && first.partner_entry == 1 && second.entry == 2 && model.slot_choices().size() == 1,
          "the model did not keep the second SYN's insert and the first SYN's pair as a choice");
    if (first.outputs.empty() || second.outputs.empty()) {
      check(false, "a SYN is not forwarded");
      continue;
    }

    // The second SYN leaves from port 0x8000 + port_low
    std::vector<uint8_t> seen = second.outputs[0].frame;
    seen[kTcpHeader + 1] = uint8_t(port_low);
    fix_checksums(seen);
    const kn::sys::SentFrame sent_first = {first.outputs[0].frame, first.outputs[0].tuser, 1, 2};
    const kn::sys::SentFrame sent_second = {seen, second.outputs[0].tuser, 3, 4};
    board.mac_frame(sent_first);
    board.mac_frame(sent_second);
    if (port_low == 1) {
      check(board.failures() == 0 && board.slot_choices_taken() == 1, "the other slot order was not accepted");
      check(model.packets()[1].entry == 1 && model.packets()[0].partner_entry == 2 && model.slot_choices().empty(),
            "the model did not keep the block's slot order");
    } else {
      check(board.failures() == 1 && board.slot_choices_taken() == 0, "a port that no slot order gives was accepted");
    }
  }
  std::printf("  slot choices: %u failures\n", failures);
  return failures;
}

// Instructions of the firewall's paths on the instruction-set simulator, one bank each, from
// a plain and a translated connection through the model, each with and without AF marking
bool report_paths(const Options &options) {
  WatchdogRule rule;
  std::string error;
  if (!rule.load(options, &error)) {
    std::printf("  FAIL %s\n", error.c_str());
    return false;
  }
  kn::RefConfig config = kn::sys::case_config(SysCase(), {});
  config.app = kn::App::kFirewall;
  config.partner_commands = true;
  kn::RefModel model(config);
  uint64_t time = 100000;
  bool ok = true;
  auto run = [&](const std::string &label, std::vector<uint8_t> frame, uint8_t tos) {
    frame[kIpHeader + 1] = tos;
    fix_checksums(frame);
    time += 1000;
    const kn::RefPacket &packet = model.receive(frame, kn::make_tuser(0, false, 0, time), false);
    uint64_t count = 0;
    uint64_t meter_at = 0;
    const unsigned fault = rule.run(packet, kWatchdogReset, &count, &meter_at);
    if (fault != kn::kFaultNone || packet.outcome != kn::Outcome::kFirmware) ok = false;
    std::printf("  firewall path %-32s %3llu instructions (status %u, %zu outputs)\n", label.c_str(),
                static_cast<unsigned long long>(count), packet.status, packet.outputs.size());
    return packet.outputs.empty() ? std::vector<uint8_t>() : packet.outputs[0].frame;
  };

  // One connection of each kind, opened, carrying data both ways, half closed by the client,
  // closed by both FINs and opened again
  const uint8_t kAf11 = 10 << 2;
  for (uint8_t tos : {uint8_t(0), kAf11}) {
    const std::string mark = tos ? ", AF" : "";
    const uint8_t host = tos ? 2 : 1;
    for (bool translated : {false, true}) {
      const std::vector<uint8_t> client = {10, host, 0, 5, 0x9c, 0x40};
      const std::vector<uint8_t> server = translated ? std::vector<uint8_t>{203, 0, 113, host, 0x03, 0xe8}
                                                     : std::vector<uint8_t>{10, 3, 0, host, 0x07, 0xd0};
      const std::string kind = std::string(translated ? "translated" : "plain") + mark;
      const auto syn = run(kind + " SYN", tcp_frame(client, server, 0x02), tos);
      const std::vector<uint8_t> outside = syn.empty() ? client : endpoint(syn, true);
      run(kind + " SYN-ACK", tcp_frame(server, outside, 0x12), tos);
      run(kind + " first ACK", tcp_frame(client, server, 0x10), tos);
      run(kind + " hit", tcp_frame(client, server, 0x18), tos);
      run(kind + " reply hit", tcp_frame(server, outside, 0x18), tos);
      run(kind + " FIN", tcp_frame(client, server, 0x11), tos);
      run(kind + " reply after FIN", tcp_frame(server, outside, 0x18), tos);
      run(kind + " ACK after FIN", tcp_frame(client, server, 0x10), tos);
      run(kind + " reply FIN", tcp_frame(server, outside, 0x11), tos);
      run(kind + " last ACK", tcp_frame(client, server, 0x10), tos);
      run(kind + " reply last ACK", tcp_frame(server, outside, 0x10), tos);
      run(kind + " SYN again", tcp_frame(client, server, 0x02), tos);
    }
  }
  return ok;
}

// The traffic of every case through the model alone, which needs no partner command in the
// block: the model's outputs must agree with the sessions, and each case's traffic must give
// the outcome it is built for
bool model_only(const Options &options, int argc, char **argv, std::string *summary) {
  unsigned failures = check_partner_model();
  failures += check_slot_choices();
  if (!report_paths(options)) failures++;
  unsigned checked = 0;
  for (const char *name : {"nat_sessions", "nat_full_bucket", "nat_reuse", "nat_watchdog", "nat_parity", "nat_half_close",
                           "nat_simultaneous_close", "nat_simultaneous_close_plain"}) {
    NatCase nat(options, argc, argv, name);
    const std::string traffic = name;
    if (traffic == "nat_full_bucket" || traffic == "nat_reuse") nat.item.bucket_log2 = 0;
    if (!nat.load(traffic, summary)) return false;
    if (traffic == "nat_watchdog") {
      WatchdogRule rule;
      std::string error;
      if (!rule.load(options, &error) || !choose_limit(nat, &rule, &error)) {
        std::printf("  FAIL %s\n", error.c_str());
        *summary = error;
        return false;
      }
      nat.dry_send([&rule](const kn::RefPacket &packet) { return rule(packet); });
      unsigned pairs = 0;
      for (const auto &record : nat.model().packets()) pairs += record.partner == kn::kPartnerPair;
      if (rule.kills == 0 || rule.metered_kills || pairs) {
        nat.fail(std::to_string(rule.kills) + " packets killed, " + std::to_string(rule.metered_kills) +
                 " of them after their meter call, and " + std::to_string(pairs) + " pairs made");
      }
    } else {
      nat.dry_send();
      if (traffic == "nat_full_bucket") expect_full_bucket(nat);
      else if (traffic == "nat_reuse") expect_reuse(nat);
      else checked += nat.check_translation(true);
      if (traffic == "nat_half_close" || traffic == "nat_simultaneous_close" || traffic == "nat_simultaneous_close_plain") {
        nat.expect_forwarded(nat.session_frames(0));
      }
      if (traffic == "nat_simultaneous_close_plain") expect_plain_close(nat, nat.session_frames(0));
    }
    failures += nat.dry_failures();
  }
  if (checked == 0) failures++;
  *summary = std::to_string(checked) + " translated outputs checked, " + std::to_string(failures) + " failures";
  std::printf("  %s\n", summary->c_str());
  return failures == 0;
}

const ExtraRunAdder adder({
    {"nat_model", false, model_only},
    {"nat_sessions", false, sessions},
    {"nat_full_bucket", false, full_bucket},
    {"nat_full_bucket_min", false, full_bucket_min},
    {"nat_poisoned_reply", false, poisoned_reply},
    {"nat_fin_outside_first", false, fin_outside_first},
    {"nat_half_close", false, half_close},
    {"nat_simultaneous_close", false, simultaneous_close},
    {"nat_simultaneous_close_plain", false, simultaneous_close_plain},
    {"nat_reuse", false, reuse},
    {"nat_watchdog", false, watchdog},
    {"nat_parity", false, parity},
});

}  // namespace
}  // namespace systb
}  // namespace kn
