// Core traffic on DTCM words and a VIC register while the host works on its own words
#include "dor_top.h"

#define ROUNDS 200u
#define SLOTS 16u
#define CORE_WORDS 0x10004000u

int main(void) {
  volatile uint32_t *slots = (volatile uint32_t *)CORE_WORDS;

  for (uint32_t slot = 0; slot < SLOTS; slot++) slots[slot] = 0;
  reg_write(DOR_MARKER, 1);

  for (uint32_t round = 1; round <= ROUNDS; round++) {
    uint32_t slot = round % SLOTS;
    slots[slot] = round;
    if (slots[slot] != round) DOR_FAIL(1);
    reg_write(DOR_VIC_BASE + DOR_VIC_PRIO(0), round & 0x7u);
    if (reg_read(DOR_VIC_BASE + DOR_VIC_PRIO(0)) != (round & 0x7u)) DOR_FAIL(2);
  }
  reg_write(DOR_MARKER, 2);
  return (int)DOR_PASS;
}
