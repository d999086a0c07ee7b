// Garbage collector checker
`include "rnv_ftl_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_ftl_gc_checker (
    input wire                                               clk,
    input wire                                               rst,
    input wire                                               cfg_enable,
    input wire                                               cfg_pause,
    input wire [                        `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input wire [                      `RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    input wire [                            `RNV_FTL_SB_W:0] cfg_wm_start,
    input wire [                            `RNV_FTL_SB_W:0] cfg_wm_stop,
    input wire [                            `RNV_FTL_SB_W:0] cfg_wm_urgent,
    input wire [                            `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input wire                                               map_fatal,
    input wire                                               read_only,
    input wire                                               gm_req_valid,
    input wire                                               gm_req_ready,
    input wire [                         `RNV_FTL_MOP_W-1:0] gm_req_op,
    input wire [                         `RNV_FTL_LPN_W-1:0] gm_req_lpn,
    input wire [                       `RNV_FTL_ENTRY_W-1:0] gm_req_new,
    input wire [                       `RNV_FTL_ENTRY_W-1:0] gm_req_cmp,
    input wire [                      `RNV_FTL_MOP_ID_W-1:0] gm_req_id,
    input wire                                               gm_rsp_valid,
    input wire [                      `RNV_FTL_MOP_ID_W-1:0] gm_rsp_id,
    input wire [                       `RNV_FTL_ENTRY_W-1:0] gm_rsp_old,
    input wire                                               gm_rsp_ok,
    input wire [                         `RNV_FTL_SEQ_W-1:0] gm_rsp_seq,
    input wire                                               gseg_req_valid,
    input wire                                               gseg_req_ready,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gseg_req_slot,
    input wire [                         `RNV_FTL_SEG_W-1:0] gseg_req_seg,
    input wire [                         `RNV_FTL_PPN_W-1:0] gseg_req_ppn,
    input wire                                               gseg_req_lost,
    input wire                                               gseg_rsp_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gseg_rsp_slot,
    input wire                                               gseg_rsp_taken,
    input wire                                               rmove_req_valid,
    input wire                                               rmove_req_ready,
    input wire [                        `RNV_FTL_MOVE_W-1:0] rmove_req_dir,
    input wire [                        `RNV_FTL_SLOT_W-1:0] rmove_req_slot,
    input wire [                    `RNV_FTL_MAP_PAGE_W-1:0] rmove_req_addr,
    input wire                                               rmove_done_valid,
    input wire                                               rmove_done_err,
    input wire                                               gp_req_valid,
    input wire                                               gp_req_ready,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gp_req_slot,
    input wire [                                       31:0] gp_req_name,
    input wire                                               gp_rsp_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gp_rsp_slot,
    input wire [                         `RNV_FTL_PPN_W-1:0] gp_rsp_ppn,
    input wire                                               gp_pos_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gp_pos_slot,
    input wire                                               gp_pos_pad,
    input wire [                         `RNV_FTL_SEQ_W-1:0] gp_pos_seq,
    input wire                                               gfl_req_valid,
    input wire                                               gfl_req_ready,
    input wire [                     `RNV_FTL_STREAMS_W-1:0] gfl_req_streams,
    input wire                                               gfl_done_valid,
    input wire                                               gfn_req_valid,
    input wire                                               gfn_req_ready,
    input wire                                               gfn_done_valid,
    input wire                                               pace_valid,
    input wire                                               pace_on,
    input wire [                         `RNV_FTL_VPC_W-1:0] pace_valid_units,
    input wire [                         `RNV_FTL_VPC_W-1:0] pace_invalid_units,
    input wire                                               gop_req_valid,
    input wire                                               gop_req_ready,
    input wire [                         `RNV_FTL_FOP_W-1:0] gop_req_op,
    input wire                                               gop_req_raw,
    input wire [                       `RNV_FTL_PPAGE_W-1:0] gop_req_page,
    input wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] gop_req_units,
    input wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] gop_req_slots,
    input wire [                                       31:0] gop_req_name,
    input wire                                               gop_rsp_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gop_rsp_slot,
    input wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_dstat,
    input wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_mstat,
    input wire [                        `RNV_FTL_META_W-1:0] gop_rsp_meta,
    input wire                                               gop_done_valid,
    input wire [                         `RNV_FTL_DIE_W-1:0] gop_done_die,
    input wire [                         `RNV_FTL_FST_W-1:0] gop_done_status,
    input wire                                               gsl_req_valid,
    input wire                                               gsl_req_ready,
    input wire [                       `RNV_FTL_CLASS_W-1:0] gsl_req_class,
    input wire                                               gsl_rsp_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] gsl_rsp_slot,
    input wire                                               grel_valid,
    input wire [                        `RNV_FTL_SLOT_W-1:0] grel_slot,
    input wire [                            `RNV_FTL_SB_W:0] free_count,
    input wire [                  `RNV_FTL_FREE_UNITS_W-1:0] free_units,
    input wire [                         `RNV_FTL_VPC_W-1:0] gc_stream_room,
    input wire                                               gcop_req_valid,
    input wire                                               gcop_req_ready,
    input wire [                        `RNV_FTL_GCOP_W-1:0] gcop_req_cmd,
    input wire [                       `RNV_FTL_PPAGE_W-1:0] gcop_req_page,
    input wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] gcop_req_units,
    input wire [                    `RNV_FTL_MAP_PAGE_W-1:0] gcop_req_addr,
    input wire [                                       31:0] gcop_req_name,
    input wire                                               gcop_done_valid,
    input wire [                         `RNV_FTL_FST_W-1:0] gcop_done_status,
    input wire [                         `RNV_FTL_RST_W-1:0] gcop_raw_dstat,
    input wire [                         `RNV_FTL_RST_W-1:0] gcop_raw_mstat,
    input wire [                        `RNV_FTL_META_W-1:0] gcop_raw_meta,
    input wire                                               gc_evt_valid,
    input wire [                         `RNV_FTL_EVT_W-1:0] gc_evt_type,
    input wire [                   `RNV_FTL_EVT_VALUE_W-1:0] gc_evt_value,
    input wire                                               cnt_erase,
    input wire                                               gc_active,
    input wire                                               vic_req_valid,
    input wire                                               vic_req_ready,
    input wire                                               vic_req_named,
    input wire [                          `RNV_FTL_SB_W-1:0] vic_req_sb,
    input wire [                         `RNV_FTL_VPC_W-1:0] vic_req_room,
    input wire                                               vic_rsp_valid,
    input wire                                               vic_rsp_found,
    input wire [                          `RNV_FTL_SB_W-1:0] vic_rsp_sb,
    input wire [                         `RNV_FTL_VPC_W-1:0] vic_rsp_vpc,
    input wire [                      `RNV_FTL_NUM_DIES-1:0] vic_rsp_dies,
    input wire                                               vic_rsp_map,
    input wire                                               vic_zero,
    input wire                                               sbu_valid,
    input wire                                               sbu_ready,
    input wire                                               sbu_free,
    input wire [                          `RNV_FTL_SB_W-1:0] sbu_sb,
    input wire [                      `RNV_FTL_NUM_DIES-1:0] sbu_dies,

    // Internal state
    input wire [              3:0] state,
    input wire                     zero,
    input wire [`RNV_FTL_SB_W-1:0] victim_sb,
    input wire                     raw_busy,
    input wire                     lanes_idle
);
    /* verilator lint_on UNUSEDSIGNAL */

    localparam [3:0] C_IDLE = 4'd0;
    localparam [3:0] C_RAW = 4'd8;

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst |->
        !gm_req_valid && !gseg_req_valid && !rmove_req_valid && !gp_req_valid && !gp_pos_valid && !gfl_req_valid &&
        !gfn_req_valid && !pace_valid && !gop_req_valid && !gsl_req_valid && !grel_valid && !gcop_req_ready &&
        !gcop_done_valid && !gc_evt_valid && !cnt_erase && !vic_req_valid && !sbu_valid);

    // Requests hold their payload until the transfer
    a_gm_hold: assert property (@(posedge clk) disable iff (rst) gm_req_valid && !gm_req_ready |=>
        gm_req_valid && $stable({gm_req_op, gm_req_lpn, gm_req_new, gm_req_cmp, gm_req_id}));
    a_gp_hold: assert property (@(posedge clk) disable iff (rst) gp_req_valid && !gp_req_ready |=>
        gp_req_valid && $stable({gp_req_slot, gp_req_name}));
    a_gseg_hold: assert property (@(posedge clk) disable iff (rst) gseg_req_valid && !gseg_req_ready |=>
        gseg_req_valid && $stable({gseg_req_slot, gseg_req_seg, gseg_req_ppn, gseg_req_lost}));
    a_gop_hold: assert property (@(posedge clk) disable iff (rst) gop_req_valid && !gop_req_ready |=>
        gop_req_valid && $stable({gop_req_op, gop_req_raw, gop_req_page, gop_req_units, gop_req_slots, gop_req_name}));
    a_gsl_hold: assert property (@(posedge clk) disable iff (rst) gsl_req_valid && !gsl_req_ready |=>
        gsl_req_valid && $stable(gsl_req_class));
    a_gfl_hold: assert property (@(posedge clk) disable iff (rst) gfl_req_valid && !gfl_req_ready |=>
        gfl_req_valid && $stable(gfl_req_streams));
    a_gfn_hold: assert property (@(posedge clk) disable iff (rst) gfn_req_valid && !gfn_req_ready |=> gfn_req_valid);
    a_vic_hold: assert property (@(posedge clk) disable iff (rst) vic_req_valid && !vic_req_ready |=>
        vic_req_valid && $stable({vic_req_named, vic_req_sb, vic_req_room}));
    a_sbu_hold: assert property (@(posedge clk) disable iff (rst) sbu_valid && !sbu_ready |=>
        sbu_valid && $stable({sbu_free, sbu_sb, sbu_dies}));

    // One flush, one fence and one slot request at a time
    reg flush_open;
    reg fence_open;
    reg slot_open;
    reg fenced;
    reg flushed;
    reg [`RNV_FTL_STREAMS_W-1:0] flush_streams;

    always @(posedge clk) begin
        if (rst) begin
            flush_open <= 1'b0;
            fence_open <= 1'b0;
            slot_open  <= 1'b0;
            fenced     <= 1'b0;
            flushed    <= 1'b0;
        end else begin
            if (gfl_req_valid && gfl_req_ready) begin
                flush_open    <= 1'b1;
                flushed       <= 1'b0;
                flush_streams <= gfl_req_streams;
            end else if (gfl_done_valid) begin
                flush_open <= 1'b0;
                flushed    <= (flush_streams == (`RNV_FTL_FLUSH_HOST | `RNV_FTL_FLUSH_GC | `RNV_FTL_FLUSH_MAP));
            end
            if (gfn_req_valid && gfn_req_ready) begin
                fence_open <= 1'b1;
            end else if (gfn_done_valid) begin
                fence_open <= 1'b0;
                fenced     <= 1'b1;
            end
            if (gsl_req_valid && gsl_req_ready) begin
                slot_open <= 1'b1;
            end else if (gsl_rsp_valid) begin
                slot_open <= 1'b0;
            end
            if (state == C_IDLE) begin
                fenced  <= 1'b0;
                flushed <= 1'b0;
            end
        end
    end

    a_one_flush: assert property (@(posedge clk) disable iff (rst) gfl_req_valid |-> !flush_open);
    a_one_fence: assert property (@(posedge clk) disable iff (rst) gfn_req_valid |-> !fence_open);
    a_one_slot: assert property (@(posedge clk) disable iff (rst) gsl_req_valid |-> !slot_open);

    // An erase follows the count reaching zero, a flush of every stream and the fence, on the
    // victim only
    a_erase_fenced: assert property (@(posedge clk) disable iff (rst)
        gop_req_valid && (gop_req_op == `RNV_FTL_FOP_ERASE) && !gop_req_raw |->
        zero && fenced && flushed && (gop_req_page[`RNV_FTL_PPAGE_W-1:`RNV_FTL_PPAGE_W-`RNV_FTL_SB_W] == victim_sb));
    a_free_zero: assert property (@(posedge clk) disable iff (rst) sbu_valid && sbu_free |-> zero && fenced);
    a_read_victim: assert property (@(posedge clk) disable iff (rst)
        gop_req_valid && (gop_req_op == `RNV_FTL_FOP_READ) && !gop_req_raw |->
        (gop_req_page[`RNV_FTL_PPAGE_W-1:`RNV_FTL_PPAGE_W-`RNV_FTL_SB_W] == victim_sb));

    // Read-only only at the reserve
    a_read_only: assert property (@(posedge clk) disable iff (rst)
        read_only && !$past(read_only) |-> $past(free_count <= cfg_wm_reserve));

    // A raw operation runs alone, and raw slots and operations go out only then
    a_raw_alone: assert property (@(posedge clk) disable iff (rst) raw_busy |-> lanes_idle && (state == C_RAW));
    a_raw_class: assert property (@(posedge clk) disable iff (rst)
        gsl_req_valid && (gsl_req_class == `RNV_FTL_CLASS_RAW) |-> raw_busy);
    a_raw_op: assert property (@(posedge clk) disable iff (rst) gop_req_valid && gop_req_raw |-> raw_busy);

    // Pacing starts only below the urgent watermark
    a_pace_urgent: assert property (@(posedge clk) disable iff (rst) pace_valid && pace_on |->
        $past(free_count < cfg_wm_urgent));

endmodule

bind rnv_ftl_gc rnv_ftl_gc_checker u_checker (
    .*,
    .state     (state_reg),
    .zero      (zero_reg),
    .victim_sb (vic_sb_reg),
    .raw_busy  (raw_busy),
    .lanes_idle(lanes_idle)
);
