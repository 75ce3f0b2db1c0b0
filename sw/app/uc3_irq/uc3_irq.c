// Use case 3 with every safety source raising the safety interrupt. The handler kicks the
// watchdog, reads the newest fault-log entry and clears the sticky bits it saw. Between control
// steps the program computes with interrupts on instead of sleeping, so the stuck bit is met
// where the interrupt can be taken.
#define CONTROL_PERIOD_CYCLES 6000u
#define CONTROL_OWN_MAIN
#include "../control_law/control_law.c"

#include "dor_top.h"

#define WDOG_TIMEOUT_CYCLES 20000u
#define ALL_SOURCES ((1u << DOR_ERR_NUM_SOURCES) - 1u)

// Report words of the safety handler
#define REPORT_SAFETY_RUNS 0u
#define REPORT_STICKY 1u
#define REPORT_LOG_FILL 2u
#define REPORT_NEWEST_INFO 3u
#define REPORT_NEWEST_DETAIL 4u

static volatile uint32_t safety_runs;
static volatile uint32_t spin_sink;

static void safety_service(void) {
  uint32_t sticky = reg_read(DOR_SAFETY_BASE + DOR_SAFETY_STICKY);
  uint32_t fill;
  uint32_t newest;
  uint32_t info = 0;
  uint32_t detail = 0;

  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_KICK, DOR_SAFETY_WDOG_KEY);

  fill = reg_read(DOR_SAFETY_BASE + DOR_SAFETY_LOG_FILL);
  if (fill != 0) {
    newest = (reg_read(DOR_SAFETY_BASE + DOR_SAFETY_LOG_INDEX) - 1u) % DOR_SAFETY_LOG_DEPTH;
    info = reg_read(DOR_SAFETY_BASE + DOR_SAFETY_LOG_INFO(newest));
    detail = reg_read(DOR_SAFETY_BASE + DOR_SAFETY_LOG_DETAIL(newest));
  }

  // The VIC takes the safety line as an edge. A source that rose after the read above keeps
  // the line high through the clear, so the handler asks for another run itself.
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_STICKY, sticky);
  if (reg_read(DOR_SAFETY_BASE + DOR_SAFETY_STICKY) & ALL_SOURCES) {
    reg_write(DOR_VIC_BASE + DOR_VIC_PEND_SET, 1u << DOR_IRQ_SAFETY);
  }

  safety_runs++;
  report(REPORT_STICKY, sticky);
  report(REPORT_LOG_FILL, fill);
  report(REPORT_NEWEST_INFO, info);
  report(REPORT_NEWEST_DETAIL, detail);
  report(REPORT_SAFETY_RUNS, safety_runs);
}

void __attribute__((interrupt("machine"), aligned(4))) uc3_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause == DOR_IRQ_MCAUSE(DOR_IRQ_SENSOR_SET)) ticks++;
  else if (cause == DOR_IRQ_MCAUSE(DOR_IRQ_SAFETY)) safety_service();
  else dor_exit((cause << 8) | 0xEEu);
}

int main(void) {
  uint32_t done = 0;
  uint32_t spin = 1u;

  sensor_setup();

  csr_write(mtvec, (uint32_t)&uc3_trap);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_TIMEOUT, WDOG_TIMEOUT_CYCLES);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_CTRL, 1u);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_IRQ_ENABLE, ALL_SOURCES);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, CONTROL_PERIOD_CYCLES);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, (1u << DOR_IRQ_SENSOR_SET) | (1u << DOR_IRQ_SAFETY));
  csr_set(mie, MIE_MEIE);
  irq_enable();
  reg_write(DOR_MARKER, 1u);

  // Control steps until the testbench stops the run
  for (;;) {
    while (ticks == done) {
      for (uint32_t k = 0; k < 16u; k++) spin = ((spin << 3) ^ (spin >> 5)) + k;
      spin_sink = spin;
    }
    done++;
    control_step();
  }
}
