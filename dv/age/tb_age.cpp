// kn_age unit test
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_age.h"
#include "kn_coverage.h"
#include "verilated.h"

static const int SLOTS = 8;
static const int KEY_BYTES = 40;
static const int LINE_WORDS = 16;
static const int KEY_WORDS = 10;
static const uint64_t POLY = 0x42F0E1EBA9EA3693ull;
static const int CNT_AGED = 24, CNT_AGE_CHECKS = 26, CNT_AGE_SKIPPED = 27, CNT_SCRUB_PASSES = 28;
static const int KEPT = 0, EXPIRED = 1, SKIPPED = 2, GONE = 3;
static const uint32_t AGE_ENABLE = 1u << 31, SCRUB_ENABLE = 1u << 31;
static const int SCRUB_PORTS = 3;
static const uint32_t SCRUB_ROWS[SCRUB_PORTS] = {4096, 4096, 16384};
static const char* SCRUB_NAMES[SCRUB_PORTS] = {"pbuf", "fsc", "mtr"};

static int passed = 0, failed = 0;

static void check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed < 40) printf("FAIL: %s\n", what.c_str());
  }
}

static uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Seeded CRC-64, most significant bit first, written from the flow hash rule of the specification
static uint64_t flow_hash(const uint8_t* key, uint64_t seed) {
  uint64_t crc = seed;
  for (int i = 0; i < KEY_BYTES; i++) {
    for (int bit = 7; bit >= 0; bit--) {
      const bool in = (key[i] >> bit) & 1;
      const bool top = crc >> 63;
      crc <<= 1;
      if (top != in) crc ^= POLY;
    }
  }
  return crc;
}

// Flow table contents, a function of the index so that 4 million entries need no storage
struct Table {
  int log2 = 6;
  uint32_t density = 500000;  // valid slots per million
  uint64_t salt = 1;

  uint32_t buckets() const { return 1u << log2; }
  bool valid(uint32_t bucket, int slot) const {
    return mix(salt ^ (uint64_t(bucket) * SLOTS + slot) * 3) % 1000000 < density;
  }
  void key(uint32_t entry, uint8_t* out) const {
    for (int i = 0; i < KEY_BYTES; i += 8) {
      const uint64_t word = mix(salt * 7 + entry * 131ull + i);
      memcpy(out + i, &word, 8);
    }
  }
  void bucket_line(uint32_t bucket, uint32_t* line) const {
    for (int slot = 0; slot < SLOTS; slot++) {
      const uint64_t junk = mix(salt + bucket * 977ull + slot);
      // Signature and poison are noise, valid bit from the table
      uint64_t word = junk & 0xFFFFFFFFull;
      if (valid(bucket, slot)) word |= 1ull << 32;
      if (junk & (1ull << 40)) word |= 1ull << 33;
      line[slot * 2] = uint32_t(word);
      line[slot * 2 + 1] = uint32_t(word >> 32);
    }
  }
  void entry_line(uint32_t entry, uint32_t* line) const {
    uint8_t bytes[64];
    key(entry, bytes);
    for (int i = KEY_BYTES; i < 64; i++) bytes[i] = uint8_t(mix(entry + i * 17ull));
    memcpy(line, bytes, 64);
  }
};

struct Options {
  double rd_ready = 0.8;
  double answer_rate = 0.8;
  double read_error = 0.05;
  int latency_min = 4;
  int latency_max = 40;
  double dsp_ready = 0.7;
  int dsp_latency_min = 2;
  int dsp_latency_max = 30;
  double scrub_ready = 0.5;
};

struct Read {
  bool entry;
  uint32_t index;
  bool error;
  uint64_t due;
};

