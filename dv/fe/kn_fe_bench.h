// Front-end testbench environment
#ifndef KN_FE_BENCH_H
#define KN_FE_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "kn_parse_model.h"

class Vkn_fe_tb;
class VerilatedContext;
class KnRamBackdoor;

namespace kn {

constexpr unsigned kCells = 2048;
constexpr unsigned kCellBytes = 128;
constexpr unsigned kSeqSlots = 512;
constexpr unsigned kContexts = 256;
constexpr unsigned kHostPort = 15;
constexpr unsigned kCounters = 32;
constexpr unsigned kUcodeWords = 64;

enum Counter : unsigned {
  kCntRxFrames = 0,
  kCntDropMacError = 1,
  kCntDropNoCell = 2,
  kCntDropRunt = 3,
  kCntDropOversize = 4,
  kCntDropDisabled = 5,
  kCntInjectFrames = 6,
  kCntMalformed = 7,
  kCntEccCorrected = 20,
  kCntEccUncorrected = 21,
};

enum class Pace { kLine, kBackToBack, kFixed };

struct FrameSpec {
  std::string name;
  std::vector<uint8_t> data;
  unsigned port = 0;
  uint64_t timestamp = 0;
  bool mac_error = false;
  Pace pace = Pace::kLine;
  double interval = 0;
  unsigned idle_before = 0;
};

// A frame that was given a sequence number and is tracked to its free
struct Packet {
  int id = 0;
  FrameSpec frame;
  bool host = false;
  unsigned seq = 0;
  ParseResult expect;
  uint64_t last_beat_cycle = 0;
  uint64_t out_cycle = 0;
  bool reported_late = false;
  unsigned head = 0;
  unsigned cells = 0;
  std::array<uint32_t, 4> desc{};
  std::map<unsigned, unsigned> uncorrectable;  // chain position to half mask
};

struct Source {
  bool host = false;
  std::deque<FrameSpec> queue;
  bool active = false;
  unsigned beat = 0;
  bool enable_at_first = false;
  uint64_t first_cycle = 0;
  double next_start = 0;
  uint64_t idle_until = 0;
  uint64_t beats_accepted = 0;
  uint64_t frames_done = 0;
  bool offered = false;
  bool over = false;
  unsigned max_at_first = 0;
};

struct BufferEvent {
  uint64_t cycle = 0;
  unsigned code = 0;
  unsigned row = 0;
};

struct RateSample {
  unsigned packets = 0;
  uint64_t first_out = 0;
  uint64_t last_out = 0;
  uint64_t first_latency = 0;
  uint64_t last_latency = 0;
  double cycles_per_packet() const;
};

class Bench {
 public:
  Bench(VerilatedContext *context, uint64_t seed);
  ~Bench();

  // Configuration seen by the units
  bool rx_enable = false;
  unsigned min_frame = 60;
  unsigned max_frame = 9216;
  ParseConfig parse;

  // Dispatcher and transmit behaviour
  double out_ready_probability = 1.0;
  unsigned context_return_delay = 16;
  bool hold_contexts = false;
  bool hold_tx = false;
  bool hold_frees = false;
  bool hold_releases = false;
  bool read_cells = true;
  bool strict_capacity = false;

  // Sources wait between two beats while held
  bool hold_mac = false;
  bool hold_inject = false;

  // Reset, initialization and microcode
  void reset(unsigned cycles = 8);
  bool wait_init(uint64_t limit = 20000);
  void load_microcode();
  void load_program(const std::vector<uint32_t> &program);

  // Changes a case makes to the model's result for a program other than the standard one
  std::function<void(const FrameSpec &, ParseResult &)> adjust_expect;

  // Traffic
  void send(const FrameSpec &frame, bool host = false);
  void reissue(const std::shared_ptr<Packet> &packet, bool buffer_error);
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t limit);
  bool drain(uint64_t limit = 400000);
  bool quiet() const;

  // Packet buffer backdoor
  bool corrupt_cell(unsigned cell, unsigned bits, unsigned half);

