/* Passau-LBIST register map (APB4, 32-bit registers, byte offsets from the block base) */
#ifndef PL_LBIST_REGS_H
#define PL_LBIST_REGS_H

/* Offsets */
#define PL_LBIST_ID              0x000u
#define PL_LBIST_CAPABILITY      0x004u
#define PL_LBIST_CTRL            0x008u
#define PL_LBIST_TEST_MODE       0x00Cu
#define PL_LBIST_STATUS          0x010u
#define PL_LBIST_ERROR           0x014u
#define PL_LBIST_IRQ_STATUS      0x018u
#define PL_LBIST_IRQ_ENABLE      0x01Cu
#define PL_LBIST_CFG_MODE        0x020u
#define PL_LBIST_CFG_DOMAIN      0x024u
#define PL_LBIST_CFG_CHAIN       0x028u
#define PL_LBIST_CFG_PATTERNS    0x02Cu
#define PL_LBIST_CFG_INTERVAL    0x030u
#define PL_LBIST_CFG_SEED_LO     0x034u
#define PL_LBIST_CFG_SEED_HI     0x038u
#define PL_LBIST_STATIC_MASK(i)  (0x040u + 4u * (unsigned)(i))
#define PL_LBIST_SIG_LO          0x060u
#define PL_LBIST_SIG_HI          0x064u
#define PL_LBIST_MISR_LO         0x068u
#define PL_LBIST_MISR_HI         0x06Cu
#define PL_LBIST_CYCLES_LO       0x070u
#define PL_LBIST_CYCLES_HI       0x074u
#define PL_LBIST_PATTERN         0x078u
#define PL_LBIST_RESULT          0x07Cu
#define PL_LBIST_CHECKPOINT_LO(k) (0x100u + 8u * (unsigned)(k))
#define PL_LBIST_CHECKPOINT_HI(k) (0x104u + 8u * (unsigned)(k))

/* Sizes */
#define PL_LBIST_NUM_CHAINS         256u
#define PL_LBIST_NUM_DOMAINS        4u
#define PL_LBIST_STATIC_MASK_WORDS  8u
#define PL_LBIST_CHECKPOINT_DEPTH   32u
#define PL_LBIST_MAX_CHAIN_LEN      256u
#define PL_LBIST_MAX_DIVIDER        8u
#define PL_LBIST_MAX_OVERHEAD       12u

/* ID */
#define PL_LBIST_ID_VALUE 0x504C4253u

/* CAPABILITY */
#define PL_LBIST_CAP_HOLD_LATCH       (1u << 0)
#define PL_LBIST_CAP_DECOMP           (1u << 1)
#define PL_LBIST_CAP_MASK             (1u << 2)
#define PL_LBIST_CAP_TDR              (1u << 3)
#define PL_LBIST_CAP_SE_PIPE_SHIFT    8u
#define PL_LBIST_CAP_SE_PIPE_MASK     (0xFu << 8)
#define PL_LBIST_CAP_HU_PIPE_SHIFT    12u
#define PL_LBIST_CAP_HU_PIPE_MASK     (0xFu << 12)
#define PL_LBIST_CAP_DOMAINS_SHIFT    16u
#define PL_LBIST_CAP_DOMAINS_MASK     (0xFu << 16)
#define PL_LBIST_CAP_DEPTH_SHIFT      24u
#define PL_LBIST_CAP_DEPTH_MASK       (0xFFu << 24)

/* CTRL, write one to pulse. ABORT wins over the others in one write. */
#define PL_LBIST_CTRL_START  (1u << 0)
#define PL_LBIST_CTRL_ABORT  (1u << 1)
#define PL_LBIST_CTRL_APPLY  (1u << 2)

/* TEST_MODE */
#define PL_LBIST_TEST_MODE_REQ  (1u << 0)

/* STATUS */
#define PL_LBIST_STATUS_BUSY           (1u << 0)
#define PL_LBIST_STATUS_DONE           (1u << 1)
#define PL_LBIST_STATUS_PASS           (1u << 2)
#define PL_LBIST_STATUS_FAIL           (1u << 3)
#define PL_LBIST_STATUS_ABORTED        (1u << 4)
#define PL_LBIST_STATUS_TM_ACTIVE      (1u << 5)
#define PL_LBIST_STATUS_TM_READY       (1u << 6)
#define PL_LBIST_STATUS_APPLY_PENDING  (1u << 7)
#define PL_LBIST_STATUS_CHECKING       (1u << 8)

/* ERROR */
#define PL_LBIST_ERROR_CODE_MASK  0xFFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define PL_LBIST_IRQ_DONE      (1u << 0)
#define PL_LBIST_IRQ_ERROR     (1u << 1)
#define PL_LBIST_IRQ_ABORTED   (1u << 2)
#define PL_LBIST_IRQ_INTERVAL  (1u << 3)
#define PL_LBIST_IRQ_ALL       0xFu

