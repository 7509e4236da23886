// Receive and packet buffer smoke test
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_rx_smoke_top.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

// Shared values, typed in from the interface specification
constexpr int kCells = 2048;
constexpr int kSeqSlots = 512;
constexpr int kQueueDepth = 8;
constexpr int kReadLatency = 3;
constexpr int kPortHost = 15;
constexpr int kLenLimit = 16383;
constexpr uint64_t kWatchdogCycles = 3000000;

constexpr int kCntRxFrames = 0;
constexpr int kCntMacError = 1;
constexpr int kCntNoCell = 2;
constexpr int kCntRunt = 3;
constexpr int kCntOversize = 4;
constexpr int kCntDisabled = 5;
constexpr int kCntInject = 6;
constexpr int kCntEccCorrected = 20;
constexpr int kCntEccUncorrected = 21;

// Descriptor fields
constexpr int kDescHead = 0;
constexpr int kDescLen = 11;
constexpr int kDescPort = 25;
constexpr int kDescTs = 29;
constexpr int kDescSeq = 77;
constexpr int kDescSum = 86;
constexpr int kDescHost = 102;

enum Outcome { kGood = -1, kDisabled = kCntDisabled, kMacError = kCntMacError, kRunt = kCntRunt,
               kOversize = kCntOversize, kNoCell = kCntNoCell };

struct Frame {
  int id = 0;
  bool host = false;
  std::vector<uint8_t> bytes;
  int port = 0;
  bool error = false;
  uint64_t ts = 0;
  bool enable_at_first = true;
  int seq = -1;
  uint64_t end_cycle = 0;
};

struct ReadJob {
  Frame frame;
  int head = 0;
  int cells = 0;
  int done = 0;
  int next = 0;
  bool busy = false;
};

struct Outstanding {
  size_t job;
  int cell;
  uint64_t cycle;
};

struct Source {
  std::deque<Frame> frames;
  size_t beat = 0;
  int gap = 0;
  int gap_min = 0;
  int gap_max = 0;
};

