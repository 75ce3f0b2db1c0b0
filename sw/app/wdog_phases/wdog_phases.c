// Watchdog and deadline monitor: each core reset moves the program to its next phase
#include "dor_top.h"

#define WDOG_WINDOW 2000u
#define TICK_PERIOD 3000u

static void wait_tick(void) {
  uint32_t count = reg_read(DOR_TIMER_BASE + DOR_TIMER_PERIOD_COUNT);
  while (reg_read(DOR_TIMER_BASE + DOR_TIMER_PERIOD_COUNT) == count) {
  }
}

static void kick(uint32_t key) {
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_KICK, key);
}

static void report_done(void) {
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_DL_DONE, 1u);
}

int main(void) {
  uint32_t phase = reg_read(DOR_SYS_BASE + DOR_SYS_CORE_RESETS);

  report(0, phase);
  switch (phase) {
    case 0:
      // One good kick, then one inside the window
      wait_cycles(WDOG_WINDOW + 500u);
      kick(DOR_SAFETY_WDOG_KEY);
      kick(DOR_SAFETY_WDOG_KEY);
      break;
    case 1:
      wait_cycles(WDOG_WINDOW + 500u);
      kick(0x12345678u);
      break;
    case 2:
      // No kick at all
      break;
    default: {
      // Reports after ticks A and B, none after C and D, one after E: two misses
      reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, TICK_PERIOD);
      reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
      reg_write(DOR_SAFETY_BASE + DOR_SAFETY_DL_CTRL, 1u);
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      report_done();
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      report_done();
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      report_done();
      wait_tick();
      kick(DOR_SAFETY_WDOG_KEY);
      report_done();
      reg_write(DOR_SAFETY_BASE + DOR_SAFETY_DL_CTRL, 0);
      reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_CTRL, 0);
      report(1, reg_read(DOR_SAFETY_BASE + DOR_SAFETY_DL_MISSES));
      return (int)DOR_PASS;
    }
  }
  for (;;) {
  }
}
