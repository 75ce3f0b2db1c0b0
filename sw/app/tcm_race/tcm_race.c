// A store to a DTCM word with a single-bit error, then a load of it after 0 to 15 nops, so the
// store's drain meets the load's correction rewrite. The testbench arms the bit flip through
// the injection registers before each round.
#include "dor_top.h"

#define ROUNDS 32u
#define SLED 16u

static volatile uint32_t race_word __attribute__((aligned(4)));

#define NOP4 "nop\n nop\n nop\n nop\n"

static uint32_t race(volatile uint32_t *word, uint32_t skip, uint32_t value, uint32_t byte_store) {
  uint32_t seen;
  __asm__ volatile(
      ".option push\n .option norvc\n"
      "la t1, 1f\n"
      "slli t2, %[skip], 2\n"
      "add t1, t1, t2\n"
      "bnez %[byte], 2f\n"
      "sw %[value], 0(%[word])\n"
      "jr t1\n"
      "2: sb %[value], 0(%[word])\n"
      "jr t1\n"
      "1:\n" NOP4 NOP4 NOP4 NOP4
      "lw %[seen], 0(%[word])\n"
      ".option pop\n"
      : [seen] "=&r"(seen)
      : [word] "r"(word), [skip] "r"(skip), [value] "r"(value), [byte] "r"(byte_store)
      : "t1", "t2", "memory");
  return seen;
}

int main(void) {
  for (uint32_t round = 1; round <= ROUNDS; round++) {
    uint32_t old = 0xC0DE0000u | round;
    uint32_t value = 0x5A000000u | (round << 8) | 0xA5u;
    uint32_t byte_store = (round > ROUNDS / 2u);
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
