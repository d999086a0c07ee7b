// Rottnest FTL top level
`include "rnv_ftl_defs.vh"

module rnv_ftl_top (
    input  wire                               clk,
    input  wire                               rst,

    // Media commands
    input  wire                               s_media_cmd_valid,
    output wire                               s_media_cmd_ready,
    input  wire [`RNV_FTL_TAG_W-1:0]          s_media_cmd_tag,
    input  wire [`RNV_FTL_OPC_W-1:0]          s_media_cmd_opcode,
    input  wire [31:0]                        s_media_cmd_nsid,
    input  wire [63:0]                        s_media_cmd_slba,
    input  wire [31:0]                        s_media_cmd_cdw12,
    input  wire [31:0]                        s_media_cmd_cdw13,
    input  wire [31:0]                        s_media_cmd_cdw14,
    input  wire [31:0]                        s_media_cmd_cdw15,
    input  wire [`RNV_FTL_LEN_W-1:0]          s_media_cmd_len,

    // Write data from the host
    input  wire                               s_axis_h2m_tvalid,
    output wire                               s_axis_h2m_tready,
    input  wire [`RNV_FTL_DATA_W-1:0]         s_axis_h2m_tdata,
    input  wire [`RNV_FTL_TAG_W-1:0]          s_axis_h2m_tid,
    input  wire [`RNV_FTL_H2M_USER_W-1:0]     s_axis_h2m_tuser,
    input  wire                               s_axis_h2m_tlast,
    output wire                               h2m_credit,

    // Read data to the host
    output wire                               m_axis_m2h_tvalid,
    input  wire                               m_axis_m2h_tready,
    output wire [`RNV_FTL_DATA_W-1:0]         m_axis_m2h_tdata,
    output wire [`RNV_FTL_TAG_W-1:0]          m_axis_m2h_tid,
    output wire [`RNV_FTL_CHUNK_W-1:0]        m_axis_m2h_tuser,
    output wire                               m_axis_m2h_tlast,

    // Media done and abort
    output wire                               m_media_done_valid,
    input  wire                               m_media_done_ready,
    output wire [`RNV_FTL_TAG_W-1:0]          m_media_done_tag,
    output wire [`RNV_FTL_STATUS_W-1:0]       m_media_done_status,
    input  wire                               media_abort_req,
    output wire                               media_abort_ack,

    // Map memory master
    output wire [`RNV_FTL_MAP_ID_W-1:0]       m_map_awid,
    output wire [`RNV_FTL_MAP_ADDR_W-1:0]     m_map_awaddr,
    output wire [`RNV_FTL_MAP_LEN_W-1:0]      m_map_awlen,
    output wire [2:0]                         m_map_awsize,
    output wire [1:0]                         m_map_awburst,
    output wire                               m_map_awvalid,
    input  wire                               m_map_awready,
    output wire [`RNV_FTL_MAP_DATA_W-1:0]     m_map_wdata,
    output wire [`RNV_FTL_MAP_STRB_W-1:0]     m_map_wstrb,
    output wire                               m_map_wlast,
    output wire                               m_map_wvalid,
    input  wire                               m_map_wready,
    input  wire [`RNV_FTL_MAP_ID_W-1:0]       m_map_bid,
    input  wire [1:0]                         m_map_bresp,
    input  wire                               m_map_bvalid,
    output wire                               m_map_bready,
    output wire [`RNV_FTL_MAP_ID_W-1:0]       m_map_arid,
    output wire [`RNV_FTL_MAP_ADDR_W-1:0]     m_map_araddr,
    output wire [`RNV_FTL_MAP_LEN_W-1:0]      m_map_arlen,
    output wire [2:0]                         m_map_arsize,
    output wire [1:0]                         m_map_arburst,
    output wire                               m_map_arvalid,
    input  wire                               m_map_arready,
    input  wire [`RNV_FTL_MAP_ID_W-1:0]       m_map_rid,
    input  wire [`RNV_FTL_MAP_DATA_W-1:0]     m_map_rdata,
    input  wire [1:0]                         m_map_rresp,
    input  wire                               m_map_rlast,
    input  wire                               m_map_rvalid,
    output wire                               m_map_rready,

    // Flash commands
    output wire                               m_flash_cmd_valid,
    input  wire                               m_flash_cmd_ready,
    output wire [`RNV_FTL_OP_ID_W-1:0]        m_flash_cmd_id,
    output wire [`RNV_FTL_FOP_W-1:0]          m_flash_cmd_op,
    output wire [`RNV_FTL_DIE_W-1:0]          m_flash_cmd_die,
    output wire [`RNV_FTL_SB_W-1:0]           m_flash_cmd_block,
    output wire [`RNV_FTL_PAGE_W-1:0]         m_flash_cmd_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] m_flash_cmd_units,

    // Program data
    output wire                               m_axis_fprog_tvalid,
    input  wire                               m_axis_fprog_tready,
    output wire [`RNV_FTL_DATA_W-1:0]         m_axis_fprog_tdata,
    output wire [`RNV_FTL_OP_ID_W-1:0]        m_axis_fprog_tid,
    output wire [`RNV_FTL_UNIT_W-1:0]         m_axis_fprog_tdest,
    output wire [`RNV_FTL_FPROG_USER_W-1:0]   m_axis_fprog_tuser,
    output wire                               m_axis_fprog_tlast,

    // Read data
    input  wire                               s_axis_fread_tvalid,
    output wire                               s_axis_fread_tready,
    input  wire [`RNV_FTL_DATA_W-1:0]         s_axis_fread_tdata,
    input  wire [`RNV_FTL_OP_ID_W-1:0]        s_axis_fread_tid,
    input  wire [`RNV_FTL_UNIT_W-1:0]         s_axis_fread_tdest,
    input  wire [`RNV_FTL_FREAD_USER_W-1:0]   s_axis_fread_tuser,
    input  wire                               s_axis_fread_tlast,

    // Flash done
    input  wire                               s_flash_done_valid,
    output wire                               s_flash_done_ready,
    input  wire [`RNV_FTL_OP_ID_W-1:0]        s_flash_done_id,
    input  wire [`RNV_FTL_FST_W-1:0]          s_flash_done_status,

    // Firmware registers
    input  wire [`RNV_FTL_FW_ADDR_W-1:0]      s_fw_awaddr,
    input  wire                               s_fw_awvalid,
    output wire                               s_fw_awready,
    input  wire [`RNV_FTL_REG_DATA_W-1:0]     s_fw_wdata,
    input  wire [`RNV_FTL_REG_DATA_W/8-1:0]   s_fw_wstrb,
    input  wire                               s_fw_wvalid,
    output wire                               s_fw_wready,
    output wire [1:0]                         s_fw_bresp,
    output wire                               s_fw_bvalid,
    input  wire                               s_fw_bready,
    input  wire [`RNV_FTL_FW_ADDR_W-1:0]      s_fw_araddr,
    input  wire                               s_fw_arvalid,
    output wire                               s_fw_arready,
    output wire [`RNV_FTL_REG_DATA_W-1:0]     s_fw_rdata,
    output wire [1:0]                         s_fw_rresp,
    output wire                               s_fw_rvalid,
    input  wire                               s_fw_rready,
    output wire                               fw_irq
);

    // Configuration
    wire                                               cfg_enable;
    wire                                               cfg_pause;
    wire [`RNV_FTL_LBADS_W-1:0]                        cfg_lbads;
    wire [`RNV_FTL_LPN_W:0]                            cfg_capacity;
    wire [`RNV_FTL_PAGE_W-1:0]                         cfg_last_page;
    wire [`RNV_FTL_NUM_DIES-1:0]                       cfg_die_mask;
    wire [`RNV_FTL_SB_W:0]                             cfg_wm_start;
    wire [`RNV_FTL_SB_W:0]                             cfg_wm_stop;
    wire [`RNV_FTL_SB_W:0]                             cfg_wm_urgent;
    wire [`RNV_FTL_SB_W:0]                             cfg_wm_reserve;
    wire [`RNV_FTL_BSHIFT_W-1:0]                       cfg_bucket_shift;
    wire [`RNV_FTL_IDLE_W-1:0]                         cfg_idle_time;
    wire [`RNV_FTL_MAP_PAGE_W-1:0]                     cfg_dir_base;
    wire [`RNV_FTL_MAP_PAGE_W-1:0]                     cfg_ftab_base;
    wire [`RNV_FTL_MAP_PAGE_W-1:0]                     cfg_frame_base;
    wire [`RNV_FTL_FRAME_CNT_W-1:0]                    cfg_frames;
    wire                                               cfg_seq_load;
    wire [`RNV_FTL_SEQ_W-1:0]                          cfg_seq_value;

    // Status to the registers
    wire                                               cmd_idle;
    wire                                               map_idle;
    wire                                               mcache_idle;
    wire                                               alloc_idle;
    wire                                               fsched_idle;
    wire [`RNV_FTL_SEQ_W-1:0]                          map_seq;
    wire                                               map_fatal;
    wire                                               read_only;

    // Events and counters
    wire                                               cmd_evt_valid;
    wire [`RNV_FTL_EVT_W-1:0]                          cmd_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0]                    cmd_evt_value;
    wire                                               map_evt_valid;
    wire [`RNV_FTL_EVT_W-1:0]                          map_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0]                    map_evt_value;
    wire                                               mcache_evt_valid;
    wire [`RNV_FTL_EVT_W-1:0]                          mcache_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0]                    mcache_evt_value;
    wire                                               alloc_evt_valid;
    wire [`RNV_FTL_EVT_W-1:0]                          alloc_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0]                    alloc_evt_value;
    wire                                               cnt_host_read;
    wire                                               cnt_host_write;
    wire                                               cnt_gc_unit;
    wire                                               cnt_map_unit;

    // Firmware range operations
    wire                                               rop_req_valid;
    wire                                               rop_req_ready;
    wire [`RNV_FTL_FOPR_W-1:0]                         rop_req_op;
    wire [`RNV_FTL_LPN_W-1:0]                          rop_req_lpn;
    wire [`RNV_FTL_LPN_W:0]                            rop_req_count;
    wire                                               rop_done_valid;
    wire                                               rop_done_err;

    // Flush-all
    wire                                               fall_req_valid;
    wire                                               fall_req_ready;
    wire                                               fall_done_valid;

    // Host map operations
    wire                                               hm_req_valid;
    wire                                               hm_req_ready;
    wire [`RNV_FTL_MOP_W-1:0]                          hm_req_op;
    wire [`RNV_FTL_LPN_W-1:0]                          hm_req_lpn;
    wire [`RNV_FTL_ENTRY_W-1:0]                        hm_req_new;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       hm_req_id;
    wire                                               hm_rsp_valid;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       hm_rsp_id;
    wire [`RNV_FTL_ENTRY_W-1:0]                        hm_rsp_old;
    wire [`RNV_FTL_SEQ_W-1:0]                          hm_rsp_seq;

    // GC map operations
    wire                                               gm_req_valid;
    wire                                               gm_req_ready;
    wire [`RNV_FTL_MOP_W-1:0]                          gm_req_op;
    wire [`RNV_FTL_LPN_W-1:0]                          gm_req_lpn;
    wire [`RNV_FTL_ENTRY_W-1:0]                        gm_req_new;
    wire [`RNV_FTL_ENTRY_W-1:0]                        gm_req_cmp;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       gm_req_id;
    wire                                               gm_rsp_valid;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       gm_rsp_id;
    wire [`RNV_FTL_ENTRY_W-1:0]                        gm_rsp_old;
    wire                                               gm_rsp_ok;
    wire [`RNV_FTL_SEQ_W-1:0]                          gm_rsp_seq;

    // Re-placement map operations
    wire                                               am_req_valid;
    wire                                               am_req_ready;
    wire [`RNV_FTL_MOP_W-1:0]                          am_req_op;
    wire [`RNV_FTL_LPN_W-1:0]                          am_req_lpn;
    wire [`RNV_FTL_ENTRY_W-1:0]                        am_req_new;
    wire [`RNV_FTL_ENTRY_W-1:0]                        am_req_cmp;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       am_req_id;
    wire                                               am_rsp_valid;
    wire [`RNV_FTL_MOP_ID_W-1:0]                       am_rsp_id;
    wire [`RNV_FTL_ENTRY_W-1:0]                        am_rsp_old;
    wire                                               am_rsp_ok;
    wire [`RNV_FTL_SEQ_W-1:0]                          am_rsp_seq;

    // Valid-unit counts
    wire                                               vpc_valid;
    wire                                               vpc_ready;
    wire                                               vpc_inc;
    wire [`RNV_FTL_SB_W-1:0]                           vpc_inc_sb;
    wire                                               vpc_dec;
    wire [`RNV_FTL_SB_W-1:0]                           vpc_dec_sb;

    // Map-unit relocation
    wire                                               gseg_req_valid;
    wire                                               gseg_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         gseg_req_slot;
    wire [`RNV_FTL_SEG_W-1:0]                          gseg_req_seg;
    wire [`RNV_FTL_PPN_W-1:0]                          gseg_req_ppn;
    wire                                               gseg_req_lost;
    wire                                               gseg_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         gseg_rsp_slot;
    wire                                               gseg_rsp_taken;

    // Raw data moves
    wire                                               rmove_req_valid;
    wire                                               rmove_req_ready;
    wire [`RNV_FTL_MOVE_W-1:0]                         rmove_req_dir;
    wire [`RNV_FTL_SLOT_W-1:0]                         rmove_req_slot;
    wire [`RNV_FTL_MAP_PAGE_W-1:0]                     rmove_req_addr;
    wire                                               rmove_done_valid;
    wire                                               rmove_done_err;

    // Host stream positions
    wire                                               hp_req_valid;
    wire                                               hp_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         hp_req_slot;
    wire [31:0]                                        hp_req_name;
    wire                                               hp_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hp_rsp_slot;
    wire [`RNV_FTL_PPN_W-1:0]                          hp_rsp_ppn;
    wire                                               hp_pos_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hp_pos_slot;
    wire                                               hp_pos_pad;
    wire [`RNV_FTL_SEQ_W-1:0]                          hp_pos_seq;

    // GC stream positions
    wire                                               gp_req_valid;
    wire                                               gp_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         gp_req_slot;
    wire [31:0]                                        gp_req_name;
    wire                                               gp_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         gp_rsp_slot;
    wire [`RNV_FTL_PPN_W-1:0]                          gp_rsp_ppn;
    wire                                               gp_pos_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         gp_pos_slot;
    wire                                               gp_pos_pad;
    wire [`RNV_FTL_SEQ_W-1:0]                          gp_pos_seq;

    // Map stream positions
    wire                                               mp_req_valid;
    wire                                               mp_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         mp_req_slot;
    wire [31:0]                                        mp_req_name;
    wire                                               mp_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         mp_rsp_slot;
    wire [`RNV_FTL_PPN_W-1:0]                          mp_rsp_ppn;
    wire                                               mp_pos_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         mp_pos_slot;
    wire                                               mp_pos_pad;
    wire [`RNV_FTL_SEQ_W-1:0]                          mp_pos_seq;

    // Host flush
    wire                                               hfl_req_valid;
    wire                                               hfl_req_ready;
    wire [`RNV_FTL_STREAMS_W-1:0]                      hfl_req_streams;
    wire                                               hfl_done_valid;

    // GC flush
    wire                                               gfl_req_valid;
    wire                                               gfl_req_ready;
    wire [`RNV_FTL_STREAMS_W-1:0]                      gfl_req_streams;
    wire                                               gfl_done_valid;

    // Map flush
    wire                                               mfl_req_valid;
    wire                                               mfl_req_ready;
    wire [`RNV_FTL_STREAMS_W-1:0]                      mfl_req_streams;
    wire                                               mfl_done_valid;

    // Open-page query
    wire                                               opq_req_valid;
    wire                                               opq_req_ready;
    wire [`RNV_FTL_PPN_W-1:0]                          opq_req_ppn;
    wire                                               opq_rsp_valid;
    wire                                               opq_rsp_hit;
    wire [`RNV_FTL_SLOT_W-1:0]                         opq_rsp_slot;

    // GC read fence
    wire                                               gfn_req_valid;
    wire                                               gfn_req_ready;
    wire                                               gfn_done_valid;

    // Failed-page read fence
    wire                                               afn_req_valid;
    wire                                               afn_req_ready;
    wire                                               afn_done_valid;

    // Superblocks for the streams
    wire                                               sbq_req_valid;
    wire                                               sbq_req_ready;
    wire [`RNV_FTL_STREAM_W-1:0]                       sbq_req_stream;
    wire                                               sbq_rsp_valid;
    wire [`RNV_FTL_SB_W-1:0]                           sbq_rsp_sb;
    wire [`RNV_FTL_NUM_DIES-1:0]                       sbq_rsp_dies;
    wire                                               sbc_valid;
    wire [`RNV_FTL_SB_W-1:0]                           sbc_sb;
    wire                                               pfail_valid;
    wire [`RNV_FTL_SB_W-1:0]                           pfail_sb;
    wire [`RNV_FTL_DIE_W-1:0]                          pfail_die;

    // Host-write pacing
    wire                                               pace_valid;
    wire                                               pace_on;
    wire [`RNV_FTL_VPC_W-1:0]                          pace_valid_units;
    wire [`RNV_FTL_VPC_W-1:0]                          pace_invalid_units;

    // Host flash reads
    wire                                               hrd_req_valid;
    wire                                               hrd_req_ready;
    wire [`RNV_FTL_PPAGE_W-1:0]                        hrd_req_page;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0]                 hrd_req_units;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] hrd_req_slots;
    wire [`RNV_FTL_SECTS_PER_UNIT-1:0]                 hrd_req_sectors;
    wire                                               hrd_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hrd_rsp_slot;
    wire [`RNV_FTL_RST_W-1:0]                          hrd_rsp_dstat;

    // Segment loads
    wire                                               mrd_req_valid;
    wire                                               mrd_req_ready;
    wire [`RNV_FTL_PPN_W-1:0]                          mrd_req_ppn;
    wire [`RNV_FTL_SLOT_W-1:0]                         mrd_req_slot;
    wire                                               mrd_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         mrd_rsp_slot;
    wire [`RNV_FTL_RST_W-1:0]                          mrd_rsp_dstat;
    wire [`RNV_FTL_RST_W-1:0]                          mrd_rsp_mstat;
    wire [`RNV_FTL_META_W-1:0]                         mrd_rsp_meta;

    // GC and raw flash operations
    wire                                               gop_req_valid;
    wire                                               gop_req_ready;
    wire [`RNV_FTL_FOP_W-1:0]                          gop_req_op;
    wire                                               gop_req_raw;
    wire [`RNV_FTL_PPAGE_W-1:0]                        gop_req_page;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0]                 gop_req_units;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] gop_req_slots;
    wire [31:0]                                        gop_req_name;
    wire                                               gop_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         gop_rsp_slot;
    wire [`RNV_FTL_RST_W-1:0]                          gop_rsp_dstat;
    wire [`RNV_FTL_RST_W-1:0]                          gop_rsp_mstat;
    wire [`RNV_FTL_META_W-1:0]                         gop_rsp_meta;
    wire                                               gop_done_valid;
    wire [`RNV_FTL_DIE_W-1:0]                          gop_done_die;
    wire [`RNV_FTL_FST_W-1:0]                          gop_done_status;

    // Slot requests
    wire                                               gsl_req_valid;
    wire                                               gsl_req_ready;
    wire [`RNV_FTL_CLASS_W-1:0]                        gsl_req_class;
    wire                                               gsl_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         gsl_rsp_slot;
    wire                                               msl_req_valid;
    wire                                               msl_req_ready;
    wire                                               msl_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         msl_rsp_slot;
    wire                                               grel_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         grel_slot;
    wire                                               mrel_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         mrel_slot;
    wire                                               arel_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         arel_slot;
    wire                                               pin_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         pin_slot;

    // Flash data into slots
    wire                                               fbw_valid;
    wire                                               fbw_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         fbw_slot;
    wire [`RNV_FTL_BEAT_W-1:0]                         fbw_beat;
    wire [`RNV_FTL_DATA_W-1:0]                         fbw_data;

    // Program data from slots
    wire                                               fbr_req_valid;
    wire                                               fbr_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         fbr_req_slot;
    wire [`RNV_FTL_BEAT_W-1:0]                         fbr_req_beat;
    wire                                               fbr_rsp_valid;
    wire [`RNV_FTL_DATA_W-1:0]                         fbr_rsp_data;

    // Map memory data to and from slots
    wire                                               mbuf_req_valid;
    wire                                               mbuf_req_ready;
    wire                                               mbuf_req_write;
    wire [`RNV_FTL_SLOT_W-1:0]                         mbuf_req_slot;
    wire [`RNV_FTL_BEAT_W-1:0]                         mbuf_req_beat;
    wire [`RNV_FTL_DATA_W-1:0]                         mbuf_req_data;
    wire                                               mbuf_rsp_valid;
    wire [`RNV_FTL_DATA_W-1:0]                         mbuf_rsp_data;

    // Chunk intake
    wire                                               chk_req_valid;
    wire                                               chk_req_ready;
    wire [`RNV_FTL_TAG_W-1:0]                          chk_req_tag;
    wire [`RNV_FTL_CHUNK_W-1:0]                        chk_req_chunk;
    wire                                               chk_rsp_valid;
    wire                                               chk_rsp_keep;
    wire [`RNV_FTL_SECT_W-1:0]                         chk_rsp_first;
    wire [`RNV_FTL_SECT_CNT_W-1:0]                     chk_rsp_count;
    wire                                               hin_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hin_slot;
    wire                                               hin_flag;

    // Read chunks out
    wire                                               rout_req_valid;
    wire                                               rout_req_ready;
    wire [`RNV_FTL_TAG_W-1:0]                          rout_req_tag;
    wire [`RNV_FTL_CHUNK_W-1:0]                        rout_req_chunk;
    wire                                               rout_req_zero;
    wire [`RNV_FTL_SLOT_W-1:0]                         rout_req_slot;
    wire                                               rout_req_release;
    wire [`RNV_FTL_SECT_W-1:0]                         rout_req_first;
    wire [`RNV_FTL_SECT_CNT_W-1:0]                     rout_req_count;
    wire                                               rout_done_valid;
    wire [`RNV_FTL_TAG_W-1:0]                          rout_done_tag;
    wire                                               merge_req_valid;
    wire                                               merge_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         merge_req_slot;
    wire                                               merge_req_copy;
    wire [`RNV_FTL_SLOT_W-1:0]                         merge_req_source;
    wire [`RNV_FTL_SECTS_PER_UNIT-1:0]                 merge_req_sectors;
    wire                                               merge_done_valid;
    wire                                               abort_busy;

    // Host slots
    wire                                               credit_avail;
    wire                                               credit_take;
    wire                                               credit_drop;
    wire                                               hsl_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hsl_slot;
    wire                                               hsl_take;
    wire                                               rsl_req_valid;
    wire                                               rsl_req_ready;
    wire                                               rsl_rsp_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         rsl_rsp_slot;
    wire                                               crel_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         crel_slot;
    wire                                               hrel_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         hrel_slot;
    wire                                               unpin_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         unpin_slot;
    wire                                               hbw_valid;
    wire                                               hbw_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         hbw_slot;
    wire [`RNV_FTL_BEAT_W-1:0]                         hbw_beat;
    wire [`RNV_FTL_DATA_W-1:0]                         hbw_data;
    wire                                               hbr_req_valid;
    wire                                               hbr_req_ready;
    wire [`RNV_FTL_SLOT_W-1:0]                         hbr_req_slot;
    wire [`RNV_FTL_BEAT_W-1:0]                         hbr_req_beat;
    wire                                               hbr_rsp_valid;
    wire [`RNV_FTL_DATA_W-1:0]                         hbr_rsp_data;

    // Segment residency
    wire                                               miss_valid;
    wire                                               miss_ready;
    wire [`RNV_FTL_SEG_W-1:0]                          miss_seg;
    wire [1:0]                                         slock_valid;
    wire [2*`RNV_FTL_SEG_W-1:0]                        slock_seg;
    wire [1:0]                                         slock_busy;
    wire                                               dirty_valid;
    wire [`RNV_FTL_FRAME_W-1:0]                        dirty_frame;
    wire                                               seq_take;
    wire                                               mcm_req_valid;
    wire                                               mcm_req_ready;
    wire [`RNV_FTL_MCM_W-1:0]                          mcm_req_cmd;
    wire [`RNV_FTL_MAP_ADDR_W-1:0]                     mcm_req_addr;
    wire [`RNV_FTL_MAP_DATA_W-1:0]                     mcm_req_data;
    wire [`RNV_FTL_SLOT_W-1:0]                         mcm_req_slot;
    wire                                               mcm_rsp_valid;
    wire [`RNV_FTL_MAP_DATA_W-1:0]                     mcm_rsp_data;
    wire                                               vpcm_valid;
    wire                                               vpcm_ready;
    wire                                               vpcm_inc;
    wire [`RNV_FTL_SB_W-1:0]                           vpcm_inc_sb;
    wire                                               vpcm_dec;
    wire [`RNV_FTL_SB_W-1:0]                           vpcm_dec_sb;

    // Pages
    wire                                               pg_req_valid;
    wire                                               pg_req_ready;
    wire [`RNV_FTL_PPAGE_W-1:0]                        pg_req_page;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] pg_req_slots;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0]                 pg_req_pads;
    wire [`RNV_FTL_STREAM_W-1:0]                       pg_req_stream;
    wire                                               pg_done_valid;
    wire [`RNV_FTL_PPAGE_W-1:0]                        pg_done_page;
    wire [`RNV_FTL_FST_W-1:0]                          pg_done_status;
    wire                                               meta_rd_valid;
    wire [`RNV_FTL_SLOT_W-1:0]                         meta_rd_slot;
    wire [`RNV_FTL_META_W-1:0]                         meta_rd_data;

    // Tables and victims
    wire                                               tbl_req_valid;
    wire                                               tbl_req_ready;
    wire                                               tbl_req_write;
    wire [`RNV_FTL_SB_W-1:0]                           tbl_req_sb;
    wire [63:0]                                        tbl_req_entry;
    wire                                               tbl_rsp_valid;
    wire [63:0]                                        tbl_rsp_entry;
    wire                                               free_push_valid;
    wire                                               free_push_ready;
    wire [`RNV_FTL_SB_W-1:0]                           free_push_sb;
    wire [`RNV_FTL_SB_W:0]                             free_count;
    wire                                               gcop_req_valid;
    wire                                               gcop_req_ready;
    wire [`RNV_FTL_GCOP_W-1:0]                         gcop_req_cmd;
    wire [`RNV_FTL_PPAGE_W-1:0]                        gcop_req_page;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0]                 gcop_req_units;
    wire [`RNV_FTL_MAP_PAGE_W-1:0]                     gcop_req_addr;
    wire [31:0]                                        gcop_req_name;
    wire                                               gcop_done_valid;
    wire [`RNV_FTL_FST_W-1:0]                          gcop_done_status;
    wire [`RNV_FTL_RST_W-1:0]                          gcop_raw_dstat;
    wire [`RNV_FTL_RST_W-1:0]                          gcop_raw_mstat;
    wire [`RNV_FTL_META_W-1:0]                         gcop_raw_meta;
    wire                                               gc_evt_valid;
    wire [`RNV_FTL_EVT_W-1:0]                          gc_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0]                    gc_evt_value;
    wire                                               cnt_erase;
    wire                                               gc_active;
    wire                                               vic_req_valid;
    wire                                               vic_req_ready;
    wire                                               vic_req_named;
    wire [`RNV_FTL_SB_W-1:0]                           vic_req_sb;
    wire [`RNV_FTL_VPC_W-1:0]                          vic_req_room;
    wire [`RNV_FTL_FREE_UNITS_W-1:0]                   free_units;
    wire [`RNV_FTL_VPC_W-1:0]                          gc_stream_room;

    // Map-unit re-placement
    wire                                               mrp_req_valid;
    wire                                               mrp_req_ready;
    wire [`RNV_FTL_SEG_W-1:0]                          mrp_req_seg;
    wire [`RNV_FTL_PPN_W-1:0]                          mrp_req_old;
    wire [`RNV_FTL_PPN_W-1:0]                          mrp_req_new;
    wire                                               mrp_rsp_valid;
    wire                                               mrp_rsp_ok;
    wire                                               vic_rsp_valid;
    wire                                               vic_rsp_found;
    wire [`RNV_FTL_SB_W-1:0]                           vic_rsp_sb;
    wire [`RNV_FTL_VPC_W-1:0]                          vic_rsp_vpc;
    wire [`RNV_FTL_NUM_DIES-1:0]                       vic_rsp_dies;
    wire                                               vic_rsp_map;
    wire                                               vic_zero;
    wire                                               sbu_valid;
    wire                                               sbu_ready;
    wire                                               sbu_free;
    wire [`RNV_FTL_SB_W-1:0]                           sbu_sb;
    wire [`RNV_FTL_NUM_DIES-1:0]                       sbu_dies;

    // Firmware registers
    rnv_ftl_regs u_regs (
        .clk              (clk),
        .rst              (rst),
        .gcop_raw_dstat   (gcop_raw_dstat),
        .gcop_raw_mstat   (gcop_raw_mstat),
        .gcop_raw_meta    (gcop_raw_meta),
        .s_fw_awaddr      (s_fw_awaddr),
        .s_fw_awvalid     (s_fw_awvalid),
        .s_fw_awready     (s_fw_awready),
        .s_fw_wdata       (s_fw_wdata),
        .s_fw_wstrb       (s_fw_wstrb),
        .s_fw_wvalid      (s_fw_wvalid),
        .s_fw_wready      (s_fw_wready),
        .s_fw_bresp       (s_fw_bresp),
        .s_fw_bvalid      (s_fw_bvalid),
        .s_fw_bready      (s_fw_bready),
        .s_fw_araddr      (s_fw_araddr),
        .s_fw_arvalid     (s_fw_arvalid),
        .s_fw_arready     (s_fw_arready),
        .s_fw_rdata       (s_fw_rdata),
        .s_fw_rresp       (s_fw_rresp),
        .s_fw_rvalid      (s_fw_rvalid),
        .s_fw_rready      (s_fw_rready),
        .fw_irq           (fw_irq),
        .cfg_enable       (cfg_enable),
        .cfg_pause        (cfg_pause),
        .cfg_lbads        (cfg_lbads),
        .cfg_capacity     (cfg_capacity),
        .cfg_last_page    (cfg_last_page),
        .cfg_die_mask     (cfg_die_mask),
        .cfg_wm_start     (cfg_wm_start),
        .cfg_wm_stop      (cfg_wm_stop),
        .cfg_wm_urgent    (cfg_wm_urgent),
        .cfg_wm_reserve   (cfg_wm_reserve),
        .cfg_bucket_shift (cfg_bucket_shift),
        .cfg_idle_time    (cfg_idle_time),
        .cfg_dir_base     (cfg_dir_base),
        .cfg_ftab_base    (cfg_ftab_base),
        .cfg_frame_base   (cfg_frame_base),
        .cfg_frames       (cfg_frames),
        .cfg_seq_load     (cfg_seq_load),
        .cfg_seq_value    (cfg_seq_value),
        .cmd_idle         (cmd_idle),
        .map_idle         (map_idle),
        .mcache_idle      (mcache_idle),
        .alloc_idle       (alloc_idle),
        .fsched_idle      (fsched_idle),
        .map_seq          (map_seq),
        .map_fatal        (map_fatal),
        .read_only        (read_only),
        .cmd_evt_valid    (cmd_evt_valid),
        .cmd_evt_type     (cmd_evt_type),
        .cmd_evt_value    (cmd_evt_value),
        .map_evt_valid    (map_evt_valid),
        .map_evt_type     (map_evt_type),
        .map_evt_value    (map_evt_value),
        .mcache_evt_valid (mcache_evt_valid),
        .mcache_evt_type  (mcache_evt_type),
        .mcache_evt_value (mcache_evt_value),
        .alloc_evt_valid  (alloc_evt_valid),
        .alloc_evt_type   (alloc_evt_type),
        .alloc_evt_value  (alloc_evt_value),
        .cnt_host_read    (cnt_host_read),
        .cnt_host_write   (cnt_host_write),
        .cnt_gc_unit      (cnt_gc_unit),
        .cnt_map_unit     (cnt_map_unit),
        .rop_req_valid    (rop_req_valid),
        .rop_req_ready    (rop_req_ready),
        .rop_req_op       (rop_req_op),
        .rop_req_lpn      (rop_req_lpn),
        .rop_req_count    (rop_req_count),
        .rop_done_valid   (rop_done_valid),
        .rop_done_err     (rop_done_err),
        .fall_req_valid   (fall_req_valid),
        .fall_req_ready   (fall_req_ready),
        .fall_done_valid  (fall_done_valid),
        .tbl_req_valid    (tbl_req_valid),
        .tbl_req_ready    (tbl_req_ready),
        .tbl_req_write    (tbl_req_write),
        .tbl_req_sb       (tbl_req_sb),
        .tbl_req_entry    (tbl_req_entry),
        .tbl_rsp_valid    (tbl_rsp_valid),
        .tbl_rsp_entry    (tbl_rsp_entry),
        .free_push_valid  (free_push_valid),
        .free_push_ready  (free_push_ready),
        .free_push_sb     (free_push_sb),
        .free_count       (free_count),
        .gcop_req_valid   (gcop_req_valid),
        .gcop_req_ready   (gcop_req_ready),
        .gcop_req_cmd     (gcop_req_cmd),
        .gcop_req_page    (gcop_req_page),
        .gcop_req_units   (gcop_req_units),
        .gcop_req_addr    (gcop_req_addr),
        .gcop_req_name    (gcop_req_name),
        .gcop_done_valid  (gcop_done_valid),
        .gcop_done_status (gcop_done_status),
        .gc_evt_valid     (gc_evt_valid),
        .gc_evt_type      (gc_evt_type),
        .gc_evt_value     (gc_evt_value),
        .cnt_erase        (cnt_erase),
        .gc_active        (gc_active)
    );

    // Command front end
    rnv_ftl_cmd u_cmd (
        .clk                 (clk),
        .rst                 (rst),
        .s_media_cmd_valid   (s_media_cmd_valid),
        .s_media_cmd_ready   (s_media_cmd_ready),
        .s_media_cmd_tag     (s_media_cmd_tag),
        .s_media_cmd_opcode  (s_media_cmd_opcode),
        .s_media_cmd_nsid    (s_media_cmd_nsid),
        .s_media_cmd_slba    (s_media_cmd_slba),
        .s_media_cmd_cdw12   (s_media_cmd_cdw12),
        .s_media_cmd_cdw13   (s_media_cmd_cdw13),
        .s_media_cmd_cdw14   (s_media_cmd_cdw14),
        .s_media_cmd_cdw15   (s_media_cmd_cdw15),
        .s_media_cmd_len     (s_media_cmd_len),
        .m_media_done_valid  (m_media_done_valid),
        .m_media_done_ready  (m_media_done_ready),
        .m_media_done_tag    (m_media_done_tag),
        .m_media_done_status (m_media_done_status),
        .media_abort_req     (media_abort_req),
        .media_abort_ack     (media_abort_ack),
        .cfg_enable          (cfg_enable),
        .cfg_pause           (cfg_pause),
        .cfg_lbads           (cfg_lbads),
        .cfg_capacity        (cfg_capacity),
        .cmd_idle            (cmd_idle),
        .map_fatal           (map_fatal),
        .read_only           (read_only),
        .cmd_evt_valid       (cmd_evt_valid),
        .cmd_evt_type        (cmd_evt_type),
        .cmd_evt_value       (cmd_evt_value),
        .cnt_host_read       (cnt_host_read),
        .cnt_host_write      (cnt_host_write),
        .rop_req_valid       (rop_req_valid),
        .rop_req_ready       (rop_req_ready),
        .rop_req_op          (rop_req_op),
        .rop_req_lpn         (rop_req_lpn),
        .rop_req_count       (rop_req_count),
        .rop_done_valid      (rop_done_valid),
        .rop_done_err        (rop_done_err),
        .hm_req_valid        (hm_req_valid),
        .hm_req_ready        (hm_req_ready),
        .hm_req_op           (hm_req_op),
        .hm_req_lpn          (hm_req_lpn),
        .hm_req_new          (hm_req_new),
        .hm_req_id           (hm_req_id),
        .hm_rsp_valid        (hm_rsp_valid),
        .hm_rsp_id           (hm_rsp_id),
        .hm_rsp_old          (hm_rsp_old),
        .hm_rsp_seq          (hm_rsp_seq),
        .hp_req_valid        (hp_req_valid),
        .hp_req_ready        (hp_req_ready),
        .hp_req_slot         (hp_req_slot),
        .hp_req_name         (hp_req_name),
        .hp_rsp_valid        (hp_rsp_valid),
        .hp_rsp_slot         (hp_rsp_slot),
        .hp_rsp_ppn          (hp_rsp_ppn),
        .hp_pos_valid        (hp_pos_valid),
        .hp_pos_slot         (hp_pos_slot),
        .hp_pos_pad          (hp_pos_pad),
        .hp_pos_seq          (hp_pos_seq),
        .hfl_req_valid       (hfl_req_valid),
        .hfl_req_ready       (hfl_req_ready),
        .hfl_req_streams     (hfl_req_streams),
        .hfl_done_valid      (hfl_done_valid),
        .opq_req_valid       (opq_req_valid),
        .opq_req_ready       (opq_req_ready),
        .opq_req_ppn         (opq_req_ppn),
        .opq_rsp_valid       (opq_rsp_valid),
        .opq_rsp_hit         (opq_rsp_hit),
        .opq_rsp_slot        (opq_rsp_slot),
        .gfn_req_valid       (gfn_req_valid),
        .gfn_req_ready       (gfn_req_ready),
        .gfn_done_valid      (gfn_done_valid),
        .afn_req_valid       (afn_req_valid),
        .afn_req_ready       (afn_req_ready),
        .afn_done_valid      (afn_done_valid),
        .hrd_req_valid       (hrd_req_valid),
        .hrd_req_ready       (hrd_req_ready),
        .hrd_req_page        (hrd_req_page),
        .hrd_req_units       (hrd_req_units),
        .hrd_req_slots       (hrd_req_slots),
        .hrd_req_sectors     (hrd_req_sectors),
        .hrd_rsp_valid       (hrd_rsp_valid),
        .hrd_rsp_slot        (hrd_rsp_slot),
        .hrd_rsp_dstat       (hrd_rsp_dstat),
        .chk_req_valid       (chk_req_valid),
        .chk_req_ready       (chk_req_ready),
        .chk_req_tag         (chk_req_tag),
        .chk_req_chunk       (chk_req_chunk),
        .chk_rsp_valid       (chk_rsp_valid),
        .chk_rsp_keep        (chk_rsp_keep),
        .chk_rsp_first       (chk_rsp_first),
        .chk_rsp_count       (chk_rsp_count),
        .hin_valid           (hin_valid),
        .hin_slot            (hin_slot),
        .hin_flag            (hin_flag),
        .rout_req_valid      (rout_req_valid),
        .rout_req_ready      (rout_req_ready),
        .rout_req_tag        (rout_req_tag),
        .rout_req_chunk      (rout_req_chunk),
        .rout_req_zero       (rout_req_zero),
        .rout_req_slot       (rout_req_slot),
        .rout_req_release    (rout_req_release),
        .rout_req_first      (rout_req_first),
        .rout_req_count      (rout_req_count),
        .rout_done_valid     (rout_done_valid),
        .rout_done_tag       (rout_done_tag),
        .merge_req_valid     (merge_req_valid),
        .merge_req_ready     (merge_req_ready),
        .merge_req_slot      (merge_req_slot),
        .merge_req_copy      (merge_req_copy),
        .merge_req_source    (merge_req_source),
        .merge_req_sectors   (merge_req_sectors),
        .merge_done_valid    (merge_done_valid),
        .abort_busy          (abort_busy),
        .rsl_req_valid       (rsl_req_valid),
        .rsl_req_ready       (rsl_req_ready),
        .rsl_rsp_valid       (rsl_rsp_valid),
        .rsl_rsp_slot        (rsl_rsp_slot),
        .crel_valid          (crel_valid),
        .crel_slot           (crel_slot)
    );

    // Host data
    rnv_ftl_hdata u_hdata (
        .clk               (clk),
        .rst               (rst),
        .s_axis_h2m_tvalid (s_axis_h2m_tvalid),
        .s_axis_h2m_tready (s_axis_h2m_tready),
        .s_axis_h2m_tdata  (s_axis_h2m_tdata),
        .s_axis_h2m_tid    (s_axis_h2m_tid),
        .s_axis_h2m_tuser  (s_axis_h2m_tuser),
        .s_axis_h2m_tlast  (s_axis_h2m_tlast),
        .h2m_credit        (h2m_credit),
        .m_axis_m2h_tvalid (m_axis_m2h_tvalid),
        .m_axis_m2h_tready (m_axis_m2h_tready),
        .m_axis_m2h_tdata  (m_axis_m2h_tdata),
        .m_axis_m2h_tid    (m_axis_m2h_tid),
        .m_axis_m2h_tuser  (m_axis_m2h_tuser),
        .m_axis_m2h_tlast  (m_axis_m2h_tlast),
        .cfg_enable        (cfg_enable),
        .cfg_lbads         (cfg_lbads),
        .chk_req_valid     (chk_req_valid),
        .chk_req_ready     (chk_req_ready),
        .chk_req_tag       (chk_req_tag),
        .chk_req_chunk     (chk_req_chunk),
        .chk_rsp_valid     (chk_rsp_valid),
        .chk_rsp_keep      (chk_rsp_keep),
        .chk_rsp_first     (chk_rsp_first),
        .chk_rsp_count     (chk_rsp_count),
        .hin_valid         (hin_valid),
        .hin_slot          (hin_slot),
        .hin_flag          (hin_flag),
        .rout_req_valid    (rout_req_valid),
        .rout_req_ready    (rout_req_ready),
        .rout_req_tag      (rout_req_tag),
        .rout_req_chunk    (rout_req_chunk),
        .rout_req_zero     (rout_req_zero),
        .rout_req_slot     (rout_req_slot),
        .rout_req_release  (rout_req_release),
        .rout_req_first    (rout_req_first),
        .rout_req_count    (rout_req_count),
        .rout_done_valid   (rout_done_valid),
        .rout_done_tag     (rout_done_tag),
        .merge_req_valid   (merge_req_valid),
        .merge_req_ready   (merge_req_ready),
        .merge_req_slot    (merge_req_slot),
        .merge_req_copy    (merge_req_copy),
        .merge_req_source  (merge_req_source),
        .merge_req_sectors (merge_req_sectors),
        .merge_done_valid  (merge_done_valid),
        .abort_busy        (abort_busy),
        .credit_avail      (credit_avail),
        .credit_take       (credit_take),
        .credit_drop       (credit_drop),
        .hsl_valid         (hsl_valid),
        .hsl_slot          (hsl_slot),
        .hsl_take          (hsl_take),
        .hrel_valid        (hrel_valid),
        .hrel_slot         (hrel_slot),
        .unpin_valid       (unpin_valid),
        .unpin_slot        (unpin_slot),
        .hbw_valid         (hbw_valid),
        .hbw_ready         (hbw_ready),
        .hbw_slot          (hbw_slot),
        .hbw_beat          (hbw_beat),
        .hbw_data          (hbw_data),
        .hbr_req_valid     (hbr_req_valid),
        .hbr_req_ready     (hbr_req_ready),
        .hbr_req_slot      (hbr_req_slot),
        .hbr_req_beat      (hbr_req_beat),
        .hbr_rsp_valid     (hbr_rsp_valid),
        .hbr_rsp_data      (hbr_rsp_data)
    );

    // Data buffer
    rnv_ftl_buf u_buf (
        .clk            (clk),
        .rst            (rst),
        .gsl_req_valid  (gsl_req_valid),
        .gsl_req_ready  (gsl_req_ready),
        .gsl_req_class  (gsl_req_class),
        .gsl_rsp_valid  (gsl_rsp_valid),
        .gsl_rsp_slot   (gsl_rsp_slot),
        .msl_req_valid  (msl_req_valid),
        .msl_req_ready  (msl_req_ready),
        .msl_rsp_valid  (msl_rsp_valid),
        .msl_rsp_slot   (msl_rsp_slot),
        .grel_valid     (grel_valid),
        .grel_slot      (grel_slot),
        .mrel_valid     (mrel_valid),
        .mrel_slot      (mrel_slot),
        .arel_valid     (arel_valid),
        .arel_slot      (arel_slot),
        .pin_valid      (pin_valid),
        .pin_slot       (pin_slot),
        .fbw_valid      (fbw_valid),
        .fbw_ready      (fbw_ready),
        .fbw_slot       (fbw_slot),
        .fbw_beat       (fbw_beat),
        .fbw_data       (fbw_data),
        .fbr_req_valid  (fbr_req_valid),
        .fbr_req_ready  (fbr_req_ready),
        .fbr_req_slot   (fbr_req_slot),
        .fbr_req_beat   (fbr_req_beat),
        .fbr_rsp_valid  (fbr_rsp_valid),
        .fbr_rsp_data   (fbr_rsp_data),
        .mbuf_req_valid (mbuf_req_valid),
        .mbuf_req_ready (mbuf_req_ready),
        .mbuf_req_write (mbuf_req_write),
        .mbuf_req_slot  (mbuf_req_slot),
        .mbuf_req_beat  (mbuf_req_beat),
        .mbuf_req_data  (mbuf_req_data),
        .mbuf_rsp_valid (mbuf_rsp_valid),
        .mbuf_rsp_data  (mbuf_rsp_data),
        .credit_avail   (credit_avail),
        .credit_take    (credit_take),
        .credit_drop    (credit_drop),
        .hsl_valid      (hsl_valid),
        .hsl_slot       (hsl_slot),
        .hsl_take       (hsl_take),
        .rsl_req_valid  (rsl_req_valid),
        .rsl_req_ready  (rsl_req_ready),
        .rsl_rsp_valid  (rsl_rsp_valid),
        .rsl_rsp_slot   (rsl_rsp_slot),
        .crel_valid     (crel_valid),
        .crel_slot      (crel_slot),
        .hrel_valid     (hrel_valid),
        .hrel_slot      (hrel_slot),
        .unpin_valid    (unpin_valid),
        .unpin_slot     (unpin_slot),
        .hbw_valid      (hbw_valid),
        .hbw_ready      (hbw_ready),
        .hbw_slot       (hbw_slot),
        .hbw_beat       (hbw_beat),
        .hbw_data       (hbw_data),
        .hbr_req_valid  (hbr_req_valid),
        .hbr_req_ready  (hbr_req_ready),
        .hbr_req_slot   (hbr_req_slot),
        .hbr_req_beat   (hbr_req_beat),
        .hbr_rsp_valid  (hbr_rsp_valid),
        .hbr_rsp_data   (hbr_rsp_data)
    );

    // Map engine
    rnv_ftl_map u_map (
        .clk              (clk),
        .rst              (rst),
        .m_map_awid       (m_map_awid),
        .m_map_awaddr     (m_map_awaddr),
        .m_map_awlen      (m_map_awlen),
        .m_map_awsize     (m_map_awsize),
        .m_map_awburst    (m_map_awburst),
        .m_map_awvalid    (m_map_awvalid),
        .m_map_awready    (m_map_awready),
        .m_map_wdata      (m_map_wdata),
        .m_map_wstrb      (m_map_wstrb),
        .m_map_wlast      (m_map_wlast),
        .m_map_wvalid     (m_map_wvalid),
        .m_map_wready     (m_map_wready),
        .m_map_bid        (m_map_bid),
        .m_map_bresp      (m_map_bresp),
        .m_map_bvalid     (m_map_bvalid),
        .m_map_bready     (m_map_bready),
        .m_map_arid       (m_map_arid),
        .m_map_araddr     (m_map_araddr),
        .m_map_arlen      (m_map_arlen),
        .m_map_arsize     (m_map_arsize),
        .m_map_arburst    (m_map_arburst),
        .m_map_arvalid    (m_map_arvalid),
        .m_map_arready    (m_map_arready),
        .m_map_rid        (m_map_rid),
        .m_map_rdata      (m_map_rdata),
        .m_map_rresp      (m_map_rresp),
        .m_map_rlast      (m_map_rlast),
        .m_map_rvalid     (m_map_rvalid),
        .m_map_rready     (m_map_rready),
        .cfg_dir_base     (cfg_dir_base),
        .cfg_ftab_base    (cfg_ftab_base),
        .cfg_frame_base   (cfg_frame_base),
        .cfg_seq_load     (cfg_seq_load),
        .cfg_seq_value    (cfg_seq_value),
        .map_idle         (map_idle),
        .map_seq          (map_seq),
        .map_fatal        (map_fatal),
        .map_evt_valid    (map_evt_valid),
        .map_evt_type     (map_evt_type),
        .map_evt_value    (map_evt_value),
        .hm_req_valid     (hm_req_valid),
        .hm_req_ready     (hm_req_ready),
        .hm_req_op        (hm_req_op),
        .hm_req_lpn       (hm_req_lpn),
        .hm_req_new       (hm_req_new),
        .hm_req_id        (hm_req_id),
        .hm_rsp_valid     (hm_rsp_valid),
        .hm_rsp_id        (hm_rsp_id),
        .hm_rsp_old       (hm_rsp_old),
        .hm_rsp_seq       (hm_rsp_seq),
        .gm_req_valid     (gm_req_valid),
        .gm_req_ready     (gm_req_ready),
        .gm_req_op        (gm_req_op),
        .gm_req_lpn       (gm_req_lpn),
        .gm_req_new       (gm_req_new),
        .gm_req_cmp       (gm_req_cmp),
        .gm_req_id        (gm_req_id),
        .gm_rsp_valid     (gm_rsp_valid),
        .gm_rsp_id        (gm_rsp_id),
        .gm_rsp_old       (gm_rsp_old),
        .gm_rsp_ok        (gm_rsp_ok),
        .gm_rsp_seq       (gm_rsp_seq),
        .am_req_valid     (am_req_valid),
        .am_req_ready     (am_req_ready),
        .am_req_op        (am_req_op),
        .am_req_lpn       (am_req_lpn),
        .am_req_new       (am_req_new),
        .am_req_cmp       (am_req_cmp),
        .am_req_id        (am_req_id),
        .am_rsp_valid     (am_rsp_valid),
        .am_rsp_id        (am_rsp_id),
        .am_rsp_old       (am_rsp_old),
        .am_rsp_ok        (am_rsp_ok),
        .am_rsp_seq       (am_rsp_seq),
        .vpc_valid        (vpc_valid),
        .vpc_ready        (vpc_ready),
        .vpc_inc          (vpc_inc),
        .vpc_inc_sb       (vpc_inc_sb),
        .vpc_dec          (vpc_dec),
        .vpc_dec_sb       (vpc_dec_sb),
        .rmove_req_valid  (rmove_req_valid),
        .rmove_req_ready  (rmove_req_ready),
        .rmove_req_dir    (rmove_req_dir),
        .rmove_req_slot   (rmove_req_slot),
        .rmove_req_addr   (rmove_req_addr),
        .rmove_done_valid (rmove_done_valid),
        .rmove_done_err   (rmove_done_err),
        .mbuf_req_valid   (mbuf_req_valid),
        .mbuf_req_ready   (mbuf_req_ready),
        .mbuf_req_write   (mbuf_req_write),
        .mbuf_req_slot    (mbuf_req_slot),
        .mbuf_req_beat    (mbuf_req_beat),
        .mbuf_req_data    (mbuf_req_data),
        .mbuf_rsp_valid   (mbuf_rsp_valid),
        .mbuf_rsp_data    (mbuf_rsp_data),
        .miss_valid       (miss_valid),
        .miss_ready       (miss_ready),
        .miss_seg         (miss_seg),
        .slock_valid      (slock_valid),
        .slock_seg        (slock_seg),
        .slock_busy       (slock_busy),
        .dirty_valid      (dirty_valid),
        .dirty_frame      (dirty_frame),
        .seq_take         (seq_take),
        .mcm_req_valid    (mcm_req_valid),
        .mcm_req_ready    (mcm_req_ready),
        .mcm_req_cmd      (mcm_req_cmd),
        .mcm_req_addr     (mcm_req_addr),
        .mcm_req_data     (mcm_req_data),
        .mcm_req_slot     (mcm_req_slot),
        .mcm_rsp_valid    (mcm_rsp_valid),
        .mcm_rsp_data     (mcm_rsp_data),
        .vpcm_valid       (vpcm_valid),
        .vpcm_ready       (vpcm_ready),
        .vpcm_inc         (vpcm_inc),
        .vpcm_inc_sb      (vpcm_inc_sb),
        .vpcm_dec         (vpcm_dec),
        .vpcm_dec_sb      (vpcm_dec_sb)
    );

    // Map cache
    rnv_ftl_mcache u_mcache (
        .clk              (clk),
        .rst              (rst),
        .cfg_enable       (cfg_enable),
        .cfg_frames       (cfg_frames),
        .mcache_idle      (mcache_idle),
        .map_fatal        (map_fatal),
        .mcache_evt_valid (mcache_evt_valid),
        .mcache_evt_type  (mcache_evt_type),
        .mcache_evt_value (mcache_evt_value),
        .fall_req_valid   (fall_req_valid),
        .fall_req_ready   (fall_req_ready),
        .fall_done_valid  (fall_done_valid),
        .gseg_req_valid   (gseg_req_valid),
        .gseg_req_ready   (gseg_req_ready),
        .gseg_req_slot    (gseg_req_slot),
        .gseg_req_seg     (gseg_req_seg),
        .gseg_req_ppn     (gseg_req_ppn),
        .gseg_req_lost    (gseg_req_lost),
        .gseg_rsp_valid   (gseg_rsp_valid),
        .gseg_rsp_slot    (gseg_rsp_slot),
        .gseg_rsp_taken   (gseg_rsp_taken),
        .mp_req_valid     (mp_req_valid),
        .mp_req_ready     (mp_req_ready),
        .mp_req_slot      (mp_req_slot),
        .mp_req_name      (mp_req_name),
        .mp_rsp_valid     (mp_rsp_valid),
        .mp_rsp_slot      (mp_rsp_slot),
        .mp_rsp_ppn       (mp_rsp_ppn),
        .mp_pos_valid     (mp_pos_valid),
        .mp_pos_slot      (mp_pos_slot),
        .mp_pos_pad       (mp_pos_pad),
        .mp_pos_seq       (mp_pos_seq),
        .mfl_req_valid    (mfl_req_valid),
        .mfl_req_ready    (mfl_req_ready),
        .mfl_req_streams  (mfl_req_streams),
        .mfl_done_valid   (mfl_done_valid),
        .mrd_req_valid    (mrd_req_valid),
        .mrd_req_ready    (mrd_req_ready),
        .mrd_req_ppn      (mrd_req_ppn),
        .mrd_req_slot     (mrd_req_slot),
        .mrd_rsp_valid    (mrd_rsp_valid),
        .mrd_rsp_slot     (mrd_rsp_slot),
        .mrd_rsp_dstat    (mrd_rsp_dstat),
        .mrd_rsp_mstat    (mrd_rsp_mstat),
        .mrd_rsp_meta     (mrd_rsp_meta),
        .msl_req_valid    (msl_req_valid),
        .msl_req_ready    (msl_req_ready),
        .msl_rsp_valid    (msl_rsp_valid),
        .msl_rsp_slot     (msl_rsp_slot),
        .mrel_valid       (mrel_valid),
        .mrel_slot        (mrel_slot),
        .miss_valid       (miss_valid),
        .miss_ready       (miss_ready),
        .miss_seg         (miss_seg),
        .slock_valid      (slock_valid),
        .slock_seg        (slock_seg),
        .slock_busy       (slock_busy),
        .dirty_valid      (dirty_valid),
        .dirty_frame      (dirty_frame),
        .seq_take         (seq_take),
        .map_seq          (map_seq),
        .mrp_req_valid    (mrp_req_valid),
        .mrp_req_ready    (mrp_req_ready),
        .mrp_req_seg      (mrp_req_seg),
        .mrp_req_old      (mrp_req_old),
        .mrp_req_new      (mrp_req_new),
        .mrp_rsp_valid    (mrp_rsp_valid),
        .mrp_rsp_ok       (mrp_rsp_ok),
        .mcm_req_valid    (mcm_req_valid),
        .mcm_req_ready    (mcm_req_ready),
        .mcm_req_cmd      (mcm_req_cmd),
        .mcm_req_addr     (mcm_req_addr),
        .mcm_req_data     (mcm_req_data),
        .mcm_req_slot     (mcm_req_slot),
        .mcm_rsp_valid    (mcm_rsp_valid),
        .mcm_rsp_data     (mcm_rsp_data),
        .vpcm_valid       (vpcm_valid),
        .vpcm_ready       (vpcm_ready),
        .vpcm_inc         (vpcm_inc),
        .vpcm_inc_sb      (vpcm_inc_sb),
        .vpcm_dec         (vpcm_dec),
        .vpcm_dec_sb      (vpcm_dec_sb)
    );

    // Write allocator
    rnv_ftl_alloc u_alloc (
        .clk                (clk),
        .rst                (rst),
        .cfg_pause          (cfg_pause),
        .cfg_wm_reserve     (cfg_wm_reserve),
        .free_count         (free_count),
        .cfg_enable         (cfg_enable),
        .cfg_last_page      (cfg_last_page),
        .cfg_idle_time      (cfg_idle_time),
        .alloc_idle         (alloc_idle),
        .map_fatal          (map_fatal),
        .alloc_evt_valid    (alloc_evt_valid),
        .alloc_evt_type     (alloc_evt_type),
        .alloc_evt_value    (alloc_evt_value),
        .cnt_gc_unit        (cnt_gc_unit),
        .cnt_map_unit       (cnt_map_unit),
        .am_req_valid       (am_req_valid),
        .am_req_ready       (am_req_ready),
        .am_req_op          (am_req_op),
        .am_req_lpn         (am_req_lpn),
        .am_req_new         (am_req_new),
        .am_req_cmp         (am_req_cmp),
        .am_req_id          (am_req_id),
        .am_rsp_valid       (am_rsp_valid),
        .am_rsp_id          (am_rsp_id),
        .am_rsp_old         (am_rsp_old),
        .am_rsp_ok          (am_rsp_ok),
        .am_rsp_seq         (am_rsp_seq),
        .hp_req_valid       (hp_req_valid),
        .hp_req_ready       (hp_req_ready),
        .hp_req_slot        (hp_req_slot),
        .hp_req_name        (hp_req_name),
        .hp_rsp_valid       (hp_rsp_valid),
        .hp_rsp_slot        (hp_rsp_slot),
        .hp_rsp_ppn         (hp_rsp_ppn),
        .hp_pos_valid       (hp_pos_valid),
        .hp_pos_slot        (hp_pos_slot),
        .hp_pos_pad         (hp_pos_pad),
        .hp_pos_seq         (hp_pos_seq),
        .gp_req_valid       (gp_req_valid),
        .gp_req_ready       (gp_req_ready),
        .gp_req_slot        (gp_req_slot),
        .gp_req_name        (gp_req_name),
        .gp_rsp_valid       (gp_rsp_valid),
        .gp_rsp_slot        (gp_rsp_slot),
        .gp_rsp_ppn         (gp_rsp_ppn),
        .gp_pos_valid       (gp_pos_valid),
        .gp_pos_slot        (gp_pos_slot),
        .gp_pos_pad         (gp_pos_pad),
        .gp_pos_seq         (gp_pos_seq),
        .mp_req_valid       (mp_req_valid),
        .mp_req_ready       (mp_req_ready),
        .mp_req_slot        (mp_req_slot),
        .mp_req_name        (mp_req_name),
        .mp_rsp_valid       (mp_rsp_valid),
        .mp_rsp_slot        (mp_rsp_slot),
        .mp_rsp_ppn         (mp_rsp_ppn),
        .mp_pos_valid       (mp_pos_valid),
        .mp_pos_slot        (mp_pos_slot),
        .mp_pos_pad         (mp_pos_pad),
        .mp_pos_seq         (mp_pos_seq),
        .hfl_req_valid      (hfl_req_valid),
        .hfl_req_ready      (hfl_req_ready),
        .hfl_req_streams    (hfl_req_streams),
        .hfl_done_valid     (hfl_done_valid),
        .gfl_req_valid      (gfl_req_valid),
        .gfl_req_ready      (gfl_req_ready),
        .gfl_req_streams    (gfl_req_streams),
        .gfl_done_valid     (gfl_done_valid),
        .mfl_req_valid      (mfl_req_valid),
        .mfl_req_ready      (mfl_req_ready),
        .mfl_req_streams    (mfl_req_streams),
        .mfl_done_valid     (mfl_done_valid),
        .opq_req_valid      (opq_req_valid),
        .opq_req_ready      (opq_req_ready),
        .opq_req_ppn        (opq_req_ppn),
        .opq_rsp_valid      (opq_rsp_valid),
        .opq_rsp_hit        (opq_rsp_hit),
        .opq_rsp_slot       (opq_rsp_slot),
        .afn_req_valid      (afn_req_valid),
        .afn_req_ready      (afn_req_ready),
        .afn_done_valid     (afn_done_valid),
        .sbq_req_valid      (sbq_req_valid),
        .sbq_req_ready      (sbq_req_ready),
        .sbq_req_stream     (sbq_req_stream),
        .sbq_rsp_valid      (sbq_rsp_valid),
        .sbq_rsp_sb         (sbq_rsp_sb),
        .sbq_rsp_dies       (sbq_rsp_dies),
        .sbc_valid          (sbc_valid),
        .sbc_sb             (sbc_sb),
        .pfail_valid        (pfail_valid),
        .pfail_sb           (pfail_sb),
        .pfail_die          (pfail_die),
        .pace_valid         (pace_valid),
        .pace_on            (pace_on),
        .pace_valid_units   (pace_valid_units),
        .pace_invalid_units (pace_invalid_units),
        .arel_valid         (arel_valid),
        .arel_slot          (arel_slot),
        .pin_valid          (pin_valid),
        .pin_slot           (pin_slot),
        .pg_req_valid       (pg_req_valid),
        .pg_req_ready       (pg_req_ready),
        .pg_req_page        (pg_req_page),
        .pg_req_slots       (pg_req_slots),
        .pg_req_pads        (pg_req_pads),
        .pg_req_stream      (pg_req_stream),
        .pg_done_valid      (pg_done_valid),
        .pg_done_page       (pg_done_page),
        .pg_done_status     (pg_done_status),
        .meta_rd_valid      (meta_rd_valid),
        .meta_rd_slot       (meta_rd_slot),
        .meta_rd_data       (meta_rd_data),
        .gc_stream_room     (gc_stream_room),
        .mrp_req_valid      (mrp_req_valid),
        .mrp_req_ready      (mrp_req_ready),
        .mrp_req_seg        (mrp_req_seg),
        .mrp_req_old        (mrp_req_old),
        .mrp_req_new        (mrp_req_new),
        .mrp_rsp_valid      (mrp_rsp_valid),
        .mrp_rsp_ok         (mrp_rsp_ok)
    );

    // Flash scheduler
    rnv_ftl_fsched u_fsched (
        .clk                 (clk),
        .rst                 (rst),
        .pace_valid          (pace_valid),
        .pace_on             (pace_on),
        .m_flash_cmd_valid   (m_flash_cmd_valid),
        .m_flash_cmd_ready   (m_flash_cmd_ready),
        .m_flash_cmd_id      (m_flash_cmd_id),
        .m_flash_cmd_op      (m_flash_cmd_op),
        .m_flash_cmd_die     (m_flash_cmd_die),
        .m_flash_cmd_block   (m_flash_cmd_block),
        .m_flash_cmd_page    (m_flash_cmd_page),
        .m_flash_cmd_units   (m_flash_cmd_units),
        .m_axis_fprog_tvalid (m_axis_fprog_tvalid),
        .m_axis_fprog_tready (m_axis_fprog_tready),
        .m_axis_fprog_tdata  (m_axis_fprog_tdata),
        .m_axis_fprog_tid    (m_axis_fprog_tid),
        .m_axis_fprog_tdest  (m_axis_fprog_tdest),
        .m_axis_fprog_tuser  (m_axis_fprog_tuser),
        .m_axis_fprog_tlast  (m_axis_fprog_tlast),
        .s_axis_fread_tvalid (s_axis_fread_tvalid),
        .s_axis_fread_tready (s_axis_fread_tready),
        .s_axis_fread_tdata  (s_axis_fread_tdata),
        .s_axis_fread_tid    (s_axis_fread_tid),
        .s_axis_fread_tdest  (s_axis_fread_tdest),
        .s_axis_fread_tuser  (s_axis_fread_tuser),
        .s_axis_fread_tlast  (s_axis_fread_tlast),
        .s_flash_done_valid  (s_flash_done_valid),
        .s_flash_done_ready  (s_flash_done_ready),
        .s_flash_done_id     (s_flash_done_id),
        .s_flash_done_status (s_flash_done_status),
        .fsched_idle         (fsched_idle),
        .hrd_req_valid       (hrd_req_valid),
        .hrd_req_ready       (hrd_req_ready),
        .hrd_req_page        (hrd_req_page),
        .hrd_req_units       (hrd_req_units),
        .hrd_req_slots       (hrd_req_slots),
        .hrd_req_sectors     (hrd_req_sectors),
        .hrd_rsp_valid       (hrd_rsp_valid),
        .hrd_rsp_slot        (hrd_rsp_slot),
        .hrd_rsp_dstat       (hrd_rsp_dstat),
        .mrd_req_valid       (mrd_req_valid),
        .mrd_req_ready       (mrd_req_ready),
        .mrd_req_ppn         (mrd_req_ppn),
        .mrd_req_slot        (mrd_req_slot),
        .mrd_rsp_valid       (mrd_rsp_valid),
        .mrd_rsp_slot        (mrd_rsp_slot),
        .mrd_rsp_dstat       (mrd_rsp_dstat),
        .mrd_rsp_mstat       (mrd_rsp_mstat),
        .mrd_rsp_meta        (mrd_rsp_meta),
        .gop_req_valid       (gop_req_valid),
        .gop_req_ready       (gop_req_ready),
        .gop_req_op          (gop_req_op),
        .gop_req_raw         (gop_req_raw),
        .gop_req_page        (gop_req_page),
        .gop_req_units       (gop_req_units),
        .gop_req_slots       (gop_req_slots),
        .gop_req_name        (gop_req_name),
        .gop_rsp_valid       (gop_rsp_valid),
        .gop_rsp_slot        (gop_rsp_slot),
        .gop_rsp_dstat       (gop_rsp_dstat),
        .gop_rsp_mstat       (gop_rsp_mstat),
        .gop_rsp_meta        (gop_rsp_meta),
        .gop_done_valid      (gop_done_valid),
        .gop_done_die        (gop_done_die),
        .gop_done_status     (gop_done_status),
        .fbw_valid           (fbw_valid),
        .fbw_ready           (fbw_ready),
        .fbw_slot            (fbw_slot),
        .fbw_beat            (fbw_beat),
        .fbw_data            (fbw_data),
        .fbr_req_valid       (fbr_req_valid),
        .fbr_req_ready       (fbr_req_ready),
        .fbr_req_slot        (fbr_req_slot),
        .fbr_req_beat        (fbr_req_beat),
        .fbr_rsp_valid       (fbr_rsp_valid),
        .fbr_rsp_data        (fbr_rsp_data),
        .pg_req_valid        (pg_req_valid),
        .pg_req_ready        (pg_req_ready),
        .pg_req_page         (pg_req_page),
        .pg_req_slots        (pg_req_slots),
        .pg_req_pads         (pg_req_pads),
        .pg_req_stream       (pg_req_stream),
        .pg_done_valid       (pg_done_valid),
        .pg_done_page        (pg_done_page),
        .pg_done_status      (pg_done_status),
        .meta_rd_valid       (meta_rd_valid),
        .meta_rd_slot        (meta_rd_slot),
        .meta_rd_data        (meta_rd_data)
    );

    // Superblock manager
    rnv_ftl_blk u_blk (
        .clk              (clk),
        .rst              (rst),
        .cfg_last_page    (cfg_last_page),
        .cfg_die_mask     (cfg_die_mask),
        .cfg_wm_reserve   (cfg_wm_reserve),
        .cfg_bucket_shift (cfg_bucket_shift),
        .vpc_valid        (vpc_valid),
        .vpc_ready        (vpc_ready),
        .vpc_inc          (vpc_inc),
        .vpc_inc_sb       (vpc_inc_sb),
        .vpc_dec          (vpc_dec),
        .vpc_dec_sb       (vpc_dec_sb),
        .sbq_req_valid    (sbq_req_valid),
        .sbq_req_ready    (sbq_req_ready),
        .sbq_req_stream   (sbq_req_stream),
        .sbq_rsp_valid    (sbq_rsp_valid),
        .sbq_rsp_sb       (sbq_rsp_sb),
        .sbq_rsp_dies     (sbq_rsp_dies),
        .sbc_valid        (sbc_valid),
        .sbc_sb           (sbc_sb),
        .pfail_valid      (pfail_valid),
        .pfail_sb         (pfail_sb),
        .pfail_die        (pfail_die),
        .tbl_req_valid    (tbl_req_valid),
        .tbl_req_ready    (tbl_req_ready),
        .tbl_req_write    (tbl_req_write),
        .tbl_req_sb       (tbl_req_sb),
        .tbl_req_entry    (tbl_req_entry),
        .tbl_rsp_valid    (tbl_rsp_valid),
        .tbl_rsp_entry    (tbl_rsp_entry),
        .free_push_valid  (free_push_valid),
        .free_push_ready  (free_push_ready),
        .free_push_sb     (free_push_sb),
        .free_count       (free_count),
        .free_units       (free_units),
        .vic_req_valid    (vic_req_valid),
        .vic_req_ready    (vic_req_ready),
        .vic_req_named    (vic_req_named),
        .vic_req_sb       (vic_req_sb),
        .vic_req_room     (vic_req_room),
        .vic_rsp_valid    (vic_rsp_valid),
        .vic_rsp_found    (vic_rsp_found),
        .vic_rsp_sb       (vic_rsp_sb),
        .vic_rsp_vpc      (vic_rsp_vpc),
        .vic_rsp_dies     (vic_rsp_dies),
        .vic_rsp_map      (vic_rsp_map),
        .vic_zero         (vic_zero),
        .sbu_valid        (sbu_valid),
        .sbu_ready        (sbu_ready),
        .sbu_free         (sbu_free),
        .sbu_sb           (sbu_sb),
        .sbu_dies         (sbu_dies)
    );

    // Garbage collector
    rnv_ftl_gc u_gc (
        .clk                (clk),
        .rst                (rst),
        .cfg_die_mask       (cfg_die_mask),
        .gcop_raw_dstat     (gcop_raw_dstat),
        .gcop_raw_mstat     (gcop_raw_mstat),
        .gcop_raw_meta      (gcop_raw_meta),
        .cfg_enable         (cfg_enable),
        .cfg_pause          (cfg_pause),
        .cfg_last_page      (cfg_last_page),
        .cfg_wm_start       (cfg_wm_start),
        .cfg_wm_stop        (cfg_wm_stop),
        .cfg_wm_urgent      (cfg_wm_urgent),
        .cfg_wm_reserve     (cfg_wm_reserve),
        .map_fatal          (map_fatal),
        .read_only          (read_only),
        .gm_req_valid       (gm_req_valid),
        .gm_req_ready       (gm_req_ready),
        .gm_req_op          (gm_req_op),
        .gm_req_lpn         (gm_req_lpn),
        .gm_req_new         (gm_req_new),
        .gm_req_cmp         (gm_req_cmp),
        .gm_req_id          (gm_req_id),
        .gm_rsp_valid       (gm_rsp_valid),
        .gm_rsp_id          (gm_rsp_id),
        .gm_rsp_old         (gm_rsp_old),
        .gm_rsp_ok          (gm_rsp_ok),
        .gm_rsp_seq         (gm_rsp_seq),
        .gseg_req_valid     (gseg_req_valid),
        .gseg_req_ready     (gseg_req_ready),
        .gseg_req_slot      (gseg_req_slot),
        .gseg_req_seg       (gseg_req_seg),
        .gseg_req_ppn       (gseg_req_ppn),
        .gseg_req_lost      (gseg_req_lost),
        .gseg_rsp_valid     (gseg_rsp_valid),
        .gseg_rsp_slot      (gseg_rsp_slot),
        .gseg_rsp_taken     (gseg_rsp_taken),
        .rmove_req_valid    (rmove_req_valid),
        .rmove_req_ready    (rmove_req_ready),
        .rmove_req_dir      (rmove_req_dir),
        .rmove_req_slot     (rmove_req_slot),
        .rmove_req_addr     (rmove_req_addr),
        .rmove_done_valid   (rmove_done_valid),
        .rmove_done_err     (rmove_done_err),
        .gp_req_valid       (gp_req_valid),
        .gp_req_ready       (gp_req_ready),
        .gp_req_slot        (gp_req_slot),
        .gp_req_name        (gp_req_name),
        .gp_rsp_valid       (gp_rsp_valid),
        .gp_rsp_slot        (gp_rsp_slot),
        .gp_rsp_ppn         (gp_rsp_ppn),
        .gp_pos_valid       (gp_pos_valid),
        .gp_pos_slot        (gp_pos_slot),
        .gp_pos_pad         (gp_pos_pad),
        .gp_pos_seq         (gp_pos_seq),
        .gfl_req_valid      (gfl_req_valid),
        .gfl_req_ready      (gfl_req_ready),
        .gfl_req_streams    (gfl_req_streams),
        .gfl_done_valid     (gfl_done_valid),
        .gfn_req_valid      (gfn_req_valid),
        .gfn_req_ready      (gfn_req_ready),
        .gfn_done_valid     (gfn_done_valid),
        .pace_valid         (pace_valid),
        .pace_on            (pace_on),
        .pace_valid_units   (pace_valid_units),
        .pace_invalid_units (pace_invalid_units),
        .gop_req_valid      (gop_req_valid),
        .gop_req_ready      (gop_req_ready),
        .gop_req_op         (gop_req_op),
        .gop_req_raw        (gop_req_raw),
        .gop_req_page       (gop_req_page),
        .gop_req_units      (gop_req_units),
        .gop_req_slots      (gop_req_slots),
        .gop_req_name       (gop_req_name),
        .gop_rsp_valid      (gop_rsp_valid),
        .gop_rsp_slot       (gop_rsp_slot),
        .gop_rsp_dstat      (gop_rsp_dstat),
        .gop_rsp_mstat      (gop_rsp_mstat),
        .gop_rsp_meta       (gop_rsp_meta),
        .gop_done_valid     (gop_done_valid),
        .gop_done_die       (gop_done_die),
        .gop_done_status    (gop_done_status),
        .gsl_req_valid      (gsl_req_valid),
        .gsl_req_ready      (gsl_req_ready),
        .gsl_req_class      (gsl_req_class),
        .gsl_rsp_valid      (gsl_rsp_valid),
        .gsl_rsp_slot       (gsl_rsp_slot),
        .grel_valid         (grel_valid),
        .grel_slot          (grel_slot),
        .free_count         (free_count),
        .free_units         (free_units),
        .gc_stream_room     (gc_stream_room),
        .gcop_req_valid     (gcop_req_valid),
        .gcop_req_ready     (gcop_req_ready),
        .gcop_req_cmd       (gcop_req_cmd),
        .gcop_req_page      (gcop_req_page),
        .gcop_req_units     (gcop_req_units),
        .gcop_req_addr      (gcop_req_addr),
        .gcop_req_name      (gcop_req_name),
        .gcop_done_valid    (gcop_done_valid),
        .gcop_done_status   (gcop_done_status),
        .gc_evt_valid       (gc_evt_valid),
        .gc_evt_type        (gc_evt_type),
        .gc_evt_value       (gc_evt_value),
        .cnt_erase          (cnt_erase),
        .gc_active          (gc_active),
        .vic_req_valid      (vic_req_valid),
        .vic_req_ready      (vic_req_ready),
        .vic_req_named      (vic_req_named),
        .vic_req_sb         (vic_req_sb),
        .vic_req_room       (vic_req_room),
        .vic_rsp_valid      (vic_rsp_valid),
        .vic_rsp_found      (vic_rsp_found),
        .vic_rsp_sb         (vic_rsp_sb),
        .vic_rsp_vpc        (vic_rsp_vpc),
        .vic_rsp_dies       (vic_rsp_dies),
        .vic_rsp_map        (vic_rsp_map),
        .vic_zero           (vic_zero),
        .sbu_valid          (sbu_valid),
        .sbu_ready          (sbu_ready),
        .sbu_free           (sbu_free),
        .sbu_sb             (sbu_sb),
        .sbu_dies           (sbu_dies)
    );

endmodule
