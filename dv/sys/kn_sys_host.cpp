// System test cases of the host path and control
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "kn_bringup.h"
#include "kn_image.h"
#include "kn_regs.h"
#include "kn_sys_bench.h"
#include "kn_ucode.h"

namespace kn {
namespace systb {
namespace {

constexpr unsigned kOkay = 0;
constexpr unsigned kSlverr = 2;
constexpr uint64_t kDrainLimit = 400000;

// One model and scoreboard over the traffic between two table initializations
struct Phase {
  explicit Phase(const kn::RefConfig &config) : model(config) {}
  kn::RefModel model;
  kn::sys::Scoreboard board;
  std::array<uint32_t, kn::kCounters> start{};
};

// A case on its own bench: bring-up, traffic on both input streams, and the checks of a
// case run against the reference model
class HostCase : public OwnBenchCase {
 public:
  HostCase(VerilatedContext *context, const Options &options, const std::string &name)
      : OwnBenchCase(context, options, name) {}

  static kn::RefConfig table(kn::App app) {
    kn::RefConfig config;
    config.app = app;
    config.seed = kSeed;
    return config;
  }

  // Reset, then bring the block up as software would
  bool bring_up(const kn::RefConfig &config, uint32_t quarantine, bool reset = true) {
    kn::sys::DramConfig &dram = bench_.dram().config();
    dram.seed = kSeed ^ std::hash<std::string>()(name_);
    dram.entry_base = config.entry_base;
    dram.entry_bytes = (uint64_t(1) << config.bucket_log2) * 8 * 64;
    if (!pcaps_open_) {
      bench_.mac_sink().open_pcap(options_.out + "/" + name_ + ".mac.pcap");
      bench_.host_sink().open_pcap(options_.out + "/" + name_ + ".host.pcap");
      pcaps_open_ = true;
    }
    if (reset) bench_.reset(kResetCycles);
    kn::sys::BringUpConfig bring;
    std::string error;
    if (!kn::load_image(options_.fw + "/" + kn::app_name(config.app), &bring.image, &error)) {
      fail(error);
      return false;
    }
    image_ = bring.image;
    bring.table = config;
    bring.table_init = true;
    bring.quarantine = quarantine;
    if (!kn::sys::bring_up(bench_, bring, [&](const std::string &text) { note(text); }, &error)) {
      fail("bring-up: " + error);
      return false;
    }
    return true;
  }

  const kn::Image &image() const { return image_; }

  // Feed a phase's model in the order frames finish on the two input streams
  void begin(Phase &phase) {
    if (!kn::sys::read_counters(bench_, &phase.start)) fail("counters not readable");
    bench_.on_sent = [&phase](const SentFrame &sent, bool injected) {
      const kn::RefPacket &packet = phase.model.receive(sent.bytes, sent.tuser, injected);
      phase.board.expect(packet, sent.first_cycle);
    };
  }

  // Offer frames on one stream at a fraction of line rate from now on
  uint64_t offer(const std::vector<std::vector<uint8_t>> &frames, double load, bool injected,
                 uint64_t delay = 16) {
    const auto starts = kn::sys::pace(frames, load, bench_.cycle() + delay);
    auto &source = injected ? bench_.host_source() : bench_.mac_source();
    for (size_t i = 0; i < frames.size(); i++) source.push({frames[i], 0, false}, starts[i]);
    return starts.empty() ? bench_.cycle() : starts.back();
  }

  void collect(Phase &phase) {
    for (auto *sink : {&bench_.mac_sink(), &bench_.host_sink()}) {
      while (!sink->frames().empty()) {
        if (sink == &bench_.mac_sink()) phase.board.mac_frame(sink->frames().front());
        else phase.board.host_frame(sink->frames().front());
        sink->frames().pop_front();
        last_output_ = bench_.cycle();
      }
    }
  }

