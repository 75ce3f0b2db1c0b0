// Interrupts open while the reserved VIC sources are set from the host and from the core
#include "dor_top.h"

#define RESERVED 0x0000FFC0u

static volatile uint32_t entries;
static volatile uint32_t first_cause;

// Any entry is counted, and its source is disabled and cleared so that it cannot storm
void __attribute__((interrupt("machine"), aligned(4))) any_trap(void) {
  uint32_t cause = csr_read(mcause);
  uint32_t source = ((cause & 0x7FFFFFFFu) - 16u) & 0x1Fu;
  if (entries == 0) first_cause = cause;
  entries++;
  if (!(cause & 0x80000000u)) dor_exit((cause << 8) | 0xEEu);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, reg_read(DOR_VIC_BASE + DOR_VIC_ENABLE) & ~(1u << source));
  reg_write(DOR_VIC_BASE + DOR_VIC_PEND_CLR, 1u << source);
}

int main(void) {
  csr_write(mtvec, (uint32_t)&any_trap);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  // Host stage
  reg_write(DOR_MARKER, 1);
  while (reg_read(DOR_GO) != 1) {
  }

  // Core stage: level type, set, enable, then back to edge and set again
  reg_write(DOR_VIC_BASE + DOR_VIC_TYPE, ~RESERVED);
  reg_write(DOR_VIC_BASE + DOR_VIC_PEND_SET, RESERVED);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, RESERVED);
  report(2, reg_read(DOR_VIC_BASE + DOR_VIC_PENDING));
  report(3, reg_read(DOR_VIC_BASE + DOR_VIC_ACTIVE));
  reg_write(DOR_VIC_BASE + DOR_VIC_TYPE, 0xFFFFFFFFu);
  reg_write(DOR_VIC_BASE + DOR_VIC_PEND_SET, RESERVED);
  report(4, reg_read(DOR_VIC_BASE + DOR_VIC_PENDING));
  report(5, reg_read(DOR_VIC_BASE + DOR_VIC_ACTIVE));
  wait_cycles(2000);

  irq_disable();
  report(0, entries);
  report(1, first_cause);
  return (int)DOR_PASS;
}
