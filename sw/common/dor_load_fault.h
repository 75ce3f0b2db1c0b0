// Trap handler for programs that expect load access faults: it steps over the faulting 4-byte
// load, counts it and keeps its address. Any other trap ends the program with its cause.
#ifndef DOR_LOAD_FAULT_H
#define DOR_LOAD_FAULT_H

#include "dor_rt.h"

#define CAUSE_LOAD_ACCESS 5u

static volatile uint32_t load_faults;
static volatile uint32_t fault_tval;

static void __attribute__((interrupt("machine"), aligned(4), used)) load_fault_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != CAUSE_LOAD_ACCESS) dor_exit((cause << 8) | 0xEEu);
  fault_tval = csr_read(mtval);
  csr_write(mepc, csr_read(mepc) + 4u);
  load_faults++;
}

#endif
