// Bursts of back-to-back stores to AHB memory, more than the store buffer holds, each burst
// read back before the next
#include "dor_top.h"

#define ROUNDS 12u
#define BURST 24u
#define AHB_MEM 0x40000000u

int main(void) {
  volatile uint32_t *mem = (volatile uint32_t *)AHB_MEM;
  uint32_t sum = 0;
  for (uint32_t round = 0; round < ROUNDS; round++) {
    volatile uint32_t *slot = mem + 32u * round;
    uint32_t seed = 0x9E3779B9u * (round + 1u);
#pragma GCC unroll 24
    for (uint32_t i = 0; i < BURST; i++) slot[i] = seed + i;
    for (uint32_t i = 0; i < BURST; i++) {
      if (slot[i] != seed + i) DOR_FAIL(0x100u + round);
      sum += slot[i];
    }
  }
  report(0, sum);
  return (int)DOR_PASS;
}
