/* Bronzite-IBDFE register map, byte offsets from the block's APB base */
#ifndef BZ_REGS_H
#define BZ_REGS_H

/* Offsets */
#define BZ_ID                 0x000u
#define BZ_BUILD              0x004u
#define BZ_DESC_SIZE          0x010u
#define BZ_DESC_ITER          0x014u
#define BZ_DESC_MOD           0x018u
#define BZ_DESC_NOISE         0x01Cu
#define BZ_DESC_PUSH          0x020u
#define BZ_QUEUE              0x024u
#define BZ_LATE_TIMEOUT       0x028u
#define BZ_IRQ_STATUS         0x030u
#define BZ_IRQ_ENABLE         0x034u
#define BZ_ERR_DESC           0x040u
#define BZ_ERR_ANT            0x044u
#define BZ_ERR_CHAN           0x048u
#define BZ_SLOTS_DONE         0x04Cu
#define BZ_RU_LATE(r)         (0x050u + 4u * (r))
#define BZ_RU_FRAME(r)        (0x060u + 4u * (r))
#define BZ_LLR_SAT(u)         (0x080u + 4u * (u))
#define BZ_PIVOT(u)           (0x0A0u + 4u * (u))
#define BZ_GAMMA(u)           (0x0C0u + 4u * (u))
#define BZ_RHO(u)             (0x0E0u + 4u * (u))
#define BZ_STATUS_TAG         0x100u

#define BZ_NUM_RU             4u
#define BZ_NUM_USERS          8u

/* Reset values */
#define BZ_ID_VALUE           0x425A0100u
#define BZ_LATE_TIMEOUT_RESET 4096u
#define BZ_IRQ_ENABLE_RESET   0x000u
#define BZ_DESC_RESET         0x000u

/* ID fields */
#define BZ_ID_MAGIC(v)        (((v) >> 16) & 0xFFFFu)
#define BZ_ID_MAJOR(v)        (((v) >> 8) & 0xFFu)
#define BZ_ID_MINOR(v)        ((v) & 0xFFu)
#define BZ_ID_MAGIC_VALUE     0x425Au
#define BZ_VERSION_MAJOR      1u
#define BZ_VERSION_MINOR      0u

/* BUILD */
#define BZ_BUILD_DISTRIBUTED  0x1u

/* DESC_SIZE */
#define BZ_DESC_SIZE_N_SHIFT  0
#define BZ_DESC_SIZE_N_MASK   (0x3u << BZ_DESC_SIZE_N_SHIFT)
#define BZ_DESC_SIZE_CP_SHIFT 8
#define BZ_DESC_SIZE_CP_MASK  (0x1FFu << BZ_DESC_SIZE_CP_SHIFT)

#define BZ_N_64               0u
#define BZ_N_128              1u
#define BZ_N_256              2u

/* DESC_ITER */
#define BZ_DESC_ITER_PASSES_SHIFT 0
#define BZ_DESC_ITER_PASSES_MASK  (0x7u << BZ_DESC_ITER_PASSES_SHIFT)
#define BZ_DESC_ITER_BLOCKS_SHIFT 8
#define BZ_DESC_ITER_BLOCKS_MASK  (0xFu << BZ_DESC_ITER_BLOCKS_SHIFT)
#define BZ_DESC_ITER_MASK_SHIFT   16
#define BZ_DESC_ITER_MASK_MASK    (0xFFu << BZ_DESC_ITER_MASK_SHIFT)

#define BZ_PASSES_MIN         1u
#define BZ_PASSES_MAX         4u
#define BZ_BLOCKS_MIN         1u
#define BZ_BLOCKS_MAX         14u

/* DESC_MOD, two bits per user */
#define BZ_DESC_MOD_SHIFT(u)  (2u * (u))
#define BZ_DESC_MOD_MASK(u)   (0x3u << BZ_DESC_MOD_SHIFT(u))

#define BZ_MOD_QPSK           0u
#define BZ_MOD_16QAM          1u
#define BZ_MOD_64QAM          2u
#define BZ_MOD_256QAM         3u

/* DESC_NOISE */
#define BZ_DESC_NOISE_SHIFT   0
#define BZ_DESC_NOISE_MASK    (0xFFFFu << BZ_DESC_NOISE_SHIFT)

/* QUEUE */
#define BZ_QUEUE_LEVEL_SHIFT  0
#define BZ_QUEUE_LEVEL_MASK   (0x7u << BZ_QUEUE_LEVEL_SHIFT)
#define BZ_QUEUE_NEXT_SHIFT   4
#define BZ_QUEUE_NEXT_MASK    (0xFu << BZ_QUEUE_NEXT_SHIFT)
#define BZ_QUEUE_OLDEST_SHIFT 8
#define BZ_QUEUE_OLDEST_MASK  (0xFu << BZ_QUEUE_OLDEST_SHIFT)
#define BZ_QUEUE_FULL         (0x1u << 16)
#define BZ_QUEUE_DEPTH        4u

/* LATE_TIMEOUT */
#define BZ_LATE_TIMEOUT_SHIFT 0
#define BZ_LATE_TIMEOUT_MASK  (0xFFFFu << BZ_LATE_TIMEOUT_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define BZ_IRQ_SLOT_DONE      (0x1u << 0)
#define BZ_IRQ_DESC_ERR       (0x1u << 1)
#define BZ_IRQ_ANT_ERR        (0x1u << 2)
#define BZ_IRQ_CHAN_ERR       (0x1u << 3)
#define BZ_IRQ_RU_LATE        (0x1u << 4)
#define BZ_IRQ_RU_FRAME       (0x1u << 5)
#define BZ_IRQ_LLR_SAT        (0x1u << 6)
#define BZ_IRQ_PIVOT          (0x1u << 7)
#define BZ_IRQ_CNT_SAT        (0x1u << 8)
#define BZ_IRQ_ALL            0x1FFu

/* Counters */
#define BZ_COUNTER_MASK       0xFFFFu
#define BZ_COUNTER_MAX        0xFFFFu

/* GAMMA, UQ1.17, and RHO, UQ0.16 */
#define BZ_GAMMA_MASK         0x3FFFFu
#define BZ_GAMMA_FRAC_BITS    17
#define BZ_RHO_MASK           0xFFFFu
#define BZ_RHO_FRAC_BITS      16

/* STATUS_TAG */
#define BZ_STATUS_TAG_BLOCK_SHIFT 0
#define BZ_STATUS_TAG_BLOCK_MASK  (0xFu << BZ_STATUS_TAG_BLOCK_SHIFT)
#define BZ_STATUS_TAG_SLOT_SHIFT  4
#define BZ_STATUS_TAG_SLOT_MASK   (0xFu << BZ_STATUS_TAG_SLOT_SHIFT)
#define BZ_STATUS_TAG_VALID       (0x1u << 8)
#define BZ_STATUS_TAG_COUNT_SHIFT 16
#define BZ_STATUS_TAG_COUNT_MASK  (0xFFFFu << BZ_STATUS_TAG_COUNT_SHIFT)

#endif /* BZ_REGS_H */
