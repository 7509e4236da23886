// Flow-state testbench
#include "kn_fs_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vkn_fs_tb.h"
#include "kn_cover.h"
#include "verilated.h"

namespace kn {
namespace fs {

namespace {

// Descriptor fields
constexpr unsigned kDescHead = 0;
constexpr unsigned kDescLen = 11;
constexpr unsigned kDescPort = 25;
constexpr unsigned kDescTs = 29;
constexpr unsigned kDescSeq = 77;
constexpr unsigned kDescWords = 4;

constexpr unsigned kDispatchEntryW = 13;

constexpr unsigned kReissueDelay = 20;
constexpr uint32_t kReissueBit = 1u << 28;

// Counter bits that each unit may raise
constexpr uint32_t kFscCounters = 1u << 12 | 1u << 13 | 1u << 20 | 1u << 21;
constexpr uint32_t kFlkCounters = 1u << 8 | 1u << 9 | 1u << 10 | 1u << 11 | 1u << 23;

// Partner commands: PAIR_FAILED counter, log code and the entry index in bank word 26
constexpr unsigned kPairFailedCounter = 29;
constexpr uint32_t kDspCounters = 1u << kPairFailedCounter;
constexpr unsigned kEvPairFailed = 9;
constexpr unsigned kEvReadError = 4;
constexpr unsigned kEvWriteError = 5;
constexpr unsigned kEvPoisonWrite = 10;
constexpr uint32_t kIndexMask = 0x3FFFFFu << 8;

template <typename Wide>
void put_bits(Wide &wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_bits(const Wide &wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    const unsigned bit = lsb + i;
    value |= uint64_t((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

std::string hex32(uint32_t value) {
  char text[12];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

}  // namespace

FsBench::FsBench(VerilatedContext *context, Vkn_fs_tb *top) : context_(context), top_(top) {}

void FsBench::expect(bool condition, const std::string &what) {
  checks_++;
  if (!condition) fail(what);
}

void FsBench::fail(const std::string &what) {
  errors_++;
  if (++printed_ <= 25) std::printf("    ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
}

void FsBench::clear_inputs() {
  top_->dsp_fex_ctx_ready = 0;
  top_->dsp_fex_rei_ready = 1;
  top_->fex_dsp_valid = 0;
  top_->fex_dsp_reissue = 0;
  top_->cl_dsp_valid = 0;
  top_->cl_dsp_idle = 0;
  top_->cl_dsp_failed = 0;
  top_->cfg_table_init_start = 0;
  top_->tb_poison_valid = 0;
  top_->age_flk_rd_valid = 0;
  top_->flk_age_rd_ready = 1;
  top_->fsc_scrub_valid = 0;
  top_->age_dsp_valid = 0;
}

void FsBench::start(const BenchConfig &config) {
  config_ = config;
  config_.dram.entry_base = config.table.entry_base;
  config_.dram.entry_bytes = 64ull * 8 << config.table.bucket_log2;
  ref_.reset(new FsRef(config.table));
  dram_.reset(new sys::DramModel(config_.dram));
  random_.seed(config.seed);
  timestamp_ = 1ull << 24;
  next_seq_ = 0;
  seq_recorded_ = {};
  seq_issued_ = seq_released_ = peak_in_flight_ = 0;
  printed_ = 0;
  packets_.clear();
  by_timestamp_.clear();
  by_seq_.clear();
  queue_.clear();
  contexts_.clear();
  contexts_seen_.clear();
  contexts_out_.clear();
  presenting_ = false;
  collect_contexts_ = false;
  reissues_.clear();
  presenting_reissue_ = false;
  failed_engines_ = 0;
  failed_since_ = {};
  fsc_events_ = {};
  flk_events_ = {};
  flk_log_.clear();
  free_slots_reported_ = false;
  dsp_events_ = {};
  dsp_logs_ = 0;
  partners_.clear();
  id_by_context_ = {};
  previous_by_context_ = {};
  stray_events_ = 0;
  issue_ = Issue();
  stalls_ = Stalls();
  scrub_rows_.clear();
  age_stream_.clear();
  age_streaming_ = false;
  age_answers_.clear();
  age_reads_open_ = age_reads_peak_ = 0;
  age_check_state_ = kAgeIdle;
  age_result_ = -1;
  age_timeout_.fill(0xffffffffu);
  for (unsigned i = 0; i < 8; i++) top_->cfg_age_timeout[i] = age_timeout_[i];
  threads_ = {};
  retire_queue_.clear();
  retiring_ = -1;
  loading_ = -1;
  dispatched_ = 0;
  dispatch_log_.clear();
  writes_open_ = peak_reads_ = peak_writes_ = 0;
  read_issued_ = {};
  longest_read_wait_ = 0;
  entry_lines_written_.clear();
  refused_open_.clear();
  policy_ = [](const BenchPacket &, std::mt19937_64 &) { return Plan(); };
  monitor_ = nullptr;

  // Configuration as kn_csr drives it
  top_->cfg_bucket_base = config.table.bucket_base;
  top_->cfg_entry_base = config.table.entry_base;
  top_->cfg_bucket_log2 = config.table.bucket_log2;
  top_->cfg_auto_insert = config.table.auto_insert;
  top_->cfg_seed = config.table.seed;
  top_->cfg_mal_action = config.malformed_actions;
  top_->cfg_quarantine = 0;
  for (unsigned k = 0; k < 16; k++) put_bits(top_->cfg_dispatch, k * kDispatchEntryW, kDispatchEntryW, 0x100 + 4 * k);

  // Drive rst_n high first so that Verilator sees its fall
  clear_inputs();
  top_->rst_n = 1;
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 0;
  for (unsigned i = 0; i < 8; i++) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  top_->rst_n = 1;
  cycle_ = 0;
  last_progress_ = 0;
  read_queue_full_ = false;
}

void FsBench::reset_in_traffic(unsigned cycles) {
  if (ref_->pending()) kn_cover("reset_with_packets_in_flight");
  std::printf("    reset for %u cycles with %u packets in flight\n", cycles, ref_->pending());
  top_->rst_n = 0;
  clear_inputs();
  for (unsigned i = 0; i < cycles; i++) {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }
  dram_->reset();

  // Packets in flight are lost with the reset; packets still queued are sent again
  std::vector<uint64_t> requeue;
  for (auto &item : packets_) {
    BenchPacket &packet = item.second;
    if (packet.recorded) continue;
    packet.recorded = true;
    packet.retired = true;
  }
  for (uint64_t id : queue_) requeue.push_back(id);
  queue_.clear();
  by_seq_.clear();
  seq_recorded_ = {};
  seq_released_ = seq_issued_;
  contexts_.clear();
  contexts_out_.clear();
  contexts_seen_.clear();
  presenting_ = false;
  reissues_.clear();
  presenting_reissue_ = false;
  failed_engines_ = 0;
  threads_ = {};
  retire_queue_.clear();
  retiring_ = -1;
  loading_ = -1;
  writes_open_ = 0;

  // The on-chip state is gone, so the table restarts from what reached DRAM
  std::unique_ptr<FsRef> fresh(new FsRef(config_.table));
  for (uint32_t bucket = 0; bucket < (1u << config_.table.bucket_log2); bucket++) {
    const Line row = dram_->read_line(fresh->bucket_address(bucket));
    for (unsigned way = 0; way < 8; way++) {
      const uint64_t slot = get64(row.data() + 8 * way);
      if (!(slot & kSlotValid)) continue;
      const Line entry = dram_->read_line(fresh->entry_address(bucket * 8 + way));
      Key key;
      std::memcpy(key.data(), entry.data(), 40);
      const uint64_t hash = flow_hash(key.data(), 40, config_.table.seed);
      if (uint32_t(hash >> 32) != uint32_t(slot) || fresh->bucket_of(hash) != bucket) {
        fail("after reset, bucket " + std::to_string(bucket) + " slot " + std::to_string(way) +
             " names an entry whose key does not hash to it");
        continue;
      }
      fresh->adopt(key, hash, bucket * 8 + way, entry);
    }
  }
  ref_.swap(fresh);
  for (uint64_t id : requeue) {
    BenchPacket &packet = packets_[id];
    packet.recorded = false;
    packet.retired = false;
    queue_.push_back(id);
  }
  top_->rst_n = 1;
  last_progress_ = cycle_;
}

void FsBench::preload(const FlowSpec &flow, const uint32_t state[4], unsigned age_class, bool poison,
                      bool reply) {
  const Key key = key_of(flow);
  const uint64_t hash = flow_hash(key.data(), 40, config_.table.seed);
  Line line;
  const int entry = ref_->preload(key, hash, state, age_class, stamp_of(timestamp_), poison, &line, reply);
  if (entry < 0) {
    fail("preload into a full bucket");
    return;
  }
  const uint32_t bucket = unsigned(entry) / 8;
  Line row = dram_->read_line(ref_->bucket_address(bucket));
  put64(row.data() + 8 * (entry % 8), kSlotValid | (hash >> 32));
  dram_->write_line(ref_->bucket_address(bucket), row);
  dram_->write_line(ref_->entry_address(unsigned(entry)), line);
}

void FsBench::set_read_error(uint64_t address, bool on) {
  ref_->set_read_error(address, on);
  if (on) {
    dram_->config().read_errors[address & ~63ull] = sys::kRespSlverr;
  } else {
    dram_->config().read_errors.erase(address & ~63ull);
  }
}

uint64_t FsBench::send(const FlowSpec &flow, unsigned tcp_flags, uint64_t not_before) {
  ParseConfig parse;
  parse.seed = config_.table.seed;
  parse.malformed_actions = config_.malformed_actions;
  const std::vector<uint8_t> bytes = build_frame(flow, tcp_flags, 64);
  const bool syn = flow.protocol == 6 && (tcp_flags & (kTcpSyn | kTcpAck)) == kTcpSyn;
  return send_frame(bytes, syn, not_before);
}

uint64_t FsBench::send_frame(const std::vector<uint8_t> &bytes, bool syn, uint64_t not_before) {
  ParseConfig parse;
  parse.seed = config_.table.seed;
  parse.malformed_actions = config_.malformed_actions;
  BenchPacket packet;
  packet.id = next_id_++;
  timestamp_ += (1ull << 20) + (random_() & 0xfff);
  FrameInfo info;
  info.timestamp = timestamp_;
  packet.frame.bytes = bytes;
  packet.frame.parse = parse_frame(bytes, info, parse);
  packet.frame.packet.id = packet.id;
  packet.frame.packet.key = packet.frame.parse.key;
  packet.frame.packet.hash = packet.frame.parse.hash;
  packet.frame.packet.flow_key = packet.frame.parse.flow_key;
  packet.frame.packet.syn = syn && packet.frame.parse.flow_key;
  packet.frame.packet.timestamp = timestamp_;
  auto &words = packet.frame.parse.words;
  words[0] &= ~0xFu;
  words[2] = uint32_t(timestamp_);
  words[3] = (words[3] & 0xFFFF0000u) | uint32_t(timestamp_ >> 32 & 0xFFFF);
  const unsigned code = packet.frame.parse.code;
  const unsigned action = code ? unsigned(config_.malformed_actions >> (2 * code)) & 3 : 0;
  if (action >= 2) packet.malformed_action = action;
  packet.sent_cycle = not_before;
  by_timestamp_[timestamp_] = packet.id;
  packets_[packet.id] = packet;
  queue_.push_back(packet.id);
  return packet.id;
}

void FsBench::retire_now(uint64_t id) {
  for (Thread &thread : threads_) {
    if (thread.id == id && thread.state == Thread::kRunning) {
      thread.held = false;
      thread.done_at = cycle_;
    }
  }
}

void FsBench::drive() {
  // Aging reads offered back to back
  if (age_streaming_ || !age_stream_.empty()) {
    age_streaming_ = !age_stream_.empty();
    top_->age_flk_rd_valid = age_streaming_;
    if (age_streaming_) {
      top_->age_flk_rd_kind = age_stream_.front().first;
      top_->age_flk_rd_index = age_stream_.front().second;
    }
  }

  // Parser side: take a free context only for a queued packet, present the oldest one
  top_->dsp_fex_ctx_ready = collect_contexts_ || contexts_.size() < std::min<size_t>(2, queue_.size());
  const bool seq_free = seq_issued_ - seq_released_ < 512;
  if (!seq_free && !queue_.empty() && packets_[queue_.front()].sent_cycle <= cycle_) stalls_.sequence++;
  top_->fex_dsp_reissue = 0;
  if (!presenting_ && !reissues_.empty() && reissues_.front().second <= cycle_) {
    const BenchPacket &packet = packets_[reissues_.front().first];
    reissues_.pop_front();
    presented_ = packet.id;
    presenting_ = true;
    presenting_reissue_ = true;
    const auto &parse = packet.frame.parse;
    for (unsigned i = 0; i < kDescWords; i++) top_->fex_dsp_desc[i] = 0;
    put_bits(top_->fex_dsp_desc, kDescHead, 11, packet.id & 0x7ff);
    put_bits(top_->fex_dsp_desc, kDescLen, 14, packet.frame.bytes.size());
    put_bits(top_->fex_dsp_desc, kDescTs, 48, packet.frame.packet.timestamp);
    put_bits(top_->fex_dsp_desc, kDescSeq, 9, packet.seq);
    for (unsigned i = 0; i < 16; i++) top_->fex_dsp_fields[i] = parse.words[i];
    for (unsigned i = 0; i < 10; i++) top_->fex_dsp_key[i] = get32(packet.frame.packet.key.data() + 4 * i);
    top_->fex_dsp_hash = packet.frame.packet.hash;
    top_->fex_dsp_ctx = packet.context;
  }
  if (!presenting_ && !queue_.empty() && !contexts_.empty() && seq_free) {
    BenchPacket &packet = packets_[queue_.front()];
    if (packet.sent_cycle <= cycle_) {
      packet.context = contexts_.front();
      packet.seq = next_seq_;
      contexts_.pop_front();
      queue_.pop_front();
      presented_ = packet.id;
      presenting_ = true;
      const auto &parse = packet.frame.parse;
      for (unsigned i = 0; i < kDescWords; i++) top_->fex_dsp_desc[i] = 0;
      put_bits(top_->fex_dsp_desc, kDescHead, 11, packet.id & 0x7ff);
      put_bits(top_->fex_dsp_desc, kDescLen, 14, packet.frame.bytes.size());
      put_bits(top_->fex_dsp_desc, kDescPort, 4, 0);
      put_bits(top_->fex_dsp_desc, kDescTs, 48, packet.frame.packet.timestamp);
      put_bits(top_->fex_dsp_desc, kDescSeq, 9, packet.seq);
      for (unsigned i = 0; i < 16; i++) top_->fex_dsp_fields[i] = parse.words[i];
      for (unsigned i = 0; i < 10; i++) top_->fex_dsp_key[i] = get32(packet.frame.packet.key.data() + 4 * i);
      top_->fex_dsp_hash = packet.frame.packet.hash;
      top_->fex_dsp_ctx = packet.context;
    }
  }
  top_->fex_dsp_valid = presenting_;
  top_->fsc_scrub_valid = !scrub_rows_.empty();

  // Age check
  top_->age_dsp_valid = age_check_state_ == kAgeOffered;
  for (unsigned i = 0; i < 10; i++) top_->age_dsp_key[i] = get32(age_key_.data() + 4 * i);
  top_->age_dsp_hash = age_hash_;
  top_->age_dsp_entry = 0;
  top_->age_dsp_now = age_now_;
  top_->fsc_scrub_row = scrub_rows_.empty() ? 0 : scrub_rows_.front();
  top_->fex_dsp_reissue = presenting_ && presenting_reissue_;

  // Cluster: idle bits, then the retire bus
  uint64_t idle = 0;
  for (unsigned t = 0; t < 64; t++) {
    if (t < config_.threads && threads_[t].state == Thread::kFree) idle |= 1ull << t;
    Thread &thread = threads_[t];
    if (thread.state == Thread::kRunning && !thread.held && thread.done_at <= cycle_) {
      thread.state = Thread::kDone;
      retire_queue_.push_back(t);
      if (packets_[thread.id].plan.fault == kFaultParity && !(failed_engines_ >> (t / 4) & 1)) {
        failed_engines_ |= uint16_t(1u << (t / 4));
        failed_since_[t / 4] = cycle_;
      }
    }
  }
  top_->cl_dsp_idle = idle;
  top_->cl_dsp_failed = failed_engines_;
  top_->cl_dsp_valid = 0;
  if (retiring_ < 0 && !retire_queue_.empty()) {
    retiring_ = int(retire_queue_.front());
    retire_queue_.pop_front();
    retire_beat_ = 0;
  }
  if (retiring_ >= 0) {
    Thread &thread = threads_[unsigned(retiring_)];
    const BenchPacket &packet = packets_[thread.id];
    top_->cl_dsp_valid = 1;
    top_->cl_dsp_thread = unsigned(retiring_);
    top_->cl_dsp_beat = retire_beat_;
    for (unsigned i = 0; i < 16; i++) top_->cl_dsp_data[i] = packet.retire_bank[16 * retire_beat_ + i];
    const Plan &plan = packet.plan;
    // A faulted run carries no done, except that a partner plan keeps its done bits on the bus
    // to show that a kill ignores them
    const bool done = retire_beat_ == 0 && (!plan.fault || plan.partner);
    top_->cl_dsp_done = done ? (plan.disposition & 7) | (plan.age_class & 7) << 4 | (plan.partner & 3) << 8 |
                                   (plan.partner_class & 7) << 12
                             : 0;
    top_->cl_dsp_result0 = plan.result[0];
    top_->cl_dsp_result1 = plan.result[1];
    top_->cl_dsp_results = plan.results;
    top_->cl_dsp_fault = plan.fault;
  }
}

void FsBench::on_dispatch_beat() {
  const unsigned t = top_->dsp_cl_thread;
  const unsigned beat = top_->dsp_cl_beat;
  Thread &thread = threads_[t];
  if (beat == 0) {
    if (loading_ >= 0) fail("dispatch beat 0 while thread " + std::to_string(loading_) + " waits for beat 1");
    if (t >= config_.threads || thread.state != Thread::kFree) {
      fail("dispatch to thread " + std::to_string(t) + " that is not free");
    }
    for (unsigned i = 0; i < 16; i++) thread.bank[i] = top_->dsp_cl_data[i];
    thread.beat0_context = top_->dsp_cl_ctx;
    thread.beat0_seq = top_->dsp_cl_seq;
    thread.state = Thread::kLoading;
    loading_ = int(t);
    return;
  }
  if (loading_ != int(t)) {
    fail("dispatch beat 1 to thread " + std::to_string(t) + " without its beat 0 in the cycle before");
    return;
  }
  loading_ = -1;
  for (unsigned i = 0; i < 16; i++) thread.bank[16 + i] = top_->dsp_cl_data[i];

  // Find the packet by its timestamp
  const uint64_t timestamp = thread.bank[2] | uint64_t(thread.bank[3] & 0xFFFF) << 32;
  auto found = by_timestamp_.find(timestamp);
  if (found == by_timestamp_.end()) {
    fail("dispatch of an unknown packet (timestamp " + std::to_string(timestamp) + ")");
    thread.state = Thread::kFree;
    return;
  }
  BenchPacket &packet = packets_[found->second];
  const std::string name = "packet " + std::to_string(packet.id) + " ";
  last_progress_ = cycle_;

  // Check that a failed engine gets no new packet once its bit has settled
  const unsigned engine = t / 4;
  if ((failed_engines_ >> engine & 1) && cycle_ > failed_since_[engine] + 8) {
    fail(name + "dispatched to thread " + std::to_string(t) + " of failed engine " + std::to_string(engine));
  }
  const unsigned packet_class = (thread.bank[0] >> 4) & 0xF;
  expect(top_->dsp_cl_entry == 0x100 + 4 * packet_class, name + "entry address from the wrong dispatch table row");
  expect(thread.beat0_context == packet.context && thread.beat0_seq == packet.seq,
         name + "context " + std::to_string(thread.beat0_context) + " and sequence number " +
             std::to_string(thread.beat0_seq) + " on beat 0, expected " + std::to_string(packet.context) +
             " and " + std::to_string(packet.seq));

  if (packet.awaiting_reissue) {
    // Compare the rerun with the first run, which must differ only in the reissue bit
    packet.awaiting_reissue = false;
    kn_cover("dispatch_reissued");
    expect(thread.bank[0] & kReissueBit, name + "reissue dispatched without bank word 0 bit 28");
    unsigned differ = 32;
    for (unsigned i = 0; i < 32 && differ == 32; i++) {
      const uint32_t mask = i == 0 ? ~kReissueBit : ~0u;
      if ((thread.bank[i] & mask) != (packet.bank[i] & mask)) differ = i;
    }
    expect(differ == 32, differ == 32 ? std::string()
                                      : name + "reissue bank word " + std::to_string(differ) + " expected " +
                                            hex32(packet.bank[differ]) + " seen " + hex32(thread.bank[differ]));
    packet.plan.fault = 0;
  } else {
    if (packet.dispatched) fail(name + "dispatched twice");
    if (packet.malformed_action) fail(name + "with a drop or punt action was dispatched");
    dispatched_++;
    dispatch_log_.push_back(cycle_);
    std::memcpy(packet.bank, thread.bank, sizeof packet.bank);

    // Words 0 to 15 as the parser gave them, with the status filled in
    const unsigned status = thread.bank[0] & 0xF;
    packet.status = status;
    for (unsigned i = 0; i < 16; i++) {
      const uint32_t want = packet.frame.parse.words[i];
      const uint32_t seen = i == 0 ? thread.bank[0] & ~0xFu : thread.bank[i];
      expect(seen == want, name + "bank word " + std::to_string(i) + " expected " + hex32(want) + " seen " + hex32(seen));
    }

    // Status and line against the reference, the entry index of word 26 apart
    uint32_t line_words[16];
    std::memcpy(line_words, thread.bank + 16, sizeof line_words);
    const uint32_t index = (line_words[10] & kIndexMask) >> 8;
    line_words[10] &= ~kIndexMask;
    const std::string mismatch = ref_->dispatch(packet.id, status, line_words);
    expect(mismatch.empty(), mismatch);
    const std::string index_error = ref_->check_index(packet.id, status, index);
    expect(index_error.empty(), index_error);
    cover_dispatch(packet, status, index);
    packet.plan = policy_(packet, random_);
  }
  packet.dispatched = true;
  packet.dispatch_cycle = cycle_;
  packet.thread = t;
  packet.runs++;

  // The cluster's plan for this run
  std::memcpy(packet.retire_bank, thread.bank, sizeof packet.retire_bank);
  for (unsigned i = 8; i < 28; i++) packet.retire_bank[i] = uint32_t(random_());
  for (unsigned i = 0; i < 4; i++) packet.retire_bank[28 + i] = packet.plan.state[i];
  if (packet.plan.edits_given) {
    for (unsigned i = 0; i < 9; i++) packet.retire_bank[8 + i] = packet.plan.edit[i];
  }
  if (packet.plan.partner) {
    for (unsigned i = 0; i < 4; i++) packet.retire_bank[22 + i] = packet.plan.partner_state[i];
  }
  thread.id = packet.id;
  thread.state = Thread::kRunning;
  thread.held = packet.plan.delay >= 1000000000u;
  thread.done_at = cycle_ + packet.plan.delay;
}

void FsBench::on_ord_record() {
  const unsigned seq = top_->dsp_ord_seq;
  auto found = by_seq_.find(seq);
  if (found == by_seq_.end()) {
    fail("reorder record for sequence number " + std::to_string(seq) + " with no packet in flight");
    return;
  }
  BenchPacket &packet = packets_[found->second];
  by_seq_.erase(found);
  last_progress_ = cycle_;

  ref_->partner_recorded(packet.id, cycle_);

  // Release sequence numbers in order, as the reorder buffer frees its slots
  seq_recorded_[seq] = true;
  while (seq_released_ < seq_issued_ && seq_recorded_[seq_released_ % 512]) {
    seq_recorded_[seq_released_ % 512] = false;
    seq_released_++;
  }
  const std::string name = "packet " + std::to_string(packet.id) + " record: ";
  packet.recorded = true;
  packet.record_cycle = cycle_;
  contexts_out_.erase(packet.context);

  uint32_t desc[kDescWords] = {};
  for (unsigned i = 0; i < kDescWords; i++) desc[i] = top_->dsp_ord_desc[i];
  expect(get_bits(desc, kDescTs, 48) == packet.frame.packet.timestamp && get_bits(desc, kDescSeq, 9) == seq &&
             get_bits(desc, kDescLen, 14) == packet.frame.bytes.size(),
         name + "descriptor differs from the one sent");

  const auto &words = packet.frame.parse.words;
  const uint32_t info = top_->dsp_ord_hdr_info;
  expect((info & 0xFF) == (words[5] & 0xFF) && ((info >> 8) & 0xFF) == ((words[5] >> 16) & 0xFF) &&
             ((info >> 16) & 0xFF) == ((words[5] >> 24) & 0xFF) && (info >> 25) == ((words[0] >> 21) & 0x7F),
         name + "header info " + hex32(info));

  const unsigned reason = top_->dsp_ord_punt_reason;
  if (packet.malformed_action == 2) {
    kn_cover("malformed_drop_record");
    expect(top_->dsp_ord_results == 0 && reason == 0, name + "malformed drop must leave no output");
    return;
  }
  if (packet.malformed_action == 3) {
    kn_cover("malformed_punt_record");
    expect(reason == 0xC0 + packet.frame.parse.code, name + "malformed punt reason " + std::to_string(reason));
    return;
  }
  if (!packet.retired) {
    fail(name + "written before the packet retired");
    return;
  }
  const Plan &plan = packet.plan;
  if (plan.fault) {
    kn_cover("fault_punt_record");
    expect(reason == 0x80 + plan.fault, name + "fault punt reason " + std::to_string(reason));
    return;
  }
  expect(reason == 0, name + "punt reason set after a normal done");
  expect(top_->dsp_ord_results == plan.results, name + "result count");
  if (plan.results >= 1) expect(top_->dsp_ord_result0 == plan.result[0], name + "result word 0");
  if (plan.results >= 2) expect(top_->dsp_ord_result1 == plan.result[1], name + "result word 1");
  bool edits = true;
  for (unsigned i = 0; i < 16; i++) edits = edits && top_->dsp_ord_edit[i] == packet.retire_bank[8 + i];
  expect(edits, name + "edit words differ from bank words 8 to 23 at retire");
}

void FsBench::on_reissue_offer() {
  const unsigned context = top_->dsp_fex_rei_ctx;
  uint32_t desc[kDescWords] = {};
  for (unsigned i = 0; i < kDescWords; i++) desc[i] = top_->dsp_fex_rei_desc[i];
  for (auto &item : packets_) {
    BenchPacket &packet = item.second;
    if (packet.recorded || !packet.dispatched || packet.context != context) continue;
    if (!packet.awaiting_reissue) break;
    expect(get_bits(desc, kDescSeq, 9) == packet.seq && get_bits(desc, kDescTs, 48) == packet.frame.packet.timestamp &&
               get_bits(desc, kDescLen, 14) == packet.frame.bytes.size(),
           "packet " + std::to_string(packet.id) + " reissue descriptor differs from the one sent");
    for (const auto &queued : reissues_) {
      if (queued.first == packet.id) fail("packet " + std::to_string(packet.id) + " offered for reissue twice");
    }
    reissues_.push_back({packet.id, cycle_ + kReissueDelay});
    kn_cover("reissue_offered");
    last_progress_ = cycle_;
    return;
  }
  fail("reissue offered for context " + std::to_string(context) + " whose packet did not fail");
}

// Count the cover events of a first dispatch: its status, the flow's last retire, and DRAM
// writes still open on its bucket or entry line
void FsBench::cover_dispatch(const BenchPacket &packet, unsigned status, uint32_t index) {
  static const char *const names[8] = {"hit", "new", "not_found", "table_full",
                                       "lookup_error", "poisoned", "alias", "no_flow"};
  const std::string name = names[status & 7];
  kn_cover("dispatch_" + name);
  if (packet.bank[26] & kHwReply) kn_cover("dispatch_" + name + "_reply_marker");
  const FsPacket &flow = packet.frame.packet;
  if (!flow.flow_key) return;
  const uint64_t bucket = ref_->bucket_address(ref_->bucket_of(flow.hash));
  if (dram_->write_open(bucket)) {
    kn_cover("dispatch_bucket_write_open");
    kn_cover("dispatch_" + name + "_bucket_write_open");
  }
  if ((status == kHit || status == kNew || status == kPoisoned) && dram_->write_open(ref_->entry_address(index))) {
    kn_cover("dispatch_" + name + "_entry_write_open");
  }
  const auto retired = last_retire_by_key_.find(flow.key);
  if (retired == last_retire_by_key_.end()) return;
  if (cycle_ - retired->second <= 16) kn_cover("dispatch_behind_retire");
  const uint64_t arrival = packet.arrive_cycle;
  if (arrival + 6 >= retired->second && arrival <= retired->second + 6) kn_cover("arrival_near_retire");
}

// Count the cover events of a retire, by the disposition and partner command it carried
void FsBench::cover_retire(const BenchPacket &packet) {
  static const char *const names[5] = {"write", "discard", "insert", "delete", "relearn"};
  const Plan &plan = packet.plan;
  if (plan.fault == kFaultParity) kn_cover("retire_engine_failed");
  else if (plan.fault) kn_cover("retire_killed");
  else if (plan.disposition < 5) kn_cover(std::string("retire_") + names[plan.disposition]);
  if (!plan.fault && plan.partner == kPartnerPair) kn_cover("retire_pair");
  if (!plan.fault && plan.partner == kPartnerUnpair) kn_cover("retire_unpair");
  if (packet.frame.packet.flow_key) last_retire_by_key_[packet.frame.packet.key] = cycle_;
}

void FsBench::sample() {
  if (monitor_) monitor_();
  poison_taken_ = top_->tb_poison_valid && top_->tb_poison_ready;
  poison_done_ += top_->flk_fsc_poison_done;
  age_taken_ = top_->age_flk_rd_valid && top_->age_flk_rd_ready;
  age_answered_ = top_->flk_age_rd_valid && top_->flk_age_rd_ready;
  if (poison_taken_) kn_cover("poison_write_taken");
  if (top_->flk_fsc_poison_done) kn_cover("poison_done");
  if (age_taken_) {
    if (age_streaming_ && !age_stream_.empty()) age_stream_.pop_front();
    if (age_reads_open_) kn_cover("age_reads_overlap");
    age_reads_open_++;
    age_reads_peak_ = std::max(age_reads_peak_, age_reads_open_);
  }
  if (age_answered_) {
    Line answer{};
    for (unsigned i = 0; i < 16; i++) put32(answer.data() + 4 * i, top_->flk_age_rd_line[i]);
    age_answers_.push_back({answer, bool(top_->flk_age_rd_error), cycle_});
    last_progress_ = cycle_;
    if (age_reads_open_) age_reads_open_--;
    for (unsigned i = 0; i < 16; i++) put32(age_line_.data() + 4 * i, top_->flk_age_rd_line[i]);
    age_error_ = top_->flk_age_rd_error;
    if (age_error_) kn_cover("age_read_error");
    if (dispatch_log_.size() && cycle_ - dispatch_log_.back() < 16) kn_cover("age_answer_among_dispatches");
  }

  // Age check taken, then its outcome
  if (top_->dsp_age_valid) {
    if (age_check_state_ != kAgeTaken) {
      fail("age outcome without a check");
    } else {
      age_result_ = int(top_->dsp_age_result);
      age_result_cycle_ = cycle_;
      age_check_state_ = kAgeIdle;
      std::string allowed;
      for (unsigned result = 0; result < 4; result++) {
        if (age_allowed_ >> result & 1) allowed += std::string(allowed.empty() ? "" : " or ") + age_name(result);
      }
      expect(unsigned(age_result_) < 4 && (age_allowed_ >> age_result_ & 1),
             "age check outcome expected " + allowed + " seen " + age_name(unsigned(age_result_)));
      ref_->age_outcome(unsigned(age_result_));
      static const char *const age_events[4] = {"age_kept", "age_expired", "age_skipped", "age_gone"};
      if (unsigned(age_result_) < 4) kn_cover(age_events[age_result_]);
      if (dispatch_log_.size() && cycle_ - dispatch_log_.back() < 16) kn_cover("age_check_among_dispatches");
      last_progress_ = cycle_;
    }
  }
  if (top_->age_dsp_valid && top_->age_dsp_ready) {
    age_check_state_ = kAgeTaken;
    age_taken_cycle_ = cycle_;
    age_allowed_ = ref_->age_choices(age_key_, age_now_, age_timeout_);
  }

  // Reorder buffer first, because a context may come back in the cycle of its record
  if (top_->dsp_ord_valid) on_ord_record();

  if (top_->ev_fsc_valid) kn_cover(top_->ev_fsc_code == 0 ? "fsc_log_corrected" : "fsc_log_uncorrected");
  if (top_->ev_flk_valid) {
    flk_log_.push_back({unsigned(top_->ev_flk_code), unsigned(top_->ev_flk_seq), uint32_t(top_->ev_flk_addr)});
    if (top_->ev_flk_code == kEvReadError) kn_cover("flk_log_read_error");
    if (top_->ev_flk_code == kEvWriteError) kn_cover("flk_log_write_error");
    if (top_->ev_flk_code == kEvPoisonWrite) kn_cover("flk_log_poison_write");
  }

  // Count events, each on the unit that owns the counter
  const uint32_t fsc = top_->cnt_fsc;
  const uint32_t flk = top_->cnt_flk;
  const uint32_t dsp = top_->cnt_dsp;
  static const struct {
    unsigned bit;
    const char *event;
  } counted[] = {{8, "count_table_full"},   {9, "count_lookup_error"},   {10, "count_inserts"},
                 {11, "count_deletes"},     {12, "count_cache_hits"},    {13, "count_cache_misses"},
                 {20, "count_ecc_corrected"}, {21, "count_ecc_uncorrected"}, {23, "count_axi_errors"}};
  if (fsc | flk | dsp) {
    for (const auto &item : counted) {
      if ((fsc | flk | dsp) >> item.bit & 1) kn_cover(item.event);
    }
  }
  if (top_->dsp_free_locks == 0) kn_cover("free_locks_zero");
  if (seq_issued_ - seq_released_ == 512) kn_cover("sequence_numbers_all_in_flight");
  if (top_->fsc_scrub_valid && top_->fsc_scrub_ready) kn_cover("scrub_read_taken");
  for (unsigned bit = 0; bit < 32; bit++) {
    fsc_events_[bit] += fsc >> bit & 1;
    flk_events_[bit] += flk >> bit & 1;
    dsp_events_[bit] += dsp >> bit & 1;
  }
  const uint32_t stray = (fsc & ~kFscCounters) | (flk & ~kFlkCounters) | (dsp & ~kDspCounters);
  if (stray & ~stray_events_) {
    char text[96];
    std::snprintf(text, sizeof text, "counter events %08x from a unit that does not own them", stray & ~stray_events_);
    fail(text);
    stray_events_ |= stray;
  }

  stalls_.miss += top_->flk_miss_stall;
  stalls_.fill += top_->flk_fill_stall;
  stalls_.write += top_->flk_write_stall;
  stalls_.read_data += top_->m_axi_rvalid && !top_->m_axi_rready;

  // Failed pairs are logged with the retiring packet's sequence number and the bucket index
  if (top_->ev_dsp_valid) {
    dsp_logs_++;
    kn_cover("pair_failed_logged");
    const unsigned seq = top_->ev_dsp_seq;
    const uint32_t bucket = top_->ev_dsp_addr;
    bool matched = false;
    partners();
    for (BenchPartner &made : partners_) {
      if (made.logged || made.seq != seq || made.outcome.bucket != bucket) continue;
      if (!made.outcome.failed && !(made.outcome.pending && ref_->partner_failed(made.id))) continue;
      made.outcome = ref_->partner_outcome(made.id);
      made.logged = true;
      matched = true;
      break;
    }
    expect(top_->ev_dsp_code == kEvPairFailed, "dispatcher log code " + std::to_string(top_->ev_dsp_code));
    expect(matched, "PAIR_FAILED log for sequence number " + std::to_string(seq) + " bucket " +
                        std::to_string(bucket) + " that the reference did not fail");
  }

  // Every lookup and retire names the sequence number of its context's packet, and only a
  // retired packet's partner command sets the partner flag. A retire may still be queued when
  // its context has gone to the next packet.
  const bool age_release = age_check_state_ == kAgeTaken || (age_result_ >= 0 && cycle_ < age_result_cycle_ + 64);
  if (top_->fsc_cmd_valid && top_->fsc_cmd_ready && top_->dsp_fsc_op_seen != 2 &&
      !(top_->dsp_fsc_op_seen == 1 && age_release)) {
    uint64_t owner = id_by_context_[top_->dsp_fsc_ctx_seen];
    const uint64_t previous = previous_by_context_[top_->dsp_fsc_ctx_seen];
    if (top_->dsp_fsc_op_seen == 1 && packets_.count(owner) && packets_.count(previous) &&
        packets_[owner].seq != top_->dsp_fsc_seq && packets_[previous].seq == top_->dsp_fsc_seq) {
      owner = previous;
    }
    auto found = packets_.find(owner);
    if (found == packets_.end()) {
      fail("cache command for context " + std::to_string(top_->dsp_fsc_ctx_seen) + " with no packet");
    } else {
      const BenchPacket &packet = found->second;
      const std::string name = "packet " + std::to_string(packet.id) + " ";
      expect(top_->dsp_fsc_seq == packet.seq, name + "cache command with sequence number " +
                                                  std::to_string(top_->dsp_fsc_seq));
      if (top_->dsp_fsc_partner) {
        expect(packet.retired && packet.plan.partner, name + "partner command without a partner in done");
      } else if (top_->dsp_fsc_op_seen == 0) {
        expect(!packet.retired, name + "lookup without the partner flag after its retire");
      }
    }
  }

  // Cache issue stage
  issue_.offered_cycles += top_->fsc_cmd_valid;
  issue_.taken += top_->fsc_cmd_valid && top_->fsc_cmd_ready;
  issue_.refused += top_->fsc_cmd_valid && !top_->fsc_cmd_ready;
  issue_.refused_install += top_->fsc_cmd_valid && !top_->fsc_cmd_ready && (top_->fsc_issue_install || top_->fsc_issue_held);
  if (top_->fsc_issue_install) kn_cover("install_issued");
  issue_.install += top_->fsc_issue_install;
  issue_.held += top_->fsc_issue_held;
  if (top_->fsc_scrub_valid && top_->fsc_scrub_ready && !scrub_rows_.empty()) scrub_rows_.pop_front();

  // Parser side
  if (top_->dsp_fex_ctx_valid && top_->dsp_fex_ctx_ready) {
    const unsigned context = top_->dsp_fex_ctx;
    if (contexts_out_.count(context)) fail("context " + std::to_string(context) + " offered while its packet is in flight");
    for (unsigned held : contexts_) {
      if (held == context) fail("context " + std::to_string(context) + " offered twice");
    }
    contexts_.push_back(context);
    contexts_seen_.insert(context);
  }
  if (presenting_ && presenting_reissue_ && top_->fex_dsp_ready) {
    presenting_ = false;
    presenting_reissue_ = false;
    last_progress_ = cycle_;
  }
  if (presenting_ && top_->fex_dsp_ready) {
    BenchPacket &packet = packets_[presented_];
    presenting_ = false;
    contexts_out_.insert(packet.context);
    previous_by_context_[packet.context] = id_by_context_[packet.context];
    id_by_context_[packet.context] = packet.id;
    if (by_seq_.count(packet.seq)) fail("sequence number reused while in flight");
    by_seq_[packet.seq] = packet.id;
    next_seq_ = (next_seq_ + 1) % 512;
    seq_issued_++;
    peak_in_flight_ = std::max(peak_in_flight_, seq_issued_ - seq_released_);
    ref_->arrive(packet.frame.packet, cycle_);
    packet.arrive_cycle = cycle_;
    last_progress_ = cycle_;
  }
  if (top_->dsp_fex_rei_valid) on_reissue_offer();

  // Cluster
  if (top_->dsp_cl_valid) on_dispatch_beat();
  if (retiring_ >= 0) {
    Thread &thread = threads_[unsigned(retiring_)];
    BenchPacket &packet = packets_[thread.id];
    if (retire_beat_ == 0) {
      const Plan &plan = packet.plan;
      if (plan.fault == kFaultParity) {
        packet.awaiting_reissue = true;
        packet.first_retire_cycle = cycle_;
      } else {
        ref_->retire(packet.id, plan.disposition, plan.age_class, plan.state, plan.fault != 0);
        if (plan.partner && !plan.fault) {
          PartnerCommand command;
          command.command = plan.partner;
          command.age_class = plan.partner_class;
          command.results = plan.results;
          command.result0 = plan.result[0];
          for (unsigned i = 0; i < 9; i++) command.words[i] = packet.retire_bank[8 + i];
          for (unsigned i = 0; i < 4; i++) command.state[i] = packet.retire_bank[22 + i];
          BenchPartner made;
          made.id = packet.id;
          made.seq = packet.seq;
          made.outcome = ref_->partner(packet.id, packet.bank[0] >> 20 & 1, command);
          if (made.outcome.made) partners_.push_back(made);
        }
        packet.retired = true;
        packet.retire_cycle = cycle_;
      }
      cover_retire(packet);
      last_progress_ = cycle_;
      retire_beat_ = 1;
    } else {
      thread.state = Thread::kFree;
      thread.id = 0;
      retiring_ = -1;
    }
  }
}

void FsBench::step() {
  dram_->prepare(cycle_);
  const sys::AxiResponse &response = dram_->response();
  top_->m_axi_awready = response.aw_ready;
  top_->m_axi_wready = response.w_ready;
  top_->m_axi_bvalid = response.b_valid;
  top_->m_axi_bid = response.b_id;
  top_->m_axi_bresp = response.b_resp;
  const size_t reads_open = dram_->outstanding_reads();
  if (config_.dram_read_queue && reads_open >= config_.dram_read_queue) {
    read_queue_full_ = true;
  } else if (!config_.dram_read_batch || reads_open == 0) {
    read_queue_full_ = false;
  }
  top_->m_axi_arready = response.ar_ready && !read_queue_full_;
  top_->m_axi_rvalid = response.r_valid;
  top_->m_axi_rid = response.r_id;
  for (unsigned i = 0; i < 16; i++) top_->m_axi_rdata[i] = get32(response.r_data.data() + 4 * i);
  top_->m_axi_rresp = response.r_resp;
  top_->m_axi_rlast = response.r_last;
  drive();

  top_->clk = 0;
  top_->eval();

  sys::AxiRequest request;
  request.aw_valid = top_->m_axi_awvalid;
  request.aw_id = top_->m_axi_awid;
  request.aw_addr = top_->m_axi_awaddr;
  request.aw_len = top_->m_axi_awlen;
  request.aw_size = top_->m_axi_awsize;
  request.aw_burst = top_->m_axi_awburst;
  request.w_valid = top_->m_axi_wvalid;
  for (unsigned i = 0; i < 16; i++) put32(request.w_data.data() + 4 * i, top_->m_axi_wdata[i]);
  request.w_strb = top_->m_axi_wstrb;
  request.w_last = top_->m_axi_wlast;
  request.b_ready = top_->m_axi_bready;
  request.ar_valid = top_->m_axi_arvalid && !read_queue_full_;
  request.ar_id = top_->m_axi_arid;
  request.ar_addr = top_->m_axi_araddr;
  request.ar_len = top_->m_axi_arlen;
  request.ar_size = top_->m_axi_arsize;
  request.ar_burst = top_->m_axi_arburst;
  request.r_ready = top_->m_axi_rready;
  if (read_queue_full_ && top_->m_axi_arvalid && response.r_valid && request.r_ready) kn_cover("read_taken_ar_held");
  if (request.aw_valid && response.aw_ready) writes_open_++;
  if (request.ar_valid && response.ar_ready) read_issued_[request.ar_id % kReadSlots] = cycle_;
  if (response.r_valid && request.r_ready) {
    longest_read_wait_ = std::max(longest_read_wait_, cycle_ - read_issued_[response.r_id % kReadSlots]);
  }
  if (response.b_valid && request.b_ready && writes_open_) writes_open_--;
  sample();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (config_.refuse_entry_writes && request.aw_valid && response.aw_ready) refuse_entry_write(request);
  const size_t errors_before = dram_->errors().size();
  const size_t events_before = dram_->error_events().size();
  dram_->clock(request, cycle_);
  for (size_t i = errors_before; i < dram_->errors().size(); i++) fail(dram_->errors()[i]);
  for (size_t i = events_before; i < dram_->error_events().size(); i++) {
    const auto open = refused_open_.find(dram_->error_events()[i].address);
    if (dram_->error_events()[i].write && open != refused_open_.end() && open->second) open->second--;
  }
  peak_reads_ = std::max<uint64_t>(peak_reads_, dram_->outstanding_reads());

  // Free read slots against the reads the DRAM holds and the one waiting on AR
  const int busy = kReadSlots - int(top_->flk_free_slots);
  const int open = int(dram_->outstanding_reads()) + int(top_->m_axi_arvalid);
  if (std::abs(busy - open) > 2 && !free_slots_reported_) {
    fail("flk_free_slots " + std::to_string(top_->flk_free_slots) + " with " + std::to_string(open) + " reads open");
    free_slots_reported_ = true;
  }
  checks_++;
  peak_writes_ = std::max(peak_writes_, writes_open_);
  cycle_++;
}

// Arm a DECERR for an entry line write whose address DRAM takes in this cycle. The model takes
// the armed response when it joins the address with its data, in address order.
void FsBench::refuse_entry_write(const sys::AxiRequest &request) {
  const uint64_t line = request.aw_addr & ~63ull;
  if (line < config_.dram.entry_base || line >= config_.dram.entry_base + config_.dram.entry_bytes) return;
  const bool first = entry_lines_written_.insert(line).second;
  if (!first && refused_open_[line]) kn_cover("entry_write_refused_again");
  if (first || refused_open_[line]) {
    dram_->config().write_errors_next[line].push_back(sys::kRespDecerr);
    refused_open_[line]++;
  }
}

bool FsBench::quiet() const {
  if (!queue_.empty() || presenting_ || retiring_ >= 0 || !retire_queue_.empty()) return false;
  if (age_check_state_ != kAgeIdle) return false;
  for (const Thread &thread : threads_) {
    if (thread.state != Thread::kFree) return false;
  }
  for (const auto &item : packets_) {
    if (!item.second.recorded) return false;
  }
  return true;
}

bool FsBench::run_until(const std::function<bool()> &done, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end || cycle_ >= config_.cycle_limit) {
      fail("watchdog: condition not reached by cycle " + std::to_string(cycle_));
      return false;
    }
    if (cycle_ - last_progress_ > config_.stall_limit) {
      std::string stuck;
      unsigned listed = 0;
      for (const auto &item : packets_) {
        const BenchPacket &packet = item.second;
        if (packet.recorded || listed >= 6) continue;
        listed++;
        stuck += " " + std::to_string(packet.id) + (packet.dispatched ? (packet.retired ? "(retired)" : "(running)") : "(waiting)");
      }
      fail("no progress for " + std::to_string(config_.stall_limit) + " cycles; stuck packets:" + stuck);
      return false;
    }
    step();
  }
  return true;
}

bool FsBench::poison_write(const Line &line, uint64_t limit) {
  const unsigned done_before = poison_done_;
  for (unsigned i = 0; i < 16; i++) top_->tb_poison_line[i] = get32(line.data() + 4 * i);
  top_->tb_poison_valid = 1;
  const bool taken = run_until([this] { return poison_taken_; }, limit);
  top_->tb_poison_valid = 0;
  if (!taken) return false;
  return run_until([&] { return poison_done_ > done_before; }, limit);
}

void FsBench::age_check(const FlowSpec &flow, uint32_t now) {
  if (age_check_state_ != kAgeIdle) fail("age check offered while another is open");
  age_key_ = key_of(flow);
  age_hash_ = flow_hash(age_key_.data(), 40, config_.table.seed);
  age_now_ = now;
  age_result_ = -1;
  age_check_state_ = kAgeOffered;
}

void FsBench::set_age_timeout(unsigned age_class, uint32_t cycles) {
  age_timeout_[age_class & 7] = cycles;
  top_->cfg_age_timeout[age_class & 7] = cycles;
}

bool FsBench::age_read(unsigned kind, uint32_t index, Line *line, bool *error, uint64_t limit) {
  top_->age_flk_rd_kind = kind;
  top_->age_flk_rd_index = index;
  top_->age_flk_rd_valid = 1;
  const bool taken = run_until([this] { return age_taken_; }, limit);
  top_->age_flk_rd_valid = 0;
  if (!taken || !run_until([this] { return age_answered_; }, limit)) return false;
  *line = age_line_;
  *error = age_error_;
  return true;
}

bool FsBench::drain(uint64_t limit) {
  if (!run_until([this] { return quiet(); }, limit)) return false;

  // Let the write buffer empty and the contexts come back
  uint64_t still = 0;
  const bool drained = run_until(
      [&] {
        still = (dram_->idle() && writes_open_ == 0) ? still + 1 : 0;
        return still > 300;
      },
      limit);

  // Every partner command has ended on a drained block
  if (drained) ref_->run_partners();
  return drained;
}

const std::vector<BenchPartner> &FsBench::partners() const {
  for (BenchPartner &made : partners_) {
    if (made.outcome.pending) made.outcome = ref_->partner_outcome(made.id);
  }
  return partners_;
}

void FsBench::finish_checks(bool check_table) {
  for (const auto &item : packets_) {
    const BenchPacket &packet = item.second;
    expect(packet.recorded, "packet " + std::to_string(packet.id) + " never reached the reorder buffer");
  }
  expect(contexts_out_.empty(), std::to_string(contexts_out_.size()) + " contexts of ended packets not offered again");

  // Failed pairs, counted and logged once each, and the free counts of a drained block
  ref_->run_partners();
  partners();
  unsigned failed_pairs = 0;
  for (const BenchPartner &made : partners_) {
    if (!made.outcome.failed) continue;
    failed_pairs++;
    expect(made.logged, "failed pair of packet " + std::to_string(made.id) + " (" + made.outcome.what + ") not logged");
  }
  expect(dsp_events_[kPairFailedCounter] == failed_pairs,
         "PAIR_FAILED counted " + std::to_string(dsp_events_[kPairFailedCounter]) + " times, reference " +
             std::to_string(failed_pairs));
  expect(dsp_logs_ == failed_pairs, "dispatcher logged " + std::to_string(dsp_logs_) + " events, reference " +
                                        std::to_string(failed_pairs) + " failed pairs");
  expect(free_locks() == 256, "free locks " + std::to_string(free_locks()) + " after the block drained");
  expect(free_contexts() + contexts_.size() == 256,
         "free contexts " + std::to_string(free_contexts()) + " with " + std::to_string(contexts_.size()) +
             " held by the parser side");
  if (contexts_.empty()) expect(top_->status_drained, "status_drained low after the block drained");
  if (contexts_.empty()) {
    expect(top_->flk_free_slots == kReadSlots,
           "flk_free_slots " + std::to_string(top_->flk_free_slots) + " after the block drained");
  }

  // Take the whole pool to show that no context leaked
  collect_contexts_ = true;
  run_until([this] { return contexts_.size() >= 256; }, 2000);
  collect_contexts_ = false;
  expect(contexts_.size() == 256, "contexts back in the pool: " + std::to_string(contexts_.size()) + " of 256");
  for (unsigned t = 0; t < 64; t++) expect(threads_[t].state == Thread::kFree, "thread " + std::to_string(t) + " not free");
  if (check_table) {
    auto problems = ref_->check_dram([this](uint64_t address) { return dram_->read_line(address); });
    for (const auto &problem : problems) fail("DRAM: " + problem);
    expect(problems.empty(), "DRAM table matches the reference");
  }
}

bool FsBench::table_init(uint64_t limit) {
  expect(top_->status_drained, "table initialization started before the block drained");
  top_->cfg_table_init_start = 1;
  step();
  top_->cfg_table_init_start = 0;

  // Wait for the walk to start and end
  const uint64_t started = cycle_;
  bool busy_seen = false;
  const bool ended = run_until(
      [&] {
        last_progress_ = cycle_;
        if (top_->flk_init_busy && !busy_seen) kn_cover("table_init_busy");
        busy_seen = busy_seen || top_->flk_init_busy;
        return busy_seen && !top_->flk_init_busy;
      },
      limit);
  if (!busy_seen) fail("flk_init_busy never rose after cfg_table_init_start");
  if (!ended) return false;
  std::printf("    table initialization took %llu cycles\n", (unsigned long long)(cycle_ - started));
  drain(limit);

  // Every bucket line must read as zero, and the table restarts empty
  unsigned dirty = 0;
  for (uint32_t bucket = 0; bucket < (1u << config_.table.bucket_log2); bucket++) {
    const Line row = dram_->read_line(ref_->bucket_address(bucket));
    for (uint8_t byte : row) {
      if (byte) {
        if (++dirty <= 4) fail("bucket " + std::to_string(bucket) + " not zero after table initialization");
        break;
      }
    }
  }
  expect(dirty == 0, std::to_string(dirty) + " bucket lines not zero after table initialization");
  ref_.reset(new FsRef(config_.table));
  return true;
}

unsigned FsBench::free_contexts() const { return top_->dsp_free_contexts; }

unsigned FsBench::free_locks() const { return top_->dsp_free_locks; }

std::array<unsigned, 32> FsBench::events() const {
  std::array<unsigned, 32> total{};
  for (unsigned bit = 0; bit < 32; bit++) total[bit] = fsc_events_[bit] + flk_events_[bit];
  return total;
}

// Case setup
BenchConfig bench_config(uint64_t dram_seed) {
  BenchConfig config;
  config.table.seed = 0x0123456789abcdefull;
  config.table.bucket_log2 = 12;
  config.table.auto_insert = true;
  config.dram.read_latency = 173;
  config.dram.write_latency = 173;
  config.dram.seed = dram_seed;
  return config;
}

Plan state_plan(uint32_t tag, unsigned delay, unsigned disposition, unsigned age_class) {
  Plan plan;
  plan.delay = delay;
  plan.disposition = disposition;
  plan.age_class = age_class;
  for (unsigned i = 0; i < 4; i++) plan.state[i] = tag * 16 + i;
  return plan;
}

void PacketPlans::install(FsBench &bench) {
  bench.set_policy([this](const BenchPacket &packet, std::mt19937_64 &) {
    auto found = by_id.find(packet.id);
    return found == by_id.end() ? fallback : found->second;
  });
}

bool await_dispatch(FsBench &bench, uint64_t id, uint64_t limit) {
  return bench.run_until([&] { return bench.dispatched(id); }, limit);
}

int entry_of(FsBench &bench, const FlowSpec &flow) {
  return entry_of(bench, key_of(flow), hash_of(flow, bench.ref().config().seed));
}

int entry_of(FsBench &bench, const Key &key, uint64_t hash) {
  const uint32_t bucket = bench.ref().bucket_of(hash);
  const Line bucket_line = bench.dram().read_line(bench.ref().bucket_address(bucket));
  for (unsigned way = 0; way < 8; way++) {
    const uint64_t slot = get64(bucket_line.data() + 8 * way);
    if (!(slot & kSlotValid) || uint32_t(slot) != uint32_t(hash >> 32)) continue;
    const Line entry = bench.dram().read_line(bench.ref().entry_address(bucket * 8 + way));
    if (std::memcmp(entry.data(), key.data(), 40) == 0) return int(bucket * 8 + way);
  }
  return -1;
}

uint64_t send_alone(FsBench &bench, PacketPlans &plans, const FlowSpec &flow, unsigned tcp_flags, const Plan &plan) {
  const uint64_t id = bench.send(flow, tcp_flags);
  plans.by_id[id] = plan;
  bench.drain();
  return id;
}

void check_status(FsBench &bench, uint64_t id, unsigned status, const std::string &what) {
  const BenchPacket &packet = bench.packet(id);
  bench.expect(packet.dispatched && packet.status == status,
               what + ": packet " + std::to_string(id) + " expected " + status_name(status) + " seen " +
                   (packet.dispatched ? status_name(packet.status) : "no dispatch"));
}

FlowSpec translated_original(uint32_t n) {
  FlowSpec flow;
  flow.src = 0x0a000000 + n;
  flow.dst = 0xc0a80001;
  flow.sport = uint16_t(1024 + n);
  flow.dport = 80;
  return flow;
}

FlowSpec translated_reply(uint32_t n) {
  const FlowSpec original = translated_original(n);
  FlowSpec flow;
  flow.src = original.dst;
  flow.dst = 0xac100000 + (n & 0xffff);
  flow.sport = original.dport;
  flow.dport = uint16_t(40000 + n);
  return flow;
}

uint32_t address_bytes(uint32_t address) {
  return (address >> 24 & 0xff) | (address >> 16 & 0xff) << 8 | (address >> 8 & 0xff) << 16 | (address & 0xff) << 24;
}

Plan translated_plan(uint32_t n, uint32_t tag, unsigned disposition, unsigned command, unsigned age_class,
                     unsigned partner_class) {
  const FlowSpec reply = translated_reply(n);
  Plan plan = state_plan(tag, 30, disposition, age_class);
  plan.results = 1;
  plan.result[0] = 1u | 1u << 10 | 1u << 12;
  plan.edits_given = true;
  for (unsigned i = 0; i < 9; i++) plan.edit[i] = 0x5a5a0000u + i;
  plan.edit[0] = address_bytes(reply.dst);
  plan.edit[8] = reply.dport | 0xbeefu << 16;
  plan.partner = command;
  plan.partner_class = partner_class;
  for (unsigned i = 0; i < 4; i++) plan.partner_state[i] = 0x70000000u + tag * 16 + i;
  return plan;
}

}  // namespace fs
}  // namespace kn
