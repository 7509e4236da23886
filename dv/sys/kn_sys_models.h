// Port models for the system testbench
#ifndef KN_SYS_MODELS_H
#define KN_SYS_MODELS_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace kn {
namespace sys {

constexpr double kCycleNs = 1000.0 / 575.0;
constexpr uint64_t kUserError = 0x10;
constexpr unsigned kBeatBytes = 64;

using LineBytes = std::array<uint8_t, 64>;

uint64_t cycle_ns(uint64_t cycle);

// First-beat cycles of frames sent at a fraction of 100 Gb/s, counting FCS, preamble and gap
std::vector<uint64_t> pace(const std::vector<std::vector<uint8_t>> &frames, double load,
                           uint64_t start);

// Stream beat as seen on tvalid, tdata, tkeep, tlast and tuser
struct Beat {
  bool valid = false;
  LineBytes data{};
  uint64_t keep = 0;
  bool last = false;
  uint64_t user = 0;
};

struct Frame {
  std::vector<uint8_t> bytes;
  unsigned port = 0;
  bool error = false;
};

struct SentFrame {
  std::vector<uint8_t> bytes;
  uint64_t tuser = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// Pcap writer with nanosecond stamps
class PcapWriter {
 public:
  ~PcapWriter();
  bool open(const std::string &path);
  void write(const std::vector<uint8_t> &bytes, uint64_t time_ns);
  void close();

 private:
  std::FILE *file_ = nullptr;
};

// Frame source for the MAC receive and host inject streams. The timestamp in tuser is the
// time of the first beat.
class StreamSource {
 public:
  void push(const Frame &frame, uint64_t not_before);
  void clear();
  void prepare(uint64_t cycle);
  const Beat &beat() const { return beat_; }
  bool clock(bool ready, uint64_t cycle, SentFrame *sent);

  bool idle() const { return pending_.empty() && !active_; }
  bool active() const { return active_; }
  size_t offset() const { return active_ ? offset_ : 0; }
  size_t queued() const { return pending_.size() + (active_ ? 1 : 0); }

  // Keep tvalid low before the next beat while this returns true. It is asked with the number
  // of the frame (frames sent before it) and its bytes accepted so far, and never while a beat
  // waits for tready, because a presented beat must stay valid.
  std::function<bool(uint64_t frame, size_t offset)> hold;

  uint64_t stall_cycles() const { return stall_cycles_; }
  uint64_t frames_sent() const { return frames_sent_; }

 private:
  struct Pending {
    Frame frame;
    uint64_t not_before = 0;
  };

  std::deque<Pending> pending_;
  bool active_ = false;
  Frame current_;
  uint64_t current_user_ = 0;
  uint64_t first_cycle_ = 0;
  size_t offset_ = 0;
  Beat beat_;
  bool waiting_ = false;
  uint64_t stall_cycles_ = 0;
  uint64_t frames_sent_ = 0;

  // Aging cases: ingress time in nanoseconds per clock cycle, 0 for real time
 public:
  double ns_per_cycle = 0.0;
};

// Frame sink for the MAC transmit and host punt streams, with backpressure
class StreamSink {
 public:
  explicit StreamSink(const std::string &name) : name_(name) {}

  // Hold tready low with this probability in each cycle, or in bursts of the given length
  void set_backpressure(double probability, unsigned burst, uint64_t seed);
  bool open_pcap(const std::string &path) { return pcap_.open(path); }
  void clear();

  void prepare(uint64_t cycle);
  bool ready() const { return ready_; }
  void clock(const Beat &beat, uint64_t cycle);

  std::deque<SentFrame> &frames() { return frames_; }
  const std::vector<std::string> &errors() const { return errors_; }
  uint64_t frames_received() const { return frames_received_; }
  bool in_frame() const { return !bytes_.empty(); }

 private:
  void error(uint64_t cycle, const std::string &text);

