# Exceptions, mret, U mode and PMP
#include "dor_test.h"

#define MSTATUS_MIE  0x00000008
#define MSTATUS_MPIE 0x00000080
#define MSTATUS_MPP  0x00001800
#define MSTATUS_MPRV 0x00020000
#define UNMAPPED     0x00200000

// Run the faulting code at label, then check cause, epc and tval
#define EXPECT_TRAP(n, label, cause, tval) \
  li TESTNUM, n; \
  la s11, 9f; \
  li s10, 0; \
  j label; \
9: \
  li t5, cause; \
  bne s8, t5, fail; \
  la t5, label; \
  bne s10, t5, fail; \
  li t5, tval; \
  bne s9, t5, fail

// The same with a symbolic fault address
#define EXPECT_TRAP_AT(n, label, cause, address) \
  li TESTNUM, n; \
  la s11, 9f; \
  li s10, 0; \
  j label; \
9: \
  li t5, cause; \
  bne s8, t5, fail; \
  la t5, label; \
  bne s10, t5, fail; \
  la t5, address; \
  bne s9, t5, fail

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0

  # Illegal instructions
  EXPECT_TRAP(1, illegal32, 2, 0xFFFFFFFF)
  EXPECT_TRAP(2, illegal16, 2, 0x00000000)
  EXPECT_TRAP(3, bad_csr, 2, 0x7C002573)
  EXPECT_TRAP(4, bad_system, 2, 0x10200073)

  # Environment call and breakpoint
  EXPECT_TRAP(10, do_ecall, 11, 0)
  li TESTNUM, 11
  li s9, 0x55
  la s11, 1f
  j do_ebreak
1:
  li t5, 3
  bne s8, t5, fail
  la t5, do_ebreak
  bne s10, t5, fail

  # Misaligned and unmapped data accesses; QEMU completes misaligned accesses
#ifndef DOR_QEMU
  la a1, buffer
  EXPECT_TRAP_AT(20, load_misaligned, 4, buffer + 1)
  EXPECT_TRAP_AT(21, store_misaligned, 6, buffer + 2)
  EXPECT_TRAP_AT(22, load_half_misaligned, 4, buffer + 3)
#endif
  li a1, UNMAPPED
  EXPECT_TRAP(23, load_unmapped, 5, UNMAPPED)
  EXPECT_TRAP(24, store_unmapped, 7, UNMAPPED + 4)

  # Fetch outside the ITCM
  li TESTNUM, 25
  la s11, 1f
  li t0, UNMAPPED
  jr t0
1:
  li t5, 1
  bne s8, t5, fail
  li t5, UNMAPPED
  bne s10, t5, fail
  bne s9, t5, fail
#ifndef DOR_QEMU
  li TESTNUM, 26
  la s11, 1f
  la t0, buffer
  jr t0
1:
  li t5, 1
  bne s8, t5, fail
  la t5, buffer
  bne s10, t5, fail
  bne s9, t5, fail
#endif

  # The trap entry saved MIE in MPIE and cleared MIE; mret restores it
  li TESTNUM, 30
  csrsi mstatus, MSTATUS_MIE
  li t0, MSTATUS_MPIE
  csrc mstatus, t0
  la s11, 1f
  ecall
1:
  andi a4, s1, MSTATUS_MIE
  bnez a4, fail
  andi a4, s1, MSTATUS_MPIE
  beqz a4, fail
  csrr a3, mstatus
  andi a4, a3, MSTATUS_MIE
  beqz a4, fail
  li TESTNUM, 31
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  la t0, 2f
  csrw mepc, t0
  mret
2:
  csrr a3, mstatus
  andi a4, a3, MSTATUS_MIE
  beqz a4, fail
  li t0, MSTATUS_MPP
  and a4, a3, t0
  bnez a4, fail
  csrci mstatus, MSTATUS_MIE

  # Machine CSRs
  li TESTNUM, 40
  li a1, 0x12345678
  csrw mscratch, a1
  csrrs a3, mscratch, zero
  bne a3, a1, fail
  li TESTNUM, 41
  li a2, 0x0000FFFF
  csrrc a3, mscratch, a2
  bne a3, a1, fail
  csrr a3, mscratch
  li t5, 0x12340000
  bne a3, t5, fail
  li TESTNUM, 42
  csrrwi a3, mscratch, 0x15
  csrr a3, mscratch
  li t5, 0x15
  bne a3, t5, fail
#ifndef DOR_QEMU
  # mepc bit 0 is always zero; QEMU keeps it as written
  li TESTNUM, 43
  li a1, 0x00000103
  csrw mepc, a1
  csrr a3, mepc
  li t5, 0x00000102
  bne a3, t5, fail
#endif
  li TESTNUM, 44
  li a1, 0x8000001F
  csrw mcause, a1
  csrr a3, mcause
  bne a3, a1, fail
  li TESTNUM, 45
  la a1, handler
  ori a1, a1, 1
  csrw mtvec, a1
  csrr a3, mtvec
  bne a3, a1, fail
  la t0, handler
  csrw mtvec, t0
  li TESTNUM, 46
  li a1, 7
  csrw mcounteren, a1
  csrr a3, mcounteren
  bne a3, a1, fail
  csrw mcounteren, zero
