// Dispatcher smoke test
#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vkn_dsp.h"
#include "kn_coverage.h"

namespace {

constexpr int kPackets = 3000;
constexpr int kFlows = 12;
constexpr int kLockIds = 5;
constexpr uint64_t kWatchdog = 400000;

constexpr int kHit = 0;
constexpr int kNotFound = 2;
constexpr int kNoFlow = 7;
constexpr int kWrite = 0;
constexpr int kDiscard = 1;
constexpr int kInsert = 2;
constexpr int kDelete = 3;

Vkn_dsp* dut;
uint64_t cycle = 0;
int passed = 0;
int failed = 0;
std::mt19937 rng(20261220);

void check(bool ok, const char* what, int packet) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed < 20) std::printf("FAIL cycle %llu packet %d: %s\n", (unsigned long long)cycle, packet, what);
  }
}

int rand_range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

// Wide signal helpers
template <class W>
void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <class W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Descriptor fields
constexpr int kDescTs = 29;
constexpr int kDescSeq = 77;

struct Packet {
  int flow;
  int kind;  // 0 flow, 1 no key, 2 drop, 3 punt, 4 no-flow action
  int records = 0;
  int dispatches = 0;
  bool parity = false;
};

std::vector<Packet> packets;

// Reference flow table and lock occupancy
bool exists[kFlows];
uint32_t value[kFlows];
int lock_busy[kLockIds];
int last_started[kLockIds];

// Cache model
struct Entry {
  uint32_t state;
};
std::map<int, Entry> store;
struct Answer {
  uint64_t due;
  int op;
  int ctx;
  int status;
  bool has_line;
  int flow;
  uint32_t state;
};
std::vector<Answer> answers;
std::map<int, bool> last_unlocked;
int entries_returned = 0;

// Cluster model
struct Thread {
  bool busy = false;
  bool started = false;
  uint64_t finish = 0;
  int packet = -1;
  int status = 0;
  uint32_t state = 0;
};
Thread threads[64];
int retire_thread = -1;
int retire_beat = 0;

// Parser model
std::deque<int> pending;
std::deque<std::pair<int, uint64_t>> reissues;
std::map<int, int> ctx_packet;
int next_packet = 0;
int oldest_open = 0;
bool holding_ctx = false;
int held_ctx = 0;
bool presenting = false;
int present_ctx = 0;
int present_packet = 0;
bool present_reissue = false;
uint32_t present_fields[16];

void fill_packet(int index, int ctx, bool reissue) {
  const Packet& p = packets[index];
  int code = 0;
  int key_type = 1;
  int cls = 1;
  if (p.kind == 1) key_type = 0, cls = 0;
  if (p.kind == 2) code = 6, key_type = 0, cls = 9;
  if (p.kind == 3) code = 7, key_type = 0, cls = 9;
  if (p.kind == 4) code = 8, key_type = 0, cls = 9;
  for (auto& w : present_fields) w = 0;
  present_fields[0] = (cls << 4) | (code << 8) | (key_type << 21);
  present_fields[5] = 6 | (0x10 << 8) | (14 << 16) | (34 << 24);
  present_fields[6] = p.flow;
  present_fields[7] = index;
  present_ctx = ctx;
  present_packet = index;
  present_reissue = reissue;
  presenting = true;
}

void drive_parser() {
  dut->dsp_fex_ctx_ready = !holding_ctx && !pending.empty();
  dut->dsp_fex_rei_ready = 1;
  dut->fex_dsp_valid = presenting;
  if (presenting) {
    dut->fex_dsp_ctx = present_ctx;
    for (int w = 0; w < 16; w++) dut->fex_dsp_fields[w] = present_fields[w];
    const Packet& p = packets[present_packet];
    for (int w = 0; w < 10; w++) dut->fex_dsp_key[w] = 0;
    bool keyed = p.kind == 0;
    if (keyed) {
      dut->fex_dsp_key[0] = 0x0a000000u + p.flow;
      dut->fex_dsp_key[9] = 0x0106u;
    }
    dut->fex_dsp_hash = keyed ? ((uint64_t)(p.flow + 1) << 48) | (uint64_t)(p.flow % kLockIds) : 0;
    for (int w = 0; w < 4; w++) dut->fex_dsp_desc[w] = 0;
    set_bits(dut->fex_dsp_desc, kDescSeq, 9, present_packet % 512);
    set_bits(dut->fex_dsp_desc, kDescTs, 48, (uint64_t)present_packet << 20);
    dut->fex_dsp_reissue = present_reissue;
  }
}

