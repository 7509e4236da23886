// srTCM meter reference model
#include "kn_mtr_model.h"

#include <algorithm>

namespace kn {

namespace {

using u128 = unsigned __int128;

u128 full_bucket(uint32_t burst) { return u128{burst & kRateMask} << kTokenFrac; }

}  // namespace

unsigned meter_step(MeterState& meter, uint64_t timestamp, uint32_t bytes, unsigned precolor) {
  timestamp &= kTimeMask;

  // Refill only for a newer timestamp
  if (timestamp > meter.last) {
    const uint64_t dt = std::min<uint64_t>(timestamp - meter.last, kDtMax);
    const u128 added = u128{dt} * (meter.cir & kRateMask);
    const u128 committed_sum = u128{meter.tc} + added;
    const u128 committed = std::min(committed_sum, full_bucket(meter.cbs));
    const u128 excess = std::min(u128{meter.te} + (committed_sum - committed), full_bucket(meter.ebs));
    meter.tc = static_cast<uint64_t>(committed);
    meter.te = static_cast<uint64_t>(excess);
    meter.last = timestamp;
  }

  // Mark and charge
  const uint64_t need = uint64_t{bytes & 0xffffu} << kTokenFrac;
  const unsigned color = (precolor & 3u) == 3u ? unsigned{kRed} : (precolor & 3u);
  const bool may_green = !meter.aware || color == kGreen;
  const bool may_yellow = !meter.aware || color != kRed;
  if (may_green && meter.tc >= need) {
    meter.tc -= need;
    return kGreen;
  }
  if (may_yellow && meter.te >= need) {
    meter.te -= need;
    return kYellow;
  }
  return kRed;
}

MeterModel::MeterModel(unsigned count) : meters_(count) {}

void MeterModel::configure(unsigned index, uint32_t cir, uint32_t cbs, uint32_t ebs, bool aware) {
  MeterState& meter = meters_.at(index);
  meter.cir = cir & kRateMask;
  meter.cbs = cbs & kRateMask;
  meter.ebs = ebs & kRateMask;
  meter.aware = aware;
  meter.tc = static_cast<uint64_t>(full_bucket(meter.cbs));
  meter.te = static_cast<uint64_t>(full_bucket(meter.ebs));
  meter.last = 0;
  meter.lost = false;
  meter.known = true;
}

unsigned MeterModel::apply(unsigned index, uint64_t timestamp, uint32_t bytes, unsigned precolor) {
  MeterState& meter = meters_.at(index);
  if (meter.lost) return kRed;
  return meter_step(meter, timestamp, bytes, precolor);
}

// Full buckets and a cleared last update, as after a configure command
void MeterModel::restart(unsigned index) {
  MeterState& meter = meters_.at(index);
  meter.tc = static_cast<uint64_t>(full_bucket(meter.cbs));
  meter.te = static_cast<uint64_t>(full_bucket(meter.ebs));
  meter.last = 0;
  meter.known = !meter.lost;
}

void MeterModel::lose_configuration(unsigned index) {
  MeterState& meter = meters_.at(index);
  meter.lost = true;
  meter.known = false;
}

MeterJournal::MeterJournal(unsigned contexts) : rows_(contexts) {}

unsigned MeterJournal::request(MeterModel& meters, unsigned index, unsigned context, unsigned sequence,
                               unsigned call, bool reissued, uint64_t timestamp, uint32_t bytes,
                               unsigned precolor, bool* from_journal) {
  Row& row = rows_.at(context);
  sequence &= kSequenceMask;
  if (from_journal) *from_journal = false;

  // Refuse a call past the journal's depth, in every run
  if (call >= kJournalCalls) return kRefused;

  // A reissued call that an earlier run of the packet already made
  const bool same = row.valid && row.sequence == sequence;
  if (reissued && same && call < row.count) {
    if (from_journal) *from_journal = true;
    return row.colors[call];
  }

  // Charge, then journal the first call of a packet or the next call of the journaled one
  const unsigned color = meters.apply(index, timestamp, bytes, precolor);
  if (call == 0) {
    row.valid = true;
    row.sequence = sequence;
    row.count = 1;
    row.colors[0] = color;
  } else if (same && call == row.count) {
    row.colors[call] = color;
    row.count = call + 1;
  }
  return color;
}

}  // namespace kn
