// System testbench: case run and case registry
#include "kn_sys_bench.h"

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstring>
#include <set>

#include "kn_bringup.h"
#include "kn_image.h"
#include "kn_pcap.h"
#include "kn_sys_perf.h"

namespace kn {
namespace systb {

const uint64_t *running_cycle = nullptr;

void report_stop() {
  if (running_cycle) std::printf("  simulation stopped at cycle %llu\n", static_cast<unsigned long long>(*running_cycle));
  std::fflush(stdout);
}

std::vector<ExtraRun> &extra_runs() {
  static std::vector<ExtraRun> runs;
  return runs;
}

std::vector<std::vector<uint8_t>> read_frames(const std::string &path, std::string *error) {
  std::vector<kn::PcapRecord> records;
  std::vector<std::vector<uint8_t>> frames;
  if (!kn::read_pcap(path, records, *error)) return frames;
  for (auto &record : records) frames.push_back(std::move(record.data));
  return frames;
}

OwnBenchCase::OwnBenchCase(VerilatedContext *context, const Options &options, const std::string &name)
    : options_(options), name_(name), bench_(context) {
  std::printf("case %s\n", name.c_str());
}

void OwnBenchCase::fail(const std::string &text) {
  failures_++;
  if (failures_ <= options_.print_limit) std::printf("  FAIL %s\n", text.c_str());
}

void OwnBenchCase::note(const std::string &text) {
  std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_.cycle()), text.c_str());
}

std::vector<std::vector<uint8_t>> OwnBenchCase::frames(const std::string &pcap) {
  std::string error;
  auto loaded = read_frames(options_.cases + "/" + pcap, &error);
  if (loaded.empty()) fail("no frames in " + pcap + " " + error);
  return loaded;
}

// Offered load from the command line, to find where a target stops holding
SysCase load_override(SysCase item, const Options &options) {
  if (options.load > 0.0) item.load = options.load;
  return item;
}

bool CaseRun::bring_up(const std::vector<std::vector<uint8_t>> &frames) {
  // Meters that the traffic will use, from a dry run of the model (the firewall meters every
  // packet it forwards, for its DiffServ marking)
  if (item_.app == kn::App::kSrtcm || item_.app == kn::App::kFirewall) {
    kn::RefModel dry(model_.config());
    const uint32_t preload_state[4] = {2, 0, 0, 0};
    for (const auto &frame : frames) {
      if (item_.preload) dry.preload(frame, preload_state, 2);
    }
    for (const auto &frame : frames) dry.receive(frame, 0, false);
    for (unsigned index : dry.meters_used()) {
      meters_.push_back({index, item_.meter});
      model_.configure_meter(index, item_.meter);
    }
  }

  // DRAM behaviour for the case
  kn::sys::DramConfig &dram = bench_.dram().config();
  dram.jitter = item_.dram_jitter;
  dram.ar_stall = dram.aw_stall = dram.w_stall = item_.dram_stall;
  dram.seed = kSeed ^ std::hash<std::string>()(item_.name);
  dram.entry_base = model_.config().entry_base;
  dram.entry_bytes = uint64_t(model_.buckets()) * 8 * 64;
  dram.read_errors.clear();
  for (uint64_t line : model_.config().read_error_lines) dram.read_errors[line] = kn::sys::kRespSlverr;
  bench_.mac_sink().set_backpressure(item_.mac_stall, item_.mac_burst, 3);
  bench_.host_sink().set_backpressure(item_.host_stall, 0, 4);
  bench_.mac_sink().open_pcap(options_.out + "/" + item_.name + ".mac.pcap");
  bench_.host_sink().open_pcap(options_.out + "/" + item_.name + ".host.pcap");

  // Reset, then bring the block up as software would
  if (reset_first_) bench_.reset(kResetCycles);
  kn::sys::BringUpConfig config;
  std::string error;
  if (!kn::load_image(options_.fw + "/" + kn::app_name(item_.app), &config.image, &error)) {
    fail(error);
    return false;
  }
  config.table = model_.config();
  config.meters = meters_;
  config.table_init = model_.buckets() <= 4096;
  config.watchdog = item_.watchdog;
  auto progress = [&](const std::string &text) {
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(bench_.cycle()), text.c_str());
  };
  if (!kn::sys::bring_up(bench_, config, progress, &error)) {
    fail("bring-up: " + error);
    return false;
  }

  // Flows written into DRAM by software before traffic
  if (item_.preload) {
    const uint32_t state[4] = {2, 0, 0, 0};
    unsigned placed = 0;
    for (const auto &frame : frames) placed += model_.preload(frame, state, 2);
    for (const auto &[address, line] : model_.table()) {
      kn::sys::LineBytes bytes;
      std::copy(line.begin(), line.end(), bytes.begin());
      bench_.dram().write_line(address, bytes);
    }
    progress("preloaded " + std::to_string(placed) + " flows into DRAM");
  }
  if (!kn::sys::read_counters(bench_, &start_counters_)) fail("counters not readable");
  return true;
}

