// Port models for the system testbench
#include "kn_sys_models.h"

#include "../common/kn_cover.h"

#include <algorithm>

namespace kn {
namespace sys {

namespace {

constexpr uint64_t kLineMask = ~uint64_t{63};
constexpr uint64_t kAddressLimit = uint64_t{1} << 40;
constexpr unsigned kBurstIncr = 1;
constexpr unsigned kSizeLine = 6;

std::string at(uint64_t cycle, const std::string &text) {
  return "cycle " + std::to_string(cycle) + ": " + text;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

bool same_beat(const Beat &a, const Beat &b) {
  return a.valid == b.valid && a.data == b.data && a.keep == b.keep && a.last == b.last &&
         a.user == b.user;
}

}  // namespace

uint64_t cycle_ns(uint64_t cycle) { return static_cast<uint64_t>(double(cycle) * kCycleNs); }

std::vector<uint64_t> pace(const std::vector<std::vector<uint8_t>> &frames, double load,
                           uint64_t start) {
  constexpr double kByteNs = 0.08;
  constexpr unsigned kOverhead = 24;
  std::vector<uint64_t> starts;
  double time = double(start) * kCycleNs;
  for (const auto &frame : frames) {
    starts.push_back(static_cast<uint64_t>(time / kCycleNs + 0.999999));
    time += double(frame.size() + kOverhead) * kByteNs / load;
  }
  return starts;
}

// Pcap writer

PcapWriter::~PcapWriter() { close(); }

bool PcapWriter::open(const std::string &path) {
  close();
  file_ = std::fopen(path.c_str(), "wb");
  if (!file_) return false;
  const uint32_t header[6] = {0xA1B23C4Du, 0x00040002u, 0, 0, 65535, 1};
  std::fwrite(header, sizeof header, 1, file_);
  return true;
}

void PcapWriter::write(const std::vector<uint8_t> &bytes, uint64_t time_ns) {
  if (!file_) return;
  const uint32_t record[4] = {uint32_t(time_ns / 1000000000u), uint32_t(time_ns % 1000000000u),
                              uint32_t(bytes.size()), uint32_t(bytes.size())};
  std::fwrite(record, sizeof record, 1, file_);
  std::fwrite(bytes.data(), 1, bytes.size(), file_);
}

void PcapWriter::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

// Stream source

void StreamSource::push(const Frame &frame, uint64_t not_before) {
  pending_.push_back({frame, not_before});
}

void StreamSource::clear() {
  pending_.clear();
  active_ = false;
  waiting_ = false;
  beat_ = Beat();
}

void StreamSource::prepare(uint64_t cycle) {
  // Start the next frame once its time has come
  if (!active_ && !pending_.empty() && pending_.front().not_before <= cycle) {
    current_ = pending_.front().frame;
    pending_.pop_front();
    active_ = true;
    offset_ = 0;
    first_cycle_ = cycle;
    current_user_ = (current_.port & 0xfu) | (current_.error ? 0x10u : 0u) |
                    ((ns_per_cycle > 0.0 ? uint64_t(double(cycle) * ns_per_cycle) : cycle_ns(cycle)) &
                     ((uint64_t{1} << 48) - 1)) << 16;
  }

  beat_ = Beat();
  if (!active_) return;
  if (hold && !waiting_ && hold(frames_sent_, offset_)) return;
  const size_t remaining = current_.bytes.size() - offset_;
  const size_t count = std::min<size_t>(remaining, kBeatBytes);
  beat_.valid = true;
  std::copy(current_.bytes.begin() + offset_, current_.bytes.begin() + offset_ + count,
            beat_.data.begin());
  beat_.keep = count == kBeatBytes ? ~uint64_t{0} : (uint64_t{1} << count) - 1;
  beat_.last = remaining <= kBeatBytes;
  beat_.user = current_user_;
}

bool StreamSource::clock(bool ready, uint64_t cycle, SentFrame *sent) {
  waiting_ = beat_.valid && !ready;
  if (!beat_.valid) return false;
  if (!ready) {
    stall_cycles_++;
    return false;
  }
  offset_ += kBeatBytes;
  if (!beat_.last) return false;

  active_ = false;
  frames_sent_++;
  sent->bytes = current_.bytes;
  sent->tuser = current_user_;
  sent->first_cycle = first_cycle_;
  sent->last_cycle = cycle;
  return true;
}

// Stream sink

void StreamSink::set_backpressure(double probability, unsigned burst, uint64_t seed) {
  probability_ = probability;
  burst_ = burst;
  random_.seed(seed);
  hold_ = 0;
}

void StreamSink::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 100) errors_.push_back(at(cycle, name_ + ": " + text));
}

void StreamSink::clear() {
  waiting_ = false;
  bytes_.clear();
  frames_.clear();
}

void StreamSink::prepare(uint64_t cycle) {
  (void)cycle;
  if (hold_ > 0) {
    hold_--;
    ready_ = false;
    return;
  }
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  ready_ = !(probability_ > 0.0 && uniform(random_) < probability_);
  if (!ready_ && burst_ > 1) hold_ = burst_ - 1;
}

void StreamSink::clock(const Beat &beat, uint64_t cycle) {
  // A beat that was offered must stay unchanged until it is taken
  if (waiting_ && !same_beat(beat, held_)) error(cycle, "beat changed or withdrawn before tready");
  waiting_ = beat.valid && !ready_;
  if (waiting_) kn_cover(name_ == "MAC" ? "mac_stall" : "host_stall");
  held_ = beat;
  if (!beat.valid || !ready_) return;

  if (bytes_.empty()) {
    first_cycle_ = cycle;
    user_ = beat.user;
  } else if ((beat.user ^ user_) & ~(beat.last ? kUserError : uint64_t{0})) {
    error(cycle, "tuser changed within a frame");
  }

  // An aborted frame sets the error bit on its last beat only
  if (beat.last) user_ |= beat.user & kUserError;

  // tkeep: full on every beat but the last, a contiguous run from byte 0 on the last
  unsigned count = kBeatBytes;
  if (!beat.last) {
    if (beat.keep != ~uint64_t{0}) error(cycle, "partial tkeep before tlast");
  } else {
    count = 0;
    while (count < kBeatBytes && ((beat.keep >> count) & 1)) count++;
    const uint64_t run = count == kBeatBytes ? ~uint64_t{0} : (uint64_t{1} << count) - 1;
    if (count == 0 || beat.keep != run) error(cycle, "tkeep on the last beat is " + hex(beat.keep));
  }
  bytes_.insert(bytes_.end(), beat.data.begin(), beat.data.begin() + count);
  if (!beat.last) return;

  SentFrame frame;
  frame.bytes = bytes_;
  frame.tuser = user_;
  frame.first_cycle = first_cycle_;
  frame.last_cycle = cycle;
  pcap_.write(frame.bytes, cycle_ns(cycle));
  frames_.push_back(std::move(frame));
  frames_received_++;
  bytes_.clear();
}

// DRAM model

DramModel::DramModel(const DramConfig &config) : config_(config), random_(config.seed) {}

void DramModel::reset() {
  reads_.clear();
  writes_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  response_ = AxiResponse();
  r_index_ = -1;
  b_index_ = -1;
  previous_ = AxiRequest();
  ar_waiting_ = aw_waiting_ = w_waiting_ = false;
}

void DramModel::error(uint64_t cycle, const std::string &text) {
  if (errors_.size() < 100) errors_.push_back(at(cycle, "dram: " + text));
}

unsigned DramModel::delay() {
  return config_.jitter ? unsigned(random_() % (config_.jitter + 1)) : 0;
}

unsigned DramModel::pick_response(const std::map<uint64_t, unsigned> &table, double rate,
                                  uint64_t address) {
  auto found = table.find(address & kLineMask);
  if (found != table.end()) return found->second;
  if (rate > 0.0) {
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    if (uniform(random_) < rate) return (random_() & 1) ? kRespSlverr : kRespDecerr;
  }
  return kRespOkay;
}

unsigned DramModel::pick_next(std::map<uint64_t, std::deque<unsigned>> &table, uint64_t address) {
  auto found = table.find(address & kLineMask);
  if (found == table.end() || found->second.empty()) return kRespOkay;
  const unsigned resp = found->second.front();
  found->second.pop_front();
  if (found->second.empty()) table.erase(found);
  return resp;
}

LineBytes DramModel::read_line(uint64_t address) const {
  auto found = memory_.find(address & kLineMask);
  return found == memory_.end() ? LineBytes{} : found->second;
}

void DramModel::write_line(uint64_t address, const LineBytes &data, uint64_t strobe) {
  LineBytes &line = memory_[address & kLineMask];
  for (unsigned i = 0; i < 64; i++) {
    if ((strobe >> i) & 1) line[i] = data[i];
  }
}

void DramModel::check_address(uint64_t cycle, const char *channel, uint64_t address,
                              unsigned len, unsigned size, unsigned burst) {
  if (len != 0 || size != kSizeLine || burst != kBurstIncr) {
    error(cycle, std::string(channel) + " is not one 64-byte INCR beat (len " + std::to_string(len) +
                     ", size " + std::to_string(size) + ", burst " + std::to_string(burst) + ")");
  }
  if ((address & 63) != 0 || address >= kAddressLimit) {
    error(cycle, std::string(channel) + " address " + hex(address) + " not 64-byte aligned");
  }
}

void DramModel::prepare(uint64_t cycle) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  response_.ar_ready = !(config_.ar_stall > 0.0 && uniform(random_) < config_.ar_stall);
  if (config_.accept_reads && reads_.size() >= config_.accept_reads) response_.ar_ready = false;
  response_.aw_ready = !(config_.aw_stall > 0.0 && uniform(random_) < config_.aw_stall);
  response_.w_ready = !(config_.w_stall > 0.0 && uniform(random_) < config_.w_stall);

