// srTCM meter reference model
#ifndef KN_MTR_MODEL_H
#define KN_MTR_MODEL_H

#include <cstdint>
#include <vector>

namespace kn {

enum MeterColor : unsigned { kGreen = 0, kYellow = 1, kRed = 2, kRefused = 3 };

constexpr unsigned kMeters = 16384;
constexpr unsigned kTokenFrac = 16;
constexpr uint64_t kTokenMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kDtMax = (uint64_t{1} << 32) - 1;
constexpr uint32_t kRateMask = (1u << 24) - 1;

struct MeterState {
  uint32_t cir = 0;
  uint32_t cbs = 0;
  uint32_t ebs = 0;
  bool aware = false;
  uint64_t tc = 0;
  uint64_t te = 0;
  uint64_t last = 0;

  // Set when the configuration is lost to an uncorrectable error
  bool lost = false;

  // Tokens and last can be predicted. A meter that was never configured, or that had
  // operations cut short by a reset, cannot.
  bool known = false;
};

class MeterModel {
 public:
  explicit MeterModel(unsigned count = kMeters);

  void configure(unsigned index, uint32_t cir, uint32_t cbs, uint32_t ebs, bool aware);
  unsigned apply(unsigned index, uint64_t timestamp, uint32_t bytes, unsigned precolor);

  // Uncorrectable errors in the stored row
  void restart(unsigned index);
  void lose_configuration(unsigned index);

  // The meter keeps its configuration but its tokens can no longer be predicted
  void forget(unsigned index) { meters_.at(index).known = false; }

  const MeterState& state(unsigned index) const { return meters_.at(index); }
  unsigned size() const { return static_cast<unsigned>(meters_.size()); }

 private:
  std::vector<MeterState> meters_;
};

constexpr unsigned kJournalContexts = 256;
constexpr unsigned kJournalCalls = 4;
constexpr unsigned kSequenceMask = 511;

// Colors that each context's packet got, so that a reissued packet gets them again
class MeterJournal {
 public:
  explicit MeterJournal(unsigned contexts = kJournalContexts);

  // A first-run dispatch gives the context to a new packet and drops its row
  void dispatch(unsigned context) { rows_.at(context).valid = false; }

  // One packet's meter call. call is the packet's call number, counted from 0. A call past the
  // journal's depth is refused. The answer comes from the journal, with no meter changed, when
  // *from_journal is set on return.
  unsigned request(MeterModel& meters, unsigned index, unsigned context, unsigned sequence, unsigned call,
                   bool reissued, uint64_t timestamp, uint32_t bytes, unsigned precolor,
                   bool* from_journal = nullptr);

  bool valid(unsigned context) const { return rows_.at(context).valid; }

 private:
  struct Row {
    bool valid = false;
    unsigned sequence = 0;
    unsigned count = 0;
    unsigned colors[kJournalCalls] = {};
  };
  std::vector<Row> rows_;
};

// One operation on a bare state, for tests that do not need a meter table
unsigned meter_step(MeterState& meter, uint64_t timestamp, uint32_t bytes, unsigned precolor);

}  // namespace kn

#endif
