// Checkpointing switched off at an epoch commit while the testbench raises a rollback-class
// error around it; the control tick must still be taken after every trial
#include "dor_top.h"

#define TRIALS 11u
#define PERIOD 2000u
#define SCRUB_PERIOD 250u
// Ticks after the last trial, longer than the safety manager's 2,048-cycle rollback limit
#define TAIL_TICKS 3u

void ckpt_switch_off(void);

// Each trial starts just after a tick entry, so the epochs below fall the same way every time.
// The fence ends the epoch before the store, the store and 127 adds fill one epoch, whose commit
// releases the store to CKPT_CTRL, and the next 128 adds fill the epoch whose commit switches
// checkpointing off. Four AHB stores follow at once, the first instructions verified after that
// commit, and each must reach the bus once whatever rollback the commit falls into. The adds
// after them keep the core busy while the testbench's rollback runs.
__asm__(
    "  .section .text.ckpt_switch_off,\"ax\",@progbits\n"
    "  .align 2\n"
    "  .option push\n"
    "  .option norvc\n"
    "  .globl ckpt_switch_off\n"
    "ckpt_switch_off:\n"
    "  li t0, 0x20000010\n"
    "  li t2, 0x40000300\n"
    "  fence\n"
    "  sw zero, 0(t0)\n"
    "  .rept 255\n"
    "  addi t1, t1, 1\n"
    "  .endr\n"
    "  sw t1, 0(t2)\n"
    "  sw t1, 4(t2)\n"
    "  sw t1, 8(t2)\n"
    "  sw t1, 12(t2)\n"
    "  .rept 141\n"
    "  addi t1, t1, 1\n"
    "  .endr\n"
    "  ret\n"
    "  .option pop\n"
    "  .text\n");

static volatile uint32_t ticks;

void __attribute__((interrupt("machine"), aligned(4))) tick_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != DOR_IRQ_MCAUSE(DOR_IRQ_TICK)) dor_exit((cause << 8) | 0xEEu);
  ticks++;
}

static void wait_tick(void) {
  uint32_t seen = ticks;
  while (ticks == seen) wait_for_interrupt();
}

int main(void) {
  // The scrubbers' reads take TCM cycles from the core, so their period divides the tick's to
  // give every trial the same timing
  reg_write(DOR_SYS_BASE + DOR_SYS_ITCM_SCRUB, SCRUB_PERIOD);
  reg_write(DOR_SYS_BASE + DOR_SYS_DTCM_SCRUB, SCRUB_PERIOD);
  csr_write(mtvec, (uint32_t)&tick_trap);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, PERIOD);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_TICK);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  for (uint32_t trial = 0; trial < TRIALS; trial++) {
    reg_write(DOR_SYS_BASE + DOR_SYS_CKPT_CTRL, DOR_SYS_CKPT_CTRL_ENABLE);
    wait_tick();
    __asm__ volatile("call ckpt_switch_off" : : : "t0", "t1", "t2", "ra", "memory");
    wait_tick();
  }
  for (uint32_t tick = 0; tick < TAIL_TICKS; tick++) wait_tick();

  report(0, ticks);
  return (int)DOR_PASS;
}
