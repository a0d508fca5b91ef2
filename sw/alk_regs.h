#ifndef ALK_REGS_H
#define ALK_REGS_H

#include <stdint.h>

/* global */
#define ALK_ID                      0x0000u
#define ALK_ID_VALUE                0x414C4B54u
#define ALK_VERSION                 0x0004u
#define ALK_VERSION_PORTS_SHIFT     0u
#define ALK_VERSION_PORTS_MASK      0x000000FFu
#define ALK_VERSION_CLASSES_SHIFT   8u
#define ALK_VERSION_CLASSES_MASK    0x0000FF00u
#define ALK_VERSION_VERSION_SHIFT   16u
#define ALK_VERSION_VERSION_MASK    0xFFFF0000u
#define ALK_CTRL                    0x0008u
#define ALK_CTRL_AGE_EN             0x00000001u
#define ALK_CTRL_PAUSE_MODE         0x00000002u
#define ALK_SCRATCH                 0x000Cu
#define ALK_AGE_PERIOD              0x0010u
#define ALK_MGMT_MASK               0x0014u
#define ALK_MGMT_MASK_MASK          0x0000FFFFu
#define ALK_LOSSLESS_MASK           0x0018u
#define ALK_LOSSLESS_MASK_MASK      0x000000FFu
#define ALK_IBUF_SHARED             0x001Cu
#define ALK_IBUF_DE_LIMIT_SHIFT     0u
#define ALK_IBUF_DE_LIMIT_MASK      0x000007FFu
#define ALK_IBUF_VOQ_ALPHA_SHIFT    16u
#define ALK_IBUF_VOQ_ALPHA_MASK     0x000F0000u
#define ALK_COUNTER_CTRL            0x0038u
#define ALK_COUNTER_CTRL_CLEAR      0x00000001u

/* interrupts */
#define ALK_IRQ_STATUS              0x0020u
#define ALK_IRQ_ENABLE              0x0024u
#define ALK_IRQ_TS_PENDING          0x00000001u
#define ALK_IRQ_TS_OVERFLOW         0x00000002u
#define ALK_IRQ_TBL_DONE            0x00000004u
#define ALK_IRQ_TBL_REFUSED         0x00000008u
#define ALK_IRQ_COMMIT_DONE         0x00000010u
#define ALK_IRQ_COMMIT_REFUSED      0x00000020u
#define ALK_IRQ_CHANGE_ERROR        0x00000040u
#define ALK_IRQ_STEP_APPLIED        0x00000080u
#define ALK_IRQ_STEP_REFUSED        0x00000100u
#define ALK_IRQ_REPLICA_UNLOCKED    0x00000200u
#define ALK_IRQ_STREAM_BLOCKED      0x00000400u
#define ALK_IRQ_LEARN_DROPPED       0x00000800u
#define ALK_IRQ_PPS                 0x00001000u
#define ALK_IRQ_PFC_FORCED          0x00002000u
#define ALK_TS_PENDING              0x0028u
#define ALK_TS_PENDING_EN           0x002Cu
#define ALK_TS_OVERFLOW             0x0030u
#define ALK_TS_OVERFLOW_EN          0x0034u

/* time */
#define ALK_TIME_INCR_FRAC          0x0040u
#define ALK_TIME_INCR_NS            0x0044u
#define ALK_TIME_INCR_NS_MASK       0x000000FFu
#define ALK_TIME_SET_FRAC           0x0048u
#define ALK_TIME_SET_NS             0x004Cu
#define ALK_TIME_SET_SEC_LO         0x0050u
#define ALK_TIME_SET_SEC_HI         0x0054u
#define ALK_TIME_SEC_HI_MASK        0x0000FFFFu
#define ALK_TIME_CTRL               0x0058u
#define ALK_TIME_CTRL_SET           0x00000001u
#define ALK_TIME_NOW_NS             0x0060u
#define ALK_TIME_NOW_SEC_LO         0x0064u
#define ALK_TIME_NOW_SEC_HI         0x0068u
#define ALK_TIME_NOW_FRAC           0x006Cu

/* time stamp fifos, slot = 2 * port + direction */
#define ALK_TS_NS                   0x0070u
#define ALK_TS_SEC_LO               0x0074u
#define ALK_TS_SEC_HI               0x0078u
#define ALK_TS_DIR_RX               0u
#define ALK_TS_DIR_TX               1u
#define ALK_TS_POP(port, dir)       (0x0080u + 8u * (uint32_t)(port) + 4u * (uint32_t)(dir))
#define ALK_TS_POP_SEQID_SHIFT      0u
#define ALK_TS_POP_SEQID_MASK       0x0000FFFFu
#define ALK_TS_POP_MSGTYPE_SHIFT    24u
#define ALK_TS_POP_MSGTYPE_MASK     0x0F000000u
#define ALK_TS_POP_VALID            0x80000000u