  // Run until both sources are idle and every predicted output is seen. With quiet_end set,
  // also stop once no output has come for that many cycles, because punts that the punt
  // queue dropped never arrive.
  void run(Phase &phase, uint64_t quiet_end = 0) {
    const uint64_t limit = bench_.cycle() + kDrainLimit;
    last_output_ = bench_.cycle();
    uint64_t next_report = bench_.cycle() + 20000;
    while (true) {
      bench_.tick();
      collect(phase);
      const bool idle = bench_.mac_source().idle() && bench_.host_source().idle();
      if (idle && phase.board.outstanding() == 0) break;
      if (idle && quiet_end && bench_.cycle() - last_output_ > quiet_end) break;
      if (idle && bench_.cycle() - last_output_ > kStallLimit) {
        fail("no output for " + std::to_string(kStallLimit) + " cycles with " +
             std::to_string(phase.board.outstanding()) + " outputs outstanding");
        break;
      }
      if (bench_.cycle() > limit) {
        fail("cycle watchdog in traffic");
        break;
      }
      if (bench_.cycle() >= next_report) {
        note(std::to_string(bench_.mac_source().frames_sent()) + " MAC and " +
             std::to_string(bench_.host_source().frames_sent()) + " injected frames sent");
        next_report += 20000;
      }
    }
  }

  // Let the block drain, then check everything a case run checks
  void finish(Phase &phase) {
    bench_.wait(2000);
    collect(phase);
    kn::sys::FinalState state;
    state.drained = kn::sys::poll(bench_, KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED),
                                  KN_BIT(KN_STATUS_DRAINED), 200, 50);
    for (unsigned i = 0; i < 20000 && !bench_.dram().idle(); i++) bench_.tick();
    std::array<uint32_t, kn::kCounters> end{};
    if (!kn::sys::read_counters(bench_, &end)) fail("counters not readable");
    for (unsigned n = 0; n < kn::kCounters; n++) state.counters[n] = end[n] - phase.start[n];
    bench_.read(KN_REG_LOG_COUNT, &state.log_count);
    state.dram_error_responses = bench_.dram().error_responses();
    phase.board.finish(phase.model, state);
    for (const auto &message : phase.board.messages()) fail(message);
    for (const auto &error : bench_.mac_sink().errors()) fail(error);
    for (const auto &error : bench_.host_sink().errors()) fail(error);
    for (const auto &error : bench_.dram().errors()) fail(error);
    for (const auto &error : bench_.reset_errors()) fail(error);
    if (bench_.rx_stalls()) {
      fail("receive stream backpressured for " + std::to_string(bench_.rx_stalls()) + " cycles");
    }
    for (const auto &fault : phase.model.check_invariants()) fail("model: " + fault);
    if (phase.model.uncertain_packets()) {
      fail(std::to_string(phase.model.uncertain_packets()) + " packets the model cannot decide");
    }
    auto mismatches = phase.model.compare_table([&](uint64_t address) {
      const kn::sys::LineBytes bytes = bench_.dram().read_line(address);
      kn::Line line;
      std::copy(bytes.begin(), bytes.end(), line.begin());
      return line;
    });
    for (const auto &mismatch : mismatches) fail("flow table: " + mismatch);
    note(std::to_string(phase.board.checks()) + " scoreboard checks, " +
         std::to_string(phase.board.mac_frames()) + " MAC and " +
         std::to_string(phase.board.host_frames()) + " host frames");
  }

  uint32_t read(uint32_t address) {
    uint32_t value = 0;
    const unsigned resp = bench_.read(address, &value);
    if (resp != kOkay) fail("read of " + hex(address) + " answered " + std::to_string(resp));
    return value;
  }

  void expect_read(uint32_t address, uint32_t want, const std::string &what) {
    const uint32_t value = read(address);
    if (value != want) fail(what + ": " + hex(address) + " reads " + hex(value) + ", expected " + hex(want));
  }

