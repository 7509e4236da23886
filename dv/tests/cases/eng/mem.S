# Loads and stores in dmem and the bank
#include "kn_test.h"

  .data
  .align 2
word0:
  .word 0x80f17f01
word1:
  .word 0xdeadbeef
word2:
  .word 0
word3:
  .word 0

TEST_BEGIN
  lui x10, 0x1

  # Bank loads, byte j of the bank holding j
  li x20, 1
  lw x3, 0(x10)
  CHECK(x3, 0x03020100)
  li x20, 2
  lw x3, 124(x10)
  CHECK(x3, 0x7f7e7d7c)
  li x20, 3
  lh x3, 2(x10)
  CHECK(x3, 0x00000302)
  li x20, 4
  lhu x3, 6(x10)
  CHECK(x3, 0x00000706)
  li x20, 5
  lb x3, 5(x10)
  CHECK(x3, 0x00000005)
  li x20, 6
  lbu x3, 127(x10)
  CHECK(x3, 0x0000007f)

  # Sign and zero extension from dmem
  LOAD_ADDRESS(x11, word0)
  li x20, 7
  lb x3, 3(x11)
  CHECK(x3, 0xffffff80)
  li x20, 8
  lbu x3, 3(x11)
  CHECK(x3, 0x00000080)
  li x20, 9
  lb x3, 2(x11)
  CHECK(x3, 0xfffffff1)
  li x20, 10
  lh x3, 2(x11)
  CHECK(x3, 0xffff80f1)
  li x20, 11
  lhu x3, 2(x11)
  CHECK(x3, 0x000080f1)
  li x20, 12
  lh x3, 0(x11)
  CHECK(x3, 0x00007f01)
  li x20, 13
  lw x3, 4(x11)
  CHECK(x3, 0xdeadbeef)

  # Partial stores merge into the word
  li x20, 14
  li x1, 0x12345678
  sw x1, 8(x11)
  lw x3, 8(x11)
  CHECK(x3, 0x12345678)
  li x20, 15
  li x1, 0xab
  sb x1, 9(x11)
  lw x3, 8(x11)
  CHECK(x3, 0x1234ab78)
  li x20, 16
  li x1, 0xcdef
  sh x1, 10(x11)
  lw x3, 8(x11)
  CHECK(x3, 0xcdefab78)
  li x20, 17
  li x1, 0xffffff11
  sb x1, 12(x11)
  lw x3, 12(x11)
  CHECK(x3, 0x00000011)
  li x20, 18
  li x1, 0x99998888
  sh x1, 14(x11)
  lw x3, 12(x11)
  CHECK(x3, 0x88880011)

  # Bank stores, seen again at retire
  li x20, 19
  li x1, 0xcafef00d
  sw x1, 64(x10)
  lw x3, 64(x10)
  CHECK(x3, 0xcafef00d)
  li x20, 20
  li x1, 0x55
  sb x1, 127(x10)
  lw x3, 124(x10)
  CHECK(x3, 0x557e7d7c)
  li x20, 21
  li x1, 0xbeef
  sh x1, 2(x10)
  lw x3, 0(x10)
  CHECK(x3, 0xbeef0100)

  # Negative offset and x0 destination
  li x20, 22
  addi x12, x11, 4
  lw x3, -4(x12)
  CHECK(x3, 0x80f17f01)
  li x20, 23
  lw x0, 0(x10)
  CHECK(x0, 0)

  # Top of dmem
  li x20, 24
  li x5, 0x7fc
  li x1, 0xa1b2c3d4
  sw x1, 0(x5)
  lbu x3, 3(x5)
  CHECK(x3, 0xa1)
  lhu x3, 0x7fe(x0)
  CHECK(x3, 0xa1b2)

  # Store data taken from x0
  li x20, 25
  sw x0, 12(x11)
  lw x3, 12(x11)
  CHECK(x3, 0)
TEST_END(0x25)

KN_EXPECT_PASS(0x25)
KN_EXPECT_BANK(0, 0xbeef0100)
KN_EXPECT_BANK(16, 0xcafef00d)
KN_EXPECT_BANK(31, 0x557e7d7c)
KN_EXPECT_BANK(30, 0x7b7a7978)
