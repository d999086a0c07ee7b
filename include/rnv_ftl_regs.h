/* Rottnest FTL register map */
#ifndef RNV_FTL_REGS_H
#define RNV_FTL_REGS_H

/* Register offsets */
#define RNV_FTL_CTRL                0x000u
#define RNV_FTL_STATUS              0x004u
#define RNV_FTL_IRQ_STATUS          0x008u
#define RNV_FTL_IRQ_ENABLE          0x00Cu
#define RNV_FTL_NS_CFG              0x010u
#define RNV_FTL_CAPACITY            0x014u
#define RNV_FTL_GEOMETRY            0x018u
#define RNV_FTL_GC_WM0              0x01Cu
#define RNV_FTL_GC_WM1              0x020u
#define RNV_FTL_GC_CFG              0x024u
#define RNV_FTL_IDLE_TIME           0x028u
#define RNV_FTL_DIR_BASE_LO         0x030u
#define RNV_FTL_DIR_BASE_HI         0x034u
#define RNV_FTL_FTAB_BASE_LO        0x038u
#define RNV_FTL_FTAB_BASE_HI        0x03Cu
#define RNV_FTL_FRAME_BASE_LO       0x040u
#define RNV_FTL_FRAME_BASE_HI       0x044u
#define RNV_FTL_FRAMES              0x048u
#define RNV_FTL_SEQ_LO              0x050u
#define RNV_FTL_SEQ_HI              0x054u
#define RNV_FTL_SB_SEL              0x060u
#define RNV_FTL_SB_ENTRY_LO         0x064u
#define RNV_FTL_SB_ENTRY_HI         0x068u
#define RNV_FTL_FREE_PUSH           0x06Cu
#define RNV_FTL_FREE_COUNT          0x070u
#define RNV_FTL_ROP_LPN             0x080u
#define RNV_FTL_ROP_COUNT           0x084u
#define RNV_FTL_ROP_CMD             0x088u
#define RNV_FTL_ROP_STATUS          0x08Cu
#define RNV_FTL_ROP_SEQ             0x090u
#define RNV_FTL_GCOP_ADDR_LO        0x0A0u
#define RNV_FTL_GCOP_ADDR_HI        0x0A4u
#define RNV_FTL_GCOP_TARGET         0x0A8u
#define RNV_FTL_GCOP_UNITS          0x0ACu
#define RNV_FTL_GCOP_NAME           0x0B0u
#define RNV_FTL_GCOP_CMD            0x0B4u
#define RNV_FTL_GCOP_STATUS         0x0B8u
#define RNV_FTL_GCOP_META(k)        (0x0BCu + 4u * (unsigned)(k))
#define RNV_FTL_FLUSH_ALL           0x0C8u
#define RNV_FTL_CNT_HOST_READ_LO    0x100u
#define RNV_FTL_CNT_HOST_READ_HI    0x104u
#define RNV_FTL_CNT_HOST_WRITE_LO   0x108u
#define RNV_FTL_CNT_HOST_WRITE_HI   0x10Cu
#define RNV_FTL_CNT_GC_UNITS_LO     0x110u
#define RNV_FTL_CNT_GC_UNITS_HI     0x114u
#define RNV_FTL_CNT_MAP_UNITS_LO    0x118u
#define RNV_FTL_CNT_MAP_UNITS_HI    0x11Cu
#define RNV_FTL_CNT_ERASES          0x120u
#define RNV_FTL_CNT_PROG_FAILS      0x124u
#define RNV_FTL_CNT_ERASE_FAILS     0x128u
#define RNV_FTL_CNT_UNCORR          0x12Cu
#define RNV_FTL_EVT_HEAD            0x180u
#define RNV_FTL_EVT_VALUE           0x184u
#define RNV_FTL_EVT_POP             0x188u

/* FTL_CTRL bits */
#define RNV_FTL_CTRL_ENABLE         0x1u
#define RNV_FTL_CTRL_PAUSE          0x2u

/* FTL_STATUS bits */
#define RNV_FTL_STATUS_ENABLED      0x01u
#define RNV_FTL_STATUS_PAUSED       0x02u
#define RNV_FTL_STATUS_IDLE         0x04u
#define RNV_FTL_STATUS_FATAL        0x08u
#define RNV_FTL_STATUS_READ_ONLY    0x10u
#define RNV_FTL_STATUS_GC_ACTIVE    0x20u
#define RNV_FTL_STATUS_FLUSH_BUSY   0x40u

