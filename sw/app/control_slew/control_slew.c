// The slew as a flight program runs it: watchdog on, and the maneuver resumed after a core reset
#define CONTROL_OWN_MAIN
#define CONTROL_WDOG_WINDOW (CONTROL_PERIOD_CYCLES / 2u)
#include "../control_law/control_law.c"

// One kick a control period: the window opens half a period after a kick and the watchdog
// expires after two. A kick skipped early after a reboot still comes before the timeout.
#define WDOG_TIMEOUT (2u * CONTROL_PERIOD_CYCLES)

// A rebooted program kicks as soon as the window opens, so an expiry inside the reboot window
// means it never came up and we go to safe mode. An upset after that first kick expires later
// and gets a core reset of its own.
#define REBOOT_WINDOW (WDOG_TIMEOUT + CONTROL_WDOG_WINDOW / 2u)

static void watchdog_setup(void) {
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_REBOOT_WINDOW, REBOOT_WINDOW);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_WINDOW, CONTROL_WDOG_WINDOW);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_TIMEOUT, WDOG_TIMEOUT);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_CTRL, 1u);
}

int main(void) {
  // The timer, the VIC and the safety manager keep their state through a core reset, and the
  // timer runs only once we have started the maneuver
  uint32_t resumed = reg_read(DOR_TIMER_BASE + DOR_TIMER_CTRL) & DOR_TIMER_CTRL_ENABLE;
  uint32_t done = 0;
  uint32_t seen = 0;

  sensor_setup();
  csr_write(mtvec, (uint32_t)&control_trap);

  // Steps are numbered by the timer's tick count. A rebooted program takes up the period under
  // way, whose step may have been lost to the reset; its interrupt is then still pending.
  if (resumed) {
    uint32_t period = reg_read(DOR_TIMER_BASE + DOR_TIMER_PERIOD_COUNT);
    done = (period > 0u) ? period - 1u : 0u;
    while (reg_read(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_COUNT) < CONTROL_WDOG_WINDOW) {
    }
    watchdog_kick();
  } else {
    watchdog_setup();
    reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, CONTROL_PERIOD_CYCLES);
    reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  }
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_SENSOR_SET);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  while (done < CONTROL_CYCLES) {
    uint32_t period;
    while (ticks == seen) wait_for_interrupt();
    seen = ticks;
    period = reg_read(DOR_TIMER_BASE + DOR_TIMER_PERIOD_COUNT);
    if (period == done) continue;
    done = period;
    control_step();
  }
  return (int)DOR_PASS;
}