struct Check {
  uint32_t entry;
  uint64_t hash;
  uint8_t key[KEY_BYTES];
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), random_(5) {
    context_->randReset(2);
    context_->randSeed(1102);
    top_.reset(new Vkn_age(context_.get()));
  }

  ~Bench() {
    top_->final();
    kn_coverage_write(context_.get());
  }

  Table table;
  Options options;
  uint64_t seed = 0x0123456789ABCDEFull;
  uint32_t age_ctrl = 0;
  uint32_t scrub_ctrl = 0;
  bool init_busy = false;
  uint64_t cycle = 0;

  // Reference of the walk
  uint32_t next_bucket = 0;
  std::deque<uint32_t> expect_entries;
  std::deque<Check> expect_checks;
  uint64_t buckets_read = 0, entries_read = 0, checks_sent = 0;
  uint64_t last_bucket_cycle = 0;
  bool any_bucket = false;
  uint64_t min_bucket_gap = ~0ull;
  uint32_t walks_done = 0;
  uint64_t walk_start = 0, last_walk_cycles = 0;
  bool walk_started = false;

  // Reference of the counters
  uint64_t expect_count[32] = {};
  uint64_t seen_count[32] = {};

  // Reference of the scrub
  uint32_t scrub_next[SCRUB_PORTS] = {};
  bool scrub_done[SCRUB_PORTS] = {};
  uint64_t scrub_rows[SCRUB_PORTS] = {};
  uint64_t scrub_last_raise[SCRUB_PORTS] = {};
  bool scrub_prev_valid[SCRUB_PORTS] = {};
  bool scrub_raised_any[SCRUB_PORTS] = {};
  uint64_t scrub_min_gap[SCRUB_PORTS] = {~0ull, ~0ull, ~0ull};
  uint64_t passes = 0;

  void reset(int cycles) {
    // Make a falling edge so the asynchronous reset acts before the first clock
    drive_idle();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) clock_only();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
    // Nothing is offered or taken in the first cycle after reset
    if (top_->age_flk_rd_valid || top_->flk_age_rd_ready || top_->age_dsp_valid || top_->age_pbuf_scrub_valid ||
        top_->age_fsc_scrub_valid || top_->age_mtr_scrub_valid || top_->age_busy || top_->cnt_event) {
      check(false, "quiet in the first cycle after reset");
    }
    answer_taken_ = false;
    reads_.clear();
    outcomes_.clear();
    expect_entries.clear();
    expect_checks.clear();
    next_bucket = 0;
    any_bucket = false;
    for (int port = 0; port < SCRUB_PORTS; port++) {
      scrub_next[port] = 0;
      scrub_done[port] = false;
      scrub_prev_valid[port] = false;
      scrub_raised_any[port] = false;
    }
    walk_started = false;
  }

  bool busy() const { return top_->age_busy; }
  bool models_idle() const { return reads_.empty() && outcomes_.empty(); }

  // One clock with the models
  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    sample_and_check();
    top_->clk = 1;
    top_->eval();
    cycle++;
    advance();
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) tick();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; i++) {
      if (done()) return true;
      tick();
    }
    return done();
  }

  uint64_t bucket_reads() const { return buckets_read; }

  void run_until_idle_walks(uint32_t walks, uint64_t limit) {
    run_until([&] { return walks_done >= walks; }, limit);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkn_age> top_;
  std::mt19937_64 random_;
  std::deque<Read> reads_;
  std::deque<std::pair<uint64_t, int>> outcomes_;
  uint64_t read_due_ = 0, outcome_due_ = 0;
  uint32_t check_now_low_ = 0;
  bool check_valid_prev_ = false;
  uint32_t now_ = 0;
  bool answer_taken_ = false;

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(random_) < p; }
  int between(int low, int high) { return std::uniform_int_distribution<int>(low, high)(random_); }

  void drive_idle() {
    top_->age_flk_rd_ready = 0;
    top_->flk_age_rd_valid = 0;
    top_->age_dsp_ready = 0;
    top_->dsp_age_valid = 0;
    top_->age_pbuf_scrub_ready = 0;
    top_->age_fsc_scrub_ready = 0;
    top_->age_mtr_scrub_ready = 0;
  }

  void clock_only() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle++;
  }

  void drive() {
    top_->cfg_age_ctrl = age_ctrl;
    top_->cfg_scrub_ctrl = scrub_ctrl;
    top_->cfg_bucket_log2 = table.log2;
    top_->cfg_seed = seed;
    top_->table_init_busy = init_busy;
    now_ = uint32_t(cycle >> 2);
    top_->rx_age_now = now_;
    top_->age_flk_rd_ready = chance(options.rd_ready);
    top_->age_dsp_ready = chance(options.dsp_ready);
    top_->age_pbuf_scrub_ready = chance(options.scrub_ready);
    top_->age_fsc_scrub_ready = chance(options.scrub_ready);
    top_->age_mtr_scrub_ready = chance(options.scrub_ready);

    // Oldest answer once it is due, held until taken
    if (!top_->flk_age_rd_valid) {
      if (!reads_.empty() && reads_.front().due <= cycle && chance(options.answer_rate)) {
        const Read& read = reads_.front();
        uint32_t line[LINE_WORDS];
        if (read.entry) {
          table.entry_line(read.index, line);
        } else {
          table.bucket_line(read.index, line);
        }
        for (int i = 0; i < LINE_WORDS; i++) top_->flk_age_rd_line[i] = line[i];
        top_->flk_age_rd_error = read.error;
        top_->flk_age_rd_valid = 1;
      }
    }

    // Outcomes in order, without backpressure
    top_->dsp_age_valid = 0;
    if (!outcomes_.empty() && outcomes_.front().first <= cycle) {
      top_->dsp_age_valid = 1;
      top_->dsp_age_result = outcomes_.front().second;
    }
  }

  void take_read(bool entry, uint32_t index) {
    char text[160];
    if (!entry) {
      // A table that shrank continues at the same bucket of the smaller table
      const uint32_t expected = next_bucket % table.buckets();
      snprintf(text, sizeof text, "bucket read %u at cycle %llu, expected bucket %u", index,
               (unsigned long long)cycle, expected);
      check(index == expected, text);
      if (any_bucket) min_bucket_gap = std::min(min_bucket_gap, cycle - last_bucket_cycle);
      any_bucket = true;
      last_bucket_cycle = cycle;
      buckets_read++;
      if (index == 0) {
        if (walk_started) {
          walks_done++;
          last_walk_cycles = cycle - walk_start;
        }
        walk_started = true;
        walk_start = cycle;
      }
      next_bucket = (index + 1) % table.buckets();
    } else {
      const bool expected = !expect_entries.empty() && expect_entries.front() == index;
      snprintf(text, sizeof text, "entry read %u at cycle %llu, expected %d", index,
               (unsigned long long)cycle, expect_entries.empty() ? -1 : int(expect_entries.front()));
      check(expected, text);
      if (!expect_entries.empty()) expect_entries.pop_front();
      entries_read++;
    }
    // Answers return in order
    const uint64_t due = std::max(read_due_, cycle + between(options.latency_min, options.latency_max));
    read_due_ = due;
    reads_.push_back(Read{entry, index, chance(options.read_error), due});
  }

  void take_answer() {
    const Read read = reads_.front();
    reads_.pop_front();
    if (read.error) return;
    if (!read.entry) {
      for (int slot = 0; slot < SLOTS; slot++) {
        if (table.valid(read.index, slot)) expect_entries.push_back(read.index * SLOTS + slot);
      }
    } else {
      Check expected;
      expected.entry = read.index;
      table.key(read.index, expected.key);
      expected.hash = flow_hash(expected.key, seed);
      expect_checks.push_back(expected);
    }
  }

  void take_check() {
    char text[200];
    if (expect_checks.empty()) {
      snprintf(text, sizeof text, "age check of entry %u at cycle %llu with none expected",
               (unsigned)top_->age_dsp_entry, (unsigned long long)cycle);
      check(false, text);
      return;
    }
    const Check expected = expect_checks.front();
    expect_checks.pop_front();
    uint8_t key[KEY_BYTES];
    for (int i = 0; i < KEY_WORDS; i++) memcpy(key + 4 * i, &top_->age_dsp_key[i], 4);
    snprintf(text, sizeof text, "age check entry %u, expected %u", (unsigned)top_->age_dsp_entry,
             expected.entry);
    check(top_->age_dsp_entry == expected.entry, text);
    snprintf(text, sizeof text, "age check key of entry %u", expected.entry);
    check(memcmp(key, expected.key, KEY_BYTES) == 0, text);
    snprintf(text, sizeof text, "age check hash of entry %u: %016llx, expected %016llx", expected.entry,
             (unsigned long long)top_->age_dsp_hash, (unsigned long long)expected.hash);
    check(top_->age_dsp_hash == expected.hash, text);
    // The stamp is one that rx_age_now had while the check waited
    snprintf(text, sizeof text, "age check stamp %u outside %u..%u", (unsigned)top_->age_dsp_now,
             check_now_low_, now_);
    check(top_->age_dsp_now + 1 >= check_now_low_ && top_->age_dsp_now <= now_, text);
    checks_sent++;

    // Answer with a random outcome
    const int roll = between(0, 99);
    const int result = roll < 40 ? KEPT : roll < 70 ? EXPIRED : roll < 85 ? SKIPPED : GONE;
    const uint64_t due =
        std::max(outcome_due_ + 1, cycle + between(options.dsp_latency_min, options.dsp_latency_max));
    outcome_due_ = due;
    outcomes_.push_back({due, result});
  }

  void take_scrub(int port, uint32_t row) {
    char text[160];
    snprintf(text, sizeof text, "%s scrub row %u at cycle %llu, expected %u%s", SCRUB_NAMES[port], row,
             (unsigned long long)cycle, scrub_next[port], scrub_done[port] ? " (pass done)" : "");
    check(!scrub_done[port] && row == scrub_next[port], text);
    scrub_rows[port]++;
    scrub_next[port] = row + 1;
    if (scrub_next[port] == SCRUB_ROWS[port]) {
      scrub_next[port] = 0;
      scrub_done[port] = true;
    }
  }

  void sample_and_check() {
    const bool rd = top_->age_flk_rd_valid && top_->age_flk_rd_ready;
    const bool answer = top_->flk_age_rd_valid && top_->flk_age_rd_ready;
    const bool sent = top_->age_dsp_valid && top_->age_dsp_ready;
    const bool outcome = top_->dsp_age_valid;

    if (top_->age_dsp_valid && !check_valid_prev_) check_now_low_ = now_ > 0 ? now_ - 1 : 0;
    check_valid_prev_ = top_->age_dsp_valid && !sent;

    if (rd) take_read(top_->age_flk_rd_kind, top_->age_flk_rd_index);
    if (answer) {
      take_answer();
      answer_taken_ = true;
    }
    if (sent) take_check();
    if (outcome) {
      const int result = outcomes_.front().second;
      outcomes_.pop_front();
      if (result == EXPIRED) expect_count[CNT_AGED]++;
      if (result != SKIPPED) expect_count[CNT_AGE_CHECKS]++;
      if (result == SKIPPED) expect_count[CNT_AGE_SKIPPED]++;
    }

    // Scrub requests, spacing and passes
    const bool scrub_valid[SCRUB_PORTS] = {bool(top_->age_pbuf_scrub_valid), bool(top_->age_fsc_scrub_valid),
                                           bool(top_->age_mtr_scrub_valid)};
    const bool scrub_ready[SCRUB_PORTS] = {bool(top_->age_pbuf_scrub_ready), bool(top_->age_fsc_scrub_ready),
                                           bool(top_->age_mtr_scrub_ready)};
    const uint32_t scrub_row[SCRUB_PORTS] = {top_->age_pbuf_scrub_row, top_->age_fsc_scrub_row,
                                             top_->age_mtr_scrub_row};
    for (int port = 0; port < SCRUB_PORTS; port++) {
      // A new request starts in a cycle after a take or after an idle cycle
      const bool fresh = scrub_valid[port] && !scrub_prev_valid[port];
      if (fresh) {
        if (scrub_raised_any[port]) {
          scrub_min_gap[port] = std::min(scrub_min_gap[port], cycle - scrub_last_raise[port]);
        }
        scrub_raised_any[port] = true;
        scrub_last_raise[port] = cycle;
      }
      if (scrub_valid[port] && scrub_ready[port]) {
        take_scrub(port, scrub_row[port]);
        scrub_prev_valid[port] = false;
      } else {
        scrub_prev_valid[port] = scrub_valid[port];
      }
    }

    // Counter events
    for (int bit = 0; bit < 32; bit++) {
      if ((top_->cnt_event >> bit) & 1) seen_count[bit]++;
    }
    const uint32_t ours =
        (1u << CNT_AGED) | (1u << CNT_AGE_CHECKS) | (1u << CNT_AGE_SKIPPED) | (1u << CNT_SCRUB_PASSES);
    if (top_->cnt_event & ~ours) check(false, "counter events only on the aging and scrub counters");
    if ((top_->cnt_event >> CNT_SCRUB_PASSES) & 1) {
      char text[120];
      snprintf(text, sizeof text, "scrub pass counted at cycle %llu with rows left",
               (unsigned long long)cycle);
      check(scrub_done[0] && scrub_done[1] && scrub_done[2], text);
      for (int port = 0; port < SCRUB_PORTS; port++) scrub_done[port] = false;
      passes++;
    }

    // Idle means nothing in flight
    if (!top_->age_busy) {
      if (!(reads_.empty() && outcomes_.empty() && expect_checks.empty() && expect_entries.empty() &&
            !top_->age_flk_rd_valid && !top_->age_dsp_valid)) {
        check(false, "age_busy low with reads or checks in flight");
      }
    }
  }

  void advance() {
    if (answer_taken_) top_->flk_age_rd_valid = 0;
    answer_taken_ = false;
    if (cycle > 400000000ull) {
      printf("FAIL: watchdog at cycle %llu\n", (unsigned long long)cycle);
      printf("%d passed, %d failed\n", passed, failed + 1);
      exit(1);
    }
  }
};

