// System testbench for kn_top
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vkn_top.h"
#include "kn_bringup.h"
#include "kn_image.h"
#include "kn_known.h"
#include "kn_pcap.h"
#include "kn_ref_model.h"
#include "kn_regs.h"
#include "kn_scoreboard.h"
#include "kn_sys_cases.h"
#include "kn_sys_models.h"
#include "verilated.h"

using kn::sys::Beat;
using kn::sys::SentFrame;
using kn::sys::SysCase;
using kn::sys::Target;

namespace {

constexpr double kClockMhz = 575.0;
constexpr uint64_t kSeed = 0x5eed0000c0ffee11ull;
constexpr uint64_t kInjectGuard = 200;
constexpr uint64_t kStallLimit = 60000;
constexpr unsigned kResetCycles = 16;
constexpr uint64_t kHostPort = 15;

// Cycle of the running case, reported when an assertion stops the simulation
const uint64_t *running_cycle = nullptr;

void report_stop() {
  if (running_cycle) std::printf("  simulation stopped at cycle %llu\n", static_cast<unsigned long long>(*running_cycle));
  std::fflush(stdout);
}

struct Options {
  std::string cases = "build/sys/cases";
  std::string fw = "build/fw";
  std::string out = "build/sys/run";
  std::string only;
  std::string known;
  bool targets = false;
  unsigned print_limit = 30;
  double load = 0.0;
};

template <typename Wide>
void put_wide(Wide &wide, const kn::sys::LineBytes &bytes) {
  for (unsigned i = 0; i < 16; i++) {
    wide[i] = bytes[4 * i] | bytes[4 * i + 1] << 8 | bytes[4 * i + 2] << 16 | uint32_t(bytes[4 * i + 3]) << 24;
  }
}

template <typename Wide>
kn::sys::LineBytes get_wide(const Wide &wide) {
  kn::sys::LineBytes bytes;
  for (unsigned i = 0; i < 16; i++) {
    for (unsigned b = 0; b < 4; b++) bytes[4 * i + b] = uint8_t(wide[i] >> (8 * b));
  }
  return bytes;
}

// The block with its port models, one clock at a time
class Bench : public kn::sys::RegisterPort {
 public:
  explicit Bench(VerilatedContext *context)
      : context_(context), top_(new Vkn_top(context)), dram_(kn::sys::DramConfig()) {
    // Fall rst_n before the first clock edge, so that every asynchronous reset is applied at
    // time zero and no flop is clocked with its random initial value
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    running_cycle = &cycle_;
  }

  ~Bench() override {
    running_cycle = nullptr;
    top_->final();
  }

  Vkn_top &top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  kn::sys::StreamSource &mac_source() { return mac_source_; }
  kn::sys::StreamSource &host_source() { return host_source_; }
  kn::sys::StreamSink &mac_sink() { return mac_sink_; }
  kn::sys::StreamSink &host_sink() { return host_sink_; }
  kn::sys::DramModel &dram() { return dram_; }
  uint64_t rx_stalls() const { return rx_stalls_; }
  const std::vector<std::string> &reset_errors() const { return reset_errors_; }

  std::function<void(const SentFrame &, bool injected)> on_sent;

  // Hold rst_n low, checking that every port is quiet
  void reset(unsigned cycles) {
    assert_reset();
    for (unsigned i = 0; i < cycles; i++) tick();
    release_reset();
  }

  // Reset in mid-traffic drops every frame in flight at the ports
  void assert_reset() {
    top_->rst_n = 0;
    in_reset_ = true;
    init_done_ = false;
    dram_.reset();
    mac_source_.clear();
    host_source_.clear();
  }

  void release_reset() {
    top_->rst_n = 1;
    in_reset_ = false;
    mac_sink_.clear();
    host_sink_.clear();
  }

