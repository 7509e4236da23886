// Coverage data of a testbench run
#pragma once

#include "kn_cover.h"
#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <climits>
#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

// Write the coverage counters of every model in a context to a file of its own. Call it before
// the models are deleted, because the counters live inside them. A build without coverage does
// nothing here. The file goes into KN_COVERAGE_DIR and is named after the program, the process
// and a count, because the system test runs each case in a process of its own. Nothing is
// printed, so that the bench's last line stays its summary.
inline void kn_coverage_write(VerilatedContext *context) {
#if VM_COVERAGE
  static unsigned written = 0;
  const char *folder = std::getenv("KN_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') return;
  char program[PATH_MAX] = "model";
  const ssize_t length = readlink("/proc/self/exe", program, sizeof(program) - 1);
  if (length > 0) program[length] = '\0';
  const std::string base = std::string(program).substr(std::string(program).rfind('/') + 1);
  const std::string name = std::string(folder) + "/" + base + "-" + std::to_string(getpid()) + "-" +
                           std::to_string(written++) + ".dat";

  // Add the bench's own cover points beside the model's, then zero them once written. Keep each
  // count across its insert, because Verilator zeroes a counter when it takes it.
  VerilatedCovContext *coverage = context->coveragep();
  KnCover &cover = KnCover::get();
  const std::string page = "v_user/" + cover.bench();
  for (auto &entry : cover.points()) {
    const uint32_t count = entry.second.count;
    coverage->_inserti(&entry.second.count);
    coverage->_insertf(entry.second.file.c_str(), entry.second.line);
    coverage->_insertp("page", page.c_str(), "comment", entry.first.c_str(), "hier",
                       cover.bench().c_str());
    entry.second.count = count;
  }
  coverage->write(name);

  // Forget the written points, because a bench that builds its next model in the same context
  // would otherwise write this model's counters again after it is deleted
  context->coveragep()->clear();
  for (auto &entry : cover.points()) entry.second.count = 0;
#else
  (void)context;
#endif
}