// Compare the counter events seen with the outcomes given, after the last outcome
static void check_counters(Bench& bench, const char* phase) {
  bench.run(4);
  const int bits[] = {CNT_AGED, CNT_AGE_CHECKS, CNT_AGE_SKIPPED};
  const char* names[] = {"AGED", "AGE_CHECKS", "AGE_SKIPPED"};
  for (int i = 0; i < 3; i++) {
    char text[160];
    snprintf(text, sizeof text, "%s: %s events %llu, expected %llu", phase, names[i],
             (unsigned long long)bench.seen_count[bits[i]], (unsigned long long)bench.expect_count[bits[i]]);
    check(bench.seen_count[bits[i]] == bench.expect_count[bits[i]], text);
  }
  char text[160];
  snprintf(text, sizeof text, "%s: SCRUB_PASSES events %llu, passes %llu", phase,
           (unsigned long long)bench.seen_count[CNT_SCRUB_PASSES], (unsigned long long)bench.passes);
  check(bench.seen_count[CNT_SCRUB_PASSES] == bench.passes, text);
}

// Wait for the walk to go quiet and check that nothing is left behind
static void check_drained(Bench& bench, const char* phase, uint64_t limit) {
  const bool quiet = bench.run_until([&] { return !bench.busy(); }, limit);
  char text[160];
  snprintf(text, sizeof text, "%s: age_busy low within %llu cycles", phase, (unsigned long long)limit);
  check(quiet, text);
  snprintf(text, sizeof text, "%s: every expected entry read and check sent", phase);
  check(bench.expect_entries.empty() && bench.expect_checks.empty() && bench.models_idle(), text);
  // Let the counter event of the last outcome out
  bench.run(2);
}

