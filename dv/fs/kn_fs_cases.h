// Flow-state case lists
#ifndef KN_FS_CASES_H
#define KN_FS_CASES_H

#include <cstdint>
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
const std::vector<NamedCase> &all_cases();

// First flow number of the insert-rate cases, so that they can run over another flow set
void set_insert_flow_base(uint32_t base);

}  // namespace fs
}  // namespace kn

#endif