  void tick() {
    Vkn_top &top = *top_;

    // Drive the inputs for this cycle
    mac_source_.prepare(cycle_);
    host_source_.prepare(cycle_);
    mac_sink_.prepare(cycle_);
    host_sink_.prepare(cycle_);
    dram_.prepare(cycle_);
    drive_stream(mac_source_.beat(), top.s_mac_tvalid, top.s_mac_tdata, top.s_mac_tkeep, top.s_mac_tlast,
                 top.s_mac_tuser);
    drive_stream(host_source_.beat(), top.s_host_tvalid, top.s_host_tdata, top.s_host_tkeep,
                 top.s_host_tlast, top.s_host_tuser);
    top.m_mac_tready = mac_sink_.ready();
    top.m_host_tready = host_sink_.ready();
    const kn::sys::AxiResponse &axi = dram_.response();
    top.m_axi_awready = axi.aw_ready;
    top.m_axi_wready = axi.w_ready;
    top.m_axi_bvalid = axi.b_valid;
    top.m_axi_bid = axi.b_id;
    top.m_axi_bresp = axi.b_resp;
    top.m_axi_arready = axi.ar_ready;
    top.m_axi_rvalid = axi.r_valid;
    top.m_axi_rid = axi.r_id;
    put_wide(top.m_axi_rdata, axi.r_data);
    top.m_axi_rresp = axi.r_resp;
    top.m_axi_rlast = axi.r_last;
    const kn::sys::AxilRequest &lite = axil_.request();
    top.s_axil_awvalid = lite.aw_valid;
    top.s_axil_awaddr = lite.aw_addr;
    top.s_axil_wvalid = lite.w_valid;
    top.s_axil_wdata = lite.w_data;
    top.s_axil_wstrb = lite.w_strb;
    top.s_axil_bready = lite.b_ready;
    top.s_axil_arvalid = lite.ar_valid;
    top.s_axil_araddr = lite.ar_addr;
    top.s_axil_rready = lite.r_ready;

    // Sample the outputs before the edge
    top.clk = 0;
    top.eval();
    context_->timeInc(1);
    const bool mac_ready = top.s_mac_tready;
    const bool host_ready = top.s_host_tready;
    const Beat mac_out = sample_stream(top.m_mac_tvalid, top.m_mac_tdata, top.m_mac_tkeep, top.m_mac_tlast,
                                       top.m_mac_tuser);
    const Beat host_out = sample_stream(top.m_host_tvalid, top.m_host_tdata, top.m_host_tkeep,
                                        top.m_host_tlast, top.m_host_tuser);
    kn::sys::AxiRequest request;
    request.aw_valid = top.m_axi_awvalid;
    request.aw_id = top.m_axi_awid;
    request.aw_addr = top.m_axi_awaddr;
    request.aw_len = top.m_axi_awlen;
    request.aw_size = top.m_axi_awsize;
    request.aw_burst = top.m_axi_awburst;
    request.w_valid = top.m_axi_wvalid;
    request.w_data = get_wide(top.m_axi_wdata);
    request.w_strb = top.m_axi_wstrb;
    request.w_last = top.m_axi_wlast;
    request.b_ready = top.m_axi_bready;
    request.ar_valid = top.m_axi_arvalid;
    request.ar_id = top.m_axi_arid;
    request.ar_addr = top.m_axi_araddr;
    request.ar_len = top.m_axi_arlen;
    request.ar_size = top.m_axi_arsize;
    request.ar_burst = top.m_axi_arburst;
    request.r_ready = top.m_axi_rready;
    kn::sys::AxilResponse response;
    response.aw_ready = top.s_axil_awready;
    response.w_ready = top.s_axil_wready;
    response.b_valid = top.s_axil_bvalid;
    response.b_resp = top.s_axil_bresp;
    response.ar_ready = top.s_axil_arready;
    response.r_valid = top.s_axil_rvalid;
    response.r_data = top.s_axil_rdata;
    response.r_resp = top.s_axil_rresp;
    if (in_reset_ || !top.rst_n) check_quiet();

    // Receive is never backpressured once initialization is done
    if (mac_source_.beat().valid && !mac_ready && init_done_) rx_stalls_++;

    top.clk = 1;
    top.eval();
    context_->timeInc(1);

    // Update the models with this cycle's handshakes
    SentFrame sent;
    if (mac_source_.clock(mac_ready, cycle_, &sent) && on_sent) on_sent(sent, false);
    if (host_source_.clock(host_ready, cycle_, &sent) && on_sent) on_sent(sent, true);
    mac_sink_.clock(mac_out, cycle_);
    host_sink_.clock(host_out, cycle_);
    if (top.rst_n) dram_.clock(request, cycle_);
    axil_.clock(response);
    cycle_++;
  }

  unsigned write(uint32_t address, uint32_t data) override {
    axil_.start_write(address, data);
    return finish_axil();
  }