// Random walk over a small table with errors and backpressure, two whole walks
static void case_walk(Bench& bench) {
  printf("case walk: 64 buckets, half full, 5%% read errors, random backpressure\n");
  bench.reset(5);
  bench.age_ctrl = AGE_ENABLE | 3;
  const uint64_t checks_before = bench.checks_sent;
  const uint32_t walks = bench.walks_done;
  bench.run_until([&] { return bench.walks_done >= walks + 3; }, 400000);
  check(bench.walks_done >= walks + 3, "walk: three whole walks");
  bench.age_ctrl = 3;
  check_drained(bench, "walk", 20000);
  check_counters(bench, "walk");
  printf("  %llu buckets, %llu entry reads, %llu checks, %d failed so far\n",
         (unsigned long long)bench.buckets_read, (unsigned long long)bench.entries_read,
         (unsigned long long)(bench.checks_sent - checks_before), failed);
  check(bench.checks_sent > checks_before, "walk: checks were sent");
}

// Tables of one and eight buckets, and a table that shrinks in mid-walk
static void case_sizes(Bench& bench) {
  printf("case sizes: 1 and 8 buckets, then 64 buckets cut to 8 in mid-walk\n");
  for (int log2 : {0, 3}) {
    bench.table.log2 = log2;
    bench.reset(3);
    bench.age_ctrl = AGE_ENABLE | 2;
    const uint32_t walks = bench.walks_done;
    bench.run_until_idle_walks(walks + 5, 100000);
    check(bench.walks_done >= walks + 5, "sizes: five whole walks");
    bench.age_ctrl = 2;
    check_drained(bench, "sizes", 20000);
  }
  bench.table.log2 = 6;
  bench.reset(3);
  bench.age_ctrl = AGE_ENABLE | 2;
  bench.run_until([&] { return bench.next_bucket >= 37; }, 100000);
  bench.table.log2 = 3;
  const uint32_t walks = bench.walks_done;
  bench.run_until_idle_walks(walks + 3, 100000);
  check(bench.walks_done >= walks + 3, "sizes: walks of the smaller table");
  bench.age_ctrl = 2;
  check_drained(bench, "sizes", 20000);
  bench.table.log2 = 6;
  check_counters(bench, "sizes");
}

