// Lock handoff stress case with partner commands
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>

#include "kn_regs.h"
#include "kn_sys_bench.h"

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
constexpr uint8_t kProtoTcp = 6;

constexpr unsigned kDestMac = 1;
constexpr uint32_t kOkay = 0;
constexpr unsigned kMeterMask = 0x3fff;
constexpr uint64_t kGateLimit = 20000;
constexpr double kLoad = 0.4;

// One line of a step file: the frame, its stream, the frame whose outputs must all have left
// before it is sent, a wait after that, the frame whose first output addresses it, its phase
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

void fix_checksums(std::vector<uint8_t> &frame) {
  const size_t total = size_t(frame[kIpHeader + 2]) << 8 | frame[kIpHeader + 3];
  frame[kIpChecksum] = frame[kIpChecksum + 1] = 0;
  const uint16_t header = fold(ones(&frame[kIpHeader], 20));
  frame[kIpChecksum] = uint8_t(header >> 8);
  frame[kIpChecksum + 1] = uint8_t(header);
  const size_t segment = total - 20;
  frame[kTcpChecksum] = frame[kTcpChecksum + 1] = 0;
  const uint32_t sum = ones(&frame[kIpSource], 8) + kProtoTcp + uint32_t(segment);
  const uint16_t tcp = fold(ones(&frame[kTcpHeader], segment, sum));
  frame[kTcpChecksum] = uint8_t(tcp >> 8);
  frame[kTcpChecksum + 1] = uint8_t(tcp);
}

// Translated sessions whose server frames chase the pair and unpair commands of the frames
// before them. The streams go round-robin at 40% load, and a frame of one side waits only
// until the other side's previous frame has left the block. A burst of pairs beyond the four
// insert decisions in flight holds the dispatcher's retire queue, and receive then drops
// frames at line rate, so the sessions open one every five background frames.
class PairCase {
 public:
  PairCase(const Options &options, int argc, char **argv) : options_(options), argc_(argc), argv_(argv) {
    item_.name = "lock_pair_replies";
    item_.pcap = "lock_pair_replies.pcap";
    item_.app = kn::App::kFirewall;
    item_.meter = {8192, 3000, 6000, false};
    item_.bucket_log2 = 12;
    item_.load = kLoad;
  }

  bool run(std::string *summary) {
    std::string error;
    frames_ = read_frames(options_.cases + "/" + item_.pcap, &error);
    if (frames_.empty() || !read_steps(options_.cases + "/lock_pair_replies.steps", frames_.size(), &steps_, &error)) {
      if (error.empty()) error = item_.pcap + " holds no frames";
      std::printf("  FAIL %s\n", error.c_str());
      *summary = error;
      return false;
    }

    // The lead frame, which no step names, runs as the first phase
    context_ = make_context(argc_, argv_);
    bench_.reset(new Bench(context_.get()));
    run_.reset(new CaseRun(*bench_, options_, item_, Frames{frames_[0]}, true));
    run_->model().set_partner_commands(true);
    run_->after_traffic = [this](CaseRun &) {
      const uint32_t pair_failed = read(KN_COUNTER_REG(kn::kCntPairFailed));
      send();
      const uint32_t drops = read(KN_COUNTER_REG(kn::kCntRxDropNoCell));
      if (drops) fail("receive dropped " + std::to_string(drops) + " frames for lack of a cell, context or queue entry");
      check_pairs(pair_failed);
      report_replies();
    };
    const bool passed = run_->run(summary);
    run_.reset();
    bench_.reset();
    context_.reset();

    // Every transmitted checksum must be good, which the script confirms with tshark
    const std::string pcap = options_.out + "/" + item_.name + ".mac.pcap";
    if (std::system("command -v tshark > /dev/null") != 0) {
      std::printf("  FAIL tshark is not installed, so the checksums cannot be checked\n");
      *summary = "tshark missing";
      return false;
    }
    std::printf("  checking transmitted checksums with tshark\n");
    std::fflush(stdout);
    const std::string command = "sh dv/sys/check_checksums.sh " + pcap;
    if (std::system(command.c_str()) != 0) {
      std::printf("  FAIL tshark found bad checksums in %s or could not read it\n", pcap.c_str());
      *summary = "bad checksums in " + pcap;
      return false;
    }
    return passed;
  }

 private:
  kn::RefModel &model() { return run_->model(); }

  void fail(const std::string &text) { run_->fail(text); }

