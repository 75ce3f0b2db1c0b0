// Telemetry stores to an AHB device that stops answering, with the watchdog kicked every loop
#include "dor_top.h"

#define STUCK_WORD 0x80000300u
#define TELEMETRY 0x40000400u
#define TELEMETRY_WORDS 64u

int main(void) {
  uint32_t count = 0;

  reg_write(STUCK_WORD, 0x5EAD0001u);
  for (;;) {
    reg_write(TELEMETRY + 4u * (count % TELEMETRY_WORDS), count);
    reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_KICK, DOR_SAFETY_WDOG_KEY);
    count++;
  }
}
