# A third emit
#include "kn_test.h"

TEST_BEGIN
  # Mark the bank so the retire read shows what ran before the fault
  lui x10, 0x1
  li x1, 0x0f0f0000 + 7
  sw x1, 80(x10)
  li x2, 0x11
  KN_EMIT(x2)
  li x2, 0x22
  KN_EMIT(x2)
  li x2, 0x33
  KN_EMIT(x2)
  KN_DONE(x0)

KN_EXPECT(7, 2, 0x11, 0x22, 0, 0)
KN_EXPECT_BANK(20, 0x0f0f0000 + 7)
