// A store loop whose base register the testbench upsets
#include "dor_top.h"

static volatile uint32_t slots[8];

int main(void) {
  reg_write(DOR_MARKER, 1u);

  // s2 holds the base and is read by the store alone. The store follows a run of plain
  // instructions, so the ones before it are still unverified when it reaches writeback.
  asm volatile(
      "  mv   s2, %[base]\n"
      "  li   s3, 4000\n"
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
      : [base] "r"(&slots[3])
      : "s2", "s3", "t0", "t1", "memory");

  report(0, slots[3]);
  if (slots[3] != 1u) DOR_FAIL(1);
  return (int)DOR_PASS;
}
