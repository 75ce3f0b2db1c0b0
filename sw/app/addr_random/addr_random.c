// Loads and stores at random words of an AHB memory table, with arithmetic between them
#include "dor_top.h"

#define WORDS 64u
#define STEPS 360u

static volatile uint32_t *const table = (volatile uint32_t *)0x40000800u;

int main(void) {
  uint32_t state = 0x2545F491u;
  uint32_t sum = 0;

  for (uint32_t i = 0; i < WORDS; i++) table[i] = i * 0x9E3779B9u;

  reg_write(DOR_MARKER, 1);
  for (uint32_t step = 0; step < STEPS; step++) {
    state = state * 1664525u + 1013904223u;
    uint32_t index = (state >> 10) % WORDS;
    if (state & 0x80000000u) {
      table[index] = state ^ sum;
    } else {
      sum = ((sum << 3) | (sum >> 29)) + table[index] * (index | 1u);
    }
  }

  reg_write(DOR_MARKER, 2);

  for (uint32_t i = 0; i < WORDS; i += 8) sum ^= table[i];
  table[WORDS] = sum;
  report(0, sum);
  return (int)DOR_PASS;
}
