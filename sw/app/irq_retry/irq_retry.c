// Tick handler with a long arithmetic body; the testbench flips results while it runs
#include "dor_top.h"

#define TICKS 8u
#define PERIOD 6000u
#define HANDLER_STEPS 400u

static volatile uint32_t ticks;
static volatile uint32_t handler_sum;
static volatile uint32_t main_sum;

static uint32_t mix(uint32_t value, uint32_t step) {
  value = (value ^ (value << 5)) + step * 7u;
  value = value * 2654435761u + (value >> 3);
  return value;
}

void __attribute__((interrupt("machine"), aligned(4))) tick_trap(void) {
  uint32_t cause = csr_read(mcause);
  uint32_t value = ticks;
  if (cause != DOR_IRQ_MCAUSE(DOR_IRQ_TICK)) dor_exit((cause << 8) | 0xEEu);
  for (uint32_t step = 0; step < HANDLER_STEPS; step++) value = mix(value, step);
  handler_sum += value;
  ticks++;
}

// Same arithmetic without interrupts, to check the handler's result
static uint32_t expected_sum(void) {
  uint32_t sum = 0;
  for (uint32_t tick = 0; tick < TICKS; tick++) {
    uint32_t value = tick;
    for (uint32_t step = 0; step < HANDLER_STEPS; step++) value = mix(value, step);
    sum += value;
  }
  return sum;
}

int main(void) {
  uint32_t local = 0;

  csr_write(mtvec, (uint32_t)&tick_trap);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, PERIOD);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_TICK);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  // The interrupted code keeps its own running value, so a wrong mepc shows up here too
  while (ticks < TICKS) local = mix(local, ticks) ^ local;
  irq_disable();
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, 0);
  main_sum = local;

  if (handler_sum != expected_sum()) DOR_FAIL(1);
  report(0, ticks);
  return (int)DOR_PASS;
}
