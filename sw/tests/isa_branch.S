# Branches and jumps
#include "dor_test.h"

  TEST_BEGIN

  TEST_BR_TAKEN(1, beq, 5, 5)
  TEST_BR_NOT(2, beq, 5, 6)
  TEST_BR_TAKEN(3, bne, 5, 6)
  TEST_BR_NOT(4, bne, 7, 7)
  TEST_BR_TAKEN(5, blt, -1, 0)
  TEST_BR_NOT(6, blt, 0, -1)
  TEST_BR_NOT(7, blt, 3, 3)
  TEST_BR_TAKEN(8, bge, 0, -1)
  TEST_BR_TAKEN(9, bge, 3, 3)
  TEST_BR_NOT(10, bge, -1, 0)
  TEST_BR_TAKEN(11, bltu, 0, -1)
  TEST_BR_NOT(12, bltu, -1, 0)
  TEST_BR_TAKEN(13, bgeu, -1, 0)
  TEST_BR_TAKEN(14, bgeu, 0x80000000, 0x7FFFFFFF)
  TEST_BR_NOT(15, bgeu, 0, 1)

  # Backward branch loop
  li TESTNUM, 20
  li a1, 0
  li a2, 10
2:
  addi a1, a1, 1
  blt a1, a2, 2b
  li t5, 10
  bne a1, t5, fail

  # jal links the next address
  li TESTNUM, 21
  jal a3, 3f
4:
  j fail
3:
  la a4, 4b
  bne a3, a4, fail

  # jalr clears bit 0 of the target and may write its own base register
  li TESTNUM, 22
  la a1, 5f
  addi a1, a1, 1
  jalr a1, 0(a1)
6:
  j fail
5:
  la a4, 6b
  bne a1, a4, fail

  .option push
  .option norvc
  li TESTNUM, 23
  la a1, 7f
  jalr x0, -4(a1)
  j fail
  j 8f
7:
  j fail
8:
  .option pop

  TEST_END
