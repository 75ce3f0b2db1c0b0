// Control steps back to back, timed with checkpointing on and then off
#define CONTROL_OWN_MAIN
#include "../control_law/control_law.c"

#include "dor_top.h"

#define BENCH_STEPS 16u

static uint32_t timed_steps(void) {
  uint32_t start = cycle_now();
  for (uint32_t step = 0; step < BENCH_STEPS; step++) control_step();
  return cycle_now() - start;
}

int main(void) {
  sensor_setup();
  control_step();
  report(0, timed_steps());

  // The host turns checkpointing off and then sets the go word
  reg_write(DOR_MARKER, 1);
  while (reg_read(DOR_GO) == 0) {
  }
  control_step();
  report(1, timed_steps());
  return (int)DOR_PASS;
}
