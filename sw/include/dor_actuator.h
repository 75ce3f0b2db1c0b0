/* Actuator output unit registers (ACTUATOR block) */
#ifndef DOR_ACTUATOR_H
#define DOR_ACTUATOR_H

#include <stdint.h>

#define DOR_ACTUATOR_BASE 0x20005000u

/* Global registers */
#define DOR_ACTUATOR_RELEASE   0x000u
#define DOR_ACTUATOR_STATUS    0x004u
#define DOR_ACTUATOR_CLAMP     0x008u
#define DOR_ACTUATOR_CHECK_ERR 0x00Cu
#define DOR_ACTUATOR_BAUD_DIV  0x010u

#define DOR_ACTUATOR_STATUS_BUSY(w) (1u << (w))
#define DOR_ACTUATOR_STATUS_SAFE    (1u << 31)

/* Channel numbers in CLAMP, CHECK_ERR and the error detail */
#define DOR_ACTUATOR_CHAN_WHEEL(w) (w)
#define DOR_ACTUATOR_CHAN_MTQ(m)   (4u + (m))
#define DOR_ACTUATOR_CLAMP_MAGNITUDE(ch) (1u << (ch))
#define DOR_ACTUATOR_CLAMP_SLEW(ch)      (1u << (16 + (ch)))
#define DOR_ACTUATOR_CHECK_ERR_CHAN(ch)  (1u << (ch))

/* Wheel w and torquer m */
#define DOR_ACTUATOR_WHEEL(w, reg) (0x100u + 0x10u * (w) + (reg))
#define DOR_ACTUATOR_MTQ(m, reg)   (0x200u + 0x10u * (m) + (reg))
#define DOR_ACTUATOR_CMD     0x0u
#define DOR_ACTUATOR_LIMIT   0x4u
#define DOR_ACTUATOR_APPLIED 0x8u
#define DOR_ACTUATOR_PWM     0xCu

#define DOR_ACTUATOR_LIMIT_VALUE(magnitude, slew) \
  (((uint32_t)(magnitude) & 0xFFFFu) | ((uint32_t)(slew) << 16))
#define DOR_ACTUATOR_APPLIED_VALUE(v) ((int16_t)((v) & 0xFFFFu))
#define DOR_ACTUATOR_APPLIED_SEQ(v)   (((v) >> 16) & 0xFFu)
#define DOR_ACTUATOR_PWM_VALUE(period, dead_time) \
  (((uint32_t)(period) & 0xFFFFu) | (((uint32_t)(dead_time) & 0xFFu) << 16))

/* Wheel frame */
#define DOR_ACTUATOR_WHEEL_SYNC   0xA5u
#define DOR_ACTUATOR_FRAME_BYTES  7u

#endif
