// Flow-state testbench
#ifndef KN_FS_BENCH_H
#define KN_FS_BENCH_H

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

#include "kn_fs_ref.h"
#include "kn_fs_traffic.h"
#include "kn_sys_models.h"

class Vkn_fs_tb;
class VerilatedContext;

namespace kn {
namespace fs {

// A run that ends with this fault code fails its engine, and the packet runs again
constexpr unsigned kFaultParity = 8;

// Read slots of kn_flk, as the specification sizes them
constexpr int kReadSlots = 128;

// What the cluster does with a dispatched packet
struct Plan {
  unsigned delay = 40;
  unsigned disposition = kDiscard;
  unsigned age_class = 0;
  uint32_t state[4] = {};
  unsigned fault = 0;
  unsigned results = 1;
  uint32_t result[2] = {1, 0};
  uint32_t scribble = 0;

  // Partner command in done bits 9:8 and 14:12. With edits_given, bank words 8 to 16 at
  // retire are edit[] instead of random words; words 22 to 25 carry partner_state.
  unsigned partner = 0;
  unsigned partner_class = 0;
  bool edits_given = false;
  uint32_t edit[9] = {};
  uint32_t partner_state[4] = {};
};

// A partner command as the reference decided it at its packet's retire
struct BenchPartner {
  uint64_t id = 0;
  unsigned seq = 0;
  PartnerOutcome outcome;
  bool logged = false;
};

struct BenchPacket {
  uint64_t id = 0;
  Frame frame;
  unsigned seq = 0;
  unsigned context = 0;
  uint64_t sent_cycle = 0;
  uint64_t arrive_cycle = 0;
  uint64_t dispatch_cycle = 0;
  bool dispatched = false;
  bool retired = false;
  bool recorded = false;
  uint64_t record_cycle = 0;
  unsigned status = 0;
  unsigned thread = 0;
  uint32_t bank[32] = {};
  uint32_t retire_bank[32] = {};
  Plan plan;

  // Outcome without dispatch: 2 drop, 3 punt
  unsigned malformed_action = 0;

  // Engine failure and reissue
  unsigned runs = 0;
  bool awaiting_reissue = false;
  uint64_t first_retire_cycle = 0;
  uint64_t retire_cycle = 0;
  uint32_t first_bank[32] = {};
};

struct BenchConfig {
  FsConfig table;
  uint64_t malformed_actions = 0;
  sys::DramConfig dram;
  unsigned threads = 64;
  uint64_t cycle_limit = 400000;
  uint64_t stall_limit = 20000;
  uint64_t seed = 1;

  // Reads the DRAM takes at once, holding arready low while it holds that many (0: no limit),
  // and with dram_read_batch until it has answered all of them
  unsigned dram_read_queue = 0;
  bool dram_read_batch = false;

  // DRAM answers DECERR to the first write of each entry line, and to every write of a line
  // while a refused write of that line is still unanswered
  bool refuse_entry_writes = false;
};

using Policy = std::function<Plan(const BenchPacket &packet, std::mt19937_64 &random)>;

class FsBench {
 public:
  FsBench(VerilatedContext *context, Vkn_fs_tb *top);

  // Reset the design and the models and apply the configuration
  void start(const BenchConfig &config);

  // Assert rst_n in mid-traffic, then rebuild the reference from DRAM
  void reset_in_traffic(unsigned cycles);

  void set_policy(const Policy &policy) { policy_ = policy; }

  // Packets sent and not yet handed to the dispatcher
  size_t queued() const { return queue_.size(); }

  // A port watcher that runs in every sampled cycle until the next start
  void set_monitor(const std::function<void()> &monitor) { monitor_ = monitor; }
  Vkn_fs_tb *top() { return top_; }
  FsRef &ref() { return *ref_; }
  VerilatedContext *context() { return context_; }
  sys::DramModel &dram() { return *dram_; }
  std::mt19937_64 &random() { return random_; }
  uint64_t cycle() const { return cycle_; }

  // Put a flow into the DRAM table as software would
  void preload(const FlowSpec &flow, const uint32_t state[4], unsigned age_class, bool poison,
               bool reply = false);
  void set_read_error(uint64_t address, bool on);

  // Offer a poison write of a line on the write channel and wait for flk_fsc_poison_done
  bool poison_write(const Line &line, uint64_t limit);

  // Read a bucket (kind 0) or an entry line (kind 1) through the aging read port
  bool age_read(unsigned kind, uint32_t index, Line *line, bool *error, uint64_t limit);

  // Offer aging reads back to back on the aging read port. Answers are kept in order with the
  // cycle they arrived in.
  struct AgeAnswer {
    Line line;
    bool error;
    uint64_t cycle;
  };
  void age_stream(unsigned kind, uint32_t index) { age_stream_.push_back({kind, index}); }
  size_t age_stream_waiting() const { return age_stream_.size(); }
  const std::vector<AgeAnswer> &age_answers() const { return age_answers_; }
  unsigned age_reads_open_peak() const { return age_reads_peak_; }

