// Attitude control law: quaternion feedback with rate damping, once per control tick
#include <stdint.h>

#include "dor_regs.h"
#include "dor_rt.h"

#ifndef CONTROL_PERIOD_CYCLES
#define CONTROL_PERIOD_CYCLES 10000u
#endif
#ifndef CONTROL_CYCLES
#define CONTROL_CYCLES 60u
#endif
#define NUM_AXES 3

// Gains in wheel counts per Q15 quaternion unit and per gyro LSB; the rate gain is
// RATE_GAIN / rate_gain_den = 15
#define KP 5
#define RATE_GAIN 45
#define CMD_LIMIT 32767

// Kept in data so that the divide is really executed, with a divisor that is a multiple of 3
int32_t rate_gain_den = 3;

// Target: ten degrees about z, or about x where the build has fewer than three wheels; Q15,
// scalar first
static const int32_t target_z[4] = {32643, 0, 0, 2856};
static const int32_t target_x[4] = {32643, 2856, 0, 0};
static const int32_t *target = target_z;
static uint32_t wheels;

static volatile uint32_t ticks;

static int32_t saturate(int32_t value) {
  if (value > CMD_LIMIT) return CMD_LIMIT;
  if (value < -CMD_LIMIT) return -CMD_LIMIT;
  return value;
}

// Error quaternion conj(target) * measured, all Q15
static void attitude_error(const int32_t *measured, int32_t *error) {
  const int32_t *t = target;
  const int32_t *m = measured;
  error[0] = (t[0] * m[0] + t[1] * m[1] + t[2] * m[2] + t[3] * m[3]) >> 15;
  error[1] = (t[0] * m[1] - t[1] * m[0] - t[2] * m[3] + t[3] * m[2]) >> 15;
  error[2] = (t[0] * m[2] + t[1] * m[3] - t[2] * m[0] - t[3] * m[1]) >> 15;
  error[3] = (t[0] * m[3] - t[1] * m[2] + t[2] * m[1] - t[3] * m[0]) >> 15;
}

// Payload byte 4k sits in bits 7:0 of snapshot word k; each Q15 value is high byte first
static void read_tracker(int32_t *quaternion) {
  uint32_t words[2];
  for (int k = 0; k < 2; k++) {
    words[k] = reg_read(DOR_SENSOR_BASE + DOR_SENSOR_UART(0, DOR_SENSOR_UART_SNAP_DATA(k)));
  }
  for (int i = 0; i < 4; i++) {
    uint32_t word = words[i / 2];
    uint32_t shift = 16u * (i % 2);
    uint32_t high = (word >> shift) & 0xFFu;
    uint32_t low = (word >> (shift + 8u)) & 0xFFu;
    quaternion[i] = (int32_t)(int16_t)((high << 8) | low);
  }
}

// A program with the watchdog on kicks only inside the window. After a core reset the count
// starts again from zero, and the first step can come well before the window opens.
static void watchdog_kick(void) {
#ifdef CONTROL_WDOG_WINDOW
  if (reg_read(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_COUNT) < CONTROL_WDOG_WINDOW) return;
#endif
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_KICK, DOR_SAFETY_WDOG_KEY);
}

static void control_step(void) {
  int32_t rate[NUM_AXES];
  int32_t measured[4];
  int32_t error[4];
  uint32_t pair;

  // Consistent snapshot of the voted rates and the last tracker frame
  (void)reg_read(DOR_SENSOR_BASE + DOR_SENSOR_SNAP_LATCH);
  pair = reg_read(DOR_SENSOR_BASE + DOR_SENSOR_VOTE_XY);
  rate[0] = DOR_SENSOR_LOW16(pair);
  rate[1] = DOR_SENSOR_HIGH16(pair);
  rate[2] = DOR_SENSOR_LOW16(reg_read(DOR_SENSOR_BASE + DOR_SENSOR_VOTE_Z));
  read_tracker(measured);
  attitude_error(measured, error);

  // Wheel torque opposes the wanted body torque
  for (uint32_t axis = 0; axis < NUM_AXES && axis < wheels; axis++) {
    int32_t pointing = (error[0] >= 0) ? error[axis + 1] : -error[axis + 1];
    int32_t body = -(KP * pointing) - (RATE_GAIN * rate[axis]) / rate_gain_den;
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL(axis, DOR_ACTUATOR_CMD),
              (uint32_t)saturate(-body) & 0xFFFFu);
  }
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);

  watchdog_kick();
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_DL_DONE, 1u);
}

// The sample set of a tick is complete when this interrupt arrives, so the latch below never
// races the SPI reads
void __attribute__((interrupt("machine"), aligned(4))) control_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != DOR_IRQ_MCAUSE(DOR_IRQ_SENSOR_SET)) dor_exit((cause << 8) | 0xEEu);
  ticks++;
}

// Every gyro, the magnetometer and the first tracker channel
static void sensor_setup(void) {
  uint32_t channels = reg_read(DOR_SYS_BASE + DOR_SYS_CHANNELS);
  wheels = DOR_SYS_CHANNELS_WHEEL(channels);
  if (wheels < NUM_AXES) target = target_x;
  uint32_t enable = DOR_SENSOR_CTRL_UART_EN(0);
  for (uint32_t c = 0; c < DOR_SYS_CHANNELS_SPI(channels); c++) enable |= DOR_SENSOR_CTRL_SPI_EN(c);
  reg_write(DOR_SENSOR_BASE + DOR_SENSOR_CTRL, enable);
}

#ifndef CONTROL_OWN_MAIN
int main(void) {
  uint32_t done = 0;

  sensor_setup();
#ifdef CONTROL_BAUD_DIV
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_BAUD_DIV, CONTROL_BAUD_DIV);
#endif

  csr_write(mtvec, (uint32_t)&control_trap);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, CONTROL_PERIOD_CYCLES);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_SENSOR_SET);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  while (done < CONTROL_CYCLES) {
    while (ticks == done) wait_for_interrupt();
    done++;
    control_step();
  }
  return (int)DOR_PASS;
}
#endif