// Disable in mid-walk, then table initialization, then enable again
static void case_enable(Bench& bench) {
  printf("case enable: stop at a clean point, stay quiet, resume at the next bucket\n");
  bench.reset(3);
  bench.age_ctrl = AGE_ENABLE | 2;
  std::mt19937 random(11);
  for (int round = 0; round < 12; round++) {
    bench.run(200 + random() % 900);
    const bool by_init = round % 3 == 2;
    if (by_init) {
      bench.init_busy = true;
    } else {
      bench.age_ctrl &= ~AGE_ENABLE;
    }
    // At most the request already offered may still be taken
    const uint64_t before = bench.bucket_reads();
    check_drained(bench, by_init ? "enable, table init" : "enable, disable", 20000);
    check(bench.bucket_reads() <= before + 1, "enable: no new bucket read after disable");
    const uint64_t quiet_from = bench.bucket_reads();
    bench.run(500);
    check(bench.bucket_reads() == quiet_from && !bench.busy(), "enable: no activity while off");
    bench.init_busy = false;
    bench.age_ctrl |= AGE_ENABLE;
  }
  bench.age_ctrl &= ~AGE_ENABLE;
  check_drained(bench, "enable, end", 20000);
  check_counters(bench, "enable");
}

// Bucket rate: measured visits per cycle against the interval
static void case_rate(Bench& bench) {
  printf("case rate: bucket visits per cycle at intervals 8, 25 and 100\n");
  const unsigned intervals[] = {8, 25, 100};
  Options saved = bench.options;
  bench.options.rd_ready = 1.0;
  bench.options.answer_rate = 1.0;
  bench.options.read_error = 0.0;
  bench.options.latency_min = 30;
  bench.options.latency_max = 30;
  bench.options.dsp_ready = 1.0;
  bench.table.density = 250000;
  for (unsigned interval : intervals) {
    bench.reset(3);
    bench.min_bucket_gap = ~0ull;
    bench.age_ctrl = AGE_ENABLE | interval;
    bench.run(2000);
    const uint64_t first = bench.bucket_reads();
    const uint64_t start = bench.cycle;
    bench.run(20000);
    const uint64_t visits = bench.bucket_reads() - first;
    const double per_cycle = double(visits) / double(bench.cycle - start);
    char text[200];
    snprintf(text, sizeof text, "rate: interval %u gives %.5f visits per cycle, expected %.5f", interval,
             per_cycle, 1.0 / interval);
    printf("  interval %u: %llu visits in %llu cycles, %.5f per cycle\n", interval,
           (unsigned long long)visits, (unsigned long long)(bench.cycle - start), per_cycle);
    check(visits + 1 >= 20000 / interval && visits <= 20000 / interval + 1, text);
    snprintf(text, sizeof text, "rate: no two bucket reads closer than %u cycles (closest %llu)", interval,
             (unsigned long long)bench.min_bucket_gap);
    check(bench.min_bucket_gap >= interval, text);
    bench.age_ctrl = interval;
    check_drained(bench, "rate", 20000);
  }
  // A shorter interval applies at once, for the walk and for scrub
  bench.reset(3);
  bench.options.scrub_ready = 1.0;
  bench.age_ctrl = AGE_ENABLE | 100000;
  bench.scrub_ctrl = SCRUB_ENABLE | 100000;
  bench.run(3000);
  const uint64_t buckets = bench.bucket_reads();
  const uint64_t rows = bench.scrub_rows[0];
  bench.age_ctrl = AGE_ENABLE | 8;
  bench.scrub_ctrl = SCRUB_ENABLE | 4;
  bench.run(20);
  check(bench.bucket_reads() > buckets, "rate: a shorter walk interval applies at once");
  check(bench.scrub_rows[0] > rows, "rate: a shorter scrub interval applies at once");
  bench.age_ctrl = 8;
  bench.scrub_ctrl = 4;
  check_drained(bench, "rate", 20000);
  bench.options = saved;
  bench.table.density = 500000;
  check_counters(bench, "rate");
}

