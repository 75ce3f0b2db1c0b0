// Epochs of exactly 128 instructions: a fence ends the previous epoch, 127 shifts follow, and
// the 128th instruction is the only ALU operation of the epoch
#include "dor_top.h"

#define ROUNDS 24u

#define SHIFT2 "slli t0, t0, 1\n srli t0, t0, 1\n"
#define SHIFT8 SHIFT2 SHIFT2 SHIFT2 SHIFT2
#define SHIFT32 SHIFT8 SHIFT8 SHIFT8 SHIFT8
#define SHIFT127 SHIFT32 SHIFT32 SHIFT32 SHIFT8 SHIFT8 SHIFT8 SHIFT2 SHIFT2 SHIFT2 "slli t0, t0, 1\n"

int main(void) {
  uint32_t sum = 0;
  for (uint32_t round = 0; round < ROUNDS; round++) {
    uint32_t value = round + 0x55u;
    __asm__ volatile(
        ".option push\n .option norvc\n"
        "mv t0, %1\n"
        "fence\n"
        SHIFT127
        "add %0, %0, t0\n"
        ".option pop\n"
        : "+r"(sum)
        : "r"(value)
        : "t0");
  }
  report(0, sum);
  // Each round adds round + 0x55 shifted left by one
  if (sum != 2u * (ROUNDS * 0x55u + ROUNDS * (ROUNDS - 1u) / 2u)) DOR_FAIL(1);
  return (int)DOR_PASS;
}