template <size_t N>
uint64_t field(const VlWide<N>& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    value |= static_cast<uint64_t>((wide[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

template <size_t N>
uint8_t byte_at(const VlWide<N>& wide, int index) {
  return static_cast<uint8_t>(wide[index / 4] >> ((index % 4) * 8));
}

// Frame sum of the descriptor. It stops at the L3 end of an IPv4 or IPv6 frame when that
// end is inside the frame.
uint16_t reference_sum(const std::vector<uint8_t>& bytes) {
  auto word_at = [&](size_t at) -> uint32_t { return at + 1 < bytes.size() ? (bytes[at] << 8) | bytes[at + 1] : 0; };
  size_t l3 = 14;
  for (int tag = 0; tag < 2 && (word_at(l3 - 2) == 0x8100 || word_at(l3 - 2) == 0x88A8); ++tag) l3 += 4;
  size_t end = bytes.size();
  if (word_at(l3 - 2) == 0x0800) end = std::min(end, l3 + word_at(l3 + 2));
  if (word_at(l3 - 2) == 0x86DD) end = std::min(end, l3 + 40 + word_at(l3 + 4));
  uint32_t sum = 0;
  for (size_t index = 0; index < end; index += 2) {
    const uint32_t low = index + 1 < end ? bytes[index + 1] : 0;
    sum += (static_cast<uint32_t>(bytes[index]) << 8) | low;
    sum = (sum & 0xFFFF) + (sum >> 16);
  }
  return static_cast<uint16_t>(sum);
}

// Write VLAN tags, an EtherType and an L3 length field into a frame so that its L3 ends at
// l3_end, which may lie past the frame
void shape_ip(std::vector<uint8_t>& bytes, int tags, bool ipv6, int l3_end) {
  auto put = [&](size_t at, uint32_t value) {
    bytes[at] = static_cast<uint8_t>(value >> 8);
    bytes[at + 1] = static_cast<uint8_t>(value);
  };
  size_t l3 = 14;
  for (int tag = 0; tag < tags; ++tag, l3 += 4) put(l3 - 2, tag == 0 && tags == 2 ? 0x88A8 : 0x8100);
  put(l3 - 2, ipv6 ? 0x86DD : 0x0800);
  if (ipv6) {
    put(l3 + 4, static_cast<uint32_t>(std::max(0, l3_end - static_cast<int>(l3) - 40)));
  } else {
    put(l3 + 2, static_cast<uint32_t>(std::max(0, l3_end - static_cast<int>(l3))));
  }
}

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vkn_rx_smoke_top(context_.get())), random_(1234) {}
  ~Bench() { kn_coverage_write(context_.get()); }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_rx_smoke_top> top_;
  std::mt19937 random_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int next_id_ = 0;

  Source mac_;
  Source inj_;
  bool inject_ordered_ = false;
  std::deque<Frame> expect_good_;
  std::vector<ReadJob> jobs_;
  std::deque<size_t> job_wait_;
  std::deque<Outstanding> outstanding_;
  std::deque<std::pair<int, int>> frees_;
  int release_pending_ = 0;
  std::deque<std::pair<int, int>> pending_frees_;

  bool header_read_waiting(int cell) const {
    for (const HeaderRead& read : fex_pending_) if (read.cell == cell) return true;
    for (const HeaderRead& read : fex_outstanding_) if (read.cell == cell) return true;
    return false;
  }
  int read_job_ = -1;

  // Scrub requester, rows 0 to 4,095 in order as the aging unit sends them
  bool scrub_on_ = false;
  bool scrub_valid_ = false;
  int scrub_row_ = 0;
  uint64_t scrub_passes_ = 0;
  uint64_t scrub_reads_ = 0;
  int last_alloc_cell_ = -1;
  uint64_t alloc_count_ = 0;

  int fex_ready_percent_ = 100;
  bool reader_on_ = true;
  bool frees_on_ = true;
  bool releases_on_ = true;
  bool check_uncorr_ = true;
  bool fex_reads_on_ = false;
  struct HeaderRead {
    int cell;
    std::vector<uint8_t> bytes;
    uint64_t cycle;
  };
  std::deque<HeaderRead> fex_pending_;
  std::deque<HeaderRead> fex_outstanding_;
  int fex_answers_ = 0;

  int model_in_flight_ = 0;
  int model_queue_ = 0;
  int model_cells_ = 0;
  int model_seq_ = 0;
  bool enable_ = true;
  int min_frame_ = 60;
  int max_frame_ = 9216;
  uint64_t counts_[32] = {};
  uint64_t expected_counts_[32] = {};
  int err_events_ = 0;
  uint64_t min_latency_ = ~0ull;
  uint32_t last_err_code_ = 0;
  uint32_t last_err_row_ = 0;
  uint32_t last_err_syndrome_ = 0;
  struct ErrEvent {
    uint32_t code;
    uint32_t row;
    uint32_t syndrome;
  };
  std::vector<ErrEvent> err_log_;

  bool logged(uint32_t code, uint32_t row, uint32_t memory) const {
    for (const ErrEvent& event : err_log_) {
      if (event.code == code && event.row == row && ((event.syndrome >> 13) & 3) == memory) return true;
    }
    return false;
  }

  void fail(const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("  FAIL cycle %llu: ", static_cast<unsigned long long>(cycle_));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
    ++failures_;
  }

  Frame make_frame(bool host, int length) {
    Frame frame;
    frame.id = next_id_++;
    frame.host = host;
    frame.bytes.resize(length);
    for (auto& byte : frame.bytes) byte = static_cast<uint8_t>(random_());
    // Shape most frames as IP, with the L3 end anywhere up to a beat past the frame
    if (length >= 64 && random_() % 4 != 0) {
      const int tags = static_cast<int>(random_() % 3);
      const bool ipv6 = random_() % 2 != 0;
      const int start = 14 + 4 * tags + (ipv6 ? 40 : 0);
      shape_ip(frame.bytes, tags, ipv6, start + static_cast<int>(random_() % (length - start + 64)));
    }
    frame.port = host ? kPortHost : static_cast<int>(random_() % 15);
    frame.ts = (static_cast<uint64_t>(random_()) << 16) ^ random_();
    frame.ts &= (1ull << 48) - 1;
    return frame;
  }

  // Drive the beat at the head of a source
  template <size_t N>
  void drive(Source& source, CData& valid, VlWide<N>& data, QData& keep, CData& last, QData& user) {
    valid = 0;
    if (source.frames.empty() || source.gap > 0) return;
    const Frame& frame = source.frames.front();
    const size_t offset = source.beat * 64;
    const size_t count = std::min<size_t>(64, frame.bytes.size() - offset);
    for (int word = 0; word < 16; ++word) data[word] = 0xA5A5A5A5u ^ static_cast<uint32_t>(frame.id);
    keep = 0;
    for (size_t index = 0; index < count; ++index) {
      const size_t word = index / 4;
      const int shift = static_cast<int>(index % 4) * 8;
      data[word] = (data[word] & ~(0xFFu << shift)) | (static_cast<uint32_t>(frame.bytes[offset + index]) << shift);
      keep |= 1ull << index;
    }
    valid = 1;
    last = offset + count == frame.bytes.size();
    user = (static_cast<uint64_t>(frame.ts) << 16) | (frame.error ? 0x10u : 0u) | (frame.port & 0xF);
  }

  int expected_outcome(const Frame& frame) {
    const int length = static_cast<int>(frame.bytes.size());
    const int cells = (length + 127) / 128;
    if (!frame.enable_at_first) return kDisabled;
    if (frame.error) return kMacError;
    if (length < min_frame_) return kRunt;
    if (length > std::min(max_frame_, kLenLimit)) return kOversize;
    if (model_in_flight_ >= kSeqSlots || model_queue_ >= kQueueDepth || model_cells_ + cells > kCells) return kNoCell;
    return kGood;
  }

  void frame_ended(Frame frame) {
    const int outcome = expected_outcome(frame);
    if (outcome == kGood) {
      frame.seq = model_seq_;
      model_seq_ = (model_seq_ + 1) % kSeqSlots;
      ++model_in_flight_;
      ++model_queue_;
      model_cells_ += (static_cast<int>(frame.bytes.size()) + 127) / 128;
      ++expected_counts_[frame.host ? kCntInject : kCntRxFrames];
      expect_good_.push_back(frame);
    } else {
      ++expected_counts_[outcome];
    }
  }

  void advance(Source& source, bool fired) {
    if (source.gap > 0) {
      --source.gap;
      return;
    }
    if (!fired) return;
    Frame& frame = source.frames.front();
    if (source.beat == 0) frame.enable_at_first = enable_;
    ++source.beat;
    if (source.beat * 64 >= frame.bytes.size()) {
      frame.end_cycle = cycle_ - 1;
      frame_ended(frame);
      source.frames.pop_front();
      source.beat = 0;
      source.gap = source.gap_max > source.gap_min
                       ? source.gap_min + static_cast<int>(random_() % (source.gap_max - source.gap_min + 1))
                       : source.gap_min;
    }
  }

  void check_descriptor(const Frame& frame) {
    const auto& desc = top_->rx_fex_desc;
    const int length = static_cast<int>(frame.bytes.size());
    if (static_cast<int>(field(desc, kDescLen, 14)) != length)
      fail("frame %d length %llu, expected %d", frame.id, (unsigned long long)field(desc, kDescLen, 14), length);
    if (static_cast<int>(field(desc, kDescPort, 4)) != frame.port)
      fail("frame %d port %llu, expected %d", frame.id, (unsigned long long)field(desc, kDescPort, 4), frame.port);
    if (field(desc, kDescTs, 48) != frame.ts) fail("frame %d timestamp mismatch", frame.id);
    if (static_cast<int>(field(desc, kDescSeq, 9)) != frame.seq)
      fail("frame %d sequence %llu, expected %d", frame.id, (unsigned long long)field(desc, kDescSeq, 9), frame.seq);
    if (field(desc, kDescSum, 16) != reference_sum(frame.bytes))
      fail("frame %d sum %04llx, expected %04x", frame.id, (unsigned long long)field(desc, kDescSum, 16),
           reference_sum(frame.bytes));
    if (field(desc, kDescHost, 1) != static_cast<uint64_t>(frame.host)) fail("frame %d host flag wrong", frame.id);
    for (int index = 0; index < 128; ++index) {
      const uint8_t expected = index < length ? frame.bytes[index] : 0;
      if (byte_at(top_->rx_fex_hdr, index) != expected) {
        fail("frame %d header byte %d is %02x, expected %02x", frame.id, index, byte_at(top_->rx_fex_hdr, index),
             expected);
        break;
      }
    }
  }

  // One clock cycle with every model acting on the values before the edge
  void step() {
    auto* top = top_.get();
    top->cfg_rx_enable = enable_;
    top->cfg_min_frame = min_frame_;
    top->cfg_max_frame = max_frame_;
    drive(mac_, top->s_mac_tvalid, top->s_mac_tdata, top->s_mac_tkeep, top->s_mac_tlast, top->s_mac_tuser);
    drive(inj_, top->s_inj_tvalid, top->s_inj_tdata, top->s_inj_tkeep, top->s_inj_tlast, top->s_inj_tuser);
    top->rx_fex_ready = static_cast<int>(random_() % 100) < fex_ready_percent_;

    // Transmit reads, one outstanding per job
    if (read_job_ < 0 && reader_on_) {
      for (size_t index = 0; index < jobs_.size(); ++index) {
        ReadJob& job = jobs_[index];
        if (!job.busy && job.done < job.cells && !(random_() % 4 == 0)) {
          read_job_ = static_cast<int>(index);
          break;
        }
      }
    }
    top->tx_pbuf_rd_valid = read_job_ >= 0;
    top->tx_pbuf_rd_cell = read_job_ >= 0 ? jobs_[read_job_].next : 0;
    top->fex_pbuf_rd_valid = !fex_pending_.empty();
    top->fex_pbuf_rd_cell = fex_pending_.empty() ? 0 : fex_pending_.front().cell;
    top->tx_pbuf_free_valid = frees_on_ && !frees_.empty();
    top->tx_pbuf_free_head = frees_.empty() ? 0 : frees_.front().first;
    top->tx_pbuf_free_cells = frees_.empty() ? 0 : frees_.front().second;
    top->ord_rx_release = releases_on_ && release_pending_ > 0;
    if (!scrub_valid_ && scrub_on_) scrub_valid_ = true;
    top->age_pbuf_scrub_valid = scrub_valid_;
    top->age_pbuf_scrub_row = scrub_row_;

    top->clk = 0;
    top->eval();

    // Scrub reads only in cycles that the port would leave idle
    const bool scrub_fire = top->age_pbuf_scrub_valid && top->age_pbuf_scrub_ready;
    if (top->age_pbuf_scrub_ready && scrub_row_ < kCells && (top->tx_pbuf_rd_valid || top->fex_pbuf_rd_valid))
      fail("cell scrub ready beside a demand read");
    if (top->alloc_taken) {
      last_alloc_cell_ = top->alloc_cell;
      ++alloc_count_;
    }
    if (scrub_fire) {
      ++scrub_reads_;
      scrub_row_ = (scrub_row_ + 1) % (2 * kCells);
      if (scrub_row_ == 0) ++scrub_passes_;
      scrub_valid_ = scrub_on_;
    }

    // Sample handshakes before the edge
    const bool mac_fire = top->s_mac_tvalid && top->s_mac_tready;
    const bool inj_fire = top->s_inj_tvalid && top->s_inj_tready;
    if (top->s_mac_tvalid && top->s_inj_tvalid && top->s_inj_tready) fail("inject taken beside a MAC beat");
    const bool fex_fire = top->rx_fex_valid && top->rx_fex_ready;
    const bool read_fire = top->tx_pbuf_rd_valid && top->tx_pbuf_rd_ready;
    const bool free_fire = top->tx_pbuf_free_valid && top->tx_pbuf_free_ready;
    const bool fex_read_fire = top->fex_pbuf_rd_valid && top->fex_pbuf_rd_ready;
    if (top->tx_pbuf_rd_valid && top->fex_pbuf_rd_ready) fail("reissue read ready beside a transmit read");
    for (int bit = 0; bit < 32; ++bit) counts_[bit] += (top->cnt_event >> bit) & 1u;
    if (top->pbuf_err_valid) {
      ++err_events_;
      last_err_code_ = top->pbuf_err_code;
      last_err_row_ = top->pbuf_err_row;
      last_err_syndrome_ = top->pbuf_err_syndrome;
      err_log_.push_back({last_err_code_, last_err_row_, last_err_syndrome_});
    }

    if (fex_fire) {
      if (expect_good_.empty()) {
        fail("descriptor with no good frame expected");
      } else {
        Frame frame = expect_good_.front();
        expect_good_.pop_front();
        min_latency_ = std::min(min_latency_, cycle_ - frame.end_cycle);
        --model_queue_;
        check_descriptor(frame);
        ReadJob job;
        job.head = static_cast<int>(field(top->rx_fex_desc, kDescHead, 11));
        job.next = job.head;
        job.cells = (static_cast<int>(frame.bytes.size()) + 127) / 128;
        job.frame = frame;
        jobs_.push_back(job);
        if (fex_reads_on_) {
          std::vector<uint8_t> header(frame.bytes.begin(), frame.bytes.begin() + std::min<size_t>(128, frame.bytes.size()));
          header.resize(128, 0);
          fex_pending_.push_back({job.head, header, 0});
        }
      }
    }

    if (top->pbuf_tx_rd_valid) {
      if (outstanding_.empty()) {
        fail("read answer with no read outstanding");
      } else {
        const Outstanding read = outstanding_.front();
        outstanding_.pop_front();
        ReadJob& job = jobs_[read.job];
        if (cycle_ - read.cycle != kReadLatency)
          fail("read latency %llu", static_cast<unsigned long long>(cycle_ - read.cycle));
        if (check_uncorr_ && top->pbuf_tx_rd_uncorr != 0) fail("frame %d uncorrectable flag set", job.frame.id);
        const int offset = job.done * 128;
        const int compare_bytes = top->pbuf_tx_rd_uncorr == 0 ? 128 : 0;
        for (int index = 0; index < compare_bytes; ++index) {
          const int position = offset + index;
          const uint8_t expected = position < static_cast<int>(job.frame.bytes.size()) ? job.frame.bytes[position] : 0;
          if (byte_at(top->pbuf_tx_rd_data, index) != expected) {
            fail("frame %d cell %d byte %d is %02x, expected %02x", job.frame.id, job.done, index,
                 byte_at(top->pbuf_tx_rd_data, index), expected);
            break;
          }
        }
        ++job.done;
        job.busy = false;
        job.next = top->pbuf_tx_rd_next;
        if (job.done == job.cells) pending_frees_.push_back({job.head, job.cells});
      }
    }

    if (top->pbuf_fex_rd_valid) {
      if (fex_outstanding_.empty()) {
        fail("reissue answer with no read outstanding");
      } else {
        const HeaderRead read = fex_outstanding_.front();
        fex_outstanding_.pop_front();
        ++fex_answers_;
        if (cycle_ - read.cycle != kReadLatency)
          fail("reissue read latency %llu", static_cast<unsigned long long>(cycle_ - read.cycle));
        for (int index = 0; index < 128; ++index) {
          if (byte_at(top->pbuf_fex_rd_data, index) != read.bytes[index]) {
            fail("reissue read of cell %d byte %d is %02x, expected %02x", read.cell, index,
                 byte_at(top->pbuf_fex_rd_data, index), read.bytes[index]);
            break;
          }
        }
      }
    }
    if (fex_read_fire) {
      HeaderRead read = fex_pending_.front();
      fex_pending_.pop_front();
      read.cycle = cycle_;
      fex_outstanding_.push_back(read);
    }

    if (read_fire) {
      jobs_[read_job_].busy = true;
      outstanding_.push_back({static_cast<size_t>(read_job_), jobs_[read_job_].next, cycle_});
      read_job_ = -1;
    }

    if (free_fire) {
      model_cells_ -= frees_.front().second;
      frees_.pop_front();
      ++release_pending_;
    }
    if (top->ord_rx_release) {
      --release_pending_;
      --model_in_flight_;
    }

    top->clk = 1;
    top->eval();
    ++cycle_;
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle_));
      std::printf("0 passed, 1 failed\n");
      std::exit(1);
    }

    while (!pending_frees_.empty() && !header_read_waiting(pending_frees_.front().first)) {
      frees_.push_back(pending_frees_.front());
      pending_frees_.pop_front();
    }
    advance(mac_, mac_fire);
    advance(inj_, inj_fire);
    while (!jobs_.empty() && jobs_.front().done == jobs_.front().cells && !jobs_.front().busy && outstanding_.empty()) {
      jobs_.erase(jobs_.begin());
      if (read_job_ >= 0) --read_job_;
    }
  }

  void reset() {
    auto* top = top_.get();
    top->rst_n = 0;
    for (int index = 0; index < 5; ++index) {
      top->clk = 0;
      top->eval();
      if (top->s_mac_tready || top->s_inj_tready) fail("tready high in reset");
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    mac_ = Source();
    inj_ = Source();
    expect_good_.clear();
    jobs_.clear();
    outstanding_.clear();
    frees_.clear();
    pending_frees_.clear();
    fex_pending_.clear();
    fex_outstanding_.clear();
    release_pending_ = 0;
    read_job_ = -1;
    scrub_valid_ = false;
    scrub_row_ = 0;
    model_in_flight_ = model_queue_ = model_cells_ = model_seq_ = 0;
  }

  bool idle() const {
    return mac_.frames.empty() && inj_.frames.empty() && expect_good_.empty() && jobs_.empty() && frees_.empty() &&
           release_pending_ == 0 && outstanding_.empty() && pending_frees_.empty() && fex_pending_.empty() && fex_outstanding_.empty();
  }

  bool run_until_idle(uint64_t limit) {
    const uint64_t stop = cycle_ + limit;
    while (!idle() && cycle_ < stop) step();
    // Leave time for the free walk of the largest frame
    for (int index = 0; index < 200; ++index) step();
    if (!idle()) fail("traffic did not drain");
    return idle();
  }

  bool counts_match(const char* phase) {
    bool match = true;
    for (int bit = 0; bit < 32; ++bit) {
      if (counts_[bit] != expected_counts_[bit]) {
        fail("%s: counter %d is %llu, expected %llu", phase, bit, (unsigned long long)counts_[bit],
             (unsigned long long)expected_counts_[bit]);
        match = false;
      }
    }
    return match;
  }

  // Scrub whole passes from row 0, then stop
  void scrub_passes(int passes, uint64_t limit) {
    scrub_on_ = true;
    const uint64_t target = scrub_passes_ + passes;
    const uint64_t stop = cycle_ + limit;
    while (scrub_passes_ < target && cycle_ < stop) step();
    // The next request has not been offered yet, so it can be withdrawn
    scrub_on_ = false;
    scrub_valid_ = false;
    for (int index = 0; index < 30; ++index) step();
    if (scrub_passes_ < target) fail("%d scrub passes not done within %llu cycles", passes, (unsigned long long)limit);
  }

  void check_free_count(int expected) {
    if (top_->pbuf_free_count != expected) fail("free count %d, expected %d", top_->pbuf_free_count, expected);
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context_->commandArgs(argc, argv);
  int passed = 0;
  int failed = 0;
  auto finish = [&](const char* name, int failures_before) {
    const bool ok = bench.failures_ == failures_before;
    std::printf("phase %s: %s\n", name, ok ? "pass" : "FAIL");
    std::fflush(stdout);
    (ok ? passed : failed)++;
  };

  // Initialization
  int before = bench.failures_;
  bench.reset();
  {
    uint64_t start = bench.cycle_;
    while (!bench.top_->rx_init_done && bench.cycle_ - start < 5000) {
      bench.top_->s_mac_tvalid = 1;
      bench.top_->eval();
      if (bench.top_->s_mac_tready) bench.fail("tready high during initialization");
      bench.step();
    }
    if (!bench.top_->rx_init_done) bench.fail("initialization did not finish");
    if (bench.cycle_ - start > 4096) bench.fail("initialization took %llu cycles", (unsigned long long)(bench.cycle_ - start));
    std::printf("  initialization: %llu cycles\n", static_cast<unsigned long long>(bench.cycle_ - start));
    bench.check_free_count(2048);
  }
  finish("init", before);

  // A scrub pass over a fresh block, every cell free and none ever written, finds no error.
  // Every array is filled with random bits first, as after power-up, and reset again.
  before = bench.failures_;
  {
    std::mt19937 garbage(77);
    for (const char* path : {"u_pbuf.u_cells.u_row_ram", "u_pbuf.u_cells.u_link_ram", "u_pbuf.u_free.u_link_ram",
                             "u_pbuf.u_free.u_list_ram"}) {
      const std::string instance = KnRamBackdoor::find(bench.context_.get(), path);
      if (instance.empty()) {
        bench.fail("no RAM model for %s", path);
        continue;
      }
      KnRamBackdoor ram(bench.context_.get(), instance);
      for (uint32_t row = 0; row < ram.tile_depth(); ++row) {
        for (uint32_t bit = 0; bit < ram.tile_width(); ++bit) ram.set(row, bit, garbage() & 1);
      }
    }
    bench.reset();
    const uint64_t start = bench.cycle_;
    while (!bench.top_->rx_init_done && bench.cycle_ - start < 5000) bench.step();
    if (!bench.top_->rx_init_done) bench.fail("initialization did not finish after the second reset");
    const int events = bench.err_events_;
    bench.scrub_passes(1, 100000);
    if (bench.err_events_ != events) bench.fail("%d error events in a scrub pass of a fresh block", bench.err_events_ - events);
    bench.counts_match("fresh scrub");
    bench.check_free_count(2048);
    std::printf("  one pass: %llu scrub reads, %d error events\n", static_cast<unsigned long long>(bench.scrub_reads_),
                bench.err_events_ - events);
  }
  finish("scrub of a fresh block", before);

  // Spaced MAC and inject frames of every size
  before = bench.failures_;
  bench.mac_.gap_min = 10;
  bench.mac_.gap_max = 40;
  bench.inj_.gap_min = 20;
  bench.inj_.gap_max = 60;
  bench.fex_ready_percent_ = 70;
  for (int index = 0; index < 150; ++index) {
    bench.mac_.frames.push_back(bench.make_frame(false, 60 + static_cast<int>(bench.random_() % 1600)));
    if (index % 3 == 0) bench.inj_.frames.push_back(bench.make_frame(true, 60 + static_cast<int>(bench.random_() % 700)));
  }
  for (int length : {60, 63, 64, 65, 127, 128, 129, 191, 192, 255, 256, 257, 9216}) {
    bench.mac_.frames.push_back(bench.make_frame(false, length));
  }
  // L3 ends on and beside beat boundaries, with bytes after them
  for (int l3_end : {62, 63, 64, 65, 127, 128, 129, 191, 192}) {
    for (int tags = 0; tags < 3; ++tags) {
      Frame frame = bench.make_frame(false, 260);
      shape_ip(frame.bytes, tags, false, l3_end);
      bench.mac_.frames.push_back(frame);
      Frame host = bench.make_frame(true, 300);
      shape_ip(host.bytes, tags, true, l3_end + 40);
      bench.inj_.frames.push_back(host);
    }
  }
  // Sums whose carries wrap more than once
  for (int length : {60, 61, 128, 1499, 9216}) {
    Frame ones = bench.make_frame(false, length);
    std::fill(ones.bytes.begin(), ones.bytes.end(), 0xFF);
    bench.mac_.frames.push_back(ones);
  }
  {
    Frame wrap = bench.make_frame(true, 60);
    std::fill(wrap.bytes.begin(), wrap.bytes.end(), 0x00);
    const uint8_t pattern[] = {0xFF, 0xFF, 0xFF, 0xFF, 0x00, 0x01};
    std::copy(pattern, pattern + 6, wrap.bytes.begin());
    bench.inj_.frames.push_back(wrap);
    Frame zero = bench.make_frame(false, 64);
    std::fill(zero.bytes.begin(), zero.bytes.end(), 0x00);
    bench.mac_.frames.push_back(zero);
  }
  bench.run_until_idle(400000);
  bench.counts_match("spaced");
  std::printf("  last beat to descriptor: %llu cycles at least\n", static_cast<unsigned long long>(bench.min_latency_));
  bench.check_free_count(2048);
  finish("spaced traffic", before);

  // Back-to-back beats on both sources
  before = bench.failures_;
  bench.mac_.gap_min = 0;
  bench.mac_.gap_max = 2;
  bench.inj_.gap_min = 0;
  bench.inj_.gap_max = 0;
  bench.fex_ready_percent_ = 100;
  for (int index = 0; index < 60; ++index) {
    bench.mac_.frames.push_back(bench.make_frame(false, 60 + static_cast<int>(bench.random_() % 200)));
    bench.inj_.frames.push_back(bench.make_frame(true, 60 + static_cast<int>(bench.random_() % 300)));
  }
  bench.run_until_idle(200000);
  bench.counts_match("burst");
  bench.check_free_count(2048);
  finish("back-to-back", before);

  // Reissue header reads beside transmit reads
  before = bench.failures_;
  bench.fex_reads_on_ = true;
  bench.mac_.gap_min = 0;
  bench.mac_.gap_max = 4;
  for (int index = 0; index < 40; ++index) {
    bench.mac_.frames.push_back(bench.make_frame(false, 60 + static_cast<int>(bench.random_() % 500)));
  }
  bench.run_until_idle(100000);
  bench.fex_reads_on_ = false;
  if (bench.fex_answers_ != 40) bench.fail("%d reissue answers, expected 40", bench.fex_answers_);
  bench.counts_match("reissue reads");
  bench.check_free_count(2048);
  finish("reissue reads", before);

  // Drops by reason, in priority order
  before = bench.failures_;
  bench.mac_.gap_min = 5;
  bench.mac_.gap_max = 5;
  bench.inj_.gap_min = 5;
  bench.inj_.gap_max = 5;
  bench.max_frame_ = 1000;
  {
    Frame runt = bench.make_frame(false, 59);
    Frame error_runt = bench.make_frame(false, 40);
    error_runt.error = true;
    Frame over = bench.make_frame(false, 1001);
    Frame over_error = bench.make_frame(false, 3000);
    over_error.error = true;
    Frame exact = bench.make_frame(false, 1000);
    Frame inj_runt = bench.make_frame(true, 10);
    Frame inj_error = bench.make_frame(true, 500);
    inj_error.error = true;
    Frame huge = bench.make_frame(false, 20000);
    for (const Frame& frame : {runt, error_runt, over, over_error, exact, huge}) bench.mac_.frames.push_back(frame);
    bench.inj_.frames.push_back(inj_runt);
    bench.inj_.frames.push_back(inj_error);
  }
  bench.run_until_idle(100000);
  bench.enable_ = false;
  bench.mac_.frames.push_back(bench.make_frame(false, 300));
  bench.run_until_idle(10000);
  bench.enable_ = true;
  bench.max_frame_ = 9216;
  bench.counts_match("drops");
  bench.check_free_count(2048);
  finish("drop reasons", before);

  // Descriptor queue full while the parser stalls
  before = bench.failures_;
  bench.fex_ready_percent_ = 0;
  bench.mac_.gap_min = 20;
  bench.mac_.gap_max = 20;
  for (int index = 0; index < 12; ++index) bench.mac_.frames.push_back(bench.make_frame(false, 200));
  while (!bench.mac_.frames.empty()) bench.step();
  for (int index = 0; index < 40; ++index) bench.step();
  bench.fex_ready_percent_ = 100;
  bench.run_until_idle(50000);
  bench.counts_match("queue full");
  bench.check_free_count(2048);
  finish("descriptor queue full", before);

  // Sequence numbers run out while nothing is released
  before = bench.failures_;
  bench.releases_on_ = false;
  bench.mac_.gap_min = 4;
  bench.mac_.gap_max = 4;
  for (int index = 0; index < 520; ++index) bench.mac_.frames.push_back(bench.make_frame(false, 64));
  while (!bench.mac_.frames.empty()) bench.step();
  for (int index = 0; index < 200; ++index) bench.step();
  bench.releases_on_ = true;
  bench.run_until_idle(50000);
  bench.counts_match("sequence limit");
  bench.check_free_count(2048);
  finish("sequence limit", before);

  // Cells run out while nothing is freed
  before = bench.failures_;
  bench.frees_on_ = false;
  bench.mac_.gap_min = 30;
  bench.mac_.gap_max = 30;
  for (int index = 0; index < 32; ++index) bench.mac_.frames.push_back(bench.make_frame(false, 9000));
  while (!bench.mac_.frames.empty()) bench.step();
  for (int index = 0; index < 400; ++index) bench.step();
  bench.frees_on_ = true;
  bench.run_until_idle(100000);
  bench.counts_match("cell limit");
  bench.check_free_count(2048);
  finish("cell limit", before);

  // ECC on demand reads and on the walk links
  before = bench.failures_;
  {
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    KnRamBackdoor walk_links(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_link_ram");
    bench.reader_on_ = false;
    bench.mac_.gap_min = 5;
    bench.mac_.gap_max = 5;
    bench.mac_.frames.push_back(bench.make_frame(false, 300));
    for (int index = 0; index < 100 && bench.jobs_.empty(); ++index) bench.step();
    if (bench.jobs_.empty()) {
      bench.fail("ECC frame not received");
    } else {
      const int head = bench.jobs_.front().head;
      rows.flip(head, 3 * 72 + 5);
      bench.check_uncorr_ = false;
      bench.reader_on_ = true;
      while (bench.jobs_.front().done < 1) bench.step();
      const int second = bench.jobs_.front().next;
      walk_links.flip(second, 2);
      bench.reader_on_ = false;
      for (int index = 0; index < 30; ++index) bench.step();
      ++bench.expected_counts_[kCntEccCorrected];
      if (bench.last_err_code_ != 0 || static_cast<int>(bench.last_err_row_) != head ||
          (bench.last_err_syndrome_ >> 8 & 0x1F) != 3 || (bench.last_err_syndrome_ >> 13 & 3) != 0)
        bench.fail("corrected event code %u row %u syndrome %08x", bench.last_err_code_, bench.last_err_row_,
                   bench.last_err_syndrome_);
      const bool restored = rows.get(head, 3 * 72 + 5) == ((bench.jobs_.front().frame.bytes[3 * 8] >> 5) & 1);
      if (!restored) bench.fail("corrected row %d was not rewritten", head);
      rows.flip(second, 9 * 72 + 1);
      rows.flip(second, 9 * 72 + 2);
      bench.reader_on_ = true;
      bool seen_uncorr = false;
      while (bench.jobs_.front().done < 2) {
        if (bench.top_->pbuf_tx_rd_valid && bench.top_->pbuf_tx_rd_uncorr == 2) seen_uncorr = true;
        bench.step();
      }
      if (!seen_uncorr) bench.fail("uncorrectable flag not seen on the upper half");
      ++bench.expected_counts_[kCntEccUncorrected];
      bench.frees_on_ = true;
      for (int index = 0; index < 30; ++index) bench.step();
      if (!bench.logged(1, second, 0)) bench.fail("no uncorrectable event for row %d", second);
      // The walk of this frame corrects the flipped link
      ++bench.expected_counts_[kCntEccCorrected];
      bench.run_until_idle(10000);
      if (!bench.logged(0, second, 1)) bench.fail("no corrected walk link event for cell %d", second);
      rows.flip(second, 9 * 72 + 1);
      rows.flip(second, 9 * 72 + 2);
      bench.check_uncorr_ = true;
    }
    bench.counts_match("ecc");
    bench.check_free_count(2048);
  }
  finish("ecc demand", before);

  // Scrub finds and repairs a flipped bit in an unused row, once
  before = bench.failures_;
  {
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    const int row = 1500;
    const bool original = rows.get(row, 7 * 72 + 60);
    rows.flip(row, 7 * 72 + 60);
    ++bench.expected_counts_[kCntEccCorrected];
    bench.scrub_passes(2, 100000);
    if (rows.get(row, 7 * 72 + 60) != original) bench.fail("scrub did not repair row %d", row);
    if (!bench.logged(0, row, 0)) bench.fail("no corrected event for scrubbed row %d", row);
    bench.counts_match("scrub");
    std::printf("  two passes: %llu scrub reads\n", static_cast<unsigned long long>(bench.scrub_reads_));
  }
  finish("scrub", before);

  // Scrub of the link rows: the walk copy and the free list
  before = bench.failures_;
  {
    KnRamBackdoor walk_links(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_link_ram");
    KnRamBackdoor list(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_list_ram");
    const int walk_row = 1600;
    const int list_row = 1700;
    const bool walk_original = walk_links.get(walk_row, 4);
    const bool list_original = list.get(list_row, 7);
    walk_links.flip(walk_row, 4);
    list.flip(list_row, 7);
    bench.expected_counts_[kCntEccCorrected] += 2;
    bench.scrub_passes(2, 100000);
    if (walk_links.get(walk_row, 4) != walk_original) bench.fail("scrub did not repair walk link %d", walk_row);
    if (list.get(list_row, 7) != list_original) bench.fail("scrub did not repair free list row %d", list_row);
    if (!bench.logged(0, walk_row, 1)) bench.fail("no corrected walk link event for row %d", walk_row);
    if (!bench.logged(0, list_row, 2)) bench.fail("no corrected free list event for row %d", list_row);
    bench.counts_match("scrub links");

    // A cell row and its link copy scrubbed back to back: the cell's rewrite, which writes the
    // link too, lands while the link's own rewrite waits and must cancel it
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    const int row = 1234;
    const bool row_original = rows.get(row, 5 * 72 + 33);
    const bool link_original = walk_links.get(row, 9);
    rows.flip(row, 5 * 72 + 33);
    walk_links.flip(row, 9);
    bench.expected_counts_[kCntEccCorrected] += 2;
    bench.scrub_row_ = row;
    bench.scrub_valid_ = true;
    while (bench.scrub_valid_) bench.step();
    bench.scrub_row_ = kCells + row;
    bench.scrub_valid_ = true;
    while (bench.scrub_valid_) bench.step();
    for (int index = 0; index < 30; ++index) bench.step();
    bench.scrub_row_ = 0;
    if (rows.get(row, 5 * 72 + 33) != row_original) bench.fail("cell row %d not repaired", row);
    if (walk_links.get(row, 9) != link_original) bench.fail("walk link %d not repaired", row);
    bench.counts_match("scrub cell and link");
  }
  finish("scrub links", before);

  // Scrub reports a double-bit error in each array and leaves the row alone
  before = bench.failures_;
  {
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    KnRamBackdoor list(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_list_ram");
    const int row = 1800;
    const int list_row = 900;
    const bool first_bit = rows.get(row, 2 * 72 + 10);
    const bool second_bit = rows.get(row, 2 * 72 + 11);
    rows.flip(row, 2 * 72 + 10);
    rows.flip(row, 2 * 72 + 11);
    list.flip(list_row, 1);
    list.flip(list_row, 3);
    bench.expected_counts_[kCntEccUncorrected] += 2;
    bench.scrub_passes(1, 100000);
    if (!bench.logged(1, row, 0)) bench.fail("no uncorrectable event for scrubbed row %d", row);
    if (!bench.logged(1, list_row, 2)) bench.fail("no uncorrectable event for free list row %d", list_row);
    if (rows.get(row, 2 * 72 + 10) == first_bit || rows.get(row, 2 * 72 + 11) == second_bit)
      bench.fail("uncorrectable row %d was rewritten", row);
    rows.flip(row, 2 * 72 + 10);
    rows.flip(row, 2 * 72 + 11);
    list.flip(list_row, 1);
    list.flip(list_row, 3);
    bench.scrub_passes(1, 100000);
    bench.counts_match("scrub uncorrectable");
  }
  finish("scrub uncorrectable", before);

  // A write meets a scrubbed row with a corrected error at every offset from the scrub read,
  // from 8 cycles before the write starts to 23 after. The write must cancel the rewrite, or
  // a later read sees the old data or link.
  before = bench.failures_;
  {
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    KnRamBackdoor walk_links(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_link_ram");
    KnRamBackdoor list(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_list_ram");
    bench.mac_.gap_min = 0;
    bench.mac_.gap_max = 0;
    const char* names[] = {"cell rows", "walk links", "free list"};
    for (int memory = 0; memory < 3; ++memory) {
      int found = 0;
      for (int offset = 0; offset < 32; ++offset) {
        const size_t logged_before = bench.err_log_.size();
        int row = 0;
        if (memory == 2) {
          // The next freed cell is pushed at the list tail
          bench.frees_on_ = false;
          bench.mac_.frames.push_back(bench.make_frame(false, 100));
          while (bench.frees_.empty()) bench.step();
          row = bench.top_->list_tail;
          list.flip(row, static_cast<int>(bench.random_() % 19));
        } else {
          // The next frame takes the cell at the head of the allocation buffer
          row = bench.top_->alloc_cell;
          if (memory == 0) {
            rows.flip(row, static_cast<int>(bench.random_() % (16 * 72)));
          } else {
            walk_links.flip(row, static_cast<int>(bench.random_() % 19));
          }
        }
        const uint64_t allocs = bench.alloc_count_;
        for (int step = 0; step < 40; ++step) {
          if (step == offset) {
            bench.scrub_row_ = memory == 0 ? row : kCells + row;
            bench.scrub_valid_ = true;
          }
          if (step == 8) {
            if (memory == 2) {
              bench.frees_on_ = true;
            } else {
              // A one-cell frame, so that no refill of the allocation buffer blocks the link
              // scrub just before the write
              bench.mac_.frames.push_back(bench.make_frame(false, memory == 0 ? 200 : 100));
            }
          }
          bench.step();
        }
        if (memory != 2 && (bench.alloc_count_ == allocs || bench.last_alloc_cell_ < 0))
          bench.fail("%s: no cell taken", names[memory]);
        while (bench.scrub_valid_) bench.step();
        bench.run_until_idle(20000);
        // The scrub read counts the error only when it came before the write
        for (size_t index = logged_before; index < bench.err_log_.size(); ++index) {
          const auto& event = bench.err_log_[index];
          if (event.code == 0 && static_cast<int>(event.row) == row &&
              static_cast<int>((event.syndrome >> 13) & 3) == memory) {
            ++bench.expected_counts_[kCntEccCorrected];
            ++found;
          }
        }
      }
      bench.scrub_row_ = 0;
      std::printf("  %s: the scrub read came before the write at %d of 32 offsets\n", names[memory], found);
      if (found == 0 || found == 32) bench.fail("%s: the write never met the scrub read", names[memory]);
    }
    bench.counts_match("scrub race");
    bench.check_free_count(2048);
  }
  finish("scrub race", before);

  // Scrub at full rate under traffic, with single-bit errors in rows being written and read.
  // A stale rewrite would bring back old data, which the transmit compare catches.
  before = bench.failures_;
  {
    KnRamBackdoor rows(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_cells.u_row_ram");
    KnRamBackdoor walk_links(bench.context_.get(), "TOP.kn_rx_smoke_top.u_pbuf.u_free.u_link_ram");
    bench.mac_.gap_min = 0;
    bench.mac_.gap_max = 6;
    bench.inj_.gap_min = 2;
    bench.inj_.gap_max = 10;
    bench.fex_ready_percent_ = 90;
    bench.scrub_on_ = true;
    for (int index = 0; index < 150; ++index) {
      bench.mac_.frames.push_back(bench.make_frame(false, 60 + static_cast<int>(bench.random_() % 700)));
      if (index % 4 == 0) bench.inj_.frames.push_back(bench.make_frame(true, 60 + static_cast<int>(bench.random_() % 300)));
    }
    const uint64_t corrected_before = bench.counts_[kCntEccCorrected];
    std::vector<int> flipped_rows;
    int flips = 0;
    while (!bench.idle() && flips < 200) {
      for (int index = 0; index < 40; ++index) bench.step();
      int row = static_cast<int>(bench.random_() % kCells);
      if (std::find(flipped_rows.begin(), flipped_rows.end(), row) != flipped_rows.end()) continue;
      flipped_rows.push_back(row);
      if (flips % 4 == 3) {
        walk_links.flip(row, static_cast<int>(bench.random_() % 19));
      } else {
        rows.flip(row, static_cast<int>(bench.random_() % (16 * 72)));
      }
      ++flips;
    }
    bench.run_until_idle(200000);
    // Finish the pass in progress, then one whole pass
    bench.scrub_passes(2, 100000);
    const uint64_t found = bench.counts_[kCntEccCorrected] - corrected_before;
    std::printf("  %d single-bit errors injected, %llu corrected reads\n", flips, static_cast<unsigned long long>(found));
    if (found == 0 || found > 4ull * flips) bench.fail("%llu corrected reads for %d errors", (unsigned long long)found, flips);
    bench.expected_counts_[kCntEccCorrected] = bench.counts_[kCntEccCorrected];
    // Every error was rewritten or overwritten, so a further pass finds nothing
    bench.scrub_passes(1, 100000);
    bench.counts_match("scrub under traffic");
    bench.check_free_count(2048);
  }
  finish("scrub under traffic", before);

  // Reset in mid-traffic, then traffic again
  before = bench.failures_;
  bench.mac_.gap_min = 0;
  bench.mac_.gap_max = 3;
  for (int index = 0; index < 40; ++index) bench.mac_.frames.push_back(bench.make_frame(false, 60 + bench.random_() % 900));
  for (int index = 0; index < 300; ++index) bench.step();
  bench.reset();
  for (auto& count : bench.counts_) count = 0;
  for (auto& count : bench.expected_counts_) count = 0;
  {
    uint64_t start = bench.cycle_;
    while (!bench.top_->rx_init_done && bench.cycle_ - start < 5000) bench.step();
  }
  for (int index = 0; index < 30; ++index) bench.mac_.frames.push_back(bench.make_frame(false, 60 + bench.random_() % 900));
  bench.run_until_idle(100000);
  bench.counts_match("after reset");
  bench.check_free_count(2048);
  finish("reset under traffic", before);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
