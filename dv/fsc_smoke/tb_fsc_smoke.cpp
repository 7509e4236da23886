// Flow-state smoke test
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "Vkn_fsc_smoke_top.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

const uint64_t kBucketBase = 0x100000000ull;
const uint64_t kEntryBase = 0x200000000ull;
const int kBucketLog2 = 12;
const int kFlows = 64;
const int kMaxCycles = 3000000;
const int kWaitLimit = 40000;

enum Status { HIT = 0, NEW = 1, NOT_FOUND = 2, TABLE_FULL = 3, LOOKUP_ERROR = 4, POISONED = 5, ALIAS = 6 };
enum Disp { WRITE = 0, DISCARD = 1, INSERT = 2, DELETE = 3, RELEARN = 4 };

struct Line {
  uint8_t b[64];
};

struct Read {
  int id;
  uint64_t addr;
  uint64_t due;
};

struct Write {
  uint64_t due;
  int resp;
};

struct Command {
  int op;
  int ctx;
  uint64_t hash;
  uint8_t key[40];
  uint32_t stamp;
  int klass;
  bool syn;
  int disp;
  Line line;
  bool unlock;
  uint32_t entry;
  bool partner;
  uint32_t seq;
};

enum FlowState { IDLE, WAIT_LOOKUP, HOLD, WAIT_OUTCOME, DONE };

struct Flow {
  int id;
  uint64_t hash;
  uint8_t key[40];
  bool exists = false;
  uint8_t state[16] = {};
  FlowState fsm = IDLE;
  uint64_t since = 0;
  uint64_t hold_until = 0;
  int status = 0;
  uint32_t entry = 0;
  bool syn = false;
  int expect_outcome = -1;
  int expect_lookup = -1;
  bool pending_exists = false;
  uint8_t pending_state[16] = {};
  bool then_unlock = false;
  bool reply = false;
  bool stored_reply = false;
  bool pending_reply = false;
  bool partner = false;
};

std::mt19937_64 rng(20261220);
Vkn_fsc_smoke_top* top;
uint64_t cycle = 0;
int passed = 0;
int failed = 0;
std::map<uint64_t, Line> dram;
std::deque<Read> reads;
std::deque<uint64_t> aw_queue;
std::deque<std::pair<Line, uint64_t>> w_queue;
std::deque<Write> b_queue;
bool r_busy = false;
bool fixed_dram = false;
const uint64_t kFixedLatency = 173;
Read r_current;
std::map<uint64_t, int> read_errors;
std::deque<Command> commands;
std::vector<Flow> flows;
int count_hits = 0;
int count_misses = 0;
int count_corrected = 0;
int count_uncorrected = 0;

// Sequence numbers of the commands in flight by context, misses and log entries seen
const uint32_t kEntryMask = (1u << 22) - 1;
uint32_t next_seq = 0;
std::map<int, uint32_t> seq_of_ctx;
int misses_seen = 0;
int log_entries = 0;
struct LogEntry {
  int code;
  uint32_t addr;
  uint32_t seq;
};
std::vector<LogEntry> log_seen;

void check(bool ok, const char* what, int flow, int seen, int expected) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed <= 20) {
      std::printf("FAIL cycle %llu flow %d: %s (seen %d, expected %d)\n", (unsigned long long)cycle, flow,
                  what, seen, expected);
    }
  }
}

template <std::size_t N>
void put_bytes(VlWide<N>& wide, const uint8_t* bytes, int count) {
  for (std::size_t word = 0; word < N; word++) wide[word] = 0;
  for (int i = 0; i < count; i++) wide[i / 4] |= (uint32_t)bytes[i] << (8 * (i % 4));
}

template <std::size_t N>
void get_bytes(const VlWide<N>& wide, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = (wide[i / 4] >> (8 * (i % 4))) & 0xff;
}

// Flow keys and hashes chosen so that four cache sets hold sixteen flows each
void make_flow(Flow& flow, int id, uint64_t hash) {
  flow.id = id;
  flow.hash = hash;
  for (int i = 0; i < 40; i++) flow.key[i] = (uint8_t)((id * 31 + i * 7) & 0xff);
  std::memcpy(flow.key, &id, 4);
  flow.key[36] = 6;
  flow.key[37] = 1;
  flow.key[38] = 0;
  flow.key[39] = 0;
}

uint64_t spread_hash(int id) {
  uint64_t sig = ((uint64_t)id * 2654435761ull) & 0x7fffff;
  return (uint64_t)(id & 3) | ((uint64_t)id << 9) | (sig << 41);
}

void send_lookup(Flow& flow, bool syn) {
  Command command = {};
  command.op = 0;
  command.ctx = flow.id;
  command.hash = flow.hash;
  std::memcpy(command.key, flow.key, 40);
  command.stamp = (uint32_t)(cycle / 64);
  command.syn = syn;
  command.partner = flow.partner;
  command.seq = next_seq++ % 512;
  commands.push_back(command);
  flow.syn = syn && !flow.partner;
  flow.fsm = WAIT_LOOKUP;
  flow.since = cycle;
}

