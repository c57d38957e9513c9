/* Osier-MBIST register map */

#ifndef OBM_REGS_H
#define OBM_REGS_H

/* Pages */
#define OBM_GLOBAL_PAGE            0x0000u
#define OBM_DOMAIN_PAGE(d)         (0x1000u * ((unsigned)(d) + 1u))
#define OBM_NUM_DOMAINS            8u
#define OBM_MAX_ARRAYS             128u
#define OBM_ID_VALUE               0x4F424D31u

/* Global page offsets */
#define OBM_ID                     0x000u
#define OBM_CAPS                   0x004u
#define OBM_CTRL                   0x008u
#define OBM_SLOT_CFG               0x00Cu
#define OBM_STALL_LIMIT            0x010u
#define OBM_SCHED_CFG              0x014u
#define OBM_STATUS                 0x018u
#define OBM_TIMESTAMP              0x01Cu
#define OBM_LOG_STATUS             0x020u
#define OBM_LOG_ENTRY0             0x024u
#define OBM_LOG_ENTRY1             0x028u
#define OBM_LOG_POP                0x02Cu
#define OBM_ARRAY_EN(j)            (0x040u + 4u * (unsigned)(j))
#define OBM_ARRAY_DUE(j)           (0x050u + 4u * (unsigned)(j))
#define OBM_ARRAY_INFLIGHT(j)      (0x060u + 4u * (unsigned)(j))
#define OBM_ARRAY_STATUS(k)        (0x800u + 4u * (unsigned)(k))

/* Domain page offsets */
#define OBM_DCTRL                  0x000u
#define OBM_PERIOD                 0x004u
#define OBM_RUN_COUNT              0x008u
#define OBM_ABORT_COUNT            0x00Cu
#define OBM_FAIL_COUNT             0x010u
#define OBM_IRQ_STATUS             0x014u
#define OBM_IRQ_ENABLE             0x018u
#define OBM_DSTATUS                0x01Cu

/* Full addresses from the block base */
#define OBM_DOMAIN_REG(d, off)     (OBM_DOMAIN_PAGE(d) + (off))

/* CAPS */
#define OBM_CAPS_NUM_ARRAYS_SHIFT      0u
#define OBM_CAPS_NUM_ARRAYS_MASK       0x000000FFu
#define OBM_CAPS_EXTENDED_EN_SHIFT     8u
#define OBM_CAPS_EXTENDED_EN_MASK      0x00000100u
#define OBM_CAPS_FORCED_SLOT_EN_SHIFT  9u
#define OBM_CAPS_FORCED_SLOT_EN_MASK   0x00000200u
#define OBM_CAPS_FAIL_LOG_EN_SHIFT     10u
#define OBM_CAPS_FAIL_LOG_EN_MASK      0x00000400u
#define OBM_CAPS_RADIX_SHIFT           12u
#define OBM_CAPS_RADIX_MASK            0x0000F000u
#define OBM_CAPS_FAIL_LOG_DEPTH_SHIFT  16u
#define OBM_CAPS_FAIL_LOG_DEPTH_MASK   0x00FF0000u

/* CTRL */
#define OBM_CTRL_ENABLE_SHIFT          0u
#define OBM_CTRL_ENABLE_MASK           0x00000001u
#define OBM_CTRL_CAP_SHIFT             8u
#define OBM_CTRL_CAP_MASK              0x00001F00u

/* SLOT_CFG */
#define OBM_SLOT_CFG_FORCE_EN_SHIFT    0u
#define OBM_SLOT_CFG_FORCE_EN_MASK     0x00000001u
#define OBM_SLOT_CFG_FORCE_WAIT_SHIFT  8u
#define OBM_SLOT_CFG_FORCE_WAIT_MASK   0x0000FF00u

/* STALL_LIMIT */
#define OBM_STALL_LIMIT_SHIFT          0u
#define OBM_STALL_LIMIT_MASK           0x0000FFFFu

/* SCHED_CFG */
#define OBM_SCHED_CFG_AGE_LIMIT_SHIFT  0u
#define OBM_SCHED_CFG_AGE_LIMIT_MASK   0x000000FFu
#define OBM_SCHED_CFG_PRESCALE_SHIFT   16u
#define OBM_SCHED_CFG_PRESCALE_MASK    0xFFFF0000u

/* STATUS */
#define OBM_STATUS_IN_FLIGHT_SHIFT     0u
#define OBM_STATUS_IN_FLIGHT_MASK      0x000000FFu
#define OBM_STATUS_SETTLING_SHIFT      8u
#define OBM_STATUS_SETTLING_MASK       0x00000100u

/* LOG_STATUS */
#define OBM_LOG_STATUS_COUNT_SHIFT     0u
#define OBM_LOG_STATUS_COUNT_MASK      0x0000001Fu
#define OBM_LOG_STATUS_OVERFLOW_SHIFT  8u
#define OBM_LOG_STATUS_OVERFLOW_MASK   0x00000100u

