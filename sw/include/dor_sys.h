/* SYS register block: offsets from DOR_SYS_BASE and field macros */
#ifndef DOR_SYS_H
#define DOR_SYS_H

#define DOR_SYS_BASE 0x20000000u

#define DOR_SYS_ID            0x000u
#define DOR_SYS_BUILD         0x004u
#define DOR_SYS_CHANNELS      0x008u
#define DOR_SYS_STATUS        0x00Cu
#define DOR_SYS_CKPT_CTRL     0x010u
#define DOR_SYS_SB_WATERMARK  0x014u
#define DOR_SYS_ITCM_SCRUB    0x018u
#define DOR_SYS_DTCM_SCRUB    0x01Cu
#define DOR_SYS_AHB_TIMEOUT   0x020u
#define DOR_SYS_RUN           0x024u
#define DOR_SYS_RETRIES       0x030u
#define DOR_SYS_ROLLBACKS     0x034u
#define DOR_SYS_CORE_RESETS   0x038u
#define DOR_SYS_COMMITS       0x03Cu
#define DOR_SYS_TMR_CORRECTIONS 0x040u
#define DOR_SYS_TMR_STUCK     0x044u

#define DOR_SYS_ID_VALUE      0x444F5201u

#define DOR_SYS_BUILD_SMALL(w)     ((w) & 0x1u)
#define DOR_SYS_BUILD_CORES(w)     (((w) >> 4) & 0xFu)
#define DOR_SYS_BUILD_ITCM_KIB(w)  (((w) >> 8) & 0xFFu)
#define DOR_SYS_BUILD_DTCM_KIB(w)  (((w) >> 16) & 0xFFu)

#define DOR_SYS_CHANNELS_SPI(w)    ((w) & 0xFu)
#define DOR_SYS_CHANNELS_UART(w)   (((w) >> 4) & 0xFu)
#define DOR_SYS_CHANNELS_WHEEL(w)  (((w) >> 8) & 0xFu)
#define DOR_SYS_CHANNELS_MTQ(w)    (((w) >> 12) & 0xFu)

#define DOR_SYS_STATUS_SAFE        (1u << 0)
#define DOR_SYS_STATUS_CORE_RESET  (1u << 1)
#define DOR_SYS_STATUS_FAULT       (1u << 2)
#define DOR_SYS_STATUS_RECOVERING  (1u << 3)

#define DOR_SYS_CKPT_CTRL_ENABLE   (1u << 0)
#define DOR_SYS_RUN_CORES          (1u << 0)

/* Units of TMR_STUCK and of the ERR_TMR_STUCK detail */
#define DOR_TMR_CORE_MAIN     0u
#define DOR_TMR_CORE_CHECKER  1u
#define DOR_TMR_RECOVERY      2u
#define DOR_TMR_EPOCH         3u
#define DOR_TMR_ITCM          4u
#define DOR_TMR_DTCM          5u
#define DOR_TMR_SYSTEM        6u
#define DOR_TMR_SENSOR        7u
#define DOR_TMR_ACTUATOR      8u
#define DOR_TMR_SAFETY        9u
#define DOR_TMR_NUM_UNITS     10u

#endif