/* ports */
#define ALK_PORT_BASE(port)         (0x0100u + 0x20u * (uint32_t)(port))
#define ALK_PORT_VLAN(port)         (ALK_PORT_BASE(port) + 0x00u)
#define ALK_PORT_VLAN_VID_SHIFT     0u
#define ALK_PORT_VLAN_VID_MASK      0x00000FFFu
#define ALK_PORT_VLAN_PCP_SHIFT     12u
#define ALK_PORT_VLAN_PCP_MASK      0x00007000u
#define ALK_PORT_MAX_LEN(port)      (ALK_PORT_BASE(port) + 0x04u)
#define ALK_PORT_MAX_LEN_MASK       0x000007FFu
#define ALK_PORT_PCP_MAP(port)      (ALK_PORT_BASE(port) + 0x08u)
#define ALK_PORT_PCP_MAP_SHIFT(pcp) (3u * (uint32_t)(pcp))
#define ALK_PORT_PCP_MAP_MASK(pcp)  (0x7u << ALK_PORT_PCP_MAP_SHIFT(pcp))
#define ALK_PORT_MAC_CFG(port)      (ALK_PORT_BASE(port) + 0x0Cu)
#define ALK_MAC_CFG_PREEMPT_EN      0x00000001u
#define ALK_MAC_CFG_PREEMPT_SHIFT   1u
#define ALK_MAC_CFG_PREEMPT_MASK    0x000001FEu
#define ALK_MAC_CFG_TX_EN           0x00000200u
#define ALK_PORT_STATUS(port)       (ALK_PORT_BASE(port) + 0x10u)
#define ALK_PORT_STATUS_CFG_BUSY    0x00000001u
#define ALK_PORT_STATUS_IN_RESET    0x00000002u

/* classes */
#define ALK_CLASS_CELLS(cls)        (0x0300u + 0x10u * (uint32_t)(cls))
#define ALK_CLASS_CELL_PFC(cls)     (0x0304u + 0x10u * (uint32_t)(cls))
#define ALK_CLASS_DESCS(cls)        (0x0308u + 0x10u * (uint32_t)(cls))
#define ALK_CLASS_DESC_PFC(cls)     (0x030Cu + 0x10u * (uint32_t)(cls))
#define ALK_CLASS_CELL_LO_MASK      0x000007FFu
#define ALK_CLASS_CELL_HI_SHIFT     16u
#define ALK_CLASS_CELL_HI_MASK      0x07FF0000u
#define ALK_CLASS_DESC_LO_MASK      0x00000FFFu
#define ALK_CLASS_DESC_HI_SHIFT     16u
#define ALK_CLASS_DESC_HI_MASK      0x0FFF0000u
#define ALK_OBUF_MIN(cls)           (0x0380u + 4u * (uint32_t)(cls))
#define ALK_OBUF_MIN_MASK           0x000003FFu

/* table access */
#define ALK_TBL_DATA(word)          (0x0400u + 4u * (uint32_t)(word))
#define ALK_TBL_INDEX               0x0410u
#define ALK_TBL_CMD                 0x0414u
#define ALK_TBL_CMD_TABLE_SHIFT     0u
#define ALK_TBL_CMD_TABLE_MASK      0x0000000Fu
#define ALK_TBL_CMD_OP_SHIFT        4u
#define ALK_TBL_CMD_OP_MASK         0x00000070u
#define ALK_TBL_MAC                 0u
#define ALK_TBL_VLAN                1u
#define ALK_TBL_STREAM_ID           2u
#define ALK_TBL_FILTER              3u
#define ALK_TBL_SGATE               4u
#define ALK_TBL_METER               5u
#define ALK_TBL_RESV                6u
#define ALK_TBL_GCL                 7u
#define ALK_TBL_SGATE_PARAM         8u
#define ALK_TBL_OP_READ             0u
#define ALK_TBL_OP_WRITE            1u
#define ALK_TBL_OP_LOOKUP           2u
#define ALK_TBL_OP_INSERT           3u
#define ALK_TBL_OP_DELETE           4u
#define ALK_TBL_STATUS              0x0418u
#define ALK_TBL_STATUS_BUSY         0x00000001u
#define ALK_TBL_STATUS_DONE         0x00000002u
#define ALK_TBL_STATUS_CODE_SHIFT   2u
#define ALK_TBL_STATUS_CODE_MASK    0x0000000Cu
#define ALK_TBL_STATUS_REFUSED_CMD  0x00000010u
#define ALK_TBL_STATUS_TIMEOUT      0x00000020u
#define ALK_TBL_STATUS_SHADOW_REFUSED 0x00000040u
#define ALK_TBL_STATUS_RESULT_SHIFT 16u
#define ALK_TBL_STATUS_RESULT_MASK  0xFFFF0000u
#define ALK_TBL_CODE_OK             0u
#define ALK_TBL_CODE_NOTFOUND       1u
#define ALK_TBL_CODE_FULL           2u
#define ALK_TBL_CODE_REFUSED        3u