  // Offer an age check on age_dsp_*. The reference decides it when the dispatcher takes it,
  // and the outcome on dsp_age_* is checked against that decision.
  void age_check(const FlowSpec &flow, uint32_t now);
  bool age_checked() const { return age_check_state_ == kAgeIdle && age_result_ >= 0; }
  int age_result() const { return age_result_; }
  bool age_offered() const { return age_check_state_ == kAgeOffered; }
  uint64_t age_taken_cycle() const { return age_taken_cycle_; }
  uint64_t age_result_cycle() const { return age_result_cycle_; }
  void set_age_timeout(unsigned age_class, uint32_t cycles);
  uint32_t stamp_now() const { return stamp_of(timestamp_); }

  // Queue a packet for the parser side; not_before holds it back until that cycle
  uint64_t send(const FlowSpec &flow, unsigned tcp_flags, uint64_t not_before = 0);
  uint64_t send_frame(const std::vector<uint8_t> &bytes, bool syn, uint64_t not_before = 0);

  // Step the clock; run until a condition or the limits; drain until nothing is in flight
  void step();
  bool run_until(const std::function<bool()> &done, uint64_t limit);
  bool drain(uint64_t limit = 200000);

  // Check that every context came back and the DRAM table matches the reference
  void finish_checks(bool check_table);

  // Pulse cfg_table_init_start on a drained block, wait for the walk and check the buckets
  bool table_init(uint64_t limit);

  // Counter events seen on cnt_event of both units since start
  std::array<unsigned, 32> events() const;

  // Partner commands decided by the reference, PAIR_FAILED events and log entries of the
  // dispatcher, and its free counts
  const std::vector<BenchPartner> &partners() const;
  unsigned pair_failed_events() const { return dsp_events_[29]; }
  unsigned pair_failed_logs() const { return dsp_logs_; }
  unsigned free_contexts() const;
  unsigned free_locks() const;

  const BenchPacket &packet(uint64_t id) const { return packets_.at(id); }
  unsigned dispatched_count() const { return dispatched_; }
  bool dispatched(uint64_t id) const { return packets_.at(id).dispatched; }
  bool retired(uint64_t id) const { return packets_.at(id).retired; }
  void retire_now(uint64_t id);

  // Performance figures seen on the ports
  uint64_t peak_reads() const { return peak_reads_; }
  uint64_t peak_writes() const { return peak_writes_; }
  uint64_t peak_in_flight() const { return peak_in_flight_; }
  const std::vector<uint64_t> &dispatch_cycles() const { return dispatch_log_; }

  // Cache command handshake and issue stage, counted in cycles
  struct Issue {
    uint64_t offered_cycles = 0;
    uint64_t taken = 0;
    uint64_t refused = 0;
    uint64_t refused_install = 0;
    uint64_t install = 0;
    uint64_t held = 0;
    Issue operator-(const Issue &other) const {
      return {offered_cycles - other.offered_cycles, taken - other.taken, refused - other.refused,
              refused_install - other.refused_install, install - other.install, held - other.held};
    }
  };
  Issue issue() const { return issue_; }

  // Cycles in which a lookup channel or the R channel was refused, and cycles in which a
  // packet was due but every sequence number was in flight
  struct Stalls {
    uint64_t miss = 0;
    uint64_t fill = 0;
    uint64_t write = 0;
    uint64_t read_data = 0;
    uint64_t sequence = 0;
  };
  Stalls stalls() const { return stalls_; }

  // Most cycles from the AR handshake of a read to the handshake of its R beat
  uint64_t longest_read_wait() const { return longest_read_wait_; }

  // Scrub reads of cache lines, offered in order on age_fsc_scrub_*
  void scrub(unsigned row) { scrub_rows_.push_back(row); }
  bool scrubs_pending() const { return !scrub_rows_.empty(); }

  // Error-log events of kn_flk: code, sequence number and address word
  struct LogEntry {
    unsigned code;
    unsigned seq;
    uint32_t address;
  };
  const std::vector<LogEntry> &flk_log() const { return flk_log_; }

  unsigned errors() const { return errors_; }
  unsigned checks() const { return checks_; }
  void expect(bool condition, const std::string &what);
  void fail(const std::string &what);

 private:
  struct Thread {
    enum { kFree, kLoading, kRunning, kDone } state = kFree;
    uint64_t id = 0;
    uint64_t done_at = 0;
    bool held = false;
    unsigned beat0_context = 0;
    unsigned beat0_seq = 0;
    uint32_t bank[32] = {};
  };

  void drive();
  void sample();
  void on_dispatch_beat();
  void cover_dispatch(const BenchPacket &packet, unsigned status, uint32_t index);
  void cover_retire(const BenchPacket &packet);
  void on_ord_record();
  void on_reissue_offer();
  void start_retire();
  void refuse_entry_write(const sys::AxiRequest &request);
  void clear_inputs();
  bool quiet() const;

  VerilatedContext *context_;
  Vkn_fs_tb *top_;
  BenchConfig config_;
  std::unique_ptr<FsRef> ref_;
  std::unique_ptr<sys::DramModel> dram_;
  std::mt19937_64 random_{1};
  Policy policy_;
  std::function<void()> monitor_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool read_queue_full_ = false;