/* IRQ_STATUS and IRQ_ENABLE bits; EVENT and FATAL are levels */
#define RNV_FTL_IRQ_EVENT           0x01u
#define RNV_FTL_IRQ_ROP_DONE        0x02u
#define RNV_FTL_IRQ_GCOP_DONE       0x04u
#define RNV_FTL_IRQ_FLUSH_DONE      0x08u
#define RNV_FTL_IRQ_FATAL           0x10u

/* Configuration fields and reset values */
#define RNV_FTL_NS_CFG_LBADS_SHIFT  0
#define RNV_FTL_NS_CFG_LBADS_MASK   0xFu
#define RNV_FTL_NS_CFG_LBADS_MIN    9u
#define RNV_FTL_NS_CFG_LBADS_MAX    12u
#define RNV_FTL_NS_CFG_RESET        9u
#define RNV_FTL_CAPACITY_MASK       0x1FFFFFFFu
#define RNV_FTL_GEOM_LAST_PAGE_SHIFT 0
#define RNV_FTL_GEOM_LAST_PAGE_MASK 0xFFFu
#define RNV_FTL_GEOM_DIE_MASK_SHIFT 16
#define RNV_FTL_GEOM_DIE_MASK_MASK  0xFFFFu
#define RNV_FTL_WM_LOW_SHIFT        0
#define RNV_FTL_WM_HIGH_SHIFT       16
#define RNV_FTL_WM_MASK             0x7FFu
#define RNV_FTL_GC_CFG_SHIFT_MASK   0x1Fu
#define RNV_FTL_IDLE_TIME_MASK      0xFFFFu
#define RNV_FTL_IDLE_TIME_UNIT      256u
#define RNV_FTL_BASE_LO_MASK        0xFFFFF000u
#define RNV_FTL_FRAMES_MASK         0x1FFFu
#define RNV_FTL_FRAMES_MAX          4096u
#define RNV_FTL_FRAMES_RESET        1u
#define RNV_FTL_SEQ_HI_MASK         0xFFFFu

/* SB_SEL and SB_ENTRY fields */
#define RNV_FTL_SB_MASK             0x3FFu
#define RNV_FTL_NUM_SUPERBLOCKS     1024u
#define RNV_FTL_SBE_VPC_SHIFT       0
#define RNV_FTL_SBE_VPC_MASK        0x7FFFFu
#define RNV_FTL_SBE_STATE_SHIFT     20
#define RNV_FTL_SBE_STATE_MASK      0x7u
#define RNV_FTL_SBE_MAP             0x00800000u
#define RNV_FTL_SBE_ERASES_SHIFT    0
#define RNV_FTL_SBE_ERASES_MASK     0xFFFFu
#define RNV_FTL_SBE_DIES_SHIFT      16
#define RNV_FTL_SBE_DIES_MASK       0xFFFFu
#define RNV_FTL_FREE_COUNT_MASK     0x7FFu

/* Superblock states */
#define RNV_FTL_SB_FREE             0u
#define RNV_FTL_SB_OPEN             1u
#define RNV_FTL_SB_CLOSED           2u
#define RNV_FTL_SB_VICTIM           3u
#define RNV_FTL_SB_PARKED           4u
#define RNV_FTL_SB_FIRMWARE         5u
#define RNV_FTL_SB_RETIRED          6u

/* Range operations */
#define RNV_FTL_LPN_MASK            0x0FFFFFFFu
#define RNV_FTL_ROP_COUNT_MASK      0x1FFFFFFFu
#define RNV_FTL_ROP_UNMAP           1u
#define RNV_FTL_ROP_UNCORR          2u
#define RNV_FTL_ROP_BUSY            0x1u
#define RNV_FTL_ROP_REFUSED         0x2u
#define RNV_FTL_ROP_FAILED          0x4u

/* GCOP_TARGET fields, a PPN */
#define RNV_FTL_PPN_UNIT_SHIFT      0
#define RNV_FTL_PPN_UNIT_MASK       0x3u
#define RNV_FTL_PPN_DIE_SHIFT       2
#define RNV_FTL_PPN_DIE_MASK        0xFu
#define RNV_FTL_PPN_PAGE_SHIFT      6
#define RNV_FTL_PPN_PAGE_MASK       0xFFFu
#define RNV_FTL_PPN_SB_SHIFT        18
#define RNV_FTL_PPN_SB_MASK         0x3FFu
#define RNV_FTL_GCOP_UNITS_MASK     0xFu

