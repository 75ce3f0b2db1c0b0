# Compressed instructions
#include "dor_test.h"

  TEST_BEGIN
  .option push
  .option rvc

  li TESTNUM, 1
  c.li s0, 5
  c.addi s0, 7
  c.li a5, 12
  bne s0, a5, fail

  li TESTNUM, 2
  c.li s1, -3
  c.slli s1, 4
  li t5, -48
  bne s1, t5, fail
  c.srai s1, 2
  li t5, -12
  bne s1, t5, fail
  c.srli s1, 28
  li t5, 15
  bne s1, t5, fail

  li TESTNUM, 3
  li s0, 0xF0F0
  li s1, 0x0FF0
  c.mv a4, s0
  c.and a4, s1
  li t5, 0x00F0
  bne a4, t5, fail
  c.mv a4, s0
  c.or a4, s1
  li t5, 0xFFF0
  bne a4, t5, fail
  c.mv a4, s0
  c.xor a4, s1
  li t5, 0xFF00
  bne a4, t5, fail
  c.mv a4, s0
  c.sub a4, s1
  li t5, 0xE100
  bne a4, t5, fail
  c.andi a4, 0x1F
  bnez a4, fail
  c.add a4, s1
  bne a4, s1, fail

  li TESTNUM, 4
  c.lui a4, 0x1F
  li t5, 0x1F000
  bne a4, t5, fail
  c.lui a4, 0xFFFE1
  li t5, 0xFFFE1000
  bne a4, t5, fail

  # Stack pointer forms
  li TESTNUM, 5
  mv s1, sp
  c.addi16sp sp, -64
  c.addi4spn a4, sp, 8
  addi t5, s1, -56
  bne a4, t5, fail
  li a5, 0x13572468
  c.swsp a5, 12(sp)
  c.lwsp a3, 12(sp)
  bne a3, a5, fail
  addi s0, sp, 16
  c.sw a5, 4(s0)
  c.lw a2, 4(s0)
  bne a2, a5, fail
  c.addi16sp sp, 64
  bne sp, s1, fail

  # Branches and jumps
  li TESTNUM, 6
  c.li s0, 0
  c.beqz s0, 1f
  j fail
1:
  c.bnez s0, fail
  c.li s0, 1
  c.bnez s0, 2f
  j fail
2:
  c.j 3f
  j fail
3:
  la a4, 4f
  c.jr a4
  j fail
4:
  la a4, 5f
  mv s1, ra
  c.jalr a4
6:
  j fail
5:
  la a5, 6b
  bne ra, a5, fail
  mv ra, s1

  # A 32-bit instruction at a half-word address
  li TESTNUM, 7
  c.nop
  lui a4, 0x12345
  addi a4, a4, 0x678
  li t5, 0x12345678
  bne a4, t5, fail

  .option pop
  TEST_END
