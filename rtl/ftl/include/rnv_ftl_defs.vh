// Rottnest FTL shared widths and fields
`ifndef RNV_FTL_DEFS_VH
`define RNV_FTL_DEFS_VH

// Media interface
`define RNV_FTL_TAG_W           7
`define RNV_FTL_NUM_TAGS        128
`define RNV_FTL_OPC_W           8
`define RNV_FTL_LEN_W           18
`define RNV_FTL_CHUNK_W         6
`define RNV_FTL_H2M_USER_W      7
`define RNV_FTL_H2M_FLAG        6
`define RNV_FTL_DATA_W          256
`define RNV_FTL_STATUS_W        15
`define RNV_FTL_MAX_CREDITS     32
`define RNV_FTL_CREDIT_CNT_W    6
`define RNV_FTL_OPC_FLUSH       8'h00
`define RNV_FTL_OPC_WRITE       8'h01
`define RNV_FTL_OPC_READ        8'h02
`define RNV_FTL_NSID            32'h0000_0001
`define RNV_FTL_NSID_ALL        32'hFFFF_FFFF

// Units, sectors and beats
`define RNV_FTL_UNIT_BYTES      4096
`define RNV_FTL_BEAT_W          7
`define RNV_FTL_BEATS_PER_UNIT  128
`define RNV_FTL_SECT_W          3
`define RNV_FTL_SECTS_PER_UNIT  8
`define RNV_FTL_SECT_CNT_W      4
`define RNV_FTL_BEATS_PER_SECT  16
`define RNV_FTL_LBADS_W         4

// Logical unit numbers and map segments
`define RNV_FTL_LPN_W           28
`define RNV_FTL_SEG_ENTRIES_W   10
`define RNV_FTL_SEG_W           18
`define RNV_FTL_LPN_SEG         27:10
`define RNV_FTL_LPN_INDEX       9:0

// Physical unit number {superblock, page, die, unit}
`ifndef RNV_FTL_SB_W
`define RNV_FTL_SB_W            10
`endif
`ifndef RNV_FTL_PAGE_W
`define RNV_FTL_PAGE_W          12
`endif
`ifndef RNV_FTL_DIE_W
`define RNV_FTL_DIE_W           4
`endif
`define RNV_FTL_UNIT_W          2
`define RNV_FTL_UNITS_PER_PAGE  4
`define RNV_FTL_NUM_SB          (1 << `RNV_FTL_SB_W)
`define RNV_FTL_NUM_DIES        (1 << `RNV_FTL_DIE_W)
`define RNV_FTL_PPN_W           (`RNV_FTL_SB_W + `RNV_FTL_PAGE_W + `RNV_FTL_DIE_W + `RNV_FTL_UNIT_W)
`define RNV_FTL_PPAGE_W         (`RNV_FTL_PPN_W - `RNV_FTL_UNIT_W)
`define RNV_FTL_PPN_UNIT_LSB    0
`define RNV_FTL_PPN_DIE_LSB     (`RNV_FTL_UNIT_W)
`define RNV_FTL_PPN_PAGE_LSB    (`RNV_FTL_UNIT_W + `RNV_FTL_DIE_W)
`define RNV_FTL_PPN_SB_LSB      (`RNV_FTL_UNIT_W + `RNV_FTL_DIE_W + `RNV_FTL_PAGE_W)
`define RNV_FTL_VPC_W           (`RNV_FTL_PAGE_W + `RNV_FTL_DIE_W + `RNV_FTL_UNIT_W + 1)
`define RNV_FTL_FREE_UNITS_W    (`RNV_FTL_PPN_W + 1)
`define RNV_FTL_ERASE_CNT_W     16

// Map entry: a PPN in the low bits with the top bits 0, or a reserved value
`define RNV_FTL_ENTRY_W         32
`define RNV_FTL_ENTRY_KIND      31:30
`define RNV_FTL_ENTRY_PPN       2'b00
`define RNV_FTL_ENTRY_RESERVED  2'b11
`define RNV_FTL_UNMAPPED        32'hFFFF_FFFF
`define RNV_FTL_UNCORRECTABLE   32'hFFFF_FFFE

// Segment directory entry
`define RNV_FTL_DIR_KIND        31:30
`define RNV_FTL_DIR_FLASH       2'b00
`define RNV_FTL_DIR_FRAME       2'b01
`define RNV_FTL_DIR_RESERVED    2'b11
`define RNV_FTL_NEVER_WRITTEN   32'hFFFF_FFFF
`define RNV_FTL_SEG_LOST        32'hFFFF_FFFE
`ifndef RNV_FTL_FRAME_W
`define RNV_FTL_FRAME_W         12
`endif
`define RNV_FTL_FRAME_CNT_W     (`RNV_FTL_FRAME_W + 1)

