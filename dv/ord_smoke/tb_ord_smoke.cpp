// Back-end smoke test
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_ord_smoke_top.h"
#include "kn_coverage.h"
#include "kn_edit_model.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

// Values typed in from the interface specification
constexpr int kCells = 2048;
constexpr int kOrderSlots = 512;
constexpr int kSeqSlots = 512;
constexpr uint64_t kWatchdogCycles = 4000000;

constexpr int kCntTxFrames = 14;
constexpr int kCntTxAborted = 15;
constexpr int kCntPuntFrames = 16;
constexpr int kCntOutDrops = 18;

constexpr int kDescHead = 0;
constexpr int kDescLen = 11;
constexpr int kDescPort = 25;
constexpr int kDescTs = 29;
constexpr int kDescSeq = 77;

template <typename W>
uint64_t GetBits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename W>
void SetByte(W& wide, int index, uint8_t value) {
  int word = index / 4;
  int shift = (index % 4) * 8;
  wide[word] = (wide[word] & ~(0xFFu << shift)) | (static_cast<uint32_t>(value) << shift);
}

struct Packet {
  kn::EditRecord record;
  int seq = -1;
  int head = -1;
  uint32_t desc[4] = {};
  std::vector<kn::OutFrame> outs;
  int bad_half = -1;  // first half with an uncorrectable error, or -1
  int l3 = 0;
  int l4 = 0;
  int proto = 0;
  bool verify = false;
};