void send_retire(Flow& flow, int disp, const uint8_t* state, bool unlock) {
  Command command = {};
  command.op = 1;
  command.ctx = flow.id;
  command.hash = flow.hash;
  std::memcpy(command.key, flow.key, 40);
  command.stamp = (uint32_t)(cycle / 64);
  command.klass = (int)(rng() % 8);
  command.disp = disp;
  std::memcpy(command.line.b, flow.key, 40);
  command.line.b[40] = flow.reply ? 0x21 : 0x01;
  // The dispatcher leaves the entry index in bytes 41 to 43, which the cache must clear
  command.line.b[41] = (uint8_t)flow.entry;
  command.line.b[42] = (uint8_t)(flow.entry >> 8);
  command.line.b[43] = (uint8_t)(flow.entry >> 16);
  std::memcpy(command.line.b + 48, state, 16);
  command.unlock = unlock;
  command.entry = flow.entry;
  command.partner = flow.partner;
  command.seq = next_seq++ % 512;
  commands.push_back(command);
}

void drive_command() {
  if (commands.empty()) {
    top->dsp_fsc_valid = 0;
    return;
  }
  const Command& command = commands.front();
  top->dsp_fsc_valid = 1;
  top->dsp_fsc_op = command.op;
  top->dsp_fsc_ctx = command.ctx;
  top->dsp_fsc_hash = command.hash;
  put_bytes(top->dsp_fsc_key, command.key, 40);
  top->dsp_fsc_stamp = command.stamp;
  top->dsp_fsc_class = command.klass;
  top->dsp_fsc_syn = command.syn;
  top->dsp_fsc_disp = command.disp;
  put_bytes(top->dsp_fsc_line, command.line.b, 64);
  top->dsp_fsc_unlock = command.unlock;
  top->dsp_fsc_entry = command.entry;
  top->dsp_fsc_partner = command.partner;
  top->dsp_fsc_seq = command.seq;
}

// DRAM model with random latency, out-of-order read returns and in-order writes
void drive_dram() {
  top->m_axi_arready = fixed_dram || (rng() % 4) != 0;
  top->m_axi_awready = fixed_dram || (rng() % 4) != 0;
  top->m_axi_wready = fixed_dram || (rng() % 4) != 0;
  if (!r_busy && !reads.empty()) {
    std::vector<std::size_t> due;
    for (std::size_t i = 0; i < reads.size(); i++)
      if (reads[i].due <= cycle) due.push_back(i);
    if (!due.empty()) {
      std::size_t pick = due[rng() % due.size()];
      r_current = reads[pick];
      reads.erase(reads.begin() + pick);
      r_busy = true;
    }
  }
  top->m_axi_rvalid = r_busy;
  if (r_busy) {
    Line line = {};
    auto found = dram.find(r_current.addr);
    if (found != dram.end()) line = found->second;
    put_bytes(top->m_axi_rdata, line.b, 64);
    top->m_axi_rid = r_current.id;
    top->m_axi_rlast = 1;
    auto error = read_errors.find(r_current.addr);
    top->m_axi_rresp = (error != read_errors.end() && error->second > 0) ? 2 : 0;
  }
  top->m_axi_bvalid = !b_queue.empty() && b_queue.front().due <= cycle;
  top->m_axi_bresp = b_queue.empty() ? 0 : b_queue.front().resp;
  top->m_axi_bid = 0;
}

void sample_dram() {
  if (top->m_axi_arvalid && top->m_axi_arready) {
    check(top->m_axi_arlen == 0 && top->m_axi_arsize == 6 && (top->m_axi_araddr & 63) == 0,
          "read is one aligned 64-byte beat", -1, 0, 0);
    reads.push_back({(int)top->m_axi_arid, top->m_axi_araddr,
                     cycle + (fixed_dram ? kFixedLatency : 20 + rng() % 80)});
  }
  if (r_busy && top->m_axi_rready) {
    auto error = read_errors.find(r_current.addr);
    if (error != read_errors.end() && error->second > 0) error->second--;
    r_busy = false;
  }
  if (top->m_axi_awvalid && top->m_axi_awready) aw_queue.push_back(top->m_axi_awaddr);
  if (top->m_axi_wvalid && top->m_axi_wready) {
    Line line;
    get_bytes(top->m_axi_wdata, line.b, 64);
    w_queue.push_back({line, top->m_axi_wstrb});
  }
  if (top->m_axi_bvalid && top->m_axi_bready) b_queue.pop_front();
  while (!aw_queue.empty() && !w_queue.empty()) {
    uint64_t addr = aw_queue.front();
    Line& target = dram[addr];
    for (int i = 0; i < 64; i++)
      if ((w_queue.front().second >> i) & 1) target.b[i] = w_queue.front().first.b[i];
    aw_queue.pop_front();
    w_queue.pop_front();
    b_queue.push_back({cycle + 5 + rng() % 40, 0});
  }
}

// Miss-rate measurement: contexts are reused, so answers go to this pool instead of the flows
bool storm = false;
struct StormContext {
  bool busy;
  int flow;
};
std::vector<StormContext> storm_pool;
std::vector<Flow> storm_flows;
int storm_answers = 0;