void CaseRun::traffic(const std::vector<std::vector<uint8_t>> &frames) {
  // Feed the model in the order frames finish on the receive stream
  bench_.on_sent = [&](const SentFrame &sent, bool injected) {
    const kn::RefPacket &packet = model_.receive(sent.bytes, sent.tuser, injected);
    board_.expect(packet, sent.first_cycle);
  };

  traffic_start_ = bench_.cycle() + 16;
  auto starts = kn::sys::pace(frames, item_.load, traffic_start_);
  if (item_.warmup && item_.warmup_load > 0.0) {
    const size_t split = std::min<size_t>(item_.warmup, frames.size());
    const std::vector<std::vector<uint8_t>> warmup(frames.begin(), frames.begin() + split);
    const std::vector<std::vector<uint8_t>> measured(frames.begin() + split, frames.end());
    starts = kn::sys::pace(warmup, item_.warmup_load, traffic_start_);
    const auto rest = kn::sys::pace(measured, item_.load, (starts.empty() ? traffic_start_ : starts.back()) + 16);
    starts.insert(starts.end(), rest.begin(), rest.end());
  }
  for (size_t i = item_.pause_before; item_.pause_cycles && i < starts.size(); i++) starts[i] += item_.pause_cycles;
  if (!item_.inject_every) {
    for (size_t i = 0; i < frames.size(); i++) bench_.mac_source().push({frames[i], 0, false}, starts[i]);
  }

  // With injected frames, one frame at a time and a guard after each injected one, because
  // sequence order between the two sources depends on the inject queue
  size_t next = 0;
  uint64_t not_before = traffic_start_;
  auto feed = [&]() {
    if (!item_.inject_every || next >= frames.size()) return;
    if (!bench_.mac_source().idle() || !bench_.host_source().idle() || bench_.cycle() < not_before) return;
    const bool injected = next % item_.inject_every == item_.inject_every - 1;
    (injected ? bench_.host_source() : bench_.mac_source()).push({frames[next], 0, false}, bench_.cycle());
    not_before = std::max(starts[next], bench_.cycle()) + (injected ? kInjectGuard : 0);
    next++;
  };
  auto sources_idle = [&]() {
    return bench_.mac_source().idle() && bench_.host_source().idle() &&
           (!item_.inject_every || next >= frames.size());
  };

  // Run until every frame is sent and every output is seen, with a watchdog on progress
  uint64_t last_progress = bench_.cycle();
  uint64_t seen = 0;
  size_t report = std::max<size_t>(frames.size() / 10, 1);
  size_t next_report = report;
  const uint64_t limit = (starts.empty() ? bench_.cycle() : starts.back()) + 400000 +
                         (item_.inject_every ? frames.size() * kInjectGuard : 0);
  while (true) {
    feed();
    bench_.tick();
    for (auto *sink : {&bench_.mac_sink(), &bench_.host_sink()}) {
      while (!sink->frames().empty()) {
        if (sink == &bench_.mac_sink()) board_.mac_frame(sink->frames().front());
        else board_.host_frame(sink->frames().front());
        sink->frames().pop_front();
        seen++;
        last_progress = bench_.cycle();
      }
    }
    const uint64_t sent = bench_.mac_source().frames_sent() + bench_.host_source().frames_sent();
    if (sent >= next_report) {
      std::printf("  cycle %llu: %llu of %zu frames sent, %llu outputs seen\n",
                  static_cast<unsigned long long>(bench_.cycle()),
                  static_cast<unsigned long long>(sent), frames.size(),
                  static_cast<unsigned long long>(seen));
      next_report += report;
    }
    if (sources_idle() && board_.outstanding() == 0) break;
    if (sources_idle() && bench_.cycle() - last_progress > kStallLimit) {
      fail("no output for " + std::to_string(kStallLimit) + " cycles with " +
           std::to_string(board_.outstanding()) + " outputs outstanding");
      break;
    }
    if (bench_.cycle() > limit) {
      fail("cycle watchdog at cycle " + std::to_string(bench_.cycle()));
      break;
    }
  }
}

