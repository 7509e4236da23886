# FENCE executes as a no-op
#include "kn_test.h"

TEST_BEGIN
  li x20, 1
  li x1, 9
  fence
  fence rw, rw
  fence iorw, iorw
  addi x1, x1, 1
  CHECK(x1, 10)
TEST_END(0x27)

KN_EXPECT_PASS(0x27)