void storm_answer(int op, int ctx, int status, const Line& line, uint32_t entry) {
  if (op != 0 || ctx >= (int)storm_pool.size() || !storm_pool[ctx].busy) {
    check(false, "storm answer for a busy context", ctx, op, 0);
    return;
  }
  Flow& flow = storm_flows[storm_pool[ctx].flow];
  check(status == HIT, "storm lookup found in DRAM", flow.id, status, HIT);
  check(std::memcmp(line.b, flow.key, 40) == 0 && std::memcmp(line.b + 48, flow.state, 16) == 0,
        "storm line matches DRAM", flow.id, line.b[48], flow.state[0]);
  check((entry >> 22 & 1) && (entry & kEntryMask) == flow.entry,
        "storm answer carries the entry index where the flow was placed", flow.id, (int)entry, (int)flow.entry);
  check(((line.b[40] >> 5) & 1) == flow.reply, "storm line keeps the reply marker", flow.id, line.b[40], flow.reply);
  Command command = {};
  command.op = 1;
  command.ctx = ctx;
  command.hash = flow.hash;
  std::memcpy(command.key, flow.key, 40);
  command.disp = DISCARD;
  std::memcpy(command.line.b, line.b, 64);
  command.unlock = true;
  commands.push_back(command);
  storm_pool[ctx].busy = false;
  storm_answers++;
}

void answer(int op, int ctx, int status, const Line& line, uint32_t entry) {
  if (storm) {
    storm_answer(op, ctx, status, line, entry);
    return;
  }
  if (ctx >= (int)flows.size()) {
    check(false, "answer for an unknown context", ctx, status, 0);
    return;
  }
  Flow& flow = flows[ctx];
  if (op == 0) {
    check(flow.fsm == WAIT_LOOKUP, "lookup answer only after a lookup", flow.id, flow.fsm, WAIT_LOOKUP);
    if (flow.fsm != WAIT_LOOKUP) return;
    int expected = flow.exists ? HIT : (flow.syn ? NEW : NOT_FOUND);
    if (flow.expect_lookup >= 0) expected = flow.expect_lookup;
    check(status == expected, "lookup status", flow.id, status, expected);
    if (status == HIT || status == NEW) {
      check(std::memcmp(line.b, flow.key, 40) == 0, "line holds the flow's key", flow.id, line.b[0], flow.key[0]);
      uint8_t zero[16] = {};
      const uint8_t* state = status == NEW ? zero : flow.state;
      check(std::memcmp(line.b + 48, state, 16) == 0, "line holds the newest state", flow.id, line.b[48],
            state[0]);
      check((entry >> 22) & 1, "answer carries the entry index", flow.id, entry, 1 << 22);
      check(((line.b[40] >> 5) & 1) == (flow.stored_reply && status == HIT), "reply marker of the answered line",
            flow.id, line.b[40], flow.stored_reply && status == HIT);
      check(line.b[41] == 0 && line.b[42] == 0 && line.b[43] == 0, "bytes 41 to 43 of the answered line are zero",
            flow.id, line.b[41] | line.b[42] << 8 | line.b[43] << 16, 0);
    }
    if (status == NEW) {
      flow.exists = true;
      flow.stored_reply = false;
      std::memset(flow.state, 0, 16);
    }
    flow.status = status;
    flow.entry = entry;
    flow.fsm = HOLD;
    flow.hold_until = cycle + rng() % 60;
  } else {
    check(flow.fsm == WAIT_OUTCOME, "retire outcome only when one is due", flow.id, flow.fsm, WAIT_OUTCOME);
    if (flow.fsm != WAIT_OUTCOME) return;
    check(status == flow.expect_outcome, "retire outcome status", flow.id, status, flow.expect_outcome);
    flow.exists = flow.pending_exists;
    flow.stored_reply = flow.pending_reply;
    std::memcpy(flow.state, flow.pending_state, 16);
    if (status == HIT) flow.entry = entry;
    if (flow.then_unlock) {
      send_retire(flow, DISCARD, flow.state, true);
    }
    flow.fsm = IDLE;
  }
}

void sample_answer() {
  if (top->fsc_miss_taken) {
    auto found = seq_of_ctx.find(top->fsc_miss_ctx);
    check(found != seq_of_ctx.end() && found->second == top->fsc_miss_seq, "miss request carries the command's sequence number",
          top->fsc_miss_ctx, top->fsc_miss_seq, found == seq_of_ctx.end() ? -1 : (int)found->second);
    misses_seen++;
  }
  if (top->fsc_ev_valid) log_seen.push_back({(int)top->fsc_ev_code, top->fsc_ev_addr, top->fsc_ev_seq});
  if (!top->fsc_dsp_valid) return;
  Line line;
  get_bytes(top->fsc_dsp_line, line.b, 64);

  // Line answers and retire outcomes of an existing entry carry its index
  const int op = top->fsc_dsp_op;
  const int status = top->fsc_dsp_status;
  const uint32_t entry = top->fsc_dsp_entry;
  const bool indexed = (op == 0 && (status == HIT || status == NEW || status == POISONED)) || (op == 1 && status == HIT);
  check(!indexed || (entry >> 22 & 1), "an indexed answer has a valid entry", top->fsc_dsp_ctx, entry, 1 << 22);
  answer(op, top->fsc_dsp_ctx, status, line, entry);
}