void CaseRun::final_checks() {
  // Let the block drain, then read its state
  bench_.wait(2000);
  const bool drained = kn::sys::poll(bench_, KN_REG_STATUS, KN_BIT(KN_STATUS_DRAINED),
                                     KN_BIT(KN_STATUS_DRAINED), 200, 50);
  for (unsigned i = 0; i < 20000 && !bench_.dram().idle(); i++) bench_.tick();
  kn::sys::FinalState state;
  if (!kn::sys::read_counters(bench_, &end_counters_)) fail("counters not readable");
  for (unsigned n = 0; n < kn::kCounters; n++) state.counters[n] = end_counters_[n] - start_counters_[n];
  state.drained = drained;
  bench_.read(KN_REG_LOG_COUNT, &state.log_count);
  state.dram_error_responses = bench_.dram().error_responses();
  board_.finish(model_, state);
  for (const auto &message : board_.messages()) fail(message);

  // Protocol of every port
  for (const auto &error : bench_.mac_sink().errors()) fail(error);
  for (const auto &error : bench_.host_sink().errors()) fail(error);
  for (const auto &error : bench_.dram().errors()) fail(error);
  for (const auto &error : bench_.reset_errors()) fail(error);
  if (bench_.rx_stalls()) fail("receive stream backpressured for " + std::to_string(bench_.rx_stalls()) + " cycles");

  // Model decisions and invariants
  for (const auto &fault : model_.check_invariants()) fail("model: " + fault);
  if (model_.uncertain_packets()) fail(std::to_string(model_.uncertain_packets()) + " packets the model cannot decide");

  // Flow table in DRAM: the cache may still hold newer lines, never other ones
  auto mismatches = model_.compare_table([&](uint64_t address) {
    const kn::sys::LineBytes bytes = bench_.dram().read_line(address);
    kn::Line line;
    std::copy(bytes.begin(), bytes.end(), line.begin());
    return line;
  });
  for (const auto &mismatch : mismatches) fail("flow table: " + mismatch);
  check_duplicate_keys();

  // Exact token counts of meters that only one flow used
  unsigned compared = 0;
  for (unsigned index : model_.meters_used()) {
    if (model_.meter_shared(index) || compared >= 256) continue;
    kn::sys::MeterReadback seen;
    const kn::MeterState &want = model_.meters().state(index);
    if (!kn::sys::read_meter(bench_, index, &seen)) {
      fail("meter " + std::to_string(index) + " not readable");
      continue;
    }
    if (seen.tc != want.tc || seen.te != want.te || seen.last != want.last) {
      char text[160];
      std::snprintf(text, sizeof text, "meter %u: Tc %llu Te %llu last %llu, expected %llu %llu %llu", index,
                    static_cast<unsigned long long>(seen.tc), static_cast<unsigned long long>(seen.te),
                    static_cast<unsigned long long>(seen.last), static_cast<unsigned long long>(want.tc),
                    static_cast<unsigned long long>(want.te), static_cast<unsigned long long>(want.last));
      fail(text);
    }
    compared++;
  }
  if (compared) std::printf("  %u meters read back\n", compared);
}

