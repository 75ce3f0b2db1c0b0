# Start-up: clear registers, copy data, clear bss, run main and report its result
  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la sp, __stack_top
  la t0, dor_default_trap
  csrw mtvec, t0

  # Data image
  la a0, __data_load
  la a1, __data_start
  la a2, __data_end
1:
  bgeu a1, a2, 2f
  lw t0, 0(a0)
  sw t0, 0(a1)
  addi a0, a0, 4
  addi a1, a1, 4
  j 1b
2:

  # Zeroed data
  la a1, __bss_start
  la a2, __bss_end
3:
  bgeu a1, a2, 4f
  sw zero, 0(a1)
  addi a1, a1, 4
  j 3b
4:
  call main

  .globl dor_exit
dor_exit:
  la t0, __mailbox
  sw a0, 0(t0)

  # The cross-check image also stops QEMU through its test device
  la t1, __qemu_exit
  beqz t1, 6f
  li t2, 0x5555
  li t3, 1
  beq a0, t3, 5f
  slli t2, a0, 16
  ori t2, t2, 0x333
  li t3, 0x3000
  or t2, t2, t3
5:
  sw t2, 0(t1)
6:
  j 6b

  # A trap that no test expected ends the run with its cause
  .align 2
  .weak dor_default_trap
dor_default_trap:
  csrr a0, mcause
  slli a0, a0, 8
  ori a0, a0, 0xEE
  j dor_exit