// Retire a flow that holds its lock with a random disposition
void retire_flow(Flow& flow) {
  uint8_t state[16];
  for (int i = 0; i < 16; i++) state[i] = (uint8_t)rng();
  bool found = flow.status == HIT || flow.status == NEW;
  int choice = (int)(rng() % 100);
  flow.then_unlock = false;
  if (found) {
    if (choice < 45) {
      send_retire(flow, WRITE, state, true);
      std::memcpy(flow.state, state, 16);
      flow.stored_reply = flow.reply;
      flow.fsm = IDLE;
    } else if (choice < 60) {
      send_retire(flow, WRITE, state, false);
      flow.pending_exists = true;
      flow.pending_reply = flow.reply;
      std::memcpy(flow.pending_state, state, 16);
      flow.expect_outcome = HIT;
      flow.then_unlock = true;
      flow.fsm = WAIT_OUTCOME;
    } else if (choice < 85) {
      send_retire(flow, DISCARD, state, true);
      flow.fsm = IDLE;
    } else {
      send_retire(flow, DELETE, state, true);
      flow.exists = false;
      flow.fsm = IDLE;
    }
  } else if (flow.status == NOT_FOUND && choice < 60) {
    send_retire(flow, INSERT, state, false);
    flow.pending_exists = true;
    flow.pending_reply = flow.reply;
    std::memcpy(flow.pending_state, state, 16);
    flow.expect_outcome = HIT;
    flow.fsm = WAIT_OUTCOME;
  } else {
    send_retire(flow, DISCARD, state, true);
    flow.fsm = IDLE;
  }
  flow.since = cycle;
}

// Watch of the install cases: commands taken while the fetch queue holds a line, before its
// first install issue
struct InstallWatch {
  bool on = false;
  int taken = -1;
  int taken_at_install = -1;
  bool install_over_command = false;
  int installs = 0;
};
InstallWatch watch;

// Poison writes taken by the lookup unit: the flow id in the line's key and the hardware byte
struct PoisonWrite {
  int id;
  int hw;
};
std::vector<PoisonWrite> poison_writes;

void watch_installs() {
  if (top->fsc_poison_write) {
    uint8_t key[40];
    get_bytes(top->fsc_poison_key, key, 40);
    int id = 0;
    std::memcpy(&id, key, 4);
    poison_writes.push_back({id, top->fsc_poison_hw});
  }
  if (!watch.on) return;
  const bool taken = top->dsp_fsc_valid && top->dsp_fsc_ready;
  if (top->fsc_install_issue) watch.installs++;
  if (watch.taken < 0 && top->fsc_fq_count != 0) watch.taken = 0;
  if (top->fsc_install_issue && watch.taken >= 0 && watch.taken_at_install < 0) {
    watch.taken_at_install = watch.taken;
    watch.install_over_command = top->dsp_fsc_valid;
  }
  if (watch.taken >= 0 && watch.taken_at_install < 0 && taken) watch.taken++;
}

void tick() {
  drive_command();
  drive_dram();
  top->clk = 0;
  top->eval();
  watch_installs();
  bool command_taken = top->dsp_fsc_valid && top->dsp_fsc_ready;
  if (command_taken) seq_of_ctx[top->dsp_fsc_ctx] = top->dsp_fsc_seq;
  count_hits += (top->fsc_cnt_event >> 12) & 1;
  count_misses += (top->fsc_cnt_event >> 13) & 1;
  count_corrected += (top->fsc_cnt_event >> 20) & 1;
  count_uncorrected += (top->fsc_cnt_event >> 21) & 1;
  sample_answer();
  sample_dram();
  top->clk = 1;
  top->eval();
  if (command_taken) commands.pop_front();
  cycle++;
}

