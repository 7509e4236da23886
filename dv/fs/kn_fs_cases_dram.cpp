// DRAM slave behaviour cases
#include <cstdio>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_fs_cases.h"

namespace kn {
namespace fs {

namespace {

constexpr unsigned kEventReadError = 4;
constexpr unsigned kEventWriteError = 5;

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

// Compare each logged DRAM error with the error response the DRAM gave, in order, by kind
void check_error_log(FsBench &bench, unsigned reads, unsigned writes) {
  std::vector<uint64_t> read_lines;
  std::vector<uint64_t> write_lines;
  for (const auto &event : bench.dram().error_events()) (event.write ? write_lines : read_lines).push_back(event.address);
  bench.expect(read_lines.size() == reads && write_lines.size() == writes,
               std::to_string(read_lines.size()) + " read and " + std::to_string(write_lines.size()) +
                   " write error responses taken");
  size_t read_index = 0;
  size_t write_index = 0;
  for (const FsBench::LogEntry &entry : bench.flk_log()) {
    if (entry.code != kEventReadError && entry.code != kEventWriteError) continue;
    const bool write = entry.code == kEventWriteError;
    std::vector<uint64_t> &lines = write ? write_lines : read_lines;
    size_t &index = write ? write_index : read_index;
    if (index >= lines.size()) {
      bench.fail(std::string(write ? "write" : "read") + " error logged without an error response");
      continue;
    }
    const uint32_t expected = uint32_t(lines[index] >> 6);
    char text[160];
    std::snprintf(text, sizeof text, "code %u entry: word 2 0x%08x, line address of the failed %s at 0x%010llx is 0x%08x",
                  entry.code, entry.address, write ? "write" : "read", (unsigned long long)lines[index], expected);
    std::printf("    %s\n", text);
    bench.expect(entry.address == expected, text);
    index++;
  }
  bench.expect(read_index == reads && write_index == writes,
               std::to_string(read_index) + " read and " + std::to_string(write_index) + " write errors logged");
}

// Word 2 of a DRAM error entry holds the line address of the failed transfer. The table sits
// above 4 GiB, so the address bits above bit 37 must be dropped.
void case_dram_error_log_address(FsBench &bench) {
  BenchConfig config = bench_config(62);
  config.table.bucket_log2 = 10;
  config.table.bucket_base = 0x5AC0000000ull;
  config.table.entry_base = 0xB123400000ull;
  bench.start(config);
  PacketPlans plans(discard_plan(650));
  plans.install(bench);
  const uint64_t seed = bench.ref().config().seed;
  const uint32_t state[4] = {6, 5, 0, 1};

  // Bucket read of a flow that is not on chip
  const FlowSpec missing = numbered_flow(650000);
  const uint64_t missing_bucket = bench.ref().bucket_address(bench.ref().bucket_of(hash_of(missing, seed)));
  bench.set_read_error(missing_bucket, true);
  const uint64_t p0 = bench.send(missing, kTcpAck);
  if (!bench.drain()) return;
  bench.set_read_error(missing_bucket, false);
  check_status(bench, p0, kLookupError, "bucket read with SLVERR");

  // Entry read of a stored flow
  const FlowSpec stored = numbered_flow(650001);
  bench.preload(stored, state, 1, false);
  const int entry = entry_of(bench, stored);
  bench.expect(entry >= 0, "stored flow has its entry");
  if (entry < 0) return;
  const uint64_t entry_line = bench.ref().entry_address(uint32_t(entry));
  bench.set_read_error(entry_line, true);
  const uint64_t p1 = bench.send(stored, kTcpAck);
  if (!bench.drain()) return;
  bench.set_read_error(entry_line, false);
  check_status(bench, p1, kLookupError, "entry read with SLVERR");

  // Slot word of an insert, which fails once and is written again
  const FlowSpec fresh = numbered_flow(650002);
  const uint64_t fresh_bucket = bench.ref().bucket_address(bench.ref().bucket_of(hash_of(fresh, seed)));
  bench.dram().config().write_errors_next[fresh_bucket] = {sys::kRespSlverr};
  const uint64_t p2 = bench.send(fresh, kTcpSyn);
  if (!bench.drain()) return;
  check_status(bench, p2, kNew, "SYN whose slot word write fails once");

  check_error_log(bench, 2, 1);
  bench.finish_checks(true);
}

}  // namespace

std::vector<NamedCase> with_dram_cases(std::vector<NamedCase> cases) {
  cases.push_back({"dram_one_read", case_dram_one_read});
  cases.push_back({"dram_four_reads", case_dram_four_reads});
  cases.push_back({"dram_batch_reads", case_dram_batch_reads});
  cases.push_back({"dram_error_log_address", case_dram_error_log_address});
  return cases;
}

}  // namespace fs
}  // namespace kn
