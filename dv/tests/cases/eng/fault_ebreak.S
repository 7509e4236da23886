# EBREAK
#include "kn_test.h"

TEST_BEGIN
  # Mark the bank so the retire read shows what ran before the fault
  lui x10, 0x1
  li x1, 0x0f0f0000 + 6
  sw x1, 80(x10)
  ebreak
  KN_DONE(x0)

KN_EXPECT(6, 0, 0, 0, 0, 0)
KN_EXPECT_BANK(20, 0x0f0f0000 + 6)
