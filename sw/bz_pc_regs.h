/* Register map of the Bronzite downlink precoder (bz_pc_top) */
#ifndef BZ_PC_REGS_H
#define BZ_PC_REGS_H

#define BZ_PC_ID               0x000u
#define BZ_PC_DESC_SIZE        0x010u
#define BZ_PC_DESC_ALPHA       0x014u
#define BZ_PC_DESC_PUSH        0x020u
#define BZ_PC_QUEUE            0x024u
#define BZ_PC_STATUS           0x030u
#define BZ_PC_STATUS_BETA      0x034u
#define BZ_PC_STATUS_POP       0x038u
#define BZ_PC_IRQ_STATUS       0x040u
#define BZ_PC_IRQ_ENABLE       0x044u
#define BZ_PC_ERR_DESC         0x050u
#define BZ_PC_ERR_CHN          0x054u
#define BZ_PC_ERR_SYM          0x058u
#define BZ_PC_BLK_SKIP         0x05Cu
#define BZ_PC_STATUS_OVF       0x060u
#define BZ_PC_CLAMP            0x064u
#define BZ_PC_OUT_SAT          0x068u
#define BZ_PC_BLOCKS_DONE      0x06Cu
#define BZ_PC_LIMIT_COMMIT     0x070u
#define BZ_PC_LIMIT_STATE      0x074u
#define BZ_PC_LIMIT(a)         (0x100u + 4u * (unsigned)(a))
#define BZ_PC_LIMIT_CUR(a)     (0x200u + 4u * (unsigned)(a))

#define BZ_PC_ID_VALUE         0x50430100u

/* DESC_SIZE */
#define BZ_PC_SIZE_NCODE(x)    ((unsigned)(x) & 0x3u)
#define BZ_PC_SIZE_BLOCKS(x)   (((unsigned)(x) & 0xFu) << 8)
#define BZ_PC_SIZE_MASK(x)     (((unsigned)(x) & 0xFFu) << 16)
#define BZ_PC_N64              0u
#define BZ_PC_N128             1u
#define BZ_PC_N256             2u

/* DESC_ALPHA, UQ22.2 */
#define BZ_PC_ALPHA(x)         ((unsigned)(x) & 0xFFFFFFu)

/* QUEUE */
#define BZ_PC_QUEUE_LEVEL(r)   ((r) & 0x7u)
#define BZ_PC_QUEUE_TAG(r)     (((r) >> 4) & 0xFu)
#define BZ_PC_QUEUE_FULL       (1u << 16)

/* STATUS and STATUS_BETA */
#define BZ_PC_STAT_ANT(r)      ((r) & 0x3Fu)
#define BZ_PC_STAT_TAG(r)      (((r) >> 8) & 0xFu)
#define BZ_PC_STAT_ERASED      (1u << 12)
#define BZ_PC_STAT_LEVEL(r)    (((r) >> 16) & 0x7u)
#define BZ_PC_STAT_VALID       (1u << 31)
#define BZ_PC_BETA_BM(r)       ((r) & 0xFFFFu)
#define BZ_PC_BETA_BE(r)       ((int)(signed char)(((r) >> 16) & 0xFFu))

/* LIMIT_STATE */
#define BZ_PC_LIMIT_HELD       (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define BZ_PC_IRQ_STATUS_BIT   (1u << 0)
#define BZ_PC_IRQ_DESC_ERR     (1u << 1)
#define BZ_PC_IRQ_CHN_ERR      (1u << 2)
#define BZ_PC_IRQ_SYM_ERR      (1u << 3)
#define BZ_PC_IRQ_STATUS_OVF   (1u << 4)
#define BZ_PC_IRQ_CLAMP        (1u << 5)
#define BZ_PC_IRQ_OUT_SAT      (1u << 6)
#define BZ_PC_IRQ_CNT_SAT      (1u << 7)

#endif