  // Choose a due read among all IDs, at random unless an order is set
  if (r_index_ < 0) {
    std::vector<int> due;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due <= cycle) due.push_back(int(i));
    }
    auto older = [this](int a, int b) { return reads_[a].order < reads_[b].order; };
    if (!due.empty()) {
      if (config_.read_order == ReadOrder::kOldest) r_index_ = *std::min_element(due.begin(), due.end(), older);
      else if (config_.read_order == ReadOrder::kYoungest) r_index_ = *std::max_element(due.begin(), due.end(), older);
      else r_index_ = due[random_() % due.size()];
    }
  }
  response_.r_valid = r_index_ >= 0;
  if (r_index_ >= 0) {
    const Read &read = reads_[r_index_];
    response_.r_id = read.id;
    response_.r_data = read.data;
    response_.r_resp = read.resp;
    response_.r_last = true;
  }

  // Choose a due write, oldest first within an ID
  if (b_index_ < 0) {
    std::vector<int> due;
    for (size_t i = 0; i < writes_.size(); i++) {
      if (writes_[i].due > cycle) continue;
      bool oldest = true;
      for (const Write &other : writes_) {
        if (other.id == writes_[i].id && other.order < writes_[i].order) oldest = false;
      }
      if (oldest) due.push_back(int(i));
    }
    if (!due.empty()) b_index_ = due[random_() % due.size()];
  }
  response_.b_valid = b_index_ >= 0;
  if (b_index_ >= 0) {
    response_.b_id = writes_[b_index_].id;
    response_.b_resp = writes_[b_index_].resp;
  }
}

