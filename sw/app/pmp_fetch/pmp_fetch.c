// U-mode jump into a word that PMP entry 0 denies to U mode; the fetch must trap
#include "dor_top.h"

// Far above the program, so no M-mode fetch ever runs into it
#define DENIED_ADDR 0x00004000u

// Entry 0 denies the 256 bytes at DENIED_ADDR, entry 7 grants everything else
#define PMPADDR_DENIED ((DENIED_ADDR >> 2) | 0x1Fu)
#define PMPCFG0_DENIED 0x00000018u
#define PMPCFG1_ALL 0x1F000000u

#define MSTATUS_MPP (3u << 11)
#define CAUSE_FETCH_ACCESS 1u

void user_entry(void);
void pmp_trap(void);

__asm__(".text\n"
        ".balign 4\n"
        ".globl user_entry\n"
        "user_entry:\n"
        "  li t0, 0x4000\n"
        "  jr t0\n"
        ".balign 4\n"
        ".globl pmp_trap\n"
        "pmp_trap:\n"
        "  la sp, __stack_top\n"
        "  call pmp_trap_check\n");

void pmp_trap_check(void) __attribute__((noreturn));

void pmp_trap_check(void) {
  uint32_t cause = csr_read(mcause);
  uint32_t value = csr_read(mtval);
  if (cause != CAUSE_FETCH_ACCESS) DOR_FAIL(cause + 0x10u);
  if (value != DENIED_ADDR) DOR_FAIL(2);
  dor_exit(DOR_PASS);
}

int main(void) {
  csr_write(mtvec, (uint32_t)(uintptr_t)&pmp_trap);
  csr_write(pmpaddr0, PMPADDR_DENIED);
  csr_write(pmpaddr7, 0xFFFFFFFFu);
  csr_write(pmpcfg0, PMPCFG0_DENIED);
  csr_write(pmpcfg1, PMPCFG1_ALL);

  // Into U mode at user_entry, which jumps to the denied word
  csr_write(mepc, (uint32_t)(uintptr_t)&user_entry);
  csr_clear(mstatus, MSTATUS_MPP);
  __asm__ volatile("mret");
  DOR_FAIL(3);
}
