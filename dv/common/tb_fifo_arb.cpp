// FIFO and arbiter test

#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vtb_fifo_arb.h"
#include "kn_coverage.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycleLimit = 300000;

int passed = 0;
int failed = 0;

void check(bool ok, uint64_t cycle, const char* what, uint64_t expected, uint64_t seen) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  if (failed <= 20) {
    std::printf("FAIL cycle %" PRIu64 " %s: expected %" PRIx64 " seen %" PRIx64 "\n", cycle, what,
                expected, seen);
  }
}

// Reference round-robin arbiter
struct ArbiterModel {
  int size;
  int pointer = 0;

  explicit ArbiterModel(int size_) : size(size_) {}

  int grant(uint64_t request) const {
    for (int step = 0; step < size; ++step) {
      int index = (pointer + step) % size;
      if ((request >> index) & 1) return index;
    }
    return -1;
  }

  void accept(uint64_t request) {
    int winner = grant(request);
    if (winner >= 0) pointer = (winner + 1) % size;
  }
};

using Word = std::array<uint32_t, 3>;

struct FifoModel {
  size_t depth;
  std::deque<Word> entries;
  uint64_t pops = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->randReset(2);
  context->randSeed(16);
  context->commandArgs(argc, argv);
  std::unique_ptr<Vtb_fifo_arb> top(new Vtb_fifo_arb(context.get()));
  std::mt19937_64 random(0xf1f0);

  FifoModel small{8, {}, 0};
  FifoModel large{128, {}, 0};
  ArbiterModel arb16(16);
  ArbiterModel arb64(64);
  uint64_t cycle = 0;
  uint64_t released_at = 0;

  auto tick = [&]() {
    if (++cycle > kCycleLimit) {
      std::printf("FAIL watchdog: more than %" PRIu64 " cycles\n", kCycleLimit);
      std::exit(2);
    }
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
  };

  auto reset = [&](int cycles) {
    top->rst_n = 0;
    top->small_in_valid = 0;
    top->large_in_valid = 0;
    top->arb16_req = 0;
    top->arb64_req = 0;
    top->eval();
    check(!top->sync2_rst_n && !top->sync3_rst_n, cycle, "synchronized reset asserted at once", 0,
          top->sync2_rst_n | top->sync3_rst_n);
    for (int count = 0; count < cycles; ++count) tick();
    top->rst_n = 1;
    released_at = cycle;
    small.entries.clear();
    large.entries.clear();
    arb16.pointer = 0;
    arb64.pointer = 0;
  };

  // Start with rst_n high so that the first reset is a falling edge
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  reset(3);