bool run_until(bool (*done)(), int limit, const char* what) {
  for (int i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  check(false, what, -1, 0, 1);
  return false;
}

bool all_idle() {
  if (!commands.empty()) return false;
  for (auto& flow : flows)
    if (flow.fsm != IDLE && flow.fsm != DONE) return false;
  return true;
}

// Random traffic over the flows in [first, last) with at most `active` locked at once
void traffic(int first, int last, int operations, int active, int syn_percent) {
  int started = 0;
  uint64_t start = cycle;
  while ((started < operations || !all_idle()) && cycle - start < (uint64_t)kMaxCycles) {
    int busy = 0;
    for (int i = first; i < last; i++)
      if (flows[i].fsm != IDLE) busy++;
    if (started < operations && busy < active && commands.size() < 4) {
      int pick = first + (int)(rng() % (last - first));
      if (flows[pick].fsm == IDLE) {
        send_lookup(flows[pick], (int)(rng() % 100) < syn_percent);
        started++;
      }
    }
    for (int i = first; i < last; i++) {
      Flow& flow = flows[i];
      if (flow.fsm == HOLD && cycle >= flow.hold_until && commands.size() < 6) retire_flow(flow);
      if ((flow.fsm == WAIT_LOOKUP || flow.fsm == WAIT_OUTCOME) && cycle - flow.since > (uint64_t)kWaitLimit) {
        check(false, "answer within the wait limit", flow.id, flow.fsm, 0);
        flow.fsm = IDLE;
      }
    }
    tick();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vkn_fsc_smoke_top;
  top->rst_n = 1;
  top->clk = 0;
  top->eval();
  top->rst_n = 0;
  top->cfg_bucket_base = kBucketBase;
  top->cfg_entry_base = kEntryBase;
  top->cfg_bucket_log2 = kBucketLog2;
  top->cfg_auto_insert = 1;
  top->cfg_table_init_start = 0;
  for (int i = 0; i < 5; i++) tick();
  top->rst_n = 1;
  for (int i = 0; i < 5; i++) tick();

  // Dirty the table, then initialize it
  for (int b = 0; b < (1 << kBucketLog2); b += 97) dram[kBucketBase + 64ull * b].b[4] = 0xff;
  std::printf("table initialization\n");
  top->cfg_table_init_start = 1;
  tick();
  top->cfg_table_init_start = 0;
  tick();
  run_until([] { return !top->flk_init_busy; }, 200000, "table initialization ends");
  int dirty_buckets = 0;
  for (int b = 0; b < (1 << kBucketLog2); b++) {
    auto found = dram.find(kBucketBase + 64ull * b);
    if (found == dram.end()) {
      dirty_buckets++;
      continue;
    }
    for (int i = 0; i < 64; i++)
      if (found->second.b[i]) dirty_buckets++;
  }
  check(dirty_buckets == 0, "every bucket line written with zeros", -1, dirty_buckets, 0);

  for (int i = 0; i < kFlows; i++) {
    Flow flow;
    make_flow(flow, i, spread_hash(i));
    flow.reply = i % 3 == 0;
    flows.push_back(flow);
  }

  std::printf("auto-insert of %d flows\n", kFlows);
  traffic(0, kFlows, kFlows * 2, 8, 100);
  std::printf("  %d passed, %d failed so far\n", passed, failed);

  std::printf("random lookups and retires with evictions\n");
  traffic(0, kFlows, 4000, 12, 30);
  std::printf("  %d passed, %d failed so far\n", passed, failed);

  // Nine flows of one bucket: the ninth auto-insert finds it full
  std::printf("full bucket\n");
  for (int i = 0; i < 9; i++) {
    Flow flow;
    make_flow(flow, kFlows + i, 0x805ull | ((uint64_t)(i + 1) << 12) | ((uint64_t)(i + 7) << 41));
    flows.push_back(flow);
  }
  for (int i = 0; i < 9; i++) {
    Flow& flow = flows[kFlows + i];
    flow.expect_lookup = i == 8 ? TABLE_FULL : -1;
    send_lookup(flow, true);
    for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
    check(flow.fsm == HOLD, "full-bucket lookup answered", flow.id, flow.fsm, HOLD);
    send_retire(flow, DISCARD, flow.state, true);
    flow.fsm = IDLE;
    run_until(all_idle, 20000, "full-bucket retire taken");
  }

  // A bucket read error ends only that lookup
  std::printf("bucket read error\n");
  {
    Flow flow;
    make_flow(flow, 120, spread_hash(120) | 0x1ull);
    flows.resize(121);
    flows[120] = flow;
    uint64_t bucket = flow.hash & ((1ull << kBucketLog2) - 1);
    read_errors[kBucketBase + 64 * bucket] = 1;
    flows[120].expect_lookup = LOOKUP_ERROR;
    send_lookup(flows[120], false);
    for (int i = 0; i < kWaitLimit && flows[120].fsm == WAIT_LOOKUP; i++) tick();
    check(flows[120].fsm == HOLD, "errored lookup answered", 120, flows[120].fsm, HOLD);
    send_retire(flows[120], DISCARD, flows[120].state, true);
    flows[120].fsm = IDLE;
    run_until(all_idle, 20000, "errored lookup retire taken");
  }

  // Four flows alone in set 9 stay cached, so errors planted in its data rows are seen
  std::printf("data array errors\n");
  {
    KnRamBackdoor data(top->contextp(), "TOP.kn_fsc_smoke_top.u_fsc.u_data");
    const int first = 121;
    flows.resize(first + 4);
    for (int i = 0; i < 4; i++) {
      make_flow(flows[first + i], first + i, 9ull | ((uint64_t)(first + i) << 9) | ((uint64_t)(first + i) << 41));
    }
    for (int round = 0; round < 2; round++) {
      for (int i = 0; i < 4; i++) {
        Flow& flow = flows[first + i];
        send_lookup(flow, true);
        for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
        uint8_t state[16];
        for (int b = 0; b < 16; b++) state[b] = (uint8_t)rng();
        send_retire(flow, WRITE, state, true);
        std::memcpy(flow.state, state, 16);
        flow.fsm = IDLE;
        run_until(all_idle, 20000, "set 9 retire taken");
      }
    }
    for (int i = 0; i < 100; i++) tick();
    int corrected_before = count_corrected;
    bool clean_bit[8];
    for (int way = 0; way < 8; way++) clean_bit[way] = data.get(9 * 8 + way, 3);
    for (int way = 0; way < 8; way++) data.flip(9 * 8 + way, 3);
    log_seen.clear();
    std::vector<uint32_t> lookup_seqs;
    for (int i = 0; i < 4; i++) {
      Flow& flow = flows[first + i];
      send_lookup(flow, false);
      lookup_seqs.push_back(commands.back().seq);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      send_retire(flow, DISCARD, flow.state, true);
      flow.fsm = IDLE;
      run_until(all_idle, 20000, "corrected lookup retire taken");
    }
    for (int i = 0; i < 20; i++) tick();
    check(count_corrected - corrected_before == 4, "single-bit data errors counted", -1,
          count_corrected - corrected_before, 4);

    // Each corrected answer is logged with its line and the sequence number of its lookup
    std::printf("log entries of corrected answers\n");
    check(log_seen.size() == 4, "one log entry for each corrected answer", -1, (int)log_seen.size(), 4);
    for (size_t i = 0; i < log_seen.size() && i < lookup_seqs.size(); i++) {
      check(log_seen[i].code == 0 && log_seen[i].addr / 8 == 9, "corrected data row logged with its line", -1,
            (int)log_seen[i].addr, 9 * 8);
      check(log_seen[i].seq == lookup_seqs[i], "log entry carries the lookup's sequence number", -1,
            (int)log_seen[i].seq, (int)lookup_seqs[i]);
    }

    // Check that the four rows read were rewritten clean and the four unused ways were not touched
    std::printf("ECC rewrite of corrected rows\n");
    int restored = 0;
    for (int way = 0; way < 8; way++) restored += data.get(9 * 8 + way, 3) == clean_bit[way];
    check(restored == 4, "corrected data rows rewritten", -1, restored, 4);

    // Correct a tag row and check that it is rewritten
    KnRamBackdoor tags(top->contextp(), "TOP.kn_fsc_smoke_top.u_fsc.u_tags");
    const bool clean_tag = tags.get(9, 0);
    tags.flip(9, 0);
    corrected_before = count_corrected;
    {
      Flow& flow = flows[first];
      send_lookup(flow, false);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      send_retire(flow, DISCARD, flow.state, true);
      flow.fsm = IDLE;
      run_until(all_idle, 20000, "corrected tag retire taken");
    }
    for (int i = 0; i < 20; i++) tick();
    check(count_corrected - corrected_before == 1, "single-bit tag error counted", -1,
          count_corrected - corrected_before, 1);
    check(tags.get(9, 0) == clean_tag, "corrected tag row rewritten", -1, tags.get(9, 0), clean_tag);

    // Write a line whose corrected copy may still be queued, then read it back clean
    std::printf("ECC rewrite cancelled by a retire write\n");
    for (int way = 0; way < 8; way++) clean_bit[way] = data.get(9 * 8 + way, 5);
    for (int way = 0; way < 8; way++) data.flip(9 * 8 + way, 5);
    corrected_before = count_corrected;
    {
      Flow& flow = flows[first + 2];
      send_lookup(flow, false);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      uint8_t state[16];
      for (int b = 0; b < 16; b++) state[b] = (uint8_t)rng();
      send_retire(flow, WRITE, state, true);
      std::memcpy(flow.state, state, 16);
      flow.fsm = IDLE;
      run_until(all_idle, 20000, "write after corrected lookup taken");
      send_lookup(flow, false);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      send_retire(flow, DISCARD, flow.state, true);
      flow.fsm = IDLE;
      run_until(all_idle, 20000, "lookup after write retired");
    }
    for (int i = 0; i < 20; i++) tick();
    check(count_corrected - corrected_before == 1, "written line reads back without a correction", -1,
          count_corrected - corrected_before, 1);

    // Clear the planted errors that no lookup read
    for (int way = 0; way < 8; way++) {
      if (data.get(9 * 8 + way, 5) != clean_bit[way]) data.flip(9 * 8 + way, 5);
    }

    // Two bits in the state words poison the flow until a relearn
    int uncorrected_before = count_uncorrected;
    for (int way = 0; way < 8; way++) {
      data.flip(9 * 8 + way, 7 * 72 + 1);
      data.flip(9 * 8 + way, 7 * 72 + 2);
    }
    Flow& flow = flows[first];
    flow.expect_lookup = POISONED;
    send_lookup(flow, false);
    for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
    uint8_t state[16];
    for (int b = 0; b < 16; b++) state[b] = (uint8_t)(b + 1);
    send_retire(flow, RELEARN, state, true);
    std::memcpy(flow.state, state, 16);
    flow.fsm = IDLE;
    run_until(all_idle, 20000, "relearn retire taken");
    flow.expect_lookup = -1;
    send_lookup(flow, false);
    for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
    send_retire(flow, DISCARD, flow.state, true);
    flow.fsm = IDLE;
    run_until(all_idle, 20000, "lookup after relearn retired");
    for (int i = 0; i < 20; i++) tick();
    check(count_uncorrected - uncorrected_before == 1, "double-bit data error counted", -1,
          count_uncorrected - uncorrected_before, 1);
  }

  // Partner commands: never auto-inserted, and every retire is answered with an outcome
  std::printf("partner commands\n");
  {
    flows.resize(128);
    for (int id = 125; id < 128; id++) make_flow(flows[id], id, spread_hash(id) | (5ull << 2));
    Flow& partner = flows[125];
    partner.partner = true;
    partner.reply = true;
    const int outcomes_before = passed;
    auto lookup = [](Flow& flow, bool syn, int expected) {
      flow.expect_lookup = expected;
      send_lookup(flow, syn);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      check(flow.fsm == HOLD, "partner lookup answered", flow.id, flow.fsm, HOLD);
      flow.expect_lookup = -1;
    };
    auto retire = [](Flow& flow, int disp, int expected, bool exists_after) {
      uint8_t state[16];
      for (int b = 0; b < 16; b++) state[b] = (uint8_t)rng();
      send_retire(flow, disp, state, true);
      const bool writes = disp == WRITE || disp == INSERT;
      flow.pending_exists = exists_after;
      flow.pending_reply = writes ? flow.reply : flow.stored_reply;
      std::memcpy(flow.pending_state, writes ? state : flow.state, 16);
      flow.expect_outcome = expected;
      flow.then_unlock = false;
      flow.fsm = WAIT_OUTCOME;
      flow.since = cycle;
      run_until(all_idle, kWaitLimit, "partner retire outcome");
    };
    lookup(partner, true, NOT_FOUND);
    retire(partner, INSERT, HIT, true);
    lookup(partner, true, HIT);
    retire(partner, WRITE, HIT, true);
    lookup(partner, false, HIT);
    retire(partner, DISCARD, HIT, true);
    lookup(partner, false, HIT);
    retire(partner, DELETE, NOT_FOUND, false);
    lookup(partner, true, NOT_FOUND);
    retire(partner, DISCARD, NOT_FOUND, false);

    // A packet's retire that frees the lock still has no outcome
    Flow& packet = flows[126];
    lookup(packet, true, NEW);
    uint8_t state[16] = {1, 2, 3};
    send_retire(packet, WRITE, state, true);
    std::memcpy(packet.state, state, 16);
    packet.fsm = IDLE;
    run_until(all_idle, kWaitLimit, "packet retire taken");
    for (int i = 0; i < 200; i++) tick();
    std::printf("  %d checks passed in the partner commands\n", passed - outcomes_before);
  }

  // Installs beside a steady stream of commands. Discard retires of a cached flow keep a command
  // offered in every cycle, so no install finds an idle cycle.
  std::printf("installs beside a steady command stream\n");
  {
    flows.resize(141);
    for (int id = 128; id < 141; id++) {
      const uint64_t set = id < 132 ? 20 : 21;
      make_flow(flows[id], id, set | ((uint64_t)id << 9) | (((uint64_t)id * 2654435761ull & 0x7fffff) << 41));
    }
    auto lookup = [](Flow& flow, bool syn) {
      send_lookup(flow, syn);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      check(flow.fsm == HOLD, "install case lookup answered", flow.id, flow.fsm, HOLD);
    };
    auto write = [](Flow& flow) {
      uint8_t state[16];
      for (int b = 0; b < 16; b++) state[b] = (uint8_t)rng();
      send_retire(flow, WRITE, state, true);
      std::memcpy(flow.state, state, 16);
      flow.stored_reply = flow.reply;
      flow.fsm = IDLE;
    };
    auto settle = [] {
      run_until(all_idle, kWaitLimit, "install case commands taken");
      for (int i = 0; i < 300; i++) tick();
    };
    auto filler = [] {
      while (commands.size() < 4) send_retire(flows[128], DISCARD, flows[128].state, true);
    };
    lookup(flows[128], true);
    write(flows[128]);
    settle();

    // A new flow's line waits in the queue for exactly 127 commands, then takes a command's slot
    watch = InstallWatch();
    watch.on = true;
    send_lookup(flows[129], true);
    for (int i = 0; i < 3000 && watch.taken_at_install < 0; i++) {
      filler();
      tick();
    }
    watch.on = false;
    check(watch.taken_at_install == 127, "commands taken while the queue head waits for its install", 129,
          watch.taken_at_install, 127);
    check(watch.install_over_command, "the overdue install takes an offered command's slot", 129,
          watch.install_over_command, 1);
    for (int i = 0; i < 300; i++) tick();
    check(flows[129].fsm == HOLD, "new flow answered before its install", 129, flows[129].fsm, HOLD);
    write(flows[129]);
    settle();
    lookup(flows[129], false);
    write(flows[129]);
    settle();

    // A retire that finds its line in the queue installs it with no issue cycle of its own, over
    // an empty way, then over a dirty victim in a set of eight written flows
    for (int id = 132; id < 140; id++) {
      lookup(flows[id], true);
      write(flows[id]);
      settle();
    }
    for (int id : {130, 140}) {
      watch = InstallWatch();
      watch.on = true;
      send_lookup(flows[id], true);
      int after = -1;
      for (int i = 0; i < 3000 && after < 60; i++) {
        if (after < 0 && flows[id].fsm == HOLD) {
          filler();
          write(flows[id]);
          after = 0;
        }
        filler();
        tick();
        if (after >= 0) after++;
      }

      // The deferred write over a dirty victim holds the stream for a cycle once it has waited
      // 15 cycles, so the queue is empty before the stream ends
      check(top->fsc_fq_count == 0, "fetch queue empty after the retire's install", id, top->fsc_fq_count, 0);
      settle();
      watch.on = false;
      check(watch.taken >= 0, "the line entered the fetch queue", id, watch.taken, 0);
      check(watch.installs == 0, "no install issued for a line that its retire installs", id, watch.installs, 0);
    }

    // Every flow of both sets reads back its newest state, from the cache or from DRAM
    for (int id = 128; id < 141; id++) {
      if (id == 131) continue;
      lookup(flows[id], false);
      write(flows[id]);
      settle();
    }
    std::printf("  %d passed, %d failed so far\n", passed, failed);
  }

  // Two dirty lines of one set whose tag words are uncorrectable are both written poisoned
  std::printf("two dirty lines with uncorrectable tag words in one row\n");
  {
    KnRamBackdoor tags(top->contextp(), "TOP.kn_fsc_smoke_top.u_fsc.u_tags");
    const int set = 25;
    const int way_bits = 72;
    flows.resize(144);
    for (int id = 141; id < 144; id++) {
      make_flow(flows[id], id, set | ((uint64_t)id << 9) | (((uint64_t)id * 2654435761ull & 0x7fffff) << 41));
      Flow& flow = flows[id];
      send_lookup(flow, true);
      for (int wait = 0; wait < kWaitLimit && flow.fsm == WAIT_LOOKUP; wait++) tick();
      uint8_t state[16];
      for (int b = 0; b < 16; b++) state[b] = (uint8_t)rng();
      send_retire(flow, WRITE, state, true);
      std::memcpy(flow.state, state, 16);
      flow.stored_reply = flow.reply;
      flow.fsm = IDLE;
      run_until(all_idle, kWaitLimit, "poisoned-tag flow written");
      for (int i = 0; i < 100; i++) tick();
    }

    // The set was empty, so the three lines sit in ways 0, 1 and 2. Break the tag words of
    // ways 0 and 1 with two flipped bits each, then look up the flow in way 2.
    for (int way = 0; way < 2; way++) {
      tags.flip(set, way * way_bits);
      tags.flip(set, way * way_bits + 1);
    }
    poison_writes.clear();
    const int uncorrected_before = count_uncorrected;
    Flow& survivor = flows[143];
    send_lookup(survivor, false);
    for (int wait = 0; wait < kWaitLimit && survivor.fsm == WAIT_LOOKUP; wait++) tick();
    check(survivor.fsm == HOLD, "lookup behind two poison writes answered", 143, survivor.fsm, HOLD);
    send_retire(survivor, DISCARD, survivor.state, true);
    survivor.fsm = IDLE;
    run_until(all_idle, kWaitLimit, "lookup behind two poison writes retired");
    for (int i = 0; i < 2000; i++) tick();
    check(count_uncorrected - uncorrected_before == 1, "uncorrectable tag row counted once", set,
          count_uncorrected - uncorrected_before, 1);
    check(poison_writes.size() == 2, "a poison write for each dirty line of the row", set, (int)poison_writes.size(), 2);
    for (size_t i = 0; i < poison_writes.size() && i < 2; i++) {
      check(poison_writes[i].id == 141 + (int)i, "poison writes in way order", set, poison_writes[i].id, 141 + (int)i);
      check((poison_writes[i].hw >> 1) & 1, "poison write carries the poison bit", poison_writes[i].id,
            poison_writes[i].hw, 3);
    }
    std::printf("  %d passed, %d failed so far\n", passed, failed);
  }

  // Every lookup misses and reads a bucket and an entry at 300 ns
  std::printf("all-miss rate at %llu cycles of DRAM latency\n", (unsigned long long)kFixedLatency);
  {
    const int count = 2000;
    const int first_id = 1000;
    for (int i = 0; i < count; i++) {
      Flow flow;
      int id = first_id + i;
      uint64_t set = 16 + i % 496;
      make_flow(flow, id, set | ((uint64_t)(id * 8 + 5) << 9) | (((uint64_t)id * 2654435761ull & 0x7fffff) << 41));
      for (int b = 0; b < 16; b++) flow.state[b] = (uint8_t)rng();
      uint64_t bucket = flow.hash & ((1ull << kBucketLog2) - 1);
      Line& bucket_line = dram[kBucketBase + 64 * bucket];
      int slot = 0;
      while (slot < 8 && (bucket_line.b[slot * 8 + 4] & 1)) slot++;
      if (slot == 8) {
        check(false, "storm flow placed", id, 8, 0);
        continue;
      }
      uint32_t sig = (uint32_t)(flow.hash >> 32);
      std::memcpy(bucket_line.b + slot * 8, &sig, 4);
      bucket_line.b[slot * 8 + 4] = 1;
      Line entry_line = {};
      std::memcpy(entry_line.b, flow.key, 40);
      flow.reply = i % 2 == 1;
      flow.entry = (uint32_t)(bucket * 8 + slot);
      entry_line.b[40] = flow.reply ? 0x21 : 0x01;
      std::memcpy(entry_line.b + 48, flow.state, 16);
      dram[kEntryBase + 64 * (bucket * 8 + slot)] = entry_line;
      storm_flows.push_back(flow);
    }
    storm_pool.assign(200, {false, 0});
    storm = true;
    fixed_dram = true;
    int next = 0;
    uint64_t start = cycle;
    while (storm_answers < (int)storm_flows.size() && cycle - start < 400000) {
      if (commands.size() < 2 && next < (int)storm_flows.size()) {
        for (int ctx = 0; ctx < (int)storm_pool.size(); ctx++) {
          if (!storm_pool[ctx].busy) {
            storm_pool[ctx] = {true, next};
            Flow& flow = storm_flows[next++];
            Command command = {};
            command.op = 0;
            command.ctx = ctx;
            command.hash = flow.hash;
            std::memcpy(command.key, flow.key, 40);
            commands.push_back(command);
            break;
          }
        }
      }
      tick();
      if ((cycle - start) % 50000 == 0) {
        std::printf("  cycle %llu: %d answered, %zu commands waiting, %zu reads out\n",
                    (unsigned long long)(cycle - start), storm_answers, commands.size(), reads.size());
      }
    }
    uint64_t spent = cycle - start;
    double rate = storm_answers * 575.0 / (double)spent;
    std::printf("  %d lookups in %llu cycles, %.1f Mpps at 575 MHz\n", storm_answers, (unsigned long long)spent,
                rate);
    check(storm_answers == (int)storm_flows.size(), "every storm lookup answered", -1, storm_answers,
          (int)storm_flows.size());
    check(rate >= 75.0, "all-miss rate of at least 75 Mpps", -1, (int)rate, 75);
    for (int i = 0; i < 2000; i++) tick();
    storm = false;
    fixed_dram = false;
  }

  for (int i = 0; i < 2000; i++) tick();
  std::printf("counters: %d hits, %d misses, %d corrected, %d uncorrected, %d miss requests checked\n", count_hits,
              count_misses, count_corrected, count_uncorrected, misses_seen);
  check(misses_seen > 2000, "miss requests checked for their sequence numbers", -1, misses_seen, 2000);
  check(count_hits > 0 && count_misses > 0, "hits and misses counted", -1, count_hits, count_misses);
  kn_coverage_write(top->contextp());
  delete top;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
