// Mixed traffic on every target: DTCM, AHB memory and devices, register blocks
#include "dor_top.h"

#define ROUNDS 400u
#define WORDS 32u
#define AHB_MEMORY 0x40001000u
#define AHB_DEVICE 0x80000400u

static uint32_t table[WORDS];

int main(void) {
  uint32_t check = 0;

  for (uint32_t i = 0; i < WORDS; i++) table[i] = i * 3u;
  for (uint32_t round = 0; round < ROUNDS; round++) {
    uint32_t slot = round % WORDS;
    uint32_t value = table[slot] * 5u + round;
    table[slot] = value;
    reg_write(AHB_MEMORY + 4u * slot, value);
    if (reg_read(AHB_MEMORY + 4u * slot) != value) DOR_FAIL(1);
    if ((round & 7u) == 0) {
      reg_write(AHB_DEVICE, round);
      reg_write(DOR_SAFETY_BASE + DOR_SAFETY_IRQ_ENABLE, 0);
      check += reg_read(DOR_SYS_BASE + DOR_SYS_ID) & 1u;
    }
  }
  if (check != ROUNDS / 8u) DOR_FAIL(2);
  return (int)DOR_PASS;
}