  void expect_write(uint32_t address, uint32_t data, unsigned want, const std::string &what) {
    const unsigned resp = bench_.write(address, data);
    if (resp != want) {
      fail(what + ": write of " + hex(address) + " answered " + std::to_string(resp) + ", expected " +
           std::to_string(want));
    }
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

  bool done(std::string *summary) {
    *summary = std::to_string(failures_) + " failures";
    std::printf("case %s: %s\n", name_.c_str(), failures_ ? "FAIL" : "pass");
    return failures_ == 0;
  }

 private:
  kn::Image image_;
  uint64_t last_output_ = 0;
  bool pcaps_open_ = false;
};

// Pop the error log, checking that every entry is a punt drop of the host path
unsigned pop_punt_drops(HostCase &run) {
  unsigned entries = 0;
  const uint32_t count = run.read(KN_REG_LOG_COUNT);
  for (uint32_t i = 0; i < count; i++) {
    const uint32_t word0 = run.read(KN_REG_LOG_DATA);
    const uint32_t length = run.read(KN_REG_LOG_DATA + 8);
    if ((word0 & 0x1f) != KN_EV_PUNT_DROP || ((word0 >> 8) & 0xf) != KN_UNIT_HIF) {
      run.fail("log entry " + std::to_string(i) + " word 0 is " + HostCase::hex(word0) +
               ", expected a punt drop of the host path");
    }
    if (length < 60 || length > 9216) run.fail("punt drop logged with length " + std::to_string(length));
    run.expect_write(KN_REG_LOG_POP, 0, kOkay, "LOG_POP");
    entries++;
  }
  return entries;
}

// A slow host fills the punt queue, so punts are dropped, counted and logged while forwarded
// frames are unaffected
bool punt_queue_full(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_punt_full");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto frames = run.frames("host_punts.pcap");
  if (!frames.empty() && run.bring_up(config, 0)) {
    run.bench().host_sink().set_backpressure(0.97, 0, 41);
    Phase phase(config);
    run.begin(phase);
    run.offer(frames, 0.6, false);
    run.run(phase, 5000);
    run.bench().host_sink().set_backpressure(0.0, 0, 41);
    run.bench().wait(4000);
    run.collect(phase);

    // Every drop is counted and logged while the log has room
    const uint32_t drops = run.read(KN_COUNTER_REG(KN_CNT_PUNT_DROPS)) - phase.start[KN_CNT_PUNT_DROPS];
    const uint32_t causes = run.read(KN_REG_IRQ_CAUSE);
    const unsigned logged = pop_punt_drops(run);
    run.note(std::to_string(drops) + " punts dropped, " + std::to_string(logged) + " logged");
    if (drops == 0) run.fail("the slow host caused no punt drop");
    if (logged != std::min<uint32_t>(drops, 32)) {
      run.fail(std::to_string(logged) + " log entries for " + std::to_string(drops) + " drops");
    }
    if (drops > 32 && !(causes & KN_BIT(KN_IRQ_LOG_OVERFLOW))) run.fail("log overflow cause not set");
    run.expect_write(KN_REG_IRQ_CAUSE, 0x7f, kOkay, "clear causes");
    run.finish(phase);
  }
  return run.done(summary);
}

// The MAC side at full line rate while the host holds the punt stream in long bursts
bool host_backpressure(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_backpressure_full_rate");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto frames = run.frames("host_full_rate.pcap");
  if (!frames.empty() && run.bring_up(config, 0)) {
    run.bench().host_sink().set_backpressure(0.01, 300, 43);
    Phase phase(config);
    run.begin(phase);
    const uint64_t first = run.bench().cycle() + 16;
    const uint64_t last = run.offer(frames, 1.0, false);
    run.run(phase, 5000);
    run.bench().host_sink().set_backpressure(0.0, 0, 43);
    run.bench().wait(4000);
    run.collect(phase);
    run.note("offered " + std::to_string(frames.size()) + " frames in " + std::to_string(last - first) +
             " cycles");
    pop_punt_drops(run);
    run.expect_write(KN_REG_IRQ_CAUSE, 0x7f, kOkay, "clear causes");
    run.finish(phase);
  }
  return run.done(summary);
}

// MAC and inject streams at the same time: MAC frames are forwarded, injected frames are
// punted back, so each output stream holds the frames of one input stream in order
bool inject_interleaved(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_inject_interleaved");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto mac = run.frames("host_mac_routed.pcap");
  const auto injected = run.frames("host_inject.pcap");
  if (!mac.empty() && !injected.empty() && run.bring_up(config, 0)) {
    Phase phase(config);
    run.begin(phase);
    run.offer(mac, 0.6, false);
    run.offer(injected, 0.3, true);
    run.run(phase);
    const uint32_t injects = run.read(KN_COUNTER_REG(KN_CNT_INJECT_FRAMES)) - phase.start[KN_CNT_INJECT_FRAMES];
    if (injects != injected.size()) {
      run.fail("INJECT_FRAMES is " + std::to_string(injects) + " for " + std::to_string(injected.size()) +
               " injected frames");
    }
    run.finish(phase);
  }
  return run.done(summary);
}

// MAC and injected frames that are both forwarded to the MAC. Which of two frames that end
// close together on the two streams gets the lower sequence number is not visible at the
// ports, so each output is matched by its tuser and bytes, and order is checked within each
// input stream. The forwarding application keeps no flow state, so the model's outputs do
// not depend on the order between the streams.
bool inject_to_mac(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_inject_to_mac");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto mac = run.frames("host_mac_routed.pcap");
  const auto injected = run.frames("host_inject_routed.pcap");
  if (mac.empty() || injected.empty() || !run.bring_up(config, 0)) return run.done(summary);
  Bench &bench = run.bench();

  // Outputs the model predicts, in the order of each input stream
  struct Pending {
    kn::RefOutput output;
    bool injected = false;
    uint64_t order = 0;
    bool matched = false;
  };
  std::vector<Pending> pending;
  uint64_t sent_order[2] = {0, 0};
  uint64_t seen_order[2] = {0, 0};
  kn::RefModel model(config);
  std::array<uint32_t, kn::kCounters> start{};
  if (!kn::sys::read_counters(bench, &start)) run.fail("counters not readable");
  bench.on_sent = [&](const SentFrame &sent, bool from_host) {
    const kn::RefPacket &packet = model.receive(sent.bytes, sent.tuser, from_host);
    for (const kn::RefOutput &output : packet.outputs) {
      if (output.dest == 1) pending.push_back({output, from_host, ++sent_order[from_host], false});
      else run.fail("model sends packet " + std::to_string(packet.index) + " elsewhere than the MAC");
    }
  };

  // Match each MAC output against the unmatched predictions
  uint64_t matched = 0;
  auto match = [&](const SentFrame &frame) {
    for (Pending &candidate : pending) {
      std::string why;
      if (candidate.matched || frame.tuser != candidate.output.tuser) continue;
      if (!kn::output_matches(candidate.output, frame.bytes, &why)) continue;
      candidate.matched = true;
      matched++;
      if (candidate.order <= seen_order[candidate.injected]) {
        run.fail(std::string(candidate.injected ? "injected" : "MAC") + " frame " +
                 std::to_string(candidate.order) + " left after a later frame of its stream");
      }
      seen_order[candidate.injected] = candidate.order;
      return;
    }
    run.fail("MAC output of " + std::to_string(frame.bytes.size()) + " bytes at cycle " +
             std::to_string(frame.first_cycle) + " matches no predicted output");
  };

  run.offer(mac, 0.5, false);
  run.offer(injected, 0.3, true);
  uint64_t last_output = bench.cycle();
  const uint64_t limit = bench.cycle() + kDrainLimit;
  while (bench.cycle() < limit) {
    bench.tick();
    while (!bench.mac_sink().frames().empty()) {
      match(bench.mac_sink().frames().front());
      bench.mac_sink().frames().pop_front();
      last_output = bench.cycle();
    }
    while (!bench.host_sink().frames().empty()) {
      run.fail("unexpected host output at cycle " + std::to_string(bench.cycle()));
      bench.host_sink().frames().pop_front();
    }
    const bool idle = bench.mac_source().idle() && bench.host_source().idle();
    if (idle && matched == pending.size()) break;
    if (idle && bench.cycle() - last_output > kStallLimit) break;
  }
  if (matched != pending.size()) {
    run.fail(std::to_string(pending.size() - matched) + " of " + std::to_string(pending.size()) +
             " predicted outputs missing");
  }
  run.note(std::to_string(matched) + " outputs matched, " + std::to_string(seen_order[0]) + " from the MAC and " +
           std::to_string(seen_order[1]) + " injected in order");

  // Counters that follow from the traffic, and the end state
  bench.wait(2000);
  if (!kn::sys::poll(bench, KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED), KN_BIT(KN_STATUS_DRAINED), 200, 50)) {
    run.fail("STATUS.DRAINED is clear at the end");
  }
  std::array<uint32_t, kn::kCounters> end{};
  if (!kn::sys::read_counters(bench, &end)) run.fail("counters not readable");
  for (unsigned n = 0; n < kn::kCounters; n++) {
    if (!kn::counter_exact(n)) continue;
    const uint32_t seen = end[n] - start[n];
    const uint32_t want = uint32_t(model.counters()[n]);
    if (seen != want) {
      run.fail(std::string("counter ") + kn::counter_name(n) + " is " + std::to_string(seen) + ", expected " +
               std::to_string(want));
    }
  }
  if (end[KN_CNT_TX_FRAMES] - start[KN_CNT_TX_FRAMES] != matched) run.fail("TX_FRAMES differs from the outputs");
  if (end[KN_CNT_RX_DROP_NO_CELL] != start[KN_CNT_RX_DROP_NO_CELL]) run.fail("frames dropped as NO_CELL");
  run.expect_read(KN_REG_LOG_COUNT, 0, "error log empty");
  for (const auto &error : bench.mac_sink().errors()) run.fail(error);
  for (const auto &error : bench.dram().errors()) run.fail(error);
  if (bench.rx_stalls()) run.fail("receive stream backpressured");
  for (const auto &fault : model.check_invariants()) run.fail("model: " + fault);
  if (model.uncertain_packets()) run.fail(std::to_string(model.uncertain_packets()) + " packets undecided");
  return run.done(summary);
}

// Malformed, truncated, runt and oversize frames from the host alone
bool inject_malformed(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_inject_malformed");
  kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  config.malformed_actions = kn::sys::malformed_action(1, 3) | kn::sys::malformed_action(2, 2) |
                             kn::sys::malformed_action(4, 3) | kn::sys::malformed_action(5, 1) |
                             kn::sys::malformed_action(6, 2) | kn::sys::malformed_action(7, 3) |
                             kn::sys::malformed_action(9, 2) | kn::sys::malformed_action(14, 3) |
                             kn::sys::malformed_action(19, 1);
  const auto frames = run.frames("malformed.pcap");
  if (!frames.empty() && run.bring_up(config, 0)) {
    Phase phase(config);
    run.begin(phase);
    run.offer(frames, 0.3, true);
    run.run(phase);
    run.finish(phase);
  }
  return run.done(summary);
}

// Loads refused while an engine is in service or receive is enabled, a reload of a
// quarantined engine, and traffic on that engine alone afterwards
bool engine_reload(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_engine_reload");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto frames = run.frames("host_mac_routed.pcap");
  constexpr unsigned kEngine = 3;
  constexpr unsigned kThread = 1;
  if (!frames.empty() && run.bring_up(config, 0)) {
    const kn::Image &image = run.image();
    Phase phase(config);
    run.begin(phase);
    run.offer(frames, 0.5, false);
    run.run(phase);

    // Refused while the engine is in service or receive is enabled
    const uint32_t imem_word = KN_IMEM_ADDR(kEngine, 4);
    const uint32_t dmem_word = KN_DMEM_ADDR(kEngine, kThread, 8);
    const uint32_t dmem_before = run.read(dmem_word);
    run.expect_write(imem_word, 0xDEADBEEF, kSlverr, "imem write to an engine in service");
    run.expect_write(KN_WIN_IMEM_ALL + 4, 0xDEADBEEF, kSlverr, "imem broadcast while engines serve");
    run.expect_write(dmem_word, 0xDEADBEEF, kSlverr, "dmem write to an engine in service");
    run.expect_write(KN_WIN_DMEM_ALL + 8, 0xDEADBEEF, kSlverr, "dmem broadcast while engines serve");
    run.expect_write(KN_UCODE_ADDR(2), 0xDEADBEEF, kSlverr, "microcode write while receive is enabled");
    run.expect_read(imem_word, image.imem.size() > 1 ? image.imem[1] : 0, "imem unchanged after refusal");
    run.expect_read(dmem_word, dmem_before, "dmem unchanged after refusal");
    run.expect_read(KN_UCODE_ADDR(2), KN_UC_PROGRAM_LEN > 2 ? kn_ucode_program[2] : 0,
                    "microcode unchanged after refusal");

    // Quarantine the engine, spoil and reload its imem, and read every word back
    run.expect_write(KN_REG_QUARANTINE, KN_BIT(kEngine), kOkay, "quarantine one engine");
    run.expect_write(imem_word, 0x0000006F, kOkay, "imem write to a quarantined engine");
    run.expect_read(imem_word, 0x0000006F, "imem write read back");
    unsigned mismatches = 0;
    for (size_t i = 0; i < image.imem.size(); i++) {
      run.expect_write(KN_IMEM_ADDR(kEngine, 4 * uint32_t(i)), image.imem[i], kOkay, "imem reload");
    }
    for (size_t i = 0; i < image.imem.size(); i++) {
      uint32_t value = 0;
      run.bench().read(KN_IMEM_ADDR(kEngine, 4 * uint32_t(i)), &value);
      if (value != image.imem[i] && mismatches++ < 4) {
        run.fail("imem word " + std::to_string(i) + " reads " + HostCase::hex(value) + " after reload");
      }
    }
    for (unsigned thread = 0; thread < KN_THREADS_PER_ENG; thread++) {
      for (size_t i = 0; i < image.dmem.size(); i++) {
        const uint32_t address = KN_DMEM_ADDR(kEngine, thread, 4 * uint32_t(i));
        run.expect_write(address, image.dmem[i], kOkay, "dmem reload");
      }
      if (!image.dmem.empty()) {
        run.expect_read(KN_DMEM_ADDR(kEngine, thread, 0), image.dmem[0], "dmem reload read back");
      }
    }
    run.note("engine " + std::to_string(kEngine) + " reloaded with " + std::to_string(image.imem.size()) +
             " imem words");

    // Reload the microcode with receive disabled
    run.expect_write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT), kOkay, "disable receive");
    run.expect_write(KN_UCODE_ADDR(2), 0x12345678, kOkay, "microcode write with receive disabled");
    run.expect_read(KN_UCODE_ADDR(2), 0x12345678, "microcode write read back");
    for (unsigned i = 0; i < KN_UCODE_WORDS; i++) {
      run.expect_write(KN_UCODE_ADDR(i), i < KN_UC_PROGRAM_LEN ? kn_ucode_program[i] : 0, kOkay,
                       "microcode reload");
    }
    for (unsigned i = 0; i < KN_UC_PROGRAM_LEN; i++) {
      run.expect_read(KN_UCODE_ADDR(i), kn_ucode_program[i], "microcode read back");
    }