// Frame table entry, 64 bits at frame table base + 8 x frame
`define RNV_FTL_FTAB_SEG        31:0
`define RNV_FTL_FTAB_CLEAN      63:32

// Unit metadata
`define RNV_FTL_META_W          96
`define RNV_FTL_META_NAME       31:0
`define RNV_FTL_META_SEQ        79:32
`define RNV_FTL_META_KIND       95:80
`define RNV_FTL_SEQ_W           48
`define RNV_FTL_KIND_W          16
`define RNV_FTL_KIND_DATA       16'h0001
`define RNV_FTL_KIND_MAP        16'h0002
`define RNV_FTL_KIND_PAD        16'h0003
`define RNV_FTL_KIND_RAW        16'h0004

// Buffer slots and classes
`define RNV_FTL_NUM_SLOTS       32
`define RNV_FTL_SLOT_W          5
`define RNV_FTL_NUM_BANKS       16
`define RNV_FTL_BANK_W          4
`define RNV_FTL_BUF_RD_LAT      2
`define RNV_FTL_CLASS_W         2
`define RNV_FTL_CLASS_HWRITE    2'd0
`define RNV_FTL_CLASS_HREAD     2'd1
`define RNV_FTL_CLASS_GC        2'd2
`define RNV_FTL_CLASS_RAW       2'd3
`ifndef RNV_FTL_RSV_HWRITE
`define RNV_FTL_RSV_HWRITE      4
`endif
`ifndef RNV_FTL_RSV_HREAD
`define RNV_FTL_RSV_HREAD       4
`endif
`ifndef RNV_FTL_RSV_GC
`define RNV_FTL_RSV_GC          10
`endif
`ifndef RNV_FTL_RSV_RAW
`define RNV_FTL_RSV_RAW         1
`endif
`define RNV_FTL_GC_SLOTS        6
`define RNV_FTL_MCACHE_SLOTS    4
`define RNV_FTL_MAX_PINS        15
`define RNV_FTL_MAP_OPS         16
`define RNV_FTL_MAP_OPS_KEPT    2

// Write streams
`define RNV_FTL_STREAM_W        2
`define RNV_FTL_STREAM_HOST     2'd0
`define RNV_FTL_STREAM_GC       2'd1
`define RNV_FTL_STREAM_MAP      2'd2
`define RNV_FTL_STREAMS_W       3
`define RNV_FTL_FLUSH_HOST      3'b001
`define RNV_FTL_FLUSH_GC        3'b010
`define RNV_FTL_FLUSH_MAP       3'b100

// Map operations
`define RNV_FTL_MOP_W           3
`define RNV_FTL_MOP_LOOKUP      3'd0
`define RNV_FTL_MOP_LOOKUP_LOCK 3'd1
`define RNV_FTL_MOP_EXCHANGE    3'd2
`define RNV_FTL_MOP_XCHG_HELD   3'd3
`define RNV_FTL_MOP_CAS         3'd4
`define RNV_FTL_MOP_UNLOCK      3'd5
`define RNV_FTL_MOP_ID_W        8

// Flash port
`ifndef RNV_FTL_OP_ID_W
`define RNV_FTL_OP_ID_W         5
`endif
`define RNV_FTL_NUM_OPS         (1 << `RNV_FTL_OP_ID_W)
`define RNV_FTL_DIE_OPS         2
`define RNV_FTL_FOP_W           2
`define RNV_FTL_FOP_READ        2'd0
`define RNV_FTL_FOP_PROGRAM     2'd1
`define RNV_FTL_FOP_ERASE       2'd2
`define RNV_FTL_FST_W           2
`define RNV_FTL_FST_DONE        2'd0
`define RNV_FTL_FST_PROG_FAIL   2'd1
`define RNV_FTL_FST_ERASE_FAIL  2'd2
`define RNV_FTL_FPROG_USER_W    96
`define RNV_FTL_FREAD_USER_W    100
`define RNV_FTL_FREAD_META      95:0
`define RNV_FTL_FREAD_DSTAT     97:96
`define RNV_FTL_FREAD_MSTAT     99:98

