/* Sensor input unit registers (SENSOR block) */
#ifndef DOR_SENSOR_H
#define DOR_SENSOR_H

#include <stdint.h>

#define DOR_SENSOR_BASE 0x20004000u

/* Global registers */
#define DOR_SENSOR_CTRL        0x000u
#define DOR_SENSOR_STATUS      0x004u
#define DOR_SENSOR_SNAP_LATCH  0x008u
#define DOR_SENSOR_SNAP_SEQ    0x00Cu
#define DOR_SENSOR_VOTE_XY     0x010u
#define DOR_SENSOR_VOTE_Z      0x014u
#define DOR_SENSOR_VOTE_STATUS 0x018u
#define DOR_SENSOR_VOTE_TIME   0x01Cu

#define DOR_SENSOR_CTRL_SPI_EN(c)  (1u << (c))
#define DOR_SENSOR_CTRL_UART_EN(u) (1u << (8 + (u)))
#define DOR_SENSOR_CTRL_LATCH      (1u << 31)

#define DOR_SENSOR_STATUS_BUSY(c)   (1u << (c))
#define DOR_SENSOR_STATUS_STALE(c)  (1u << (8 + (c)))
#define DOR_SENSOR_STATUS_SET_SEQ(v) (((v) >> 16) & 0xFFFFu)

/* Vote kind per axis (VOTE_STATUS bits 2a+1:2a) */
#define DOR_SENSOR_VOTE_NONE   0u
#define DOR_SENSOR_VOTE_SINGLE 1u
#define DOR_SENSOR_VOTE_MEAN   2u
#define DOR_SENSOR_VOTE_MEDIAN 3u
#define DOR_SENSOR_VOTE_KIND(v, a)     (((v) >> (2 * (a))) & 0x3u)
#define DOR_SENSOR_VOTE_DEGRADED(a)    (1u << (8 + (a)))
#define DOR_SENSOR_VOTE_INVALID(a)     (1u << (12 + (a)))

/* SPI channel c */
#define DOR_SENSOR_SPI(c, reg) (0x100u + 0x20u * (c) + (reg))
#define DOR_SENSOR_SPI_CFG        0x00u
#define DOR_SENSOR_SPI_RANGE      0x04u
#define DOR_SENSOR_SPI_CHECK      0x08u
#define DOR_SENSOR_SPI_HEALTH     0x0Cu
#define DOR_SENSOR_SPI_SNAP_XY    0x10u
#define DOR_SENSOR_SPI_SNAP_Z     0x14u
#define DOR_SENSOR_SPI_SNAP_FLAGS 0x18u
#define DOR_SENSOR_SPI_SNAP_TIME  0x1Cu

#define DOR_SENSOR_SPI_CFG_VALUE(cmd, nbytes, cpol, cpha, half)                           \
  (((uint32_t)(cmd) & 0xFFu) | (((uint32_t)(nbytes) & 0xFu) << 8) |                       \
   (((uint32_t)(cpol) & 1u) << 12) | (((uint32_t)(cpha) & 1u) << 13) |                    \
   (((uint32_t)(half) & 0xFFu) << 16))
#define DOR_SENSOR_SPI_RANGE_VALUE(min, max) \
  (((uint32_t)(uint16_t)(min)) | ((uint32_t)(uint16_t)(max) << 16))
#define DOR_SENSOR_SPI_CHECK_VALUE(rate, stuck_n, stale_ticks)                           \
  (((uint32_t)(rate) & 0xFFFFu) | (((uint32_t)(stuck_n) & 0xFFu) << 16) |                 \
   (((uint32_t)(stale_ticks) & 0xFFu) << 24))

#define DOR_SENSOR_HEALTH_RANGE(v) ((v) & 0xFFu)
#define DOR_SENSOR_HEALTH_RATE(v)  (((v) >> 8) & 0xFFu)
#define DOR_SENSOR_HEALTH_STUCK(v) (((v) >> 16) & 0xFFu)
#define DOR_SENSOR_HEALTH_STALE(v) (((v) >> 24) & 0xFFu)

#define DOR_SENSOR_FLAGS_AXIS_GOOD(a)  (1u << (a))
#define DOR_SENSOR_FLAGS_GOOD          (1u << 3)
#define DOR_SENSOR_FLAGS_STALE         (1u << 4)
#define DOR_SENSOR_FLAGS_FRESH         (1u << 5)
#define DOR_SENSOR_FLAGS_VALID         (1u << 6)
#define DOR_SENSOR_FLAGS_RANGE_FAIL(a) (1u << (8 + (a)))
#define DOR_SENSOR_FLAGS_RATE_FAIL(a)  (1u << (12 + (a)))
#define DOR_SENSOR_FLAGS_STUCK_FAIL(a) (1u << (16 + (a)))

/* Signed halves of SNAP_XY, SNAP_Z, VOTE_XY and VOTE_Z */
#define DOR_SENSOR_LOW16(v)  ((int16_t)((v) & 0xFFFFu))
#define DOR_SENSOR_HIGH16(v) ((int16_t)((v) >> 16))

/* UART channel u */
#define DOR_SENSOR_UART(u, reg) (0x400u + 0x80u * (u) + (reg))
#define DOR_SENSOR_UART_CFG       0x00u
#define DOR_SENSOR_UART_HEALTH    0x04u
#define DOR_SENSOR_UART_COUNT     0x08u
#define DOR_SENSOR_UART_SNAP_INFO 0x0Cu
#define DOR_SENSOR_UART_SNAP_TIME 0x10u
#define DOR_SENSOR_UART_SNAP_DATA(k) (0x40u + 4u * (k))

#define DOR_SENSOR_UART_CFG_VALUE(baud_div, gap) \
  (((uint32_t)(baud_div) & 0xFFFu) | ((uint32_t)(gap) << 16))
#define DOR_SENSOR_UART_HEALTH_CRC(v)     ((v) & 0xFFu)
#define DOR_SENSOR_UART_HEALTH_FRAMING(v) (((v) >> 8) & 0xFFu)
#define DOR_SENSOR_UART_HEALTH_OVERRUN(v) (((v) >> 16) & 0xFFu)
#define DOR_SENSOR_UART_HEALTH_TIMEOUT(v) (((v) >> 24) & 0xFFu)
#define DOR_SENSOR_UART_COUNT_GOOD(v)     ((v) & 0xFFFFu)
#define DOR_SENSOR_UART_COUNT_JUNK(v)     ((v) >> 16)
#define DOR_SENSOR_UART_INFO_LENGTH(v)    ((v) & 0x3Fu)
#define DOR_SENSOR_UART_INFO_VALID        (1u << 8)
#define DOR_SENSOR_UART_INFO_FRESH        (1u << 9)

#define DOR_SENSOR_FRAME_MAX_LEN 32u

#endif
