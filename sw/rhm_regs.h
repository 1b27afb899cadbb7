/* Rumba-RHM register map, full configuration (17-bit rows, 2 ranks) */
#ifndef RHM_REGS_H
#define RHM_REGS_H

#include <stdint.h>

/* Identification */
#define RHM_ID                    0x000u
#define RHM_ID_VALUE              0x52480100u
#define RHM_HWCFG                 0x004u
#define RHM_HWCFG_ROW_W_SHIFT     0u
#define RHM_HWCFG_ROW_W_MASK      0x000000FFu
#define RHM_HWCFG_BANK_W_SHIFT    8u
#define RHM_HWCFG_BANK_W_MASK     0x0000FF00u
#define RHM_HWCFG_QUAR            (1u << 16)
#define RHM_HWCFG_PRAC            (1u << 17)

/* Control */
#define RHM_CTRL                  0x008u
#define RHM_CTRL_ENABLE           (1u << 0)
#define RHM_CTRL_RESET            0x00000000u
/* Cold-boot exit: write 1 only after a DRAM power-up, before any ACT in the
   current refresh window, never after a reset of the block alone */
#define RHM_COLD_BOOT             0x00Cu
#define RHM_COLD_BOOT_EXIT        (1u << 0)

/* Threshold shadows, applied at the next epoch boundary */
#define RHM_T_RH                  0x010u
#define RHM_T_RH_MASK             0x000001FFu
#define RHM_T_RH_MIN              128u
#define RHM_T_RH_MAX              510u
#define RHM_T_RH_RESET            500u
#define RHM_SLACK                 0x014u
#define RHM_SLACK_MASK            0x000000FFu
#define RHM_SLACK_MIN             9u  /* quarantine and PRAC, as HWCFG shows */
#define RHM_SLACK_MIN_NOPRAC      8u  /* quarantine only */
#define RHM_SLACK_MIN_NOQUAR      8u  /* PRAC only */
#define RHM_SLACK_MIN_BASE        8u  /* neither */
#define RHM_SLACK_RESET           10u
#define RHM_T_G                   0x018u
#define RHM_T_G_MASK              0x000000FFu
#define RHM_T_G_RESET             200u
#define RHM_N_PRO                 0x01Cu
#define RHM_N_PRO_MASK            0x000000FFu
#define RHM_N_PRO_RESET           120u
#define RHM_BLAST                 0x020u
#define RHM_BLAST_MASK            0x00000003u
#define RHM_BLAST_RESET           2u

/* Active thresholds, read only */
#define RHM_THR_ACTIVE            0x024u
#define RHM_THR_ACTIVE_T_H_SHIFT  0u
#define RHM_THR_ACTIVE_T_G_SHIFT  8u
#define RHM_THR_ACTIVE_N_PRO_SHIFT 16u
#define RHM_THR_ACTIVE_BLAST2     (1u << 24)
#define RHM_THR_ACTIVE_RESET      0x0178C8F0u
#define RHM_THR_RH_ACTIVE         0x028u
#define RHM_THR_RH_ACTIVE_T_RH_MASK 0x000001FFu
#define RHM_THR_RH_ACTIVE_SLACK_SHIFT 16u
#define RHM_THR_RH_ACTIVE_RESET   0x000A01F4u

/* RAM error injection: the class bits (0 to 6) flip two bits of the next word
   written, or with RHM_RAM_INJECT_SINGLE one bit, at position RHM_RAM_INJECT_BIT */
#define RHM_RAM_INJECT            0x02Cu
#define RHM_RAM_INJECT_GCT        (1u << 0)
#define RHM_RAM_INJECT_TABLE      (1u << 1)
#define RHM_RAM_INJECT_RCC        (1u << 2)
#define RHM_RAM_INJECT_BLOOM      (1u << 3)
#define RHM_RAM_INJECT_PCACHE     (1u << 4)
#define RHM_RAM_INJECT_COPY       (1u << 5)
#define RHM_RAM_INJECT_SEEN       (1u << 6)
#define RHM_RAM_INJECT_SINGLE(m)  (((m) & 0x7Fu) << 8)
#define RHM_RAM_INJECT_BIT(b)     (((b) & 0xFFu) << 16)

