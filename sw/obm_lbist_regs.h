/* Osier-MBIST logic BIST block register map */

#ifndef OBM_LBIST_REGS_H
#define OBM_LBIST_REGS_H

/* Identity and build limits */
#define OBL_ID_VALUE                   0x4F424C31u
#define OBL_MAX_CHAINS                 512u
#define OBL_MAX_SHIFT                  4096u
#define OBL_MAX_W                      128u
#define OBL_MAX_INPUTS                 16u
#define OBL_MAX_SIGS                   16u
#define OBL_MAX_PATTERNS               0x01000000u

/* Register offsets */
#define OBL_ID                         0x000u
#define OBL_CAPS0                      0x004u
#define OBL_CAPS1                      0x008u
#define OBL_CTRL                       0x00Cu
#define OBL_STATUS                     0x010u
#define OBL_CFG                        0x014u
#define OBL_SHIFT_LEN                  0x018u
#define OBL_PATTERNS                   0x01Cu
#define OBL_INTERVAL                   0x020u
#define OBL_TIMING                     0x024u
#define OBL_STREAM_TIMEOUT             0x028u
#define OBL_IRQ_STATUS                 0x02Cu
#define OBL_IRQ_ENABLE                 0x030u
#define OBL_APPLIED                    0x034u
#define OBL_CYCLES                     0x038u
#define OBL_CHECKPOINTS                0x03Cu
#define OBL_SESSIONS                   0x040u
#define OBL_FAILS                      0x044u
#define OBL_ABORTS                     0x048u
#define OBL_SEED                       0x050u
#define OBL_FAIL_SIG                   0x060u
#define OBL_MASK                       0x080u
#define OBL_EXP_SIG                    0x100u
#define OBL_EXP_SIG_STRIDE             0x010u

/* Table words. Only the words of the build exist, the others get PSLVERR. */
#define OBL_SEED_WORD(w)               (OBL_SEED + 4u * (unsigned)(w))
#define OBL_FAIL_SIG_WORD(w)           (OBL_FAIL_SIG + 4u * (unsigned)(w))
#define OBL_MASK_WORD(w)               (OBL_MASK + 4u * (unsigned)(w))
#define OBL_EXP_SIG_WORD(s, w)         (OBL_EXP_SIG + OBL_EXP_SIG_STRIDE * (unsigned)(s) + 4u * (unsigned)(w))
#define OBL_W_WORDS(width)             ((unsigned)(width) / 32u)
#define OBL_MASK_WORDS(chains)         (((unsigned)(chains) + 31u) / 32u)

/* CAPS0 */
#define OBL_CAPS0_NUM_CHAINS_SHIFT     0u
#define OBL_CAPS0_NUM_CHAINS_MASK      0x000003FFu
#define OBL_CAPS0_DET_EN_SHIFT         15u
#define OBL_CAPS0_DET_EN_MASK          0x00008000u
#define OBL_CAPS0_NUM_INPUTS_SHIFT     16u
#define OBL_CAPS0_NUM_INPUTS_MASK      0x001F0000u
#define OBL_CAPS0_NUM_SIGS_SHIFT       24u
#define OBL_CAPS0_NUM_SIGS_MASK        0x1F000000u

/* CAPS1 */
#define OBL_CAPS1_MAX_SHIFT_SHIFT      0u
#define OBL_CAPS1_MAX_SHIFT_MASK       0x00001FFFu
#define OBL_CAPS1_RING_W_SHIFT         16u
#define OBL_CAPS1_RING_W_MASK          0x00FF0000u
#define OBL_CAPS1_MISR_W_SHIFT         24u
#define OBL_CAPS1_MISR_W_MASK          0xFF000000u

/* CTRL, acts with byte 0 strobed */
#define OBL_CTRL_START_SHIFT           0u
#define OBL_CTRL_START_MASK            0x00000001u
#define OBL_CTRL_ABORT_SHIFT           1u
#define OBL_CTRL_ABORT_MASK            0x00000002u