#ifndef DOR_QEMU
  li TESTNUM, 47
  csrr a3, misa
  li t5, 0x40101104
  bne a3, t5, fail
  li TESTNUM, 48
  li a1, -1
  csrw mie, a1
  csrr a3, mie
  li t5, 0x800
  bne a3, t5, fail
  csrw mie, zero
#endif

  # PMP: entry 0 a no-access word, entry 1 a read-only window, entry 7 everything
  li TESTNUM, 50
  la a1, guard_word
  srli a1, a1, 2
  csrw pmpaddr0, a1
  la a1, window
  srli a1, a1, 2
  ori a1, a1, 0x0F
  csrw pmpaddr1, a1
  li a1, -1
  csrw pmpaddr7, a1
  li a1, 0x00001910
  csrw pmpcfg0, a1
  li a1, 0x1F000000
  csrw pmpcfg1, a1
  csrr a3, pmpcfg0
  li t5, 0x00001910
  bne a3, t5, fail
  csrr a3, pmpaddr1
  la t5, window
  srli t5, t5, 2
  ori t5, t5, 0x0F
  bne a3, t5, fail

  # M mode ignores unlocked entries
  li TESTNUM, 51
  la a1, window
  sw a1, 0(a1)
  la a1, guard_word
  lw a3, 0(a1)

  # The same accesses from U mode
  la s2, 1f
  la t0, user_code
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret
1:
  li TESTNUM, 52
  li t5, 8
  bne s8, t5, fail
  li TESTNUM, 53
  la t5, window
  bne s3, t5, fail
  li TESTNUM, 54
  li t5, 7
  bne s4, t5, fail
  la t5, window + 4
  bne s5, t5, fail
  li TESTNUM, 55
  li t5, 5
  bne s6, t5, fail
  li TESTNUM, 56
  li t5, 2
  bne s7, t5, fail

  # MPRV makes M-mode loads use the U-mode permissions of MPP
  li TESTNUM, 57
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  la s11, 1f
  la a1, guard_word
mprv_load:
  lw a3, 0(a1)
  j fail
1:
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  li t5, 5
  bne s8, t5, fail
  la t5, mprv_load
  bne s10, t5, fail

  # A locked TOR entry binds M mode and freezes its own and the previous address
  li TESTNUM, 60
  la a1, locked
  srli a1, a1, 2
  csrw pmpaddr2, a1
  la a1, locked + 32
  srli a1, a1, 2
  csrw pmpaddr3, a1
  li a1, 0x89000000
  csrs pmpcfg0, a1
  csrr a3, pmpcfg0
  li t5, 0x89001910
  bne a3, t5, fail
  la a1, locked + 8
  lw a3, 0(a1)
  li TESTNUM, 61
  la s11, 1f
locked_store:
  sw a3, 0(a1)
  j fail
1:
  li t5, 7
  bne s8, t5, fail
  la t5, locked_store
  bne s10, t5, fail
  li TESTNUM, 62
  csrw pmpaddr3, zero
  csrw pmpaddr2, zero
  csrr a3, pmpaddr2
  la t5, locked
  srli t5, t5, 2
  bne a3, t5, fail
  csrr a3, pmpaddr3
  beqz a3, fail
  li a1, 0xFF000000
  csrc pmpcfg0, a1
  csrr a3, pmpcfg0
  li t5, 0x89001910
  bne a3, t5, fail

  TEST_END

# U-mode sequence: s3 load, s4 and s5 store fault, s6 guard fault, s7 CSR fault, then ecall
  .align 2
user_code:
  la a1, window
  lw s3, 0(a1)
  la s11, 2f
  sw a1, 4(a1)
  j 3f
2:
  mv s4, s8
  mv s5, s9
  la s11, 4f
  la a1, guard_word
  lw a3, 0(a1)
4:
  mv s6, s8
  la s11, 5f
  csrr a3, mstatus
5:
  mv s7, s8
  mv s11, s2
  ecall
3:
  j 3b

# Trap handler: record and resume at s11; an ecall from U mode returns to M mode
  .align 2
handler:
  csrr s1, mstatus
  csrr s8, mcause
  csrr s9, mtval
  csrr s10, mepc
  csrw mepc, s11
  li t0, 8
  bne s8, t0, 1f
  li t0, MSTATUS_MPP
  csrs mstatus, t0
1:
  mret

  .align 2
illegal32:
  .word 0xFFFFFFFF
illegal16:
  .half 0x0000
  .half 0x0000
bad_csr:
  .word 0x7C002573
bad_system:
  .word 0x10200073
do_ecall:
  ecall
do_ebreak:
  ebreak
load_misaligned:
  lw a3, 1(a1)
store_misaligned:
  sw a3, 2(a1)
load_half_misaligned:
  lhu a3, 3(a1)
load_unmapped:
  lw a3, 0(a1)
store_unmapped:
  sw a3, 4(a1)

  .bss
  .align 7
window:
  .space 128
guard_word:
  .space 4
  .align 5
locked:
  .space 32
buffer:
  .space 16
