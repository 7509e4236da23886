# Multiply and divide
#include "kn_test.h"

TEST_BEGIN
  TEST_RR(1, mul, 0x00000015, 0x00000003, 0x00000007)
  TEST_RR(2, mul, 0x00000001, 0xffffffff, 0xffffffff)
  TEST_RR(3, mul, 0x00000000, 0x80000000, 0x00000002)
  TEST_RR(4, mul, 0x242d2080, 0x12345678, 0x9abcdef0)
  TEST_RR(5, mulh, 0x00000000, 0xffffffff, 0xffffffff)
  TEST_RR(6, mulh, 0x40000000, 0x80000000, 0x80000000)
  TEST_RR(7, mulh, 0xffffffff, 0xfffffffe, 0x00000003)
  TEST_RR(8, mulh, 0x3fffffff, 0x7fffffff, 0x7fffffff)
  TEST_RR(9, mulh, 0xf8cc93d6, 0x12345678, 0x9abcdef0)
  TEST_RR(10, mulhsu, 0xffffffff, 0xffffffff, 0xffffffff)
  TEST_RR(11, mulhsu, 0x00000001, 0x00000002, 0xffffffff)
  TEST_RR(12, mulhsu, 0x80000000, 0x80000000, 0xffffffff)
  TEST_RR(13, mulhsu, 0x0b00ea4e, 0x12345678, 0x9abcdef0)
  TEST_RR(14, mulhu, 0xfffffffe, 0xffffffff, 0xffffffff)
  TEST_RR(15, mulhu, 0x00000001, 0x80000000, 0x00000002)
  TEST_RR(16, mulhu, 0x0b00ea4e, 0x12345678, 0x9abcdef0)
  TEST_RR(17, div, 0x00000003, 20, 6)
  TEST_RR(18, div, 0xfffffffd, -20, 6)
  TEST_RR(19, div, 0xfffffffd, 20, -6)
  TEST_RR(20, div, 0x00000003, -20, -6)
  TEST_RR(21, div, 0xffffffff, 7, 0)
  TEST_RR(22, div, 0x80000000, 0x80000000, -1)
  TEST_RR(23, divu, 0x00000003, 20, 6)
  TEST_RR(24, divu, 0x7fffffff, 0xffffffff, 2)
  TEST_RR(25, divu, 0xffffffff, 7, 0)
  TEST_RR(26, rem, 0x00000002, 20, 6)
  TEST_RR(27, rem, 0xfffffffe, -20, 6)
  TEST_RR(28, rem, 0x00000002, 20, -6)
  TEST_RR(29, rem, 0xfffffffe, -20, -6)
  TEST_RR(30, rem, 0x00000007, 7, 0)
  TEST_RR(31, rem, 0x00000000, 0x80000000, -1)
  TEST_RR(32, remu, 0x00000002, 20, 6)
  TEST_RR(33, remu, 0x00000005, 0xffffffff, 10)
  TEST_RR(34, remu, 0x00000007, 7, 0)

  # Back-to-back divides into one register
  li x20, 35
  li x1, 1000
  li x2, 7
  divu x3, x1, x2
  divu x3, x3, x2
  remu x3, x3, x2
  CHECK(x3, 6)

  # Multiply into x0
  li x20, 36
  mul x0, x1, x2
  div x0, x1, x2
  CHECK(x0, 0)
TEST_END(0x24)

KN_EXPECT_PASS(0x24)
