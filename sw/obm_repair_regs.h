/* Osier-MBIST repair block register map */

#ifndef OBM_REPAIR_REGS_H
#define OBM_REPAIR_REGS_H

/* Regions and identity */
#define OBR_REG_BASE               0x0000u
#define OBR_TABLE_BASE             0x1000u
#define OBR_TABLE_STRIDE           0x20u
#define OBR_TABLE_ROW(k)           (OBR_TABLE_BASE + OBR_TABLE_STRIDE * (unsigned)(k))
#define OBR_MAX_MEMS               128u
#define OBR_ID_VALUE               0x4F425231u
#define OBR_UNLOCK_KEY             0xC0DEF05Eu

/* Register offsets */
#define OBR_ID                     0x000u
#define OBR_CAPS                   0x004u
#define OBR_FUSE_CAPS              0x008u
#define OBR_CHAIN_LEN              0x00Cu
#define OBR_STATUS                 0x010u
#define OBR_CMD                    0x014u
#define OBR_UNLOCK                 0x018u
#define OBR_IRQ_STATUS             0x01Cu
#define OBR_IRQ_ENABLE             0x020u
#define OBR_ERR_STATUS             0x024u
#define OBR_FUSE_TIME0             0x028u
#define OBR_FUSE_TIME1             0x02Cu
#define OBR_ANALYSES               0x030u
#define OBR_UNREPAIRABLE           0x034u
#define OBR_STREAM_ERRORS          0x038u
#define OBR_RECORDS                0x03Cu
#define OBR_VERIFY_FAILS           0x040u
#define OBR_CHAIN_LOADS            0x044u

/* CAPS */
#define OBR_CAPS_NUM_MEMS_SHIFT        0u
#define OBR_CAPS_NUM_MEMS_MASK         0x000000FFu
#define OBR_CAPS_NUM_SLOTS_SHIFT       8u
#define OBR_CAPS_NUM_SLOTS_MASK        0x0000FF00u
#define OBR_CAPS_CHAIN_DIV_SHIFT       16u
#define OBR_CAPS_CHAIN_DIV_MASK        0x001F0000u

/* FUSE_CAPS */
#define OBR_FUSE_CAPS_FUSE_WORDS_SHIFT 0u
#define OBR_FUSE_CAPS_FUSE_WORDS_MASK  0x0000FFFFu

/* CHAIN_LEN */
#define OBR_CHAIN_LEN_LEN_SHIFT        0u
#define OBR_CHAIN_LEN_LEN_MASK         0x0000FFFFu

/* STATUS */
#define OBR_STATUS_STATE_SHIFT         0u
#define OBR_STATUS_STATE_MASK          0x00000007u
#define OBR_STATUS_READY_SHIFT         3u
#define OBR_STATUS_READY_MASK          0x00000008u
#define OBR_STATUS_UNLOCKED_SHIFT      4u
#define OBR_STATUS_UNLOCKED_MASK       0x00000010u
#define OBR_STATUS_SLOTS_SHIFT         8u
#define OBR_STATUS_SLOTS_MASK          0x00001F00u
#define OBR_STATUS_FUSE_NEXT_SHIFT     16u
#define OBR_STATUS_FUSE_NEXT_MASK      0xFFFF0000u

/* STATE values */
#define OBR_STATE_BOOT                 0u
#define OBR_STATE_IDLE                 1u
#define OBR_STATE_CHAIN_LOAD           2u
#define OBR_STATE_PROGRAM              3u

/* CMD, write exactly one bit with every strobe */
#define OBR_CMD_CHAIN_LOAD_SHIFT       0u
#define OBR_CMD_CHAIN_LOAD_MASK        0x00000001u
#define OBR_CMD_PROGRAM_SHIFT          1u
#define OBR_CMD_PROGRAM_MASK           0x00000002u
#define OBR_CMD_CLEAR_SHIFT            2u
#define OBR_CMD_CLEAR_MASK             0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define OBR_IRQ_DONE_SHIFT             0u
#define OBR_IRQ_DONE_MASK              0x00000001u
#define OBR_IRQ_UNREPAIRABLE_SHIFT     1u
#define OBR_IRQ_UNREPAIRABLE_MASK      0x00000002u
#define OBR_IRQ_CHAIN_SHIFT            2u
#define OBR_IRQ_CHAIN_MASK             0x00000004u
#define OBR_IRQ_PROGRAM_SHIFT          3u
#define OBR_IRQ_PROGRAM_MASK           0x00000008u
#define OBR_IRQ_STREAM_SHIFT           4u
#define OBR_IRQ_STREAM_MASK            0x00000010u
#define OBR_IRQ_COMMAND_SHIFT          5u
#define OBR_IRQ_COMMAND_MASK           0x00000020u
#define OBR_IRQ_ALL_MASK               0x0000003Fu

