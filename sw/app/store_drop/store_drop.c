// Twelve AHB stores released together, then a wait for the core reset that the host forces
#include "dor_top.h"

#define SCRATCH 0x40000200u
#define STORES 12u

int main(void) {
  // The rebooted program only reports, so every scratch write on the bus is one of the first run
  if (reg_read(DOR_SYS_BASE + DOR_SYS_CORE_RESETS) != 0) return (int)DOR_PASS;

  // The twelfth store reaches the watermark and closes the epoch, and its commit releases all
  for (uint32_t i = 0; i < STORES; i++) reg_write(SCRATCH + 4u * i, 0x5D000000u + i);
  for (;;) {
  }
}
