# Register-register ALU
#include "kn_test.h"

TEST_BEGIN
  TEST_RR(1, add, 0x00000000, 0x00000000, 0x00000000)
  TEST_RR(2, add, 0x00000002, 0x00000001, 0x00000001)
  TEST_RR(3, add, 0x0000000a, 0x00000003, 0x00000007)
  TEST_RR(4, add, 0x00000000, 0xffffffff, 0x00000001)
  TEST_RR(5, add, 0x80000000, 0x7fffffff, 0x00000001)
  TEST_RR(6, add, 0x00000000, 0x80000000, 0x80000000)
  TEST_RR(7, sub, 0xffffffff, 0x00000000, 0x00000001)
  TEST_RR(8, sub, 0x7fffffff, 0x80000000, 0x00000001)
  TEST_RR(9, sub, 0x00000007, 0x0000000d, 0x00000006)
  TEST_RR(10, sll, 0x80000000, 0x00000001, 0x0000001f)
  TEST_RR(11, sll, 0x90909080, 0x21212121, 0x00000007)
  TEST_RR(12, sll, 0x23456780, 0x12345678, 0xffffffe4)
  TEST_RR(13, slt, 0x00000001, 0xffffffff, 0x00000001)
  TEST_RR(14, slt, 0x00000000, 0x00000001, 0xffffffff)
  TEST_RR(15, slt, 0x00000001, 0x80000000, 0x7fffffff)
  TEST_RR(16, slt, 0x00000000, 0x00000005, 0x00000005)
  TEST_RR(17, sltu, 0x00000001, 0x00000001, 0xffffffff)
  TEST_RR(18, sltu, 0x00000000, 0xffffffff, 0x00000001)
  TEST_RR(19, sltu, 0x00000000, 0x00000000, 0x00000000)
  TEST_RR(20, xor, 0xf00ff00f, 0xff00ff00, 0x0f0f0f0f)
  TEST_RR(21, srl, 0x00000001, 0x80000000, 0x0000001f)
  TEST_RR(22, srl, 0x40000000, 0x80000000, 0x00000001)
  TEST_RR(23, srl, 0x7fffffff, 0xffffffff, 0x00000021)
  TEST_RR(24, sra, 0xc0000000, 0x80000000, 0x00000001)
  TEST_RR(25, sra, 0xffffffff, 0x80000000, 0x0000001f)
  TEST_RR(26, sra, 0x00000001, 0x7fffffff, 0x0000001e)
  TEST_RR(27, sra, 0xff030303, 0x81818181, 0x00000007)
  TEST_RR(28, or, 0xff0fff0f, 0xff00ff00, 0x0f0f0f0f)
  TEST_RR(29, and, 0x0f000f00, 0xff00ff00, 0x0f0f0f0f)

  # Source and destination in one register
  li x20, 30
  li x1, 0x40000000
  add x1, x1, x1
  CHECK(x1, 0x80000000)
  li x20, 31
  sub x1, x1, x1
  CHECK(x1, 0)

  # x0 as destination and source
  li x20, 32
  li x1, 5
  li x2, 7
  add x0, x1, x2
  CHECK(x0, 0)
  li x20, 33
  add x3, x0, x1
  CHECK(x3, 5)
TEST_END(0x21)

KN_EXPECT_PASS(0x21)