  std::map<uint64_t, BenchPacket> packets_;
  std::map<uint64_t, uint64_t> by_timestamp_;
  std::map<unsigned, uint64_t> by_seq_;
  std::array<bool, 512> seq_recorded_{};
  uint64_t seq_issued_ = 0;
  uint64_t seq_released_ = 0;
  uint64_t peak_in_flight_ = 0;
  std::deque<uint64_t> queue_;
  std::deque<unsigned> contexts_;
  std::set<unsigned> contexts_seen_;
  std::set<unsigned> contexts_out_;
  bool presenting_ = false;
  bool collect_contexts_ = false;
  uint64_t presented_ = 0;
  uint64_t next_id_ = 1;
  unsigned next_seq_ = 0;
  uint64_t timestamp_ = 1ull << 24;

  std::deque<std::pair<uint64_t, uint64_t>> reissues_;
  bool presenting_reissue_ = false;
  uint16_t failed_engines_ = 0;
  std::array<uint64_t, 16> failed_since_{};
  std::array<unsigned, 32> fsc_events_{};
  std::array<unsigned, 32> flk_events_{};
  std::array<unsigned, 32> dsp_events_{};
  unsigned dsp_logs_ = 0;
  mutable std::vector<BenchPartner> partners_;
  std::array<uint64_t, 256> id_by_context_{};
  std::array<uint64_t, 256> previous_by_context_{};
  uint32_t stray_events_ = 0;
  std::vector<LogEntry> flk_log_;
  bool free_slots_reported_ = false;
  bool poison_taken_ = false;
  unsigned poison_done_ = 0;
  bool age_taken_ = false;
  bool age_answered_ = false;
  Line age_line_{};
  bool age_error_ = false;
  Issue issue_;
  Stalls stalls_;
  enum { kAgeIdle, kAgeOffered, kAgeTaken } age_check_state_ = kAgeIdle;
  Key age_key_{};
  uint64_t age_hash_ = 0;
  uint32_t age_now_ = 0;
  unsigned age_allowed_ = 0;
  int age_result_ = -1;
  uint64_t age_taken_cycle_ = 0;
  uint64_t age_result_cycle_ = 0;
  std::array<uint32_t, 8> age_timeout_{};
  std::deque<unsigned> scrub_rows_;
  std::deque<std::pair<unsigned, uint32_t>> age_stream_;
  bool age_streaming_ = false;
  std::vector<AgeAnswer> age_answers_;
  unsigned age_reads_open_ = 0;
  unsigned age_reads_peak_ = 0;

  std::array<Thread, 64> threads_;
  std::deque<unsigned> retire_queue_;
  int retiring_ = -1;
  unsigned retire_beat_ = 0;
  int loading_ = -1;

  unsigned dispatched_ = 0;
  std::vector<uint64_t> dispatch_log_;
  std::map<Key, uint64_t> last_retire_by_key_;
  uint64_t writes_open_ = 0;
  std::set<uint64_t> entry_lines_written_;
  std::map<uint64_t, unsigned> refused_open_;
  uint64_t peak_reads_ = 0;
  std::array<uint64_t, kReadSlots> read_issued_{};
  uint64_t longest_read_wait_ = 0;
  uint64_t peak_writes_ = 0;
  unsigned errors_ = 0;
  unsigned printed_ = 0;
  unsigned checks_ = 0;
};

// Case setup shared by the case files

// The flow table and DRAM most cases run with: 4,096 buckets, auto-insert, 173-cycle DRAM
BenchConfig bench_config(uint64_t dram_seed);

// A retire with state words tag * 16 + i
Plan state_plan(uint32_t tag, unsigned delay, unsigned disposition, unsigned age_class);

// Plans by packet, with a default for the rest
struct PacketPlans {
  std::map<uint64_t, Plan> by_id;
  Plan fallback;

  explicit PacketPlans(const Plan &otherwise) : fallback(otherwise) {}
  void install(FsBench &bench);
};

bool await_dispatch(FsBench &bench, uint64_t id, uint64_t limit = 20000);

// Entry index that holds the flow's key in the DRAM table, or -1
int entry_of(FsBench &bench, const Key &key, uint64_t hash);
int entry_of(FsBench &bench, const FlowSpec &flow);

// Send one packet with its plan and let the block drain
uint64_t send_alone(FsBench &bench, PacketPlans &plans, const FlowSpec &flow, unsigned tcp_flags, const Plan &plan);
void check_status(FsBench &bench, uint64_t id, unsigned status, const std::string &what);

// Translated connection n: its original direction, and its reply after the source is
// rewritten to a translated address and port
FlowSpec translated_original(uint32_t n);
FlowSpec translated_reply(uint32_t n);

// A retire of connection n that rewrites its source in the first result word and carries a
// partner command, with partner state words 0x70000000 + tag * 16 + i
Plan translated_plan(uint32_t n, uint32_t tag, unsigned disposition, unsigned command, unsigned age_class,
                     unsigned partner_class);

// An IPv4 address as the bank holds it for a rewrite, first byte lowest
uint32_t address_bytes(uint32_t address);

}  // namespace fs
}  // namespace kn

#endif