void sample_parser() {
  if (dut->fex_dsp_valid && dut->fex_dsp_ready) presenting = false;
  if (dut->dsp_fex_ctx_valid && dut->dsp_fex_ctx_ready) {
    holding_ctx = true;
    held_ctx = dut->dsp_fex_ctx;
  }
  if (dut->dsp_fex_rei_valid && dut->dsp_fex_rei_ready) {
    int ctx = dut->dsp_fex_rei_ctx;
    int seq = (int)get_bits(dut->dsp_fex_rei_desc, kDescSeq, 9);
    check(ctx_packet.count(ctx) && ctx_packet[ctx] % 512 == seq, "reissue carries its own context", seq);
    reissues.push_back({ctx, cycle + 20});
  }
}

void step_parser() {
  if (presenting) return;
  if (!reissues.empty() && reissues.front().second <= cycle) {
    int ctx = reissues.front().first;
    reissues.pop_front();
    fill_packet(ctx_packet[ctx], ctx, true);
    return;
  }
  // Keep fewer than 512 packets in flight, as receive does
  while (oldest_open < next_packet && packets[oldest_open].records > 0) oldest_open++;
  if (holding_ctx && !pending.empty() && pending.front() < oldest_open + 500 && rand_range(0, 3) != 0) {
    int index = pending.front();
    pending.pop_front();
    holding_ctx = false;
    ctx_packet[held_ctx] = index;
    fill_packet(index, held_ctx, false);
  }
}

// Entry index that the cache model gives each flow
uint32_t entry_of(int flow) { return ((uint32_t)flow * 5u + 3u) & 0x3fffffu; }
const uint32_t kEntryValid = 1u << 22;

// Cache model: commands in order, answers later and out of order
void sample_cache() {
  if (!(dut->dsp_fsc_valid && dut->dsp_fsc_ready)) return;
  int op = dut->dsp_fsc_op;
  int ctx = dut->dsp_fsc_ctx;
  int flow = (int)(dut->dsp_fsc_key[0] & 0xffff);
  last_unlocked[flow] = op == 1 && dut->dsp_fsc_unlock;
  if (op == 0) {
    Answer a{cycle + (uint64_t)rand_range(2, 40), 0, ctx, kNotFound, false, flow, 0};
    auto it = store.find(flow);
    if (it != store.end()) {
      a.status = kHit;
      a.has_line = true;
      a.state = it->second.state;
    }
    answers.push_back(a);
  } else {
    int disp = dut->dsp_fsc_disp;
    uint32_t state = (uint32_t)get_bits(dut->dsp_fsc_line, 384, 32);

    // Check the entry index that comes back with the retire
    const uint32_t entry = dut->dsp_fsc_entry;
    const bool line_valid = get_bits(dut->dsp_fsc_line, 320, 1) != 0;
    if (entry & kEntryValid) {
      check((entry & ~kEntryValid) == entry_of(flow), "retire returns the flow's entry index", -1);
      entries_returned++;
    }
    if (line_valid && disp != kInsert) {
      check((entry & kEntryValid) != 0, "retire of a found flow carries its entry index", -1);
    }

    if (disp == kWrite || disp == kInsert || disp == 4) store[flow] = Entry{state};
    if (disp == kDelete) store.erase(flow);
    // Inserts are answered even when they unlock, because flow lookup names them by context
    if (!dut->dsp_fsc_unlock || disp == kInsert) {
      Answer a{cycle + (uint64_t)rand_range(1, 25), 1, ctx, store.count(flow) ? kHit : kNotFound, false, flow, 0};
      answers.push_back(a);
    }
  }
}

void drive_cache() {
  dut->dsp_fsc_ready = rand_range(0, 4) != 0;
  dut->fsc_dsp_valid = 0;
  for (size_t i = 0; i < answers.size(); i++) {
    if (answers[i].due <= cycle) {
      const Answer& a = answers[i];
      dut->fsc_dsp_valid = 1;
      dut->fsc_dsp_op = a.op;
      dut->fsc_dsp_ctx = a.ctx;
      dut->fsc_dsp_status = a.status;
      const bool found = a.op == 0 ? a.has_line : a.status == kHit;
      dut->fsc_dsp_entry = found ? (kEntryValid | entry_of(a.flow)) : 0;
      for (int w = 0; w < 16; w++) dut->fsc_dsp_line[w] = 0;
      if (a.has_line) {
        dut->fsc_dsp_line[0] = 0x0a000000u + a.flow;
        dut->fsc_dsp_line[9] = 0x0106u;
        dut->fsc_dsp_line[10] = 1;
        dut->fsc_dsp_line[12] = a.state;
      }
      answers.erase(answers.begin() + i);
      break;
    }
  }
}