/* STATUS */
#define OBL_STATUS_BUSY_SHIFT          0u
#define OBL_STATUS_BUSY_MASK           0x00000001u
#define OBL_STATUS_DONE_SHIFT          1u
#define OBL_STATUS_DONE_MASK           0x00000002u
#define OBL_STATUS_PASS_SHIFT          2u
#define OBL_STATUS_PASS_MASK           0x00000004u
#define OBL_STATUS_PHASE_SHIFT         4u
#define OBL_STATUS_PHASE_MASK          0x00000070u
#define OBL_STATUS_RESULT_SHIFT        8u
#define OBL_STATUS_RESULT_MASK         0x00000700u

/* PHASE values */
#define OBL_PHASE_IDLE                 0u
#define OBL_PHASE_CHECK                1u
#define OBL_PHASE_REQUEST              2u
#define OBL_PHASE_SETTLE               3u
#define OBL_PHASE_LOOP                 4u
#define OBL_PHASE_STOP                 5u
#define OBL_PHASE_RESET                6u
#define OBL_PHASE_RELEASE              7u

/* RESULT values */
#define OBL_RESULT_NONE                0u
#define OBL_RESULT_PASSED              1u
#define OBL_RESULT_FAILED              2u
#define OBL_RESULT_ABORTED             3u
#define OBL_RESULT_CONFIG_ERROR        4u
#define OBL_RESULT_ACK_TIMEOUT         5u
#define OBL_RESULT_ACK_LOST            6u
#define OBL_RESULT_STREAM_ERROR        7u

/* CFG */
#define OBL_CFG_MODE_SHIFT             0u
#define OBL_CFG_MODE_MASK              0x00000001u
#define OBL_CFG_STOP_ON_FAIL_SHIFT     1u
#define OBL_CFG_STOP_ON_FAIL_MASK      0x00000002u
#define OBL_CFG_CAPTURE_SHIFT          4u
#define OBL_CFG_CAPTURE_MASK           0x00000070u
#define OBL_CFG_DEAD_PRE_SHIFT         8u
#define OBL_CFG_DEAD_PRE_MASK          0x00000F00u
#define OBL_CFG_DEAD_POST_SHIFT        12u
#define OBL_CFG_DEAD_POST_MASK         0x0000F000u
#define OBL_CFG_SHIFT_DIV_SHIFT        16u
#define OBL_CFG_SHIFT_DIV_MASK         0x001F0000u
#define OBL_CFG_INIT_STEPS_SHIFT       24u
#define OBL_CFG_INIT_STEPS_MASK        0x0F000000u

/* MODE values */
#define OBL_MODE_PSEUDO_RANDOM         0u
#define OBL_MODE_DETERMINISTIC         1u

/* SHIFT_LEN, PATTERNS and INTERVAL */
#define OBL_SHIFT_LEN_LEN_SHIFT        0u
#define OBL_SHIFT_LEN_LEN_MASK         0x00001FFFu
#define OBL_PATTERNS_NUM_SHIFT         0u
#define OBL_PATTERNS_NUM_MASK          0x01FFFFFFu
#define OBL_INTERVAL_NUM_SHIFT         0u
#define OBL_INTERVAL_NUM_MASK          0x01FFFFFFu

/* TIMING */
#define OBL_TIMING_SETTLE_SHIFT        0u
#define OBL_TIMING_SETTLE_MASK         0x000000FFu
#define OBL_TIMING_RESET_CYCLES_SHIFT  8u
#define OBL_TIMING_RESET_CYCLES_MASK   0x0000FF00u
#define OBL_TIMING_ACK_TIMEOUT_SHIFT   16u
#define OBL_TIMING_ACK_TIMEOUT_MASK    0xFFFF0000u

/* STREAM_TIMEOUT */
#define OBL_STREAM_TIMEOUT_LIMIT_SHIFT 0u
#define OBL_STREAM_TIMEOUT_LIMIT_MASK  0x0000FFFFu

/* Reset values with the default DEFAULT_CFG */
#define OBL_CFG_RESET                  0x00012210u
#define OBL_SHIFT_LEN_RESET            0x00000040u
#define OBL_PATTERNS_RESET             0x00000100u
#define OBL_INTERVAL_RESET             0x00000040u
#define OBL_TIMING_RESET               0x04000808u
#define OBL_STREAM_TIMEOUT_RESET       0x00000400u

