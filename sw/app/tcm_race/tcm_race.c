// A store to a DTCM word with a single-bit error, then a load of it after 0 to 7 nops, so the
// store's drain meets the load's correction rewrite. The testbench arms the bit flip through
// the injection registers before each round.
#include "dor_top.h"

#define ROUNDS 32u
#define SLED 8u

static volatile uint32_t race_word __attribute__((aligned(4)));

#define RACE(store, nops) \
  __asm__ volatile( \
      ".option push\n .option norvc\n" \
      store " %[value], 0(%[word])\n" \
      ".rept " #nops "\n nop\n .endr\n" \
      "lw %[seen], 0(%[word])\n" \
      ".option pop\n" \
      : [seen] "=&r"(seen) \
      : [word] "r"(word), [value] "r"(value) \
      : "memory")

#define RACES(store) \
  switch (nops) { \
    case 0: RACE(store, 0); break; \
    case 1: RACE(store, 1); break; \
    case 2: RACE(store, 2); break; \
    case 3: RACE(store, 3); break; \
    case 4: RACE(store, 4); break; \
    case 5: RACE(store, 5); break; \
    case 6: RACE(store, 6); break; \
    default: RACE(store, 7); break; \
  }

static uint32_t race(volatile uint32_t *word, uint32_t nops, uint32_t value, uint32_t byte_store) {
  uint32_t seen;
  if (byte_store) {
    RACES("sb")
  } else {
    RACES("sw")
  }
  return seen;
}

int main(void) {
  for (uint32_t round = 1; round <= ROUNDS; round++) {
    uint32_t old = 0xC0DE0000u | round;
    uint32_t value = 0x5A000000u | (round << 8) | 0xA5u;
    uint32_t byte_store = (round - 1u) / SLED % 2u;
    uint32_t want = byte_store ? ((old & ~0xFFu) | (value & 0xFFu)) : value;
    uint32_t seen;

    // Handshake: the testbench arms the flip of the next DTCM write, then lets us go
    __asm__ volatile("fence" ::: "memory");
    reg_write(DOR_MARKER, round);
    while (reg_read(DOR_GO) != round) {
    }
    race_word = old;
    __asm__ volatile("fence" ::: "memory");

    seen = race(&race_word, (round - 1u) % SLED, value, byte_store);
    if (seen != want) DOR_FAIL(0x100u + round);
    __asm__ volatile("fence" ::: "memory");
    if (race_word != want) DOR_FAIL(0x200u + round);
  }
  report(0, ROUNDS);
  return (int)DOR_PASS;
}