  // Phases: random traffic, then both sides always willing
  const int kPhases = 12;
  for (int phase = 0; phase < kPhases; ++phase) {
    bool streaming = phase % 4 == 3;
    int in_percent = streaming ? 100 : static_cast<int>(20 + random() % 70);
    int out_percent = streaming ? 100 : static_cast<int>(20 + random() % 70);
    int request_percent = static_cast<int>(5 + random() % 90);
    bool hold_requests = phase % 3 == 1;
    uint64_t held16 = random() & 0xffff;
    uint64_t held64 = random();
    uint64_t small_pops_before = 0;
    uint64_t large_pops_before = 0;

    for (int step = 0; step < 4000; ++step) {
      bool first_after_reset = step == 0 && phase == 0;
      if (!streaming && step > 0 && random() % 1500 == 0) {
        reset(1 + static_cast<int>(random() % 3));
        first_after_reset = true;
      }
      if (streaming && step == 3000) {
        small_pops_before = small.pops;
        large_pops_before = large.pops;
      }

      // Drive inputs
      Word large_word = {static_cast<uint32_t>(random()), static_cast<uint32_t>(random()),
                         static_cast<uint32_t>(random() & 0xff)};
      uint16_t small_word = static_cast<uint16_t>(random());
      bool second_after_reset = cycle - released_at == 1;
      top->small_in_valid = first_after_reset || second_after_reset ||
                            static_cast<int>(random() % 100) < in_percent;
      top->small_in_data = small_word;
      top->large_in_valid = first_after_reset || second_after_reset ||
                            static_cast<int>(random() % 100) < in_percent;
      for (int word = 0; word < 3; ++word) top->large_in_data[word] = large_word[word];
      top->small_out_ready = static_cast<int>(random() % 100) < out_percent;
      top->large_out_ready = static_cast<int>(random() % 100) < out_percent;

      uint64_t request16 = 0;
      uint64_t request64 = 0;
      for (int bit = 0; bit < 64; ++bit) {
        if (static_cast<int>(random() % 100) < request_percent) request64 |= 1ull << bit;
      }
      request16 = request64 >> 48;
      if (hold_requests) {
        request16 = held16;
        request64 = held64;
      }
      top->arb16_req = static_cast<uint16_t>(request16);
      top->arb64_req = request64;
      top->arb16_advance = random() % 4 != 0;
      top->arb64_advance = random() % 4 != 0;
      top->eval();

      // Check outputs against the models
      uint64_t since_release = cycle - released_at;
      check(top->sync2_rst_n == (since_release >= 2), cycle, "two-stage reset release",
            since_release >= 2, top->sync2_rst_n);
      check(top->sync3_rst_n == (since_release >= 3), cycle, "three-stage reset release",
            since_release >= 3, top->sync3_rst_n);
      check(top->small_count == small.entries.size(), cycle, "small count", small.entries.size(),
            top->small_count);
      check(top->large_count == large.entries.size(), cycle, "large count", large.entries.size(),
            top->large_count);
      bool small_room = since_release >= 1 && small.entries.size() < small.depth;
      bool large_room = since_release >= 1 && large.entries.size() < large.depth;
      check(top->small_in_ready == small_room, cycle, "small in_ready", small_room,
            top->small_in_ready);
      check(top->large_in_ready == large_room, cycle, "large in_ready", large_room,
            top->large_in_ready);
      check(top->small_out_valid == !small.entries.empty(), cycle, "small out_valid",
            !small.entries.empty(), top->small_out_valid);
      if (second_after_reset) {
        check(top->small_in_ready && top->large_in_ready, cycle, "push taken in second cycle", 1,
              top->small_in_ready & top->large_in_ready);
      }
      if (first_after_reset) {
        check(!top->small_in_ready && !top->large_in_ready, cycle, "in_ready low after reset", 0,
              top->small_in_ready | top->large_in_ready);
      }
      if (top->small_out_valid && !small.entries.empty()) {
        check(top->small_out_data == small.entries.front()[0], cycle, "small out_data",
              small.entries.front()[0], top->small_out_data);
      }
      if (top->large_out_valid) {
        bool present = !large.entries.empty();
        check(present, cycle, "large out_valid while empty", 0, 1);
        if (present) {
          const Word& front = large.entries.front();
          uint64_t expected_low = front[0] | (static_cast<uint64_t>(front[1]) << 32);
          uint64_t seen_low = top->large_out_data[0] | (static_cast<uint64_t>(top->large_out_data[1]) << 32);
          check(expected_low == seen_low && front[2] == top->large_out_data[2], cycle,
                "large out_data", expected_low, seen_low);
        }
      }

      int expected16 = arb16.grant(request16);
      int expected64 = arb64.grant(request64);
      uint64_t grant16 = expected16 < 0 ? 0 : 1ull << expected16;
      uint64_t grant64 = expected64 < 0 ? 0 : 1ull << expected64;
      check(top->arb16_grant == grant16, cycle, "arb16 grant", grant16, top->arb16_grant);
      check(top->arb64_grant == grant64, cycle, "arb64 grant", grant64, top->arb64_grant);
      if (expected16 >= 0) {
        check(top->arb16_grant_index == expected16, cycle, "arb16 index", expected16,
              top->arb16_grant_index);
      }
      if (expected64 >= 0) {
        check(top->arb64_grant_index == expected64, cycle, "arb64 index", expected64,
              top->arb64_grant_index);
      }

      // Update the models with this cycle's transfers
      if (top->small_out_valid && top->small_out_ready && !small.entries.empty()) {
        small.entries.pop_front();
        ++small.pops;
      }
      if (top->large_out_valid && top->large_out_ready && !large.entries.empty()) {
        large.entries.pop_front();
        ++large.pops;
      }
      if (top->small_in_valid && top->small_in_ready) small.entries.push_back(Word{small_word, 0, 0});
      if (top->large_in_valid && top->large_in_ready) large.entries.push_back(large_word);
      if (top->arb16_advance) arb16.accept(request16);
      if (top->arb64_advance) arb64.accept(request64);

      tick();
    }

    if (streaming) {
      check(small.pops - small_pops_before == 1000, cycle, "small streaming pops in 1000 cycles",
            1000, small.pops - small_pops_before);
      check(large.pops - large_pops_before == 1000, cycle, "large streaming pops in 1000 cycles",
            1000, large.pops - large_pops_before);
    }
    std::printf("fifo_arb: phase %d done at cycle %" PRIu64 ", %d passed, %d failed so far\n", phase,
                cycle, passed, failed);
  }

  kn_coverage_write(context.get());
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
