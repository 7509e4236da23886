// DRAM slave behaviour cases
#include <cstdio>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

// Cycles between 64-byte frames at 100 Gb/s and 575 MHz
constexpr double kLineRateCycles = 3.86;

// A small table on a zeroed DRAM that answers reads after 20 cycles
BenchConfig small_config(unsigned read_queue, unsigned jitter) {
  BenchConfig config = bench_config(61);
  config.table.bucket_log2 = 10;
  config.table.auto_insert = true;
  config.dram.read_latency = 20;
  config.dram.jitter = jitter;
  config.dram_read_queue = read_queue;
  return config;
}

Plan discard_plan(uint32_t tag) { return state_plan(tag, 30, kDiscard, 1); }

struct Expected {
  uint64_t id;
  unsigned status;
  const char *what;
};

// Send frames back to back at the line rate from now on
class LineRate {
 public:
  explicit LineRate(FsBench &bench) : bench_(bench), start_(bench.cycle()) {}
  uint64_t send(const FlowSpec &flow, unsigned tcp_flags) {
    return bench_.send(flow, tcp_flags, start_ + uint64_t(double(sent_++) * kLineRateCycles));
  }

 private:
  FsBench &bench_;
  uint64_t start_;
  unsigned sent_ = 0;
};

// Print the read channel and the free counts of a block that did not drain
void report_stall(FsBench &bench) {
  const auto *top = bench.top();
  std::printf("    stalled: arvalid %u arready %u rvalid %u rready %u, %u free contexts, %u free locks, %u free read slots, %u dispatched\n",
              unsigned(top->m_axi_arvalid), unsigned(top->m_axi_arready), unsigned(top->m_axi_rvalid),
              unsigned(top->m_axi_rready), bench.free_contexts(), bench.free_locks(), unsigned(top->flk_free_slots),
              bench.dispatched_count());
}

bool drained(FsBench &bench, uint64_t limit) {
  if (bench.drain(limit)) return true;
  report_stall(bench);
  return false;
}

void check_all(FsBench &bench, const std::vector<Expected> &expected) {
  for (const Expected &item : expected) check_status(bench, item.id, item.status, item.what);
}

// Run sixteen misses back to back, then a mix that reads entries, claims slots and reads
// buckets again
void run_small_queue(FsBench &bench, unsigned read_queue, unsigned jitter, uint32_t base) {
  bench.start(small_config(read_queue, jitter));
  PacketPlans plans(discard_plan(base % 1000));
  plans.install(bench);
  std::printf("    DRAM takes %u reads at once, latency 20, jitter %u\n", read_queue, jitter);

  // Sixteen flows that are not on chip, back to back
  std::vector<Expected> expected;
  LineRate burst(bench);
  for (uint32_t i = 0; i < 16; i++) expected.push_back({burst.send(numbered_flow(base + i), kTcpAck), kNotFound, "new flow"});
  if (!drained(bench, 20000)) return;
  check_all(bench, expected);
  std::printf("    16 misses done by cycle %llu\n", (unsigned long long)bench.cycle());
  bench.expect(bench.free_contexts() == 256, "free contexts " + std::to_string(bench.free_contexts()) + " after the misses");
  bench.expect(bench.free_locks() == 256, "free locks " + std::to_string(bench.free_locks()) + " after the misses");
  bench.expect(bench.top()->flk_free_slots == kReadSlots, "read slots free after the misses");

  // Stored flows read their entries, SYNs claim slots, and insert retires read their bucket twice
  expected.clear();
  const uint32_t state[4] = {7, 8, 9, 10};
  for (uint32_t i = 0; i < 48; i++) bench.preload(numbered_flow(base + 100 + i), state, 2, false);
  LineRate mix(bench);
  for (uint32_t i = 0; i < 48; i++) {
    expected.push_back({mix.send(numbered_flow(base + 100 + i), kTcpAck), kHit, "stored flow"});
    if (i % 3 == 0) expected.push_back({mix.send(numbered_flow(base + 200 + i), kTcpSyn), kNew, "SYN of a new flow"});
    if (i % 3 == 1) {
      const uint64_t id = mix.send(numbered_flow(base + 300 + i), kTcpAck);
      plans.by_id[id] = state_plan(base % 1000 + i, 20, kInsert, 3);
      expected.push_back({id, kNotFound, "new flow that inserts"});
    }
  }
  if (!drained(bench, 100000)) return;
  check_all(bench, expected);
  std::printf("    mix of %zu packets done by cycle %llu, peak %llu reads open\n", expected.size(),
              (unsigned long long)bench.cycle(), (unsigned long long)bench.peak_reads());
  bench.expect(bench.peak_reads() <= read_queue, "DRAM held " + std::to_string(bench.peak_reads()) + " reads");
  bench.finish_checks(true);
}

// A DRAM that takes one read at a time and holds arready low until its R beat is taken
void case_dram_one_read(FsBench &bench) { run_small_queue(bench, 1, 0, 610000); }

// The same with four reads at once, answered in order and then out of order
void case_dram_four_reads(FsBench &bench) {
  run_small_queue(bench, 4, 0, 620000);
  run_small_queue(bench, 4, 60, 630000);
}

// A DRAM that takes 64 reads, then holds arready low until it has answered all of them. Every
// bucket read of a stored flow returns with an entry read to queue while AR is closed.
void case_dram_batch_reads(FsBench &bench) {
  BenchConfig config = small_config(64, 40);
  config.dram.read_latency = 300;
  config.dram_read_batch = true;
  bench.start(config);
  PacketPlans plans(discard_plan(640));
  plans.install(bench);
  const uint32_t state[4] = {3, 1, 4, 1};
  std::vector<Expected> expected;
  for (uint32_t i = 0; i < 200; i++) bench.preload(numbered_flow(640000 + i), state, 1, false);
  LineRate burst(bench);
  for (uint32_t i = 0; i < 200; i++) {
    expected.push_back({burst.send(numbered_flow(640000 + i), kTcpAck), kHit, "stored flow"});
    if (i % 4 == 0) expected.push_back({burst.send(numbered_flow(641000 + i), kTcpSyn), kNew, "SYN of a new flow"});
  }
  if (!drained(bench, 200000)) return;
  check_all(bench, expected);
  std::printf("    %zu packets done by cycle %llu, peak %llu reads open\n", expected.size(),
              (unsigned long long)bench.cycle(), (unsigned long long)bench.peak_reads());
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_dram_cases(std::vector<NamedCase> cases) {
  cases.push_back({"dram_one_read", case_dram_one_read});
  cases.push_back({"dram_four_reads", case_dram_four_reads});
  cases.push_back({"dram_batch_reads", case_dram_batch_reads});
  return cases;
}

}  // namespace fs
}  // namespace kn
