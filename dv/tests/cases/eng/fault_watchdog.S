# Watchdog expiry after exactly 256 instructions
#include "kn_test.h"

TEST_BEGIN
  # One instruction, then a three-instruction loop
  lui x10, 0x1
1:
  addi x5, x5, 1
  sw x5, 64(x10)
  j 1b

# 255 loop instructions are 85 passes, so the last store wrote 85
KN_EXPECT(1, 0, 0, 0, 0, 256)
KN_EXPECT_BANK(16, 85)