// Cluster model
uint32_t beat0[16];
int beat0_ctx = 0;
int beat0_seq = 0;

void sample_cluster() {
  if (!dut->dsp_cl_valid) return;
  int t = dut->dsp_cl_thread;
  if (!dut->dsp_cl_beat) {
    check(!threads[t].busy, "dispatch only to a free thread", -1);
    threads[t].busy = true;
    threads[t].started = false;
    for (int w = 0; w < 16; w++) beat0[w] = dut->dsp_cl_data[w];
    beat0_ctx = dut->dsp_cl_ctx;
    beat0_seq = dut->dsp_cl_seq;
    return;
  }
  Thread& th = threads[t];
  int index = (int)beat0[7];
  const Packet& p = packets[index];
  int status = beat0[0] & 0xf;
  bool reissued = (beat0[0] >> 28) & 1;
  uint32_t state = dut->dsp_cl_data[12];
  th.started = true;
  th.packet = index;
  th.status = status;
  th.state = state;
  th.finish = cycle + rand_range(4, 80);
  packets[index].dispatches++;
  check(beat0_seq == index % 512 && ctx_packet.count(beat0_ctx) && ctx_packet[beat0_ctx] == index,
        "context and sequence number of the packet on beat 0", index);
  check(reissued == (p.dispatches > 1), "reissue bit only on a second run", index);
  if (p.kind != 0) {
    check(status == kNoFlow, "packet without flow handling dispatched as NO_FLOW", index);
    return;
  }

  // Flow order and state handoff
  int lock = p.flow % kLockIds;
  if (!reissued) {
    check(lock_busy[lock] < 0, "one packet per lock in service", index);
    check(index > last_started[lock], "lock taken in sequence order", index);
    last_started[lock] = index;
  }
  lock_busy[lock] = index;
  if (exists[p.flow]) {
    check(status == kHit, "existing flow dispatched as HIT", index);
    check(state == value[p.flow], "packet sees the previous packet's state", index);
  } else {
    check(status == kNotFound, "missing flow dispatched as NOT_FOUND", index);
  }
}

void drive_cluster() {
  uint64_t idle = 0;
  for (int t = 0; t < 64; t++)
    if (!threads[t].busy) idle |= 1ull << t;
  dut->cl_dsp_idle = idle;
  dut->cl_dsp_valid = 0;
  if (retire_thread < 0) {
    int start = rand_range(0, 63);
    for (int k = 0; k < 64; k++) {
      int t = (start + k) % 64;
      if (threads[t].busy && threads[t].started && threads[t].finish <= cycle) {
        retire_thread = t;
        retire_beat = 0;
        break;
      }
    }
  }
  if (retire_thread < 0) return;
  Thread& th = threads[retire_thread];
  Packet& p = packets[th.packet];
  dut->cl_dsp_valid = 1;
  dut->cl_dsp_thread = retire_thread;
  dut->cl_dsp_beat = retire_beat;
  for (int w = 0; w < 16; w++) dut->cl_dsp_data[w] = 0;
  if (retire_beat == 0) {
    int disp = kWrite;
    int roll = rand_range(0, 99);
    if (th.status == kNotFound) disp = roll < 70 ? kInsert : kDiscard;
    if (th.status == kHit) disp = roll < 75 ? kWrite : (roll < 92 ? kDiscard : kDelete);
    int fault = 0;
    if (p.kind == 0 && !p.parity && th.packet % 97 == 13) {
      fault = 8;
      p.parity = true;
    } else if (th.packet % 89 == 5) {
      fault = 1;
    }
    dut->cl_dsp_done = disp | (2 << 4);
    dut->cl_dsp_results = 1;
    dut->cl_dsp_result0 = 0x1000 + th.packet;
    dut->cl_dsp_result1 = 0;
    dut->cl_dsp_fault = fault;
    th.status = th.status | (disp << 8) | (fault << 16);
    retire_beat = 1;
  } else {
    int disp = (th.status >> 8) & 0xff;
    int fault = th.status >> 16;
    uint32_t next = th.state + 1;
    dut->cl_dsp_data[12] = next;
    if (p.kind == 0 && fault != 8) {
      if (fault == 0 && (disp == kWrite || disp == kInsert)) {
        exists[p.flow] = true;
        value[p.flow] = next;
      }
      if (fault == 0 && disp == kDelete) exists[p.flow] = false;
      lock_busy[p.flow % kLockIds] = -1;
    }
    th.busy = false;
    retire_thread = -1;
  }
}

// Reorder buffer records
std::vector<int> expected_fault;

