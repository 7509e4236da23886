// Flow-state testbench main
#include "kn_known.h"
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_coverage.h"
#include "kn_fs_cases.h"
#include "verilated.h"

int main(int argc, char **argv) {
  std::string only;
  std::string known_list;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--case=", 7) == 0) only = argv[i] + 7;
    if (std::strncmp(argv[i], "--known=", 8) == 0) known_list = argv[i] + 8;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(5);
  const char *verilator_args[] = {argv[0]};
  context->commandArgs(1, verilator_args);
  auto top = std::make_unique<Vkn_fs_tb>(context.get());
  kn::fs::FsBench bench(context.get(), top.get());

  // Run each case on a fresh reset and count it by its own errors
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned known = 0;
  for (const auto &test : kn::fs::all_cases()) {
    if (!only.empty() && only != test.name) continue;
    std::printf("case %s: started\n", test.name);
    std::fflush(stdout);
    const unsigned errors_before = bench.errors();
    const unsigned checks_before = bench.checks();
    test.run(bench);
    const unsigned errors = bench.errors() - errors_before;
    const unsigned checks = bench.checks() - checks_before;
    std::string reason;
    const bool listed = kn_known_failure(known_list, "test-fs", test.name, &reason);
    if (errors == 0 && checks > 0 && listed) {
      failed++;
      std::printf("case %s: FAIL (passes but is listed as a known failure)\n", test.name);
    } else if (listed) {
      known++;
      std::printf("case %s: known failure (%u errors in %u checks: %s)\n", test.name, errors,
                  checks, reason.c_str());
    } else if (errors == 0 && checks > 0) {
      passed++;
      std::printf("case %s: pass (%u checks, %llu cycles)\n", test.name, checks,
                  (unsigned long long)bench.cycle());
    } else {
      failed++;
      std::printf("case %s: FAIL (%u errors in %u checks)\n", test.name, errors, checks);
    }
    std::fflush(stdout);
  }
  top->final();
  kn_coverage_write(context.get());
  if (known) std::printf("%u known failures, listed in the known-failure list\n", known);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed || passed == 0 ? 1 : 0;
}
