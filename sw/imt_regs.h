/* Imatra-TPC register map */

#ifndef IMT_REGS_H
#define IMT_REGS_H

#include <stdint.h>

/* Byte offsets from the block's base address */
#define IMT_REG_ID              0x000u
#define IMT_REG_CTRL            0x004u
#define IMT_REG_ALIGN_LO        0x008u
#define IMT_REG_ALIGN_HI        0x00Cu
#define IMT_REG_FRAMER          0x010u
#define IMT_REG_COND            0x014u
#define IMT_REG_STATUS          0x018u
#define IMT_REG_IRQ_STATUS      0x01Cu
#define IMT_REG_IRQ_MASK        0x020u
#define IMT_REG_CNT_CTRL        0x024u
#define IMT_REG_COUNT(n)        (0x040u + 4u * (uint32_t)(n))
#define IMT_REG_MEAN(i)         (0x100u + 4u * (uint32_t)(i))
#define IMT_REG_ALPHA(m)        (0x140u + 4u * ((uint32_t)(m) - 1u))
#define IMT_REG_BETA(m)         (0x160u + 4u * ((uint32_t)(m) - 1u))

#define IMT_COUNTERS            11u
#define IMT_MEAN_ENTRIES        16u
#define IMT_TABLE_PASSES        5u

/* ID */
#define IMT_ID_VALUE            0x494D5401u

/* CTRL */
#define IMT_CTRL_EARLY_TERM     0x00000001u

/* FRAMER; a lock or unlock count written as 0 reads back as 1, a fail limit of 0 stays 0 */
#define IMT_FRAMER_THRESH_SHIFT 0u
#define IMT_FRAMER_THRESH_MASK  0x0000003Fu
#define IMT_FRAMER_LOCK_SHIFT   8u
#define IMT_FRAMER_LOCK_MASK    0x00000F00u
#define IMT_FRAMER_UNLOCK_SHIFT 12u
#define IMT_FRAMER_UNLOCK_MASK  0x0000F000u
#define IMT_FRAMER_FAIL_SHIFT   16u
#define IMT_FRAMER_FAIL_MASK    0x000F0000u
#define IMT_FRAMER_DIST_SHIFT   20u
#define IMT_FRAMER_DIST_MASK    0x07F00000u

/* COND */
#define IMT_COND_GAIN_SHIFT     0u
#define IMT_COND_GAIN_MASK      0x0000001Fu
#define IMT_COND_FLOOR_SHIFT    8u
#define IMT_COND_FLOOR_MASK     0x00000F00u
#define IMT_COND_ERASE_SHIFT    16u
#define IMT_COND_ERASE_MASK     0x7FFF0000u

/* STATUS */
#define IMT_STATUS_RX_LOCK      0x00000001u
#define IMT_STATUS_TX_IN_STEP   0x00000002u

/* IRQ_STATUS (write 1 to clear) and IRQ_MASK */
#define IMT_IRQ_LOCK_ACQ        0x00000001u
#define IMT_IRQ_LOCK_LOST       0x00000002u
#define IMT_IRQ_UNCORR          0x00000004u
#define IMT_IRQ_LOW_CONF        0x00000008u
#define IMT_IRQ_TX_UNDERRUN     0x00000010u
#define IMT_IRQ_TX_SYNC_ERR     0x00000020u
#define IMT_IRQ_ALL             0x0000003Fu

/* CNT_CTRL */
#define IMT_CNT_CTRL_SNAPSHOT   0x00000001u
#define IMT_CNT_CTRL_CLEAR      0x00000002u

/* Counter index n of IMT_REG_COUNT(n) */
#define IMT_CNT_BLOCKS_OUT      0u
#define IMT_CNT_CLEAN           1u
#define IMT_CNT_UNCORR          2u
#define IMT_CNT_CORR_BITS       3u
#define IMT_CNT_MARK_MISS       4u
#define IMT_CNT_LOCK_LOSS       5u
#define IMT_CNT_LOW_CONF        6u
#define IMT_CNT_ERASE_FLAGS     7u
#define IMT_CNT_TX_BLOCKS       8u
#define IMT_CNT_TX_UNDERRUN     9u
#define IMT_CNT_TX_SYNC_ERR     10u

/* MEAN[i] */
#define IMT_MEAN_CLIP_SHIFT     0u
#define IMT_MEAN_CLIP_MASK      0x0000001Fu
#define IMT_MEAN_SCALE_SHIFT    8u
#define IMT_MEAN_SCALE_MASK     0x00001F00u

/* ALPHA[m] and BETA[m] */
#define IMT_PASS_VALUE_MASK     0x0000001Fu

/* Reset values */
#define IMT_CTRL_RESET          0x00000001u
#define IMT_ALIGN_LO_RESET      0x6C47F902u
#define IMT_ALIGN_HI_RESET      0xB5D38A1Eu
#define IMT_FRAMER_RESET        0x00445308u
#define IMT_COND_RESET          0x00630108u
#define IMT_IRQ_MASK_RESET      0x00000000u
#define IMT_MEAN_RESET(i)       (0x00001000u | ((uint32_t)(i) < 12u ? 8u + 2u * (uint32_t)(i) : 31u))
#define IMT_ALPHA_RESET(m)      ((m) <= 2u ? 8u : (m) <= 4u ? 10u : 12u)
#define IMT_BETA_RESET(m)       (6u + 2u * (uint32_t)(m))

/* Block status word on rx_out_status */
#define IMT_BLK_CLEAN           0x00000001u
#define IMT_BLK_UNCORR          0x00000002u
#define IMT_BLK_LOCK_LOST       0x00000004u
#define IMT_BLK_MARK_MISS       0x00000008u
#define IMT_BLK_LOW_CONF        0x00000010u
#define IMT_BLK_ALIGN_ERR       0x00000020u
#define IMT_BLK_PASSES_SHIFT    6u
#define IMT_BLK_PASSES_MASK     0x000001C0u
#define IMT_BLK_CORR_SHIFT      9u
#define IMT_BLK_CORR_MASK       0x00FFFE00u
#define IMT_BLK_SEQ_SHIFT       24u
#define IMT_BLK_SEQ_MASK        0xFF000000u

#endif
