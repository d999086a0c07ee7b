/* Rottnest-NVMe register map */
#ifndef RNV_REGS_H
#define RNV_REGS_H

/* Host BAR0 offsets */
#define RNV_BAR0_CAP_LO          0x0000u
#define RNV_BAR0_CAP_HI          0x0004u
#define RNV_BAR0_VS              0x0008u
#define RNV_BAR0_INTMS           0x000Cu
#define RNV_BAR0_INTMC           0x0010u
#define RNV_BAR0_CC              0x0014u
#define RNV_BAR0_CSTS            0x001Cu
#define RNV_BAR0_AQA             0x0024u
#define RNV_BAR0_ASQ_LO          0x0028u
#define RNV_BAR0_ASQ_HI          0x002Cu
#define RNV_BAR0_ACQ_LO          0x0030u
#define RNV_BAR0_ACQ_HI          0x0034u
#define RNV_BAR0_SQ_TDBL(y)      (0x1000u + 8u * (unsigned)(y))
#define RNV_BAR0_CQ_HDBL(y)      (0x1004u + 8u * (unsigned)(y))
#define RNV_BAR0_MSIX_ENTRY(v)   (0x2000u + 16u * (unsigned)(v))
#define RNV_BAR0_PBA             0x3000u

/* MSI-X table entry dwords */
#define RNV_MSIX_ADDR_LO         0x0u
#define RNV_MSIX_ADDR_HI         0x4u
#define RNV_MSIX_DATA            0x8u
#define RNV_MSIX_CTRL            0xCu
#define RNV_MSIX_CTRL_MASK       0x1u
#define RNV_NUM_VECTORS          33u

/* Fixed values */
#define RNV_CAP_LO_VALUE         0x140103FFu
#define RNV_CAP_HI_VALUE         0x00000020u
#define RNV_VS_VALUE             0x00010400u
#define RNV_NUM_QUEUES           33u
#define RNV_QUEUE_SIZE_MAX       1024u

/* CAP fields, in the 64-bit value */
#define RNV_CAP_MQES_SHIFT       0
#define RNV_CAP_MQES_MASK        0xFFFFull
#define RNV_CAP_CQR_SHIFT        16
#define RNV_CAP_CQR_MASK         0x1ull
#define RNV_CAP_AMS_SHIFT        17
#define RNV_CAP_AMS_MASK         0x3ull
#define RNV_CAP_TO_SHIFT         24
#define RNV_CAP_TO_MASK          0xFFull
#define RNV_CAP_DSTRD_SHIFT      32
#define RNV_CAP_DSTRD_MASK       0xFull
#define RNV_CAP_NSSRS_SHIFT      36
#define RNV_CAP_NSSRS_MASK       0x1ull
#define RNV_CAP_CSS_SHIFT        37
#define RNV_CAP_CSS_MASK         0xFFull
#define RNV_CAP_BPS_SHIFT        45
#define RNV_CAP_BPS_MASK         0x1ull
#define RNV_CAP_MPSMIN_SHIFT     48
#define RNV_CAP_MPSMIN_MASK      0xFull
#define RNV_CAP_MPSMAX_SHIFT     52
#define RNV_CAP_MPSMAX_MASK      0xFull

/* CC fields */
#define RNV_CC_EN_SHIFT          0
#define RNV_CC_EN_MASK           0x1u
#define RNV_CC_CSS_SHIFT         4
#define RNV_CC_CSS_MASK          0x7u
#define RNV_CC_MPS_SHIFT         7
#define RNV_CC_MPS_MASK          0xFu
#define RNV_CC_AMS_SHIFT         11
#define RNV_CC_AMS_MASK          0x7u
#define RNV_CC_SHN_SHIFT         14
#define RNV_CC_SHN_MASK          0x3u
#define RNV_CC_IOSQES_SHIFT      16
#define RNV_CC_IOSQES_MASK       0xFu
#define RNV_CC_IOCQES_SHIFT      20
#define RNV_CC_IOCQES_MASK       0xFu
#define RNV_CC_SHN_NORMAL        0x1u
#define RNV_CC_SHN_ABRUPT        0x2u
#define RNV_CC_IOSQES_REQUIRED   6u
#define RNV_CC_IOCQES_REQUIRED   4u

