#ifndef CML_REGS_H
#define CML_REGS_H

/* OFFSETS */
#define CML_ID                      0x000u
#define CML_CTRL                    0x004u
#define CML_SWEEP                   0x008u
#define CML_SETWAY_CTRL             0x010u
#define CML_SETWAY_STATUS           0x014u
#define CML_CLEANALL_CTRL           0x018u
#define CML_CLEANALL_STATUS         0x01Cu
#define CML_IRQ_STATUS              0x020u
#define CML_IRQ_ENABLE              0x024u
#define CML_ERR_INFO                0x030u
#define CML_ERR_LINE_LO             0x034u
#define CML_ERR_LINE_HI             0x038u
#define CML_ERR_COUNT               0x03Cu
#define CML_HASH_MASK_LO(n)         (0x040u + 8u * (unsigned)(n))
#define CML_HASH_MASK_HI(n)         (0x044u + 8u * (unsigned)(n))
#define CML_HASH_MASKS              8u

/* ID */
#define CML_ID_PART_SHIFT           16u
#define CML_ID_PART_MASK            0xFFFF0000u
#define CML_ID_MAJOR_SHIFT          12u
#define CML_ID_MAJOR_MASK           0x0000F000u
#define CML_ID_MINOR_SHIFT          8u
#define CML_ID_MINOR_MASK           0x00000F00u
#define CML_ID_SET_BITS_SHIFT       0u
#define CML_ID_SET_BITS_MASK        0x0000001Fu
#define CML_ID_PART_VALUE           0x4C4Cu

/* CTRL */
#define CML_CTRL_SEARCH_DIS_SHIFT   0u
#define CML_CTRL_SEARCH_DIS_MASK    0x00000001u

/* SWEEP */
#define CML_SWEEP_INTERVAL_SHIFT    0u
#define CML_SWEEP_INTERVAL_MASK     0x0000FFFFu
#define CML_SWEEP_INTERVAL_RESET    16u

/* SETWAY_CTRL */
#define CML_SETWAY_CTRL_SET_SHIFT   0u
#define CML_SETWAY_CTRL_SET_MASK    0x000007FFu
#define CML_SETWAY_CTRL_WAY_SHIFT   16u
#define CML_SETWAY_CTRL_WAY_MASK    0x000F0000u
#define CML_SETWAY_CTRL_INV_SHIFT   24u
#define CML_SETWAY_CTRL_INV_MASK    0x01000000u
#define CML_SETWAY_CTRL_GO_SHIFT    31u
#define CML_SETWAY_CTRL_GO_MASK     0x80000000u

/* SETWAY_STATUS */
#define CML_SETWAY_STATUS_BUSY_SHIFT 0u
#define CML_SETWAY_STATUS_BUSY_MASK  0x00000001u
#define CML_SETWAY_STATUS_FAIL_SHIFT 1u
#define CML_SETWAY_STATUS_FAIL_MASK  0x00000002u

/* CLEANALL_CTRL */
#define CML_CLEANALL_CTRL_GO_SHIFT  0u
#define CML_CLEANALL_CTRL_GO_MASK   0x00000001u

/* CLEANALL_STATUS */
#define CML_CLEANALL_STATUS_BUSY_SHIFT 0u
#define CML_CLEANALL_STATUS_BUSY_MASK  0x00000001u
#define CML_CLEANALL_STATUS_DONE_SHIFT 1u
#define CML_CLEANALL_STATUS_DONE_MASK  0x00000002u
#define CML_CLEANALL_STATUS_FAIL_SHIFT 2u
#define CML_CLEANALL_STATUS_FAIL_MASK  0x00000004u

/* IRQ_STATUS AND IRQ_ENABLE */
#define CML_IRQ_CE_SHIFT            0u
#define CML_IRQ_CE_MASK             0x00000001u
#define CML_IRQ_UE_SHIFT            1u
#define CML_IRQ_UE_MASK             0x00000002u
#define CML_IRQ_CLEANALL_DONE_SHIFT 2u
#define CML_IRQ_CLEANALL_DONE_MASK  0x00000004u
#define CML_IRQ_SETWAY_DONE_SHIFT   3u
#define CML_IRQ_SETWAY_DONE_MASK    0x00000008u
#define CML_IRQ_ALL_MASK            0x0000000Fu

/* ERR_INFO */
#define CML_ERR_INFO_VALID_SHIFT    0u
#define CML_ERR_INFO_VALID_MASK     0x00000001u
#define CML_ERR_INFO_OVERFLOW_SHIFT 1u
#define CML_ERR_INFO_OVERFLOW_MASK  0x00000002u
#define CML_ERR_INFO_KIND_SHIFT     4u
#define CML_ERR_INFO_KIND_MASK      0x000000F0u
#define CML_ERR_INFO_WAY_SHIFT      8u
#define CML_ERR_INFO_WAY_MASK       0x00000F00u

/* ERR_LINE_LO AND ERR_LINE_HI */
#define CML_ERR_LINE_LO_LINE_SHIFT  0u
#define CML_ERR_LINE_LO_LINE_MASK   0xFFFFFFFFu
#define CML_ERR_LINE_HI_LINE_SHIFT  0u
#define CML_ERR_LINE_HI_LINE_MASK   0x000000FFu

/* ERR_COUNT */
#define CML_ERR_COUNT_CE_SHIFT      0u
#define CML_ERR_COUNT_CE_MASK       0x0000FFFFu
#define CML_ERR_COUNT_UE_SHIFT      16u
#define CML_ERR_COUNT_UE_MASK       0xFFFF0000u

/* HASH_MASK_LO AND HASH_MASK_HI */
#define CML_HASH_MASK_LO_MASK       0xFFFFFFFFu
#define CML_HASH_MASK_HI_MASK       0x00000003u
#define CML_HASH_MASK_LO_RESET(n)   ((1u << (11u + (unsigned)(n))) | (1u << (19u + (unsigned)(n))))
#define CML_HASH_MASK_HI_RESET(n)   0u

/* ERROR KINDS */
#define CML_ERR_NONE                0u
#define CML_ERR_TAG_CE              1u
#define CML_ERR_TAG_UE              2u
#define CML_ERR_DATA_CE             3u
#define CML_ERR_DATA_UE             4u
#define CML_ERR_FILL_RESP           5u
#define CML_ERR_FILL_POISON         6u
#define CML_ERR_WB_CE               7u
#define CML_ERR_WB_UE               8u
#define CML_ERR_WB_RESP             9u

#endif
