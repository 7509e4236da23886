# done, meter and emit
#include "kn_test.h"

TEST_BEGIN
  lui x10, 0x1

  # First result word
  li x1, 0xa5a50001
  KN_EMIT(x1)

  # The meter timestamp is taken at dispatch, so clearing bank word 2 changes nothing
  sw x0, 8(x10)

  # The test meter answers (index + bytes + pre-color + timestamp bits 7:0) mod 3
  li x20, 1
  li x1, 0x12345
  li x2, 0x30040
  KN_METER(x3, x1, x2)
  CHECK(x3, 2)
  li x20, 2
  li x1, 0xffffc003
  li x2, 0xfffc0005
  KN_METER(x4, x1, x2)
  CHECK(x4, 1)
  li x20, 3
  li x1, 6
  li x2, 1
  KN_METER(x0, x1, x2)
  CHECK(x0, 0)
  li x20, 4
  li x1, 0x3fff
  li x2, 0x2ffff
  KN_METER(x1, x1, x2)
  CHECK(x1, 1)
TEST_END(0x75)

KN_EXPECT(0, 2, 0xa5a50001, KN_PASS_WORD, 0x75, 0)
KN_EXPECT_BANK(2, 0)