// Data and metadata status of a read unit
`define RNV_FTL_RST_W           2
`define RNV_FTL_RST_CLEAN       2'd0
`define RNV_FTL_RST_CORRECTED   2'd1
`define RNV_FTL_RST_UNCORR      2'd2
`define RNV_FTL_RST_ERASED      2'd3

// Map memory master
`define RNV_FTL_MAP_ADDR_W      64
`define RNV_FTL_MAP_DATA_W      64
`define RNV_FTL_MAP_STRB_W      8
`define RNV_FTL_MAP_ID_W        2
`define RNV_FTL_MAP_LEN_W       8
`define RNV_FTL_MAP_ID_ENTRY    2'd0
`define RNV_FTL_MAP_ID_BULK     2'd1
`define RNV_FTL_MAP_BURST_BEATS 64
`define RNV_FTL_MAP_PAGE_W      52
`define RNV_FTL_RESP_OKAY       2'b00

// Bulk moves between map memory and slots
`define RNV_FTL_MOVE_W          2
`define RNV_FTL_MOVE_TO_SLOT    2'd0
`define RNV_FTL_MOVE_TO_MEM     2'd1

// Map memory work of the map cache
`define RNV_FTL_MCM_W           3
`define RNV_FTL_MCM_READ        3'd0
`define RNV_FTL_MCM_WRITE       3'd1
`define RNV_FTL_MCM_TO_SLOT     3'd2
`define RNV_FTL_MCM_TO_FRAME    3'd3
`define RNV_FTL_MCM_FILL        3'd4

// Firmware registers
`define RNV_FTL_FW_ADDR_W       12
`define RNV_FTL_REG_DATA_W      32

// Firmware range operations
`define RNV_FTL_FOPR_W          2
`define RNV_FTL_FOPR_UNMAP      2'd1
`define RNV_FTL_FOPR_UNCORR     2'd2

// GC and raw operations from firmware
`define RNV_FTL_GCOP_W          3
`define RNV_FTL_GCOP_RELOCATE   3'd1
`define RNV_FTL_GCOP_RELEASE    3'd2
`define RNV_FTL_GCOP_RAW_READ   3'd3
`define RNV_FTL_GCOP_RAW_PROG   3'd4
`define RNV_FTL_GCOP_RAW_ERASE  3'd5
`define RNV_FTL_GCOP_REFUSED    2'd3

// Superblock states
`define RNV_FTL_SBST_W          3
`define RNV_FTL_SBST_FREE       3'd0
`define RNV_FTL_SBST_OPEN       3'd1
`define RNV_FTL_SBST_CLOSED     3'd2
`define RNV_FTL_SBST_VICTIM     3'd3
`define RNV_FTL_SBST_PARKED     3'd4
`define RNV_FTL_SBST_FIRMWARE   3'd5
`define RNV_FTL_SBST_RETIRED    3'd6

// Superblock table entry, as the SB_ENTRY registers show it
`define RNV_FTL_SBE_W           64
`define RNV_FTL_SBE_VPC         18:0
`define RNV_FTL_SBE_STATE       22:20
`define RNV_FTL_SBE_MAP         23
`define RNV_FTL_SBE_ERASES      47:32
`define RNV_FTL_SBE_DIES        63:48

// Victim buckets
`define RNV_FTL_NUM_BUCKETS     32
`define RNV_FTL_BUCKET_W        5
`define RNV_FTL_BSHIFT_W        5

// Event log types
`define RNV_FTL_EVT_W           4
`define RNV_FTL_EVT_VALUE_W     32
`define RNV_FTL_EVT_HOST_UNCORR 4'd1
`define RNV_FTL_EVT_MERGE_FAIL  4'd2
`define RNV_FTL_EVT_SEG_UNCORR  4'd3
`define RNV_FTL_EVT_GC_UNCORR   4'd4
`define RNV_FTL_EVT_META_LOST   4'd5
`define RNV_FTL_EVT_VPC_LEFT    4'd6
`define RNV_FTL_EVT_PROG_FAIL   4'd7
`define RNV_FTL_EVT_ERASE_FAIL  4'd8
`define RNV_FTL_EVT_MAP_ERROR   4'd9
`define RNV_FTL_EVT_READ_ONLY   4'd10
`define RNV_FTL_EVT_ERASED_READ 4'd11

// Status field {DNR, M, CRD[1:0], SCT[2:0], SC[7:0]}
`define RNV_FTL_ST_SUCCESS      15'h0000
`define RNV_FTL_ST_INVALID_OPC  15'h4001
`define RNV_FTL_ST_INTERNAL     15'h4006
`define RNV_FTL_ST_INVALID_NS   15'h400B
`define RNV_FTL_ST_LBA_RANGE    15'h4080
`define RNV_FTL_ST_WRITE_FAULT  15'h4280
`define RNV_FTL_ST_UNRECOVERED  15'h4281

// Counters
`define RNV_FTL_UNIT_CNT_W      48
`define RNV_FTL_FAIL_CNT_W      32
`define RNV_FTL_IDLE_W          16
`define RNV_FTL_PACE_W          (`RNV_FTL_VPC_W)

`endif
