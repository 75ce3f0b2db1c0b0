// Torquer PWM settings, limits and duties over four releases, each read back
#include "dor_top.h"
#include "dor_load_fault.h"

#define TORQUERS 3u
#define STEPS 4u
#define CLAMP_ALL 0xFFFFFFFFu
#define PWM_FIELDS 0x00FFFFFFu
#define CLAMP_FIELDS 0x00FF00FFu
#define CHECK_ERR_FIELDS 0xFFu

struct torquer_setting {
  uint16_t period;
  uint8_t dead_time;
  uint16_t magnitude;
  uint16_t slew;
  int16_t duty;
};

// Periods and dead times differ per torquer and stay far from their reset values, so a setting
// that never lands shows at the gates. Step 1 clamps torquer 1 by magnitude and torquer 2 by
// slew, step 2 changes every PWM setting at run time and reverses torquer 0, step 3 stops
// torquers 0 and 1 and slews torquer 2 from 900 to 800 against a command of -2000, and step 4
// leaves torquers 0 and 1 running for the testbench's safe-mode check.
static const struct torquer_setting settings[STEPS][TORQUERS] = {
    {{1000u, 40u, 700u, 0xFFFFu, 500},
     {1500u, 60u, 600u, 0xFFFFu, -900},
     {2200u, 90u, 0x7FFFu, 300u, 800}},
    {{1800u, 120u, 700u, 0xFFFFu, -450},
     {900u, 30u, 400u, 200u, 350},
     {1250u, 75u, 0x7FFFu, 600u, 900}},
    {{1800u, 120u, 0x7FFFu, 0xFFFFu, 0},
     {900u, 30u, 0x7FFFu, 0xFFFFu, 0},
     {1250u, 75u, 950u, 100u, -2000}},
    {{700u, 50u, 0x7FFFu, 0xFFFFu, 300},
     {2600u, 200u, 0x7FFFu, 0xFFFFu, -250},
     {1250u, 75u, 0x7FFFu, 0xFFFFu, 0}},
};

static uintptr_t torquer_reg(uint32_t m, uint32_t reg) {
  return DOR_ACTUATOR_BASE + DOR_ACTUATOR_MTQ(m, reg);
}

// Slew step first, then the magnitude clamp
static int32_t limit(int32_t applied, int32_t staged, int32_t magnitude, int32_t slew,
                     uint32_t channel, uint32_t *clamp) {
  int32_t step = staged;
  int32_t result;

  if (step < applied - slew) step = applied - slew;
  if (step > applied + slew) step = applied + slew;
  result = step;
  if (result < -magnitude) result = -magnitude;
  if (result > magnitude) result = magnitude;

  if (step != staged) *clamp |= DOR_ACTUATOR_CLAMP_SLEW(channel);
  if (result != step) *clamp |= DOR_ACTUATOR_CLAMP_MAGNITUDE(channel);
  return result;
}

static void wait_go(uint32_t step) {
  __asm__ volatile("fence" ::: "memory");
  reg_write(DOR_MARKER, step);
  while (reg_read(DOR_GO) != step) {
  }
}

static uint32_t probe(uintptr_t addr) {
  uint32_t value;
  __asm__ volatile(".option push\n.option norvc\n"
                   "li %0, 0x1234\n"
                   "lw %0, 0(%1)\n"
                   ".option pop\n"
                   : "=&r"(value)
                   : "r"(addr)
                   : "memory");
  return value;
}

