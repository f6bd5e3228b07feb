/* Imatra-TPC coherent receiver register map */

#ifndef IMT_CRX_REGS_H
#define IMT_CRX_REGS_H

#include <stdint.h>

/* Byte offsets from the receiver's base address */
#define CRX_REG_ID                0x000u
#define CRX_REG_CTRL              0x004u
#define CRX_REG_CMD               0x008u
#define CRX_REG_INPUT             0x00Cu
#define CRX_REG_FREQ_INIT         0x010u
#define CRX_REG_FREQ_LOOP         0x014u
#define CRX_REG_PHASE             0x018u
#define CRX_REG_PILOT             0x01Cu
#define CRX_REG_ACQ_WORDS         0x020u
#define CRX_REG_ACQ_TIMEOUT       0x024u
#define CRX_REG_ADAPT             0x028u
#define CRX_REG_DEMAP             0x02Cu
#define CRX_REG_TAP_INDEX         0x030u
#define CRX_REG_TAP_DATA          0x034u
#define CRX_REG_STATUS            0x040u
#define CRX_REG_PILOT_STATUS      0x044u
#define CRX_REG_FREQ              0x048u
#define CRX_REG_NOISE             0x04Cu
#define CRX_REG_IRQ_STATUS        0x050u
#define CRX_REG_IRQ_MASK          0x054u
#define CRX_REG_CNT_CTRL          0x058u
#define CRX_REG_COUNT(n)          (0x080u + 4u * (uint32_t)(n))
#define CRX_REG_TAP_STAGE(i)      (0x100u + 4u * (uint32_t)(i))

#define CRX_COUNTERS              7u
#define CRX_TAP_COUNT             36u

/* Tap index of filter f (0 hxx, 1 hxy, 2 hyx, 3 hyy) and tap k (0..8) */
#define CRX_TAP_INDEX_OF(f, k)    (9u * (uint32_t)(f) + (uint32_t)(k))

/* ID */
#define CRX_ID_VALUE              0x43525801u

/* CTRL */
#define CRX_CTRL_HOLD_CMA         0x00000001u
#define CRX_CTRL_FREEZE           0x00000002u

/* CMD; TAP_LOAD gets an error response unless the committed FREEZE is set */
#define CRX_CMD_RESTART           0x00000001u
#define CRX_CMD_TAP_LOAD          0x00000002u

/* INPUT */
#define CRX_INPUT_LOS_SHIFT       0u
#define CRX_INPUT_LOS_MASK        0x0000FFFFu
#define CRX_INPUT_SAT_SHIFT       16u
#define CRX_INPUT_SAT_MASK        0x007F0000u

/* FREQ_INIT; a value beyond +-2^21 is stored as +-2^21 */
#define CRX_FREQ_INIT_MASK        0x00FFFFFFu

/* FREQ_LOOP; a SLOPE_GAIN below CRX_FLOOP_SLOPE_MIN is stored as CRX_FLOOP_SLOPE_MIN */
#define CRX_FLOOP_FREQ_GAIN_SHIFT 0u
#define CRX_FLOOP_FREQ_GAIN_MASK  0x0000000Fu
#define CRX_FLOOP_SLOPE_SHIFT     4u
#define CRX_FLOOP_SLOPE_MASK      0x000000F0u
#define CRX_FLOOP_SLOPE_MIN       2u
#define CRX_FLOOP_FD_SHIFT        16u
#define CRX_FLOOP_FD_MASK         0xFFFF0000u

/* PHASE */
#define CRX_PHASE_BPS_LIMIT_MASK  0x000000FFu

/* PILOT; a SLIP_CONFIRM or LOSS_LIMIT of 0 is stored as 1 */
#define CRX_PILOT_MARGIN_SHIFT    0u
#define CRX_PILOT_MARGIN_MASK     0x000000FFu
#define CRX_PILOT_SLIP_SHIFT      8u
#define CRX_PILOT_SLIP_MASK       0x00000300u
#define CRX_PILOT_LOSS_SHIFT      12u
#define CRX_PILOT_LOSS_MASK       0x0000F000u

/* ACQ_WORDS and ACQ_TIMEOUT */
#define CRX_ACQW_CMA_SHIFT        0u
#define CRX_ACQW_CMA_MASK         0x0000FFFFu
#define CRX_ACQW_SYNC_SHIFT       16u
#define CRX_ACQW_SYNC_MASK        0xFFFF0000u
#define CRX_ACQT_TIMEOUT_MASK     0x0000FFFFu

