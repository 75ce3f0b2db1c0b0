/* TIMER register block: offsets from DOR_TIMER_BASE and field macros */
#ifndef DOR_TIMER_H
#define DOR_TIMER_H

#define DOR_TIMER_BASE 0x20003000u

#define DOR_TIMER_CYCLE_LO      0x000u
#define DOR_TIMER_CYCLE_HI      0x004u
#define DOR_TIMER_TIME_LO       0x008u
#define DOR_TIMER_TIME_HI       0x00Cu
#define DOR_TIMER_CTRL          0x010u
#define DOR_TIMER_PERIOD        0x014u
#define DOR_TIMER_PERIOD_COUNT  0x018u
#define DOR_TIMER_PHASE         0x01Cu

#define DOR_TIMER_CTRL_ENABLE   (1u << 0)

/* TIME counts microseconds at 64 MHz: cycles >> 6 */
#define DOR_TIMER_CYCLES_PER_US 64u

#endif
