// Patch a function in the ITCM behind slow AHB stores, then fence.i and call it
#include "dor_top.h"

#define SLOW_STORES 12u
#define TELEMETRY 0x40000800u

// li a0, value; ret
#define INSN_LI_A0(value) ((((uint32_t)(value)) << 20) | 0x00000513u)
#define INSN_RET 0x00008067u

uint32_t patch_target(void);

__asm__(".section .text.patch, \"ax\"\n"
        ".option push\n"
        ".option norvc\n"
        ".balign 4\n"
        ".globl patch_target\n"
        "patch_target:\n"
        "  li a0, 1\n"
        "  ret\n"
        ".option pop\n"
        ".text\n");

static void patch(uint32_t value) {
  volatile uint32_t *code = (volatile uint32_t *)(uintptr_t)&patch_target;
  for (uint32_t i = 0; i < SLOW_STORES; i++) reg_write(TELEMETRY + 4u * i, value * 100u + i);
  code[0] = INSN_LI_A0(value);
  code[1] = INSN_RET;
  __asm__ volatile("fence.i" ::: "memory");
}

int main(void) {
  if (patch_target() != 1u) DOR_FAIL(1);
  for (uint32_t value = 2; value < 6; value++) {
    patch(value);
    if (patch_target() != value) DOR_FAIL(value);
  }
  return (int)DOR_PASS;
}