void DramModel::clock(const AxiRequest &request, uint64_t cycle) {
  // Requests stay valid and unchanged until they are taken
  if (ar_waiting_ && (!request.ar_valid || request.ar_addr != previous_.ar_addr ||
                      request.ar_id != previous_.ar_id)) {
    error(cycle, "AR changed before arready");
  }
  if (aw_waiting_ && (!request.aw_valid || request.aw_addr != previous_.aw_addr ||
                      request.aw_id != previous_.aw_id)) {
    error(cycle, "AW changed before awready");
  }
  if (w_waiting_ && (!request.w_valid || request.w_data != previous_.w_data ||
                     request.w_strb != previous_.w_strb)) {
    error(cycle, "W changed before wready");
  }
  ar_waiting_ = request.ar_valid && !response_.ar_ready;
  if (ar_waiting_ && config_.accept_reads && reads_.size() >= config_.accept_reads) {
    kn_cover("dram_read_held_at_limit");
    if (response_.r_valid && !request.r_ready) r_held_behind_ar_++;
  }
  aw_waiting_ = request.aw_valid && !response_.aw_ready;
  w_waiting_ = request.w_valid && !response_.w_ready;
  previous_ = request;

  // Read address
  if (request.ar_valid && response_.ar_ready) {
    if (on_read) on_read(request.ar_addr, cycle);
    check_address(cycle, "AR", request.ar_addr, request.ar_len, request.ar_size, request.ar_burst);
    for (const Read &read : reads_) {
      if (read.id == request.ar_id) error(cycle, "ARID " + std::to_string(request.ar_id) + " reused while outstanding");
    }
    Read read;
    read.id = request.ar_id;
    read.address = request.ar_addr & kLineMask;
    bool open_write = false;
    for (const Write &write : writes_) open_write = open_write || write.address == read.address;
    for (const Address &address : aw_queue_) open_write = open_write || address.address == read.address;
    if (open_write) kn_cover("read_meets_open_write");
    read.due = cycle + config_.read_latency + delay();
    read.order = ++order_;
    read.resp = pick_response(config_.read_errors, config_.read_error_rate, read.address);
    if (read.resp == kRespOkay) read.resp = pick_next(config_.read_errors_next, read.address);
    read.data = read.resp == kRespOkay ? read_line(read.address) : LineBytes{};
    reads_.push_back(read);
    read_count_++;
    max_outstanding_ = std::max(max_outstanding_, reads_.size());
    if (reads_.size() > config_.max_reads) error(cycle, "more than " + std::to_string(config_.max_reads) + " reads outstanding");
  }

  // Write address and data, joined in order
  if (request.aw_valid && response_.aw_ready) {
    check_address(cycle, "AW", request.aw_addr, request.aw_len, request.aw_size, request.aw_burst);
    aw_queue_.push_back({request.aw_id, request.aw_addr & kLineMask});
  }
  if (request.w_valid && response_.w_ready) {
    if (!request.w_last) error(cycle, "W without wlast");
    w_queue_.push_back({request.w_data, request.w_strb});
  }
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    const Address address = aw_queue_.front();
    const Data data = w_queue_.front();
    aw_queue_.pop_front();
    w_queue_.pop_front();
    for (const Write &pending : writes_) {
      if (pending.address == address.address && pending.id != address.id) {
        error(cycle, "writes to line " + hex(address.address) + " in flight with two IDs");
      }
    }
    const bool entry = address.address >= config_.entry_base &&
                       address.address < config_.entry_base + config_.entry_bytes;
    if (entry && data.strobe != ~uint64_t{0}) error(cycle, "entry line write without every strobe");
    Write write;
    write.id = address.id;
    write.address = address.address;
    write.due = cycle + config_.write_latency + delay();
    write.order = ++order_;
    write.resp = pick_response(config_.write_errors, config_.write_error_rate, write.address);
    if (write.resp == kRespOkay) write.resp = pick_next(config_.write_errors_next, write.address);
    write.line_writes = ++line_writes_[write.address];
    if (config_.refuse_new_entry_lines && write.resp == kRespOkay) {
      bool behind = false;
      for (const Write &pending : writes_) behind = behind || (pending.address == write.address && pending.resp != kRespOkay);
      if (entry && write.line_writes == 1) {
        write.resp = kRespDecerr;
        kn_cover("dram_entry_line_first_write_refused");
      } else if (behind) {
        write.resp = kRespDecerr;
        kn_cover("dram_write_behind_refused_write");
      }
    }
    if (write.resp == kRespOkay) write_line(write.address, data.data, data.strobe);
    writes_.push_back(write);
    write_count_++;
  }

  // Read data
  if (response_.r_valid && request.r_ready) {
    const Read read = reads_[r_index_];
    if (read.order < last_read_order_) {
      reordered_++;
      kn_cover("dram_read_reordered");
    }
    last_read_order_ = std::max(last_read_order_, read.order);
    if (read.resp != kRespOkay) {
      kn_cover(read.resp == kRespDecerr ? "dram_read_decerr" : "dram_read_slverr");
      error_responses_++;
      error_events_.push_back({cycle, read.address, false, read.resp});
    }
    reads_.erase(reads_.begin() + r_index_);
    r_index_ = -1;
  }

  // Write response
  if (response_.b_valid && request.b_ready) {
    const Write write = writes_[b_index_];
    for (const Read &read : reads_) {
      if (read.order < write.order) {
        reads_after_writes_++;
        break;
      }
    }
    if (write.resp != kRespOkay) {
      kn_cover(write.resp == kRespDecerr ? "dram_write_decerr" : "dram_write_slverr");
      error_responses_++;
      error_events_.push_back({cycle, write.address, true, write.resp, write.line_writes});
    }
    writes_.erase(writes_.begin() + b_index_);
    b_index_ = -1;
  }
}

