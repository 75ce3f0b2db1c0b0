// Rounds of a device read, divisions, TCM and AHB stores and plain arithmetic, with an external
// interrupt counted on the side. Every read of the popping device must give the next value.
#include "dor_top.h"

#define ROUNDS 64u
#define SPIN 24u
#define FIFO_ADDR 0x80000100u
#define EXT_SOURCE DOR_IRQ_EXT(0)

static volatile uint32_t irq_count;
static volatile uint32_t table[16];

// Kept in data, so every quotient comes from a real division
static volatile uint32_t divisors[4] = {3u, 7u, 12u, 45u};

void __attribute__((interrupt("machine"), aligned(4))) ext_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != DOR_IRQ_MCAUSE(EXT_SOURCE)) dor_exit((cause << 8) | 0xEEu);
  irq_count++;
}

int main(void) {
  uint32_t sum = 0x1234567u;
  uint32_t first;

  csr_write(mtvec, (uint32_t)&ext_trap);
  reg_write(DOR_VIC_BASE + DOR_VIC_TYPE, 1u << EXT_SOURCE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << EXT_SOURCE);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  // A reboot starts over, so the device count is taken relative to the first read
  first = reg_read(FIFO_ADDR);
  for (uint32_t round = 1; round <= ROUNDS; round++) {
    uint32_t value = reg_read(FIFO_ADDR);
    uint32_t quotient;
    uint32_t remainder;
    if (value != first + round) DOR_FAIL(0x100u + round);

    quotient = (value ^ (sum * 5u)) / divisors[round & 3u];
    remainder = (sum + value) % divisors[(round + 1u) & 3u];
    table[round & 15u] = quotient + remainder;
    sum += quotient ^ (remainder << 3);

    for (uint32_t k = 0; k < SPIN; k++) sum = ((sum << 1) ^ (sum >> 3)) + k;
    report(3, sum);
  }

  irq_disable();
  report(0, irq_count);
  report(1, sum);
  report(2, reg_read(FIFO_ADDR) - first);
  return (int)DOR_PASS;
}
