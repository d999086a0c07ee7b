// Map engine checker
`include "rnv_ftl_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_ftl_map_checker (
    input wire                                    clk,
    input wire                                    rst,
    input wire [`RNV_FTL_MAP_ID_W-1:0]            m_map_awid,
    input wire [`RNV_FTL_MAP_ADDR_W-1:0]          m_map_awaddr,
    input wire [`RNV_FTL_MAP_LEN_W-1:0]           m_map_awlen,
    input wire [2:0]                              m_map_awsize,
    input wire [1:0]                              m_map_awburst,
    input wire                                    m_map_awvalid,
    input wire                                    m_map_awready,
    input wire [`RNV_FTL_MAP_DATA_W-1:0]          m_map_wdata,
    input wire [`RNV_FTL_MAP_STRB_W-1:0]          m_map_wstrb,
    input wire                                    m_map_wlast,
    input wire                                    m_map_wvalid,
    input wire                                    m_map_wready,
    input wire [`RNV_FTL_MAP_ID_W-1:0]            m_map_bid,
    input wire [1:0]                              m_map_bresp,
    input wire                                    m_map_bvalid,
    input wire                                    m_map_bready,
    input wire [`RNV_FTL_MAP_ID_W-1:0]            m_map_arid,
    input wire [`RNV_FTL_MAP_ADDR_W-1:0]          m_map_araddr,
    input wire [`RNV_FTL_MAP_LEN_W-1:0]           m_map_arlen,
    input wire [2:0]                              m_map_arsize,
    input wire [1:0]                              m_map_arburst,
    input wire                                    m_map_arvalid,
    input wire                                    m_map_arready,
    input wire [`RNV_FTL_MAP_ID_W-1:0]            m_map_rid,
    input wire [`RNV_FTL_MAP_DATA_W-1:0]          m_map_rdata,
    input wire [1:0]                              m_map_rresp,
    input wire                                    m_map_rlast,
    input wire                                    m_map_rvalid,
    input wire                                    m_map_rready,
    input wire [`RNV_FTL_MAP_PAGE_W-1:0]          cfg_dir_base,
    input wire [`RNV_FTL_MAP_PAGE_W-1:0]          cfg_ftab_base,
    input wire [`RNV_FTL_MAP_PAGE_W-1:0]          cfg_frame_base,
    input wire                                    cfg_seq_load,
    input wire [`RNV_FTL_SEQ_W-1:0]               cfg_seq_value,
    input wire                                    map_idle,
    input wire [`RNV_FTL_SEQ_W-1:0]               map_seq,
    input wire                                    map_fatal,
    input wire                                    map_evt_valid,
    input wire [`RNV_FTL_EVT_W-1:0]               map_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0]         map_evt_value,
    input wire                                    hm_req_valid,
    input wire                                    hm_req_ready,
    input wire [`RNV_FTL_MOP_W-1:0]               hm_req_op,
    input wire [`RNV_FTL_LPN_W-1:0]               hm_req_lpn,
    input wire [`RNV_FTL_ENTRY_W-1:0]             hm_req_new,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            hm_req_id,
    input wire                                    hm_rsp_valid,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            hm_rsp_id,
    input wire [`RNV_FTL_ENTRY_W-1:0]             hm_rsp_old,
    input wire [`RNV_FTL_SEQ_W-1:0]               hm_rsp_seq,
    input wire                                    gm_req_valid,
    input wire                                    gm_req_ready,
    input wire [`RNV_FTL_MOP_W-1:0]               gm_req_op,
    input wire [`RNV_FTL_LPN_W-1:0]               gm_req_lpn,
    input wire [`RNV_FTL_ENTRY_W-1:0]             gm_req_new,
    input wire [`RNV_FTL_ENTRY_W-1:0]             gm_req_cmp,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            gm_req_id,
    input wire                                    gm_rsp_valid,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            gm_rsp_id,
    input wire [`RNV_FTL_ENTRY_W-1:0]             gm_rsp_old,
    input wire                                    gm_rsp_ok,
    input wire [`RNV_FTL_SEQ_W-1:0]               gm_rsp_seq,
    input wire                                    am_req_valid,
    input wire                                    am_req_ready,
    input wire [`RNV_FTL_MOP_W-1:0]               am_req_op,
    input wire [`RNV_FTL_LPN_W-1:0]               am_req_lpn,
    input wire [`RNV_FTL_ENTRY_W-1:0]             am_req_new,
    input wire [`RNV_FTL_ENTRY_W-1:0]             am_req_cmp,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            am_req_id,
    input wire                                    am_rsp_valid,
    input wire [`RNV_FTL_MOP_ID_W-1:0]            am_rsp_id,
    input wire [`RNV_FTL_ENTRY_W-1:0]             am_rsp_old,
    input wire                                    am_rsp_ok,
    input wire [`RNV_FTL_SEQ_W-1:0]               am_rsp_seq,
    input wire                                    vpc_valid,
    input wire                                    vpc_ready,
    input wire                                    vpc_inc,
    input wire [`RNV_FTL_SB_W-1:0]                vpc_inc_sb,
    input wire                                    vpc_dec,
    input wire [`RNV_FTL_SB_W-1:0]                vpc_dec_sb,
    input wire                                    rmove_req_valid,
    input wire                                    rmove_req_ready,
    input wire [`RNV_FTL_MOVE_W-1:0]              rmove_req_dir,
    input wire [`RNV_FTL_SLOT_W-1:0]              rmove_req_slot,
    input wire [`RNV_FTL_MAP_PAGE_W-1:0]          rmove_req_addr,
    input wire                                    rmove_done_valid,
    input wire                                    rmove_done_err,
    input wire                                    mbuf_req_valid,
    input wire                                    mbuf_req_ready,
    input wire                                    mbuf_req_write,
    input wire [`RNV_FTL_SLOT_W-1:0]              mbuf_req_slot,
    input wire [`RNV_FTL_BEAT_W-1:0]              mbuf_req_beat,
    input wire [`RNV_FTL_DATA_W-1:0]              mbuf_req_data,
    input wire                                    mbuf_rsp_valid,
    input wire [`RNV_FTL_DATA_W-1:0]              mbuf_rsp_data,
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
    input wire [                    15:0] holder_vec,
    input wire [                    15:0] held_vec,
    input wire [ 16*`RNV_FTL_LPN_W-1:0]   lpn_flat,
    input wire                            held_found,
    input wire                            rtag_push,
    input wire                            rtag_in_ready,
    input wire                            rtag_out_valid,
    input wire                            btag_push,
    input wire                            btag_in_ready,
    input wire                            btag_out_valid,
    input wire [                     4:0] used_hm,
    input wire [                     4:0] used_gm,
    input wire [                     4:0] used_am,
    input wire                            entry_write_go,
    input wire                            mcm_write_go,
    input wire                            burst_w_go,
    input wire [`RNV_FTL_FRAME_W-1:0]     stage_frame,
    input wire [`RNV_FTL_SEG_ENTRIES_W-1:0] stage_index
);
    /* verilator lint_on UNUSEDSIGNAL */

    localparam NUM_OPS = `RNV_FTL_MAP_OPS;
    localparam LPN_W   = `RNV_FTL_LPN_W;

    wire held_op = (hm_req_op == `RNV_FTL_MOP_XCHG_HELD) || (hm_req_op == `RNV_FTL_MOP_UNLOCK);

    // Work the neighbours are owed
    integer mcm_due;
    integer rmove_due;
    always @(posedge clk) begin
        if (rst) begin
            mcm_due   <= 0;
            rmove_due <= 0;
        end else begin
            mcm_due <= mcm_due + ((mcm_req_valid && mcm_req_ready) ? 1 : 0) - (mcm_rsp_valid ? 1 : 0);
            rmove_due <= rmove_due + ((rmove_req_valid && rmove_req_ready) ? 1 : 0) - (rmove_done_valid ? 1 : 0);
        end
    end

    // No two operations hold the lock of one LPN
    reg lock_clash;
    integer i;
    integer j;
    always @(*) begin
        lock_clash = 1'b0;
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            for (j = i + 1; j < NUM_OPS; j = j + 1) begin
                if (holder_vec[i] && holder_vec[j] && (lpn_flat[i*LPN_W+:LPN_W] == lpn_flat[j*LPN_W+:LPN_W])) begin
                    lock_clash = 1'b1;
                end
            end
        end
    end

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst && $past(rst) |->
        !hm_req_ready && !gm_req_ready && !am_req_ready && !mcm_req_ready && !rmove_req_ready && !vpcm_ready
        && !m_map_arvalid && !m_map_awvalid && !m_map_wvalid && !m_map_rready && !m_map_bready
        && !hm_rsp_valid && !gm_rsp_valid && !am_rsp_valid && !vpc_valid && !miss_valid && !mbuf_req_valid
        && !dirty_valid && !mcm_rsp_valid && !rmove_done_valid && !map_evt_valid);

    // Outgoing handshakes hold until taken
    a_ar_hold: assert property (@(posedge clk) disable iff (rst) m_map_arvalid && !m_map_arready |=>
        m_map_arvalid && $stable({m_map_arid, m_map_araddr, m_map_arlen}));
    a_aw_hold: assert property (@(posedge clk) disable iff (rst) m_map_awvalid && !m_map_awready |=>
        m_map_awvalid && $stable({m_map_awid, m_map_awaddr, m_map_awlen}));
    a_w_hold: assert property (@(posedge clk) disable iff (rst) m_map_wvalid && !m_map_wready |=>
        m_map_wvalid && $stable({m_map_wdata, m_map_wstrb, m_map_wlast}));
    a_vpc_hold: assert property (@(posedge clk) disable iff (rst) vpc_valid && !vpc_ready |=>
        vpc_valid && $stable({vpc_inc, vpc_inc_sb, vpc_dec, vpc_dec_sb}));
    a_miss_hold: assert property (@(posedge clk) disable iff (rst) miss_valid && !miss_ready |=>
        miss_valid && $stable(miss_seg));
    a_mbuf_hold: assert property (@(posedge clk) disable iff (rst) mbuf_req_valid && !mbuf_req_ready |=>
        mbuf_req_valid && $stable({mbuf_req_write, mbuf_req_slot, mbuf_req_beat, mbuf_req_data}));

    // Incoming handshakes hold until taken
    a_hm_hold: assert property (@(posedge clk) disable iff (rst) hm_req_valid && !hm_req_ready |=>
        hm_req_valid && $stable({hm_req_op, hm_req_lpn, hm_req_new, hm_req_id}));
    a_gm_hold: assert property (@(posedge clk) disable iff (rst) gm_req_valid && !gm_req_ready |=>
        gm_req_valid && $stable({gm_req_op, gm_req_lpn, gm_req_new, gm_req_cmp, gm_req_id}));
    a_am_hold: assert property (@(posedge clk) disable iff (rst) am_req_valid && !am_req_ready |=>
        am_req_valid && $stable({am_req_op, am_req_lpn, am_req_new, am_req_cmp, am_req_id}));
    a_mcm_hold: assert property (@(posedge clk) disable iff (rst) mcm_req_valid && !mcm_req_ready |=>
        mcm_req_valid && $stable({mcm_req_cmd, mcm_req_addr, mcm_req_data, mcm_req_slot}));
    a_rmove_hold: assert property (@(posedge clk) disable iff (rst) rmove_req_valid && !rmove_req_ready |=>
        rmove_req_valid && $stable({rmove_req_dir, rmove_req_slot, rmove_req_addr}));
    a_vpcm_hold: assert property (@(posedge clk) disable iff (rst) vpcm_valid && !vpcm_ready |=>
        vpcm_valid && $stable({vpcm_inc, vpcm_inc_sb, vpcm_dec, vpcm_dec_sb}));

    // gm and am never use the held-lock operations, and each held-lock
    // operation names a lock the engine holds
    a_gm_ops: assert property (@(posedge clk) disable iff (rst) gm_req_valid |->
        (gm_req_op == `RNV_FTL_MOP_LOOKUP) || (gm_req_op == `RNV_FTL_MOP_EXCHANGE) || (gm_req_op == `RNV_FTL_MOP_CAS));
    a_am_ops: assert property (@(posedge clk) disable iff (rst) am_req_valid |->
        (am_req_op == `RNV_FTL_MOP_LOOKUP) || (am_req_op == `RNV_FTL_MOP_EXCHANGE) || (am_req_op == `RNV_FTL_MOP_CAS));
    a_hm_no_cas: assert property (@(posedge clk) disable iff (rst) hm_req_valid |-> hm_req_op != `RNV_FTL_MOP_CAS);
    a_held_named: assert property (@(posedge clk) disable iff (rst) hm_req_valid && hm_req_ready && held_op |->
        held_found);

    // One lock per LPN, and each port within its entries
    a_lock_unique: assert property (@(posedge clk) disable iff (rst) !lock_clash);
    a_ops_total: assert property (@(posedge clk) disable iff (rst) used_hm + used_gm + used_am <= NUM_OPS);
    a_hm_room: assert property (@(posedge clk) disable iff (rst)
        used_hm <= NUM_OPS - 2 * `RNV_FTL_MAP_OPS_KEPT);
    a_gm_room: assert property (@(posedge clk) disable iff (rst) used_gm <= `RNV_FTL_MAP_OPS_KEPT);
    a_am_room: assert property (@(posedge clk) disable iff (rst) used_am <= `RNV_FTL_MAP_OPS_KEPT);

    // Every ID 0 answer has its reader, and the tag FIFOs never overflow
    a_rtag_room: assert property (@(posedge clk) disable iff (rst) rtag_push |-> rtag_in_ready);
    a_btag_room: assert property (@(posedge clk) disable iff (rst) btag_push |-> btag_in_ready);
    a_rtag_known: assert property (@(posedge clk) disable iff (rst)
        m_map_rvalid && m_map_rready && (m_map_rid == `RNV_FTL_MAP_ID_ENTRY) |-> rtag_out_valid);
    a_btag_known: assert property (@(posedge clk) disable iff (rst)
        m_map_bvalid && m_map_bready && (m_map_bid == `RNV_FTL_MAP_ID_ENTRY) |-> btag_out_valid);

    // One answer a cycle, and only for work outstanding
    a_one_rsp: assert property (@(posedge clk) disable iff (rst) $onehot0({hm_rsp_valid, gm_rsp_valid, am_rsp_valid}));
    a_mcm_one: assert property (@(posedge clk) disable iff (rst) mcm_due <= 1);
    a_mcm_rsp: assert property (@(posedge clk) disable iff (rst) mcm_rsp_valid |-> mcm_due > 0);
    a_rmove_rsp: assert property (@(posedge clk) disable iff (rst) rmove_done_valid |-> rmove_due > 0);

    // A forwarded map-unit change goes out next
    a_vpcm_forward: assert property (@(posedge clk) disable iff (rst) vpcm_valid && vpcm_ready |=>
        vpc_valid && (vpc_inc == $past(vpcm_inc)) && (vpc_dec == $past(vpcm_dec)));

    // Fatal never clears, and no new address follows it
    a_fatal_stays: assert property (@(posedge clk) disable iff (rst) map_fatal |=> map_fatal);
    a_no_ar_after_fatal: assert property (@(posedge clk) disable iff (rst)
        $past(map_fatal) && !$past(m_map_arvalid) |-> !m_map_arvalid);
    a_no_aw_after_fatal: assert property (@(posedge clk) disable iff (rst)
        $past(map_fatal) && !$past(m_map_awvalid) |-> !m_map_awvalid);

    // Byte address of the entry a single-beat write names, from its AW address and strobe
    localparam [1:0] REGION_DIR  = 2'd0;
    localparam [1:0] REGION_FTAB = 2'd1;

    wire [1:0]  mcm_region = mcm_req_addr[63:62];
    wire [63:0] dir_entry  = {cfg_dir_base, 12'd0} + {40'd0, mcm_req_addr[23:0]};
    wire [63:0] ftab_entry = {cfg_ftab_base, 12'd0} + {40'd0, mcm_req_addr[23:0]};
    wire [63:0] map_entry  = {cfg_frame_base, 12'd0} + {{(52 - `RNV_FTL_FRAME_W) {1'b0}}, stage_frame, 12'd0}
                             + {52'd0, stage_index, 2'd0};
    wire [63:0] w_entry    = m_map_awaddr + ((m_map_wstrb == 8'hF0) ? 64'd4 : 64'd0);
    wire [31:0] w_low      = m_map_wdata[31:0];
    wire [31:0] w_high     = m_map_wdata[63:32];

    // A directory or map entry goes in its own four bytes, a frame-table entry whole
    a_dir_strobe: assert property (@(posedge clk) disable iff (rst)
        mcm_write_go && (mcm_region == REGION_DIR) |=>
        m_map_awvalid && m_map_wvalid && (m_map_awid == `RNV_FTL_MAP_ID_ENTRY) && (m_map_awlen == 8'd0)
        && ((m_map_wstrb == 8'h0F) || (m_map_wstrb == 8'hF0)) && (w_entry == $past(dir_entry))
        && (((m_map_wstrb == 8'hF0) ? w_high : w_low) == $past(mcm_req_data[31:0])));
    a_ftab_strobe: assert property (@(posedge clk) disable iff (rst)
        mcm_write_go && (mcm_region == REGION_FTAB) |=>
        m_map_awvalid && m_map_wvalid && (m_map_awid == `RNV_FTL_MAP_ID_ENTRY) && (m_map_awlen == 8'd0)
        && (m_map_wstrb == 8'hFF) && (m_map_awaddr == $past(ftab_entry)) && (m_map_wdata == $past(mcm_req_data)));
    a_mcm_write_region: assert property (@(posedge clk) disable iff (rst) mcm_write_go |->
        (mcm_region == REGION_DIR) || (mcm_region == REGION_FTAB));
    a_entry_strobe: assert property (@(posedge clk) disable iff (rst) entry_write_go |=>
        m_map_awvalid && m_map_wvalid && (m_map_awid == `RNV_FTL_MAP_ID_ENTRY) && (m_map_awlen == 8'd0)
        && ((m_map_wstrb == 8'h0F) || (m_map_wstrb == 8'hF0)) && (w_entry == $past(map_entry))
        && (w_low == w_high));
    a_burst_strobe: assert property (@(posedge clk) disable iff (rst) burst_w_go |=>
        m_map_wvalid && (m_map_wstrb == 8'hFF));

    // Addresses, strobes, answers and count changes are never undefined when offered
    a_ar_known: assert property (@(posedge clk) disable iff (rst) m_map_arvalid |->
        !$isunknown({m_map_arid, m_map_araddr, m_map_arlen}));
    a_aw_known: assert property (@(posedge clk) disable iff (rst) m_map_awvalid |->
        !$isunknown({m_map_awid, m_map_awaddr, m_map_awlen}));
    a_w_known: assert property (@(posedge clk) disable iff (rst) m_map_wvalid |->
        !$isunknown({m_map_wstrb, m_map_wlast}));
    a_rsp_known: assert property (@(posedge clk) disable iff (rst) hm_rsp_valid || gm_rsp_valid || am_rsp_valid |->
        !$isunknown({hm_rsp_id, gm_rsp_ok}) && (map_fatal || !$isunknown(hm_rsp_old)));
    a_vpc_known: assert property (@(posedge clk) disable iff (rst) vpc_valid |->
        !$isunknown({vpc_inc, vpc_dec}) && !(vpc_inc && $isunknown(vpc_inc_sb))
        && !(vpc_dec && $isunknown(vpc_dec_sb)));

    // Busy reports only a held segment lock's operations
    a_busy_locked0: assert property (@(posedge clk) disable iff (rst) slock_busy[0] |-> $past(slock_valid[0]));
    a_busy_locked1: assert property (@(posedge clk) disable iff (rst) slock_busy[1] |-> $past(slock_valid[1]));

endmodule

bind rnv_ftl_map rnv_ftl_map_checker u_checker (
    .*,
    .holder_vec     (holder_vec),
    .held_vec       (held_vec),
    .lpn_flat       ({lpn_reg[15], lpn_reg[14], lpn_reg[13], lpn_reg[12], lpn_reg[11], lpn_reg[10], lpn_reg[9], lpn_reg[8], lpn_reg[7], lpn_reg[6], lpn_reg[5], lpn_reg[4], lpn_reg[3], lpn_reg[2], lpn_reg[1], lpn_reg[0]}),
    .held_found     (held_found),
    .rtag_push      (u_port.rtag_push),
    .rtag_in_ready  (u_port.rtag_in_ready),
    .rtag_out_valid (u_port.rtag_out_valid),
    .btag_push      (u_port.btag_push),
    .btag_in_ready  (u_port.btag_in_ready),
    .btag_out_valid (u_port.btag_out_valid),
    .used_hm        (used_hm_reg),
    .used_gm        (used_gm_reg),
    .used_am        (used_am_reg),
    .entry_write_go (write_take),
    .mcm_write_go   (u_port.mcm_wr_go && !map_fatal),
    .burst_w_go     (u_port.bulk_w_take),
    .stage_frame    (stage_frame),
    .stage_index    (stage_index)
);
