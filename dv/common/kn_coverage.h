// Coverage data of a testbench run
#pragma once

#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>
#endif

// Write the coverage counters of every model in a context to its own file. Call it before the
// models are deleted, because the counters live inside them. A build without coverage does
// nothing here. The folder is KN_COVERAGE_DIR and the file is named after KN_COVERAGE_TEST,
// the process and a count, because the system test runs each case in a process of its own.
inline void kn_coverage_write(VerilatedContext *context) {
#if VM_COVERAGE
  static unsigned written = 0;
  const char *folder = std::getenv("KN_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') return;
  const char *test = std::getenv("KN_COVERAGE_TEST");
  const std::string name = std::string(folder) + "/" + (test != nullptr && *test ? test : "test") + "-" +
                           std::to_string(getpid()) + "-" + std::to_string(written++) + ".dat";
  context->coveragep()->write(name);
  std::printf("coverage: counters written to %s\n", name.c_str());
#else
  (void)context;
#endif
}