// Scrub: every row of every array once per pass, passes counted, spacing held
static void case_scrub(Bench& bench, unsigned interval, double ready, int passes) {
  printf("case scrub: interval %u, ready %.2f, %d passes\n", interval, ready, passes);
  bench.reset(3);
  bench.age_ctrl = 0;
  Options saved = bench.options;
  bench.options.scrub_ready = ready;
  for (int port = 0; port < SCRUB_PORTS; port++) bench.scrub_min_gap[port] = ~0ull;
  const uint64_t passes_before = bench.passes;
  const uint64_t start = bench.cycle;
  bench.scrub_ctrl = SCRUB_ENABLE | interval;
  bench.run_until([&] { return bench.passes >= passes_before + passes; }, 40000000ull);
  const uint64_t cycles = bench.cycle - start;
  char text[200];
  snprintf(text, sizeof text, "scrub: %d passes counted", passes);
  check(bench.passes == passes_before + passes, text);
  printf("  %llu cycles for %d passes, %.0f per pass\n", (unsigned long long)cycles, passes,
         double(cycles) / passes);
  for (int port = 0; port < SCRUB_PORTS; port++) {
    const unsigned want = interval == 0 ? 1 : interval;
    snprintf(text, sizeof text, "scrub: %s requests at least %u cycles apart (closest %llu)", SCRUB_NAMES[port],
             want, (unsigned long long)bench.scrub_min_gap[port]);
    check(bench.scrub_min_gap[port] >= want, text);
  }
  // The meters have the most rows, and the first request of a pass goes out without waiting
  if (ready == 1.0) {
    const uint64_t spacing = interval == 0 ? 1 : interval;
    const uint64_t low = uint64_t(SCRUB_ROWS[2] - 1) * spacing;
    const uint64_t high = uint64_t(SCRUB_ROWS[2]) * spacing + 8;
    snprintf(text, sizeof text, "scrub: a pass takes %.0f cycles, expected %llu to %llu", double(cycles) / passes,
             (unsigned long long)low, (unsigned long long)high);
    check(cycles >= passes * low && cycles <= passes * high, text);
  }
  // Disable stops the requests after the one on offer
  bench.scrub_ctrl = interval;
  bench.run(8);
  uint64_t rows[SCRUB_PORTS];
  for (int port = 0; port < SCRUB_PORTS; port++) rows[port] = bench.scrub_rows[port];
  bench.run(3000);
  for (int port = 0; port < SCRUB_PORTS; port++) {
    snprintf(text, sizeof text, "scrub: %s quiet while off", SCRUB_NAMES[port]);
    check(bench.scrub_rows[port] <= rows[port] + 1, text);
  }
  bench.options = saved;
  check_counters(bench, "scrub");
}

