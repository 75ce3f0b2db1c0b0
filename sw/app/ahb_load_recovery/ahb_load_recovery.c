// The use-case-3 region with an AHB load behind its add, between two wheel releases. The twelve
// released stores at the start of the region still drain when the load leaves the core, so the
// load waits behind them, and a retry or a rollback there finds it outstanding.
#define UC3_LOAD_BEHIND_ADD
#define main uc3_region_run
#include "../uc3_worst/uc3_worst.c"
#undef main

static void release_wheels(uint32_t wheels, uint32_t base) {
  for (uint32_t w = 0; w < wheels; w++) {
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL(w, DOR_ACTUATOR_CMD), (base + 100u * w) & 0xFFFFu);
  }
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);
}

int main(void) {
  uint32_t wheels = DOR_SYS_CHANNELS_WHEEL(reg_read(DOR_SYS_BASE + DOR_SYS_CHANNELS));

  release_wheels(wheels, 1000u);
  (void)uc3_region_run();
  release_wheels(wheels, 2000u);
  report(1, 2u);
  return (int)DOR_PASS;
}
