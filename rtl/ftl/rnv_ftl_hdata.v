// FTL host data
`include "rnv_ftl_defs.vh"

module rnv_ftl_hdata (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               s_axis_h2m_tvalid,
    output wire                               s_axis_h2m_tready,
    input  wire [      `RNV_FTL_DATA_W-1:0]   s_axis_h2m_tdata,
    input  wire [       `RNV_FTL_TAG_W-1:0]   s_axis_h2m_tid,
    input  wire [   `RNV_FTL_H2M_USER_W-1:0]  s_axis_h2m_tuser,
    input  wire                               s_axis_h2m_tlast,
    output wire                               h2m_credit,
    output wire                               m_axis_m2h_tvalid,
    input  wire                               m_axis_m2h_tready,
    output wire [      `RNV_FTL_DATA_W-1:0]   m_axis_m2h_tdata,
    output wire [       `RNV_FTL_TAG_W-1:0]   m_axis_m2h_tid,
    output wire [     `RNV_FTL_CHUNK_W-1:0]   m_axis_m2h_tuser,
    output wire                               m_axis_m2h_tlast,
    input  wire                               cfg_enable,
    // Sector offsets come from chk, so the LBA size is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `RNV_FTL_LBADS_W-1:0]   cfg_lbads,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               chk_req_valid,
    input  wire                               chk_req_ready,
    output wire [       `RNV_FTL_TAG_W-1:0]   chk_req_tag,
    output wire [     `RNV_FTL_CHUNK_W-1:0]   chk_req_chunk,
    input  wire                               chk_rsp_valid,
    input  wire                               chk_rsp_keep,
    input  wire [      `RNV_FTL_SECT_W-1:0]   chk_rsp_first,
    input  wire [  `RNV_FTL_SECT_CNT_W-1:0]   chk_rsp_count,
    output wire                               hin_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hin_slot,
    output wire                               hin_flag,
    input  wire                               rout_req_valid,
    output wire                               rout_req_ready,
    input  wire [       `RNV_FTL_TAG_W-1:0]   rout_req_tag,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   rout_req_chunk,
    input  wire                               rout_req_zero,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   rout_req_slot,
    input  wire                               rout_req_release,
    input  wire [      `RNV_FTL_SECT_W-1:0]   rout_req_first,
    input  wire [  `RNV_FTL_SECT_CNT_W-1:0]   rout_req_count,
    output wire                               rout_done_valid,
    output wire [       `RNV_FTL_TAG_W-1:0]   rout_done_tag,
    input  wire                               merge_req_valid,
    output wire                               merge_req_ready,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_slot,
    input  wire                               merge_req_copy,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_source,
    input  wire [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    output wire                               merge_done_valid,
    output wire                               abort_busy,
    input  wire                               credit_avail,
    output wire                               credit_take,
    output wire                               credit_drop,
    input  wire                               hsl_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   hsl_slot,
    output wire                               hsl_take,
    output wire                               hrel_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hrel_slot,
    output wire                               unpin_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   unpin_slot,
    output wire                               hbw_valid,
    input  wire                               hbw_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hbw_slot,
    output wire [      `RNV_FTL_BEAT_W-1:0]   hbw_beat,
    output wire [      `RNV_FTL_DATA_W-1:0]   hbw_data,
    output wire                               hbr_req_valid,
    input  wire                               hbr_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hbr_req_slot,
    output wire [      `RNV_FTL_BEAT_W-1:0]   hbr_req_beat,
    input  wire                               hbr_rsp_valid,
    input  wire [      `RNV_FTL_DATA_W-1:0]   hbr_rsp_data
);

    wire in_rel_valid;
    wire [`RNV_FTL_SLOT_W-1:0] in_rel_slot;
    wire in_rel_taken;
    wire in_write_valid;
    wire in_write_ready;
    wire [`RNV_FTL_SLOT_W-1:0] in_write_slot;
    wire [`RNV_FTL_BEAT_W-1:0] in_write_beat;
    wire [`RNV_FTL_DATA_W-1:0] in_write_data;
    wire in_busy;
    wire out_rel_valid;
    wire [`RNV_FTL_SLOT_W-1:0] out_rel_slot;
    wire merge_write_valid;
    wire merge_write_ready;
    wire [`RNV_FTL_SLOT_W-1:0] merge_write_slot;
    wire [`RNV_FTL_BEAT_W-1:0] merge_write_beat;
    wire [`RNV_FTL_DATA_W-1:0] merge_write_data;
    wire out_busy;

    // H2M intake
    rnv_ftl_hdata_in u_in (
        .clk              (clk),
        .rst              (rst),
        .s_axis_h2m_tvalid(s_axis_h2m_tvalid),
        .s_axis_h2m_tready(s_axis_h2m_tready),
        .s_axis_h2m_tdata (s_axis_h2m_tdata),
        .s_axis_h2m_tid   (s_axis_h2m_tid),
        .s_axis_h2m_tuser (s_axis_h2m_tuser),
        .s_axis_h2m_tlast (s_axis_h2m_tlast),
        .h2m_credit       (h2m_credit),
        .cfg_enable       (cfg_enable),
        .chk_req_valid    (chk_req_valid),
        .chk_req_ready    (chk_req_ready),
        .chk_req_tag      (chk_req_tag),
        .chk_req_chunk    (chk_req_chunk),
        .chk_rsp_valid    (chk_rsp_valid),
        .chk_rsp_keep     (chk_rsp_keep),
        .chk_rsp_first    (chk_rsp_first),
        .chk_rsp_count    (chk_rsp_count),
        .hin_valid        (hin_valid),
        .hin_slot         (hin_slot),
        .hin_flag         (hin_flag),
        .credit_avail     (credit_avail),
        .credit_take      (credit_take),
        .credit_drop      (credit_drop),
        .hsl_valid        (hsl_valid),
        .hsl_slot         (hsl_slot),
        .hsl_take         (hsl_take),
        .rel_valid        (in_rel_valid),
        .rel_slot         (in_rel_slot),
        .rel_taken        (in_rel_taken),
        .write_valid      (in_write_valid),
        .write_ready      (in_write_ready),
        .write_slot       (in_write_slot),
        .write_beat       (in_write_beat),
        .write_data       (in_write_data),
        .in_busy          (in_busy)
    );

    // M2H packets and merge fills
    rnv_ftl_hdata_out u_out (
        .clk              (clk),
        .rst              (rst),
        .m_axis_m2h_tvalid(m_axis_m2h_tvalid),
        .m_axis_m2h_tready(m_axis_m2h_tready),
        .m_axis_m2h_tdata (m_axis_m2h_tdata),
        .m_axis_m2h_tid   (m_axis_m2h_tid),
        .m_axis_m2h_tuser (m_axis_m2h_tuser),
        .m_axis_m2h_tlast (m_axis_m2h_tlast),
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
        .rel_valid        (out_rel_valid),
        .rel_slot         (out_rel_slot),
        .unpin_valid      (unpin_valid),
        .unpin_slot       (unpin_slot),
        .hbr_req_valid    (hbr_req_valid),
        .hbr_req_ready    (hbr_req_ready),
        .hbr_req_slot     (hbr_req_slot),
        .hbr_req_beat     (hbr_req_beat),
        .hbr_rsp_valid    (hbr_rsp_valid),
        .hbr_rsp_data     (hbr_rsp_data),
        .write_valid      (merge_write_valid),
        .write_ready      (merge_write_ready),
        .write_slot       (merge_write_slot),
        .write_beat       (merge_write_beat),
        .write_data       (merge_write_data),
        .out_busy         (out_busy)
    );

    // Share the write port, intake first
    // A merge beat once offered stays until taken, so the choice is held with it.
    reg merge_held_reg;

    wire pick_merge = merge_held_reg || !in_write_valid;

    always @(posedge clk) begin
        if (rst) begin
            merge_held_reg <= 1'b0;
        end else begin
            merge_held_reg <= pick_merge && merge_write_valid && !hbw_ready;
        end
    end

    assign hbw_valid = pick_merge ? merge_write_valid : in_write_valid;
    assign hbw_slot = pick_merge ? merge_write_slot : in_write_slot;
    assign hbw_beat = pick_merge ? merge_write_beat : in_write_beat;
    assign hbw_data = pick_merge ? merge_write_data : in_write_data;
    assign in_write_ready = !pick_merge && hbw_ready;
    assign merge_write_ready = pick_merge && hbw_ready;

    // Share the release port, read packets first
    assign hrel_valid = out_rel_valid || in_rel_valid;
    assign hrel_slot = out_rel_valid ? out_rel_slot : in_rel_slot;
    assign in_rel_taken = in_rel_valid && !out_rel_valid;

    assign abort_busy = in_busy || out_busy;

endmodule
