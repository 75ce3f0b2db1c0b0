// A loop whose instructions nearly all read s5, for residue flips at any distance from an
// epoch boundary
#include "dor_top.h"

#define ROUNDS 6000u
// Each read pops the testbench FIFO and returns the next value
#define FIFO_ADDR 0x80000100u

static volatile uint32_t chain[2];

int main(void) {
  uint32_t count = ROUNDS;
  uint32_t device_sum = 0;
  uint32_t first_pop;
  uint32_t expected = 0;

  // Thirteen instructions, so epochs of 128 end at every position of the loop. The word in
  // the DTCM carries the value from one round to the next, so a lost or doubled store shows in
  // every later load. s5 is never written inside the loop.
  chain[0] = 1u;
  first_pop = reg_read(FIFO_ADDR);
  reg_write(DOR_MARKER, 1u);
  asm volatile(
      "  li   s5, 0x2545F491\n"
      "1:\n"
      "  lw   t0, 0(%[chain])\n"
      "  add  t0, t0, s5\n"
      "  xor  t1, t0, s5\n"
      "  slli t2, t1, 1\n"
      "  sub  t1, t2, s5\n"
      "  or   t2, t1, s5\n"
      "  add  t0, t0, t2\n"
      "  sw   t0, 0(%[chain])\n"
      "  xor  t2, t2, s5\n"
      "  lw   t1, 0(%[ahb])\n"
      "  add  %[sum], %[sum], t1\n"
      "  addi %[count], %[count], -1\n"
      "  bnez %[count], 1b\n"
      : [sum] "+r"(device_sum), [count] "+r"(count)
      : [chain] "r"(&chain[0]), [ahb] "r"(FIFO_ADDR)
      : "s5", "t0", "t1", "t2", "memory");

  // The same recurrence again in C
  {
    uint32_t word = 1u;
    const uint32_t key = 0x2545F491u;
    for (uint32_t i = 0; i < ROUNDS; i++) {
      uint32_t a = word + key;
      uint32_t b = ((a ^ key) << 1) - key;
      word = a + (b | key);
    }
    expected = word;
  }

  // A replayed read that took another read's log entry shows in the sum of the pops
  {
    uint32_t pops = 0;
    for (uint32_t i = 1; i <= ROUNDS; i++) pops += first_pop + i;
    report(0, chain[0]);
    report(1, device_sum);
    if (chain[0] != expected) DOR_FAIL(1);
    if (device_sum != pops) DOR_FAIL(2);
  }
  return (int)DOR_PASS;
}
