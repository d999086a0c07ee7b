// FTL command front end
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               s_media_cmd_valid,
    output wire                               s_media_cmd_ready,
    input  wire [       `RNV_FTL_TAG_W-1:0]   s_media_cmd_tag,
    input  wire [       `RNV_FTL_OPC_W-1:0]   s_media_cmd_opcode,
    input  wire [                     31:0]   s_media_cmd_nsid,
    input  wire [                     63:0]   s_media_cmd_slba,
    input  wire [                     31:0]   s_media_cmd_cdw12,
    // Only CDW12 carries a field the FTL uses (FUA)
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     31:0]   s_media_cmd_cdw13,
    input  wire [                     31:0]   s_media_cmd_cdw14,
    input  wire [                     31:0]   s_media_cmd_cdw15,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `RNV_FTL_LEN_W-1:0]   s_media_cmd_len,
    output wire                               m_media_done_valid,
    input  wire                               m_media_done_ready,
    output wire [       `RNV_FTL_TAG_W-1:0]   m_media_done_tag,
    output wire [    `RNV_FTL_STATUS_W-1:0]   m_media_done_status,
    input  wire                               media_abort_req,
    output wire                               media_abort_ack,
    input  wire                               cfg_enable,
    input  wire                               cfg_pause,
    input  wire [     `RNV_FTL_LBADS_W-1:0]   cfg_lbads,
    input  wire [         `RNV_FTL_LPN_W:0]   cfg_capacity,
    output wire                               cmd_idle,
    input  wire                               map_fatal,
    input  wire                               read_only,
    output wire                               cmd_evt_valid,
    output wire [       `RNV_FTL_EVT_W-1:0]   cmd_evt_type,
    output wire [ `RNV_FTL_EVT_VALUE_W-1:0]   cmd_evt_value,
    output wire                               cnt_host_read,
    output wire                               cnt_host_write,
    // Range operations are not built yet: the port refuses every request
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                               rop_req_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               rop_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `RNV_FTL_FOPR_W-1:0]   rop_req_op,
    input  wire [       `RNV_FTL_LPN_W-1:0]   rop_req_lpn,
    input  wire [         `RNV_FTL_LPN_W:0]   rop_req_count,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               rop_done_valid,
    output wire                               rop_done_err,
    output wire                               hm_req_valid,
    input  wire                               hm_req_ready,
    output wire [       `RNV_FTL_MOP_W-1:0]   hm_req_op,
    output wire [       `RNV_FTL_LPN_W-1:0]   hm_req_lpn,
    output wire [     `RNV_FTL_ENTRY_W-1:0]   hm_req_new,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]   hm_req_id,
    input  wire                               hm_rsp_valid,
    input  wire [    `RNV_FTL_MOP_ID_W-1:0]   hm_rsp_id,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]   hm_rsp_old,
    input  wire [       `RNV_FTL_SEQ_W-1:0]   hm_rsp_seq,
    output wire                               hp_req_valid,
    input  wire                               hp_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hp_req_slot,
    output wire [     `RNV_FTL_ENTRY_W-1:0]   hp_req_name,
    input  wire                               hp_rsp_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   hp_rsp_slot,
    input  wire [       `RNV_FTL_PPN_W-1:0]   hp_rsp_ppn,
    output wire                               hp_pos_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hp_pos_slot,
    output wire                               hp_pos_pad,
    output wire [       `RNV_FTL_SEQ_W-1:0]   hp_pos_seq,
    output wire                               hfl_req_valid,
    input  wire                               hfl_req_ready,
    output wire [   `RNV_FTL_STREAMS_W-1:0]   hfl_req_streams,
    input  wire                               hfl_done_valid,
    output wire                               opq_req_valid,
    input  wire                               opq_req_ready,
    output wire [       `RNV_FTL_PPN_W-1:0]   opq_req_ppn,
    input  wire                               opq_rsp_valid,
    input  wire                               opq_rsp_hit,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   opq_rsp_slot,
    input  wire                               gfn_req_valid,
    output wire                               gfn_req_ready,
    output wire                               gfn_done_valid,
    input  wire                               afn_req_valid,
    output wire                               afn_req_ready,
    output wire                               afn_done_valid,
    output wire                               hrd_req_valid,
    input  wire                               hrd_req_ready,
    output wire [     `RNV_FTL_PPAGE_W-1:0]   hrd_req_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] hrd_req_units,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] hrd_req_slots,
    output wire [`RNV_FTL_SECTS_PER_UNIT-1:0] hrd_req_sectors,
    input  wire                               hrd_rsp_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   hrd_rsp_slot,
    input  wire [       `RNV_FTL_RST_W-1:0]   hrd_rsp_dstat,
    input  wire                               chk_req_valid,
    output wire                               chk_req_ready,
    input  wire [       `RNV_FTL_TAG_W-1:0]   chk_req_tag,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   chk_req_chunk,
    output wire                               chk_rsp_valid,
    output wire                               chk_rsp_keep,
    output wire [      `RNV_FTL_SECT_W-1:0]   chk_rsp_first,
    output wire [  `RNV_FTL_SECT_CNT_W-1:0]   chk_rsp_count,
    input  wire                               hin_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   hin_slot,
    input  wire                               hin_flag,
    output wire                               rout_req_valid,
    input  wire                               rout_req_ready,
    output wire [       `RNV_FTL_TAG_W-1:0]   rout_req_tag,
    output wire [     `RNV_FTL_CHUNK_W-1:0]   rout_req_chunk,
    output wire                               rout_req_zero,
    output wire [      `RNV_FTL_SLOT_W-1:0]   rout_req_slot,
    output wire                               rout_req_release,
    output wire [      `RNV_FTL_SECT_W-1:0]   rout_req_first,
    output wire [  `RNV_FTL_SECT_CNT_W-1:0]   rout_req_count,
    input  wire                               rout_done_valid,
    input  wire [       `RNV_FTL_TAG_W-1:0]   rout_done_tag,
    output wire                               merge_req_valid,
    input  wire                               merge_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_slot,
    output wire                               merge_req_copy,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_source,
    output wire [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    input  wire                               merge_done_valid,
    input  wire                               abort_busy,
    output wire                               rsl_req_valid,
    input  wire                               rsl_req_ready,
    input  wire                               rsl_rsp_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   rsl_rsp_slot,
    output wire                               crel_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   crel_slot
);

    wire new_valid;
    wire new_ready;
    wire tags_ready;
    wire read_ready;
    wire [`RNV_FTL_TAG_W-1:0] new_tag;
    wire [1:0] new_kind;
    wire [`RNV_FTL_LPN_W-1:0] new_lpn;
    wire [`RNV_FTL_SECT_W-1:0] new_first;
    wire [`RNV_FTL_SECT_W-1:0] new_last;
    wire [`RNV_FTL_CHUNK_W-1:0] new_last_chunk;
    wire new_fua;
    wire [2:0] new_status;
    wire new_done;
    wire new_flush;
    wire new_read;
    wire intake_idle;
    wire intake_write;
    wire [`RNV_FTL_TAG_W-1:0] intake_tag;
    wire flush_queue_room;
    wire ctx_busy;
    wire ctx_rd_valid;
    wire [`RNV_FTL_TAG_W-1:0] ctx_rd_tag;
    wire [`RNV_FTL_LPN_W-1:0] ctx_rd_lpn;
    wire [`RNV_FTL_SECT_W-1:0] ctx_rd_first;
    wire [`RNV_FTL_SECT_W-1:0] ctx_rd_last;
    wire [`RNV_FTL_CHUNK_W-1:0] ctx_rd_last_chunk;
    wire [`RNV_FTL_TAG_W-1:0] chk_tag;
    wire [`RNV_FTL_CHUNK_W-1:0] chk_chunk;
    wire chk_partial;
    wire fin_valid;
    wire fin_ready;
    wire [`RNV_FTL_TAG_W-1:0] fin_tag;
    wire [1:0] fin_status;
    wire tags_idle;
    wire units_idle;

    // Follow the abort: start, duties, acknowledge
    reg abort_seen_reg;
    reg abort_ack_reg;

    wire aborting = media_abort_req;
    wire abort_start = media_abort_req && !abort_seen_reg;
    // Wait out a stored chunk's unit event as well, because the unit it creates is not
    // counted until the cycle after and would otherwise outlive the acknowledge.
    wire abort_clean = !s_media_cmd_valid && intake_idle && units_idle && tags_idle && !abort_busy && !hin_valid;

    always @(posedge clk) begin
        if (rst) begin
            abort_seen_reg <= 1'b0;
            abort_ack_reg  <= 1'b0;
        end else begin
            abort_seen_reg <= media_abort_req;
            abort_ack_reg  <= media_abort_req && abort_seen_reg && (abort_ack_reg || abort_clean);
        end
    end

    assign media_abort_ack = abort_ack_reg && !rst;

    // Command checks
    rnv_ftl_cmd_intake u_intake (
        .clk               (clk),
        .rst               (rst),
        .s_media_cmd_valid (s_media_cmd_valid),
        .s_media_cmd_ready (s_media_cmd_ready),
        .s_media_cmd_tag   (s_media_cmd_tag),
        .s_media_cmd_opcode(s_media_cmd_opcode),
        .s_media_cmd_nsid  (s_media_cmd_nsid),
        .s_media_cmd_slba  (s_media_cmd_slba),
        .s_media_cmd_cdw12 (s_media_cmd_cdw12),
        .s_media_cmd_len   (s_media_cmd_len),
        .cfg_enable        (cfg_enable),
        .cfg_pause         (cfg_pause),
        .cfg_lbads         (cfg_lbads),
        .cfg_capacity      (cfg_capacity),
        .map_fatal         (map_fatal),
        .read_only         (read_only),
        .aborting          (aborting),
        .flush_queue_room  (flush_queue_room),
        .new_valid         (new_valid),
        .new_ready         (new_ready),
        .new_tag           (new_tag),
        .new_kind          (new_kind),
        .new_lpn           (new_lpn),
        .new_first         (new_first),
        .new_last          (new_last),
        .new_last_chunk    (new_last_chunk),
        .new_fua           (new_fua),
        .new_status        (new_status),
        .new_done          (new_done),
        .new_flush         (new_flush),
        .new_read          (new_read),
        .intake_idle       (intake_idle),
        .intake_write      (intake_write),
        .intake_tag        (intake_tag)
    );

    // A Read enters the context and the unit queue together
    assign new_ready = tags_ready && (!new_read || read_ready);

    // Match a chunk check against the command in the checks
    wire chk_intake = !intake_idle && (intake_tag == chk_req_tag);

    // Sink every chunk check taken while the request is high. A Write dropped in the checks
    // never wrote its context row, and its held check would otherwise be answered from the
    // row of the tag's previous command.
    wire chk_drop = (chk_intake && !intake_write) || aborting;

    // Tag context and dones
    rnv_ftl_cmd_tags u_tags (
        .clk                (clk),
        .rst                (rst),
        .abort_start        (abort_start),
        .aborting           (aborting),
        .new_valid          (new_valid && (!new_read || read_ready)),
        .new_ready          (tags_ready),
        .new_tag            (new_tag),
        .new_kind           (new_kind),
        .new_lpn            (new_lpn),
        .new_first          (new_first),
        .new_last           (new_last),
        .new_last_chunk     (new_last_chunk),
        .new_fua            (new_fua),
        .new_status         (new_status),
        .new_done           (new_done),
        .new_flush          (new_flush),
        .chk_hold           (chk_intake && intake_write),
        .chk_sink           (chk_drop),
        .drop_valid         (abort_seen_reg),
        .drop_tag           (intake_tag),
        .chk_req_valid      (chk_req_valid),
        .chk_req_ready      (chk_req_ready),
        .chk_req_tag        (chk_req_tag),
        .chk_req_chunk      (chk_req_chunk),
        .chk_rsp_valid      (chk_rsp_valid),
        .chk_rsp_keep       (chk_rsp_keep),
        .chk_rsp_first      (chk_rsp_first),
        .chk_rsp_count      (chk_rsp_count),
        .chk_tag            (chk_tag),
        .chk_chunk          (chk_chunk),
        .chk_partial        (chk_partial),
        .ctx_busy           (ctx_busy),
        .ctx_rd_valid       (ctx_rd_valid),
        .ctx_rd_tag         (ctx_rd_tag),
        .ctx_rd_lpn         (ctx_rd_lpn),
        .ctx_rd_first       (ctx_rd_first),
        .ctx_rd_last        (ctx_rd_last),
        .ctx_rd_last_chunk  (ctx_rd_last_chunk),
        .fin_valid          (fin_valid),
        .fin_ready          (fin_ready),
        .fin_tag            (fin_tag),
        .fin_status         (fin_status),
        .m_media_done_valid (m_media_done_valid),
        .m_media_done_ready (m_media_done_ready),
        .m_media_done_tag   (m_media_done_tag),
        .m_media_done_status(m_media_done_status),
        .hfl_req_valid      (hfl_req_valid),
        .hfl_req_ready      (hfl_req_ready),
        .hfl_req_streams    (hfl_req_streams),
        .hfl_done_valid     (hfl_done_valid),
        .flush_queue_room   (flush_queue_room),
        .tags_idle          (tags_idle)
    );

    // Unit steps
    rnv_ftl_cmd_units u_units (
        .clk              (clk),
        .rst              (rst),
        .aborting         (aborting),
        .map_fatal        (map_fatal),
        .read_push        (new_valid && new_ready && new_read),
        .read_ready       (read_ready),
        .read_tag         (new_tag),
        .read_last_chunk  (new_last_chunk),
        .read_failed      (new_status != 3'd0),
        .ctx_busy         (ctx_busy),
        .ctx_rd_valid     (ctx_rd_valid),
        .ctx_rd_tag       (ctx_rd_tag),
        .ctx_rd_lpn       (ctx_rd_lpn),
        .ctx_rd_first     (ctx_rd_first),
        .ctx_rd_last      (ctx_rd_last),
        .ctx_rd_last_chunk(ctx_rd_last_chunk),
        .chk_rsp_keep     (chk_rsp_keep),
        .chk_tag          (chk_tag),
        .chk_chunk        (chk_chunk),
        .chk_partial      (chk_partial),
        .hin_valid        (hin_valid),
        .hin_slot         (hin_slot),
        .hin_flag         (hin_flag),
        .fin_valid        (fin_valid),
        .fin_ready        (fin_ready),
        .fin_tag          (fin_tag),
        .fin_status       (fin_status),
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
        .hp_req_valid     (hp_req_valid),
        .hp_req_ready     (hp_req_ready),
        .hp_req_slot      (hp_req_slot),
        .hp_req_name      (hp_req_name),
        .hp_rsp_valid     (hp_rsp_valid),
        .hp_rsp_slot      (hp_rsp_slot),
        .hp_rsp_ppn       (hp_rsp_ppn),
        .hp_pos_valid     (hp_pos_valid),
        .hp_pos_slot      (hp_pos_slot),
        .hp_pos_pad       (hp_pos_pad),
        .hp_pos_seq       (hp_pos_seq),
        .opq_req_valid    (opq_req_valid),
        .opq_req_ready    (opq_req_ready),
        .opq_req_ppn      (opq_req_ppn),
        .opq_rsp_valid    (opq_rsp_valid),
        .opq_rsp_hit      (opq_rsp_hit),
        .opq_rsp_slot     (opq_rsp_slot),
        .gfn_req_valid    (gfn_req_valid),
        .gfn_req_ready    (gfn_req_ready),
        .gfn_done_valid   (gfn_done_valid),
        .afn_req_valid    (afn_req_valid),
        .afn_req_ready    (afn_req_ready),
        .afn_done_valid   (afn_done_valid),
        .hrd_req_valid    (hrd_req_valid),
        .hrd_req_ready    (hrd_req_ready),
        .hrd_req_page     (hrd_req_page),
        .hrd_req_units    (hrd_req_units),
        .hrd_req_slots    (hrd_req_slots),
        .hrd_req_sectors  (hrd_req_sectors),
        .hrd_rsp_valid    (hrd_rsp_valid),
        .hrd_rsp_slot     (hrd_rsp_slot),
        .hrd_rsp_dstat    (hrd_rsp_dstat),
        .rout_req_valid   (rout_req_valid),
        .rout_req_ready   (rout_req_ready),
        .rout_req_tag     (rout_req_tag),
        .rout_req_chunk   (rout_req_chunk),
        .rout_req_zero    (rout_req_zero),
        .rout_req_slot    (rout_req_slot),
        .rout_req_release (rout_req_release),
        .rout_req_first   (rout_req_first),
        .rout_req_count   (rout_req_count),
        .rout_done_valid  (rout_done_valid),
        .rout_done_tag    (rout_done_tag),
        .merge_req_valid  (merge_req_valid),
        .merge_req_ready  (merge_req_ready),
        .merge_req_slot   (merge_req_slot),
        .merge_req_copy   (merge_req_copy),
        .merge_req_source (merge_req_source),
        .merge_req_sectors(merge_req_sectors),
        .merge_done_valid (merge_done_valid),
        .rsl_req_valid    (rsl_req_valid),
        .rsl_req_ready    (rsl_req_ready),
        .rsl_rsp_valid    (rsl_rsp_valid),
        .rsl_rsp_slot     (rsl_rsp_slot),
        .crel_valid       (crel_valid),
        .crel_slot        (crel_slot),
        .evt_valid        (cmd_evt_valid),
        .evt_type         (cmd_evt_type),
        .evt_value        (cmd_evt_value),
        .cnt_host_read    (cnt_host_read),
        .cnt_host_write   (cnt_host_write),
        .units_idle       (units_idle)
    );

    assign cmd_idle = intake_idle && units_idle && tags_idle && !aborting;

    assign rop_req_ready = 1'b0;
    assign rop_done_valid = 1'b0;
    assign rop_done_err = 1'b0;

endmodule