/* LOG_ENTRY0 */
#define OBM_LOG_ENTRY0_ARRAY_SHIFT      0u
#define OBM_LOG_ENTRY0_ARRAY_MASK       0x0000007Fu
#define OBM_LOG_ENTRY0_DOMAIN_SHIFT     8u
#define OBM_LOG_ENTRY0_DOMAIN_MASK      0x00000700u
#define OBM_LOG_ENTRY0_ABORTED_SHIFT    11u
#define OBM_LOG_ENTRY0_ABORTED_MASK     0x00000800u
#define OBM_LOG_ENTRY0_FIRST_PAIR_SHIFT 12u
#define OBM_LOG_ENTRY0_FIRST_PAIR_MASK  0x00007000u
#define OBM_LOG_ENTRY0_FAIL_MASK_SHIFT  16u
#define OBM_LOG_ENTRY0_FAIL_MASK_MASK   0x00FF0000u
#define OBM_LOG_ENTRY0_VALID_SHIFT      31u
#define OBM_LOG_ENTRY0_VALID_MASK       0x80000000u

/* LOG_POP */
#define OBM_LOG_POP_HEAD_SHIFT         0u
#define OBM_LOG_POP_HEAD_MASK          0x00000001u

/* ARRAY_STATUS */
#define OBM_ARRAY_STATUS_STATE_SHIFT         0u
#define OBM_ARRAY_STATUS_STATE_MASK          0x00000003u
#define OBM_ARRAY_STATUS_OUTCOME_SHIFT       2u
#define OBM_ARRAY_STATUS_OUTCOME_MASK        0x0000000Cu
#define OBM_ARRAY_STATUS_CAUSE_SHIFT         4u
#define OBM_ARRAY_STATUS_CAUSE_MASK          0x00000070u
#define OBM_ARRAY_STATUS_FAIL_MASK_SHIFT     8u
#define OBM_ARRAY_STATUS_FAIL_MASK_MASK      0x0000FF00u
#define OBM_ARRAY_STATUS_FIRST_PAIR_SHIFT    16u
#define OBM_ARRAY_STATUS_FIRST_PAIR_MASK     0x00070000u
#define OBM_ARRAY_STATUS_STARVED_SHIFT       19u
#define OBM_ARRAY_STATUS_STARVED_MASK        0x00080000u
#define OBM_ARRAY_STATUS_CONSEC_ABORTS_SHIFT 20u
#define OBM_ARRAY_STATUS_CONSEC_ABORTS_MASK  0x0FF00000u
#define OBM_ARRAY_STATUS_DOMAIN_SHIFT        28u
#define OBM_ARRAY_STATUS_DOMAIN_MASK         0x70000000u

/* STATE values */
#define OBM_STATE_IDLE       0u
#define OBM_STATE_RUNNING    1u
#define OBM_STATE_RESTORING  2u
#define OBM_STATE_PARKED     3u

/* OUTCOME values */
#define OBM_OUTCOME_NONE     0u
#define OBM_OUTCOME_PASS     1u
#define OBM_OUTCOME_FAIL     2u
#define OBM_OUTCOME_ABORTED  3u

/* CAUSE values */
#define OBM_CAUSE_NONE           0u
#define OBM_CAUSE_MISSION_WRITE  1u
#define OBM_CAUSE_SOFT           2u
#define OBM_CAUSE_STALLED        3u
#define OBM_CAUSE_MISSION_RESET  4u
#define OBM_CAUSE_BIST_RESET     5u

/* FIRST_PAIR values, also the fail mask bit */
#define OBM_PAIR_S1B_S1  0u
#define OBM_PAIR_S2_S1   1u
#define OBM_PAIR_S2B_S2  2u
#define OBM_PAIR_S3_S2   3u
#define OBM_PAIR_S4B_S4  4u
#define OBM_PAIR_S5_S4   5u
#define OBM_PAIR_S5B_S5  6u
#define OBM_PAIR_S6_S5   7u

/* DCTRL */
#define OBM_DCTRL_ENABLE_SHIFT         0u
#define OBM_DCTRL_ENABLE_MASK          0x00000001u
#define OBM_DCTRL_EXTENDED_SHIFT       1u
#define OBM_DCTRL_EXTENDED_MASK        0x00000002u
#define OBM_DCTRL_WEIGHT_SHIFT         8u
#define OBM_DCTRL_WEIGHT_MASK          0x00001F00u
#define OBM_DCTRL_STARVE_LIMIT_SHIFT   16u
#define OBM_DCTRL_STARVE_LIMIT_MASK    0x00FF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define OBM_IRQ_FAIL_SHIFT             0u
#define OBM_IRQ_FAIL_MASK              0x00000001u
#define OBM_IRQ_STARVED_SHIFT          1u
#define OBM_IRQ_STARVED_MASK           0x00000002u

/* DSTATUS */
#define OBM_DSTATUS_IN_FLIGHT_SHIFT    0u
#define OBM_DSTATUS_IN_FLIGHT_MASK     0x000000FFu

/* Field access */
#define OBM_FIELD_GET(reg, name)   (((reg) & OBM_##name##_MASK) >> OBM_##name##_SHIFT)
#define OBM_FIELD_SET(name, value) (((unsigned)(value) << OBM_##name##_SHIFT) & OBM_##name##_MASK)

#endif /* OBM_REGS_H */
