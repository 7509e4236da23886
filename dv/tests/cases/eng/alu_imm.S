# Register-immediate ALU, LUI and AUIPC
#include "kn_test.h"

TEST_BEGIN
  TEST_RI(1, addi, 0x00000000, 0x00000000, 0)
  TEST_RI(2, addi, 0x00000000, 0x00000001, -1)
  TEST_RI(3, addi, 0x80000000, 0x7fffffff, 1)
  TEST_RI(4, addi, 0xfffff800, 0x00000000, -2048)
  TEST_RI(5, addi, 0x000007ff, 0x00000000, 2047)
  TEST_RI(6, slti, 0x00000001, 0xffffffff, 0)
  TEST_RI(7, slti, 0x00000000, 0x00000000, -1)
  TEST_RI(8, sltiu, 0x00000001, 0x00000000, -1)
  TEST_RI(9, sltiu, 0x00000000, 0xffffffff, 1)
  TEST_RI(10, xori, 0xff00f00f, 0x00ff0f00, -241)
  TEST_RI(11, ori, 0xff00fff0, 0xff00ff00, 0x0f0)
  TEST_RI(12, andi, 0x00000700, 0xff00ff00, 0x70f)
  TEST_RI(13, andi, 0xff00ff00, 0xff00ff00, -1)
  TEST_RI(14, slli, 0x80000000, 0x00000001, 31)
  TEST_RI(15, slli, 0x48484000, 0x21212121, 14)
  TEST_RI(16, srli, 0x01000000, 0x80000000, 7)
  TEST_RI(17, srli, 0x00000001, 0xffffffff, 31)
  TEST_RI(18, srai, 0xff000000, 0x80000000, 7)
  TEST_RI(19, srai, 0x00000000, 0x7fffffff, 31)
  TEST_RI(20, srai, 0xffffffff, 0x81818181, 31)

  li x20, 21
  lui x3, 0xfffff
  CHECK(x3, 0xfffff000)
  li x20, 22
  lui x3, 0x12345
  CHECK(x3, 0x12345000)

  # AUIPC against the absolute address of its own label
  li x20, 23
1:
  auipc x3, 0x1
  LOAD_ADDRESS(x29, 1b)
  li x30, 0x1000
  add x29, x29, x30
  bne x3, x29, fail

  li x20, 24
  addi x0, x0, 5
  lui x0, 0x1
  CHECK(x0, 0)
  TEST_RI(25, sltiu, 0x00000001, 0x00000000, 1)
TEST_END(0x22)

KN_EXPECT_PASS(0x22)
