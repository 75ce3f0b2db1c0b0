# Bypass paths, load-use and multiply-use stalls, divider chains and realigned fetch
#include "dor_test.h"

  TEST_BEGIN

  # Six rounds, so that the retire tags wrap
  li s9, 6
round:

  # Back-to-back dependent ALU results through MEM and WB
  li TESTNUM, 1
  li a1, 1
  addi a2, a1, 1
  add a3, a2, a1
  add a4, a3, a2
  add a5, a4, a3
  sub a6, a5, a1
  li t5, 7
  bne a6, t5, fail

  # Same register written twice: the younger value wins
  li TESTNUM, 2
  li a1, 10
  li a1, 20
  addi a2, a1, 0
  li t5, 20
  bne a2, t5, fail

  # Producer two and three instructions ahead
  li TESTNUM, 3
  li a1, 3
  nop
  addi a2, a1, 4
  nop
  nop
  add a3, a2, a1
  li t5, 10
  bne a3, t5, fail

  # Load-use on both operands and every load size
  li TESTNUM, 4
  la s0, scratch
  li t0, 0x8081F2F3
  sw t0, 0(s0)
  lw a1, 0(s0)
  addi a1, a1, 1
  li t5, 0x8081F2F4
  bne a1, t5, fail
  lb a2, 0(s0)
  add a2, a2, a2
  li t5, -26
  bne a2, t5, fail
  lbu a2, 3(s0)
  add a2, zero, a2
  li t5, 0x80
  bne a2, t5, fail
  lh a3, 2(s0)
  sub a3, zero, a3
  li t5, 0x7F7F
  bne a3, t5, fail
  lhu a3, 0(s0)
  li t5, 0xF2F3
  bne a3, t5, fail

  # A load feeding the address of the next load and a store's data
  li TESTNUM, 5
  la s0, scratch
  la t0, scratch + 8
  sw t0, 4(s0)
  li t1, 0x5A5A1234
  sw t1, 8(s0)
  lw a1, 4(s0)
  lw a2, 0(a1)
  sw a2, 12(s0)
  lw a3, 12(s0)
  bne a3, t1, fail

  # Store then load of the same word, sub-word overlays
  li TESTNUM, 6
  la s0, scratch
  sw zero, 16(s0)
  sb t1, 17(s0)
  sh t1, 18(s0)
  lw a1, 16(s0)
  li t5, 0x12343400
  bne a1, t5, fail

  # Back-to-back loads
  li TESTNUM, 7
  lw a1, 0(s0)
  lw a2, 4(s0)
  lw a3, 8(s0)
  lw a4, 12(s0)
  add a5, a3, a4
  li t5, 0xB4B42468
  bne a5, t5, fail

  # Multiply result used at once, and multiply chains
  li TESTNUM, 8
  li a1, 12345
  li a2, -678
  mul a3, a1, a2
  addi a3, a3, 1
  li t5, -8369909
  bne a3, t5, fail
  mulh a4, a3, a3
  mul a5, a3, a3
  mulhu a6, a5, a4
  li t5, 0x3FB7
  bne a4, t5, fail
  li a1, 0x80000000
  mulhsu a2, a1, a1
  li t5, 0xC0000000
  bne a2, t5, fail

  # Divider results chained into each other and into a branch
  li TESTNUM, 9
  li a1, 1000003
  li a2, 97
  div a3, a1, a2
  rem a4, a1, a2
  mul a5, a3, a2
  add a5, a5, a4
  bne a5, a1, fail
  li a1, -7
  li a2, 2
  div a3, a1, a2
  li t5, -3
  bne a3, t5, fail
  rem a4, a1, a2
  li t5, -1
  bne a4, t5, fail

  # Divide by zero and signed overflow
  li TESTNUM, 10
  li a1, 1234
  divu a2, a1, zero
  li t5, -1
  bne a2, t5, fail
  remu a3, a1, zero
  bne a3, a1, fail
  li a1, 0x80000000
  li a2, -1
  div a3, a1, a2
  bne a3, a1, fail
  rem a4, a1, a2
  bnez a4, fail

  # A divisor that is a multiple of three
  li TESTNUM, 11
  li a1, 0x7FFFFFFF
  li a2, 3
  divu a3, a1, a2
  li t5, 0x2AAAAAAA
  bne a3, t5, fail
  remu a4, a1, a2
  li t5, 1
  bne a4, t5, fail

  # Link register used by the next instruction
  li TESTNUM, 12
  jal ra, 1f
1:
  la t5, 1b
  bne ra, t5, fail
  la t0, 2f
  jalr t1, 0(t0)
7:
  j fail
2:
  la t5, 7b
  bne t1, t5, fail

  # Branch on a loaded value and on a multiply result
  li TESTNUM, 13
  la s0, scratch
  li t0, 5
  sw t0, 20(s0)
  lw a1, 20(s0)
  beq a1, t0, 3f
  j fail
3:
  li a2, 3
  mul a3, a2, a2
  li t5, 9
  bne a3, t5, fail

  # 32-bit instructions that start in the second half of a word
  li TESTNUM, 14
  .option push
  .option rvc
  .align 2
  c.nop
  li a1, 0x12345678
  c.nop
  addi a2, a1, 1
  c.addi a2, 1
  lui a3, 0x12345
  c.nop
  addi a3, a3, 0x67A
  bne a2, a3, fail
  c.li a4, 5
  c.j 4f
  c.nop
4:
  addi a4, a4, 0x100
  li t5, 0x105
  bne a4, t5, fail
  c.nop
  jal ra, 5f
  j fail
  .align 2
  c.nop
5:
  c.addi a4, 1
  li t5, 0x106
  bne a4, t5, fail
  .option pop

  # A taken branch to a misaligned 32-bit target
  li TESTNUM, 15
  .option push
  .option rvc
  li a1, 1
  bnez a1, 6f
  j fail
  .align 2
  c.nop
6:
  addi a1, a1, 41
  .option pop
  li t5, 42
  bne a1, t5, fail

  addi s9, s9, -1
  bnez s9, round

  TEST_END

  .bss
  .align 4
scratch:
  .space 64
