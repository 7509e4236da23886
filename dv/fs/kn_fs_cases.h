// Flow-state case lists
#ifndef KN_FS_CASES_H
#define KN_FS_CASES_H

#include <cstdint>
#include <string>
#include <vector>

#include "kn_fs_bench.h"

namespace kn {
namespace fs {

struct NamedCase {
  const char *name;
  void (*run)(FsBench &bench);
};

// Cases of each case file, joined in run order by all_cases
std::vector<NamedCase> with_lookup_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_integrity_cases(std::vector<NamedCase> cases);
const std::vector<NamedCase> &cache_cases();
std::vector<NamedCase> with_age_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_race_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_partner_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_partner_race_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_dram_cases(std::vector<NamedCase> cases);
std::vector<NamedCase> with_write_cases(std::vector<NamedCase> cases);
const std::vector<NamedCase> &all_cases();

// First flow number of the insert-rate cases, so that they can run over another flow set
void set_insert_flow_base(uint32_t base);

// Hold a measured rate to a regression floor, a figure that the design has already reached and
// not a requirement, compared at the decimals of the printed figure. A rate in cycles per item
// (two decimals) may not be above its floor, a rate per cycle (four decimals) not below it.
void expect_cycles_floor(FsBench &bench, const std::string &item, double cycles, double floor);
void expect_rate_floor(FsBench &bench, const std::string &item, double per_cycle, double floor);

}  // namespace fs
}  // namespace kn

#endif
