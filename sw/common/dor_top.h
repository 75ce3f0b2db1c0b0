// Helpers shared by the top-level test programs
#ifndef DOR_TOP_H
#define DOR_TOP_H

#include <stdint.h>

#include "dor_regs.h"
#include "dor_rt.h"

// Words that the testbench watches on the AHB device region
#define DOR_REPORT(k) (0x80000010u + 4u * (k))
#define DOR_MARKER    0x80000040u
#define DOR_GO        0x80000080u

#define DOR_FAIL(code) dor_exit(((uint32_t)(code) << 8) | 0xF0u)

static inline uint32_t cycle_now(void) {
  return reg_read(DOR_TIMER_BASE + DOR_TIMER_CYCLE_LO);
}

static inline void wait_cycles(uint32_t count) {
  uint32_t start = cycle_now();
  while (cycle_now() - start < count) {
  }
}

static inline void report(uint32_t index, uint32_t value) {
  reg_write(DOR_REPORT(index), value);
}

#endif