DuplicateScan scan_duplicate_keys(kn::sys::DramModel &dram, const kn::RefModel &model,
                                  const std::function<void(const std::string &)> &fail) {
  DuplicateScan scan;
  for (uint32_t bucket = 0; bucket < model.buckets(); bucket++) {
    const kn::sys::LineBytes slots = dram.read_line(model.bucket_address(bucket));
    std::vector<std::array<uint8_t, 40>> keys;
    for (unsigned way = 0; way < 8; way++) {
      if (!(slots[8 * way + 4] & 1)) continue;
      const kn::sys::LineBytes entry = dram.read_line(model.entry_address(bucket * 8 + way));
      std::array<uint8_t, 40> key;
      std::copy(entry.begin(), entry.begin() + 40, key.begin());
      if (std::find(keys.begin(), keys.end(), key) != keys.end()) {
        fail("flow table: bucket " + std::to_string(bucket) + " slot " + std::to_string(way) +
             " holds a second valid entry of one key");
        scan.duplicates++;
      }
      keys.push_back(key);
      scan.valid++;
    }
  }
  return scan;
}

void check_after_reset(Bench &bench, const std::function<void(const std::string &)> &fail) {
  bench.wait(3);
  bench.start_read(KN_REG_ID);
  for (unsigned i = 0; i < 50 && bench.axil_busy(); i++) bench.tick();
  if (bench.axil_busy() || bench.axil_data() != KN_ID_VALUE) fail("ID read in the first cycle after reset");
  uint32_t control = 0;
  uint32_t quarantine = 0;
  bench.read(KN_REG_CTRL, &control);
  bench.read(KN_REG_QUARANTINE, &quarantine);
  if (control & KN_BIT(KN_CTRL_RX_ENABLE)) fail("RX_ENABLE set after reset");
  if (quarantine != KN_QUARANTINE_RESET) fail("QUARANTINE not all ones after reset");
}

// No bucket in DRAM may hold two valid entries of one key, whatever the model says
void CaseRun::check_duplicate_keys() {
  const DuplicateScan scan =
      scan_duplicate_keys(bench_.dram(), model_, [this](const std::string &text) { fail(text); });
  if (scan.valid) {
    std::printf("  %u valid slots in DRAM, %u of them a second entry of a key\n", scan.valid, scan.duplicates);
  }
}