// AXI4-Lite driver

void AxilDriver::start_write(uint32_t address, uint32_t data, unsigned strobe) {
  request_ = AxilRequest();
  request_.aw_valid = true;
  request_.aw_addr = address;
  request_.w_valid = true;
  request_.w_data = data;
  request_.w_strb = strobe;
  request_.b_ready = true;
  busy_ = true;
  write_ = true;
}

void AxilDriver::start_read(uint32_t address) {
  request_ = AxilRequest();
  request_.ar_valid = true;
  request_.ar_addr = address;
  request_.r_ready = true;
  busy_ = true;
  write_ = false;
}

void AxilDriver::clock(const AxilResponse &response) {
  if (!busy_) return;
  if (write_) {
    if (request_.aw_valid && response.aw_ready) request_.aw_valid = false;
    if (request_.w_valid && response.w_ready) request_.w_valid = false;
    if (response.b_valid && request_.b_ready) {
      resp_ = response.b_resp;
      request_.b_ready = false;
      busy_ = false;
    }
    return;
  }
  if (request_.ar_valid && response.ar_ready) request_.ar_valid = false;
  if (response.r_valid && request_.r_ready) {
    resp_ = response.r_resp;
    data_ = response.r_data;
    request_.r_ready = false;
    busy_ = false;
  }
}

}  // namespace sys
}  // namespace kn
