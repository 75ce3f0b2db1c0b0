// Counts control ticks in the handler while the main loop runs arithmetic; each tick once
#include "dor_top.h"

#define TICKS 12u
#define PERIOD 3000u

static volatile uint32_t ticks;

void __attribute__((interrupt("machine"), aligned(4))) tick_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != DOR_IRQ_MCAUSE(DOR_IRQ_TICK)) dor_exit((cause << 8) | 0xEEu);
  ticks++;
}

int main(void) {
  uint32_t local = 1;
  uint32_t timer_ticks;

  csr_write(mtvec, (uint32_t)&tick_trap);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, PERIOD);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_TICK);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  while (ticks < TICKS) local = (local << 1) + (local >> 7) + ticks * 3u;

  // Stop the timer, then let a tick already pending be taken before counting
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, 0);
  wait_cycles(200);
  irq_disable();
  timer_ticks = reg_read(DOR_TIMER_BASE + DOR_TIMER_PERIOD_COUNT);
  report(0, ticks);
  report(1, timer_ticks);
  report(2, local);
  if (ticks != timer_ticks) DOR_FAIL(1);
  return (int)DOR_PASS;
}
