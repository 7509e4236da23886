// srTCM model against hand-computed cases
#include <cinttypes>
#include <cstdio>

#include "kn_mtr_model.h"

using kn::MeterModel;

namespace {

unsigned passed = 0;
unsigned failed = 0;

const char* color_name(unsigned color) {
  static const char* names[] = {"green", "yellow", "red", "?"};
  return names[color & 3];
}

void expect_color(const char* name, unsigned seen, unsigned expected) {
  if (seen == expected) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s: color %s, expected %s\n", name, color_name(seen), color_name(expected));
}

void expect_state(const char* name, const MeterModel& model, unsigned index, uint64_t tc, uint64_t te,
                  uint64_t last) {
  const kn::MeterState& meter = model.state(index);
  if (meter.tc == tc && meter.te == te && meter.last == last) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s: Tc %" PRIu64 " Te %" PRIu64 " last %" PRIu64 ", expected %" PRIu64 " %" PRIu64
              " %" PRIu64 "\n",
              name, meter.tc, meter.te, meter.last, tc, te, last);
}

constexpr uint64_t bytes(uint64_t count) { return count << 16; }

// 1 Gb/s is 8,192 units, one eighth of a byte per nanosecond
void refill_and_order() {
  std::printf("case refill_and_order\n");
  MeterModel model(4);
  model.configure(1, 8192, 1000, 2000, false);
  expect_state("configure", model, 1, bytes(1000), bytes(2000), 0);

  expect_color("full bucket green", model.apply(1, 100, 500, kn::kGreen), kn::kGreen);
  expect_state("after green", model, 1, bytes(500), bytes(2000), 100);

  expect_color("equal time yellow", model.apply(1, 100, 600, kn::kGreen), kn::kYellow);
  expect_state("equal time adds nothing", model, 1, bytes(500), bytes(1400), 100);

  expect_color("older time yellow", model.apply(1, 50, 1400, kn::kGreen), kn::kYellow);
  expect_state("older time keeps last", model, 1, bytes(500), 0, 100);

  expect_color("older time green", model.apply(1, 50, 1, kn::kGreen), kn::kGreen);

  // 1,000 ns at 1/8 byte per ns is 125 bytes, and red charges nothing
  expect_color("red", model.apply(1, 1100, 700, kn::kGreen), kn::kRed);
  expect_state("after red", model, 1, bytes(624), 0, 1100);

  // 8,000 ns gives 1,000 bytes, 376 of which fit in C and 624 overflow into E
  expect_color("overflow to excess", model.apply(1, 9100, 0, kn::kGreen), kn::kGreen);
  expect_state("after overflow", model, 1, bytes(1000), bytes(624), 9100);
  expect_state("other meter untouched", model, 2, 0, 0, 0);
}

void fractional_rate() {
  std::printf("case fractional_rate\n");
  MeterModel model(2);
  model.configure(0, 1, 1, 0, false);
  expect_color("drain", model.apply(0, 0, 1, kn::kGreen), kn::kGreen);
  expect_state("drained", model, 0, 0, 0, 0);
  expect_color("one unit short", model.apply(0, 65535, 1, kn::kGreen), kn::kRed);
  expect_state("65535 units", model, 0, 65535, 0, 65535);
  expect_color("exactly one byte", model.apply(0, 65536, 1, kn::kGreen), kn::kGreen);
  expect_state("empty again", model, 0, 0, 0, 65536);
}

void saturation() {
  std::printf("case saturation\n");
  MeterModel model(2);

  // Drain C to 255 bytes at time zero, where no refill happens
  model.configure(0, 1, 0xffffff, 0, false);
  for (unsigned i = 0; i < 256; i++) model.apply(0, 0, 65535, kn::kGreen);
  expect_state("drained to 255 bytes", model, 0, bytes(255), 0, 0);

  // dt of 2^33 counts as 2^32 - 1
  const uint64_t t = uint64_t{1} << 33;
  expect_color("saturated dt", model.apply(0, t, 1, kn::kGreen), kn::kGreen);
  expect_state("saturated dt tokens", model, 0, 4311678975ull - 65536, 0, t);

  // Largest rate and bursts over the longest idle time fill both buckets exactly
  model.configure(1, 0xffffff, 0xffffff, 0xffffff, false);
  model.apply(1, 0, 65535, kn::kGreen);
  model.apply(1, 0, 65535, kn::kYellow);
  const uint64_t end = (uint64_t{1} << 48) - 1;
  expect_color("long idle", model.apply(1, end, 0, kn::kGreen), kn::kGreen);
  expect_state("full after long idle", model, 1, bytes(0xffffff), bytes(0xffffff), end);
}

void color_modes() {
  std::printf("case color_modes\n");
  MeterModel model(8);

  // Color-blind ignores the pre-color
  model.configure(0, 0, 100, 100, false);
  expect_color("blind red precolor", model.apply(0, 1, 10, kn::kRed), kn::kGreen);
  expect_color("blind precolor 3", model.apply(0, 2, 10, 3), kn::kGreen);

  // Color-aware
  model.configure(1, 0, 100, 100, true);
  expect_color("aware green", model.apply(1, 1, 10, kn::kGreen), kn::kGreen);
  expect_color("aware yellow uses E", model.apply(1, 2, 10, kn::kYellow), kn::kYellow);
  expect_state("aware yellow charged E", model, 1, bytes(90), bytes(90), 2);
  expect_color("aware red", model.apply(1, 3, 10, kn::kRed), kn::kRed);
  expect_color("aware precolor 3 is red", model.apply(1, 4, 10, 3), kn::kRed);
  expect_state("aware red charges nothing", model, 1, bytes(90), bytes(90), 4);
  expect_color("aware drain C", model.apply(1, 5, 85, kn::kGreen), kn::kGreen);
  expect_color("aware green falls to yellow", model.apply(1, 6, 20, kn::kGreen), kn::kYellow);
  expect_color("aware yellow without E", model.apply(1, 7, 75, kn::kYellow), kn::kRed);
  expect_state("aware end", model, 1, bytes(5), bytes(70), 7);
}

void errors() {
  std::printf("case errors\n");
  MeterModel model(2);
  model.configure(0, 8192, 300, 400, false);
  model.apply(0, 10, 250, kn::kGreen);
  model.apply(0, 10, 350, kn::kGreen);
  expect_state("before restart", model, 0, bytes(50), bytes(50), 10);
  model.restart(0);
  expect_color("restart full", model.apply(0, 20, 300, kn::kGreen), kn::kGreen);
  expect_state("after restart", model, 0, 0, bytes(400), 20);

  model.lose_configuration(0);
  expect_color("lost configuration", model.apply(0, 30, 1, kn::kGreen), kn::kRed);
  model.configure(0, 8192, 300, 400, false);
  expect_color("configured again", model.apply(0, 40, 1, kn::kGreen), kn::kGreen);
}

}  // namespace

int main() {
  refill_and_order();
  fractional_rate();
  saturation();
  color_modes();
  errors();
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