  unsigned read(uint32_t address, uint32_t *data) override {
    axil_.start_read(address);
    const unsigned resp = finish_axil();
    *data = axil_.data();
    if (address == KN_REG_STATUS && resp == 0 && (*data & KN_BIT(KN_STATUS_INIT_DONE))) init_done_ = true;
    return resp;
  }

  void wait(unsigned cycles) override {
    for (unsigned i = 0; i < cycles; i++) tick();
  }

  void start_read(uint32_t address) { axil_.start_read(address); }
  bool axil_busy() const { return axil_.busy(); }
  uint32_t axil_data() const { return axil_.data(); }

 private:
  template <typename Wide, typename Keep, typename User>
  void drive_stream(const Beat &beat, uint8_t &valid, Wide &data, Keep &keep, uint8_t &last, User &user) {
    valid = beat.valid;
    put_wide(data, beat.data);
    keep = beat.keep;
    last = beat.last;
    user = beat.user;
  }

  template <typename Wide>
  Beat sample_stream(bool valid, const Wide &data, uint64_t keep, bool last, uint64_t user) {
    Beat beat;
    beat.valid = valid;
    if (!valid) return beat;
    beat.data = get_wide(data);
    beat.keep = keep;
    beat.last = last;
    beat.user = user;
    return beat;
  }

  unsigned finish_axil() {
    for (unsigned i = 0; i < 2000 && axil_.busy(); i++) tick();
    if (axil_.busy()) {
      std::printf("  AXI4-Lite access timed out at cycle %llu\n", static_cast<unsigned long long>(cycle_));
      return 4;
    }
    return axil_.resp();
  }

  // Every ready and valid of the block low, and irq low
  void check_quiet() {
    Vkn_top &top = *top_;
    const bool loud = top.s_mac_tready || top.s_host_tready || top.m_mac_tvalid || top.m_host_tvalid ||
                      top.m_axi_awvalid || top.m_axi_wvalid || top.m_axi_arvalid || top.s_axil_awready ||
                      top.s_axil_wready || top.s_axil_arready || top.s_axil_bvalid || top.s_axil_rvalid ||
                      top.irq;
    if (loud && reset_errors_.size() < 10) {
      reset_errors_.push_back("cycle " + std::to_string(cycle_) + ": a port is active in reset");
    }
  }

  VerilatedContext *context_;
  std::unique_ptr<Vkn_top> top_;
  kn::sys::StreamSource mac_source_;
  kn::sys::StreamSource host_source_;
  kn::sys::StreamSink mac_sink_{"MAC"};
  kn::sys::StreamSink host_sink_{"host"};
  kn::sys::DramModel dram_;
  kn::sys::AxilDriver axil_;
  uint64_t cycle_ = 0;
  uint64_t rx_stalls_ = 0;
  bool in_reset_ = true;
  bool init_done_ = false;
  std::vector<std::string> reset_errors_;
};

struct Tally {
  unsigned passed = 0;
  unsigned failed = 0;
  std::vector<std::string> lines;
};

std::vector<std::vector<uint8_t>> read_frames(const std::string &path, std::string *error) {
  std::vector<kn::PcapRecord> records;
  std::vector<std::vector<uint8_t>> frames;
  if (!kn::read_pcap(path, records, *error)) return frames;
  for (auto &record : records) frames.push_back(std::move(record.data));
  return frames;
}

// Offered load from the command line, to find where a target stops holding
SysCase load_override(SysCase item, const Options &options) {
  if (options.load > 0.0) item.load = options.load;
  return item;
}

// One case: reset, bring-up, traffic, drain and the final checks
class CaseRun {
 public:
  CaseRun(Bench &bench, const Options &options, const SysCase &item,
          const std::vector<std::vector<uint8_t>> &frames, bool reset_first)
      : options_(options), item_(load_override(item, options)), bench_(bench), model_(kn::sys::case_config(item, frames)),
        frames_(frames), reset_first_(reset_first) {}

  bool run(std::string *summary);

 private:
  void fail(const std::string &text) {
    failures_++;
    if (failures_ <= options_.print_limit) std::printf("  FAIL %s\n", text.c_str());
  }

  bool bring_up(const std::vector<std::vector<uint8_t>> &frames);
  void traffic(const std::vector<std::vector<uint8_t>> &frames);
  void final_checks();
  void measure(std::string *summary);