/* Static registers, writable only while CTRL.ENABLE is 0 */
#define RHM_REFS_PER_EPOCH        0x040u
#define RHM_REFS_PER_EPOCH_MASK   0x00007FFFu
#define RHM_REFS_PER_EPOCH_RESET  8192u
#define RHM_FGR                   0x044u
#define RHM_FGR_ENABLE            (1u << 0)
#define RHM_TREFI                 0x048u
#define RHM_TREFI_MASK            0x0000FFFFu
#define RHM_TREFI_RESET           2340u
#define RHM_POSTPONE_MAX          0x04Cu
#define RHM_POSTPONE_MAX_MASK     0x0000000Fu
#define RHM_POSTPONE_MAX_RESET    4u
#define RHM_META_TIMEOUT          0x050u
#define RHM_META_TIMEOUT_MASK     0x0000FFFFu
#define RHM_META_TIMEOUT_RESET    4096u
#define RHM_TABLE_BASE            0x054u
#define RHM_TABLE_BASE_MASK       0x0001FFFFu
#define RHM_TABLE_BASE_RESET      0x0001FF00u
#define RHM_TABLE_BASE_ALIGN      0x00000100u
#define RHM_QUAR_BASE             0x058u
#define RHM_QUAR_BASE_MASK        0x0001FFFFu
#define RHM_QUAR_BASE_RESET       0x0001FA00u

/* Quarantine and remap, static; reset values only in a build without them */
#define RHM_QUAR_CTRL             0x060u
#define RHM_QUAR_CTRL_ENABLE      (1u << 0)
#define RHM_QUAR_CTRL_WARM        (1u << 1)
#define RHM_QUAR_CTRL_RESET       0x00000000u
#define RHM_QUAR_KEY              0x064u
#define RHM_QUAR_KEY_RESET        0x9E3779B9u

/* PRAC and RFM, static; reset values only in a build without them */
#define RHM_PRAC_CTRL             0x070u
#define RHM_PRAC_CTRL_ALERT_EN    (1u << 0)
#define RHM_PRAC_CTRL_RAA_EN      (1u << 1)
#define RHM_PRAC_CTRL_PRO_EN      (1u << 2)
#define RHM_PRAC_CTRL_FIXED_EN    (1u << 3)
#define RHM_PRAC_CTRL_RFM_SHIFT   4u
#define RHM_PRAC_CTRL_RFM_MASK    0x00000030u
#define RHM_PRAC_CTRL_RFM_1       0u
#define RHM_PRAC_CTRL_RFM_2       1u
#define RHM_PRAC_CTRL_RFM_4       2u
#define RHM_PRAC_CTRL_RESET       0x00000000u
#define RHM_PRAC_WINDOW           0x074u
#define RHM_PRAC_WINDOW_MASK      0x000000FFu
#define RHM_PRAC_WINDOW_RESET     102u
#define RHM_PRAC_STUCK            0x078u
#define RHM_PRAC_STUCK_MASK       0x0000FFFFu
#define RHM_PRAC_STUCK_RESET      4096u
#define RHM_RAAIMT                0x0C0u
#define RHM_RAAIMT_MASK           0x000003FFu
#define RHM_RAAIMT_RESET          32u
#define RHM_RAAMMT                0x0C4u
#define RHM_RAAMMT_MASK           0x000003FFu
#define RHM_RAAMMT_RESET          96u
#define RHM_PRO_LEVEL             0x0C8u
#define RHM_PRO_LEVEL_MASK        0x000003FFu
#define RHM_PRO_LEVEL_RESET       24u
#define RHM_FIXED_INTERVAL        0x0CCu
#define RHM_FIXED_INTERVAL_MASK   0x0000FFFFu
#define RHM_FIXED_INTERVAL_RESET  2340u

/* Row swizzle per rank: four 5-bit permutation indices per word, one per byte.
 * An index is below RHM_SWZ_TABLE_BITS exactly when its position is, and
 * CTRL.ENABLE is set only when every rank's indices form a permutation. */
