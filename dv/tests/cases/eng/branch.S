# Branches and jumps
#include "kn_test.h"

TEST_BEGIN
  TEST_BR_TAKEN(1, beq, 5, 5)
  TEST_BR_NOT_TAKEN(2, beq, 5, 6)
  TEST_BR_TAKEN(3, bne, 5, 6)
  TEST_BR_NOT_TAKEN(4, bne, 5, 5)
  TEST_BR_TAKEN(5, blt, -1, 1)
  TEST_BR_NOT_TAKEN(6, blt, 1, -1)
  TEST_BR_NOT_TAKEN(7, blt, 3, 3)
  TEST_BR_TAKEN(8, bge, 1, -1)
  TEST_BR_TAKEN(9, bge, 3, 3)
  TEST_BR_NOT_TAKEN(10, bge, -1, 1)
  TEST_BR_TAKEN(11, bltu, 1, 0xffffffff)
  TEST_BR_NOT_TAKEN(12, bltu, 0xffffffff, 1)
  TEST_BR_TAKEN(13, bgeu, 0xffffffff, 1)
  TEST_BR_TAKEN(14, bgeu, 3, 3)
  TEST_BR_NOT_TAKEN(15, bgeu, 1, 0xffffffff)

  # Backward branch loop
  li x20, 16
  li x5, 0
  li x6, 5
1:
  addi x5, x5, 1
  blt x5, x6, 1b
  CHECK(x5, 5)

  # JAL link value
  li x20, 17
  jal x1, 1f
2:
  j fail
1:
  LOAD_ADDRESS(x29, 2b)
  bne x1, x29, fail

  # JALR link value
  li x20, 18
  LOAD_ADDRESS(x5, 1f)
  jalr x1, 0(x5)
2:
  j fail
1:
  LOAD_ADDRESS(x29, 2b)
  bne x1, x29, fail

  # JALR clears bit 0 of the target
  li x20, 19
  LOAD_ADDRESS(x5, 1f)
  addi x5, x5, -3
  jalr x1, 4(x5)
  j fail
1:

  # JALR with rd equal to rs1
  li x20, 20
  LOAD_ADDRESS(x5, 1f)
  jalr x5, 0(x5)
2:
  j fail
1:
  LOAD_ADDRESS(x29, 2b)
  bne x5, x29, fail

  # Branch on x0
  li x20, 21
  beq x0, x0, 1f
  j fail
1:
TEST_END(0x23)

KN_EXPECT_PASS(0x23)
