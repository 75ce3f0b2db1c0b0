/* VIC register block: offsets from DOR_VIC_BASE and field macros */
#ifndef DOR_VIC_H
#define DOR_VIC_H

#define DOR_VIC_BASE 0x20002000u

#define DOR_VIC_PENDING   0x000u
#define DOR_VIC_PEND_SET  0x004u
#define DOR_VIC_PEND_CLR  0x008u
#define DOR_VIC_ENABLE    0x00Cu
#define DOR_VIC_TYPE      0x010u
#define DOR_VIC_ACTIVE    0x014u
#define DOR_VIC_RAW       0x018u
#define DOR_VIC_PRIO(src) (0x020u + 4u * ((src) / 8u))

/* PRIO: 3-bit field per source, 4 bits apart */
#define DOR_VIC_PRIO_SHIFT(src)  (4u * ((src) % 8u))
#define DOR_VIC_PRIO_MASK        0x7u

#define DOR_VIC_ACTIVE_VALID   (1u << 31)
#define DOR_VIC_ACTIVE_MASKED  (1u << 30)
#define DOR_VIC_ACTIVE_ID(w)   ((w) & 0x1Fu)

/* Sources */
#define DOR_IRQ_TICK          0u
#define DOR_IRQ_SENSOR_SET    1u
#define DOR_IRQ_TRACKER       2u
#define DOR_IRQ_ACT_DONE      3u
#define DOR_IRQ_SAFETY        4u
#define DOR_IRQ_AHB_STORE     5u
#define DOR_IRQ_EXT(n)        (16u + (n))

/* mcause of source k is 0x80000000 | (16 + k) */
#define DOR_IRQ_MCAUSE(src)   (0x80000000u | (16u + (src)))

#endif
