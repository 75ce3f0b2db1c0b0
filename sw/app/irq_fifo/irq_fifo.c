// Edge interrupts whose handler pops the test FIFO first, each value sent as a wheel command
#include "dor_top.h"

#define EXT_SOURCE DOR_IRQ_EXT(0)
#define RING_SIZE 64u

volatile uint32_t irq_count;
volatile uint32_t fifo_values[RING_SIZE];
static volatile uint32_t spin_sink;

void fifo_trap(void);

// The pop is the handler's second instruction, ahead of any CSR access and of the stack
// saves. GCC never allocates tp and the runtime leaves it alone, so it serves as scratch.
__asm__(
    "  .section .text.fifo_trap,\"ax\",@progbits\n"
    "  .align 2\n"
    "  .globl fifo_trap\n"
    "fifo_trap:\n"
    "  lui tp, %hi(0x80000100)\n"
    "  lw tp, %lo(0x80000100)(tp)\n"
    "  addi sp, sp, -16\n"
    "  sw t0, 0(sp)\n"
    "  sw t1, 4(sp)\n"
    "  sw t2, 8(sp)\n"
    "  la t0, irq_count\n"
    "  lw t1, 0(t0)\n"
    "  addi t2, t1, 1\n"
    "  sw t2, 0(t0)\n"
    "  andi t1, t1, 63\n"
    "  slli t1, t1, 2\n"
    "  la t0, fifo_values\n"
    "  add t0, t0, t1\n"
    "  sw tp, 0(t0)\n"
    "  lw t2, 8(sp)\n"
    "  lw t1, 4(sp)\n"
    "  lw t0, 0(sp)\n"
    "  addi sp, sp, 16\n"
    "  mret\n"
    "  .text\n");

static void send_command(uint32_t value) {
  int32_t command = (int32_t)((value * 613u) & 0x3FFFu) - 0x2000;
  while (reg_read(DOR_ACTUATOR_BASE + DOR_ACTUATOR_STATUS) & DOR_ACTUATOR_STATUS_BUSY(0)) {
  }
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL(0, DOR_ACTUATOR_CMD), (uint32_t)command);
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);
}

int main(void) {
  uint32_t done = 0;
  uint32_t first = 0;
  uint32_t sum = 0x2468ACEu;
  uint32_t spin = 1u;

  csr_write(mtvec, (uint32_t)&fifo_trap);
  reg_write(DOR_VIC_BASE + DOR_VIC_TYPE, 1u << EXT_SOURCE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << EXT_SOURCE);
  csr_set(mie, MIE_MEIE);
  irq_enable();
  reg_write(DOR_MARKER, 1u);

  for (;;) {
    while (done < irq_count) {
      uint32_t value = fifo_values[done % RING_SIZE];
      if (done == 0) first = value;
      else if (value != first + done) DOR_FAIL(0x100u + done);
      send_command(value);
      sum = sum * 31u + value;
      done++;
    }
    if (reg_read(DOR_GO) != 0 && done == irq_count) break;
    for (uint32_t k = 0; k < 40u; k++) spin = ((spin << 3) ^ (spin >> 5)) + k;
  }

  irq_disable();
  report(0, irq_count);
  report(1, done);
  report(2, sum);
  spin_sink = spin;
  return (int)DOR_PASS;
}