/* CSTS fields */
#define RNV_CSTS_RDY_SHIFT       0
#define RNV_CSTS_RDY_MASK        0x1u
#define RNV_CSTS_CFS_SHIFT       1
#define RNV_CSTS_CFS_MASK        0x1u
#define RNV_CSTS_SHST_SHIFT      2
#define RNV_CSTS_SHST_MASK       0x3u
#define RNV_SHST_NORMAL          0x0u
#define RNV_SHST_ACTIVE          0x1u
#define RNV_SHST_COMPLETE        0x2u

/* AQA fields, zero-based sizes */
#define RNV_AQA_ASQS_SHIFT       0
#define RNV_AQA_ASQS_MASK        0xFFFu
#define RNV_AQA_ACQS_SHIFT       16
#define RNV_AQA_ACQS_MASK        0xFFFu

/* Doorbell value field */
#define RNV_DB_VALUE_MASK        0xFFFFu

/* Firmware register offsets */
#define RNV_FW_CTRL              0x000u
#define RNV_FW_STATUS            0x004u
#define RNV_FW_IRQ_STATUS        0x008u
#define RNV_FW_IRQ_ENABLE        0x00Cu
#define RNV_FW_NS_CFG            0x010u
#define RNV_FW_NN                0x014u
#define RNV_FW_ARB_CFG           0x018u
#define RNV_FW_COAL_CFG          0x01Cu
#define RNV_FW_TICK_DIV          0x020u
#define RNV_FW_COAL_DIS0         0x024u
#define RNV_FW_COAL_DIS1         0x028u
#define RNV_FW_BUSY_TAGS         0x02Cu
#define RNV_FW_MBX_HEAD          0x040u
#define RNV_FW_MBX_POP           0x044u
#define RNV_FW_CMD_SEL           0x048u
#define RNV_FW_CMD_DW(k)         (0x080u + 4u * (unsigned)(k))
#define RNV_FW_POST_TAG          0x100u
#define RNV_FW_POST_STATUS       0x104u
#define RNV_FW_POST_DW0          0x108u
#define RNV_FW_POST_GO           0x10Cu
#define RNV_FW_POST_RESULT       0x110u
#define RNV_FW_QOP_BASE_LO       0x140u
#define RNV_FW_QOP_BASE_HI       0x144u
#define RNV_FW_QOP_ARG           0x148u
#define RNV_FW_QOP_CMD           0x14Cu
#define RNV_FW_QOP_RESULT        0x150u
#define RNV_FW_EVT_HEAD          0x180u
#define RNV_FW_EVT_POP           0x184u

/* FW_CTRL bits, write 1 */
#define RNV_FW_CTRL_ENABLE_ACK      0x1u
#define RNV_FW_CTRL_SHUTDOWN_DONE   0x2u
#define RNV_FW_CTRL_RESET_ACK       0x4u

/* FW_STATUS fields */
#define RNV_FW_STATUS_EN_SHIFT      0
#define RNV_FW_STATUS_EN_MASK       0x1u
#define RNV_FW_STATUS_RDY_SHIFT     1
#define RNV_FW_STATUS_RDY_MASK      0x1u
#define RNV_FW_STATUS_CFS_SHIFT     2
#define RNV_FW_STATUS_CFS_MASK      0x1u
#define RNV_FW_STATUS_SHST_SHIFT    3
#define RNV_FW_STATUS_SHST_MASK     0x3u
#define RNV_FW_STATUS_STATE_SHIFT   8
#define RNV_FW_STATUS_STATE_MASK    0x7u

/* Controller states in FW_STATUS.state */
#define RNV_STATE_DISABLED       0u
#define RNV_STATE_ENABLING       1u
#define RNV_STATE_READY          2u
#define RNV_STATE_RESET          3u

/* FW_IRQ_STATUS and FW_IRQ_ENABLE bits */
#define RNV_FW_IRQ_MAILBOX       0x1u
#define RNV_FW_IRQ_EVENT         0x2u

/* Configuration fields and reset values */
#define RNV_NS_CFG_LBADS_SHIFT   0
#define RNV_NS_CFG_LBADS_MASK    0xFu
#define RNV_NS_CFG_LBADS_MIN     9u
#define RNV_NS_CFG_LBADS_MAX     12u
#define RNV_NS_CFG_RESET         9u
#define RNV_NN_RESET             1u
#define RNV_ARB_CFG_AB_SHIFT     0
#define RNV_ARB_CFG_AB_MASK      0x7u
#define RNV_ARB_CFG_AB_NO_LIMIT  7u
#define RNV_COAL_CFG_THR_SHIFT   0
#define RNV_COAL_CFG_THR_MASK    0xFFu
#define RNV_COAL_CFG_TIME_SHIFT  8
#define RNV_COAL_CFG_TIME_MASK   0xFFu
#define RNV_TICK_DIV_MASK        0xFFFFu
#define RNV_TICK_DIV_RESET       33299u
#define RNV_COAL_DIS1_MASK       0x1u

