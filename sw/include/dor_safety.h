/* SAFETY register block: offsets from DOR_SAFETY_BASE and field macros */
#ifndef DOR_SAFETY_H
#define DOR_SAFETY_H

#define DOR_SAFETY_BASE 0x20001000u

#define DOR_SAFETY_STATUS         0x000u
#define DOR_SAFETY_LOCK           0x004u
#define DOR_SAFETY_STICKY         0x008u
#define DOR_SAFETY_PENDING        0x00Cu
#define DOR_SAFETY_IRQ_ENABLE     0x010u
#define DOR_SAFETY_KEY            0x014u
#define DOR_SAFETY_DRAIN_BOUND    0x018u
#define DOR_SAFETY_REBOOT_WINDOW  0x01Cu
#define DOR_SAFETY_WDOG_CTRL      0x030u
#define DOR_SAFETY_WDOG_WINDOW    0x034u
#define DOR_SAFETY_WDOG_TIMEOUT   0x038u
#define DOR_SAFETY_WDOG_KICK      0x03Cu
#define DOR_SAFETY_WDOG_COUNT     0x040u
#define DOR_SAFETY_DL_CTRL        0x050u
#define DOR_SAFETY_DL_DONE        0x054u
#define DOR_SAFETY_DL_MISSES      0x058u
#define DOR_SAFETY_DL_CYCLES      0x05Cu
#define DOR_SAFETY_DL_LAST        0x060u
#define DOR_SAFETY_INJ_ENABLE     0x070u
#define DOR_SAFETY_INJ_SEL        0x074u
#define DOR_SAFETY_INJ_FIRE       0x078u
#define DOR_SAFETY_INJ_EVENT      0x07Cu
#define DOR_SAFETY_LOG_INDEX      0x080u
#define DOR_SAFETY_LOG_FILL       0x084u
#define DOR_SAFETY_LOG_WRAPS      0x088u
#define DOR_SAFETY_LOG_LOST       0x08Cu
#define DOR_SAFETY_LOG_CLEAR      0x090u
#define DOR_SAFETY_CLASS(src)     (0x100u + 4u * (src))
#define DOR_SAFETY_COUNT(src)     (0x200u + 4u * (src))

/* Fault log window: entry e at 0x800 + 16 e */
#define DOR_SAFETY_LOG_ENTRY(e)   (0x800u + 16u * (e))
#define DOR_SAFETY_LOG_INFO(e)    (DOR_SAFETY_LOG_ENTRY(e) + 0x0u)
#define DOR_SAFETY_LOG_DETAIL(e)  (DOR_SAFETY_LOG_ENTRY(e) + 0x4u)
#define DOR_SAFETY_LOG_TIME(e)    (DOR_SAFETY_LOG_ENTRY(e) + 0x8u)
#define DOR_SAFETY_LOG_DOUBLE(e)  (DOR_SAFETY_LOG_ENTRY(e) + 0xCu)
#define DOR_SAFETY_LOG_DEPTH      64u

#define DOR_SAFETY_LOG_INFO_SRC(w)   ((w) & 0x1Fu)
#define DOR_SAFETY_LOG_INFO_CLASS(w) (((w) >> 8) & 0x7u)
#define DOR_SAFETY_LOG_INFO_DOUBLE(w) (((w) >> 14) & 0x1u)
#define DOR_SAFETY_LOG_INFO_DETAIL_BAD(w) (((w) >> 15) & 0x1u)
#define DOR_SAFETY_LOG_INFO_SEQ(w)   (((w) >> 16) & 0xFFFFu)

/* Word 3 of an entry: the stored words that read with a double error */
#define DOR_SAFETY_LOG_DOUBLE_SOURCE (1u << 0) /* source and sequence number */
#define DOR_SAFETY_LOG_DOUBLE_DETAIL (1u << 1) /* detail, also sets detail bad */
#define DOR_SAFETY_LOG_DOUBLE_CLASS  (1u << 2) /* class and timestamp */

/* STATUS */
#define DOR_SAFETY_STATUS_SAFE       (1u << 0)
#define DOR_SAFETY_STATUS_RESET      (1u << 1)
#define DOR_SAFETY_STATUS_ROLLBACK   (1u << 2)
#define DOR_SAFETY_STATUS_AWAIT      (1u << 3)
#define DOR_SAFETY_STATUS_WINDOW     (1u << 4)
#define DOR_SAFETY_STATUS_LOCKED     (1u << 5)
#define DOR_SAFETY_STATUS_FAULT      (1u << 6)
#define DOR_SAFETY_STATUS_WDOG_ONLY  (1u << 7)
#define DOR_SAFETY_STATUS_STATE(w)   (((w) >> 8) & 0x7u)
#define DOR_SAFETY_STATUS_KEY_ARMED  (1u << 12)

