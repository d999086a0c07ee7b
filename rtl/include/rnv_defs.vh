// Rottnest-NVMe shared widths and fields
`ifndef RNV_DEFS_VH
`define RNV_DEFS_VH

// Queues (the proofs override the sizes marked with ifndef)
`ifndef RNV_NUM_Q
`define RNV_NUM_Q        33
`endif
`define RNV_QID_W        6
`define RNV_QPTR_W       10
`define RNV_QSIZE_MAX    1024
`define RNV_SQ_OUT_W     8
`define RNV_CQ_INFL_W    8

// Tags
`define RNV_NUM_TAGS     128
`define RNV_TAG_W        7
`define RNV_BUSY_CNT_W   8

// Host bus
`ifndef RNV_ADDR_W
`define RNV_ADDR_W       64
`endif
`ifndef RNV_PAGE_W
`define RNV_PAGE_W       52
`endif
`define RNV_DATA_W       256
`define RNV_STRB_W       32
`define RNV_AXI_ID_W     2
`define RNV_AXI_LEN_W    8
`define RNV_RID_FETCH    2'd0
`define RNV_RID_LIST     2'd1
`define RNV_RID_DATA     2'd2
`define RNV_WID          2'd0
`define RNV_RESP_OKAY    2'b00
`define RNV_WR_CNT_W     8

// Registers
`define RNV_BAR0_ADDR_W  14
`define RNV_FW_ADDR_W    12
`define RNV_REG_DATA_W   32

// Commands and data
`define RNV_CMD_W        512
`define RNV_CID_W        16
`define RNV_OPC_W        8
`define RNV_LEN_W        18
`define RNV_CHUNK_W      6
`define RNV_SEG_LEN_W    13
`define RNV_STATUS_W     15
`define RNV_SLOT_W       3
`define RNV_NUM_SLOTS    8
`define RNV_LIST_ENTRIES 32
`define RNV_MDTS_BYTES   131072
`define RNV_MAX_CHUNKS   33
`define RNV_H2M_CREDITS  32
`define RNV_CREDIT_W     6
`define RNV_H2M_READS    16
`define RNV_WRITE_SLOTS  4

// MSI-X
`define RNV_NUM_VEC      33
`define RNV_VEC_W        6
`define RNV_MSIX_IDX_W   11

// Command dword fields, bit positions in the 512-bit command
`define RNV_CMD_OPC      7:0
`define RNV_CMD_FUSE     9:8
`define RNV_CMD_PSDT     15:14
`define RNV_CMD_CID      31:16
`define RNV_CMD_NSID     63:32
`define RNV_CMD_PRP1     255:192
`define RNV_CMD_PRP2     319:256
`define RNV_CMD_SLBA     383:320
`define RNV_CMD_CDW12    415:384
`define RNV_CMD_CDW13    447:416
`define RNV_CMD_CDW14    479:448
`define RNV_CMD_CDW15    511:480
`define RNV_CMD_NLB      399:384

// Media dispatch classes (tracker and PRP walker)
`define RNV_CLASS_W      2
`define RNV_CLASS_PLAIN  2'd0
`define RNV_CLASS_SHORT  2'd1
`define RNV_CLASS_LONG   2'd2

// PRP walker lane writes and media opcode bits
`define RNV_LANE_W       2
`define RNV_MEDIA_OPC_W  2

// NVM opcodes routed to the media
`define RNV_OPC_FLUSH    8'h00
`define RNV_OPC_WRITE    8'h01
`define RNV_OPC_READ     8'h02

// Status field {DNR, M, CRD[1:0], SCT[2:0], SC[7:0]}
`define RNV_ST_SUCCESS        15'h0000
`define RNV_ST_INVALID_FIELD  15'h0002
`define RNV_ST_DATA_XFER_ERR  15'h0004
`define RNV_ST_INVALID_NS     15'h000B
`define RNV_ST_PRP_OFFSET     15'h0013
`define RNV_ST_DNR_BIT        14

// Queue context operations
`define RNV_QOP_W            4
`define RNV_QOP_DB_SQ_TAIL   4'd1
`define RNV_QOP_DB_CQ_HEAD   4'd2
`define RNV_QOP_CREATE_SQ    4'd3
`define RNV_QOP_CREATE_CQ    4'd4
`define RNV_QOP_DELETE_SQ    4'd5
`define RNV_QOP_DELETE_CQ    4'd6
`define RNV_QOP_DEFER        4'd7

// Queue operation results
`define RNV_QRES_W           4
`define RNV_QRES_OK          4'd0
`define RNV_QRES_NO_QUEUE    4'd1
`define RNV_QRES_DB_RANGE    4'd2
`define RNV_QRES_DB_SQ_PASS  4'd3
`define RNV_QRES_DB_CQ_PASS  4'd4
`define RNV_QRES_Q_EXISTS    4'd5
`define RNV_QRES_BAD_QID     4'd6
`define RNV_QRES_BAD_SIZE    4'd7
`define RNV_QRES_NO_CQ       4'd8
`define RNV_QRES_CQ_IN_USE   4'd9
`define RNV_QRES_NOT_OUT     4'd10

// Queue context store operation kinds
`define RNV_QCTX_OP_W          4
`define RNV_QCTX_OP_SQ_TAIL    4'd0
`define RNV_QCTX_OP_CQ_HEAD    4'd1
`define RNV_QCTX_OP_CREATE_SQ  4'd2
`define RNV_QCTX_OP_CREATE_CQ  4'd3
`define RNV_QCTX_OP_DELETE_SQ  4'd4
`define RNV_QCTX_OP_DELETE_CQ  4'd5
`define RNV_QCTX_OP_DEFER      4'd6
`define RNV_QCTX_OP_CLAIM      4'd7
`define RNV_QCTX_OP_CONSUME    4'd8
`define RNV_QCTX_OP_POST       4'd9
`define RNV_QCTX_OP_UNKNOWN    4'd10

// Queue context store words of one queue
`define RNV_QCTX_WORD_W        2
`define RNV_QCTX_WORD_SQ_PTR   2'd0
`define RNV_QCTX_WORD_SQ_BASE  2'd1
`define RNV_QCTX_WORD_CQ_PTR   2'd2
`define RNV_QCTX_WORD_CQ_BASE  2'd3

// Event log types
`define RNV_EVT_W            4
`define RNV_EVT_BAD_DB       4'd1
`define RNV_EVT_SQ_DELETED   4'd2
`define RNV_EVT_ENABLE       4'd3
`define RNV_EVT_SHUTDOWN     4'd4
`define RNV_EVT_CTRL_RESET   4'd5
`define RNV_EVT_FATAL        4'd6
`define RNV_EVT_FTL_PROTO    4'd7

// Fatal error causes, in the event value field
`define RNV_FATAL_FETCH_RD   16'd0
`define RNV_FATAL_CQ_WR      16'd1
`define RNV_FATAL_MSIX_WR    16'd2
`define RNV_FATAL_CC_CHECK   16'd3

`endif
