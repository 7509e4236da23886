// Meter unit testbench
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

#include "Vkn_mtr_tb.h"
#include "kn_coverage.h"
#include "kn_mtr_model.h"
#include "kn_mtr_rows.h"
#include "verilated.h"

namespace {

constexpr unsigned kThreads = 64;
constexpr uint64_t kWatchdogCycles = 4000000;
constexpr unsigned kAnswerTimeout = 400;
constexpr unsigned kCommandTimeout = 2000;

struct Request {
  unsigned thread = 0;
  unsigned index = 0;
  unsigned bytes = 0;
  unsigned color = 0;
  uint64_t timestamp = 0;
  uint64_t presented = 0;
  unsigned context = 0;
  unsigned sequence = 0;
  unsigned call = 0;
  bool reissued = false;
};

// Journal fields of one request
struct Packet {
  unsigned context = 0;
  unsigned sequence = 0;
  unsigned call = 0;
  bool reissued = false;
};

struct Pending {
  bool busy = false;
  unsigned index = 0;
  unsigned expected = 0;
  bool color_known = true;
  bool from_journal = false;
  uint64_t accepted = 0;
  uint64_t presented = 0;
};

struct Command {
  bool write = false;
  unsigned index = 0;
  uint32_t cir = 0;
  uint32_t cbs = 0;
  uint32_t ebs = 0;
  bool aware = false;
};

struct Event {
  unsigned code;
  unsigned row;
  unsigned seq;
};

struct Expectation {
  Command command;
  bool check_values = false;
  uint64_t tc = 0;
  uint64_t te = 0;
  uint64_t last = 0;
  uint64_t accepted = 0;
};

class MeterBench {
 public:
  explicit MeterBench(VerilatedContext* context) : context_(context), top_(new Vkn_mtr_tb(context)), random_(20261220) {}

  ~MeterBench() {
    top_->final();
    kn_coverage_write(context_);
  }

  unsigned passed() const { return passed_; }
  unsigned failed() const { return failed_; }

  void check(bool condition, const char* what, const std::string& detail = "") {
    if (condition) {
      passed_++;
      return;
    }
    failed_++;
    if (failed_ <= 40) std::printf("FAIL cycle %" PRIu64 " %s %s\n", cycle_, what, detail.c_str());
  }

  // Reset
  void reset(unsigned cycles = 8) {
    for (const auto& pending : threads_) {
      if (pending.busy) {
        kn_cover("reset_with_request_in_flight");
        break;
      }
    }
    top_->rst_n = 0;
    clear_inputs();
    for (unsigned i = 0; i < cycles; i++) {
      step();
      check(!top_->cl_mtr_ready && !top_->csr_mtr_ready, "ready in reset");
      check(!top_->mtr_cl_valid && !top_->mtr_csr_rvalid, "answer in reset");
    }
    for (auto& pending : threads_) pending = Pending{};
    request_valid_ = false;
    command_valid_ = false;
    answers_.clear();
    top_->rst_n = 1;
    reset_end_ = cycle_;
  }

  void power_on() {
    top_->rst_n = 1;
    top_->clk = 0;
    clear_inputs();
    top_->eval();
    reset();
  }

  // Signals
  void clear_inputs() {
    top_->cl_mtr_valid = 0;
    top_->csr_mtr_valid = 0;
    top_->mtr_init_start = 0;
    top_->age_mtr_scrub_valid = 0;
    top_->dsp_mtr_valid = 0;
    scrub_valid_ = false;
  }

  // One clock. Handshakes and answers are sampled just before the rising edge.
  void step() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    sample();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;

