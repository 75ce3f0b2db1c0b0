// Four reads of a device that outlasts the AHB timeout. Each times out and traps as a load
// access fault, and the handler steps over the load.
#include "dor_top.h"

#define SLOW_DEVICE 0x80001000u
#define READS 4u
#define CAUSE_LOAD_ACCESS 5u

static volatile uint32_t load_faults;
static volatile uint32_t fault_tval;

void __attribute__((interrupt("machine"), aligned(4))) timeout_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != CAUSE_LOAD_ACCESS) dor_exit((cause << 8) | 0xEEu);
  fault_tval = csr_read(mtval);
  csr_write(mepc, csr_read(mepc) + 4u);
  load_faults++;
}

int main(void) {
  csr_write(mtvec, (uint32_t)&timeout_trap);

  for (uint32_t i = 0; i < READS; i++) {
    uint32_t value;
    __asm__ volatile(".option push\n.option norvc\n"
                     "fence\n"
                     "li %0, 0x1234\n"
                     "lw %0, 0(%1)\n"
                     ".option pop\n"
                     : "=&r"(value)
                     : "r"(SLOW_DEVICE)
                     : "memory");
    if (value != 0x1234u) DOR_FAIL(1);
    if (load_faults != i + 1u) DOR_FAIL(2);
    if (fault_tval != SLOW_DEVICE) DOR_FAIL(3);
  }
  report(0, load_faults);
  return (int)DOR_PASS;
}
