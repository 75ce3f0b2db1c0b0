// Plain arithmetic around one division, which runs exactly once
#include "dor_top.h"

static uint32_t mix(uint32_t value, uint32_t rounds) {
  for (uint32_t i = 0; i < rounds; i++) value = (value << 3) ^ (value >> 5) ^ i;
  return value;
}

int main(void) {
  volatile uint32_t numerator = 1000003u;
  volatile uint32_t divisor = 97u;
  uint32_t before = mix(1u, 600u);
  uint32_t quotient = numerator / divisor;
  uint32_t after = mix(quotient, 600u);

  report(0, quotient);
  report(1, before ^ after);
  if (quotient != 10309u) DOR_FAIL(1);
  return (int)DOR_PASS;
}