/* ERR_STATUS */
#define OBR_ERR_STREAM_BEGIN_OPEN_SHIFT  0u
#define OBR_ERR_STREAM_BEGIN_OPEN_MASK   0x00000001u
#define OBR_ERR_STREAM_BEGIN_FULL_SHIFT  1u
#define OBR_ERR_STREAM_BEGIN_FULL_MASK   0x00000002u
#define OBR_ERR_STREAM_NO_SLOT_SHIFT     2u
#define OBR_ERR_STREAM_NO_SLOT_MASK      0x00000004u
#define OBR_ERR_STREAM_RANGE_SHIFT       3u
#define OBR_ERR_STREAM_RANGE_MASK        0x00000008u
#define OBR_ERR_CMD_BUSY_SHIFT           8u
#define OBR_ERR_CMD_BUSY_MASK            0x00000100u
#define OBR_ERR_CMD_SLOT_OPEN_SHIFT      9u
#define OBR_ERR_CMD_SLOT_OPEN_MASK       0x00000200u
#define OBR_ERR_CMD_LOCKED_SHIFT         10u
#define OBR_ERR_CMD_LOCKED_MASK          0x00000400u
#define OBR_ERR_CMD_DENIED_SHIFT         11u
#define OBR_ERR_CMD_DENIED_MASK          0x00000800u
#define OBR_ERR_CMD_MULTI_SHIFT          12u
#define OBR_ERR_CMD_MULTI_MASK           0x00001000u
#define OBR_ERR_PGM_FULL_SHIFT           16u
#define OBR_ERR_PGM_FULL_MASK            0x00010000u
#define OBR_ERR_PGM_NOT_BLANK_SHIFT      17u
#define OBR_ERR_PGM_NOT_BLANK_MASK       0x00020000u
#define OBR_ERR_PGM_DENIED_SHIFT         18u
#define OBR_ERR_PGM_DENIED_MASK          0x00040000u
#define OBR_ERR_CHAIN_PASS1_SHIFT        24u
#define OBR_ERR_CHAIN_PASS1_MASK         0x01000000u
#define OBR_ERR_CHAIN_PASS2_SHIFT        25u
#define OBR_ERR_CHAIN_PASS2_MASK         0x02000000u
#define OBR_ERR_STREAM_ALL_MASK          0x0000000Fu
#define OBR_ERR_CMD_ALL_MASK             0x00001F00u
#define OBR_ERR_PGM_ALL_MASK             0x00070000u
#define OBR_ERR_CHAIN_ALL_MASK           0x03000000u

/* FUSE_TIME0 */
#define OBR_FUSE_TIME0_READ_SHIFT      0u
#define OBR_FUSE_TIME0_READ_MASK       0x000000FFu
#define OBR_FUSE_TIME0_SETUP_SHIFT     8u
#define OBR_FUSE_TIME0_SETUP_MASK      0x0000FF00u
#define OBR_FUSE_TIME0_HOLD_SHIFT      16u
#define OBR_FUSE_TIME0_HOLD_MASK       0x00FF0000u
#define OBR_FUSE_TIME0_GAP_SHIFT       24u
#define OBR_FUSE_TIME0_GAP_MASK        0xFF000000u
#define OBR_FUSE_TIME0_RESET           0x0404040Cu

/* FUSE_TIME1 */
#define OBR_FUSE_TIME1_PULSE_SHIFT     0u
#define OBR_FUSE_TIME1_PULSE_MASK      0x0000FFFFu
#define OBR_FUSE_TIME1_RETRY_SHIFT     16u
#define OBR_FUSE_TIME1_RETRY_MASK      0x000F0000u
#define OBR_FUSE_TIME1_RESET           0x00020040u

/* Table window words of one memory */
#define OBR_WIN_STATE                  0x00u
#define OBR_WIN_ROW0                   0x04u
#define OBR_WIN_ROW1                   0x08u
#define OBR_WIN_IO0                    0x0Cu
#define OBR_WIN_IO1                    0x10u
#define OBR_WIN_REG(k, off)            (OBR_TABLE_ROW(k) + (off))

/* Window STATE word */
#define OBR_WIN_STATE_STATE_SHIFT      0u
#define OBR_WIN_STATE_STATE_MASK       0x00000007u

/* Window spare words ROW0, ROW1, IO0 and IO1 */
#define OBR_WIN_SPARE_ADDR_SHIFT       0u
#define OBR_WIN_SPARE_ADDR_MASK        0x00003FFFu
#define OBR_WIN_SPARE_FUSED_SHIFT      29u
#define OBR_WIN_SPARE_FUSED_MASK       0x20000000u
#define OBR_WIN_SPARE_IN_MEM_SHIFT     30u
#define OBR_WIN_SPARE_IN_MEM_MASK      0x40000000u
#define OBR_WIN_SPARE_EN_SHIFT         31u
#define OBR_WIN_SPARE_EN_MASK          0x80000000u

/* Row state values */
#define OBR_ROW_NOT_ANALYZED           0u
#define OBR_ROW_CLEAN                  1u
#define OBR_ROW_PENDING                2u
#define OBR_ROW_LOADED                 3u
#define OBR_ROW_UNREPAIRABLE           4u

/* Fuse record word */
#define OBR_REC_KIND_SHIFT             0u
#define OBR_REC_KIND_MASK              0x00000003u
#define OBR_REC_MEM_SHIFT              2u
#define OBR_REC_MEM_MASK               0x000001FCu
#define OBR_REC_INDEX_SHIFT            9u
#define OBR_REC_INDEX_MASK             0x00000200u
#define OBR_REC_ADDR_SHIFT             10u
#define OBR_REC_ADDR_MASK              0x00FFFC00u
#define OBR_REC_CHECK_SHIFT            24u
#define OBR_REC_CHECK_MASK             0x3F000000u
#define OBR_REC_COMMIT_SHIFT           30u
#define OBR_REC_COMMIT_MASK            0xC0000000u
#define OBR_REC_DATA_MASK              0x00FFFFFFu

/* Record kind values */
#define OBR_REC_KIND_ROW               1u
#define OBR_REC_KIND_IO                2u

/* Field access */
#define OBR_FIELD_GET(reg, name)   (((reg) & OBR_##name##_MASK) >> OBR_##name##_SHIFT)
#define OBR_FIELD_SET(name, value) (((unsigned)(value) << OBR_##name##_SHIFT) & OBR_##name##_MASK)

#endif /* OBM_REPAIR_REGS_H */