  // Checks and results
  void error(const std::string &text);
  unsigned error_count() const { return errors_; }
  void check_counters();
  void expect_counter(unsigned index, uint64_t count) { expected_counters_[index] += count; }
  uint64_t counter(unsigned index) const { return seen_counters_[index]; }
  uint64_t expected_counter(unsigned index) const { return expected_counters_[index]; }
  uint64_t cycle() const { return cycle_; }
  uint32_t age_now() const;
  bool init_done() const;
  unsigned free_count() const;
  uint64_t mac_beats() const { return mac_.beats_accepted; }
  uint64_t host_beats() const { return host_.beats_accepted; }
  uint64_t host_frames() const { return host_.frames_done; }
  uint64_t inject_ready_violations() const { return inject_ready_violations_; }
  uint64_t mac_frames() const { return mac_.frames_done; }
  const std::vector<std::shared_ptr<Packet>> &delivered() const { return delivered_; }
  std::vector<std::shared_ptr<Packet>> held_packets() const;
  RateSample rate(int first_id, int last_id) const;
  uint64_t read_stalls() const { return read_stalls_; }
  uint64_t reads_issued() const { return reads_issued_; }
  const std::vector<BufferEvent> &buffer_events() const { return buffer_events_; }
  void set_read_flood(bool flood, unsigned cell = 0) {
    read_flood_ = flood;
    flood_cell_ = cell;
  }

 private:
  struct ReadRequest {
    std::shared_ptr<Packet> packet;
    unsigned position = 0;
    unsigned cell = 0;
    bool flood = false;
  };

  struct Reissue {
    std::shared_ptr<Packet> packet;
    unsigned context = 0;
    bool buffer_error = false;
  };

  void drive();
  void drive_source(Source &source);
  void sample();
  void sample_source(Source &source);
  void frame_done(Source &source, const FrameSpec &frame);
  void sample_output();
  void compare_output(const std::shared_ptr<Packet> &packet, bool reissued, bool buffer_error);
  void cover_output(const Packet &packet, const ParseResult &expect);
  void cover_frame_end(const Source &source, const FrameSpec &frame, int drop);
  void sample_read_answer();
  void advance_tx();
  void clear_state();
  unsigned cells_for(size_t length) const { return unsigned((length + kCellBytes - 1) / kCellBytes); }

  Vkn_fe_tb *top_;
  VerilatedContext *context_;
  std::mt19937_64 random_;
  std::unique_ptr<KnRamBackdoor> buffer_ram_;
  uint64_t cycle_ = 0;
  uint64_t last_out_cycle_ = 0;
  std::array<uint8_t, kKeyBytes> last_out_key_{};
  size_t last_out_length_ = 0;
  uint32_t last_age_ = 0;
  uint64_t cycle_limit_ = 2000000;
  unsigned errors_ = 0;
  int next_id_ = 0;

  Source mac_;
  Source host_;
  unsigned next_seq_ = 0;
  unsigned cells_held_ = 0;
  unsigned seqs_in_flight_ = 0;
  std::deque<std::shared_ptr<Packet>> expected_;
  std::vector<std::shared_ptr<Packet>> delivered_;

  // Context pool
  std::deque<unsigned> free_contexts_;
  std::set<unsigned> parser_contexts_;
  std::multimap<uint64_t, unsigned> returning_contexts_;
  std::deque<Reissue> reissues_;
  std::map<unsigned, Reissue> reissue_expected_;

  // Transmit side
  std::deque<std::shared_ptr<Packet>> tx_jobs_;
  std::shared_ptr<Packet> tx_current_;
  unsigned tx_position_ = 0;
  unsigned tx_next_cell_ = 0;
  bool tx_waiting_ = false;
  std::deque<ReadRequest> read_issue_;
  std::deque<ReadRequest> read_pending_;
  std::deque<std::shared_ptr<Packet>> free_queue_;
  std::deque<std::shared_ptr<Packet>> release_queue_;
  std::multimap<uint64_t, unsigned> freeing_cells_;
  bool read_flood_ = false;
  unsigned flood_cell_ = 0;
  uint64_t read_stalls_ = 0;
  uint64_t reads_issued_ = 0;
  uint64_t ready_violations_ = 0;
  uint64_t inject_ready_violations_ = 0;
  bool out_ready_ = true;

  std::array<uint64_t, kCounters> expected_counters_{};
  std::array<uint64_t, kCounters> seen_counters_{};
  std::vector<BufferEvent> buffer_events_;
};

double wire_cycles(size_t length);

}  // namespace kn

#endif
