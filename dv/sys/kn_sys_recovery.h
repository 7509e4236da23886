// Recovery cases of the system test: harness and injections
#ifndef KN_SYS_RECOVERY_H
#define KN_SYS_RECOVERY_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "kn_ram_backdoor.h"
#include "kn_sys_bench.h"

namespace kn {
namespace systb {
namespace recovery {

using Frames = std::vector<std::vector<uint8_t>>;
using Key = kn::RefModel::Key;

// Frame kinds of the pool, in the generator's order
enum Kind : unsigned { kSyn, kAck, kHang, kDiscard, kLong, kTwice, kKinds };

constexpr unsigned kTtlHang = 13;
constexpr unsigned kSets = 512;
constexpr unsigned kWays = 8;
constexpr unsigned kTagCodeword = 72;
constexpr unsigned kMeterBankRows = 2048;
constexpr unsigned kMeterCalls = 4;

struct Flow {
  unsigned index = 0;
  Key key{};
  uint64_t hash = 0;
  unsigned set() const { return unsigned(hash & (kSets - 1)); }
  unsigned bucket(unsigned log2) const { return uint32_t(hash) & ((1u << log2) - 1); }
};

// Flows of the generated pool with their keys and hashes
class Pool {
 public:
  bool load(const Options &options, std::string *error);
  const std::vector<uint8_t> &frame(unsigned flow, Kind kind) const { return frames_[flow * kKinds + kind]; }
  const Flow &flow(unsigned index) const { return flows_[index]; }
  unsigned flows() const { return unsigned(flows_.size()); }
  unsigned base_flows() const { return base_flows_; }

  // Flows of each cache set, and of each bucket for a bucket count
  std::vector<std::vector<unsigned>> by_set() const;
  std::vector<std::vector<unsigned>> by_bucket(unsigned log2) const;

 private:
  Frames frames_;
  std::vector<Flow> flows_;
  unsigned base_flows_ = 0;
};

struct LogEntry {
  uint32_t word[4] = {};
  unsigned code() const { return word[0] & 0x1f; }
  unsigned unit() const { return (word[0] >> 8) & 0xf; }
  unsigned engine() const { return (word[0] >> 16) & 0xf; }
  unsigned seq() const { return word[1] & 0x1ff; }
};

// One recovery case: the block, its case run and the helpers that inject and check
class Harness {
 public:
  Harness(const Options &options, int argc, char **argv);

  // Run another test program, built under the srtcm name in a folder of its own, before
  // load_pool
  void use_program(const std::string &folder, const kn_entry_fn *entries);

  bool load_pool(std::string *summary);
  const Pool &pool() const { return pool_; }

  // Base case: the recovery firmware, which is built under the srtcm name in its own folder
  // so that bring-up loads it and configures the meters it uses
  SysCase base(const std::string &name) const;

  // Reset, scrub off, interrupts on, and a case run with the frames of its first phase
  CaseRun &begin(const SysCase &item, const Frames &frames);
  bool finish(std::string *summary);

  Bench &bench() { return *bench_; }
  CaseRun &run() { return *run_; }
  kn::RefModel &model() { return run_->model(); }
  VerilatedContext *context() { return context_.get(); }

  // Called after every clock edge during the whole case
  std::function<void()> on_tick;

  // More traffic after the first phase, waiting until every output has been seen
  void send(const Frames &frames, double load);
  void settle();
  void collect();

  // Register access and the error log
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t value);
  std::vector<LogEntry> pop_log();
  bool irq_seen() const { return irq_seen_; }

  // Write the flows of frames into the table in DRAM and the model, as software would
  void preload(const Frames &frames);

  // Configure the meters that frames will use, in the block and the model
  void configure_meters(const Frames &frames);

  // RAM model of an instance path such as "u_fsc.u_data"
  std::unique_ptr<KnRamBackdoor> ram(const std::string &path);

  // Rows of a RAM that changed since a snapshot
  std::vector<uint32_t> changed_rows(KnRamBackdoor &door, const std::map<uint32_t, std::vector<bool>> &before);

  // The packet buffer row whose cell holds bytes [offset, offset + 56) of a frame, or -1
  int find_cell(KnRamBackdoor &rows, const std::vector<uint8_t> &frame, size_t offset);

  // The recovery firmware image, for imem reloads and parity injection
  const kn::Image &image() const { return image_; }
  uint32_t meter_word() const;

  void fail(const std::string &text) { run_->fail(text); }
  void note(const std::string &text);

  // Check at the end that every free count is back at its reset value
  bool check_free = true;

 private:
  Options options_;
  std::string fw_root_;
  const kn_entry_fn *entries_ = nullptr;
  int argc_;
  char **argv_;
  Pool pool_;
  kn::Image image_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Bench> bench_;
  std::unique_ptr<CaseRun> run_;
  uint64_t last_progress_ = 0;
  bool irq_seen_ = false;
  std::set<unsigned> configured_;

  void check_free_counts();
};

// Bit layout of a SECDED row of 72-bit codewords, data first in each
inline uint32_t codeword_bit(unsigned word, unsigned bit) { return 72 * word + bit; }

}  // namespace recovery
}  // namespace systb
}  // namespace kn

#endif