/* Ladder states in STATUS.STATE */
#define DOR_SAFETY_STATE_RUN       0u
#define DOR_SAFETY_STATE_ROLLBACK  1u
#define DOR_SAFETY_STATE_DRAIN     2u
#define DOR_SAFETY_STATE_HOLD      3u
#define DOR_SAFETY_STATE_SAFE      4u

/* Error classes */
#define DOR_ECLS_LOG       0u
#define DOR_ECLS_RETRY     1u
#define DOR_ECLS_ROLLBACK  2u
#define DOR_ECLS_RESET     3u
#define DOR_ECLS_SAFE      4u

/* Error sources: bit positions of STICKY, PENDING, IRQ_ENABLE and indices of CLASS, COUNT */
#define DOR_ERR_RESIDUE        0u
#define DOR_ERR_RETRY_LIMIT    1u
#define DOR_ERR_LOCKSTEP       2u
#define DOR_ERR_VCOPY_PARITY   3u
#define DOR_ERR_CKPT_WALK      4u
#define DOR_ERR_CKPT_RESTORE   5u
#define DOR_ERR_ITCM_UE_FETCH  6u
#define DOR_ERR_DTCM_UE_LOAD   7u
#define DOR_ERR_TCM_CE         8u
#define DOR_ERR_SCRUB_UE       9u
#define DOR_ERR_REPLAY_DIV     10u
#define DOR_ERR_LOG_PARITY     11u
#define DOR_ERR_SB_UNCOMMIT    12u
#define DOR_ERR_SB_COMMIT      13u
#define DOR_ERR_WDOG           14u
#define DOR_ERR_DEADLINE       15u
#define DOR_ERR_AHB_STORE      16u
#define DOR_ERR_AHB_TIMEOUT    17u
#define DOR_ERR_STORE_DROP     18u
#define DOR_ERR_ACT_CHECK      19u
#define DOR_ERR_ROLLBACK_FAIL  20u
#define DOR_ERR_INJECT         21u
#define DOR_ERR_TMR_STUCK      22u
#define DOR_ERR_NUM_SOURCES    23u

/* Keys */
#define DOR_SAFETY_KEY_FIRST   0x5AFEC0DEu
#define DOR_SAFETY_KEY_SECOND  0xC0DE5AFEu
#define DOR_SAFETY_WDOG_KEY    0x4B1C4B1Cu

/* ERR_WDOG detail: cause in bits 31:30 */
#define DOR_WDOG_CAUSE(detail)  (((detail) >> 30) & 0x3u)
#define DOR_WDOG_CAUSE_EARLY    1u
#define DOR_WDOG_CAUSE_LATE     2u
#define DOR_WDOG_CAUSE_BAD_KEY  3u

/* ERR_ROLLBACK_FAIL detail bits */
#define DOR_ROLLBACK_FAIL_NO_CKPT    (1u << 0)
#define DOR_ROLLBACK_FAIL_NO_COMMIT  (1u << 1)
#define DOR_ROLLBACK_FAIL_TIMEOUT    (1u << 2)

/* INJ_SEL */
#define DOR_INJ_SEL(target, unit, bit, index) \
  (((target) & 0x7u) | (((unit) & 0x7u) << 4) | (((bit) & 0x3Fu) << 8) | \
   (((index) & 0x3Fu) << 16))

#define DOR_INJ_TGT_CORE_MAIN     0u
#define DOR_INJ_TGT_CORE_CHECKER  1u
#define DOR_INJ_TGT_COMPARATOR    2u
#define DOR_INJ_TGT_ITCM          3u
#define DOR_INJ_TGT_DTCM          4u
#define DOR_INJ_TGT_CKPT          5u
#define DOR_INJ_TGT_SENSOR        6u

#define DOR_INJ_UNIT_ALU      1u
#define DOR_INJ_UNIT_SHIFT    2u
#define DOR_INJ_UNIT_MUL      3u
#define DOR_INJ_UNIT_DIV      4u
#define DOR_INJ_UNIT_ADDR     5u
#define DOR_INJ_UNIT_REGFILE  6u

#endif