void sample_records() {
  if (!dut->dsp_ord_valid) return;
  int seq = dut->dsp_ord_seq;
  int result0 = dut->dsp_ord_result0;
  int reason = dut->dsp_ord_punt_reason;
  int index = -1;
  for (int q = 0; q < next_packet; q++) {
    if (q % 512 == seq && packets[q].records == 0) {
      index = q;
      break;
    }
  }
  check(index >= 0, "record for a packet in flight", seq);
  if (index < 0) return;
  Packet& p = packets[index];
  p.records++;
  if (p.kind == 2) {
    check(dut->dsp_ord_results == 0 && reason == 0, "malformed drop record", index);
  } else if (p.kind == 3) {
    check(reason == 0xC0 + 7, "malformed punt reason", index);
  } else if (index % 89 == 5 && !(p.kind == 0 && index % 97 == 13)) {
    check(reason == 0x81 && dut->dsp_ord_results == 0, "fault punt record", index);
  } else {
    check(reason == 0 && result0 == 0x1000 + index && dut->dsp_ord_results == 1, "retire record", index);
  }
}

void tick() {
  dut->clk = 0;
  dut->eval();
  drive_parser();
  drive_cache();
  drive_cluster();
  dut->eval();
  sample_parser();
  sample_cache();
  sample_cluster();
  sample_records();
  if (dut->dsp_age_valid) check(false, "age outcome with the age-check port tied off", -1);
  dut->clk = 1;
  dut->eval();
  step_parser();
  cycle++;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  dut = new Vkn_dsp;

  // Build the traffic
  for (int i = 0; i < kPackets; i++) {
    int roll = rand_range(0, 99);
    Packet p;
    p.flow = rand_range(0, kFlows - 1);
    p.kind = roll < 84 ? 0 : (roll < 88 ? 1 : (roll < 92 ? 2 : (roll < 96 ? 3 : 4)));
    packets.push_back(p);
    pending.push_back(i);
  }
  for (int l = 0; l < kLockIds; l++) lock_busy[l] = -1, last_started[l] = -1;
  for (int f = 0; f < kFlows; f++) exists[f] = false, value[f] = 0;
  next_packet = kPackets;

  // Configuration: code 6 drops, 7 punts, 8 dispatches without a flow
  for (int w = 0; w < 7; w++) dut->cfg_dispatch[w] = 0;
  dut->cfg_mal_action = (2ull << 12) | (3ull << 14) | (1ull << 16);
  dut->cfg_quarantine = 0;
  dut->cfg_auto_insert = 0;

  // Tie the age-check port off; the flow-state testbench covers it
  dut->age_dsp_valid = 0;
  for (int w = 0; w < 8; w++) dut->cfg_age_timeout[w] = 0;
  dut->cl_dsp_failed = 0;

  std::printf("dsp smoke: reset\n");
  dut->rst_n = 1;
  dut->eval();
  dut->rst_n = 0;
  for (int i = 0; i < 4; i++) tick();
  dut->rst_n = 1;

  std::printf("dsp smoke: %d packets over %d flows sharing %d locks\n", kPackets, kFlows, kLockIds);
  uint64_t last_report = 0;
  while (true) {
    tick();
    int done = 0;
    for (const Packet& p : packets) done += p.records > 0;
    if (cycle - last_report >= 20000) {
      last_report = cycle;
      std::printf("  cycle %llu: %d of %d packets recorded\n", (unsigned long long)cycle, done, kPackets);
    }
    if (done == kPackets && answers.empty()) break;
    if (cycle > kWatchdog) {
      check(false, "watchdog: traffic did not finish", done);
      break;
    }
  }

  // Let the last outcomes free their contexts
  for (int i = 0; i < 200; i++) tick();
  std::printf("dsp smoke: finished at cycle %llu\n", (unsigned long long)cycle);
  int reissued = 0;
  for (int i = 0; i < kPackets; i++) {
    check(packets[i].records == 1, "exactly one record per packet", i);
    reissued += packets[i].parity;
  }
  std::printf("dsp smoke: %d packets reissued\n", reissued);
  check(reissued > 0, "reissue path exercised", -1);
  std::printf("dsp smoke: %d retires returned an entry index\n", entries_returned);
  check(entries_returned > 0, "entry index path exercised", -1);
  check(dut->status_drained, "drained after the traffic", -1);
  for (const auto& flow : last_unlocked) {
    check(flow.second, "every flow's last command unpins its line", flow.first);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  dut->final();
  kn_coverage_write(dut->contextp());
  delete dut;
  return failed == 0 ? 0 : 1;
}
