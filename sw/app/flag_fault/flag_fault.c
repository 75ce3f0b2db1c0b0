// A store loop and a load loop whose base registers the testbench upsets
#include "dor_top.h"

// Rounds of each loop. The upset comes 500 cycles into a loop and its retry a few cycles later.
#define LOOP_ROUNDS 1000

static volatile uint32_t slots[8];

int main(void) {
  uint32_t sum = 0;

  // s2 holds the base and is read by the store alone. The store follows a run of plain
  // instructions, so the ones before it are still unverified when it reaches writeback.
  reg_write(DOR_MARKER, 1u);
  asm volatile(
      "  mv   s2, %[base]\n"
      "  li   s3, %[rounds]\n"
      "1:\n"
      "  xor  t0, t0, s3\n"
      "  slli t1, t0, 3\n"
      "  add  t0, t0, t1\n"
      "  srli t1, t0, 7\n"
      "  xor  t0, t0, t1\n"
      "  addi t0, t0, 5\n"
      "  sw   s3, 0(s2)\n"
      "  addi s3, s3, -1\n"
      "  bnez s3, 1b\n"
      :
      : [base] "r"(&slots[3]), [rounds] "i"(LOOP_ROUNDS)
      : "s2", "s3", "t0", "t1", "memory");

  // The same with a load through s4
  reg_write(DOR_MARKER, 2u);
  asm volatile(
      "  mv   s4, %[base]\n"
      "  li   s3, %[rounds]\n"
      "2:\n"
      "  xor  t0, t0, s3\n"
      "  slli t1, t0, 3\n"
      "  add  t0, t0, t1\n"
      "  srli t1, t0, 7\n"
      "  xor  t0, t0, t1\n"
      "  addi t0, t0, 5\n"
      "  lw   t1, 0(s4)\n"
      "  add  %[sum], %[sum], t1\n"
      "  addi s3, s3, -1\n"
      "  bnez s3, 2b\n"
      : [sum] "+r"(sum)
      : [base] "r"(&slots[3]), [rounds] "i"(LOOP_ROUNDS)
      : "s3", "s4", "t0", "t1", "memory");

  report(0, slots[3]);
  report(1, sum);
  if (slots[3] != 1u || sum != LOOP_ROUNDS) DOR_FAIL(1);
  return (int)DOR_PASS;
}