/* SEED reset words with the default DEFAULT_SEED, word 0 least significant */
#define OBL_SEED_RESET_W0              0x5CEDC835u
#define OBL_SEED_RESET_W1              0xF39CC060u
#define OBL_SEED_RESET_W2              0x7F4A7C15u
#define OBL_SEED_RESET_W3              0x9E3779B9u

/* IRQ_STATUS and IRQ_ENABLE, bit r - 1 for result r */
#define OBL_IRQ_PASSED_SHIFT           0u
#define OBL_IRQ_PASSED_MASK            0x00000001u
#define OBL_IRQ_FAILED_SHIFT           1u
#define OBL_IRQ_FAILED_MASK            0x00000002u
#define OBL_IRQ_ABORTED_SHIFT          2u
#define OBL_IRQ_ABORTED_MASK           0x00000004u
#define OBL_IRQ_CONFIG_ERROR_SHIFT     3u
#define OBL_IRQ_CONFIG_ERROR_MASK      0x00000008u
#define OBL_IRQ_ACK_TIMEOUT_SHIFT      4u
#define OBL_IRQ_ACK_TIMEOUT_MASK       0x00000010u
#define OBL_IRQ_ACK_LOST_SHIFT         5u
#define OBL_IRQ_ACK_LOST_MASK          0x00000020u
#define OBL_IRQ_STREAM_ERROR_SHIFT     6u
#define OBL_IRQ_STREAM_ERROR_MASK      0x00000040u
#define OBL_IRQ_ALL_MASK               0x0000007Fu
#define OBL_IRQ_OF_RESULT(r)           (1u << ((unsigned)(r) - 1u))

/* APPLIED */
#define OBL_APPLIED_NUM_SHIFT          0u
#define OBL_APPLIED_NUM_MASK           0x01FFFFFFu

/* CHECKPOINTS */
#define OBL_CHECKPOINTS_COMPARED_SHIFT 0u
#define OBL_CHECKPOINTS_COMPARED_MASK  0x0000001Fu
#define OBL_CHECKPOINTS_FAILED_SHIFT   8u
#define OBL_CHECKPOINTS_FAILED_MASK    0x00001F00u
#define OBL_CHECKPOINTS_FIRST_SHIFT    16u
#define OBL_CHECKPOINTS_FIRST_MASK     0x001F0000u

/* Pattern stream header word */
#define OBL_HDR_PATTERN_SHIFT          0u
#define OBL_HDR_PATTERN_MASK           0x0000FFFFu
#define OBL_HDR_MASK_FLAG_SHIFT        16u
#define OBL_HDR_MASK_FLAG_MASK         0x00010000u
#define OBL_HDR_RESERVED_SHIFT         17u
#define OBL_HDR_RESERVED_MASK          0x00FE0000u
#define OBL_HDR_MARKER_SHIFT           24u
#define OBL_HDR_MARKER_MASK            0xFF000000u
#define OBL_HDR_MARKER_VALUE           0xB1u
#define OBL_HDR_WORD(k, masked) \
  ((OBL_HDR_MARKER_VALUE << OBL_HDR_MARKER_SHIFT) | ((masked) ? OBL_HDR_MASK_FLAG_MASK : 0u) | \
   ((unsigned)(k) & OBL_HDR_PATTERN_MASK))

/* Data words of one record */
#define OBL_DATA_WORDS(init_steps, shift_len, inputs) \
  ((((unsigned)(init_steps) + (unsigned)(shift_len)) * (unsigned)(inputs) + 31u) / 32u)

/* Field access */
#define OBL_FIELD_GET(reg, name)       (((reg) & OBL_##name##_MASK) >> OBL_##name##_SHIFT)
#define OBL_FIELD_SET(name, value)     (((unsigned)(value) << OBL_##name##_SHIFT) & OBL_##name##_MASK)

#endif /* OBM_LBIST_REGS_H */