/* schedule control */
#define ALK_COMMIT_MASK             0x0500u
#define ALK_COMMIT_MASK_RESV        0x00000001u
#define ALK_COMMIT_MASK_SGATE       0x00000002u
#define ALK_COMMIT_MASK_GCL(port)   (0x00010000u << (uint32_t)(port))
#define ALK_COMMIT_CTRL             0x0504u
#define ALK_COMMIT_CTRL_COMMIT      0x00000001u
#define ALK_COMMIT_STATUS           0x0508u
#define ALK_COMMIT_STATUS_PENDING   0x00000001u
#define ALK_COMMIT_STATUS_REFUSED   0x00000002u
#define ALK_COMMIT_STATUS_CHANGE_ERROR 0x00000004u
#define ALK_COMMIT_STATUS_LEAD      0x00000008u
#define ALK_COMMIT_TIME_LO          0x050Cu
#define ALK_COMMIT_TIME_HI          0x0510u
#define ALK_STEP_OFFSET_LO          0x0520u
#define ALK_STEP_OFFSET_HI          0x0524u
#define ALK_STEP_CTRL               0x0528u
#define ALK_STEP_CTRL_STEP          0x00000001u
#define ALK_STEP_STATUS             0x052Cu
#define ALK_STEP_STATUS_PENDING     0x00000001u
#define ALK_STEP_STATUS_EPOCH_SHIFT 4u
#define ALK_STEP_STATUS_EPOCH_MASK  0x000000F0u
#define ALK_STEP_STATUS_REFUSED     0x00000100u
#define ALK_STEP_STATUS_SET_REFUSED 0x00000200u
#define ALK_STEP_TIME_LO            0x0530u
#define ALK_STEP_TIME_HI            0x0534u
#define ALK_SCHED_TIME_LO           0x0540u
#define ALK_SCHED_TIME_HI           0x0544u
#define ALK_REPLICA_UNLOCK          0x0548u
#define ALK_REPLICA_UNLOCK_EN       0x054Cu
#define ALK_REPLICA_LOCKED          0x0550u

/* schedule blocks, s = 0 reservation table, 1 stream gates, 2 + port gate control list */
#define ALK_SCH_RESV                0u
#define ALK_SCH_SGATE               1u
#define ALK_SCH_GCL(port)           (2u + (uint32_t)(port))
#define ALK_SCH_BASE(s)             (0x4000u + 0x40u * (uint32_t)(s))
#define ALK_SCH_ADMIN_BASE_LO(s)    (ALK_SCH_BASE(s) + 0x00u)
#define ALK_SCH_ADMIN_BASE_HI(s)    (ALK_SCH_BASE(s) + 0x04u)
#define ALK_SCH_ADMIN_CYCLE(s)      (ALK_SCH_BASE(s) + 0x08u)
#define ALK_SCH_ADMIN_CYCLE_EXT(s)  (ALK_SCH_BASE(s) + 0x0Cu)
#define ALK_SCH_ADMIN_LEN(s)        (ALK_SCH_BASE(s) + 0x10u)
#define ALK_SCH_ADMIN_LEN_MASK      0x000007FFu
#define ALK_SCH_ADMIN_CTRL(s)       (ALK_SCH_BASE(s) + 0x14u)
#define ALK_SCH_CTRL_GATES_MASK     0x000000FFu
#define ALK_SCH_CTRL_ENABLE         0x00000100u
#define ALK_SCH_OPER_BASE_LO(s)     (ALK_SCH_BASE(s) + 0x20u)
#define ALK_SCH_OPER_BASE_HI(s)     (ALK_SCH_BASE(s) + 0x24u)
#define ALK_SCH_OPER_CYCLE(s)       (ALK_SCH_BASE(s) + 0x28u)
#define ALK_SCH_OPER_CYCLE_EXT(s)   (ALK_SCH_BASE(s) + 0x2Cu)
#define ALK_SCH_OPER_LEN(s)         (ALK_SCH_BASE(s) + 0x30u)
#define ALK_SCH_CHANGE_TIME_LO(s)   (ALK_SCH_BASE(s) + 0x34u)
#define ALK_SCH_CHANGE_TIME_HI(s)   (ALK_SCH_BASE(s) + 0x38u)
#define ALK_SCH_STATUS(s)           (ALK_SCH_BASE(s) + 0x3Cu)
#define ALK_SCH_STATUS_PENDING      0x00000001u
#define ALK_SCH_STATUS_OPERATIONAL  0x00000002u

