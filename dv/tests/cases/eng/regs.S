# Register state at dispatch
#include "kn_test.h"

TEST_BEGIN
  # Every register but sp starts at zero
  bne x1, x0, fail
  bne x3, x0, fail
  bne x4, x0, fail
  bne x5, x0, fail
  bne x6, x0, fail
  bne x7, x0, fail
  bne x8, x0, fail
  bne x9, x0, fail
  bne x10, x0, fail
  bne x11, x0, fail
  bne x12, x0, fail
  bne x13, x0, fail
  bne x14, x0, fail
  bne x15, x0, fail
  bne x16, x0, fail
  bne x17, x0, fail
  bne x18, x0, fail
  bne x19, x0, fail
  bne x20, x0, fail
  bne x21, x0, fail
  bne x22, x0, fail
  bne x23, x0, fail
  bne x24, x0, fail
  bne x25, x0, fail
  bne x26, x0, fail
  bne x27, x0, fail
  bne x28, x0, fail
  bne x29, x0, fail
  bne x30, x0, fail
  bne x31, x0, fail
  li x29, 0x800
  bne x2, x29, fail

  # Leave every register dirty for the next packet on this thread
  li x20, 1
  li x1, -1
  mv x3, x1
  mv x4, x1
  mv x5, x1
  mv x31, x1
TEST_END(0x26)

KN_EXPECT_PASS(0x26)