    // Only the reloaded engine serves the second pass
    run.expect_write(KN_REG_QUARANTINE, 0xFFFFu & ~KN_BIT(kEngine), kOkay, "every other engine out");
    run.expect_read(KN_REG_QUARANTINE, 0xFFFFu & ~KN_BIT(kEngine), "QUARANTINE");
    run.expect_write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT) | KN_BIT(KN_CTRL_RX_ENABLE), kOkay,
                     "enable receive");
    run.offer(frames, 0.1, false);
    run.run(phase);
    run.expect_read(KN_REG_ENG_FAILED, 0, "no engine failed");
    run.finish(phase);
  }
  return run.done(summary);
}

// Table initialization refused while receive is on and while packets are in flight, then run
// to the end, with buckets and meters cleared and the traffic of a fresh table after it
bool table_init(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_table_init");
  const kn::RefConfig config = HostCase::table(kn::App::kFirewall);
  const auto frames = run.frames("fw_tcp.pcap");
  constexpr unsigned kMeter = 77;
  if (!frames.empty() && run.bring_up(config, 0)) {
    Bench &bench = run.bench();
    Phase first(config);
    run.begin(first);
    run.offer(frames, 0.5, false);
    run.run(first);

    // A configured meter, to see it return to the reset configuration
    run.expect_write(KN_REG_MTR_INDEX, kMeter, kOkay, "MTR_INDEX");
    run.expect_write(KN_REG_MTR_CIR, 4096, kOkay, "MTR_CIR");
    run.expect_write(KN_REG_MTR_CBS, 3000, kOkay, "MTR_CBS");
    run.expect_write(KN_REG_MTR_EBS, 5000, kOkay, "MTR_EBS");
    run.expect_write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_WRITE), kOkay, "configure meter");
    if (!kn::sys::poll(bench, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
      run.fail("meter configure stayed busy");
    }
    kn::sys::MeterReadback meter;
    if (!kn::sys::read_meter(bench, kMeter, &meter) || meter.tc != (3000ull << 16)) {
      run.fail("configured meter reads Tc " + HostCase::hex(meter.tc));
    }

    // Ignored while receive is enabled
    run.expect_write(KN_REG_IRQ_CAUSE, 0x7f, kOkay, "clear causes");
    const uint32_t enabled = KN_BIT(KN_CTRL_RX_ENABLE) | KN_BIT(KN_CTRL_AUTO_INSERT);
    run.expect_write(KN_REG_CTRL, enabled | KN_BIT(KN_CTRL_TABLE_INIT), kOkay, "TABLE_INIT with receive on");
    for (unsigned i = 0; i < 20; i++) {
      if (run.read(KN_REG_STATUS) & KN_BIT(KN_STATUS_TABLE_INIT_BUSY)) {
        run.fail("table initialization started with receive enabled");
        break;
      }
      bench.wait(50);
    }

    // Ignored while packets are in flight: offer a burst, let it arrive, switch receive off
    run.offer(frames, 0.8, false, 8);
    while (!bench.mac_source().idle()) {
      bench.tick();
      run.collect(first);
    }
    run.expect_write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT), kOkay, "disable receive");
    const uint32_t status = run.read(KN_REG_STATUS);
    if (status & KN_BIT(KN_STATUS_DRAINED)) {
      run.fail("STATUS.DRAINED set with packets in flight, the refusal is not exercised");
    }
    run.expect_write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT) | KN_BIT(KN_CTRL_TABLE_INIT), kOkay,
                     "TABLE_INIT while packets are in flight");
    bool started = false;
    for (unsigned i = 0; i < 40; i++) {
      started = started || (run.read(KN_REG_STATUS) & KN_BIT(KN_STATUS_TABLE_INIT_BUSY));
      bench.wait(20);
      run.collect(first);
    }
    run.run(first);
    if (started) run.fail("table initialization started with packets in flight");
    if (run.read(KN_REG_IRQ_CAUSE) & KN_BIT(KN_IRQ_TABLE_INIT_DONE)) run.fail("cause 5 set by a refused start");
    run.finish(first);

    // Accepted once drained with receive off
    run.expect_write(KN_REG_CTRL, KN_BIT(KN_CTRL_AUTO_INSERT) | KN_BIT(KN_CTRL_TABLE_INIT), kOkay,
                     "TABLE_INIT when drained");
    if (!kn::sys::poll(bench, KN_REG_STATUS, KN_BIT(KN_STATUS_TABLE_INIT_BUSY), 0, 100000, 64)) {
      run.fail("table initialization did not finish");
    }
    if (!(run.read(KN_REG_IRQ_CAUSE) & KN_BIT(KN_IRQ_TABLE_INIT_DONE))) run.fail("cause 5 not set at the end");
    run.note("table initialized");

    // Every bucket reads as zero in DRAM
    const kn::RefModel fresh_table(config);
    unsigned dirty = 0;
    for (uint32_t bucket = 0; bucket < fresh_table.buckets(); bucket++) {
      const kn::sys::LineBytes line = bench.dram().read_line(fresh_table.bucket_address(bucket));
      const bool clear = std::all_of(line.begin(), line.end(), [](uint8_t byte) { return byte == 0; });
      if (!clear && dirty++ < 4) run.fail("bucket " + std::to_string(bucket) + " not cleared");
    }

    // Meters in the reset configuration: no tokens and no last update
    const unsigned meters[] = {0, 1, kMeter, 8191, 16383};
    for (unsigned index : meters) {
      if (!kn::sys::read_meter(bench, index, &meter)) {
        run.fail("meter " + std::to_string(index) + " not readable");
      } else if (meter.tc || meter.te || meter.last) {
        run.fail("meter " + std::to_string(index) + " not cleared: Tc " + HostCase::hex(meter.tc) + " Te " +
                 HostCase::hex(meter.te) + " last " + HostCase::hex(meter.last));
      }
    }

    // The same traffic again behaves as on a fresh table
    run.expect_write(KN_REG_IRQ_CAUSE, 0x7f, kOkay, "clear causes");
    run.expect_write(KN_REG_CTRL, enabled, kOkay, "enable receive");
    Phase second(config);
    run.begin(second);
    run.offer(frames, 0.5, false);
    run.run(second);
    run.finish(second);
  }
  return run.done(summary);
}