struct Expected {
  kn::OutFrame frame;
  int bad_half = -1;
  int packet = 0;
  int l3 = 0;
  int l4 = 0;
  int proto = 0;
  bool verify = false;
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vkn_ord_smoke_top(context_.get())) {
    context_->randReset(2);
  }

  void Check(bool ok, const char* format, ...) {
    if (ok) {
      passed_++;
      return;
    }
    failed_++;
    if (failed_ > 40) return;
    va_list args;
    va_start(args, format);
    std::printf("FAIL: ");
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  void Tick() {
    top_->clk = 0;
    top_->eval();
    Sample();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL: watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle_));
      failed_++;
      Finish();
    }
    Drive();
  }

  void Reset() {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->cfg_rx_enable = 1;
    top_->cfg_min_frame = 60;
    top_->cfg_max_frame = 16000;
    top_->s_mac_tvalid = 0;
    top_->rx_fex_ready = 1;
    top_->dsp_ord_valid = 0;
    top_->m_mac_tready = 1;
    top_->tx_hif_tready = 1;
    for (int i = 0; i < 5; i++) Tick();
    top_->rst_n = 1;
    int wait = 0;
    while (!top_->rx_init_done && wait++ < 10000) Tick();
    Check(top_->rx_init_done, "initialization did not finish");
  }

  int Finish() {
    top_->final();
    kn_coverage_write(context_.get());
    std::printf("%d passed, %d failed\n", passed_, failed_);
    std::exit(failed_ == 0 ? 0 : 1);
  }

  // The free slot count shows the records held after the edge before the last one
  void SampleFreeSlots() {
    if (!top_->rst_n) {
      slot_writes_ = 0;
      slot_releases_ = 0;
      held_last_ = 0;
      return;
    }
    if (top_->ord_rx_release) slot_releases_++;
    const int expected = kOrderSlots - static_cast<int>(held_last_);
    if (top_->ord_free_slots != expected) {
      Check(false, "cycle %llu: ord_free_slots %d, expected %d", static_cast<unsigned long long>(cycle_),
            top_->ord_free_slots, expected);
    }
    held_last_ = slot_writes_ - slot_releases_;
    if (top_->dsp_ord_valid) slot_writes_++;
  }

  // Sample outputs before the rising edge
  void Sample() {
    for (int i = 0; i < 32; i++) {
      if ((top_->cnt_event >> i) & 1) counts_[i]++;
    }
    if (top_->ord_rx_release) released_++;
    SampleFreeSlots();
    if (top_->rx_fex_valid && top_->rx_fex_ready) {
      descs_.push_back({});
      for (int w = 0; w < 4; w++) descs_.back()[w] = top_->rx_fex_desc[w];
    }
    if (top_->m_mac_tvalid && top_->m_mac_tready) Beat(false);
    if (top_->tx_hif_tvalid && top_->tx_hif_tready) Beat(true);
  }

  void Beat(bool host) {
    const auto& data = host ? top_->tx_hif_tdata : top_->m_mac_tdata;
    uint64_t keep = host ? top_->tx_hif_tkeep : top_->m_mac_tkeep;
    bool last = host ? top_->tx_hif_tlast : top_->m_mac_tlast;
    uint64_t user = host ? top_->tx_hif_tuser : top_->m_mac_tuser;
    auto& frame = host ? host_frame_ : mac_frame_;
    auto& users = host ? host_users_ : mac_users_;
    int bytes = 0;
    while (bytes < 64 && ((keep >> bytes) & 1)) bytes++;
    Check(last || keep == ~0ull, "beat without tlast has partial tkeep");
    Check(bytes == 64 || ((keep >> bytes) == 0), "tkeep not contiguous");
    for (int i = 0; i < bytes; i++) frame.push_back(static_cast<uint8_t>(data[i / 4] >> ((i % 4) * 8)));
    users.push_back(user);
    beats_++;
    if (first_beat_cycle_ == 0) first_beat_cycle_ = cycle_;
    last_beat_cycle_ = cycle_;
    if (last) {
      FrameDone(host, frame, users);
      frame.clear();
      users.clear();
    }
  }

  void FrameDone(bool host, const std::vector<uint8_t>& bytes, const std::vector<uint64_t>& users) {
    frames_out_++;
    if (expected_.empty()) {
      Check(false, "unexpected %s frame of %zu bytes", host ? "host" : "MAC", bytes.size());
      return;
    }
    Expected want = expected_.front();
    expected_.pop_front();
    const kn::OutFrame& f = want.frame;
    Check(f.host == host, "packet %d went to the %s stream", want.packet, host ? "host" : "MAC");
    uint64_t error_bit = 1ull << 4;
    if (want.bad_half >= 0) {
      // The frame ends at the beat that carries the first bytes of the bad half
      int shift_kind = f.shift > 0 ? 1 : f.shift < 0 ? 2 : 0;
      int end_beat = shift_kind == 2 ? std::max(want.bad_half - 1, 0) : want.bad_half;
      int beats = static_cast<int>(users.size());
      Check(beats == end_beat + 1, "packet %d aborted after %d beats, expected %d", want.packet, beats,
            end_beat + 1);
      Check((users.back() & error_bit) != 0, "packet %d abort without tuser.error", want.packet);
      size_t good = static_cast<size_t>(std::max(beats - 1, 0)) * 64;
      bool same = bytes.size() >= good && f.bytes.size() >= good &&
                  std::equal(bytes.begin(), bytes.begin() + good, f.bytes.begin());
      Check(same, "packet %d data before the abort differs", want.packet);
      return;
    }
    for (size_t i = 0; i < users.size(); i++) {
      Check(users[i] == f.tuser, "packet %d beat %zu tuser %016llx, expected %016llx", want.packet, i,
            static_cast<unsigned long long>(users[i]), static_cast<unsigned long long>(f.tuser));
    }
    if (bytes != f.bytes) {
      size_t at = 0;
      while (at < bytes.size() && at < f.bytes.size() && bytes[at] == f.bytes[at]) at++;
      Check(false, "packet %d frame differs at byte %zu (length %zu, expected %zu)", want.packet, at,
            bytes.size(), f.bytes.size());
    } else {
      passed_++;
    }
    if (want.verify) {
      std::string why = kn::VerifyChecksums(bytes, want.l3 + f.shift, want.l4 + f.shift, want.proto);
      Check(why.empty(), "packet %d %s does not verify", want.packet, why.c_str());
    }
  }

  // Drive inputs after the rising edge
  void Drive() {
    // Send frame beats
    top_->s_mac_tvalid = 0;
    if (!tx_beats_.empty() && top_->s_mac_tready) {
      const auto& beat = tx_beats_.front();
      top_->s_mac_tvalid = 1;
      for (int w = 0; w < 16; w++) top_->s_mac_tdata[w] = beat.data[w];
      top_->s_mac_tkeep = beat.keep;
      top_->s_mac_tlast = beat.last;
      top_->s_mac_tuser = beat.user;
      tx_beats_.pop_front();
    }

    // Retire one record
    top_->dsp_ord_valid = 0;
    if (!retire_queue_.empty() && retire_chance_(rng_)) {
      std::uniform_int_distribution<size_t> pick(0, std::min<size_t>(retire_queue_.size(), window_) - 1);
      size_t at = in_order_ ? 0 : pick(rng_);
      int index = retire_queue_[at];
      retire_queue_.erase(retire_queue_.begin() + at);
      Retire(packets_[index]);
    }

    // Apply backpressure
    if (stall_left_ > 0) {
      stall_left_--;
      top_->m_mac_tready = 0;
      top_->tx_hif_tready = stall_host_ ? 0 : 1;
    } else {
      top_->m_mac_tready = mac_ready_(rng_);
      top_->tx_hif_tready = host_ready_(rng_);
    }
  }

  void Retire(const Packet& p) {
    const kn::EditRecord& r = p.record;
    top_->dsp_ord_valid = 1;
    top_->dsp_ord_seq = p.seq;
    for (int w = 0; w < 4; w++) top_->dsp_ord_desc[w] = p.desc[w];
    top_->dsp_ord_results = r.results;
    top_->dsp_ord_result0 = r.result[0];
    top_->dsp_ord_result1 = r.result[1];
    for (int i = 0; i < 64; i++) SetByte(top_->dsp_ord_edit, i, r.edit[i]);
    top_->dsp_ord_hdr_info = r.hdr_info;
    top_->dsp_ord_punt_reason = r.punt_reason;
  }

  struct InBeat {
    uint32_t data[16];
    uint64_t keep;
    bool last;
    uint64_t user;
  };

  void Send(const std::vector<uint8_t>& frame, int port, uint64_t ts) {
    for (size_t at = 0; at < frame.size(); at += 64) {
      InBeat beat = {};
      int n = static_cast<int>(std::min<size_t>(64, frame.size() - at));
      for (int i = 0; i < n; i++) beat.data[i / 4] |= static_cast<uint32_t>(frame[at + i]) << ((i % 4) * 8);
      beat.keep = n == 64 ? ~0ull : ((1ull << n) - 1);
      beat.last = at + 64 >= frame.size();
      beat.user = (ts << 16) | static_cast<uint64_t>(port);
      tx_beats_.push_back(beat);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_ord_smoke_top> top_;
  std::mt19937_64 rng_{20261220};
  std::bernoulli_distribution retire_chance_{1.0};
  std::bernoulli_distribution mac_ready_{1.0};
  std::bernoulli_distribution host_ready_{1.0};
  size_t window_ = 64;
  bool in_order_ = false;
  int stall_left_ = 0;
  bool stall_host_ = false;
  uint64_t cycle_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  uint64_t counts_[32] = {};
  uint64_t released_ = 0;
  uint64_t slot_writes_ = 0;
  uint64_t slot_releases_ = 0;
  uint64_t held_last_ = 0;
  uint64_t beats_ = 0;
  uint64_t frames_out_ = 0;
  uint64_t first_beat_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  std::deque<std::array<uint32_t, 4>> descs_;
  std::deque<InBeat> tx_beats_;
  std::vector<Packet> packets_;
  std::vector<int> retire_queue_;
  std::deque<Expected> expected_;
  std::vector<uint8_t> mac_frame_;
  std::vector<uint8_t> host_frame_;
  std::vector<uint64_t> mac_users_;
  std::vector<uint64_t> host_users_;
};

// Frame builder
struct Shape {
  int kind = 0;  // 0 IPv4, 1 IPv6, 2 ARP
  int l4 = 6;
  int vlans = 0;
  int payload = 0;
  bool options = false;
  bool later_fragment = false;
  bool first_fragment = false;
  bool ext = false;
  bool udp_zero = false;
};

void Put16(std::vector<uint8_t>& f, size_t pos, uint16_t v) {
  f[pos] = static_cast<uint8_t>(v >> 8);
  f[pos + 1] = static_cast<uint8_t>(v);
}

uint16_t Checksum(const std::vector<uint8_t>& f, size_t begin, size_t end, uint32_t sum) {
  for (size_t i = begin; i < end; i += 2) sum += static_cast<uint32_t>(f[i] << 8) | (i + 1 < end ? f[i + 1] : 0);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(~sum);
}

Packet Build(std::mt19937_64& rng, const Shape& s) {
  std::uniform_int_distribution<int> byte(0, 255);
  Packet p;
  std::vector<uint8_t> f;
  for (int i = 0; i < 12; i++) f.push_back(static_cast<uint8_t>(byte(rng)));
  for (int v = 0; v < s.vlans; v++) {
    f.push_back(v == 0 && s.vlans == 2 ? 0x88 : 0x81);
    f.push_back(v == 0 && s.vlans == 2 ? 0xA8 : 0x00);
    f.push_back(static_cast<uint8_t>(byte(rng) & 0x0F));
    f.push_back(static_cast<uint8_t>(byte(rng)));
  }
  int l3 = static_cast<int>(f.size()) + 2;
  uint16_t ether_type = s.kind == 0 ? 0x0800 : s.kind == 1 ? 0x86DD : 0x0806;
  f.push_back(static_cast<uint8_t>(ether_type >> 8));
  f.push_back(static_cast<uint8_t>(ether_type));
  int l4 = 0;
  int proto = s.l4;
  if (s.kind == 2) {
    for (int i = 0; i < 28; i++) f.push_back(static_cast<uint8_t>(byte(rng)));
    proto = 0;
  } else if (s.kind == 0) {
    int ihl = s.options ? 8 : 5;
    f.resize(l3 + ihl * 4);
    f[l3] = static_cast<uint8_t>(0x40 | ihl);
    f[l3 + 1] = static_cast<uint8_t>(byte(rng));
    f[l3 + 8] = static_cast<uint8_t>(byte(rng) % 3 == 0 ? 0 : byte(rng));
    f[l3 + 9] = static_cast<uint8_t>(proto);
    if (s.later_fragment) Put16(f, l3 + 6, static_cast<uint16_t>(0x2000 | 185));
    if (s.first_fragment) Put16(f, l3 + 6, 0x2000);
    for (int i = 12; i < 20; i++) f[l3 + i] = static_cast<uint8_t>(byte(rng));
    for (int i = 20; i < ihl * 4; i++) f[l3 + i] = 1;
    l4 = l3 + ihl * 4;
  } else {
    f.resize(l3 + 40);
    f[l3] = static_cast<uint8_t>(0x60 | (byte(rng) & 0xF));
    f[l3 + 1] = static_cast<uint8_t>(byte(rng));
    f[l3 + 7] = static_cast<uint8_t>(byte(rng) % 3 == 0 ? 0 : byte(rng));
    for (int i = 8; i < 40; i++) f[l3 + i] = static_cast<uint8_t>(byte(rng));
    int next_field = l3 + 6;
    if (s.ext) {
      f[next_field] = 60;
      size_t at = f.size();
      f.resize(at + 16);
      f[at + 1] = 1;
      next_field = static_cast<int>(at);
    }
    if (s.later_fragment || s.first_fragment) {
      f[next_field] = 44;
      size_t at = f.size();
      f.resize(at + 8);
      Put16(f, at + 2, static_cast<uint16_t>(s.later_fragment ? (100 << 3) | 1 : 1));
      next_field = static_cast<int>(at);
    }
    f[next_field] = static_cast<uint8_t>(proto);
    l4 = static_cast<int>(f.size());
  }

  // L4 header and payload
  if (s.kind != 2) {
    int header = proto == 6 ? 20 : 8;
    size_t at = f.size();
    f.resize(at + header + s.payload);
    for (size_t i = at; i < f.size(); i++) f[i] = static_cast<uint8_t>(byte(rng));
    if (proto == 6) f[at + 12] = 0x50;
    if (proto == 17) Put16(f, at + 4, static_cast<uint16_t>(header + s.payload));
    int l4_end = static_cast<int>(f.size());
    if (s.kind == 0) {
      Put16(f, l3 + 2, static_cast<uint16_t>(l4_end - l3));
      Put16(f, l3 + 10, 0);
      Put16(f, l3 + 10, Checksum(f, l3, l4, 0));
    } else {
      Put16(f, l3 + 4, static_cast<uint16_t>(l4_end - l3 - 40));
    }
    int sum_at = proto == 6 ? 16 : proto == 17 ? 6 : 2;
    bool has_sum = proto == 6 || proto == 17 || (proto == 58 && s.kind == 1) || proto == 1;
    if (has_sum && !s.later_fragment && !s.first_fragment) {
      Put16(f, at + sum_at, 0);
      uint32_t pseudo = 0;
      if (proto != 1) {
        int addr_at = s.kind == 0 ? l3 + 12 : l3 + 8;
        int addr_end = s.kind == 0 ? l3 + 20 : l3 + 40;
        for (int i = addr_at; i < addr_end; i += 2) pseudo += static_cast<uint32_t>(f[i] << 8) | f[i + 1];
        pseudo += static_cast<uint32_t>(proto + (l4_end - l4));
      }
      uint16_t sum = Checksum(f, l4, l4_end, pseudo);
      if (proto == 17 && sum == 0) sum = 0xFFFF;
      if (s.udp_zero && proto == 17 && s.kind == 0) sum = 0;
      Put16(f, at + sum_at, sum);
      p.verify = !s.udp_zero;
    }
  }
  while (f.size() < 60) f.push_back(0);

  p.l3 = l3;
  p.l4 = l4;
  p.proto = proto;
  p.record.frame = f;
  p.record.hdr_info = static_cast<uint32_t>(proto) | (static_cast<uint32_t>(l3) << kn::kInfoL3) |
                      (static_cast<uint32_t>(l4) << kn::kInfoL4) |
                      (static_cast<uint32_t>(s.vlans) << kn::kInfoVlans);
  if (s.kind != 2 && !s.later_fragment) p.record.hdr_info |= (s.kind == 0 ? 1u : 2u) << kn::kInfoKeyType;
  return p;
}

Shape RandomShape(std::mt19937_64& rng, int max_payload) {
  std::uniform_int_distribution<int> pick(0, 99);
  Shape s;
  int k = pick(rng);
  s.kind = k < 50 ? 0 : k < 92 ? 1 : 2;
  int l4 = pick(rng);
  s.l4 = l4 < 45 ? 6 : l4 < 85 ? 17 : (s.kind == 0 ? 1 : 58);
  s.vlans = pick(rng) % 3;
  s.options = s.kind == 0 && pick(rng) < 15;
  s.ext = s.kind == 1 && pick(rng) < 20;
  int frag = pick(rng);
  s.later_fragment = s.kind != 2 && frag < 6;
  s.first_fragment = s.kind != 2 && !s.later_fragment && frag < 10;
  s.udp_zero = pick(rng) < 20;
  int size = pick(rng);
  std::uniform_int_distribution<int> small(0, 80);
  std::uniform_int_distribution<int> large(0, max_payload);
  s.payload = size < 55 ? small(rng) : large(rng);
  return s;
}

uint32_t RandomResult(std::mt19937_64& rng) {
  std::uniform_int_distribution<uint32_t> any(0, 0xFFFFFFFF);
  std::uniform_int_distribution<int> pick(0, 99);
  uint32_t r = any(rng) & 0x00FFFF00;
  int d = pick(rng);
  uint32_t dest = d < 60 ? 1 : d < 85 ? 2 : d < 92 ? 0 : 3;
  r |= dest | ((any(rng) & 0x3F) << 2);
  if (pick(rng) < 30) r &= ~(3u << 22);
  return r;
}

void FillRecord(std::mt19937_64& rng, Packet& p, bool allow_punt) {
  std::uniform_int_distribution<int> pick(0, 99);
  std::uniform_int_distribution<int> byte(0, 255);
  kn::EditRecord& r = p.record;
  for (int i = 0; i < 64; i++) r.edit[i] = static_cast<uint8_t>(byte(rng));
  int n = pick(rng);
  r.results = n < 8 ? 0 : n < 60 ? 1 : 2;
  r.result[0] = RandomResult(rng);
  r.result[1] = RandomResult(rng);
  if (allow_punt && pick(rng) < 6) r.punt_reason = static_cast<uint8_t>(pick(rng) < 50 ? 0x81 : 0xC3);
}

// Send packets and take their descriptors in arrival order
void Admit(Bench& bench, std::vector<Packet>& batch) {
  uint64_t ts = bench.cycle_ * 2;
  size_t first = bench.packets_.size();
  for (auto& p : batch) {
    p.record.timestamp = ++ts;
    p.record.port = 3;
    bench.Send(p.record.frame, p.record.port, p.record.timestamp);
    bench.packets_.push_back(p);
  }
  size_t taken = 0;
  int wait = 0;
  while (taken < batch.size() && wait++ < 200000) {
    bench.Tick();
    while (!bench.descs_.empty()) {
      auto d = bench.descs_.front();
      bench.descs_.pop_front();
      Packet& p = bench.packets_[first + taken];
      for (int w = 0; w < 4; w++) p.desc[w] = d[w];
      p.seq = static_cast<int>(GetBits(d, kDescSeq, 9));
      p.head = static_cast<int>(GetBits(d, kDescHead, 11));
      bench.Check(GetBits(d, kDescLen, 14) == p.record.frame.size(), "descriptor length");
      bench.Check(static_cast<int>(GetBits(d, kDescPort, 4)) == p.record.port, "descriptor port");
      bench.Check(GetBits(d, kDescTs, 48) == p.record.timestamp, "descriptor timestamp");
      taken++;
    }
  }
  bench.Check(taken == batch.size(), "only %zu of %zu descriptors", taken, batch.size());
}

// Queue the expected outputs in sequence order and hand the records to the retire driver
void Release(Bench& bench, size_t first, size_t count) {
  for (size_t i = first; i < first + count; i++) {
    Packet& p = bench.packets_[i];
    p.outs = kn::ExpectedOutputs(p.record);
    for (const auto& out : p.outs) {
      Expected e;
      e.frame = out;
      e.bad_half = p.bad_half;
      e.packet = static_cast<int>(i);
      e.l3 = p.l3;
      e.l4 = p.l4;
      e.proto = p.proto;
      e.verify = p.verify && p.record.punt_reason == 0;
      bench.expected_.push_back(e);
    }
    bench.retire_queue_.push_back(static_cast<int>(i));
  }
}

bool Drain(Bench& bench, uint64_t limit) {
  uint64_t start = bench.cycle_;
  while (bench.cycle_ - start < limit) {
    bench.Tick();
    if (bench.retire_queue_.empty() && bench.expected_.empty() && bench.top_->ord_idle && bench.top_->tx_idle)
      return true;
  }
  return false;
}

void CheckCounts(Bench& bench, const char* phase) {
  uint64_t mac = 0, host = 0, aborted = 0, drops = 0;
  for (const auto& p : bench.packets_) {
    bool any = false;
    for (const auto& out : p.outs) {
      (out.host ? host : mac)++;
      if (p.bad_half >= 0) aborted++;
      any = true;
    }
    if (!any) drops++;
  }
  for (int i = 0; i < 300; i++) bench.Tick();
  bench.Check(bench.counts_[kCntTxFrames] == mac, "%s: TX_FRAMES %llu, expected %llu", phase,
              static_cast<unsigned long long>(bench.counts_[kCntTxFrames]), static_cast<unsigned long long>(mac));
  bench.Check(bench.counts_[kCntPuntFrames] == host, "%s: PUNT_FRAMES %llu, expected %llu", phase,
              static_cast<unsigned long long>(bench.counts_[kCntPuntFrames]),
              static_cast<unsigned long long>(host));
  bench.Check(bench.counts_[kCntTxAborted] == aborted, "%s: TX_ABORTED %llu, expected %llu", phase,
              static_cast<unsigned long long>(bench.counts_[kCntTxAborted]),
              static_cast<unsigned long long>(aborted));
  bench.Check(bench.counts_[kCntOutDrops] == drops, "%s: OUT_DROPS %llu, expected %llu", phase,
              static_cast<unsigned long long>(bench.counts_[kCntOutDrops]), static_cast<unsigned long long>(drops));
  bench.Check(bench.top_->pbuf_free_count == kCells, "%s: %d cells free after the drain, expected %d", phase,
              bench.top_->pbuf_free_count, kCells);
  bench.Check(bench.top_->ord_free_slots == kOrderSlots, "%s: %d order slots free after the drain, expected %d",
              phase, bench.top_->ord_free_slots, kOrderSlots);
  bench.Check(bench.released_ == bench.packets_.size(), "%s: %llu sequence numbers released, expected %zu", phase,
              static_cast<unsigned long long>(bench.released_), bench.packets_.size());
  std::printf("%s: %llu MAC frames, %llu host frames, %llu aborted, %llu dropped packets\n", phase,
              static_cast<unsigned long long>(mac), static_cast<unsigned long long>(host),
              static_cast<unsigned long long>(aborted), static_cast<unsigned long long>(drops));
}

// Flip two bits of one 64-bit word so that the half reads as uncorrectable
void Corrupt(Bench& bench, Packet& p, int half) {
  KnRamBackdoor rows(bench.context_.get(), "TOP.kn_ord_smoke_top.u_pbuf.u_cells.u_row_ram");
  KnRamBackdoor links(bench.context_.get(), "TOP.kn_ord_smoke_top.u_pbuf.u_free.u_link_ram");
  int cell = p.head;
  for (int c = 0; c < half / 2; c++) {
    uint32_t next = 0;
    for (int b = 0; b < 11; b++) next |= static_cast<uint32_t>(links.get(cell, b)) << b;
    cell = static_cast<int>(next);
  }
  int word = (half % 2) * 8 + 3;
  rows.flip(cell, word * 72 + 5);
  rows.flip(cell, word * 72 + 17);
  p.bad_half = half;
}

double RunRate(Bench& bench, const char* name, int count, int payload, uint32_t result) {
  std::mt19937_64& rng = bench.rng_;
  bench.retire_chance_ = std::bernoulli_distribution(1.0);
  bench.mac_ready_ = std::bernoulli_distribution(1.0);
  bench.host_ready_ = std::bernoulli_distribution(1.0);
  bench.in_order_ = false;
  std::vector<Packet> batch;
  for (int i = 0; i < count; i++) {
    Shape s;
    s.kind = 0;
    s.l4 = 17;
    s.payload = payload;
    Packet p = Build(rng, s);
    p.record.results = 1;
    p.record.result[0] = result;
    batch.push_back(p);
  }
  size_t first = bench.packets_.size();
  Admit(bench, batch);
  uint64_t beats_before = bench.beats_;
  uint64_t frames_before = bench.frames_out_;
  bench.first_beat_cycle_ = 0;
  Release(bench, first, batch.size());
  bool drained = Drain(bench, 400000);
  bench.Check(drained, "%s: rate batch did not drain", name);
  uint64_t cycles = bench.last_beat_cycle_ - bench.first_beat_cycle_ + 1;
  uint64_t frames = bench.frames_out_ - frames_before;
  uint64_t beats = bench.beats_ - beats_before;
  double per_frame = static_cast<double>(cycles) / static_cast<double>(frames);
  std::printf("rate %s: %llu frames of %zu bytes, %llu beats in %llu cycles: %.2f cycles per frame, %.2f beats per cycle\n",
              name, static_cast<unsigned long long>(frames), batch[0].record.frame.size(),
              static_cast<unsigned long long>(beats), static_cast<unsigned long long>(cycles), per_frame,
              static_cast<double>(beats) / static_cast<double>(cycles));
  return per_frame;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  std::mt19937_64& rng = bench.rng_;
  bench.Reset();
  std::printf("reset done at cycle %llu\n", static_cast<unsigned long long>(bench.cycle_));

  // Random traffic with every edit, out-of-order retire and backpressure
  {
    bench.retire_chance_ = std::bernoulli_distribution(0.4);
    bench.mac_ready_ = std::bernoulli_distribution(0.7);
    bench.host_ready_ = std::bernoulli_distribution(0.6);
    int total = 0;
    for (int round = 0; round < 12; round++) {
      std::vector<Packet> batch;
      for (int i = 0; i < 60; i++) {
        Packet p = Build(rng, RandomShape(rng, round % 4 == 3 ? 3000 : 700));
        FillRecord(rng, p, true);
        batch.push_back(p);
      }
      size_t first = bench.packets_.size();
      Admit(bench, batch);
      std::uniform_int_distribution<int> pick(0, 99);
      for (size_t i = first; i < bench.packets_.size(); i++) {
        Packet& p = bench.packets_[i];
        if (pick(rng) < 4) {
          int halves = static_cast<int>((p.record.frame.size() + 63) / 64);
          std::uniform_int_distribution<int> half(0, halves - 1);
          Corrupt(bench, p, half(rng));
        }
      }
      Release(bench, first, batch.size());
      total += static_cast<int>(batch.size());
      if (round % 3 == 2) bench.stall_left_ = 3000;
      bench.stall_host_ = round % 2 == 0;
      bool drained = Drain(bench, 300000);
      bench.Check(drained, "random round %d did not drain (%zu outputs outstanding)", round, bench.expected_.size());
      std::printf("random round %d: %d packets, %llu frames out, cycle %llu\n", round, total,
                  static_cast<unsigned long long>(bench.frames_out_), static_cast<unsigned long long>(bench.cycle_));
    }
    CheckCounts(bench, "random");
  }

  // Two outputs per packet under long transmit backpressure
  {
    bench.retire_chance_ = std::bernoulli_distribution(1.0);
    std::vector<Packet> batch;
    for (int i = 0; i < 200; i++) {
      Packet p = Build(rng, RandomShape(rng, 400));
      FillRecord(rng, p, false);
      p.record.results = 2;
      p.record.result[0] = (RandomResult(rng) & ~3u) | 1;
      p.record.result[1] = (RandomResult(rng) & ~3u) | (i % 2 ? 1 : 2);
      batch.push_back(p);
    }
    size_t first = bench.packets_.size();
    Admit(bench, batch);
    bench.stall_left_ = 20000;
    bench.stall_host_ = true;
    Release(bench, first, batch.size());
    bool drained = Drain(bench, 400000);
    bench.Check(drained, "two-output batch did not drain");
    std::printf("two outputs under backpressure: %zu packets, cycle %llu\n", batch.size(),
                static_cast<unsigned long long>(bench.cycle_));
    CheckCounts(bench, "two outputs");
  }

  // Reset in mid-traffic, then traffic again from the first cycle the buffer is ready
  {
    bench.retire_chance_ = std::bernoulli_distribution(0.5);
    bench.mac_ready_ = std::bernoulli_distribution(0.8);
    bench.host_ready_ = std::bernoulli_distribution(0.8);
    std::vector<Packet> batch;
    for (int i = 0; i < 80; i++) {
      Packet p = Build(rng, RandomShape(rng, 1500));
      FillRecord(rng, p, true);
      batch.push_back(p);
    }
    size_t first = bench.packets_.size();
    Admit(bench, batch);
    Release(bench, first, batch.size());
    for (int i = 0; i < 150; i++) bench.Tick();
    bench.top_->rst_n = 0;
    bench.top_->dsp_ord_valid = 0;
    bench.top_->s_mac_tvalid = 0;
    for (int i = 0; i < 6; i++) {
      bench.top_->eval();
      bench.Check(!bench.top_->m_mac_tvalid && !bench.top_->tx_hif_tvalid, "stream valid during reset");
      bench.Check(!bench.top_->ord_rx_release, "release pulse during reset");
      bench.Tick();
      bench.top_->dsp_ord_valid = 0;
    }
    bench.expected_.clear();
    bench.retire_queue_.clear();
    bench.mac_frame_.clear();
    bench.host_frame_.clear();
    bench.mac_users_.clear();
    bench.host_users_.clear();
    bench.descs_.clear();
    bench.tx_beats_.clear();
    bench.packets_.clear();
    std::fill(std::begin(bench.counts_), std::end(bench.counts_), 0);
    bench.released_ = 0;
    bench.top_->rst_n = 1;
    int wait = 0;
    while (!bench.top_->rx_init_done && wait++ < 10000) bench.Tick();
    bench.Check(bench.top_->ord_idle && bench.top_->tx_idle, "back end not idle after reset");
    std::vector<Packet> again;
    for (int i = 0; i < 120; i++) {
      Packet p = Build(rng, RandomShape(rng, 1500));
      FillRecord(rng, p, true);
      again.push_back(p);
    }
    Admit(bench, again);
    Release(bench, 0, again.size());
    bool drained = Drain(bench, 300000);
    bench.Check(drained, "traffic after the reset did not drain");
    std::printf("reset in mid-traffic: %zu packets after the reset, cycle %llu\n", again.size(),
                static_cast<unsigned long long>(bench.cycle_));
    CheckCounts(bench, "after reset");
  }

  // Rates without backpressure
  double small = RunRate(bench, "64-byte", 400, 22, 1);
  double small_push = RunRate(bench, "64-byte with VLAN push", 400, 22, 1 | (1u << 8) | (1u << 22));
  RunRate(bench, "1500-byte", 120, 1458, 1);
  RunRate(bench, "9000-byte", 20, 8958, 1);
  // Latency of one packet through an idle back end
  {
    std::vector<Packet> batch;
    Shape shape;
    shape.payload = 22;
    batch.push_back(Build(rng, shape));
    batch[0].record.results = 1;
    batch[0].record.result[0] = 1 | (1u << 14);
    size_t first = bench.packets_.size();
    Admit(bench, batch);
    for (int i = 0; i < 50; i++) bench.Tick();
    bench.first_beat_cycle_ = 0;
    uint64_t start = bench.cycle_;
    Release(bench, first, 1);
    bool drained = Drain(bench, 1000);
    bench.Check(drained, "single packet did not drain");
    std::printf("latency: first beat %llu cycles after the retire record\n",
                static_cast<unsigned long long>(bench.first_beat_cycle_ - start));
  }

  bench.Check(small <= 3.86, "64-byte frames at %.2f cycles each, slower than 3.86", small);
  bench.Check(small_push <= 3.86, "edited 64-byte frames at %.2f cycles each, slower than 3.86", small_push);
  CheckCounts(bench, "rates");
  return bench.Finish();
}
