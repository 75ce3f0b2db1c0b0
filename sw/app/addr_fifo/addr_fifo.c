// Straight-line reads of the popping device, summed and stored
#include "dor_top.h"

#define FIFO_DEVICE 0x80000100u

int main(void) {
  uint32_t sum = 0;
  uint32_t value;

  // No branch among the reads, so an address flip always lands on a device read
  __asm__ volatile(
      ".rept 200\n"
      "lw %1, 0(%2)\n"
      "add %0, %0, %1\n"
      ".endr\n"
      : "+r"(sum), "=&r"(value)
      : "r"(FIFO_DEVICE)
      : "memory");

  *(volatile uint32_t *)0x40000200u = sum;
  report(0, sum);
  return (int)DOR_PASS;
}
