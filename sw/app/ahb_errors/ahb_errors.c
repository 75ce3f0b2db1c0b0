// AHB error responses: a precise load access fault and an imprecise store error
#include "dor_top.h"

#define ERROR_LOAD 0x40008000u
#define ERROR_STORE 0x40008010u
#define GOOD_WORD 0x40000100u
#define CAUSE_LOAD_ACCESS 5u
#define STORE_ERROR_WAIT 4000u

static volatile uint32_t load_faults;
static volatile uint32_t store_errors;
static volatile uint32_t fault_tval;

void __attribute__((interrupt("machine"), aligned(4))) error_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause == CAUSE_LOAD_ACCESS) {
    // The faulting load is a 4-byte lw
    fault_tval = csr_read(mtval);
    csr_write(mepc, csr_read(mepc) + 4u);
    load_faults++;
  } else if (cause == DOR_IRQ_MCAUSE(DOR_IRQ_AHB_STORE)) {
    store_errors++;
    reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 0);
  } else {
    dor_exit((cause << 8) | 0xEEu);
  }
}

int main(void) {
  uint32_t value;
  uint32_t start;

  csr_write(mtvec, (uint32_t)&error_trap);

  // Precise: the load traps with the address in mtval and leaves a0 alone
  __asm__ volatile(".option push\n.option norvc\n"
                   "li %0, 0x1234\n"
                   "lw %0, 0(%1)\n"
                   ".option pop\n"
                   : "=&r"(value)
                   : "r"(ERROR_LOAD)
                   : "memory");
  if (load_faults != 1u) DOR_FAIL(1);
  if (fault_tval != ERROR_LOAD) DOR_FAIL(2);
  if (value != 0x1234u) DOR_FAIL(3);

  // A good access after the fault
  reg_write(GOOD_WORD, 0xC0FFEE00u);
  if (reg_read(GOOD_WORD) != 0xC0FFEE00u) DOR_FAIL(4);

  // Imprecise: the store retires, and the error comes back through the VIC
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_AHB_STORE);
  csr_set(mie, MIE_MEIE);
  irq_enable();
  reg_write(ERROR_STORE, 0xBAD0BAD0u);
  start = cycle_now();
  while (store_errors == 0 && cycle_now() - start < STORE_ERROR_WAIT) {
  }
  irq_disable();
  if (store_errors != 1u) DOR_FAIL(5);
  return (int)DOR_PASS;
}
