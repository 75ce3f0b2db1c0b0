# External interrupts in M and U mode, vectored entry and wfi
#include "dor_test.h"

#define MSTATUS_MIE  0x00000008
#define MSTATUS_MPIE 0x00000080
#define MSTATUS_MPP  0x00001800
#define MIE_MEIE     0x00000800
#define IRQ_TARGET   12

  TEST_BEGIN
  la t0, vectors
  ori t0, t0, 1
  csrw mtvec, t0
  la s0, irq_count
  sw zero, 0(s0)
  li t0, MIE_MEIE
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE

  # Busy work in M mode while interrupts arrive
  li TESTNUM, 1
  li s1, 0
1:
  addi s1, s1, 1
  li a1, 12345
  mul a2, a1, s1
  divu a3, a2, s1
  bne a3, a1, fail
  la a4, scratch
  sw a2, 0(a4)
  lw a5, 0(a4)
  bne a5, a2, fail
  lw t1, 0(s0)
  li t2, 4
  blt t1, t2, 1b

  # wfi sleeps until the next interrupt; a recovery may end the sleep early, so loop
  li TESTNUM, 2
  lw t1, 0(s0)
4:
  wfi
  lw t2, 0(s0)
  beq t1, t2, 4b

  # With MIE clear, wfi still wakes up and the interrupt waits for MIE
  li TESTNUM, 3
  csrci mstatus, MSTATUS_MIE
  lw t1, 0(s0)
  wfi
  lw t2, 0(s0)
  bne t1, t2, fail
  csrsi mstatus, MSTATUS_MIE
5:
  lw t2, 0(s0)
  beq t1, t2, 5b

  # U mode takes interrupts whatever MIE says
  li TESTNUM, 4
  csrci mstatus, MSTATUS_MIE
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  li t0, MSTATUS_MPP | MSTATUS_MPIE
  csrc mstatus, t0
  la t0, user_loop
  csrw mepc, t0
  mret
back_in_m:
  csrw pmpcfg0, zero
  csrsi mstatus, MSTATUS_MIE

  # Keep going until enough interrupts were seen
  li TESTNUM, 5
2:
  lw t1, 0(s0)
  li t2, IRQ_TARGET
  blt t1, t2, 2b
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero

  TEST_END

  .align 2
user_loop:
  lw t1, 0(s0)
  addi t2, t1, 2
3:
  lw t1, 0(s0)
  blt t1, t2, 3b
  ecall

# Exceptions: only the U-mode ecall is expected, and it returns to M mode
  .align 2
exception:
  csrr t3, mcause
  li t4, 8
  bne t3, t4, unexpected
  la t3, back_in_m
  csrw mepc, t3
  li t3, MSTATUS_MPP
  csrs mstatus, t3
  mret
unexpected:
  j fail

# The interrupt handler counts entries and checks the cause
  .align 2
interrupt:
  addi sp, sp, -8
  sw t5, 0(sp)
  sw t6, 4(sp)
  csrr t5, mcause
  li t6, 0x80000013
  bne t5, t6, unexpected
  lw t5, 0(s0)
  addi t5, t5, 1
  sw t5, 0(s0)
  lw t5, 0(sp)
  lw t6, 4(sp)
  addi sp, sp, 8
  mret

# Source 3 enters at cause 19
  .option push
  .option norvc
  .align 8
vectors:
  j exception
  .rept 18
  j unexpected
  .endr
  j interrupt
  .rept 12
  j unexpected
  .endr
  .option pop

  .bss
  .align 2
irq_count:
  .space 4
scratch:
  .space 4
