// Bare-metal runtime: exit, CSR access, memory helpers
#ifndef DOR_RT_H
#define DOR_RT_H

#include <stddef.h>
#include <stdint.h>

#define DOR_PASS 1u

void dor_exit(uint32_t code) __attribute__((noreturn));

#define csr_read(name) \
  ({ \
    uint32_t value_; \
    __asm__ volatile("csrr %0, " #name : "=r"(value_)); \
    value_; \
  })
#define csr_write(name, value) __asm__ volatile("csrw " #name ", %0" : : "r"(value))
#define csr_set(name, value) __asm__ volatile("csrs " #name ", %0" : : "r"(value))
#define csr_clear(name, value) __asm__ volatile("csrc " #name ", %0" : : "r"(value))

#define MSTATUS_MIE (1u << 3)
#define MIE_MEIE (1u << 11)

static inline void reg_write(uintptr_t addr, uint32_t value) {
  *(volatile uint32_t *)addr = value;
}

static inline uint32_t reg_read(uintptr_t addr) {
  return *(volatile uint32_t *)addr;
}

static inline void irq_enable(void) {
  csr_set(mstatus, MSTATUS_MIE);
}

static inline void irq_disable(void) {
  csr_clear(mstatus, MSTATUS_MIE);
}

static inline void wait_for_interrupt(void) {
  __asm__ volatile("wfi");
}

void *memset(void *dest, int value, size_t count);
void *memcpy(void *dest, const void *src, size_t count);

#endif