/* MBX_HEAD fields */
#define RNV_MBX_HEAD_VALID       0x80000000u
#define RNV_MBX_HEAD_SQID_SHIFT  16
#define RNV_MBX_HEAD_SQID_MASK   0x3Fu
#define RNV_MBX_HEAD_TAG_SHIFT   0
#define RNV_MBX_HEAD_TAG_MASK    0x7Fu

/* CMD_SEL, POST_TAG, POST_STATUS and POST_RESULT fields */
#define RNV_TAG_MASK             0x7Fu
#define RNV_POST_TAG_DEFERRED    0x100u
#define RNV_POST_STATUS_MASK     0x7FFFu
#define RNV_POST_RESULT_BUSY     0x1u
#define RNV_POST_RESULT_CQ_FULL  0x2u

/* QOP_ARG fields */
#define RNV_QOP_ARG_SIZE_SHIFT   0
#define RNV_QOP_ARG_SIZE_MASK    0xFFFFu
#define RNV_QOP_ARG_ID_SHIFT     16
#define RNV_QOP_ARG_ID_MASK      0x3Fu
#define RNV_QOP_ARG_IEN          0x01000000u

/* QOP_CMD fields and opcodes */
#define RNV_QOP_CMD_OP_SHIFT     0
#define RNV_QOP_CMD_OP_MASK      0x7u
#define RNV_QOP_CMD_QID_SHIFT    8
#define RNV_QOP_CMD_QID_MASK     0x3Fu
#define RNV_QOP_CREATE_SQ        1u
#define RNV_QOP_CREATE_CQ        2u
#define RNV_QOP_DELETE_SQ        3u
#define RNV_QOP_DELETE_CQ        4u
#define RNV_QOP_DEFER            5u

/* QOP_RESULT fields and result codes */
#define RNV_QOP_RESULT_BUSY      0x80000000u
#define RNV_QOP_RESULT_MASK      0xFu
#define RNV_QRES_OK              0u
#define RNV_QRES_NO_QUEUE        1u
#define RNV_QRES_Q_EXISTS        5u
#define RNV_QRES_BAD_QID         6u
#define RNV_QRES_BAD_SIZE        7u
#define RNV_QRES_NO_CQ           8u
#define RNV_QRES_CQ_IN_USE       9u
#define RNV_QRES_NOT_OUT         10u

/* EVT_HEAD fields */
#define RNV_EVT_VALID            0x80000000u
#define RNV_EVT_OVERFLOW         0x40000000u
#define RNV_EVT_CQ               0x10000000u
#define RNV_EVT_TYPE_SHIFT       24
#define RNV_EVT_TYPE_MASK        0xFu
#define RNV_EVT_REASON_SHIFT     22
#define RNV_EVT_REASON_MASK      0x3u
#define RNV_EVT_QID_SHIFT        16
#define RNV_EVT_QID_MASK         0x3Fu
#define RNV_EVT_VALUE_SHIFT      0
#define RNV_EVT_VALUE_MASK       0xFFFFu

/* Event types */
#define RNV_EVT_BAD_DOORBELL     1u
#define RNV_EVT_SQ_DELETED       2u
#define RNV_EVT_ENABLE           3u
#define RNV_EVT_SHUTDOWN         4u
#define RNV_EVT_CTRL_RESET       5u
#define RNV_EVT_FATAL            6u
#define RNV_EVT_FTL_PROTOCOL     7u

/* BAD_DOORBELL reasons */
#define RNV_DB_NO_QUEUE          0u
#define RNV_DB_RANGE             1u
#define RNV_DB_SQ_PASS           2u
#define RNV_DB_CQ_PASS           3u

/* FATAL values */
#define RNV_FATAL_FETCH_READ     0u
#define RNV_FATAL_CQ_WRITE       1u
#define RNV_FATAL_MSIX_WRITE     2u
#define RNV_FATAL_CC_CHECK       3u

#endif /* RNV_REGS_H */