/* GCOP_CMD operations */
#define RNV_FTL_GCOP_RELOCATE       1u
#define RNV_FTL_GCOP_RELEASE        2u
#define RNV_FTL_GCOP_RAW_READ       3u
#define RNV_FTL_GCOP_RAW_PROGRAM    4u
#define RNV_FTL_GCOP_RAW_ERASE      5u

/* GCOP_STATUS fields and results */
#define RNV_FTL_GCOP_BUSY           0x1u
#define RNV_FTL_GCOP_RESULT_SHIFT   1
#define RNV_FTL_GCOP_RESULT_MASK    0x3u
#define RNV_FTL_GCOP_DSTAT_SHIFT    4
#define RNV_FTL_GCOP_MSTAT_SHIFT    6
#define RNV_FTL_GCOP_STAT_MASK      0x3u
#define RNV_FTL_GCOP_DONE           0u
#define RNV_FTL_GCOP_PROG_FAILED    1u
#define RNV_FTL_GCOP_ERASE_FAILED   2u
#define RNV_FTL_GCOP_REFUSED        3u

/* Read status of a unit */
#define RNV_FTL_READ_CLEAN          0u
#define RNV_FTL_READ_CORRECTED      1u
#define RNV_FTL_READ_UNCORRECTABLE  2u
#define RNV_FTL_READ_ERASED         3u

/* Unit metadata, three dwords */
#define RNV_FTL_META_NAME_DW        0u
#define RNV_FTL_META_SEQ_LO_DW      1u
#define RNV_FTL_META_SEQ_HI_DW      2u
#define RNV_FTL_META_SEQ_HI_MASK    0xFFFFu
#define RNV_FTL_META_KIND_SHIFT     16
#define RNV_FTL_META_KIND_MASK      0xFFFFu
#define RNV_FTL_KIND_DATA           1u
#define RNV_FTL_KIND_MAP            2u
#define RNV_FTL_KIND_PAD            3u
#define RNV_FTL_KIND_RAW            4u

/* Map memory entries */
#define RNV_FTL_ENTRY_UNMAPPED      0xFFFFFFFFu
#define RNV_FTL_ENTRY_UNCORR        0xFFFFFFFEu
#define RNV_FTL_ENTRY_KIND_SHIFT    30
#define RNV_FTL_ENTRY_KIND_PPN      0u
#define RNV_FTL_DIR_KIND_FRAME      1u
#define RNV_FTL_DIR_NEVER_WRITTEN   0xFFFFFFFFu
#define RNV_FTL_DIR_SEG_LOST        0xFFFFFFFEu
#define RNV_FTL_DIR_FRAME_MASK      0xFFFu
#define RNV_FTL_SEG_ENTRIES         1024u
#define RNV_FTL_DIR_ENTRY_BYTES     4u
#define RNV_FTL_FTAB_ENTRY_BYTES    8u
#define RNV_FTL_FRAME_BYTES         4096u

/* EVT_HEAD fields */
#define RNV_FTL_EVT_VALID           0x80000000u
#define RNV_FTL_EVT_OVERFLOW        0x40000000u
#define RNV_FTL_EVT_TYPE_MASK       0xFu

/* Event types */
#define RNV_FTL_EVT_HOST_UNCORR     1u
#define RNV_FTL_EVT_MERGE_FAIL      2u
#define RNV_FTL_EVT_SEG_UNCORR      3u
#define RNV_FTL_EVT_GC_UNCORR       4u
#define RNV_FTL_EVT_META_LOST       5u
#define RNV_FTL_EVT_VPC_LEFT        6u
#define RNV_FTL_EVT_PROG_FAIL       7u
#define RNV_FTL_EVT_ERASE_FAIL      8u
#define RNV_FTL_EVT_MAP_ERROR       9u
#define RNV_FTL_EVT_READ_ONLY       10u
#define RNV_FTL_EVT_ERASED_READ     11u

/* Media done status values */
#define RNV_FTL_ST_SUCCESS          0x0000u
#define RNV_FTL_ST_INVALID_OPCODE   0x4001u
#define RNV_FTL_ST_INTERNAL         0x4006u
#define RNV_FTL_ST_INVALID_NS       0x400Bu
#define RNV_FTL_ST_LBA_RANGE        0x4080u
#define RNV_FTL_ST_WRITE_FAULT      0x4280u
#define RNV_FTL_ST_UNRECOVERED      0x4281u

#endif /* RNV_FTL_REGS_H */
