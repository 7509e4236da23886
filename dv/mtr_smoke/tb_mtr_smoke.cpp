// kn_mtr smoke test
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_mtr.h"
#include "kn_coverage.h"
#include "kn_mtr_rows.h"
#include "verilated.h"

static const uint64_t WATCHDOG = 3000000;
static const int METERS = 16384;
static const int WORD_BITS = 72;
static const int GREEN = 0, YELLOW = 1, RED = 2;

static int passed = 0, failed = 0;

static void check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed < 40) printf("FAIL: %s\n", what.c_str());
  }
}

// srTCM reference, written from the meter rules of the specification
struct Meter {
  uint64_t cir = 0, cbs = 0, ebs = 0;
  bool aware = false;
  bool lost = false;
  uint64_t tc = 0, te = 0, last = 0;

  void configure(uint64_t rate, uint64_t committed, uint64_t excess, bool color_aware) {
    cir = rate;
    cbs = committed;
    ebs = excess;
    aware = color_aware;
    lost = false;
    tc = cbs << 16;
    te = ebs << 16;
    last = 0;
  }

  int apply(uint64_t t, uint64_t bytes, int pre) {
    if (t > last) {
      uint64_t dt = std::min<uint64_t>(t - last, 0xFFFFFFFFull);
      unsigned __int128 a = (unsigned __int128)dt * cir;
      unsigned __int128 sum = tc + a;
      unsigned __int128 cap_c = (unsigned __int128)cbs << 16;
      unsigned __int128 new_tc = std::min(sum, cap_c);
      unsigned __int128 over = te + (sum - new_tc);
      unsigned __int128 cap_e = (unsigned __int128)ebs << 16;
      tc = (uint64_t)new_tc;
      te = (uint64_t)std::min(over, cap_e);
      last = t;
    }
    if (lost) return RED;
    uint64_t need = bytes << 16;
    if (pre == 3) pre = RED;
    bool may_green = !aware || pre == GREEN;
    bool may_yellow = !aware || pre == GREEN || pre == YELLOW;
    if (may_green && tc >= need) {
      tc -= need;
      return GREEN;
    }
    if (may_yellow && te >= need) {
      te -= need;
      return YELLOW;
    }
    return RED;
  }
};