  std::string name_;
  double probability_ = 0.0;
  unsigned burst_ = 0;
  unsigned hold_ = 0;
  std::mt19937_64 random_{1};
  bool ready_ = true;

  bool waiting_ = false;
  Beat held_;
  std::vector<uint8_t> bytes_;
  uint64_t user_ = 0;
  uint64_t first_cycle_ = 0;
  std::deque<SentFrame> frames_;
  std::vector<std::string> errors_;
  uint64_t frames_received_ = 0;
  PcapWriter pcap_;
};

// AXI4 master signals as the DRAM model sees them
struct AxiRequest {
  bool aw_valid = false;
  unsigned aw_id = 0;
  uint64_t aw_addr = 0;
  unsigned aw_len = 0;
  unsigned aw_size = 0;
  unsigned aw_burst = 0;
  bool w_valid = false;
  LineBytes w_data{};
  uint64_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  unsigned ar_id = 0;
  uint64_t ar_addr = 0;
  unsigned ar_len = 0;
  unsigned ar_size = 0;
  unsigned ar_burst = 0;
  bool r_ready = false;
};

struct AxiResponse {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  unsigned b_id = 0;
  unsigned b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  unsigned r_id = 0;
  LineBytes r_data{};
  unsigned r_resp = 0;
  bool r_last = false;
};

constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlverr = 2;
constexpr unsigned kRespDecerr = 3;

// Order in which due reads are answered
enum class ReadOrder { kAny, kOldest, kYoungest };

struct DramConfig {
  unsigned read_latency = 173;
  unsigned write_latency = 173;
  unsigned jitter = 0;
  unsigned max_reads = 128;
  double ar_stall = 0.0;
  double aw_stall = 0.0;
  double w_stall = 0.0;
  uint64_t seed = 1;

  // Error responses by 64-byte line, and at a random rate
  std::map<uint64_t, unsigned> read_errors;
  std::map<uint64_t, unsigned> write_errors;
  double read_error_rate = 0.0;
  double write_error_rate = 0.0;

  // One-shot errors: the next reads or writes of a line take these responses in turn
  std::map<uint64_t, std::deque<unsigned>> read_errors_next;
  std::map<uint64_t, std::deque<unsigned>> write_errors_next;

  // Table regions, for the strobe rule of entry lines
  uint64_t entry_base = 0;
  uint64_t entry_bytes = 0;

  // Reads held at once (0 for no limit). arready stays low while this many have been
  // accepted and not yet answered.
  unsigned accept_reads = 0;
  ReadOrder read_order = ReadOrder::kAny;

  // DECERR on the first write of each entry line, and on every write of a line while a
  // refused write of that line is still unanswered
  bool refuse_new_entry_lines = false;
};

// AXI4 slave in front of a sparse byte-addressed memory. Reads take their data when they are
// accepted, and their answers return in any order across IDs once the latency has passed.
class DramModel {
 public:
  explicit DramModel(const DramConfig &config);
  void reset();

  void prepare(uint64_t cycle);
  const AxiResponse &response() const { return response_; }
  void clock(const AxiRequest &request, uint64_t cycle);

  LineBytes read_line(uint64_t address) const;
  void write_line(uint64_t address, const LineBytes &data, uint64_t strobe = ~0ull);
  void clear() { memory_.clear(); }
  DramConfig &config() { return config_; }

  bool idle() const { return reads_.empty() && writes_.empty() && aw_queue_.empty() && w_queue_.empty(); }
  size_t outstanding_reads() const { return reads_.size(); }
  size_t max_outstanding_reads() const { return max_outstanding_; }
  uint64_t reads() const { return read_count_; }
  uint64_t writes() const { return write_count_; }
  uint64_t error_responses() const { return error_responses_; }