#define RHM_SWZ_PERM(rank, word)  (0x080u + 0x20u * (rank) + 4u * (word))
#define RHM_SWZ_PERM_WORDS        5u
#define RHM_SWZ_PERM_FIELD_MASK   0x1Fu
#define RHM_SWZ_XOR(rank)         (0x098u + 0x20u * (rank))
#define RHM_SWZ_XOR_MASK          0x0001FFFFu
#define RHM_SWZ_TABLE_BITS        8u

/* Interrupt, one bit per error */
#define RHM_IRQ_STATUS            0x100u
#define RHM_IRQ_ENABLE            0x104u
#define RHM_IRQ_MASK              0x00000FFFu
#define RHM_ERR_GCT_PARITY        (1u << 0)
#define RHM_ERR_RCC_PARITY        (1u << 1)
#define RHM_ERR_MITQ_PARITY       (1u << 2)
#define RHM_ERR_RCT_LINE          (1u << 3)
#define RHM_ERR_META_REGION       (1u << 4)
#define RHM_ERR_META_TAG          (1u << 5)
#define RHM_ERR_META_TIMEOUT      (1u << 6)
#define RHM_ERR_REF_POSTPONE      (1u << 7)
#define RHM_ERR_EVT_OVERFLOW      (1u << 8)
#define RHM_ERR_PTR_FATAL         (1u << 9)
#define RHM_ERR_ALERT_STUCK       (1u << 10)
#define RHM_ERR_FAILSAFE          (1u << 11)

/* Statistics, 32-bit saturating, cleared by a write */
#define RHM_STAT(index)           (0x200u + 4u * (index))
#define RHM_STAT_ACT              0u
#define RHM_STAT_HOT_GROUP        1u
#define RHM_STAT_RCC_HIT          2u
#define RHM_STAT_RCC_MISS         3u
#define RHM_STAT_MIT_VREF         4u
#define RHM_STAT_MIT_PRO          5u
#define RHM_STAT_MIT_QUAR         6u
#define RHM_STAT_MIGRATE          7u
#define RHM_STAT_RETURN           8u
#define RHM_STAT_BLOOM_NEG        9u
#define RHM_STAT_PCACHE_HIT       10u
#define RHM_STAT_PCACHE_MISS      11u
#define RHM_STAT_ALERT            12u
#define RHM_STAT_RFM_ALERT        13u
#define RHM_STAT_RFM_RAA          14u
#define RHM_STAT_RFM_PRO          15u
#define RHM_STAT_RFM_FIXED        16u
#define RHM_STAT_THROTTLE         17u
#define RHM_STAT_RSP_OK           18u
#define RHM_STAT_RSP_CORRECTED    19u
#define RHM_STAT_RSP_UNCORR       20u
#define RHM_STAT_RSP_POISONED     21u
#define RHM_STAT_FAILSAFE         22u
#define RHM_STAT_EPOCH            23u
#define RHM_STAT_WALK             24u
#define RHM_STAT_BLOOM_POS        25u
#define RHM_STAT_PTR_REPAIR       26u
#define RHM_STAT_QUAR_REFUSED     27u
#define RHM_STAT_RAM_CORRECTED    28u
#define RHM_STAT_LOSS_LOCAL       29u
#define RHM_NUM_STAT              30u

/* Hot-row event log */
#define RHM_LOG_POP               0x300u
#define RHM_LOG_VALID             (1u << 31)
#define RHM_LOG_KIND_SHIFT        24u
#define RHM_LOG_KIND_MASK         0x07000000u
#define RHM_LOG_BANK_SHIFT        16u
#define RHM_LOG_BANK_MASK         0x003F0000u
#define RHM_LOG_COUNT_MASK        0x000000FFu
#define RHM_LOG_ROW               0x304u
#define RHM_LOG_ROW_MASK          0x0001FFFFu
#define RHM_LOG_DROPPED           0x308u
#define RHM_LOG_LEVEL             0x30Cu
#define RHM_LOG_DEPTH             16u
#define RHM_LOG_MIT_VREF          0u
#define RHM_LOG_MIT_PRO           1u
#define RHM_LOG_MIT_QUAR          2u
#define RHM_LOG_ERROR             3u
#define RHM_LOG_FAILSAFE          4u

#endif /* RHM_REGS_H */
