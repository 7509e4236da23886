# A misaligned access outside dmem reports the misalignment
#include "kn_test.h"

TEST_BEGIN
  # Mark the bank so the retire read shows what ran before the fault
  lui x10, 0x1
  li x1, 0x0f0f0000 + 3
  sw x1, 80(x10)
  li x5, 0x802
  lw x3, 0(x5)
  KN_DONE(x0)

KN_EXPECT(3, 0, 0, 0, 0, 0)
KN_EXPECT_BANK(20, 0x0f0f0000 + 3)
