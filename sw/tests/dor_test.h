// Assembly test macros: t6 holds the test number, a failure exits with it
#ifndef DOR_TEST_H
#define DOR_TEST_H

#define TESTNUM t6

#define TEST_BEGIN \
  .text; \
  .globl main; \
main: \
  addi sp, sp, -16; \
  sw ra, 12(sp); \
  li TESTNUM, 0

#define TEST_END \
pass: \
  li a0, 1; \
  lw ra, 12(sp); \
  addi sp, sp, 16; \
  ret; \
fail: \
  slli a0, TESTNUM, 8; \
  ori a0, a0, 0xF0; \
  lw ra, 12(sp); \
  addi sp, sp, 16; \
  ret

#define CHECK(n, reg, expected) \
  li TESTNUM, n; \
  li t5, expected; \
  bne reg, t5, fail

// Register-register and register-immediate operations
#define TEST_RR(n, inst, expected, val1, val2) \
  li a1, val1; \
  li a2, val2; \
  inst a3, a1, a2; \
  CHECK(n, a3, expected)

#define TEST_RI(n, inst, expected, val1, imm) \
  li a1, val1; \
  inst a3, a1, imm; \
  CHECK(n, a3, expected)

// Same source and destination
#define TEST_RR_SAME(n, inst, expected, val1) \
  li a1, val1; \
  inst a1, a1, a1; \
  CHECK(n, a1, expected)

// Branches: taken must reach the label, not taken must fall through
#define TEST_BR_TAKEN(n, inst, val1, val2) \
  li TESTNUM, n; \
  li a1, val1; \
  li a2, val2; \
  inst a1, a2, 1f; \
  j fail; \
1:

#define TEST_BR_NOT(n, inst, val1, val2) \
  li TESTNUM, n; \
  li a1, val1; \
  li a2, val2; \
  inst a1, a2, fail

#endif
