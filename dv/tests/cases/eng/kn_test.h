# Directed engine test macros

#define KN_PASS_WORD 0x0000900d
#define KN_FAIL_WORD 0x0bad0000

#define KN_EMIT(reg) .insn r 0x0b, 2, 0, x0, reg, x0
#define KN_DONE(reg) .insn r 0x0b, 0, 0, x0, reg, x0
#define KN_METER(rd, rs1, rs2) .insn r 0x0b, 1, 0, rd, rs1, rs2

#define TEST_BEGIN \
  .section .text.entry, "ax"; \
  .globl _start; \
_start:

# Emit the pass word and end; a failed check emits the fail word with the test number
#define TEST_END(done) \
  li x30, KN_PASS_WORD; \
  KN_EMIT(x30); \
  li x30, done; \
  KN_DONE(x30); \
fail: \
  li x30, KN_FAIL_WORD; \
  or x30, x30, x20; \
  KN_EMIT(x30); \
  KN_DONE(x0)

#define CHECK(reg, value) \
  li x29, value; \
  bne reg, x29, fail

#define TEST_RR(n, op, expect, a, b) \
  li x20, n; \
  li x1, a; \
  li x2, b; \
  op x3, x1, x2; \
  CHECK(x3, expect)

#define TEST_RI(n, op, expect, a, imm) \
  li x20, n; \
  li x1, a; \
  op x3, x1, imm; \
  CHECK(x3, expect)

#define TEST_BR_TAKEN(n, op, a, b) \
  li x20, n; \
  li x1, a; \
  li x2, b; \
  op x1, x2, 1f; \
  j fail; \
1:

#define TEST_BR_NOT_TAKEN(n, op, a, b) \
  li x20, n; \
  li x1, a; \
  li x2, b; \
  op x1, x2, fail

#define LOAD_ADDRESS(reg, symbol) \
  lui reg, %hi(symbol); \
  addi reg, reg, %lo(symbol)

# Expected retire: fault, result count, result words, done operand, instruction count (0 to skip)
#define KN_EXPECT(fault, results, result0, result1, done, count) \
  .pushsection .kn_expect, "a"; \
  .word 0x4b4e5845, fault, results, result0, result1, done, count; \
  .popsection

#define KN_EXPECT_BANK(index, value) \
  .pushsection .kn_expect, "a"; \
  .word index, value; \
  .popsection

#define KN_EXPECT_PASS(done) KN_EXPECT(0, 1, KN_PASS_WORD, 0, done, 0)
