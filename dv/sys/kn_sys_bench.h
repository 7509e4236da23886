// System testbench: the block with its port models, one case run, and the case registry
#ifndef KN_SYS_BENCH_H
#define KN_SYS_BENCH_H

#include <array>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vkn_top.h"
#include "kn_bringup.h"
#include "kn_coverage.h"
#include "kn_ref_model.h"
#include "kn_regs.h"
#include "kn_scoreboard.h"
#include "kn_sys_cases.h"
#include "kn_sys_models.h"
#include "verilated.h"

namespace kn {
namespace systb {

// Count an error log entry read from the block as two cover events, one named by its code and
// one by its unit and code
inline void cover_log_entry(uint32_t word0) {
  static const char *const units[] = {"rx", "pbuf", "fex", "dsp", "fsc", "flk", "eng", "mtr",
                                      "fmo", "ord", "tx", "hif", "age"};
  static const char *const codes[] = {"ecc_corrected", "ecc_uncorrected", "parity", "thread_fault",
                                      "read_error", "write_error", "table_full", "punt_drop",
                                      "tx_abort", "pair_failed", "poison_write"};
  const unsigned unit = (word0 >> KN_LOG_UNIT_LSB) & 0xf;
  const unsigned code = (word0 >> KN_LOG_CODE_LSB) & 0x1f;
  if (code < sizeof codes / sizeof codes[0]) {
    kn_cover(std::string("log_") + codes[code]);
    if (unit < sizeof units / sizeof units[0]) kn_cover(std::string("log_") + units[unit] + "_" + codes[code]);
  }
}

using kn::sys::Beat;
using kn::sys::SentFrame;
using kn::sys::SysCase;
using kn::sys::Target;


constexpr double kClockMhz = 575.0;
constexpr uint64_t kSeed = 0x5eed0000c0ffee11ull;
constexpr uint64_t kInjectGuard = 200;
constexpr uint64_t kStallLimit = 60000;
constexpr unsigned kResetCycles = 16;
constexpr uint64_t kHostPort = 15;

// Cycle of the running case, reported when an assertion stops the simulation
extern const uint64_t *running_cycle;
void report_stop();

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
    kn_coverage_write(context_);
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

  // Called after every clock edge, for checks and injections of a case family
  std::function<void()> on_tick;

  // Hold rst_n low, checking that every port is quiet
  void reset(unsigned cycles) {
    assert_reset();
    for (unsigned i = 0; i < cycles; i++) tick();
    release_reset();
  }

  // Reset in mid-traffic drops every frame in flight at the ports
  void assert_reset() {
    if (!mac_source_.idle() || mac_sink_.in_frame() || !dram_.idle()) kn_cover("reset_in_traffic");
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
    if (on_tick) on_tick();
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

std::vector<std::vector<uint8_t>> read_frames(const std::string &path, std::string *error);

// Check the register port three cycles after rst_n rises: the ID answers at once, receive is
// disabled and every engine is quarantined
void check_after_reset(Bench &bench, const std::function<void(const std::string &)> &fail);

// Valid slots in DRAM and how many of them are a second entry of a key in their bucket
struct DuplicateScan {
  unsigned valid = 0;
  unsigned duplicates = 0;
};

// Report every bucket in DRAM that holds two valid entries of one key, whatever the model says
DuplicateScan scan_duplicate_keys(kn::sys::DramModel &dram, const kn::RefModel &model,
                                  const std::function<void(const std::string &)> &fail);

// A case on a bench of its own, with its failure count, progress notes and frame pools
class OwnBenchCase {
 public:
  OwnBenchCase(VerilatedContext *context, const Options &options, const std::string &name);

  Bench &bench() { return bench_; }
  unsigned failures() const { return failures_; }
  void fail(const std::string &text);
  void note(const std::string &text);
  std::vector<std::vector<uint8_t>> frames(const std::string &pcap);

 protected:
  const Options &options_;
  std::string name_;
  Bench bench_;
  unsigned failures_ = 0;
};

// Offered load from the command line, to find where a target stops holding
SysCase load_override(SysCase item, const Options &options);

// One case: reset, bring-up, traffic, drain and the final checks
class CaseRun {
 public:
  CaseRun(Bench &bench, const Options &options, const SysCase &item,
          const std::vector<std::vector<uint8_t>> &frames, bool reset_first)
      : options_(options), item_(load_override(item, options)), bench_(bench), model_(kn::sys::case_config(item, frames)),
        frames_(frames), reset_first_(reset_first) {}

  bool run(std::string *summary);

  void fail(const std::string &text) {
    failures_++;
    if (failures_ <= options_.print_limit) std::printf("  FAIL %s\n", text.c_str());
  }

  Bench &bench() { return bench_; }
  kn::RefModel &model() { return model_; }
  kn::sys::Scoreboard &board() { return board_; }
  const SysCase &item() const { return item_; }
  const Options &options() const { return options_; }
  unsigned failures() const { return failures_; }

  // Called once traffic has drained, before the final checks, for checks of a case family
  std::function<void(CaseRun &)> after_traffic;

 private:

  bool bring_up(const std::vector<std::vector<uint8_t>> &frames);
  void traffic(const std::vector<std::vector<uint8_t>> &frames);
  void final_checks();
  void check_duplicate_keys();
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

std::unique_ptr<VerilatedContext> make_context(int argc, char **argv);

// Run one case in a child process with its own context
bool run_isolated(const std::function<bool(std::string *)> &body, std::string *summary);

// Case families kept in their own files register here with a static ExtraRunAdder
struct ExtraRun {
  std::string name;
  bool target = false;
  std::function<bool(const Options &, int, char **, std::string *)> body;
};

std::vector<ExtraRun> &extra_runs();

struct ExtraRunAdder {
  explicit ExtraRunAdder(const std::vector<ExtraRun> &runs) {
    for (const auto &run : runs) extra_runs().push_back(run);
  }
};

// Case hooks: checks that every case run carries, started before bring-up and finished after
// the drain, before the final checks
struct CaseHook {
  std::function<void(CaseRun &)> start;
  std::function<void(CaseRun &)> finish;
};

std::vector<CaseHook> &case_hooks();

struct CaseHookAdder {
  explicit CaseHookAdder(const CaseHook &hook) { case_hooks().push_back(hook); }
};

// Parallel case runs: run every body with run_isolated, KN_SYS_JOBS at a time (1 when unset).
// With more than one job, each case's output is held and printed whole when the case ends.
std::vector<bool> run_isolated_all(const std::vector<std::function<bool(std::string *)>> &bodies,
                                   std::vector<std::string> *summaries);

}  // namespace systb
}  // namespace kn

#endif