struct Expect {
  bool csr;
  bool known;
  unsigned thread;
  int color;
  uint64_t tc, te, last;
  std::string what;
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), random_(7) {
    context_->randReset(2);
    context_->randSeed(2697);
    top_.reset(new Vkn_mtr(context_.get()));
    rows_.reset(new KnMeterRows(context_.get(), "TOP.kn_mtr"));
  }

  ~Bench() {
    top_->final();
    kn_coverage_write(context_.get());
  }

  // One clock, taking the handshakes that the inputs offer
  void tick() {
    top_->clk = 0;
    top_->eval();
    cl_taken_ = top_->cl_mtr_valid && top_->cl_mtr_ready;
    csr_taken_ = top_->csr_mtr_valid && top_->csr_mtr_ready;
    if (cl_taken_) accept_request();
    if (csr_taken_) accept_command();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > WATCHDOG) {
      printf("FAIL: watchdog at cycle %llu\n", (unsigned long long)cycle_);
      printf("%d passed, %d failed\n", passed, failed + 1);
      exit(1);
    }
    collect();
    if (cl_taken_) top_->cl_mtr_valid = 0;
    if (csr_taken_) top_->csr_mtr_valid = 0;
    top_->mtr_init_start = 0;
  }

  void reset() {
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->cl_mtr_valid = 0;
    top_->csr_mtr_valid = 0;
    top_->mtr_init_start = 0;
    for (int i = 0; i < 4; i++) {
      top_->clk = 0;
      top_->eval();
      check(!top_->cl_mtr_ready && !top_->csr_mtr_ready, "ready low in reset");
      top_->clk = 1;
      top_->eval();
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    expected_.clear();
    issue_cycle_.clear();
  }

  // Offer a read in the first cycle after reset, which must be taken in the second
  void first_cycle_read(unsigned index) {
    top_->clk = 0;
    top_->eval();
    check(!top_->cl_mtr_ready && !top_->csr_mtr_ready, "ready low in the first cycle after reset");
    blind = true;
    offer_command(false, index, 0, 0, 0, false);
    tick();
    check(top_->csr_mtr_valid, "nothing taken in the first cycle after reset");
    tick();
    check(!top_->csr_mtr_valid, "command taken in the second cycle after reset");
    drain();
    blind = false;
  }

  // Request and command drivers
  void offer_request(unsigned thread, unsigned index, unsigned bytes, int pre, uint64_t ts) {
    top_->cl_mtr_valid = 1;
    top_->cl_mtr_thread = thread;
    top_->cl_mtr_ctx = sequence_ & 255;
    top_->cl_mtr_seq = sequence_++ & 511;
    top_->cl_mtr_call = 0;
    top_->cl_mtr_reissue = 0;
    top_->cl_mtr_index = index;
    top_->cl_mtr_bytes = bytes;
    top_->cl_mtr_color = pre;
    top_->cl_mtr_ts = ts;
  }

  void offer_command(bool write, unsigned index, uint64_t cir, uint64_t cbs, uint64_t ebs, bool aware) {
    top_->csr_mtr_valid = 1;
    top_->csr_mtr_write = write;
    top_->csr_mtr_index = index;
    top_->csr_mtr_cir = cir;
    top_->csr_mtr_cbs = cbs;
    top_->csr_mtr_ebs = ebs;
    top_->csr_mtr_aware = aware;
  }

  void wait_request_taken() {
    while (top_->cl_mtr_valid) tick();
  }

  void command(bool write, unsigned index, uint64_t cir = 0, uint64_t cbs = 0, uint64_t ebs = 0,
               bool aware = false) {
    offer_command(write, index, cir, cbs, ebs, aware);
    while (top_->csr_mtr_valid) tick();
    drain();
  }

  void configure(unsigned index, uint64_t cir, uint64_t cbs, uint64_t ebs, bool aware) {
    command(true, index, cir, cbs, ebs, aware);
  }

  void drain() {
    for (int i = 0; i < 40 && !expected_.empty(); i++) tick();
    check(expected_.empty(), "every operation answered");
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void run_init() {
    top_->mtr_init_start = 1;
    tick();
    uint64_t start = cycle_;
    bool blocked = true;
    while (top_->mtr_init_busy) {
      top_->clk = 0;
      top_->eval();
      blocked = blocked && !top_->cl_mtr_ready && !top_->csr_mtr_ready;
      tick();
    }
    for (auto& entry : model_) entry.second.configure(0, 0, 0, false);
    printf("  table initialization took %llu cycles\n", (unsigned long long)(cycle_ - start));
    check(blocked, "ports blocked during initialization");
    check(cycle_ - start >= 2 * METERS, "initialization writes every row");
  }

  Meter& meter(unsigned index) { return model_[index]; }
  KnMeterRows& rows() { return *rows_; }
  Vkn_mtr& top() { return *top_; }
  std::mt19937_64& random() { return random_; }
  uint64_t cycle() const { return cycle_; }

  bool blind = false;
  uint64_t colors[4] = {0, 0, 0, 0};
  uint64_t ops_counted = 0, corrected_counted = 0, uncorrected_counted = 0;
  uint64_t corrected_logged = 0, uncorrected_logged = 0;
  int last_error_row = -1;
  uint64_t latency_sum = 0, latency_count = 0;
  unsigned latency_max = 0;

 private:
  void accept_request() {
    Meter& m = model_[top_->cl_mtr_index];
    Expect e{};
    e.csr = false;
    e.thread = top_->cl_mtr_thread;
    e.color = m.apply(top_->cl_mtr_ts, top_->cl_mtr_bytes, top_->cl_mtr_color);
    e.known = !blind;
    e.what = "meter " + std::to_string(top_->cl_mtr_index) + " at cycle " + std::to_string(cycle_);
    expected_.push_back(e);
    issue_cycle_.push_back(cycle_);
  }

  void accept_command() {
    Meter& m = model_[top_->csr_mtr_index];
    if (top_->csr_mtr_write) {
      m.configure(top_->csr_mtr_cir, top_->csr_mtr_cbs, top_->csr_mtr_ebs, top_->csr_mtr_aware);
    }
    Expect e{};
    e.csr = true;
    e.tc = m.tc;
    e.te = m.te;
    e.last = m.last;
    e.known = !blind;
    e.what = "command on meter " + std::to_string(top_->csr_mtr_index);
    expected_.push_back(e);
    issue_cycle_.push_back(cycle_);
  }

  void collect() {
    ops_counted += top_->mtr_cnt_ops;
    corrected_counted += top_->mtr_cnt_corrected;
    uncorrected_counted += top_->mtr_cnt_uncorrected;
    if (top_->mtr_err_valid) {
      if (top_->mtr_err_code == 1) uncorrected_logged++;
      else corrected_logged++;
      last_error_row = top_->mtr_err_row;
    }
    if (!top_->mtr_cl_valid && !top_->mtr_csr_rvalid) return;
    check(!(top_->mtr_cl_valid && top_->mtr_csr_rvalid), "one answer per cycle");
    if (expected_.empty()) {
      check(false, "answer without a request");
      return;
    }
    Expect e = expected_.front();
    expected_.pop_front();
    unsigned latency = cycle_ - issue_cycle_.front();
    issue_cycle_.pop_front();
    latency_sum += latency;
    latency_count++;
    latency_max = std::max(latency_max, latency);
    if (e.csr) {
      bool ok = top_->mtr_csr_rvalid && (!e.known || (top_->mtr_csr_tc == e.tc &&
                                                       top_->mtr_csr_te == e.te &&
                                                       top_->mtr_csr_last == e.last));
      if (!ok && failed < 40) {
        printf("  %s: tc %llu te %llu last %llu, expected %llu %llu %llu\n", e.what.c_str(),
               (unsigned long long)top_->mtr_csr_tc, (unsigned long long)top_->mtr_csr_te,
               (unsigned long long)top_->mtr_csr_last, (unsigned long long)e.tc,
               (unsigned long long)e.te, (unsigned long long)e.last);
      }
      check(ok, e.what);
    } else {
      if (e.known) colors[std::min<int>(top_->mtr_cl_color, 3)]++;
      bool ok = top_->mtr_cl_valid && top_->mtr_cl_thread == e.thread &&
                (!e.known || top_->mtr_cl_color == e.color);
      if (!ok && failed < 40) {
        printf("  %s: thread %u color %u, expected thread %u color %d\n", e.what.c_str(),
               top_->mtr_cl_thread, top_->mtr_cl_color, e.thread, e.color);
      }
      check(ok, e.what);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_mtr> top_;
  std::unique_ptr<KnMeterRows> rows_;
  unsigned sequence_ = 0;
  std::mt19937_64 random_;
  std::map<unsigned, Meter> model_;
  std::deque<Expect> expected_;
  std::deque<uint64_t> issue_cycle_;
  uint64_t cycle_ = 0;
  bool cl_taken_ = false, csr_taken_ = false;
};

// Rate and burst choices that make all three colors common at the request spacing used here
static void random_config(std::mt19937_64& random, uint64_t& cir, uint64_t& cbs, uint64_t& ebs) {
  switch (random() % 4) {
    case 0:
      cir = random() % 4096;
      break;
    case 1:
      cir = 8192 + random() % 65536;
      break;
    case 2:
      cir = random() % (1u << 24);
      break;
    default:
      cir = 0;
      break;
  }
  cbs = 64 + random() % 6000;
  ebs = random() % 9000;
  if (random() % 8 == 0) cbs = (1u << 24) - 1 - random() % 16;
  if (random() % 8 == 0) ebs = (1u << 24) - 1 - random() % 16;
}

// Send requests to a set of meters with the given gaps between offers
static void traffic(Bench& tb, const std::vector<unsigned>& meters, int count, int max_gap,
                    uint64_t& now, int old_percent) {
  auto& random = tb.random();
  for (int i = 0; i < count; i++) {
    unsigned index = meters[random() % meters.size()];
    now += random() % 3000;
    if (random() % 64 == 0) now += 1ull << (28 + random() % 10);
    uint64_t ts = now;
    if ((int)(random() % 100) < old_percent && now > 5000) ts = now - random() % 5000;
    unsigned bytes = 40 + random() % 1500;
    if (random() % 32 == 0) bytes = random() % 65536;
    if (random() % 32 == 0) bytes = 0;
    tb.offer_request(random() % 64, index, bytes, random() % 4, ts);
    tb.wait_request_taken();
    int gap = max_gap ? random() % (max_gap + 1) : 0;
    tb.idle(gap);
  }
  tb.drain();
}

static void read_back(Bench& tb, const std::vector<unsigned>& meters) {
  for (unsigned index : meters) tb.command(false, index);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  auto& random = tb.random();
  printf("kn_mtr smoke test\n");

  // Reset and reading a meter that was never written
  printf("  reset and unconfigured read\n");
  tb.reset();
  tb.first_cycle_read(77);

  // Table initialization
  printf("  table initialization\n");
  tb.run_init();
  std::vector<unsigned> probe = {0, 1, 5000, METERS - 1};
  read_back(tb, probe);

  // Configuration and read-back
  printf("  configuration\n");
  std::vector<unsigned> wide;
  for (int i = 0; i < 48; i++) wide.push_back(random() % METERS);
  std::vector<unsigned> narrow = {9, 10, 11};
  std::vector<unsigned> all = wide;
  all.insert(all.end(), narrow.begin(), narrow.end());
  for (unsigned index : all) {
    uint64_t cir, cbs, ebs;
    random_config(random, cir, cbs, ebs);
    tb.configure(index, cir, cbs, ebs, random() % 2);
  }
  read_back(tb, all);

  // Random traffic, spread and concentrated, with every gap from back-to-back up
  printf("  random traffic\n");
  uint64_t now = 1000;
  traffic(tb, wide, 3000, 6, now, 5);
  for (int gap = 0; gap <= 14; gap++) traffic(tb, narrow, 300, gap, now, 10);
  tb.configure(12345, 50000, 3000, 6000, false);
  traffic(tb, {12345}, 2000, 0, now, 10);
  traffic(tb, {12345}, 1000, 3, now, 10);
  read_back(tb, all);
  read_back(tb, {12345});

  // Commands in the middle of traffic on the same meter
  printf("  commands between requests\n");
  for (int round = 0; round < 200; round++) {
    unsigned index = narrow[random() % narrow.size()];
    now += random() % 2000;
    tb.offer_request(random() % 64, index, 64 + random() % 1400, random() % 4, now);
    tb.wait_request_taken();
    if (random() % 3 == 0) {
      uint64_t cir, cbs, ebs;
      random_config(random, cir, cbs, ebs);
      tb.offer_command(random() % 2, index, cir, cbs, ebs, random() % 2);
      while (tb.top().csr_mtr_valid) tb.tick();
    }
  }
  tb.drain();
  read_back(tb, narrow);

  // Issue rate and latency under back-to-back requests
  printf("  issue rate\n");
  uint64_t start = tb.cycle();
  uint64_t taken_before = tb.ops_counted;
  int offered = 0;
  tb.latency_sum = tb.latency_count = 0;
  tb.latency_max = 0;
  for (int i = 0; i < 4000; i++) {
    now += 10;
    tb.offer_request(i % 64, wide[i % wide.size()], 64, 0, now);
    tb.wait_request_taken();
    offered++;
  }
  uint64_t span = tb.cycle() - start;
  tb.drain();
  double rate = (double)offered / span;
  double mean_latency = (double)tb.latency_sum / tb.latency_count;
  printf("  issue rate %.3f operations per cycle, latency mean %.2f max %u cycles\n", rate,
         mean_latency, tb.latency_max);
  check(rate > 0.49, "one operation every two cycles");
  check(mean_latency < 16, "mean latency below 16 cycles");
  check(tb.ops_counted - taken_before == (uint64_t)offered, "METER_OPS counts every request");

  // Correctable errors in each codeword
  printf("  corrected errors\n");
  for (int word = 0; word < 4; word++) {
    unsigned index = wide[word];
    uint64_t before = tb.corrected_counted;
    tb.rows().flip(index, word * WORD_BITS + random() % WORD_BITS);
    now += 500;
    tb.offer_request(1, index, 100, 0, now);
    tb.wait_request_taken();
    tb.drain();
    check(tb.corrected_counted == before + 1, "correctable error counted");
    check(tb.last_error_row == (int)index, "correctable error row logged");
    before = tb.corrected_counted;
    tb.command(false, index);
    check(tb.corrected_counted == before, "corrected row was rewritten");
  }

  // Uncorrectable state error restarts the meter with full buckets at the request's time
  printf("  uncorrectable state\n");
  for (int word = 2; word < 4; word++) {
    unsigned index = wide[8 + word];
    uint64_t before = tb.uncorrected_counted;
    tb.rows().flip(index, word * WORD_BITS + 3);
    tb.rows().flip(index, word * WORD_BITS + 40);
    now += 700;
    Meter& m = tb.meter(index);
    m.tc = m.cbs << 16;
    m.te = m.ebs << 16;
    m.last = now;
    tb.offer_request(2, index, 300, 0, now);
    tb.wait_request_taken();
    tb.drain();
    check(tb.uncorrected_counted == before + 1, "uncorrectable state error counted");
    read_back(tb, {index});
  }

  // Uncorrectable configuration error turns the meter red until it is configured again
  printf("  uncorrectable configuration\n");
  for (int word = 0; word < 2; word++) {
    unsigned index = wide[12 + word];
    uint64_t before = tb.uncorrected_logged;
    tb.rows().flip(index, word * WORD_BITS + 5);
    tb.rows().flip(index, word * WORD_BITS + 6);
    Meter& m = tb.meter(index);
    now += 900;
    m.configure(0, 0, 0, false);
    m.lost = true;
    m.last = now;
    for (int i = 0; i < 4; i++) {
      tb.offer_request(3, index, 1 + i, 0, now + i);
      tb.wait_request_taken();
    }
    tb.drain();
    check(tb.uncorrected_logged == before + 1, "uncorrectable configuration error logged");
    read_back(tb, {index});
    tb.configure(index, 8192, 3000, 3000, false);
    traffic(tb, {index}, 20, 2, now, 0);
  }

  // Reset in the middle of traffic, then a request in the first cycles after it
  printf("  reset under traffic\n");
  for (int i = 0; i < 9; i++) {
    now += 100;
    tb.offer_request(i, narrow[i % 3], 100, 0, now);
    tb.wait_request_taken();
  }
  tb.reset();
  tb.first_cycle_read(narrow[0]);
  for (unsigned index : narrow) tb.configure(index, 16384, 2000, 1000, false);
  now += 100;
  traffic(tb, narrow, 200, 1, now, 0);

  printf("  counters: %llu operations, %llu corrected, %llu uncorrected\n",
         (unsigned long long)tb.ops_counted, (unsigned long long)tb.corrected_counted,
         (unsigned long long)tb.uncorrected_counted);
  printf("  colors: %llu green, %llu yellow, %llu red\n", (unsigned long long)tb.colors[GREEN],
         (unsigned long long)tb.colors[YELLOW], (unsigned long long)tb.colors[RED]);
  check(tb.colors[GREEN] > 1000 && tb.colors[YELLOW] > 1000 && tb.colors[RED] > 1000,
        "every color common");
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