    // Drop a valid only after the edge that took it
    if (request_taken_) top_->cl_mtr_valid = 0;
    if (command_taken_) top_->csr_mtr_valid = 0;
    if (scrub_taken_) {
      scrub_valid_ = false;
      top_->age_mtr_scrub_valid = 0;
      if (scrub_walk_) scrub(scrub_walk_rows_[scrub_walk_next_++ % scrub_walk_rows_.size()]);
    }
    request_taken_ = false;
    command_taken_ = false;
    scrub_taken_ = false;
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL watchdog: %" PRIu64 " cycles\n", cycle_);
      std::printf("%u passed, %u failed\n", passed_, failed_ + 1);
      std::exit(1);
    }
  }

  void sample() {
    if (!top_->rst_n) return;

    // Packet operation accepted
    if (top_->cl_mtr_valid && top_->cl_mtr_ready) {
      Pending& pending = threads_[request_.thread];
      check(!pending.busy, "request from a busy thread");
      cover_request();
      pending.busy = true;
      pending.index = request_.index;
      pending.accepted = cycle_;
      pending.presented = request_.presented;
      pending.color_known = model_.state(request_.index).known || model_.state(request_.index).lost;
      pending.expected = journal_.request(model_, request_.index, request_.context, request_.sequence, request_.call,
                                          request_.reissued, request_.timestamp, request_.bytes, request_.color,
                                          &pending.from_journal);
      journal_answers_ += pending.from_journal;
      refused_expected_ += request_.call >= kn::kJournalCalls;
      row_sequence_[request_.index] = request_.sequence;
      accepted_ops_++;
      request_valid_ = false;
      request_taken_ = true;
      last_accept_ = cycle_;
    }

    // Command accepted
    if (top_->csr_mtr_valid && top_->csr_mtr_ready) {
      cover_command();
      Expectation answer;
      answer.command = command_;
      answer.accepted = cycle_;
      if (command_.write) {
        model_.configure(command_.index, command_.cir, command_.cbs, command_.ebs, command_.aware);
      } else {
        const kn::MeterState& meter = model_.state(command_.index);
        answer.check_values = meter.known;
        answer.tc = meter.tc;
        answer.te = meter.te;
        answer.last = meter.last;
      }
      answers_.push_back(answer);
      row_sequence_[command_.index] = 0;
      command_valid_ = false;
      command_taken_ = true;
    }

    // Scrub read accepted
    if (top_->age_mtr_scrub_valid && top_->age_mtr_scrub_ready) {
      scrubs_++;
      row_sequence_[top_->age_mtr_scrub_row] = 0;
      scrub_taken_ = true;
    }

    // Result
    if (top_->mtr_cl_valid) {
      const unsigned thread = top_->mtr_cl_thread;
      Pending& pending = threads_[thread];
      char text[160];
      if (!pending.busy) {
        std::snprintf(text, sizeof text, "thread %u", thread);
        check(false, "result without a request", text);
      } else {
        std::snprintf(text, sizeof text, "thread %u meter %u color %u expected %u", thread, pending.index,
                      top_->mtr_cl_color, pending.expected);
        if (pending.color_known) check(top_->mtr_cl_color == pending.expected, "color", text);
        colors_[std::min<unsigned>(top_->mtr_cl_color, 3)]++;
        last_color_ = top_->mtr_cl_color;
        if (cycle_ - pending.presented < 16) kn_cover("answer_within_16_cycles");
        if (pending.presented == reset_end_) kn_cover("answer_to_first_cycle_request");
        latency_accept_ += cycle_ - pending.accepted;
        latency_present_ += cycle_ - pending.presented;
        latency_count_++;
        pending.busy = false;
        answered_ops_++;
      }
    }

    // Command answer
    if (top_->mtr_csr_rvalid) {
      if (answers_.empty()) {
        check(false, "command answer without a command");
      } else {
        const Expectation answer = answers_.front();
        answers_.pop_front();
        if (!answer.command.write && answer.check_values) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "meter %u Tc %" PRIu64 " Te %" PRIu64 " last %" PRIu64 ", expected %" PRIu64 " %" PRIu64
                        " %" PRIu64,
                        answer.command.index, static_cast<uint64_t>(top_->mtr_csr_tc),
                        static_cast<uint64_t>(top_->mtr_csr_te), static_cast<uint64_t>(top_->mtr_csr_last),
                        answer.tc, answer.te, answer.last);
          check(top_->mtr_csr_tc == answer.tc && top_->mtr_csr_te == answer.te &&
                    top_->mtr_csr_last == answer.last,
                "read command", text);
        }
        last_read_tc_ = top_->mtr_csr_tc;
        last_read_te_ = top_->mtr_csr_te;
        last_read_last_ = top_->mtr_csr_last;
      }
    }

    // Counters
    if (top_->mtr_cnt_ops) kn_cover("ops_pulse");
    if (top_->mtr_cnt_refused) kn_cover("refused_pulse");
    ops_counted_ += top_->mtr_cnt_ops;
    refused_counted_ += top_->mtr_cnt_refused;
    corrected_counted_ += top_->mtr_cnt_corrected;
    uncorrected_counted_ += top_->mtr_cnt_uncorrected;
    if (top_->mtr_err_valid) {
      const unsigned row = top_->mtr_err_row;
      events_.push_back(Event{top_->mtr_err_code, row, top_->mtr_err_seq});

      // A request's event carries its sequence number, a command's or a scrub read's zero
      const auto source = row_sequence_.find(row);
      const unsigned expected = source == row_sequence_.end() ? 0u : source->second;
      char text[96];
      std::snprintf(text, sizeof text, "meter %u sequence %u expected %u", row, unsigned(top_->mtr_err_seq),
                    expected);
      check(top_->mtr_err_seq == expected, "error event sequence number", text);
    }
  }

  // Cover events of an accepted request, from the model's state before it
  void cover_request() {
    const kn::MeterState& meter = model_.state(request_.index);
    if (!meter.known && !meter.lost) kn_cover("request_unknown_meter");
    if (meter.known && request_.timestamp == meter.last) kn_cover("timestamp_equal");
    if (meter.known && request_.timestamp < meter.last) kn_cover("timestamp_older");
    if (meter.known && request_.timestamp > meter.last && request_.timestamp - meter.last > 0xFFFFFFFFull) {
      kn_cover("interval_capped");
    }
    if (meter.known && meter.aware && request_.color == 3) kn_cover("aware_precolor_3");
    if (meter.known && meter.aware && request_.color == 1) kn_cover("aware_precolor_yellow");
    if (meter.known && !meter.aware && request_.color != 0) kn_cover("blind_precolor_ignored");
    if (accepted_ops_ && request_.index == last_index_ && cycle_ - last_accept_ <= 2) kn_cover("same_meter_back_to_back");
    if (accepted_ops_ && cycle_ - last_accept_ == 2) kn_cover("accepted_two_cycles_apart");
    last_index_ = request_.index;
  }

  // Cover events of an accepted command
  void cover_command() {
    if (!command_.write && !model_.state(command_.index).known) kn_cover("read_unknown_meter");
    for (const auto& pending : threads_) {
      if (pending.busy && pending.index == command_.index) {
        kn_cover("command_meets_request");
        break;
      }
    }
  }

  // Stimulus
  bool thread_idle(unsigned thread) const { return !threads_[thread].busy && !(request_valid_ && request_.thread == thread); }

  int idle_thread() {
    const unsigned start = random_() % kThreads;
    for (unsigned i = 0; i < kThreads; i++) {
      const unsigned thread = (start + i) % kThreads;
      if (thread_idle(thread)) return static_cast<int>(thread);
    }
    return -1;
  }

  // Without journal fields, every request is a new packet on its thread's own context
  bool present(unsigned index, unsigned bytes, unsigned color, uint64_t timestamp) {
    return present(index, bytes, color, timestamp, nullptr);
  }

  bool present(unsigned index, unsigned bytes, unsigned color, uint64_t timestamp, const Packet* packet) {
    if (request_valid_) return false;
    if (command_valid_ && command_.index == index) return false;
    const int thread = idle_thread();
    if (thread < 0) return false;
    request_ = Request{static_cast<unsigned>(thread), index, bytes & 0xffff, color & 3, timestamp & kn::kTimeMask, cycle_};
    if (packet) {
      request_.context = packet->context;
      request_.sequence = packet->sequence & kn::kSequenceMask;
      request_.call = packet->call & 7;
      request_.reissued = packet->reissued;
    } else {
      request_.context = request_.thread;
      request_.sequence = next_sequence_[request_.thread]++ & kn::kSequenceMask;
    }
    top_->cl_mtr_ctx = request_.context;
    top_->cl_mtr_seq = request_.sequence;
    top_->cl_mtr_call = request_.call;
    top_->cl_mtr_reissue = request_.reissued;
    request_valid_ = true;
    top_->cl_mtr_valid = 1;
    top_->cl_mtr_thread = request_.thread;
    top_->cl_mtr_index = request_.index;
    top_->cl_mtr_bytes = request_.bytes;
    top_->cl_mtr_color = request_.color;
    top_->cl_mtr_ts = request_.timestamp;
    return true;
  }

  bool issue_command(const Command& command) {
    if (command_valid_ || !answers_.empty()) return false;
    if (request_valid_ && request_.index == command.index) return false;
    command_ = command;
    command_valid_ = true;
    top_->csr_mtr_valid = 1;
    top_->csr_mtr_write = command.write;
    top_->csr_mtr_index = command.index;
    top_->csr_mtr_cir = command.cir;
    top_->csr_mtr_cbs = command.cbs;
    top_->csr_mtr_ebs = command.ebs;
    top_->csr_mtr_aware = command.aware;
    return true;
  }

  // Runs one command to its answer
  void command(const Command& command) {
    unsigned waited = 0;
    while (!issue_command(command)) {
      step();
      check(++waited < kCommandTimeout, "command slot never freed");
      if (waited >= kCommandTimeout) return;
    }
    wait_commands();
  }

  void configure(unsigned index, uint32_t cir, uint32_t cbs, uint32_t ebs, bool aware) {
    command(Command{true, index, cir, cbs, ebs, aware});
  }

  void read(unsigned index) { command(Command{false, index, 0, 0, 0, false}); }

  void wait_commands() {
    unsigned waited = 0;
    while ((command_valid_ || !answers_.empty()) && waited < kCommandTimeout) {
      step();
      waited++;
    }
    check(!command_valid_ && answers_.empty(), "command answered", std::to_string(waited) + " cycles");
    if (command_valid_ || !answers_.empty()) {
      command_valid_ = false;
      top_->csr_mtr_valid = 0;
      answers_.clear();
    }
  }

  // Offers one scrub read, held until taken
  void scrub(unsigned index) {
    scrub_valid_ = true;
    top_->age_mtr_scrub_valid = 1;
    top_->age_mtr_scrub_row = index;
  }

  void scrub_now(unsigned index) {
    scrub(index);
    unsigned waited = 0;
    while (scrub_valid_ && waited++ < kCommandTimeout) step();
    check(!scrub_valid_, "scrub read taken");
    for (unsigned i = 0; i < 16; i++) step();
  }

  // Keeps a scrub read offered at every cycle, walking the given rows
  void scrub_walk(const std::vector<unsigned>& rows) {
    scrub_walk_rows_ = rows;
    scrub_walk_next_ = 0;
    scrub_walk_ = true;
    scrub(scrub_walk_rows_[scrub_walk_next_++]);
  }

  void scrub_stop() {
    scrub_walk_ = false;
    while (scrub_valid_) step();
    for (unsigned i = 0; i < 16; i++) step();
  }

  // Holds an operation until it is accepted and answered
  void operate(unsigned index, unsigned bytes, unsigned color, uint64_t timestamp, const Packet* packet = nullptr) {
    unsigned waited = 0;
    while (!present(index, bytes, color, timestamp, packet) && waited++ < kCommandTimeout) step();
    while (request_valid_ && waited++ < kCommandTimeout) step();
    drain();
  }

  void drain() {
    unsigned waited = 0;
    while ((request_valid_ || busy_threads() > 0 || command_valid_ || !answers_.empty()) && waited < kAnswerTimeout) {
      step();
      waited++;
    }
    char text[64];
    std::snprintf(text, sizeof text, "%u operations unanswered", busy_threads() + (request_valid_ ? 1 : 0));
    check(busy_threads() == 0 && !request_valid_, "every operation answered", text);
    check(!command_valid_ && answers_.empty(), "every command answered");
    for (auto& pending : threads_) pending.busy = false;
    request_valid_ = false;
    command_valid_ = false;
    top_->cl_mtr_valid = 0;
    top_->csr_mtr_valid = 0;
    answers_.clear();
  }

  unsigned busy_threads() const {
    unsigned count = 0;
    for (const auto& pending : threads_) count += pending.busy;
    return count;
  }

  uint64_t now_ns() const { return time_base_ + cycle_ * 1739 / 1000; }

  uint64_t random_range(uint64_t low, uint64_t high) { return low + random_() % (high - low + 1); }

  uint32_t log_uniform(unsigned bits) {
    const unsigned width = random_() % (bits + 1);
    return width == 0 ? 0 : static_cast<uint32_t>(random_() & ((uint64_t{1} << width) - 1));
  }

  // Random traffic over a hot and a wide set of meters, with commands mixed in
  void random_traffic(const char* name, unsigned operations, unsigned hot_count, unsigned wide_count,
                      unsigned offer_percent, unsigned command_percent) {
    std::printf("case %s: %u operations\n", name, operations);
    std::vector<unsigned> meters;
    while (meters.size() < hot_count + wide_count) {
      const unsigned index = random_() % kn::kMeters;
      if (std::find(meters.begin(), meters.end(), index) == meters.end()) meters.push_back(index);
    }
    for (unsigned index : meters) configure(index, random_rate(), log_uniform(20), log_uniform(20), random_() & 1);

    const uint64_t start_ops = accepted_ops_;
    std::vector<uint64_t> seen_ts(kn::kMeters, 0);
    unsigned commands = 0;
    while (accepted_ops_ - start_ops < operations) {
      if (!request_valid_ && random_() % 100 < offer_percent) {
        const bool hot = random_() % 100 < 60;
        const unsigned index = hot ? meters[random_() % hot_count] : meters[hot_count + random_() % wide_count];
        const unsigned kind = random_() % 100;
        uint64_t timestamp = now_ns();
        if (kind < 15) timestamp = seen_ts[index];
        else if (kind < 35) timestamp -= std::min<uint64_t>(timestamp, random_range(1, 3000));
        else if (kind < 37) time_base_ += random_range(uint64_t{1} << 20, uint64_t{1} << 34);
        timestamp = std::max<uint64_t>(timestamp, 1);
        if (present(index, random_bytes(), random_() & 3, timestamp)) seen_ts[index] = std::max(seen_ts[index], timestamp);
      }
      if (!command_valid_ && answers_.empty() && random_() % 1000 < command_percent) {
        const unsigned index = meters[random_() % hot_count];
        if (random_() % 4 == 0) {
          issue_command(Command{true, index, random_rate(), log_uniform(20), log_uniform(20), static_cast<bool>(random_() & 1)});
        } else {
          issue_command(Command{false, index, 0, 0, 0, false});
        }
        commands++;
      }
      step();
    }
    drain();
    for (unsigned i = 0; i < hot_count; i++) read(meters[i]);
    std::printf("  %u commands, colors %u green %u yellow %u red\n", commands, colors_[0], colors_[1], colors_[2]);
  }

  uint32_t random_rate() {
    switch (random_() % 4) {
      case 0: return log_uniform(24);
      case 1: return static_cast<uint32_t>(random_range(1000, 20000));
      case 2: return static_cast<uint32_t>(random_range(1, 2000));
      default: return static_cast<uint32_t>(random_range(0, 0xffffff));
    }
  }

  unsigned random_bytes() {
    switch (random_() % 8) {
      case 0: return 64;
      case 1: return 1518;
      case 2: return static_cast<unsigned>(random_range(0, 65535));
      case 3: return 0;
      default: return static_cast<unsigned>(random_range(60, 1518));
    }
  }

  // Back-to-back operations on one meter, which use the pipeline bypass
  void same_meter_bursts() {
    std::printf("case same_meter_bursts\n");
    const unsigned index = 4242;
    configure(index, 3000, 20000, 30000, false);
    for (unsigned burst = 0; burst < 40; burst++) {
      const unsigned length = 4 + random_() % 60;
      unsigned sent = 0;
      const uint64_t base = now_ns();
      while (sent < length) {
        if (!request_valid_) {
          const unsigned kind = random_() % 4;
          const uint64_t timestamp = kind == 0 ? base : (kind == 1 ? base - 50 : base + sent * 3);
          if (present(index, random_bytes() % 2000, random_() & 3, timestamp)) sent++;
        }
        step();
      }
      drain();
      read(index);
      if (burst % 5 == 4) configure(index, random_rate(), log_uniform(16), log_uniform(16), random_() & 1);
    }

    // Two meters that alternate, for a bypass between neighbours
    configure(index + 1, 5000, 4000, 4000, true);
    for (unsigned i = 0; i < 400; i++) {
      if (!request_valid_) present(index + (i & 1), random_bytes() % 1600, random_() & 3, now_ns());
      step();
    }
    drain();
    read(index);
    read(index + 1);
  }

  // Timestamps older than, equal to and far beyond the last update
  void time_edges() {
    std::printf("case time_edges\n");
    const unsigned index = 777;
    configure(index, 8192, 1500, 3000, false);
    const uint64_t t = now_ns() + 100000;
    operate(index, 1000, 0, t);
    operate(index, 1000, 0, t);
    operate(index, 1000, 0, t - 1);
    operate(index, 1000, 0, t - 90000);
    read(index);

    // Idle for more than 2^32 ns, which saturates at full buckets
    configure(index, 0xffffff, 0xffffff, 0xffffff, false);
    operate(index, 65535, 0, t);
    operate(index, 65535, 2, t);
    read(index);
    operate(index, 1, 0, t + (uint64_t{1} << 40));
    read(index);

    // dt itself saturates at 2^32 - 1 with a slow rate
    configure(index, 1, 0xffffff, 0, false);
    for (unsigned i = 0; i < 256; i++) {
      if (!request_valid_) present(index, 65535, 0, 0);
      while (request_valid_) step();
    }
    drain();
    read(index);
    operate(index, 1, 0, uint64_t{1} << 33);
    read(index);
    operate(index, 0, 0, kn::kTimeMask);
    read(index);
  }

  // Color-aware and color-blind modes with every pre-color
  void color_modes() {
    std::printf("case color_modes\n");
    for (unsigned aware = 0; aware < 2; aware++) {
      const unsigned index = 9000 + aware;
      configure(index, 0, 1000, 1000, aware);
      for (unsigned i = 0; i < 48; i++) operate(index, 100, i & 3, 10 + i);
      read(index);
    }
  }

  // Configure and read commands racing operations on the same meter
  void commands_in_flight() {
    std::printf("case commands_in_flight\n");
    const unsigned index = 12345;
    configure(index, 40000, 3000, 6000, false);
    for (unsigned round = 0; round < 300; round++) {
      const unsigned lead = random_() % 6;
      for (unsigned i = 0; i < lead; i++) {
        while (!present(index, random_bytes() % 1600, random_() & 3, now_ns())) step();
        while (request_valid_) step();
      }
      if (round % 3 == 0) {
        issue_command(Command{true, index, random_rate(), log_uniform(14), log_uniform(14), static_cast<bool>(random_() & 1)});
      } else {
        issue_command(Command{false, index, 0, 0, 0, false});
      }
      const unsigned trail = random_() % 6;
      for (unsigned i = 0; i < trail; i++) {
        while (!present(index, random_bytes() % 1600, random_() & 3, now_ns())) step();
        while (request_valid_) step();
      }
      drain();
    }
    read(index);
  }

  // Throughput with every thread offering, on many meters and on one
  void issue_rate(const char* name, bool one_meter) {
    std::printf("case %s\n", name);
    std::vector<unsigned> meters;
    for (unsigned i = 0; i < 64; i++) meters.push_back(one_meter ? 100 : 200 + i * 37);
    for (unsigned i = 0; i < (one_meter ? 1u : 64u); i++) configure(meters[i], random_rate(), 50000, 50000, false);

    const unsigned target = 4000;
    const uint64_t start_ops = accepted_ops_;
    uint64_t first = 0;
    latency_accept_ = 0;
    latency_present_ = 0;
    latency_count_ = 0;
    const uint64_t scrubs = scrubs_;
    scrub_walk(meters);
    while (accepted_ops_ - start_ops < target) {
      if (!request_valid_) present(meters[random_() % 64], random_bytes() % 1600, 0, now_ns());
      step();
      if (first == 0 && accepted_ops_ > start_ops) first = last_accept_;
    }
    const uint64_t last = last_accept_;
    scrub_stop();
    drain();
    check(scrubs_ - scrubs <= 1, "no scrub read while requests are offered", std::to_string(scrubs_ - scrubs));
    const double cycles_per_op = static_cast<double>(last - first) / (target - 1);
    const double latency = static_cast<double>(latency_accept_) / std::max<uint64_t>(latency_count_, 1);
    std::printf("  %.3f cycles per operation, mean latency %.2f cycles from acceptance\n", cycles_per_op, latency);
    char text[96];
    std::snprintf(text, sizeof text, "%.3f cycles per operation", cycles_per_op);
    check(cycles_per_op <= 2.0, "one operation per 2 cycles", text);
    std::snprintf(text, sizeof text, "%.2f cycles", latency);
    check(latency < 16.0, "mean latency under 16 cycles", text);
    read(meters[0]);
  }

  // Latency from the first cycle a request is presented, at about a packet's rate
  void latency_at_load() {
    std::printf("case latency_at_load\n");
    for (unsigned i = 0; i < 32; i++) configure(300 + i, random_rate(), 20000, 20000, false);
    latency_present_ = 0;
    latency_count_ = 0;
    const uint64_t start_ops = accepted_ops_;
    while (accepted_ops_ - start_ops < 3000) {
      if (!request_valid_ && random_() % 4 == 0) present(300 + random_() % 32, random_bytes() % 1600, 0, now_ns());
      step();
    }
    drain();
    const double latency = static_cast<double>(latency_present_) / std::max<uint64_t>(latency_count_, 1);
    std::printf("  mean latency %.2f cycles from issue\n", latency);
    char text[64];
    std::snprintf(text, sizeof text, "%.2f cycles", latency);
    check(latency < 16.0, "mean issue-to-result latency under 16 cycles", text);
  }

  // Counter outputs agree with the operations seen
  void counters() {
    std::printf("case counters\n");
    char text[96];
    std::snprintf(text, sizeof text, "%" PRIu64 " counted, %" PRIu64 " accepted", ops_counted_, accepted_ops_);
    check(ops_counted_ == accepted_ops_, "METER_OPS events", text);
    std::snprintf(text, sizeof text, "%" PRIu64 " counted, %" PRIu64 " refused", refused_counted_, refused_expected_);
    check(refused_counted_ == refused_expected_ && refused_expected_ > 0, "METER_REFUSED events", text);
    check(answered_ops_ == accepted_ops_, "every operation answered once");
  }

  // Reset in mid-traffic, then an operation in the first cycle after it ends
  void reset_in_traffic() {
    std::printf("case reset_in_traffic\n");
    const unsigned idle_meter = 15000;
    configure(idle_meter, 8192, 10000, 10000, false);
    operate(idle_meter, 100, 0, now_ns());
    for (unsigned i = 0; i < 16; i++) configure(400 + i, random_rate(), 5000, 5000, false);
    for (unsigned i = 0; i < 200; i++) {
      if (!request_valid_) present(400 + random_() % 16, random_bytes() % 1600, random_() & 3, now_ns());
      step();
    }
    for (unsigned i = 0; i < 16; i++) model_.forget(400 + i);
    reset(5);

    // First cycle out of reset
    present(idle_meter, 200, 0, now_ns());
    unsigned waited = 0;
    while (request_valid_ && waited++ < 20000) step();
    check(!request_valid_, "operation after reset accepted");
    drain();
    read(idle_meter);
    for (unsigned i = 0; i < 16; i++) configure(400 + i, random_rate(), 5000, 5000, false);
    for (unsigned i = 0; i < 16; i++) read(400 + i);
  }

  // Bit errors planted in the meter rows
  void memory_errors() {
    std::printf("case memory_errors\n");
    if (!rows_) rows_.reset(new KnMeterRows(context_, "TOP.kn_mtr_tb.u_mtr"));
    const uint64_t corrected = corrected_counted_;
    const uint64_t uncorrected = uncorrected_counted_;
    events_.clear();
    unsigned expect_corrected = 0;
    unsigned expect_uncorrected = 0;
    std::vector<unsigned> rows;
    std::vector<unsigned> sequences;

    for (unsigned trial = 0; trial < 64; trial++) {
      const unsigned index = 5000 + trial;
      const unsigned word = trial % 4;
      const unsigned kind = (trial / 4) % 4;
      const bool aware = trial & 1;
      configure(index, 20000 + trial, 3000 + trial, 4000, aware);
      operate(index, 500, 0, now_ns());
      read(index);
      rows.push_back(index);

      // Let the last write-back land, which comes a cycle after its answer
      for (unsigned i = 0; i < 4; i++) step();

      // One bit anywhere in the codeword, or two in it
      const unsigned first = random_() % 72;
      unsigned second = random_() % 72;
      while (second == first) second = random_() % 72;
      rows_->flip(index, 72 * word + first);
      const bool uncorrectable = kind >= 2;
      if (uncorrectable) rows_->flip(index, 72 * word + second);

      // Found by a request or by a read command
      const bool by_read = kind == 3;
      if (uncorrectable && word >= 2) model_.restart(index);
      if (uncorrectable && word < 2) model_.lose_configuration(index);
      if (by_read) {
        read(index);
        sequences.push_back(0);
      } else {
        operate(index, 700, aware ? trial % 3 : 0, now_ns());
        sequences.push_back(row_sequence_[index]);
      }
      expect_corrected += !uncorrectable;
      expect_uncorrected += uncorrectable;

      // The row was written back, so it is clean again
      operate(index, 100, 0, now_ns());
      read(index);
      if (uncorrectable && word < 2) {
        operate(index, 0, 0, now_ns());
        configure(index, 8192, 1000, 1000, false);
        operate(index, 200, 0, now_ns());
        read(index);
      }
    }

    char text[128];
    std::snprintf(text, sizeof text, "%" PRIu64 " corrected, %" PRIu64 " uncorrectable, expected %u and %u",
                  corrected_counted_ - corrected, uncorrected_counted_ - uncorrected, expect_corrected,
                  expect_uncorrected);
    check(corrected_counted_ - corrected == expect_corrected && uncorrected_counted_ - uncorrected == expect_uncorrected,
          "ECC counters", text);
    unsigned corr_events = 0;
    unsigned uncorr_events = 0;
    bool rows_right = true;
    for (const Event& event : events_) {
      corr_events += event.code == 0;
      uncorr_events += event.code == 1;
      rows_right = rows_right && std::find(rows.begin(), rows.end(), event.row) != rows.end();
    }
    std::snprintf(text, sizeof text, "%u corrected and %u uncorrectable events", corr_events, uncorr_events);
    check(corr_events == expect_corrected && uncorr_events == expect_uncorrected && rows_right, "error events", text);

    // Events found by requests name the request's packet, those found by reads name none
    unsigned named = 0;
    bool in_order = events_.size() == sequences.size();
    for (size_t i = 0; in_order && i < events_.size(); i++) {
      in_order = events_[i].seq == sequences[i];
      named += events_[i].seq != 0;
    }
    std::snprintf(text, sizeof text, "%u of %zu events name a packet", named, events_.size());
    std::printf("  %s\n", text);
    check(in_order && named > 0, "error events carry the requesting packet's sequence number", text);
  }

  // Table initialization gives every meter the reset configuration
  void table_init() {
    std::printf("case table_init\n");
    top_->mtr_init_start = 1;
    step();
    top_->mtr_init_start = 0;
    for (unsigned index = 0; index < kn::kMeters; index++) model_.configure(index, 0, 0, 0, false);
    unsigned waited = 0;
    while (!top_->mtr_init_busy && waited++ < 4) step();
    check(top_->mtr_init_busy, "initialization busy");

    // A request waits for the end of initialization
    const uint64_t accepted = accepted_ops_;
    present(31, 40, 0, now_ns());
    waited = 0;
    bool closed = true;
    while (top_->mtr_init_busy && waited < 40000) {
      closed = closed && !top_->cl_mtr_ready && !top_->csr_mtr_ready;
      step();
      waited++;
    }
    check(closed && accepted_ops_ == accepted, "nothing accepted during initialization");
    std::printf("  %u cycles\n", waited);
    check(!top_->mtr_init_busy, "initialization ends");
    drain();
    for (unsigned i = 0; i < 40; i++) {
      const unsigned index = random_() % kn::kMeters;
      read(index);
      operate(index, i % 5 == 0 ? 0 : 1 + random_() % 1500, random_() & 3, now_ns());
    }
    read(0);
    read(kn::kMeters - 1);
  }

  // A meter that was never written still answers once
  void never_written() {
    std::printf("case never_written\n");
    for (unsigned i = 0; i < 8; i++) {
      operate(16000 + i, 100, 0, now_ns());
      read(16000 + i);
    }
  }

  // One meter call of a packet, returning the color it got
  unsigned call(unsigned index, unsigned bytes, uint64_t timestamp, const Packet& packet) {
    last_color_ = 99;
    operate(index, bytes, 0, timestamp, &packet);
    return last_color_;
  }

  // Tokens of a meter as a read command returns them
  struct Tokens {
    uint64_t tc;
    uint64_t te;
    uint64_t last;
    bool operator==(const Tokens& other) const { return tc == other.tc && te == other.te && last == other.last; }
  };

  Tokens tokens(unsigned index) {
    read(index);
    return Tokens{last_read_tc_, last_read_te_, last_read_last_};
  }

  // The call field as the cluster sends it: the call count stops at the journal's depth
  static Packet packet_call(unsigned context, unsigned sequence, unsigned call, bool reissued) {
    return Packet{context, sequence, std::min(call, kn::kJournalCalls), reissued};
  }

  // Dispatch beat 0 of a packet on the dispatch bus, as the meter unit sees it
  void dispatch(unsigned context, bool reissued) {
    top_->dsp_mtr_valid = 1;
    top_->dsp_mtr_beat = 0;
    top_->dsp_mtr_ctx = context;
    top_->dsp_mtr_reissue = reissued;
    if (!reissued) journal_.dispatch(context);
    step();
    top_->dsp_mtr_beat = 1;
    top_->dsp_mtr_reissue = 0;
    step();
    top_->dsp_mtr_valid = 0;
  }

  // Compare a meter's tokens with the model and return them
  Tokens model_tokens(unsigned index, const char* what) {
    const Tokens seen = tokens(index);
    const kn::MeterState& meter = model_.state(index);
    char text[160];
    std::snprintf(text, sizeof text, "meter %u Tc %" PRIu64 " Te %" PRIu64 ", model %" PRIu64 " %" PRIu64, index,
                  seen.tc, seen.te, meter.tc, meter.te);
    check(meter.known && seen.tc == meter.tc && seen.te == meter.te && seen.last == meter.last, what, text);
    return seen;
  }

  // A packet reissued after an engine failure gets its first run's colors without charging
  void journal_directed() {
    std::printf("case journal_directed\n");
    const unsigned first = 6000;
    const unsigned second = 6001;
    const unsigned context = 200;
    configure(first, 2000, 3000, 2000, false);
    configure(second, 100, 1500, 1500, true);
    const uint64_t t = now_ns();

    // First run: three calls
    dispatch(context, false);
    const unsigned sizes[3] = {1400, 900, 1700};
    const unsigned meters[3] = {first, second, first};
    unsigned colors[3];
    for (unsigned i = 0; i < 3; i++) colors[i] = call(meters[i], sizes[i], t + i, packet_call(context, 300, i, false));
    std::printf("  first run colors %u %u %u\n", colors[0], colors[1], colors[2]);
    const Tokens first_before = tokens(first);
    const Tokens second_before = tokens(second);

    // Reissue: the same colors, and the meters keep their tokens
    dispatch(context, true);
    const uint64_t journal_before = journal_answers_;
    for (unsigned i = 0; i < 3; i++) {
      const unsigned seen = call(meters[i], sizes[i], t + 500 + i, packet_call(context, 300, i, true));
      check(seen == colors[i], "reissued call gets the journaled color",
            std::to_string(seen) + " after " + std::to_string(colors[i]));
    }
    check(journal_answers_ - journal_before == 3, "three answers from the journal");
    check(tokens(first) == first_before, "first meter unchanged by the reissue");
    check(tokens(second) == second_before, "second meter unchanged by the reissue");

    // A call the first run did not reach is charged
    call(second, 100, t + 600, packet_call(context, 300, 3, true));
    check(!(tokens(second) == second_before), "a call beyond the first run is charged");

    // A new packet on the same context is charged, and so is a reissue of another sequence number
    const Tokens before_new = tokens(first);
    dispatch(context, false);
    call(first, 64, t + 700, packet_call(context, 301, 0, false));
    const Tokens after_new = tokens(first);
    check(!(after_new == before_new), "a new packet on the same context is charged");
    call(first, 64, t + 800, packet_call(context, 302, 0, true));
    check(!(tokens(first) == after_new), "a reissue of another packet is charged");
    call(first, 64, t + 900, packet_call(context, 302, 0, true));
    check(journal_answers_ - journal_before == 4, "the journal then answers that packet");
    model_tokens(first, "tokens as the model says");
    model_tokens(second, "tokens as the model says");
  }

  // A context given to a new packet whose first run makes no meter call. The earlier packet
  // of the context had the same 9-bit sequence number, so only the dropped row keeps its
  // colors from the reissue.
  void journal_context_reuse() {
    std::printf("case journal_context_reuse\n");
    const unsigned meter = 6010;
    const unsigned context = 17;
    const unsigned sequence = 77;
    configure(meter, 500, 4000, 3000, false);
    const uint64_t t = now_ns();

    // Earlier packet: two calls, journaled
    dispatch(context, false);
    const unsigned early0 = call(meter, 1500, t, packet_call(context, sequence, 0, false));
    const unsigned early1 = call(meter, 1500, t + 1, packet_call(context, sequence, 1, false));
    std::printf("  earlier packet colors %u %u\n", early0, early1);
    model_tokens(meter, "tokens after the earlier packet");

    // The next packet with that sequence number on the context makes no call in its first run
    dispatch(context, false);
    check(!journal_.valid(context), "model drops the row at dispatch");
    dispatch(context, true);

    // Its reissue is charged, and a second reissue is answered from what the first one journaled
    const uint64_t journal_before = journal_answers_;
    const Tokens before = tokens(meter);
    const unsigned late0 = call(meter, 1500, t + 2, packet_call(context, sequence, 0, true));
    const unsigned late1 = call(meter, 1500, t + 3, packet_call(context, sequence, 1, true));
    std::printf("  reissue colors %u %u\n", late0, late1);
    check(journal_answers_ == journal_before, "no answer from the earlier packet's row");
    check(!(tokens(meter) == before), "the reissue is charged");
    const Tokens charged = model_tokens(meter, "tokens after the reissue");
    dispatch(context, true);
    check(call(meter, 1500, t + 4, packet_call(context, sequence, 0, true)) == late0, "second reissue, call 0");
    check(call(meter, 1500, t + 5, packet_call(context, sequence, 1, true)) == late1, "second reissue, call 1");
    check(journal_answers_ - journal_before == 2, "second reissue answered from the journal");
    check(tokens(meter) == charged, "second reissue charges nothing");
    model_tokens(meter, "tokens after the second reissue");

    // A first run never takes a color from the journal, whatever its call fields say
    dispatch(context, false);
    call(meter, 1500, t + 6, packet_call(context, sequence, 0, false));
    check(journal_answers_ - journal_before == 2, "a first run is charged");
    model_tokens(meter, "tokens after a first run");
  }

  // Six calls in a first run and in its reissue: four are charged and journaled, and the
  // last two are refused both times
  void journal_six_calls() {
    std::printf("case journal_six_calls\n");
    const unsigned meter = 6020;
    const unsigned other = 6021;
    const unsigned context = 201;
    configure(meter, 0, 60000, 0, false);
    configure(other, 4000, 3000, 3000, true);
    const uint64_t t = now_ns();
    const uint64_t refused_before = refused_counted_;

    dispatch(context, false);
    unsigned colors[6];
    for (unsigned i = 0; i < 6; i++) colors[i] = call(meter, 1000, t, packet_call(context, 40, i, false));
    std::printf("  first run colors %u %u %u %u %u %u\n", colors[0], colors[1], colors[2], colors[3], colors[4],
                colors[5]);
    check(colors[4] == kn::kRefused && colors[5] == kn::kRefused, "calls 5 and 6 refused");
    const Tokens after_six = model_tokens(meter, "tokens after the first run");
    check(after_six.tc == (uint64_t{60000 - 4000} << 16), "four calls charged");

    dispatch(context, true);
    const uint64_t journal_six = journal_answers_;
    for (unsigned i = 0; i < 6; i++) {
      const unsigned seen = call(meter, 1000, t, packet_call(context, 40, i, true));
      check(seen == colors[i], "reissue gets the first run's answer",
            std::to_string(i) + ": " + std::to_string(seen) + " after " + std::to_string(colors[i]));
    }
    check(journal_answers_ - journal_six == 4, "four answers from the journal");
    check(tokens(meter) == after_six, "the reissue charges nothing");
    model_tokens(meter, "tokens after the reissue");

    // A first run of two calls whose reissue makes six: two from the journal, two charged and
    // journaled, two refused
    dispatch(context, false);
    unsigned early[2];
    for (unsigned i = 0; i < 2; i++) early[i] = call(other, 700, t + 10 + i, packet_call(context, 41, i, false));
    dispatch(context, true);
    const uint64_t journal_before = journal_answers_;
    unsigned late[6];
    for (unsigned i = 0; i < 6; i++) late[i] = call(other, 700, t + 20 + i, packet_call(context, 41, i, true));
    check(late[0] == early[0] && late[1] == early[1], "calls of the first run from the journal");
    check(late[4] == kn::kRefused && late[5] == kn::kRefused, "calls past four refused on the reissue");
    check(journal_answers_ - journal_before == 2, "two answers from the journal");
    model_tokens(other, "tokens after the longer reissue");
    dispatch(context, true);
    for (unsigned i = 0; i < 6; i++) {
      check(call(other, 700, t + 30 + i, packet_call(context, 41, i, true)) == late[i], "third run repeats the second");
    }
    check(journal_answers_ - journal_before == 6, "four more answers from the journal");
    model_tokens(other, "tokens after the third run");

    drain();
    char text[64];
    std::snprintf(text, sizeof text, "%" PRIu64 " counted", refused_counted_ - refused_before);
    check(refused_counted_ - refused_before == 8, "eight refused calls counted", text);
  }

  // Packets cut short by engine failures and reissued, on contexts that share meters
  void journal_random() {
    std::printf("case journal_random\n");
    constexpr unsigned kContexts = 24;
    constexpr unsigned kMeters = 6;
    for (unsigned i = 0; i < kMeters; i++) configure(6100 + i, random_rate(), log_uniform(16), log_uniform(16), random_() & 1);

    struct Flow {
      unsigned sequence = 0;
      unsigned calls = 0;
      unsigned done = 0;
      unsigned limit = 0;
      bool reissued = false;
      unsigned meters[8] = {};
      unsigned bytes[8] = {};
    };
    Flow flows[kContexts];
    auto start = [&](Flow& flow, unsigned context) {
      dispatch(40 + context, false);
      flow.sequence = (flow.sequence + 1 + random_() % 40) & kn::kSequenceMask;
      flow.calls = 1 + random_() % 7;
      flow.done = 0;
      flow.reissued = false;
      flow.limit = random_() % 3 == 0 ? random_() % flow.calls : flow.calls;
      for (unsigned i = 0; i < flow.calls; i++) {
        flow.meters[i] = 6100 + random_() % kMeters;
        flow.bytes[i] = random_bytes() % 1600;
      }
    };
    for (unsigned context = 0; context < kContexts; context++) start(flows[context], context);

    // Each context has one call in flight at most, as a thread does
    const uint64_t journal_before = journal_answers_;
    unsigned packets = 0;
    unsigned reissues = 0;
    std::vector<bool> busy(kContexts, false);
    std::vector<int> thread_context(kThreads, -1);
    while (packets < 3000) {
      for (unsigned thread = 0; thread < kThreads; thread++) {
        if (thread_context[thread] >= 0 && !threads_[thread].busy && !(request_valid_ && request_.thread == thread)) {
          busy[thread_context[thread]] = false;
          thread_context[thread] = -1;
        }
      }
      if (!request_valid_) {
        const unsigned context = random_() % kContexts;
        Flow& flow = flows[context];
        if (!busy[context]) {
          if (flow.done == flow.limit) {
            // Cut short: run the packet again from its first call, else start the next one
            if (flow.limit < flow.calls) {
              flow.limit = random_() % 4 == 0 ? flow.done + random_() % (flow.calls - flow.done + 1) : flow.calls;
              flow.done = 0;
              flow.reissued = true;
              dispatch(40 + context, true);
              reissues++;
            } else {
              start(flow, context);
              packets++;
            }
          } else {
            const Packet packet = packet_call(40 + context, flow.sequence, flow.done, flow.reissued);
            if (present(flow.meters[flow.done], flow.bytes[flow.done], random_() & 3, now_ns(), &packet)) {
              busy[context] = true;
              thread_context[request_.thread] = static_cast<int>(context);
              flow.done++;
            }
          }
        }
      }
      step();
    }
    drain();
    for (unsigned i = 0; i < kMeters; i++) read(6100 + i);
    std::printf("  %u packets, %u reissues, %" PRIu64 " answers from the journal\n", packets, reissues,
                journal_answers_ - journal_before);
    check(journal_answers_ > journal_before, "the journal answered reissued calls");
    for (unsigned i = 0; i < kMeters; i++) model_tokens(6100 + i, "tokens as the model says");
  }

  // Scrub reads correct and rewrite a single-bit error, and restart a meter after a double one
  void scrub_errors() {
    std::printf("case scrub_errors\n");
    if (!rows_) rows_.reset(new KnMeterRows(context_, "TOP.kn_mtr_tb.u_mtr"));
    for (unsigned trial = 0; trial < 24; trial++) {
      const unsigned index = 7000 + trial * 613 % 9000;
      const unsigned word = trial % 4;
      const bool uncorrectable = (trial / 4) % 2 == 1;
      configure(index, 30000 + trial, 2000 + trial, 3000, trial & 1);
      operate(index, 500, 0, now_ns());
      for (unsigned i = 0; i < 4; i++) step();

      const unsigned bit = 72 * word + random_() % 72;
      const bool original = rows_->get(index, bit);
      rows_->flip(index, bit);
      unsigned second = 72 * word + random_() % 72;
      while (second == bit) second = 72 * word + random_() % 72;
      if (uncorrectable) {
        rows_->flip(index, second);
        if (word >= 2) model_.restart(index);
        else model_.lose_configuration(index);
      }

      const uint64_t corrected = corrected_counted_;
      const uint64_t uncorrected = uncorrected_counted_;
      events_.clear();
      scrub_now(index);
      const std::string where = "meter " + std::to_string(index) + " word " + std::to_string(word);
      check(corrected_counted_ - corrected == (uncorrectable ? 0u : 1u), "scrub counts a corrected error once", where);
      check(uncorrected_counted_ - uncorrected == (uncorrectable ? 1u : 0u), "scrub counts an uncorrectable error",
            where);
      check(events_.size() == 1 && events_[0].row == index && events_[0].code == (uncorrectable ? 1u : 0u),
            "scrub logs one event", where);
      if (!uncorrectable) check(rows_->get(index, bit) == original, "scrub rewrites the corrected row", where);

      // The row is clean now, and the meter holds what the model holds
      read(index);
      operate(index, 300, 0, now_ns());
      read(index);
      check(corrected_counted_ - corrected == (uncorrectable ? 0u : 1u) &&
                uncorrected_counted_ - uncorrected == (uncorrectable ? 1u : 0u),
            "the rewritten row reads clean", where);
      if (uncorrectable && word < 2) configure(index, 8192, 1000, 1000, false);
    }
  }

  // Bursts of rows with several bad codewords each, read back to back, count every codeword
  void ecc_burst() {
    std::printf("case ecc_burst\n");
    if (!rows_) rows_.reset(new KnMeterRows(context_, "TOP.kn_mtr_tb.u_mtr"));
    std::vector<unsigned> rows;
    for (unsigned i = 0; i < 48; i++) rows.push_back(10000 + i * 37);
    for (unsigned index : rows) configure(index, random_rate(), 4000, 4000, false);
    for (unsigned i = 0; i < 4; i++) step();

    // Every word of the first rows has one bad bit, later rows mix in double errors
    uint64_t expect_corrected = 0;
    uint64_t expect_uncorrected = 0;
    for (unsigned n = 0; n < rows.size(); n++) {
      const unsigned index = rows[n];
      for (unsigned word = 0; word < 4; word++) {
        const unsigned kind = n < 16 ? 1 : random_() % 3;
        if (kind == 0) continue;
        const unsigned first = random_() % 72;
        rows_->flip(index, 72 * word + first);
        if (kind == 2) {
          rows_->flip(index, 72 * word + (first + 1 + random_() % 71) % 72);
          if (word >= 2) model_.restart(index);
          else model_.lose_configuration(index);
          expect_uncorrected++;
        } else {
          expect_corrected++;
        }
      }
    }

    // Requests on even rows and scrub reads of odd rows, offered together
    const uint64_t corrected = corrected_counted_;
    const uint64_t uncorrected = uncorrected_counted_;
    const uint64_t start = cycle_;
    std::vector<unsigned> odd;
    for (unsigned n = 1; n < rows.size(); n += 2) odd.push_back(rows[n]);
    scrub_walk(odd);
    for (unsigned n = 0; n < rows.size(); n += 2) {
      while (!present(rows[n], 100, 0, now_ns())) step();
      while (request_valid_) step();
    }
    while (scrubs_walked() < odd.size()) step();
    scrub_stop();
    drain();
    const uint64_t cycles = cycle_ - start;
    char text[160];
    std::snprintf(text, sizeof text, "%" PRIu64 " corrected and %" PRIu64 " uncorrectable, expected %" PRIu64
                  " and %" PRIu64 ", %" PRIu64 " cycles",
                  corrected_counted_ - corrected, uncorrected_counted_ - uncorrected, expect_corrected,
                  expect_uncorrected, cycles);
    std::printf("  %s\n", text);
    check(corrected_counted_ - corrected == expect_corrected && uncorrected_counted_ - uncorrected == expect_uncorrected,
          "every codeword error counted once", text);
    for (unsigned index : rows) {
      read(index);
      if (model_.state(index).lost) configure(index, 8192, 1000, 1000, false);
    }
    check(corrected_counted_ - corrected == expect_corrected, "rows rewritten clean");
  }

  // Scrub reads under traffic take only free slots and never put back an older row
  void scrub_in_traffic() {
    std::printf("case scrub_in_traffic\n");
    std::vector<unsigned> meters;
    for (unsigned i = 0; i < 6; i++) meters.push_back(11000 + i);
    for (unsigned index : meters) configure(index, random_rate(), 30000, 30000, random_() & 1);
    const uint64_t scrubs = scrubs_;
    scrub_walk(meters);
    for (unsigned i = 0; i < 20000; i++) {
      if (!request_valid_ && random_() % 100 < 60) {
        present(meters[random_() % meters.size()], random_bytes() % 1600, random_() & 3, now_ns());
      }
      step();
    }
    scrub_stop();
    drain();
    for (unsigned index : meters) read(index);
    std::printf("  %" PRIu64 " scrub reads\n", scrubs_ - scrubs);
    check(scrubs_ - scrubs > 1000, "scrub reads find free slots in traffic");
  }

  uint64_t scrubs_walked() const { return scrub_walk_next_ >= 1 ? scrub_walk_next_ - 1 : 0; }

  uint64_t cycle() const { return cycle_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vkn_mtr_tb> top_;
  std::mt19937_64 random_;
  kn::MeterModel model_;
  kn::MeterJournal journal_;
  unsigned next_sequence_[kThreads] = {};
  uint64_t journal_answers_ = 0;
  unsigned last_color_ = 0;
  uint64_t last_read_tc_ = 0;
  uint64_t last_read_te_ = 0;
  uint64_t last_read_last_ = 0;
  Pending threads_[kThreads];
  Request request_;
  bool request_valid_ = false;
  bool request_taken_ = false;
  bool command_taken_ = false;
  Command command_;
  bool command_valid_ = false;
  std::deque<Expectation> answers_;
  uint64_t cycle_ = 0;
  uint64_t time_base_ = 1000;
  uint64_t accepted_ops_ = 0;
  uint64_t answered_ops_ = 0;
  uint64_t ops_counted_ = 0;
  uint64_t refused_counted_ = 0;
  uint64_t refused_expected_ = 0;
  uint64_t corrected_counted_ = 0;
  uint64_t uncorrected_counted_ = 0;
  std::vector<Event> events_;
  std::map<unsigned, unsigned> row_sequence_;
  std::unique_ptr<KnMeterRows> rows_;
  bool scrub_valid_ = false;
  bool scrub_taken_ = false;
  bool scrub_walk_ = false;
  std::vector<unsigned> scrub_walk_rows_;
  uint64_t scrub_walk_next_ = 0;
  uint64_t scrubs_ = 0;
  uint64_t last_accept_ = 0;
  uint64_t latency_accept_ = 0;
  uint64_t latency_present_ = 0;
  uint64_t latency_count_ = 0;
  unsigned colors_[4] = {0, 0, 0, 0};
  uint64_t reset_end_ = 0;
  unsigned last_index_ = 0;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  MeterBench bench(context.get());
  KN_COVER_DECLARE("kn_mtr_bench", {
      {"never_written", "request_unknown_meter", "read_unknown_meter"},
      {"time_edges", "timestamp_equal", "timestamp_older", "interval_capped"},
      {"color_modes", "aware_precolor_3", "aware_precolor_yellow", "blind_precolor_ignored"},
      {"same_meter_bursts", "same_meter_back_to_back", "timestamp_older"},
      {"commands_in_flight", "command_meets_request"},
      {"random_traffic", "same_meter_back_to_back", "timestamp_older", "interval_capped", "command_meets_request"},
      {"issue_rate_many_meters", "accepted_two_cycles_apart"},
      {"issue_rate_one_meter", "accepted_two_cycles_apart", "same_meter_back_to_back"},
      {"latency_at_load", "answer_within_16_cycles"},
      {"any", "ops_pulse", "refused_pulse"},
      {"reset_in_traffic", "reset_with_request_in_flight", "answer_to_first_cycle_request"},
  });

  bench.power_on();
  kn_cover_case("never_written");
  bench.never_written();
  kn_cover_case("time_edges");
  bench.time_edges();
  kn_cover_case("color_modes");
  bench.color_modes();
  kn_cover_case("same_meter_bursts");
  bench.same_meter_bursts();
  kn_cover_case("commands_in_flight");
  bench.commands_in_flight();
  kn_cover_case("random_traffic");
  bench.random_traffic("random_traffic", 200000, 8, 120, 70, 20);
  kn_cover_case("journal_directed");
  bench.journal_directed();
  kn_cover_case("journal_context_reuse");
  bench.journal_context_reuse();
  kn_cover_case("journal_six_calls");
  bench.journal_six_calls();
  kn_cover_case("journal_random");
  bench.journal_random();
  kn_cover_case("issue_rate_many_meters");
  bench.issue_rate("issue_rate_many_meters", false);
  kn_cover_case("issue_rate_one_meter");
  bench.issue_rate("issue_rate_one_meter", true);
  kn_cover_case("latency_at_load");
  bench.latency_at_load();
  kn_cover_case("memory_errors");
  bench.memory_errors();
  kn_cover_case("scrub_errors");
  bench.scrub_errors();
  kn_cover_case("ecc_burst");
  bench.ecc_burst();
  kn_cover_case("scrub_in_traffic");
  bench.scrub_in_traffic();
  kn_cover_case("counters");
  bench.counters();
  kn_cover_case("table_init");
  bench.table_init();
  kn_cover_case("reset_in_traffic");
  bench.reset_in_traffic();

  std::printf("%" PRIu64 " cycles\n", bench.cycle());
  std::printf("%u passed, %u failed\n", bench.passed(), bench.failed());
  return bench.failed() ? 1 : 0;
}