// Reset in mid-walk and mid-pass, then a clean walk from bucket 0
static void case_reset(Bench& bench) {
  printf("case reset: reset in mid-walk and mid-pass, three times\n");
  std::mt19937 random(23);
  for (int round = 0; round < 3; round++) {
    bench.reset(3);
    bench.age_ctrl = AGE_ENABLE | 1;
    bench.scrub_ctrl = SCRUB_ENABLE | 1;
    bench.run(300 + random() % 3000);
    check(bench.busy(), "reset: walk in flight before the reset");
    // Events of the cycles before reset are already counted, so align the references
    for (int bit = 0; bit < 32; bit++) bench.expect_count[bit] = bench.seen_count[bit];
    bench.passes = bench.seen_count[CNT_SCRUB_PASSES];
    bench.reset(2 + random() % 4);
    const uint32_t walks = bench.walks_done;
    bench.run_until([&] { return bench.walks_done > walks; }, 400000);
    check(bench.walks_done > walks, "reset: a whole walk after the reset");
    bench.age_ctrl = 1;
    bench.scrub_ctrl = 0;
    check_drained(bench, "reset", 20000);
    check_counters(bench, "reset");
  }
}

// Walk period of the full table at the highest rate, DRAM latency of 300 ns
static void case_period(Bench& bench, uint32_t density, uint64_t live) {
  bench.table.log2 = 19;
  bench.table.density = density;
  bench.options = Options();
  bench.options.rd_ready = 1.0;
  bench.options.answer_rate = 1.0;
  bench.options.read_error = 0.0;
  bench.options.latency_min = 190;
  bench.options.latency_max = 190;
  bench.options.dsp_ready = 1.0;
  bench.reset(3);
  bench.age_ctrl = AGE_ENABLE | 1;
  const uint64_t checks = bench.checks_sent;
  const uint32_t walks = bench.walks_done;
  bench.run_until([&] { return bench.walks_done > walks; }, 100000000ull);
  const uint64_t cycles = bench.last_walk_cycles;
  printf("  period: %u per million slots valid (about %llu flows): %llu cycles, %.2f ms at 575 MHz, %llu checks\n",
         density, (unsigned long long)live, (unsigned long long)cycles, cycles / 575000.0,
         (unsigned long long)(bench.checks_sent - checks));
  check(bench.walks_done > walks && cycles > 0, "period: one whole walk of 524,288 buckets");
  bench.age_ctrl = 1;
  check_drained(bench, "period", 20000);
  check_counters(bench, "period");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  bool period = false;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "--period") period = true;
  }
  Bench bench;
  if (period) {
    printf("case period: full 4,194,304-entry table, AGE_CTRL interval 1\n");
    case_period(bench, 2384, 10000);
    case_period(bench, 1000000, 4194304);
  } else {
    case_walk(bench);
    case_sizes(bench);
    case_enable(bench);
    case_rate(bench);
    case_scrub(bench, 256, 1.0, 1);
    case_scrub(bench, 1, 0.3, 2);
    case_scrub(bench, 0, 1.0, 1);
    case_reset(bench);
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