void CaseRun::measure(std::string *summary) {
  const auto &latency = board_.packet_latency();
  const PerfProbe &probe = PerfProbe::get();

  // Output rate over the middle 90% of MAC frames, so that filling and draining do not count
  double mpps = 0.0;
  const auto &cycles = board_.mac_cycles();
  if (cycles.size() > 20) {
    const size_t first = cycles.size() / 20;
    const size_t last = cycles.size() - 1 - cycles.size() / 20;
    if (cycles[last] > cycles[first]) mpps = double(last - first) / double(cycles[last] - cycles[first]) * kClockMhz;
  }

  // Hit rate from the block's own counters
  auto delta = [&](unsigned counter) { return double(end_counters_[counter] - start_counters_[counter]); };
  const double hits = delta(kn::kCntCacheHits);
  const double misses = delta(kn::kCntCacheMisses);
  const double hit_rate = hits + misses > 0 ? hits / (hits + misses) : 0.0;
  const double rx_drops = delta(kn::kCntRxDropNoCell);

  // Instructions the engines retired per packet after the warm-up
  const double measured_instructions =
      probe.received() > item_.warmup
          ? double(probe.retired_from(item_.warmup)) / double(probe.received() - item_.warmup)
          : 0.0;

  // The same after the warm-up, from the counter events
  uint64_t window_hits = 0;
  uint64_t window_misses = 0;
  probe.lookups_from(item_.warmup, &window_hits, &window_misses);
  const double window_rate = window_hits + window_misses ? double(window_hits) / double(window_hits + window_misses) : 0.0;

  // Latency of packets whose lookup hit, after the warm-up, with the stages of each
  kn::sys::LatencyStats hit_latency;
  std::array<double, kPerfStages> stage_total{};
  std::array<uint64_t, kPerfStages> slowest{};
  uint64_t slowest_packet = 0;
  uint64_t staged = 0;
  for (const auto &[packet, cycles] : latency) {
    const kn::RefPacket &record = model_.packets()[packet];
    if (record.index < item_.warmup || record.status != 0) continue;
    hit_latency.add(cycles);
    const PacketStages *stages = probe.stages(packet);
    if (!stages || !stages->in) continue;
    const auto parts = stage_cycles(*stages, stages->in + cycles);
    for (unsigned i = 0; i < kPerfStages; i++) stage_total[i] += double(parts[i]);
    staged++;
    if (cycles == hit_latency.maximum) {
      slowest = parts;
      slowest_packet = packet;
    }
  }

  char text[256];
  std::snprintf(text, sizeof text,
                "%.1f Mpps out, hit rate %.3f, hit latency mean %.0f p99 %llu max %llu cycles",
                mpps, hit_rate, hit_latency.mean(),
                static_cast<unsigned long long>(hit_latency.percentile(0.99)),
                static_cast<unsigned long long>(hit_latency.maximum));
  *summary = text;
  std::printf("  %s\n", text);

  // Units and stages, for the target cases
  if (item_.target != Target::kNone) {
    std::printf("  after the warm-up of %u frames: %llu hits, %llu misses, hit rate %.3f\n", item_.warmup,
                static_cast<unsigned long long>(window_hits), static_cast<unsigned long long>(window_misses),
                window_rate);
    std::printf("  instructions per packet: %.1f over the whole run, %.1f after the warm-up\n",
                probe.received() ? double(probe.retired_from(0)) / double(probe.received()) : 0.0,
                measured_instructions);
    probe.report_units();
    if (staged) {
      std::printf("  hit stages over %llu packets: mean, and the slowest (packet %llu)\n",
                  static_cast<unsigned long long>(staged), static_cast<unsigned long long>(slowest_packet));
      for (unsigned i = 0; i < kPerfStages; i++) {
        std::printf("    %-18s %8.1f %6llu\n", kPerfStageNames[i], stage_total[i] / double(staged),
                    static_cast<unsigned long long>(slowest[i]));
      }
    }
  }

  // The stated targets, each of which also needs every frame accepted
  if (item_.target != Target::kNone && rx_drops > 0) {
    fail("receive dropped " + std::to_string(uint64_t(rx_drops)) + " frames for lack of a cell, sequence number or queue entry");
  }
  if (item_.target == Target::kA) {
    if (mpps < 148.8) fail("target (a): " + std::to_string(mpps) + " Mpps, below 148.8");
    if (hit_rate < 0.95) fail("target (a): hit rate " + std::to_string(hit_rate) + ", below 0.95");
    if (measured_instructions < 48.0) {
      fail("target (a): firmware averages " + std::to_string(measured_instructions) +
           " instructions per packet, below 48");
    }
  }
  if (item_.target == Target::kB && mpps < 75.0) fail("target (b): " + std::to_string(mpps) + " Mpps, below 75");
  if (item_.target == Target::kC && hit_latency.maximum > 700) {
    fail("target (c): hit latency " + std::to_string(hit_latency.maximum) + " cycles, above 700");
  }
}

bool CaseRun::run(std::string *summary) {
  const auto &frames = frames_;
  if (frames.empty()) {
    fail("no frames in " + item_.pcap);
    return false;
  }
  std::printf("case %s: %zu frames, %s, load %.2f\n", item_.name.c_str(), frames.size(),
              kn::app_name(item_.app), item_.load);
  for (const CaseHook &hook : case_hooks()) {
    if (hook.start) hook.start(*this);
  }
  if (bring_up(frames)) {
    traffic(frames);
    if (after_traffic) after_traffic(*this);
    for (const CaseHook &hook : case_hooks()) {
      if (hook.finish) hook.finish(*this);
    }
    final_checks();
    measure(summary);
  }
  std::printf("case %s: %s (%u scoreboard checks, %u failures)\n", item_.name.c_str(),
              failures_ ? "FAIL" : "pass", board_.checks(), failures_);
  return failures_ == 0;
}

std::unique_ptr<VerilatedContext> make_context(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  context->randSeed(7);
  return context;
}