/* ADAPT; a U_LOG2 above 4 is stored as 4 */
#define CRX_ADAPT_MU_CMA_SHIFT    0u
#define CRX_ADAPT_MU_CMA_MASK     0x0000000Fu
#define CRX_ADAPT_MU_DD_SHIFT     4u
#define CRX_ADAPT_MU_DD_MASK      0x000000F0u
#define CRX_ADAPT_U_LOG2_SHIFT    8u
#define CRX_ADAPT_U_LOG2_MASK     0x00000700u
#define CRX_ADAPT_RADIUS_SHIFT    16u
#define CRX_ADAPT_RADIUS_MASK     0xFFFF0000u

/* DEMAP */
#define CRX_DEMAP_GAIN_SHIFT      0u
#define CRX_DEMAP_GAIN_MASK       0x000000FFu
#define CRX_DEMAP_PRIOR_SHIFT     8u
#define CRX_DEMAP_PRIOR_MASK      0x00000F00u

/* TAP_DATA and TAP_STAGE(i): 12-bit two's complement components */
#define CRX_TAP_I_SHIFT           0u
#define CRX_TAP_I_MASK            0x00000FFFu
#define CRX_TAP_Q_SHIFT           16u
#define CRX_TAP_Q_MASK            0x0FFF0000u

/* STATUS */
#define CRX_STATUS_STATE_SHIFT    0u
#define CRX_STATUS_STATE_MASK     0x00000003u
#define CRX_STATUS_LOCKED         0x00000004u
#define CRX_STATUS_SWAP           0x00000008u
#define CRX_STATUS_SKEW_SHIFT     4u
#define CRX_STATUS_SKEW_MASK      0x00000030u
#define CRX_STATE_CMA             0u
#define CRX_STATE_LANE            1u
#define CRX_STATE_SYNC            2u
#define CRX_STATE_LOCKED          3u

/* PILOT_STATUS */
#define CRX_PSTAT_LANE_X_SHIFT    0u
#define CRX_PSTAT_LANE_X_MASK     0x0000001Fu
#define CRX_PSTAT_LANE_Y_SHIFT    8u
#define CRX_PSTAT_LANE_Y_MASK     0x00001F00u
#define CRX_PSTAT_ROT_X_SHIFT     16u
#define CRX_PSTAT_ROT_X_MASK      0x00030000u
#define CRX_PSTAT_ROT_Y_SHIFT     18u
#define CRX_PSTAT_ROT_Y_MASK      0x000C0000u
#define CRX_PSTAT_POLY_X          0x00100000u
#define CRX_PSTAT_POLY_Y          0x00200000u

/* NOISE */
#define CRX_NOISE_X_SHIFT         0u
#define CRX_NOISE_X_MASK          0x0000FFFFu
#define CRX_NOISE_Y_SHIFT         16u
#define CRX_NOISE_Y_MASK          0xFFFF0000u

/* IRQ_STATUS (write 1 to clear) and IRQ_MASK */
#define CRX_IRQ_LOCK_GAIN         0x00000001u
#define CRX_IRQ_LOCK_LOSS         0x00000002u
#define CRX_IRQ_SLIP              0x00000004u
#define CRX_IRQ_SAT               0x00000008u
#define CRX_IRQ_LOS               0x00000010u
#define CRX_IRQ_ALL               0x0000001Fu

/* CNT_CTRL */
#define CRX_CNT_CTRL_SNAPSHOT     0x00000001u
#define CRX_CNT_CTRL_CLEAR        0x00000002u

/* Counter index n of CRX_REG_COUNT(n) */
#define CRX_CNT_WORDS_OUT         0u
#define CRX_CNT_ERASED_WORDS      1u
#define CRX_CNT_SLIPS             2u
#define CRX_CNT_DISAGREE          3u
#define CRX_CNT_LOCK_LOSS         4u
#define CRX_CNT_SAT_SAMPLES       5u
#define CRX_CNT_LOS_WORDS         6u

/* Reset values */
#define CRX_CTRL_RESET            0x00000000u
#define CRX_INPUT_RESET           0x00040140u
#define CRX_FREQ_INIT_RESET       0x00000000u
#define CRX_FREQ_LOOP_RESET       0x00400043u
#define CRX_PHASE_RESET           0x00000060u
#define CRX_PILOT_RESET           0x00004220u
#define CRX_ACQ_WORDS_RESET       0x04002000u
#define CRX_ACQ_TIMEOUT_RESET     0x00006000u
#define CRX_ADAPT_RESET           0x34CD0378u
#define CRX_DEMAP_RESET           0x00000010u
#define CRX_TAP_INDEX_RESET       0x00000000u
#define CRX_IRQ_MASK_RESET        0x00000000u
#define CRX_TAP_STAGE_RESET(i)    (((i) == 4u || (i) == 31u) ? 0x00000400u : 0u)

#endif