/* transmission selection, twelve words per port */
#define ALK_TSEL_BASE(port)         (0x4800u + 0x40u * (uint32_t)(port))
#define ALK_TSEL_WORD(port, word)   (ALK_TSEL_BASE(port) + 4u * (uint32_t)(word))
#define ALK_TSEL_WORDS              12u
#define ALK_TSEL_STATUS(port)       (ALK_TSEL_BASE(port) + 0x30u)

/* counters: per-port windows of low words, the fdb counters and the window onto every counter */
#define ALK_CNT_BASE(port)          (0x1000u + 0x80u * (uint32_t)(port))
#define ALK_CNT_RX_FRAMES(port)     (ALK_CNT_BASE(port) + 0x00u)
#define ALK_CNT_TX_FRAMES(port)     (ALK_CNT_BASE(port) + 0x04u)
#define ALK_CNT_IBUF_DROPS(port)    (ALK_CNT_BASE(port) + 0x08u)
#define ALK_CNT_OBUF_DISCARDS(port) (ALK_CNT_BASE(port) + 0x0Cu)
#define ALK_CNT_RX_OCTETS(port)     (ALK_CNT_BASE(port) + 0x10u)
#define ALK_CNT_TX_OCTETS(port)     (ALK_CNT_BASE(port) + 0x14u)
#define ALK_CNT_DROP_FRAMES(port)   (ALK_CNT_BASE(port) + 0x18u)
#define ALK_CNT_DROP_OCTETS(port)   (ALK_CNT_BASE(port) + 0x1Cu)
#define ALK_CNT_PFC(port)           (ALK_CNT_BASE(port) + 0x20u)
#define ALK_CNT_PAUSE(port)         (ALK_CNT_BASE(port) + 0x24u)
#define ALK_CNT_PFC_FORCED(port)    (ALK_CNT_BASE(port) + 0x28u)
#define ALK_CNT_DROP(port, reason)  (ALK_CNT_BASE(port) + 0x40u + 4u * (uint32_t)(reason))
#define ALK_CNT_LEARN               0x1800u
#define ALK_CNT_LEARN_DROPS         0x1804u
#define ALK_CNT_AGE                 0x1808u
#define ALK_CNT_SEL                 0x2000u
#define ALK_CNT_SEL_INDEX_MASK      0x000003FFu
#define ALK_CNT_SEL_COUNTER_SHIFT   16u
#define ALK_CNT_SEL_COUNTER_MASK    0x001F0000u
#define ALK_CNT_SEL_GROUP_SHIFT     24u
#define ALK_CNT_SEL_GROUP_MASK      0x07000000u
#define ALK_CNT_SEL_VALUE(group, index, counter) \
  (((uint32_t)(group) << ALK_CNT_SEL_GROUP_SHIFT) | ((uint32_t)(counter) << ALK_CNT_SEL_COUNTER_SHIFT) | \
   (uint32_t)(index))
#define ALK_CNT_LO                  0x2004u
#define ALK_CNT_HI                  0x2008u
#define ALK_CNT_STATUS              0x200Cu
#define ALK_CNT_STATUS_CLEARING     0x00000001u

/* counter groups and their counters */
#define ALK_CNT_GROUP_PORT          0u
#define ALK_CNT_GROUP_CLASS         1u
#define ALK_CNT_GROUP_STREAM        2u
#define ALK_CNT_GROUP_METER         3u
#define ALK_CNT_PORT_DROP(reason)   (16u + (uint32_t)(reason))
#define ALK_CNT_CLASS_INDEX(port, cls) (8u * (uint32_t)(port) + (uint32_t)(cls))
#define ALK_CNT_CLASS_TX            0u
#define ALK_CNT_CLASS_IBUF_DROPS    1u
#define ALK_CNT_CLASS_OBUF_DISCARDS 2u
#define ALK_CNT_CLASS_GATE_HOLDS    3u
#define ALK_CNT_STREAM_MATCHING     0u
#define ALK_CNT_STREAM_PASSING      1u
#define ALK_CNT_STREAM_NOT_PASSING  2u
#define ALK_CNT_STREAM_PASSING_SDU  3u
#define ALK_CNT_STREAM_NOT_PASSING_SDU 4u
#define ALK_CNT_STREAM_RED          5u
#define ALK_CNT_METER_GREEN         0u
#define ALK_CNT_METER_YELLOW        1u
#define ALK_CNT_METER_RED           2u

/* drop reasons */
#define ALK_DROP_RX_ERR             1u
#define ALK_DROP_RUNT               2u
#define ALK_DROP_TOO_LONG           3u
#define ALK_DROP_VLAN_UNK           4u
#define ALK_DROP_NOT_MEMBER         5u
#define ALK_DROP_EMPTY_MASK         6u
#define ALK_DROP_SDU                7u
#define ALK_DROP_BLOCKED            8u
#define ALK_DROP_GATE               9u
#define ALK_DROP_RED                10u

#endif