static int torquers_absent(void) {
  static const uint32_t regs[4] = {DOR_ACTUATOR_CMD, DOR_ACTUATOR_LIMIT, DOR_ACTUATOR_APPLIED,
                                   DOR_ACTUATOR_PWM};

  csr_write(mtvec, (uint32_t)&load_fault_trap);
  for (uint32_t m = 0; m < TORQUERS; m++) {
    for (uint32_t r = 0; r < 4u; r++) {
      uint32_t before = load_faults;
      uintptr_t addr = torquer_reg(m, regs[r]);
      if (probe(addr) != 0x1234u) DOR_FAIL(0x900u + 0x10u * m + r);
      if (load_faults != before + 1u) DOR_FAIL(0x940u + 0x10u * m + r);
      if (fault_tval != addr) DOR_FAIL(0x980u + 0x10u * m + r);
    }
  }

  // Releases go on as usual, and the testbench watches the gates meanwhile
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL(0, DOR_ACTUATOR_CMD), 1200u);
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);
  if (DOR_ACTUATOR_APPLIED_VALUE(reg_read(DOR_ACTUATOR_BASE +
                                          DOR_ACTUATOR_WHEEL(0, DOR_ACTUATOR_APPLIED))) != 1200) {
    DOR_FAIL(0x9F0u);
  }
  wait_go(1u);
  report(0, load_faults);
  return (int)DOR_PASS;
}

int main(void) {
  uint32_t build = reg_read(DOR_SYS_BASE + DOR_SYS_BUILD);
  uint32_t torquers = DOR_SYS_CHANNELS_MTQ(reg_read(DOR_SYS_BASE + DOR_SYS_CHANNELS));
  int32_t applied[TORQUERS] = {0, 0, 0};

  if (DOR_SYS_BUILD_SMALL(build)) {
    if (torquers != 0u) DOR_FAIL(0x800u + torquers);
    return torquers_absent();
  }
  if (torquers != TORQUERS) DOR_FAIL(0x800u + torquers);

  for (uint32_t step = 0; step < STEPS; step++) {
    uint32_t clamp = 0;
    uint32_t seen;

    // Settings and duties, then one release for all of them
    for (uint32_t m = 0; m < TORQUERS; m++) {
      const struct torquer_setting *s = &settings[step][m];
      reg_write(torquer_reg(m, DOR_ACTUATOR_PWM), DOR_ACTUATOR_PWM_VALUE(s->period, s->dead_time));
      reg_write(torquer_reg(m, DOR_ACTUATOR_LIMIT), DOR_ACTUATOR_LIMIT_VALUE(s->magnitude, s->slew));
      reg_write(torquer_reg(m, DOR_ACTUATOR_CMD), (uint16_t)s->duty);
    }
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_CLAMP, CLAMP_ALL);
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);

    // The loads wait until every store above has reached the block
    for (uint32_t m = 0; m < TORQUERS; m++) {
      const struct torquer_setting *s = &settings[step][m];
      uint32_t code = ((step + 1u) << 8) | (m << 4);
      applied[m] = limit(applied[m], s->duty, s->magnitude, s->slew, DOR_ACTUATOR_CHAN_MTQ(m), &clamp);

      seen = reg_read(torquer_reg(m, DOR_ACTUATOR_PWM));
      if ((seen & PWM_FIELDS) != DOR_ACTUATOR_PWM_VALUE(s->period, s->dead_time)) DOR_FAIL(code | 1u);
      seen = reg_read(torquer_reg(m, DOR_ACTUATOR_LIMIT));
      if (seen != DOR_ACTUATOR_LIMIT_VALUE(s->magnitude, s->slew)) DOR_FAIL(code | 2u);
      seen = reg_read(torquer_reg(m, DOR_ACTUATOR_APPLIED));
      if (seen != (uint32_t)applied[m]) DOR_FAIL(code | 3u);
      seen = reg_read(torquer_reg(m, DOR_ACTUATOR_CMD));
      if ((seen & 0xFFFFu) != (uint16_t)s->duty) DOR_FAIL(code | 4u);
    }
    seen = reg_read(DOR_ACTUATOR_BASE + DOR_ACTUATOR_CLAMP);
    if ((seen & CLAMP_FIELDS) != clamp) DOR_FAIL(((step + 1u) << 8) | 0xC0u);
    seen = reg_read(DOR_ACTUATOR_BASE + DOR_ACTUATOR_CHECK_ERR);
    if ((seen & CHECK_ERR_FIELDS) != 0u) DOR_FAIL(((step + 1u) << 8) | 0xC1u);

    wait_go(step + 1u);
  }
  return (int)DOR_PASS;
}