  void note(const std::string &text) {
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_->cycle()), text.c_str());
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    if (bench_->read(address, &value) != kOkay) fail("register read not answered OKAY");
    return value;
  }

  void write(uint32_t address, uint32_t value) {
    if (bench_->write(address, value) != kOkay) fail("register write not answered OKAY");
  }

  // Meters of every TCP frame, selected by its source port
  void configure_meters() {
    std::set<unsigned> indices;
    for (const auto &frame : frames_) {
      if (is_tcp4(frame)) indices.insert((unsigned(frame[kTcpHeader]) << 8 | frame[kTcpHeader + 1]) & kMeterMask);
    }
    for (unsigned index : indices) {
      write(KN_REG_MTR_INDEX, index);
      write(KN_REG_MTR_CIR, item_.meter.cir);
      write(KN_REG_MTR_CBS, item_.meter.cbs);
      write(KN_REG_MTR_EBS, item_.meter.ebs);
      write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_WRITE));
      if (!kn::sys::poll(*bench_, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
        fail("meter command " + std::to_string(index) + " stayed busy");
      }
      model().configure_meter(index, item_.meter);
    }
    note(std::to_string(indices.size()) + " meters configured");
  }

  // The model's MAC output of a frame, or null
  const std::vector<uint8_t> *mac_output(int frame) const {
    if (frame < 0 || packet_of_[size_t(frame)] < 0) return nullptr;
    const auto &packets = run_->model().packets();
    const size_t packet = size_t(packet_of_[size_t(frame)]);
    if (packet >= packets.size() || packets[packet].outputs.empty() || packets[packet].outputs[0].dest != kDestMac) {
      return nullptr;
    }
    return &packets[packet].outputs[0].frame;
  }

  // A server frame goes to the address and port that its session's SYN left with
  std::vector<uint8_t> build(const Step &step) {
    std::vector<uint8_t> frame = frames_[step.frame];
    const std::vector<uint8_t> *output = mac_output(step.reply_to);
    if (step.reply_to < 0 || !output || !is_tcp4(*output) || !is_tcp4(frame)) return frame;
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

  // Send every step round-robin over the streams. A step goes once its gate
  // frame's outputs have all left, counted in sequence order over both output streams.
  void send() {
    configure_meters();
    packet_of_.assign(frames_.size(), -1);
    const size_t base = model().packets().size();
    std::map<unsigned, std::vector<size_t>> streams;
    for (size_t i = 0; i < steps_.size(); i++) streams[steps_[i].stream].push_back(i);
    std::map<unsigned, size_t> next;
    std::vector<uint64_t> opened(steps_.size(), 0);
    std::vector<uint64_t> cumulative;
    uint64_t next_slot = bench_->cycle();
    uint64_t last_progress = bench_->cycle();
    size_t remaining = steps_.size();
    size_t pushed = 0;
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

      // A gate that the block leaves shut while idle is opened anyway, so a failing case
      // still sends all its traffic
      auto ready = [&](size_t index) {
        const Step &step = steps_[index];
        if (step.after < 0) return true;
        if (!opened[index]) {
          const int packet = packet_of_[size_t(step.after)];
          if (packet < 0 || size_t(packet) >= cumulative.size()) return false;
          if (seen < cumulative[size_t(packet)]) {
            if (bench_->cycle() - last_progress < kGateLimit || !bench_->mac_source().idle()) return false;
            fail("frame " + std::to_string(step.after) + " has not left the block " + std::to_string(kGateLimit) +
                 " cycles after the last output, so frame " + std::to_string(step.frame) + " is sent anyway");
            missing += cumulative[size_t(packet)] - seen;
            last_progress = bench_->cycle();
          }
          opened[index] = bench_->cycle();
          if (step.reply_to >= 0) gate_opened_[step.frame] = bench_->cycle();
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
            const std::vector<uint8_t> frame = build(step);
            packet_of_[step.frame] = int(base + pushed);
            if (step.reply_to >= 0) reply_sent_[step.frame] = bench_->cycle();
            pushed++;
            position++;
            remaining--;
            const double cycles = double(frame.size() + 24) * 0.08 / kLoad / kn::sys::kCycleNs;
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

  // PAIR_FAILED and the failed-pair log entries against the model
  void check_pairs(uint32_t before) {
    const uint32_t seen = read(KN_COUNTER_REG(kn::kCntPairFailed)) - before;
    const uint64_t want = model().counters()[kn::kCntPairFailed];
    if (seen != want) fail("PAIR_FAILED is " + std::to_string(seen) + ", expected " + std::to_string(want));
    std::multiset<std::pair<unsigned, unsigned>> expected;
    for (const auto &record : model().packets()) {
      if (record.partner_failed) expected.insert({record.seq, uint32_t(record.partner_hash) & (model().buckets() - 1)});
    }
    std::multiset<std::pair<unsigned, unsigned>> logged;
    const uint32_t count = read(KN_REG_LOG_COUNT);
    for (uint32_t i = 0; i < count; i++) {
      uint32_t word[4] = {};
      for (unsigned w = 0; w < 4; w++) word[w] = read(KN_LOG_DATA_REG(w));
      write(KN_REG_LOG_POP, 1);
      if ((word[0] & 0x1f) == KN_EV_PAIR_FAILED) {
        logged.insert({word[1] & 0x1ff, word[2]});
      } else {
        char text[96];
        std::snprintf(text, sizeof text, "unexpected log entry 0x%08x 0x%08x 0x%08x", word[0], word[1], word[2]);
        fail(text);
      }
    }
    if (logged != expected) {
      fail(std::to_string(logged.size()) + " failed pairs logged, " + std::to_string(expected.size()) + " expected");
    }
    note("PAIR_FAILED " + std::to_string(seen) + ", " + std::to_string(want) + " expected");
  }

  // How soon the server frames followed their gates, and how many found the pair's entry
  void report_replies() {
    unsigned prompt = 0;
    unsigned translated = 0;
    for (const auto &[frame, sent] : reply_sent_) {
      auto gate = gate_opened_.find(frame);
      if (gate != gate_opened_.end() && sent - gate->second <= 8) prompt++;
      const int packet = packet_of_[frame];
      if (packet >= 0 && model().packets()[size_t(packet)].status == 0) translated++;
    }
    note(std::to_string(reply_sent_.size()) + " server frames of translated sessions, " + std::to_string(prompt) +
         " sent within 8 cycles of their gate, " + std::to_string(translated) + " found their reply entry");
    if (translated == 0) fail("no server frame found its reply entry");
  }

  const Options &options_;
  int argc_;
  char **argv_;
  SysCase item_;
  Frames frames_;
  std::vector<Step> steps_;
  std::vector<int> packet_of_;
  std::map<unsigned, uint64_t> gate_opened_;
  std::map<unsigned, uint64_t> reply_sent_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Bench> bench_;
  std::unique_ptr<CaseRun> run_;
};

const ExtraRunAdder adder({
    {"lock_pair_replies", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       PairCase pair(options, argc, argv);
       return pair.run(summary);
     }},
});

}  // namespace
}  // namespace systb
}  // namespace kn
