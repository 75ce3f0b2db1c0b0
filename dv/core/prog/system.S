# Counters, device and bus accesses, load faults, fence.i, wfi and U-mode fetch protection
#include "dor_test.h"

#define MSTATUS_MPP   0x00001800
#define SAFETY_SCRATCH 0x20001000
#define AHB_WORD      0x40000040
#define AHB_FAULT     0x40000100
#define AHB_DEVICE    0x80000100

// Run label with the trap handler armed, then check cause and tval
#define EXPECT_TRAP(n, label, cause, tval) \
  li TESTNUM, n; \
  la s11, 9f; \
  li s8, 0; \
  j label; \
9: \
  li t5, cause; \
  bne s8, t5, fail; \
  li t5, tval; \
  bne s9, t5, fail

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0

  # Counters read through the timer block only move forward
  li TESTNUM, 1
  rdcycle a1
  rdcycle a2
  bltu a2, a1, fail
  rdcycleh a3
  rdtime a4
  rdtimeh a5
  csrr a6, mcycle
  bltu a6, a2, fail
  csrw mcycle, zero
  csrr a6, mcycleh

  # minstret counts retired instructions and takes writes
  li TESTNUM, 2
  csrr a1, minstret
  csrr a2, minstret
  addi a1, a1, 1
  bne a1, a2, fail
  li t0, 100
  csrw minstret, t0
  csrr a3, minstret
  bne a3, t0, fail
  csrr a4, minstreth
  rdinstret a5

  # Device registers: word, byte and half accesses
  li TESTNUM, 3
  li s0, SAFETY_SCRATCH
  li t0, 0x89ABCDEF
  sw t0, 0(s0)
  lw a1, 0(s0)
  bne a1, t0, fail
  lb a2, 1(s0)
  li t5, 0xFFFFFFCD
  bne a2, t5, fail
  lhu a3, 2(s0)
  li t5, 0x89AB
  bne a3, t5, fail
  li s1, AHB_DEVICE
  sh t0, 2(s1)
  lw a4, 0(s1)
  addi a4, a4, 1

  # AHB memory is plain memory
  li TESTNUM, 4
  li s0, AHB_WORD
  li t0, 0x13579BDF
  sw t0, 0(s0)
  lw a1, 0(s0)
  bne a1, t0, fail
  lbu a2, 3(s0)
  li t5, 0x13
  bne a2, t5, fail

  # A bus error on a load is a precise access fault; the younger store is dropped
  li TESTNUM, 5
  li s0, AHB_WORD
  sw zero, 0(s0)
  la s11, 1f
  li s1, AHB_FAULT
  li t0, 0x77
fault_load:
  lw a1, 0(s1)
  sw t0, 0(s0)
  j fail
1:
  li t5, 5
  bne s8, t5, fail
  li t5, AHB_FAULT
  bne s9, t5, fail
  lw a2, 0(s0)
  bnez a2, fail

  # Patched code runs after fence.i
  li TESTNUM, 6
  la s0, patch
  li t0, 0x02A00513
  sw t0, 0(s0)
  fence
  fence.i
  li a0, 0
  jalr ra, 0(s0)
  li t5, 42
  bne a0, t5, fail

  # wfi with no interrupt enabled retires as a nop
  li TESTNUM, 7
  csrw mie, zero
  wfi
  addi a1, zero, 3
  li t5, 3
  bne a1, t5, fail

  # PMP: everything RWX for U mode except one execute-only-denied word
  li TESTNUM, 8
  li a1, -1
  csrw pmpaddr7, a1
  la a1, no_exec
  srli a1, a1, 2
  csrw pmpaddr0, a1
  li a1, 0x00000011
  csrw pmpcfg0, a1
  li a1, 0x1F000000
  csrw pmpcfg1, a1

  # U mode: counters closed, then opened by mcounteren, then a fetch fault
  csrw mcounteren, zero
  la s2, 2f
  la t0, user_code
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret
2:
  li TESTNUM, 9
  li t5, 2
  bne s3, t5, fail
  li TESTNUM, 10
  beqz s4, fail
  li TESTNUM, 11
  li t5, 1
  bne s5, t5, fail
  la t5, no_exec
  bne s6, t5, fail
  csrw pmpcfg0, zero
  csrw pmpcfg1, zero
  csrw mcounteren, zero

  TEST_END

# U mode: s3 cause of a closed counter, s4 an open counter, s5 and s6 the fetch fault
  .align 2
user_code:
  la s11, 3f
  rdcycle a1
3:
  mv s3, s8
  li s8, 0
  la s11, 4f
  ecall
4:
  rdcycle s4
  la s11, 5f
  j no_exec
5:
  mv s5, s8
  mv s6, s9
  mv s11, s2
  ecall

# Trap handler: record and resume at s11; a U-mode ecall opens the counters or returns to M
  .align 2
handler:
  csrr s8, mcause
  csrr s9, mtval
  csrw mepc, s11
  li t0, 8
  bne s8, t0, 1f
  csrr t0, mcounteren
  bnez t0, 6f
  li t0, 7
  csrw mcounteren, t0
  mret
6:
  li t0, MSTATUS_MPP
  csrs mstatus, t0
1:
  mret

  .align 2
no_exec:
  nop
  nop

  .option push
  .option norvc
  .align 2
patch:
  nop
  ret
  .option pop
