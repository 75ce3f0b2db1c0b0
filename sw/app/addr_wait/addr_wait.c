// Straight-line loads from AHB memory behind the subordinate's wait states, summed and stored
#include "dor_top.h"

#define WORDS 32u

static volatile uint32_t *const table = (volatile uint32_t *)0x40000400u;

int main(void) {
  uint32_t sum = 0;
  uint32_t value;

  for (uint32_t i = 0; i < WORDS; i++) table[i] = 0x01000193u * (i + 1u);

  // Unrolled, so an address flip always lands on a load
  __asm__ volatile(
      ".set offset, 0\n"
      ".rept 32\n"
      "lw %1, offset(%2)\n"
      "add %0, %0, %1\n"
      ".set offset, offset + 4\n"
      ".endr\n"
      : "+r"(sum), "=&r"(value)
      : "r"(table)
      : "memory");

  table[WORDS] = sum;
  report(0, sum);
  return (int)DOR_PASS;
}
