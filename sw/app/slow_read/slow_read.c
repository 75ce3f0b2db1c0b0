// Twelve reads of a slow popping device, each sum stored to AHB memory. With QUEUED_STORES the
// read follows that many stores to AHB memory, so it waits behind their release on the bus.
#include "dor_top.h"

#define SLOW_DEVICE 0x80001000u
#define SUMS 0x40000200u
#define SCRATCH 0x40000300u
#define READS 12u

#ifndef QUEUED_STORES
#define QUEUED_STORES 0u
#endif

int main(void) {
  uint32_t sum = 0;

  for (uint32_t i = 0; i < READS; i++) {
    uint32_t value;
    __asm__ volatile("fence" ::: "memory");
    for (uint32_t k = 0; k < QUEUED_STORES; k++) reg_write(SCRATCH + 4u * k, i + k);
    __asm__ volatile("lw %0, 0(%1)" : "=r"(value) : "r"(SLOW_DEVICE) : "memory");
    sum += value;
    reg_write(SUMS + 4u * i, sum);
  }
  return (int)DOR_PASS;
}
