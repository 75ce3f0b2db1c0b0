// Four reads of a device that outlasts the AHB timeout. Each times out and traps as a load
// access fault, and the handler steps over the load.
#include "dor_top.h"
#include "dor_load_fault.h"

#define SLOW_DEVICE 0x80001000u
#define READS 4u

int main(void) {
  csr_write(mtvec, (uint32_t)&load_fault_trap);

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
