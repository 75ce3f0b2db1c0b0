# Loads and stores of every size in DTCM and in ITCM from the data side
#include "dor_test.h"

  TEST_BEGIN

  la s0, buffer
  li a1, 0x89ABCDEF
  sw a1, 0(s0)
  li a1, 0x01234567
  sw a1, 4(s0)

  # Word, half and byte loads
  lw a3, 0(s0)
  CHECK(1, a3, 0x89ABCDEF)
  lh a3, 0(s0)
  CHECK(2, a3, 0xFFFFCDEF)
  lh a3, 2(s0)
  CHECK(3, a3, 0xFFFF89AB)
  lhu a3, 2(s0)
  CHECK(4, a3, 0x000089AB)
  lb a3, 0(s0)
  CHECK(5, a3, 0xFFFFFFEF)
  lb a3, 1(s0)
  CHECK(6, a3, 0xFFFFFFCD)
  lbu a3, 3(s0)
  CHECK(7, a3, 0x00000089)
  lb a3, 4(s0)
  CHECK(8, a3, 0x00000067)
  lh a3, 6(s0)
  CHECK(9, a3, 0x00000123)

  # Byte and half stores merge into the word
  li a1, 0xAA
  sb a1, 1(s0)
  lw a3, 0(s0)
  CHECK(10, a3, 0x89ABAAEF)
  li a1, 0x5566BBCC
  sh a1, 2(s0)
  lw a3, 0(s0)
  CHECK(11, a3, 0xBBCCAAEF)
  sb a1, 3(s0)
  lw a3, 0(s0)
  CHECK(12, a3, 0xCCCCAAEF)
  sh zero, 0(s0)
  lw a3, 0(s0)
  CHECK(13, a3, 0xCCCC0000)

  # Back-to-back store and load of different sizes
  li a1, 0x11223344
  sw a1, 8(s0)
  sb zero, 9(s0)
  lhu a3, 8(s0)
  CHECK(14, a3, 0x00000044)
  lw a3, 8(s0)
  CHECK(15, a3, 0x11220044)

  # Negative offsets
  addi s1, s0, 16
  li a1, 0xCAFEF00D
  sw a1, -4(s1)
  lw a3, 12(s0)
  CHECK(16, a3, 0xCAFEF00D)

  # Initialized data copied by the start-up code
  la s2, table
  lw a3, 0(s2)
  CHECK(20, a3, 0xDEADBEEF)
  lw a3, 4(s2)
  CHECK(21, a3, 0x0BADF00D)

  # Constants read from the ITCM
  la s3, constants
  lw a3, 0(s3)
  CHECK(22, a3, 0x600DCAFE)
  lhu a3, 4(s3)
  CHECK(23, a3, 0x00001234)

  # Loop over a block
  li TESTNUM, 24
  la s0, buffer
  li a1, 0
  li a2, 32
1:
  slli a4, a1, 2
  add a4, a4, s0
  sw a1, 0(a4)
  addi a1, a1, 1
  blt a1, a2, 1b
  li a1, 0
  li a5, 0
2:
  slli a4, a1, 2
  add a4, a4, s0
  lw a3, 0(a4)
  add a5, a5, a3
  addi a1, a1, 1
  blt a1, a2, 2b
  CHECK(25, a5, 496)

  # Patch code through the data side, then fence.i and run it
  li TESTNUM, 30
  la s0, patch_site
  li a1, 0x02A00513
  sw a1, 0(s0)
  fence.i
  li a0, 0
  jal ra, patch_site
  li t5, 42
  bne a0, t5, fail

  TEST_END

  .align 2
patch_site:
  .option push
  .option norvc
  li a0, 7
  ret
  .option pop

  .section .rodata
  .align 2
constants:
  .word 0x600DCAFE
  .half 0x1234

  .data
  .align 2
table:
  .word 0xDEADBEEF
  .word 0x0BADF00D

  .bss
  .align 2
buffer:
  .space 128