/* CFG_MODE */
#define PL_LBIST_MODE_SHIFT       0u
#define PL_LBIST_MODE_MASK        (0x3u << 0)
#define PL_LBIST_MODE_LOC         0u
#define PL_LBIST_MODE_LOS         1u
#define PL_LBIST_MODE_ES          2u
#define PL_LBIST_DIVIDER_SHIFT    4u
#define PL_LBIST_DIVIDER_MASK     (0xFu << 4)
#define PL_LBIST_STAGGER          (1u << 8)
#define PL_LBIST_PPM              (1u << 9)
#define PL_LBIST_TOPUP            (1u << 12)
#define PL_LBIST_SCANOUT          (1u << 13)
#define PL_LBIST_COMPARE          (1u << 14)
#define PL_LBIST_SE_SETTLE_SHIFT  16u
#define PL_LBIST_SE_SETTLE_MASK   (0x7u << 16)
#define PL_LBIST_HU_SETTLE_SHIFT  20u
#define PL_LBIST_HU_SETTLE_MASK   (0x7u << 20)
#define PL_LBIST_CFG_MODE_RESET   0x00000010u

/* CFG_DOMAIN, spacing field holds P - 1 */
#define PL_LBIST_DOMAIN_EN_SHIFT      0u
#define PL_LBIST_DOMAIN_EN_MASK       (0xFu << 0)
#define PL_LBIST_SPACING_SHIFT(d)     (8u + 2u * (unsigned)(d))
#define PL_LBIST_SPACING_MASK(d)      (0x3u << PL_LBIST_SPACING_SHIFT(d))
#define PL_LBIST_SPACING(d, p)        ((((unsigned)(p) - 1u) & 0x3u) << PL_LBIST_SPACING_SHIFT(d))
#define PL_LBIST_CFG_DOMAIN_RESET     0x0000000Fu

/* CFG_CHAIN, CFG_PATTERNS, CFG_INTERVAL, CFG_SEED */
#define PL_LBIST_CHAIN_LEN_MASK       0x1FFu
#define PL_LBIST_CFG_CHAIN_RESET      0x00000100u
#define PL_LBIST_PATTERN_COUNT_MASK   0xFFFFFFu
#define PL_LBIST_CFG_PATTERNS_RESET   0x00000001u
#define PL_LBIST_INTERVAL_LEN_MASK    0xFFFFu
#define PL_LBIST_CFG_INTERVAL_RESET   0x00000200u
#define PL_LBIST_CFG_SEED_LO_RESET    0x00000001u
#define PL_LBIST_CFG_SEED_HI_RESET    0x00000000u

/* PATTERN */
#define PL_LBIST_PATTERN_MASK  0xFFFFFFu

/* RESULT */
#define PL_LBIST_RESULT_FAIL_COUNT_SHIFT  0u
#define PL_LBIST_RESULT_FAIL_COUNT_MASK   (0x3Fu << 0)
#define PL_LBIST_RESULT_FIRST_FAIL_SHIFT  8u
#define PL_LBIST_RESULT_FIRST_FAIL_MASK   (0x1Fu << 8)
#define PL_LBIST_RESULT_FIRST_FAIL_VALID  (1u << 15)
#define PL_LBIST_RESULT_INTERVAL_SHIFT    16u
#define PL_LBIST_RESULT_INTERVAL_MASK     (0x1Fu << 16)

/* Error codes in ERROR */
#define PL_LBIST_ERR_NONE            0x00u
#define PL_LBIST_ERR_START_BUSY      0x01u
#define PL_LBIST_ERR_START_NO_TM     0x02u
#define PL_LBIST_ERR_APPLY_PENDING   0x03u
#define PL_LBIST_ERR_CFG_LOCKED      0x04u
#define PL_LBIST_ERR_MODE_INVALID    0x10u
#define PL_LBIST_ERR_NO_HOLD_LATCH   0x11u
#define PL_LBIST_ERR_NO_DECOMP       0x12u
#define PL_LBIST_ERR_NO_MASK         0x13u
#define PL_LBIST_ERR_DIVIDER         0x20u
#define PL_LBIST_ERR_CHAN_DIVIDER    0x21u
#define PL_LBIST_ERR_CHAIN_LEN       0x22u
#define PL_LBIST_ERR_LEN_CHANNEL     0x23u
#define PL_LBIST_ERR_PATTERN_COUNT   0x24u
#define PL_LBIST_ERR_INTERVAL_LEN    0x25u
#define PL_LBIST_ERR_INTERVAL_COUNT  0x26u
#define PL_LBIST_ERR_DOMAIN_EMPTY    0x27u
#define PL_LBIST_ERR_SE_SETTLE       0x28u
#define PL_LBIST_ERR_HU_SETTLE       0x29u
#define PL_LBIST_ERR_OVERHEAD        0x2Au

#endif /* PL_LBIST_REGS_H */
