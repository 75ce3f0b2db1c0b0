// Stores to DTCM words that hold a single-bit error while the scrubber comes by. The testbench
// names the word and arms the flip of the first store to it, then releases the second store
// when the scrubber is close.
#include "dor_top.h"

#define ROUNDS 24u
#define TARGET 0x80000084u

static void handshake(uint32_t step) {
  __asm__ volatile("fence" ::: "memory");
  reg_write(DOR_MARKER, step);
  while (reg_read(DOR_GO) != step) {
  }
}

int main(void) {
  for (uint32_t round = 1; round <= ROUNDS; round++) {
    uint32_t old = 0xC0DE0000u | round;
    uint32_t value = 0x5C000000u | (round << 8) | 0x3Cu;
    volatile uint32_t *word;

    handshake(2u * round - 1u);
    word = (volatile uint32_t *)reg_read(TARGET);
    *word = old;
    handshake(2u * round);
    *word = value;
    __asm__ volatile("fence" ::: "memory");
    if (*word != value) DOR_FAIL(0x100u + round);
  }
  report(0, ROUNDS);
  return (int)DOR_PASS;
}
