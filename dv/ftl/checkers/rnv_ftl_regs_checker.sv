// Firmware registers checker
`include "rnv_ftl_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_ftl_regs_checker (
    input wire                               clk,
    input wire                               rst,
    input wire [     `RNV_FTL_FW_ADDR_W-1:0] s_fw_awaddr,
    input wire                               s_fw_awvalid,
    input wire                               s_fw_awready,
    input wire [    `RNV_FTL_REG_DATA_W-1:0] s_fw_wdata,
    input wire [  `RNV_FTL_REG_DATA_W/8-1:0] s_fw_wstrb,
    input wire                               s_fw_wvalid,
    input wire                               s_fw_wready,
    input wire [                        1:0] s_fw_bresp,
    input wire                               s_fw_bvalid,
    input wire                               s_fw_bready,
    input wire [     `RNV_FTL_FW_ADDR_W-1:0] s_fw_araddr,
    input wire                               s_fw_arvalid,
    input wire                               s_fw_arready,
    input wire [    `RNV_FTL_REG_DATA_W-1:0] s_fw_rdata,
    input wire [                        1:0] s_fw_rresp,
    input wire                               s_fw_rvalid,
    input wire                               s_fw_rready,
    input wire                               fw_irq,
    input wire                               cfg_enable,
    input wire                               cfg_pause,
    input wire [       `RNV_FTL_LBADS_W-1:0] cfg_lbads,
    input wire [           `RNV_FTL_LPN_W:0] cfg_capacity,
    input wire [        `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input wire [      `RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    input wire [            `RNV_FTL_SB_W:0] cfg_wm_start,
    input wire [            `RNV_FTL_SB_W:0] cfg_wm_stop,
    input wire [            `RNV_FTL_SB_W:0] cfg_wm_urgent,
    input wire [            `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input wire [      `RNV_FTL_BSHIFT_W-1:0] cfg_bucket_shift,
    input wire [        `RNV_FTL_IDLE_W-1:0] cfg_idle_time,
    input wire [    `RNV_FTL_MAP_PAGE_W-1:0] cfg_dir_base,
    input wire [    `RNV_FTL_MAP_PAGE_W-1:0] cfg_ftab_base,
    input wire [    `RNV_FTL_MAP_PAGE_W-1:0] cfg_frame_base,
    input wire [   `RNV_FTL_FRAME_CNT_W-1:0] cfg_frames,
    input wire                               cfg_seq_load,
    input wire [         `RNV_FTL_SEQ_W-1:0] cfg_seq_value,
    input wire                               cmd_idle,
    input wire                               map_idle,
    input wire                               mcache_idle,
    input wire                               alloc_idle,
    input wire                               fsched_idle,
    input wire [         `RNV_FTL_SEQ_W-1:0] map_seq,
    input wire                               map_fatal,
    input wire                               read_only,
    input wire                               cmd_evt_valid,
    input wire [         `RNV_FTL_EVT_W-1:0] cmd_evt_type,
    input wire [   `RNV_FTL_EVT_VALUE_W-1:0] cmd_evt_value,
    input wire                               map_evt_valid,
    input wire [         `RNV_FTL_EVT_W-1:0] map_evt_type,
    input wire [   `RNV_FTL_EVT_VALUE_W-1:0] map_evt_value,
    input wire                               mcache_evt_valid,
    input wire [         `RNV_FTL_EVT_W-1:0] mcache_evt_type,
    input wire [   `RNV_FTL_EVT_VALUE_W-1:0] mcache_evt_value,
    input wire                               alloc_evt_valid,
    input wire [         `RNV_FTL_EVT_W-1:0] alloc_evt_type,
    input wire [   `RNV_FTL_EVT_VALUE_W-1:0] alloc_evt_value,
    input wire                               cnt_host_read,
    input wire                               cnt_host_write,
    input wire                               cnt_gc_unit,
    input wire                               cnt_map_unit,
    input wire                               rop_req_valid,
    input wire                               rop_req_ready,
    input wire [        `RNV_FTL_FOPR_W-1:0] rop_req_op,
    input wire [         `RNV_FTL_LPN_W-1:0] rop_req_lpn,
    input wire [           `RNV_FTL_LPN_W:0] rop_req_count,
    input wire                               rop_done_valid,
    input wire                               rop_done_err,
    input wire                               fall_req_valid,
    input wire                               fall_req_ready,
    input wire                               fall_done_valid,
    input wire                               tbl_req_valid,
    input wire                               tbl_req_ready,
    input wire                               tbl_req_write,
    input wire [          `RNV_FTL_SB_W-1:0] tbl_req_sb,
    input wire [         `RNV_FTL_SBE_W-1:0] tbl_req_entry,
    input wire                               tbl_rsp_valid,
    input wire [         `RNV_FTL_SBE_W-1:0] tbl_rsp_entry,
    input wire                               free_push_valid,
    input wire                               free_push_ready,
    input wire [          `RNV_FTL_SB_W-1:0] free_push_sb,
    input wire [            `RNV_FTL_SB_W:0] free_count,
    input wire                               gcop_req_valid,
    input wire                               gcop_req_ready,
    input wire [        `RNV_FTL_GCOP_W-1:0] gcop_req_cmd,
    input wire [       `RNV_FTL_PPAGE_W-1:0] gcop_req_page,
    input wire [`RNV_FTL_UNITS_PER_PAGE-1:0] gcop_req_units,
    input wire [    `RNV_FTL_MAP_PAGE_W-1:0] gcop_req_addr,
    input wire [                       31:0] gcop_req_name,
    input wire                               gcop_done_valid,
    input wire [         `RNV_FTL_FST_W-1:0] gcop_done_status,
    input wire [         `RNV_FTL_RST_W-1:0] gcop_raw_dstat,
    input wire [         `RNV_FTL_RST_W-1:0] gcop_raw_mstat,
    input wire [        `RNV_FTL_META_W-1:0] gcop_raw_meta,
    input wire                               gc_evt_valid,
    input wire [         `RNV_FTL_EVT_W-1:0] gc_evt_type,
    input wire [   `RNV_FTL_EVT_VALUE_W-1:0] gc_evt_value,
    input wire                               cnt_erase,
    input wire                               gc_active,

    // Internal state
    input wire       enabled,
    input wire [3:0] log_count
);
    /* verilator lint_on UNUSEDSIGNAL */

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst |->
        !s_fw_awready && !s_fw_wready && !s_fw_bvalid && !s_fw_arready && !s_fw_rvalid && !rop_req_valid &&
        !fall_req_valid && !tbl_req_valid && !free_push_valid && !gcop_req_valid && !cfg_seq_load);

    // Slave: address and data together, responses held until taken
    a_aw_with_w: assert property (@(posedge clk) s_fw_awready == s_fw_wready);
    a_aw_valid: assert property (@(posedge clk) s_fw_awready |-> s_fw_awvalid && s_fw_wvalid);
    a_one_write: assert property (@(posedge clk) disable iff (rst) s_fw_bvalid |-> !s_fw_awready);
    a_one_read: assert property (@(posedge clk) disable iff (rst) s_fw_rvalid |-> !s_fw_arready);
    a_b_hold: assert property (@(posedge clk) disable iff (rst)
        s_fw_bvalid && !s_fw_bready |=> s_fw_bvalid && (s_fw_bresp == 2'b00));
    a_r_hold: assert property (@(posedge clk) disable iff (rst) s_fw_rvalid && !s_fw_rready |=>
        s_fw_rvalid && $stable(s_fw_rdata));
    a_r_after_ar: assert property (@(posedge clk) disable iff (rst) s_fw_arvalid && s_fw_arready |=> s_fw_rvalid);

    // Requests hold their payload until the transfer
    a_rop_hold: assert property (@(posedge clk) disable iff (rst) rop_req_valid && !rop_req_ready |=>
        rop_req_valid && $stable({rop_req_op, rop_req_lpn, rop_req_count}));
    a_fall_hold: assert property (@(posedge clk) disable iff (rst) fall_req_valid && !fall_req_ready |=>
        fall_req_valid);
    a_tbl_hold: assert property (@(posedge clk) disable iff (rst) tbl_req_valid && !tbl_req_ready |=>
        tbl_req_valid && $stable({tbl_req_write, tbl_req_sb, tbl_req_entry}));
    a_push_hold: assert property (@(posedge clk) disable iff (rst)
        free_push_valid && !free_push_ready |=> free_push_valid && $stable(free_push_sb));
    a_gcop_hold: assert property (@(posedge clk) disable iff (rst) gcop_req_valid && !gcop_req_ready |=>
        gcop_req_valid && $stable({gcop_req_cmd, gcop_req_page, gcop_req_units, gcop_req_addr, gcop_req_name}));

    // Configuration read at any time never moves while the FTL is enabled
    a_cfg_still: assert property (@(posedge clk) disable iff (rst) enabled && $past(enabled) |->
        $stable({cfg_lbads, cfg_capacity, cfg_last_page, cfg_die_mask, cfg_bucket_shift, cfg_dir_base,
        cfg_ftab_base, cfg_frame_base, cfg_frames}));
    a_seq_load: assert property (@(posedge clk) disable iff (rst) cfg_seq_load |-> !cfg_enable);
    a_table_disabled: assert property (@(posedge clk) disable iff (rst)
        free_push_valid || (tbl_req_valid && tbl_req_write) |-> !enabled);

    // Ranges in bounds
    a_lbads_range: assert property (@(posedge clk) disable iff (rst) (cfg_lbads >= 4'd9) && (cfg_lbads <= 4'd12));
    a_frames_range: assert property (@(posedge clk) disable iff (rst) (cfg_frames != 0) && (cfg_frames <= 13'd4096));
    a_rop_count: assert property (@(posedge clk) disable iff (rst)
        rop_req_valid |-> (rop_req_count != 0) &&
        (({2'b00, rop_req_lpn} + {1'b0, rop_req_count}) <= {1'b0, cfg_capacity}));
    a_log_depth: assert property (@(posedge clk) disable iff (rst) log_count <= 4'd8);

endmodule

bind rnv_ftl_regs rnv_ftl_regs_checker u_checker (
    .*,
    .enabled  (enabled_reg),
    .log_count(u_log.count_reg)
);
