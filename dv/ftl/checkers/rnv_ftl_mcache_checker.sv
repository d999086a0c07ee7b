// Map cache checker
`include "rnv_ftl_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_ftl_mcache_checker (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    cfg_enable,
    input wire [`RNV_FTL_FRAME_CNT_W-1:0]         cfg_frames,
    input wire                                    mcache_idle,
    input wire                                    map_fatal,
    input wire [`RNV_FTL_SEQ_W-1:0]               map_seq,
    input wire                                    mcache_evt_valid,
    input wire [`RNV_FTL_EVT_W-1:0]               mcache_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0]         mcache_evt_value,
    input wire                                    fall_req_valid,
    input wire                                    fall_req_ready,
    input wire                                    fall_done_valid,
    input wire                                    gseg_req_valid,
    input wire                                    gseg_req_ready,
    input wire [`RNV_FTL_SLOT_W-1:0]              gseg_req_slot,
    input wire [`RNV_FTL_SEG_W-1:0]               gseg_req_seg,
    input wire [`RNV_FTL_PPN_W-1:0]               gseg_req_ppn,
    input wire                                    gseg_req_lost,
    input wire                                    gseg_rsp_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              gseg_rsp_slot,
    input wire                                    gseg_rsp_taken,
    input wire                                    mrp_req_valid,
    input wire                                    mrp_req_ready,
    input wire [`RNV_FTL_SEG_W-1:0]               mrp_req_seg,
    input wire [`RNV_FTL_PPN_W-1:0]               mrp_req_old,
    input wire [`RNV_FTL_PPN_W-1:0]               mrp_req_new,
    input wire                                    mrp_rsp_valid,
    input wire                                    mrp_rsp_ok,
    input wire                                    mp_req_valid,
    input wire                                    mp_req_ready,
    input wire [`RNV_FTL_SLOT_W-1:0]              mp_req_slot,
    input wire [`RNV_FTL_ENTRY_W-1:0]             mp_req_name,
    input wire                                    mp_rsp_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              mp_rsp_slot,
    input wire [`RNV_FTL_PPN_W-1:0]               mp_rsp_ppn,
    input wire                                    mp_pos_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              mp_pos_slot,
    input wire                                    mp_pos_pad,
    input wire [`RNV_FTL_SEQ_W-1:0]               mp_pos_seq,
    input wire                                    mfl_req_valid,
    input wire                                    mfl_req_ready,
    input wire [`RNV_FTL_STREAMS_W-1:0]           mfl_req_streams,
    input wire                                    mfl_done_valid,
    input wire                                    mrd_req_valid,
    input wire                                    mrd_req_ready,
    input wire [`RNV_FTL_PPN_W-1:0]               mrd_req_ppn,
    input wire [`RNV_FTL_SLOT_W-1:0]              mrd_req_slot,
    input wire                                    mrd_rsp_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              mrd_rsp_slot,
    input wire [`RNV_FTL_RST_W-1:0]               mrd_rsp_dstat,
    input wire [`RNV_FTL_RST_W-1:0]               mrd_rsp_mstat,
    input wire [`RNV_FTL_META_W-1:0]              mrd_rsp_meta,
    input wire                                    msl_req_valid,
    input wire                                    msl_req_ready,
    input wire                                    msl_rsp_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              msl_rsp_slot,
    input wire                                    mrel_valid,
    input wire [`RNV_FTL_SLOT_W-1:0]              mrel_slot,
    input wire                                    miss_valid,
    input wire                                    miss_ready,
    input wire [`RNV_FTL_SEG_W-1:0]               miss_seg,
    input wire [1:0]                              slock_valid,
    input wire [2*`RNV_FTL_SEG_W-1:0]             slock_seg,
    input wire [1:0]                              slock_busy,
    input wire                                    dirty_valid,
    input wire [`RNV_FTL_FRAME_W-1:0]             dirty_frame,
    input wire                                    seq_take,
    input wire                                    mcm_req_valid,
    input wire                                    mcm_req_ready,
    input wire [`RNV_FTL_MCM_W-1:0]               mcm_req_cmd,
    input wire [`RNV_FTL_MAP_ADDR_W-1:0]          mcm_req_addr,
    input wire [`RNV_FTL_MAP_DATA_W-1:0]          mcm_req_data,
    input wire [`RNV_FTL_SLOT_W-1:0]              mcm_req_slot,
    input wire                                    mcm_rsp_valid,
    input wire [`RNV_FTL_MAP_DATA_W-1:0]          mcm_rsp_data,
    input wire                                    vpcm_valid,
    input wire                                    vpcm_ready,
    input wire                                    vpcm_inc,
    input wire [`RNV_FTL_SB_W-1:0]                vpcm_inc_sb,
    input wire                                    vpcm_dec,
    input wire [`RNV_FTL_SB_W-1:0]                vpcm_dec_sb,
    // Internal state
    input wire [2:0]                      slots_held,
    input wire                            mfl_wait,
    input wire                            idle_state
);
    /* verilator lint_on UNUSEDSIGNAL */

    localparam SEG_W = `RNV_FTL_SEG_W;

    wire [SEG_W-1:0] seg0 = slock_seg[SEG_W-1:0];
    wire [SEG_W-1:0] seg1 = slock_seg[2*SEG_W-1:SEG_W];

    // Work the cache owes its neighbours, and answers it is owed
    integer gseg_due;
    integer mrp_due;
    integer fall_due;
    integer mcm_due;
    integer mp_due;
    integer msl_due;
    always @(posedge clk) begin
        if (rst) begin
            gseg_due <= 0;
            mrp_due  <= 0;
            fall_due <= 0;
            mcm_due  <= 0;
            mp_due   <= 0;
            msl_due  <= 0;
        end else begin
            gseg_due <= gseg_due + ((gseg_req_valid && gseg_req_ready) ? 1 : 0) - (gseg_rsp_valid ? 1 : 0);
            mrp_due  <= mrp_due + ((mrp_req_valid && mrp_req_ready) ? 1 : 0) - (mrp_rsp_valid ? 1 : 0);
            fall_due <= fall_due + ((fall_req_valid && fall_req_ready) ? 1 : 0) - (fall_done_valid ? 1 : 0);
            mcm_due  <= mcm_due + ((mcm_req_valid && mcm_req_ready) ? 1 : 0) - (mcm_rsp_valid ? 1 : 0);
            mp_due   <= mp_due + ((mp_req_valid && mp_req_ready) ? 1 : 0) - (mp_rsp_valid ? 1 : 0);
            msl_due  <= msl_due + ((msl_req_valid && msl_req_ready) ? 1 : 0) - (msl_rsp_valid ? 1 : 0);
        end
    end

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst && $past(rst) |->
        !fall_req_ready && !gseg_req_ready && !mrp_req_ready && !miss_ready && !mp_req_valid && !mp_pos_valid
        && !mfl_req_valid && !mrd_req_valid && !msl_req_valid && !mrel_valid && (slock_valid == 2'b00)
        && !seq_take && !mcm_req_valid && !vpcm_valid && !gseg_rsp_valid && !mrp_rsp_valid && !fall_done_valid
        && !mcache_evt_valid);

    // Outgoing handshakes hold until taken
    a_mcm_hold: assert property (@(posedge clk) disable iff (rst) mcm_req_valid && !mcm_req_ready |=>
        mcm_req_valid && $stable({mcm_req_cmd, mcm_req_addr, mcm_req_data, mcm_req_slot}));
    a_mp_hold: assert property (@(posedge clk) disable iff (rst) mp_req_valid && !mp_req_ready |=>
        mp_req_valid && $stable({mp_req_slot, mp_req_name}));
    a_mfl_hold: assert property (@(posedge clk) disable iff (rst) mfl_req_valid && !mfl_req_ready |=>
        mfl_req_valid && $stable(mfl_req_streams));
    a_mrd_hold: assert property (@(posedge clk) disable iff (rst) mrd_req_valid && !mrd_req_ready |=>
        mrd_req_valid && $stable({mrd_req_ppn, mrd_req_slot}));
    a_msl_hold: assert property (@(posedge clk) disable iff (rst) msl_req_valid && !msl_req_ready |=>
        msl_req_valid);
    a_vpcm_hold: assert property (@(posedge clk) disable iff (rst) vpcm_valid && !vpcm_ready |=>
        vpcm_valid && $stable({vpcm_inc, vpcm_inc_sb, vpcm_dec, vpcm_dec_sb}));

    // Incoming handshakes hold until taken
    a_miss_hold: assert property (@(posedge clk) disable iff (rst) miss_valid && !miss_ready |=>
        miss_valid && $stable(miss_seg));
    a_gseg_hold: assert property (@(posedge clk) disable iff (rst) gseg_req_valid && !gseg_req_ready |=>
        gseg_req_valid && $stable({gseg_req_slot, gseg_req_seg, gseg_req_ppn, gseg_req_lost}));
    a_mrp_hold: assert property (@(posedge clk) disable iff (rst) mrp_req_valid && !mrp_req_ready |=>
        mrp_req_valid && $stable({mrp_req_seg, mrp_req_old, mrp_req_new}));
    a_fall_hold: assert property (@(posedge clk) disable iff (rst) fall_req_valid && !fall_req_ready |=>
        fall_req_valid);

    // Locks never both on one segment, and a held lock keeps its segment
    a_locks_apart: assert property (@(posedge clk) disable iff (rst) (slock_valid == 2'b11) |-> (seg0 != seg1));
    a_lock0_steady: assert property (@(posedge clk) disable iff (rst) slock_valid[0] && $past(slock_valid[0]) |->
        $stable(seg0));
    a_lock1_steady: assert property (@(posedge clk) disable iff (rst) slock_valid[1] && $past(slock_valid[1]) |->
        $stable(seg1));

    // No lock is held while waiting for a PPN or a slot
    a_ppn_unlocked: assert property (@(posedge clk) disable iff (rst) mp_req_valid || (mp_due > 0) |->
        slock_valid == 2'b00);
    a_slot_unlocked: assert property (@(posedge clk) disable iff (rst) msl_req_valid || (msl_due > 0) |->
        slock_valid == 2'b00);

    // Slots and flushes stay within their limits
    a_slot_limit: assert property (@(posedge clk) disable iff (rst) slots_held <= `RNV_FTL_MCACHE_SLOTS);
    a_one_flush: assert property (@(posedge clk) disable iff (rst) mfl_req_valid |-> !mfl_wait);

    // One job at a time, and answers only for work taken
    a_one_job: assert property (@(posedge clk) disable iff (rst)
        $onehot0({fall_req_ready, gseg_req_ready, mrp_req_ready, miss_ready}));
    a_take_idle: assert property (@(posedge clk) disable iff (rst)
        fall_req_ready || gseg_req_ready || mrp_req_ready || miss_ready |-> idle_state);
    a_gseg_rsp: assert property (@(posedge clk) disable iff (rst) gseg_rsp_valid |-> gseg_due > 0);
    a_mrp_rsp: assert property (@(posedge clk) disable iff (rst) mrp_rsp_valid |-> mrp_due > 0);
    a_fall_rsp: assert property (@(posedge clk) disable iff (rst) fall_done_valid |-> fall_due > 0);
    a_mcm_one: assert property (@(posedge clk) disable iff (rst) mcm_due <= 1);

    // Whole words for reads and frame-table writes, and for a directory write the entry
    // of a locked segment, repeated in both halves for the map port's strobe
    wire [1:0] mcm_region = mcm_req_addr[63:62];
    wire       mcm_rd     = mcm_req_valid && (mcm_req_cmd == `RNV_FTL_MCM_READ);
    wire       mcm_wr     = mcm_req_valid && (mcm_req_cmd == `RNV_FTL_MCM_WRITE);
    wire [`RNV_FTL_SEG_W-1:0] dir_seg = mcm_req_addr[2+:`RNV_FTL_SEG_W];

    a_read_word: assert property (@(posedge clk) disable iff (rst) mcm_rd |-> (mcm_req_addr[2:0] == 3'd0));
    a_write_region: assert property (@(posedge clk) disable iff (rst) mcm_wr |-> (mcm_region == 2'd0) ||
        ((mcm_region == 2'd1) && (mcm_req_addr[2:0] == 3'd0)));
    a_dir_entry: assert property (@(posedge clk) disable iff (rst) mcm_wr && (mcm_region == 2'd0) |->
        (mcm_req_addr[1:0] == 2'd0) && (mcm_req_addr[61:2+`RNV_FTL_SEG_W] == '0)
        && ((slock_valid[0] && (dir_seg == seg0)) || (slock_valid[1] && (dir_seg == seg1)))
        && (mcm_req_data[63:32] == mcm_req_data[31:0]));

    // A map-stream position takes its sequence number in the same cycle
    a_seq_with_pos: assert property (@(posedge clk) disable iff (rst) seq_take == (mp_pos_valid && !mp_pos_pad));

endmodule

bind rnv_ftl_mcache rnv_ftl_mcache_checker u_checker (
    .*,
    .slots_held (slots_held),
    .mfl_wait   (u_flush.mfl_wait_reg),
    .idle_state (state_reg == ST_IDLE)
);