// Reset in mid-traffic on both input streams, then a transfer offered on every port in the
// first cycle after reset ends
bool reset_ports(const Options &options, int argc, char **argv, std::string *summary) {
  auto context = make_context(argc, argv);
  HostCase run(context.get(), options, "host_reset_ports");
  const kn::RefConfig config = HostCase::table(kn::App::kIpv4Forward);
  const auto mac = run.frames("host_mac_routed.pcap");
  const auto injected = run.frames("host_inject.pcap");
  if (!mac.empty() && !injected.empty() && run.bring_up(config, 0)) {
    Bench &bench = run.bench();
    run.offer(mac, 0.8, false);
    run.offer(injected, 0.3, true);
    bench.wait(1500);
    run.note("reset with " + std::to_string(bench.mac_source().frames_sent()) + " MAC and " +
             std::to_string(bench.host_source().frames_sent()) + " injected frames sent");
    bench.assert_reset();
    bench.wait(kResetCycles);

    // Offer a frame on each stream and a read on the slave in the first cycle after rst_n rises
    bench.release_reset();
    const uint64_t released = bench.cycle();
    bench.mac_source().push({mac[0], 0, false}, released);
    bench.host_source().push({injected[0], 0, false}, released);
    bench.start_read(KN_REG_ID);
    bench.top().eval();
    unsigned early = 0;
    if (bench.top().s_axil_arready || bench.top().s_mac_tready || bench.top().s_host_tready) early++;
    uint64_t axil_ready = 0;
    uint64_t mac_ready = 0;
    uint64_t host_ready = 0;
    bench.on_tick = [&]() {
      Vkn_top &top = bench.top();
      top.eval();
      const uint64_t cycle = bench.cycle();
      const bool axil = top.s_axil_arready || top.s_axil_awready || top.s_axil_wready;
      if (axil && !axil_ready) axil_ready = cycle;
      if (top.s_mac_tready && !mac_ready) mac_ready = cycle;
      if (top.s_host_tready && !host_ready) host_ready = cycle;

      // The synchronizer releases the logic after the second rising edge, so the third edge
      // is the first that may take a transfer
      if (cycle < released + 2 && (axil || top.s_mac_tready || top.s_host_tready)) early++;
    };
    for (unsigned i = 0; i < 50 && bench.axil_busy(); i++) bench.tick();
    if (bench.axil_busy() || bench.axil_data() != KN_ID_VALUE) run.fail("ID read offered as reset ended");
    run.note("slave ready " + std::to_string(axil_ready - released) + " cycles after rst_n rose");
    if (axil_ready != released + 2) run.fail("slave not ready in the first cycle after the logic left reset");
    if (early) run.fail("a port was ready while the logic was still in reset");

    // The two frames wait for initialization and are dropped, because receive is disabled
    for (unsigned i = 0; i < 6000 && !(bench.mac_source().idle() && bench.host_source().idle()); i++) {
      bench.tick();
    }
    bench.on_tick = nullptr;
    if (!bench.mac_source().idle() || !bench.host_source().idle()) run.fail("frames offered after reset not taken");
    run.note("streams ready " + std::to_string(mac_ready - released) + " and " +
             std::to_string(host_ready - released) + " cycles after rst_n rose");
    bench.wait(100);
    if (!kn::sys::poll(bench, KN_REG_STATUS, KN_BIT(KN_STATUS_INIT_DONE), KN_BIT(KN_STATUS_INIT_DONE), 10, 8)) {
      run.fail("INIT_DONE not set once the streams are ready");
    }
    run.expect_read(KN_COUNTER_REG(KN_CNT_RX_DROP_DISABLED), 2, "both frames dropped as disabled");
    run.expect_read(KN_REG_CTRL, 0, "CTRL after reset");
    run.expect_read(KN_REG_QUARANTINE, KN_QUARANTINE_RESET, "QUARANTINE after reset");
    bench.mac_sink().frames().clear();
    bench.host_sink().frames().clear();

    // Bring the block up again without another reset and run both streams against a new model
    if (run.bring_up(config, 0, false)) {
      Phase phase(config);
      run.begin(phase);
      run.offer(mac, 0.6, false);
      run.offer(injected, 0.3, true);
      run.run(phase);
      run.finish(phase);
    }
  }
  return run.done(summary);
}

const ExtraRunAdder host_runs({
    {"host_punt_full", false, punt_queue_full},
    {"host_backpressure_full_rate", false, host_backpressure},
    {"host_inject_interleaved", false, inject_interleaved},
    {"host_inject_to_mac", false, inject_to_mac},
    {"host_inject_malformed", false, inject_malformed},
    {"host_engine_reload", false, engine_reload},
    {"host_table_init", false, table_init},
    {"host_reset_ports", false, reset_ports},
});

}  // namespace
}  // namespace systb
}  // namespace kn
