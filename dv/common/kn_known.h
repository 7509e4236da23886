// Known failing test cases
#pragma once

#include <fstream>
#include <sstream>
#include <string>

// Look a case up in the known-failure list. Each line holds a test target, a case name and
// the reason, and the README's known-issues list carries the same lines.
inline bool kn_known_failure(const std::string &list, const std::string &target,
                             const std::string &name, std::string *reason) {
  std::ifstream file(list);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string listed_target, listed_name;
    fields >> listed_target >> listed_name;
    if (listed_target != target || listed_name != name) continue;
    fields >> std::ws;
    std::getline(fields, *reason);
    return true;
  }
  return false;
}