  const Options &options_;
  SysCase item_;
  Bench &bench_;
  kn::RefModel model_;
  std::vector<std::vector<uint8_t>> frames_;
  bool reset_first_;
  kn::sys::Scoreboard board_;
  std::vector<std::pair<unsigned, kn::MeterConfig>> meters_;
  std::array<uint32_t, kn::kCounters> start_counters_{};
  std::array<uint32_t, kn::kCounters> end_counters_{};
  unsigned failures_ = 0;
  uint64_t traffic_start_ = 0;
};

bool CaseRun::bring_up(const std::vector<std::vector<uint8_t>> &frames) {
  // Meters that the traffic will use, from a dry run of the model
  if (item_.app == kn::App::kSrtcm) {
    kn::RefModel dry(model_.config());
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

void CaseRun::measure(std::string *summary) {
  const auto &latency = board_.packet_latency();

  // Output rate over the middle 90% of MAC frames, so that filling and draining do not count
  double mpps = 0.0;
  const auto &cycles = board_.mac_cycles();
  if (cycles.size() > 20) {
    const size_t first = cycles.size() / 20;
    const size_t last = cycles.size() - 1 - cycles.size() / 20;
    if (cycles[last] > cycles[first]) mpps = double(last - first) / double(cycles[last] - cycles[first]) * kClockMhz;
  }

  // Hit rate from the block's own counters
  const double hits = end_counters_[kn::kCntCacheHits] - start_counters_[kn::kCntCacheHits];
  const double misses = end_counters_[kn::kCntCacheMisses] - start_counters_[kn::kCntCacheMisses];
  const double hit_rate = hits + misses > 0 ? hits / (hits + misses) : 0.0;

  // Latency of packets whose lookup hit, after the warm-up
  kn::sys::LatencyStats hit_latency;
  for (const auto &[packet, cycles] : latency) {
    const kn::RefPacket &record = model_.packets()[packet];
    if (record.index >= item_.warmup && record.status == 0) hit_latency.add(cycles);
  }

  char text[256];
  std::snprintf(text, sizeof text,
                "%.1f Mpps out, hit rate %.3f, hit latency mean %.0f p99 %llu max %llu cycles",
                mpps, hit_rate, hit_latency.mean(),
                static_cast<unsigned long long>(hit_latency.percentile(0.99)),
                static_cast<unsigned long long>(hit_latency.maximum));
  *summary = text;
  std::printf("  %s\n", text);

  // The stated targets
  if (item_.target == Target::kA) {
    if (mpps < 148.8) fail("target (a): " + std::to_string(mpps) + " Mpps, below 148.8");
    if (hit_rate < 0.95) fail("target (a): hit rate " + std::to_string(hit_rate) + ", below 0.95");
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
  if (bring_up(frames)) {
    traffic(frames);
    final_checks();
    measure(summary);
  }
  std::printf("case %s: %s (%u scoreboard checks, %u failures)\n", item_.name.c_str(),
              failures_ ? "FAIL" : "pass", board_.checks(), failures_);
  return failures_ == 0;
}

// Reset in mid-traffic, an access in the first cycle after it, then clean traffic again
bool reset_case(VerilatedContext *context, const Options &options, std::string *summary) {
  SysCase item = kn::sys::sys_cases()[0];
  item.name = "reset_mid_traffic";
  std::printf("case %s\n", item.name.c_str());
  unsigned failures = 0;
  auto failure = [&](const std::string &text) {
    std::printf("  FAIL %s\n", text.c_str());
    failures++;
  };

  // Traffic, then rst_n low while frames are in flight
  Bench bench(context);
  std::string error;
  const auto frames = read_frames(options.cases + "/" + item.pcap, &error);
  kn::sys::BringUpConfig config;
  if (!kn::load_image(options.fw + "/ipv4_fwd", &config.image, &error)) {
    failure(error);
    return false;
  }
  config.table = kn::sys::case_config(item, frames);
  bench.reset(kResetCycles);
  auto progress = [&](const std::string &text) { std::printf("  %s\n", text.c_str()); };
  if (!kn::sys::bring_up(bench, config, progress, &error)) {
    failure("bring-up: " + error);
    return false;
  }
  const auto starts = kn::sys::pace(frames, 0.8, bench.cycle() + 8);
  for (size_t i = 0; i < frames.size(); i++) bench.mac_source().push({frames[i], 0, false}, starts[i]);
  bench.wait(600);
  std::printf("  cycle %llu: reset with %llu frames sent\n", static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(bench.mac_source().frames_sent()));
  bench.assert_reset();
  bench.wait(kResetCycles);

  // The AXI4-Lite slave serves a read presented in the first cycle after reset ends
  bench.release_reset();
  bench.wait(3);
  bench.start_read(KN_REG_ID);
  for (unsigned i = 0; i < 50 && bench.axil_busy(); i++) bench.tick();
  if (bench.axil_busy() || bench.axil_data() != KN_ID_VALUE) failure("ID read in the first cycle after reset");

  // Receive disabled and every engine quarantined again
  uint32_t control = 0;
  uint32_t quarantine = 0;
  bench.read(KN_REG_CTRL, &control);
  bench.read(KN_REG_QUARANTINE, &quarantine);
  if (control & KN_BIT(KN_CTRL_RX_ENABLE)) failure("RX_ENABLE set after reset");
  if (quarantine != KN_QUARANTINE_RESET) failure("QUARANTINE not all ones after reset");
  for (const auto &message : bench.reset_errors()) failure(message);

  // A clean run on the same block must pass in full
  CaseRun run(bench, options, item, frames, false);
  if (!run.run(summary)) failures++;
  std::printf("case %s: %s\n", item.name.c_str(), failures ? "FAIL" : "pass");
  return failures == 0;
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

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) options.cases = argv[++i];
    else if (arg == "--fw" && i + 1 < argc) options.fw = argv[++i];
    else if (arg == "--out" && i + 1 < argc) options.out = argv[++i];
    else if (arg == "--case" && i + 1 < argc) options.only = argv[++i];
    else if (arg.rfind("--known=", 0) == 0) options.known = arg.substr(8);
    else if (arg == "--targets") options.targets = true;
    else if (arg == "--print-limit" && i + 1 < argc) options.print_limit = unsigned(std::stoul(argv[++i]));
    else if (arg == "--load" && i + 1 < argc) options.load = std::stod(argv[++i]);
  }
  std::string mkdir = "mkdir -p " + options.out;
  if (std::system(mkdir.c_str()) != 0) return 2;
  const std::string target_name = options.targets ? "test-sys-targets" : "test-sys";

  // The regular run takes every case without a target, the target run only the targets
  std::vector<std::pair<std::string, std::function<bool(std::string *)>>> runs;
  for (const SysCase &item : kn::sys::sys_cases()) {
    if (!options.only.empty() && item.name != options.only) continue;
    if (options.only.empty() && options.targets != (item.target != Target::kNone)) continue;
    runs.push_back({item.name, [&, item](std::string *summary) {
                      std::string error;
                      const auto frames = read_frames(options.cases + "/" + item.pcap, &error);
                      auto context = make_context(argc, argv);
                      Bench bench(context.get());
                      CaseRun run(bench, options, item, frames, true);
                      return run.run(summary);
                    }});
  }
  if (options.only == "reset_mid_traffic" || (options.only.empty() && !options.targets)) {
    runs.push_back({"reset_mid_traffic", [&](std::string *summary) {
                      auto context = make_context(argc, argv);
                      return reset_case(context.get(), options, summary);
                    }});
  }

  // Count a listed case that fails as known, and a listed case that passes as a failure
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned known = 0;
  std::vector<std::string> lines;
  for (const auto &[name, body] : runs) {
    std::string summary;
    const bool ok = run_isolated(body, &summary);
    std::string reason;
    const bool listed = kn_known_failure(options.known, target_name, name, &reason);
    std::string verdict;
    if (ok && listed) {
      failed++;
      verdict = "FAIL (passes but is listed as a known failure)";
    } else if (listed) {
      known++;
      verdict = "known failure (" + reason + ")";
    } else if (ok) {
      passed++;
      verdict = "pass";
    } else {
      failed++;
      verdict = "FAIL";
    }
    std::printf("case %s result: %s\n", name.c_str(), verdict.c_str());
    lines.push_back(name + ": " + verdict + (summary.empty() ? "" : ", " + summary));
  }
  if (runs.empty()) {
    std::printf("no case named %s\n", options.only.c_str());
    failed++;
  }

  std::printf("system test summary:\n");
  for (const auto &line : lines) std::printf("  %s\n", line.c_str());
  if (known) std::printf("%u known failures, listed in the known-failure list\n", known);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
