// Releases wheel commands back to back so that a frame is always in flight
#include "dor_top.h"

int main(void) {
  uint32_t wheels = DOR_SYS_CHANNELS_WHEEL(reg_read(DOR_SYS_BASE + DOR_SYS_CHANNELS));
  uint32_t count = 0;

  for (;;) {
    for (uint32_t w = 0; w < wheels; w++) {
      reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL(w, DOR_ACTUATOR_CMD),
                (1000u + 100u * w + count) & 0xFFFFu);
    }
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);
    wait_cycles(2000);
    count++;
  }
}
