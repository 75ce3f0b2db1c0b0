// Attitude control law: quaternion feedback with rate damping, once per control tick
#include <stdint.h>

#include "dor_regs.h"
#include "dor_rt.h"

// Sensor and actuator offsets until their block headers are in place
#ifndef DOR_SENSOR_CTRL
#define DOR_SENSOR_CTRL 0x000u
#define DOR_SENSOR_CTRL_LATCH (1u << 31)
#define DOR_SENSOR_VOTE_XY 0x010u
#define DOR_SENSOR_VOTE_Z 0x014u
#define DOR_SENSOR_UART_DATA(ch) (0x440u + ((ch) << 7))
#endif
#ifndef DOR_ACTUATOR_RELEASE
#define DOR_ACTUATOR_RELEASE 0x000u
#define DOR_ACTUATOR_WHEEL_CMD(w) (0x100u + ((w) << 4))
#endif

#define CONTROL_PERIOD_CYCLES 20000u
#define CONTROL_CYCLES 60u
#define NUM_AXES 3

// Gains in wheel counts per Q15 quaternion unit and per gyro LSB
#define KP 5
#define KD 15
#define CMD_LIMIT 32767

// Target: ten degrees about z, Q15, scalar first
static const int32_t target[4] = {32643, 0, 0, 2856};

static volatile uint32_t ticks;

static int32_t sext16(uint32_t value) {
  return (int32_t)(int16_t)(value & 0xFFFFu);
}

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

static void read_tracker(int32_t *quaternion) {
  const volatile uint8_t *payload =
      (const volatile uint8_t *)(DOR_SENSOR_BASE + DOR_SENSOR_UART_DATA(0));
  for (int i = 0; i < 4; i++) {
    quaternion[i] = (int32_t)(int16_t)((payload[2 * i] << 8) | payload[2 * i + 1]);
  }
}

static void control_step(void) {
  int32_t rate[NUM_AXES];
  int32_t measured[4];
  int32_t error[4];
  uint32_t pair;

  // Consistent snapshot of the voted rates and the last tracker frame
  reg_write(DOR_SENSOR_BASE + DOR_SENSOR_CTRL,
            reg_read(DOR_SENSOR_BASE + DOR_SENSOR_CTRL) | DOR_SENSOR_CTRL_LATCH);
  pair = reg_read(DOR_SENSOR_BASE + DOR_SENSOR_VOTE_XY);
  rate[0] = sext16(pair);
  rate[1] = sext16(pair >> 16);
  rate[2] = sext16(reg_read(DOR_SENSOR_BASE + DOR_SENSOR_VOTE_Z));
  read_tracker(measured);
  attitude_error(measured, error);

  // Wheel torque opposes the wanted body torque
  for (int axis = 0; axis < NUM_AXES; axis++) {
    int32_t pointing = (error[0] >= 0) ? error[axis + 1] : -error[axis + 1];
    int32_t body = -(KP * pointing) - KD * rate[axis];
    reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_WHEEL_CMD(axis), (uint32_t)saturate(-body));
  }
  reg_write(DOR_ACTUATOR_BASE + DOR_ACTUATOR_RELEASE, 1u);

  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_WDOG_KICK, DOR_SAFETY_WDOG_KEY);
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_DL_DONE, 1u);
}

void __attribute__((interrupt("machine"), aligned(4))) control_trap(void) {
  uint32_t cause = csr_read(mcause);
  if (cause != DOR_IRQ_MCAUSE(DOR_IRQ_TICK)) dor_exit((cause << 8) | 0xEEu);
  ticks++;
}

int main(void) {
  uint32_t done = 0;

  csr_write(mtvec, (uint32_t)&control_trap);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_PERIOD, CONTROL_PERIOD_CYCLES);
  reg_write(DOR_TIMER_BASE + DOR_TIMER_CTRL, DOR_TIMER_CTRL_ENABLE);
  reg_write(DOR_VIC_BASE + DOR_VIC_ENABLE, 1u << DOR_IRQ_TICK);
  csr_set(mie, MIE_MEIE);
  irq_enable();

  while (done < CONTROL_CYCLES) {
    while (ticks == done) wait_for_interrupt();
    done++;
    control_step();
  }
  return (int)DOR_PASS;
}
