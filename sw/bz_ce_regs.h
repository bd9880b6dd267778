/* Bronzite-IBDFE channel estimator register map, byte offsets from the block's APB base */
#ifndef BZ_CE_REGS_H
#define BZ_CE_REGS_H

/* Offsets */
#define BZ_CE_ID                 0x000u
#define BZ_CE_DESC_SIZE          0x010u
#define BZ_CE_DESC_ROOT          0x014u
#define BZ_CE_DESC_WIN           0x018u
#define BZ_CE_DESC_PUSH          0x020u
#define BZ_CE_QUEUE              0x024u
#define BZ_CE_STATUS             0x030u
#define BZ_CE_STATUS_POP         0x034u
#define BZ_CE_IRQ_STATUS         0x040u
#define BZ_CE_IRQ_ENABLE         0x044u
#define BZ_CE_ERR_DESC           0x050u
#define BZ_CE_ERR_PIL            0x054u
#define BZ_CE_SLOTS_DONE         0x058u
#define BZ_CE_EST_SAT(u)         (0x060u + 4u * (u))

#define BZ_CE_NUM_USERS          8u
#define BZ_CE_NUM_ANTENNAS       64u

/* Reset values */
#define BZ_CE_ID_VALUE           0x43450100u
#define BZ_CE_IRQ_ENABLE_RESET   0x00u
#define BZ_CE_DESC_RESET         0x000u

/* ID fields */
#define BZ_CE_ID_MAGIC(v)        (((v) >> 16) & 0xFFFFu)
#define BZ_CE_ID_MAJOR(v)        (((v) >> 8) & 0xFFu)
#define BZ_CE_ID_MINOR(v)        ((v) & 0xFFu)
#define BZ_CE_ID_MAGIC_VALUE     0x4345u
#define BZ_CE_VERSION_MAJOR      1u
#define BZ_CE_VERSION_MINOR      0u

/* DESC_SIZE */
#define BZ_CE_DESC_SIZE_N_SHIFT     0
#define BZ_CE_DESC_SIZE_N_MASK      (0x3u << BZ_CE_DESC_SIZE_N_SHIFT)
#define BZ_CE_DESC_SIZE_USERS_SHIFT 16
#define BZ_CE_DESC_SIZE_USERS_MASK  (0xFFu << BZ_CE_DESC_SIZE_USERS_SHIFT)

#define BZ_CE_N_64               0u
#define BZ_CE_N_128              1u
#define BZ_CE_N_256              2u

/* DESC_ROOT, odd and below 2N */
#define BZ_CE_DESC_ROOT_Q_SHIFT  0
#define BZ_CE_DESC_ROOT_Q_MASK   (0x1FFu << BZ_CE_DESC_ROOT_Q_SHIFT)

/* DESC_WIN: kept taps L (1 to 3N/16), noise taps 2^m (m up to 5, L + 2^m <= N/4), threshold T UQ4.4 */
#define BZ_CE_DESC_WIN_L_SHIFT   0
#define BZ_CE_DESC_WIN_L_MASK    (0x3Fu << BZ_CE_DESC_WIN_L_SHIFT)
#define BZ_CE_DESC_WIN_M_SHIFT   8
#define BZ_CE_DESC_WIN_M_MASK    (0x7u << BZ_CE_DESC_WIN_M_SHIFT)
#define BZ_CE_DESC_WIN_T_SHIFT   16
#define BZ_CE_DESC_WIN_T_MASK    (0xFFu << BZ_CE_DESC_WIN_T_SHIFT)

#define BZ_CE_L_MIN              1u
#define BZ_CE_L_MAX(n)           (3u * (n) / 16u)
#define BZ_CE_M_MAX              5u
#define BZ_CE_T_FRAC_BITS        4

/* QUEUE */
#define BZ_CE_QUEUE_LEVEL_SHIFT  0
#define BZ_CE_QUEUE_LEVEL_MASK   (0x7u << BZ_CE_QUEUE_LEVEL_SHIFT)
#define BZ_CE_QUEUE_NEXT_SHIFT   4
#define BZ_CE_QUEUE_NEXT_MASK    (0xFu << BZ_CE_QUEUE_NEXT_SHIFT)
#define BZ_CE_QUEUE_FULL         (0x1u << 16)
#define BZ_CE_QUEUE_DEPTH        4u

/* STATUS, head of the status FIFO, all zero when empty */
#define BZ_CE_STATUS_NOISE_SHIFT 0
#define BZ_CE_STATUS_NOISE_MASK  (0xFFFFu << BZ_CE_STATUS_NOISE_SHIFT)
#define BZ_CE_STATUS_TAG_SHIFT   16
#define BZ_CE_STATUS_TAG_MASK    (0xFu << BZ_CE_STATUS_TAG_SHIFT)
#define BZ_CE_STATUS_ERASED      (0x1u << 20)
#define BZ_CE_STATUS_LEVEL_SHIFT 24
#define BZ_CE_STATUS_LEVEL_MASK  (0x7u << BZ_CE_STATUS_LEVEL_SHIFT)
#define BZ_CE_STATUS_VALID       (0x1u << 31)
#define BZ_CE_STATUS_DEPTH       4u

/* noise_var, UQ14.2 LSB squared */
#define BZ_CE_NOISE_FRAC_BITS    2

/* IRQ_STATUS and IRQ_ENABLE. STATUS follows the FIFO and is not cleared by a write. */
#define BZ_CE_IRQ_STATUS_READY   (0x1u << 0)
#define BZ_CE_IRQ_DESC_ERR       (0x1u << 1)
#define BZ_CE_IRQ_PIL_ERR        (0x1u << 2)
#define BZ_CE_IRQ_EST_SAT        (0x1u << 3)
#define BZ_CE_IRQ_SLOT_DONE      (0x1u << 4)
#define BZ_CE_IRQ_CNT_SAT        (0x1u << 5)
#define BZ_CE_IRQ_ALL            0x3Fu

/* Counters */
#define BZ_CE_COUNTER_MASK       0xFFFFu
#define BZ_CE_COUNTER_MAX        0xFFFFu

#endif /* BZ_CE_REGS_H */