// Run one case in a child process with its own context, so that every case starts at time
// zero and an assertion that stops the simulation ends only its own case
bool run_isolated(const std::function<bool(std::string *)> &body, std::string *summary) {
  std::fflush(stdout);
  int channel[2];
  if (pipe(channel) != 0) {
    *summary = "no pipe for the case process";
    return false;
  }
  const pid_t child = fork();
  if (child < 0) {
    close(channel[0]);
    close(channel[1]);
    *summary = "no case process";
    return false;
  }
  if (child == 0) {
    close(channel[0]);
    std::atexit(report_stop);
    std::string text;
    const bool ok = body(&text);
    running_cycle = nullptr;
    std::fflush(stdout);
    if (write(channel[1], text.data(), text.size()) < 0) _exit(3);
    close(channel[1]);
    _exit(ok ? 0 : 1);
  }

  // Collect the summary, then the exit status
  close(channel[1]);
  char buffer[512];
  ssize_t count;
  while ((count = read(channel[0], buffer, sizeof buffer)) > 0) summary->append(buffer, size_t(count));
  close(channel[0]);
  int status = 0;
  waitpid(child, &status, 0);
  if (WIFEXITED(status) && WEXITSTATUS(status) <= 1) return WEXITSTATUS(status) == 0;
  if (WIFEXITED(status)) {
    *summary = "simulation stopped (an assertion or $stop), exit status " + std::to_string(WEXITSTATUS(status));
    return false;
  }
  *summary = "stopped by signal " + std::to_string(WTERMSIG(status)) + " (an assertion or $stop)";
  return false;
}

// Case hooks
std::vector<CaseHook> &case_hooks() {
  static std::vector<CaseHook> hooks;
  return hooks;
}

// Parallel case runs
std::vector<bool> run_isolated_all(const std::vector<std::function<bool(std::string *)>> &bodies,
                                   std::vector<std::string> *summaries) {
  const char *setting = std::getenv("KN_SYS_JOBS");
  const size_t jobs = setting ? size_t(std::max(1, std::atoi(setting))) : 1;
  std::vector<bool> results(bodies.size(), false);
  summaries->assign(bodies.size(), "");
  if (jobs == 1) {
    for (size_t i = 0; i < bodies.size(); i++) results[i] = run_isolated(bodies[i], &(*summaries)[i]);
    return results;
  }

  // Each case runs in a helper process that writes its output to a file of its own
  struct Running {
    pid_t helper;
    size_t index;
    std::FILE *output;
    int channel;
  };
  std::vector<Running> running;
  size_t next = 0;
  std::printf("running %zu cases, %zu at a time\n", bodies.size(), jobs);
  while (next < bodies.size() || !running.empty()) {
    while (next < bodies.size() && running.size() < jobs) {
      const size_t index = next++;
      std::FILE *output = std::tmpfile();
      int channel[2];
      if (!output || pipe(channel) != 0) {
        (*summaries)[index] = "no output file or pipe for the case process";
        if (output) std::fclose(output);
        continue;
      }
      std::fflush(stdout);
      const pid_t helper = fork();
      if (helper == 0) {
        close(channel[0]);
        dup2(fileno(output), 1);
        std::string summary;
        const bool ok = run_isolated(bodies[index], &summary);
        std::fflush(stdout);
        const std::string reply = (ok ? "1" : "0") + summary;
        if (write(channel[1], reply.data(), reply.size()) < 0) _exit(3);
        close(channel[1]);
        _exit(0);
      }
      close(channel[1]);
      if (helper < 0) {
        close(channel[0]);
        std::fclose(output);
        (*summaries)[index] = "no case process";
        continue;
      }

      // The summary is short, so the pipe holds it until the helper is reaped
      running.push_back({helper, index, output, channel[0]});
    }
    if (running.empty()) break;

    int status = 0;
    const pid_t finished = wait(&status);
    if (finished < 0) break;
    auto item = std::find_if(running.begin(), running.end(),
                             [finished](const Running &entry) { return entry.helper == finished; });
    if (item == running.end()) continue;

    // Collect the verdict and summary, then print the case's output whole
    std::string reply;
    char buffer[512];
    ssize_t count;
    while ((count = read(item->channel, buffer, sizeof buffer)) > 0) reply.append(buffer, size_t(count));
    close(item->channel);
    if (!reply.empty()) {
      results[item->index] = reply[0] == '1';
      (*summaries)[item->index] = reply.substr(1);
    } else {
      (*summaries)[item->index] = "case process ended without a verdict";
    }
    std::rewind(item->output);
    while (std::fgets(buffer, sizeof buffer, item->output)) std::fputs(buffer, stdout);
    std::fclose(item->output);
    std::fflush(stdout);
    running.erase(item);
  }
  return results;
}

}  // namespace systb
}  // namespace kn