  // A write of this 64-byte line has its address taken and its response not yet given
  bool write_open(uint64_t line) const {
    for (const Write &write : writes_) {
      if (write.address == line) return true;
    }
    for (const Address &address : aw_queue_) {
      if (address.address == line) return true;
    }
    return false;
  }
  uint64_t reordered_reads() const { return reordered_; }

  // Cycles in which a read answer waited for rready while a read address waited at the
  // acceptance limit
  uint64_t r_held_behind_ar() const { return r_held_behind_ar_; }
  uint64_t reads_after_writes() const { return reads_after_writes_; }
  const std::vector<std::string> &errors() const { return errors_; }

  // Error responses as the block took them, in order
  struct ErrorEvent {
    uint64_t cycle = 0;
    uint64_t address = 0;
    bool write = false;
    unsigned resp = 0;

    // Writes of the line accepted up to and including this one
    unsigned line_writes = 0;
  };
  const std::vector<ErrorEvent> &error_events() const { return error_events_; }

 private:
  struct Read {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t due = 0;
    uint64_t order = 0;
    LineBytes data{};
    unsigned resp = kRespOkay;
  };
  struct Write {
    unsigned id = 0;
    uint64_t address = 0;
    uint64_t due = 0;
    uint64_t order = 0;
    unsigned resp = kRespOkay;
    unsigned line_writes = 0;
  };
  struct Address {
    unsigned id = 0;
    uint64_t address = 0;
  };
  struct Data {
    LineBytes data{};
    uint64_t strobe = 0;
  };

  void error(uint64_t cycle, const std::string &text);
  void check_address(uint64_t cycle, const char *channel, uint64_t address, unsigned len,
                     unsigned size, unsigned burst);
  unsigned pick_response(const std::map<uint64_t, unsigned> &table, double rate, uint64_t address);
  unsigned delay();

  DramConfig config_;
  std::mt19937_64 random_;
  std::unordered_map<uint64_t, LineBytes> memory_;
  std::vector<Read> reads_;
  std::vector<Write> writes_;
  std::deque<Address> aw_queue_;
  std::deque<Data> w_queue_;
  AxiResponse response_;
  int r_index_ = -1;
  int b_index_ = -1;
  uint64_t order_ = 0;
  uint64_t last_write_done_ = 0;

  AxiRequest previous_;
  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;

  size_t max_outstanding_ = 0;
  uint64_t read_count_ = 0;
  uint64_t write_count_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t reordered_ = 0;
  uint64_t r_held_behind_ar_ = 0;
  uint64_t reads_after_writes_ = 0;
  uint64_t last_read_order_ = 0;
  std::vector<std::string> errors_;
  std::vector<ErrorEvent> error_events_;
  std::unordered_map<uint64_t, unsigned> line_writes_;
  unsigned pick_next(std::map<uint64_t, std::deque<unsigned>> &table, uint64_t address);

  // Aging cases: called with the address and cycle of every read the model takes
 public:
  std::function<void(uint64_t address, uint64_t cycle)> on_read;
};

// AXI4-Lite master that runs one transaction at a time
struct AxilRequest {
  bool aw_valid = false;
  uint32_t aw_addr = 0;
  bool w_valid = false;
  uint32_t w_data = 0;
  unsigned w_strb = 0xf;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_addr = 0;
  bool r_ready = false;
};

struct AxilResponse {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  unsigned b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_data = 0;
  unsigned r_resp = 0;
};

class AxilDriver {
 public:
  void start_write(uint32_t address, uint32_t data, unsigned strobe = 0xf);
  void start_read(uint32_t address);
  bool busy() const { return busy_; }
  const AxilRequest &request() const { return request_; }
  void clock(const AxilResponse &response);

  unsigned resp() const { return resp_; }
  uint32_t data() const { return data_; }

 private:
  AxilRequest request_;
  bool busy_ = false;
  bool write_ = false;
  unsigned resp_ = 0;
  uint32_t data_ = 0;
};

}  // namespace sys
}  // namespace kn

#endif
