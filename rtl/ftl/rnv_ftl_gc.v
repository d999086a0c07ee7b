// Garbage collector
`include "rnv_ftl_defs.vh"

module rnv_ftl_gc (
    input wire clk,
    input wire rst,

    // Configuration and status
    input  wire                         cfg_enable,
    input  wire                         cfg_pause,
    input  wire [  `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input  wire [`RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    input  wire [      `RNV_FTL_SB_W:0] cfg_wm_start,
    input  wire [      `RNV_FTL_SB_W:0] cfg_wm_stop,
    input  wire [      `RNV_FTL_SB_W:0] cfg_wm_urgent,
    input  wire [      `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input  wire                         map_fatal,
    output wire                         read_only,

    // Map operations
    output wire                         gm_req_valid,
    input  wire                         gm_req_ready,
    output wire [   `RNV_FTL_MOP_W-1:0] gm_req_op,
    output wire [   `RNV_FTL_LPN_W-1:0] gm_req_lpn,
    output wire [ `RNV_FTL_ENTRY_W-1:0] gm_req_new,
    output wire [ `RNV_FTL_ENTRY_W-1:0] gm_req_cmp,
    output wire [`RNV_FTL_MOP_ID_W-1:0] gm_req_id,
    input  wire                         gm_rsp_valid,
    input  wire [`RNV_FTL_MOP_ID_W-1:0] gm_rsp_id,
    input  wire [ `RNV_FTL_ENTRY_W-1:0] gm_rsp_old,
    input  wire                         gm_rsp_ok,
    input  wire [   `RNV_FTL_SEQ_W-1:0] gm_rsp_seq,

    // Map-unit relocation
    output wire                       gseg_req_valid,
    input  wire                       gseg_req_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] gseg_req_slot,
    output wire [ `RNV_FTL_SEG_W-1:0] gseg_req_seg,
    output wire [ `RNV_FTL_PPN_W-1:0] gseg_req_ppn,
    output wire                       gseg_req_lost,
    input  wire                       gseg_rsp_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] gseg_rsp_slot,
    input  wire                       gseg_rsp_taken,

    // Raw data moves; a move error is fatal and shows in the status
    output wire                           rmove_req_valid,
    input  wire                           rmove_req_ready,
    output wire [    `RNV_FTL_MOVE_W-1:0] rmove_req_dir,
    output wire [    `RNV_FTL_SLOT_W-1:0] rmove_req_slot,
    output wire [`RNV_FTL_MAP_PAGE_W-1:0] rmove_req_addr,
    input  wire                           rmove_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                           rmove_done_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // GC-stream positions and flushes
    output wire                          gp_req_valid,
    input  wire                          gp_req_ready,
    output wire [   `RNV_FTL_SLOT_W-1:0] gp_req_slot,
    output wire [                  31:0] gp_req_name,
    input  wire                          gp_rsp_valid,
    input  wire [   `RNV_FTL_SLOT_W-1:0] gp_rsp_slot,
    input  wire [    `RNV_FTL_PPN_W-1:0] gp_rsp_ppn,
    output wire                          gp_pos_valid,
    output wire [   `RNV_FTL_SLOT_W-1:0] gp_pos_slot,
    output wire                          gp_pos_pad,
    output wire [    `RNV_FTL_SEQ_W-1:0] gp_pos_seq,
    output wire                          gfl_req_valid,
    input  wire                          gfl_req_ready,
    output wire [`RNV_FTL_STREAMS_W-1:0] gfl_req_streams,
    input  wire                          gfl_done_valid,

    // Read fence
    output wire gfn_req_valid,
    input  wire gfn_req_ready,
    input  wire gfn_done_valid,

    // Pacing
    output wire                      pace_valid,
    output wire                      pace_on,
    output wire [`RNV_FTL_VPC_W-1:0] pace_valid_units,
    output wire [`RNV_FTL_VPC_W-1:0] pace_invalid_units,

    // Flash operations
    output wire                                               gop_req_valid,
    input  wire                                               gop_req_ready,
    output wire [                         `RNV_FTL_FOP_W-1:0] gop_req_op,
    output wire                                               gop_req_raw,
    output wire [                       `RNV_FTL_PPAGE_W-1:0] gop_req_page,
    output wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] gop_req_units,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] gop_req_slots,
    output wire [                                       31:0] gop_req_name,
    input  wire                                               gop_rsp_valid,
    input  wire [                        `RNV_FTL_SLOT_W-1:0] gop_rsp_slot,
    input  wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_dstat,
    input  wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_mstat,
    input  wire [                        `RNV_FTL_META_W-1:0] gop_rsp_meta,
    input  wire                                               gop_done_valid,
    input  wire [                         `RNV_FTL_DIE_W-1:0] gop_done_die,
    input  wire [                         `RNV_FTL_FST_W-1:0] gop_done_status,

    // Slots
    output wire                        gsl_req_valid,
    input  wire                        gsl_req_ready,
    output wire [`RNV_FTL_CLASS_W-1:0] gsl_req_class,
    input  wire                        gsl_rsp_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0] gsl_rsp_slot,
    output wire                        grel_valid,
    output wire [ `RNV_FTL_SLOT_W-1:0] grel_slot,

    // Free space
    input wire [          `RNV_FTL_SB_W:0] free_count,
    input wire [`RNV_FTL_FREE_UNITS_W-1:0] free_units,
    input wire [       `RNV_FTL_VPC_W-1:0] gc_stream_room,

    // Firmware operations, events and counters
    input  wire                               gcop_req_valid,
    output wire                               gcop_req_ready,
    input  wire [        `RNV_FTL_GCOP_W-1:0] gcop_req_cmd,
    input  wire [       `RNV_FTL_PPAGE_W-1:0] gcop_req_page,
    input  wire [`RNV_FTL_UNITS_PER_PAGE-1:0] gcop_req_units,
    input  wire [    `RNV_FTL_MAP_PAGE_W-1:0] gcop_req_addr,
    input  wire [                       31:0] gcop_req_name,
    output wire                               gcop_done_valid,
    output wire [         `RNV_FTL_FST_W-1:0] gcop_done_status,
    output wire [         `RNV_FTL_RST_W-1:0] gcop_raw_dstat,
    output wire [         `RNV_FTL_RST_W-1:0] gcop_raw_mstat,
    output wire [        `RNV_FTL_META_W-1:0] gcop_raw_meta,
    output wire                               gc_evt_valid,
    output wire [         `RNV_FTL_EVT_W-1:0] gc_evt_type,
    output wire [   `RNV_FTL_EVT_VALUE_W-1:0] gc_evt_value,
    output wire                               cnt_erase,
    output wire                               gc_active,

    // Victims
    output wire                         vic_req_valid,
    input  wire                         vic_req_ready,
    output wire                         vic_req_named,
    output wire [    `RNV_FTL_SB_W-1:0] vic_req_sb,
    output wire [   `RNV_FTL_VPC_W-1:0] vic_req_room,
    input  wire                         vic_rsp_valid,
    input  wire                         vic_rsp_found,
    input  wire [    `RNV_FTL_SB_W-1:0] vic_rsp_sb,
    input  wire [   `RNV_FTL_VPC_W-1:0] vic_rsp_vpc,
    input  wire [`RNV_FTL_NUM_DIES-1:0] vic_rsp_dies,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit's metadata kind decides how it moves
    input  wire                         vic_rsp_map,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         vic_zero,
    output wire                         sbu_valid,
    input  wire                         sbu_ready,
    output wire                         sbu_free,
    output wire [    `RNV_FTL_SB_W-1:0] sbu_sb,
    output wire [`RNV_FTL_NUM_DIES-1:0] sbu_dies
);

    localparam SB_W = `RNV_FTL_SB_W;
    localparam PAGE_W = `RNV_FTL_PAGE_W;
    localparam DIE_W = `RNV_FTL_DIE_W;
    localparam DIES = `RNV_FTL_NUM_DIES;
    localparam VPC_W = `RNV_FTL_VPC_W;
    localparam UNITS_W = `RNV_FTL_FREE_UNITS_W;
    localparam DCNT_W = DIE_W + 1;
    localparam PAGES_W = PAGE_W + 1;
    localparam CAP_W = DCNT_W + PAGES_W + 2;
    localparam WM_W = SB_W + 1;

    localparam [3:0] C_IDLE = 4'd0;
    localparam [3:0] C_VIC = 4'd1;
    localparam [3:0] C_VWAIT = 4'd2;
    localparam [3:0] C_CAP = 4'd3;
    localparam [3:0] C_SCAN = 4'd4;
    localparam [3:0] C_DRAIN = 4'd5;
    localparam [3:0] C_FLUSH = 4'd6;
    localparam [3:0] C_FLUSH_W = 4'd7;
    localparam [3:0] C_FENCE_W = 4'd9;
    localparam [3:0] C_ERASE = 4'd10;
    localparam [3:0] C_EFAIL = 4'd11;
    localparam [3:0] C_PARK = 4'd12;
    localparam [3:0] C_SBU = 4'd13;
    localparam [3:0] C_END = 4'd14;
    localparam [3:0] C_STOP = 4'd15;
    localparam [3:0] C_RAW = 4'd8;

    localparam [VPC_W-1:0] ROOM_MAX = {VPC_W{1'b1}};
    localparam [7:0] RETRY_WAIT = 8'hFF;
    localparam [7:0] STUCK_LIMIT = 8'hFF;

    wire live = !rst;

    // Number of dies in a mask
    function [DCNT_W-1:0] die_count;
        input [DIES-1:0] mask;
        integer i;
        begin
            die_count = {DCNT_W{1'b0}};
            for (i = 0; i < DIES; i = i + 1) begin
                die_count = die_count + {{(DCNT_W - 1) {1'b0}}, mask[i]};
            end
        end
    endfunction

    reg [3:0] state_reg;
    reg run_reg;
    reg [7:0] retry_reg;
    reg asked_named_reg;
    reg named_reg;
    reg release_reg;
    reg asked_release_reg;
    reg [SB_W-1:0] vic_target_reg;
    reg named_pending_reg;
    reg [SB_W-1:0] named_sb_reg;
    reg release_pending_reg;
    reg [SB_W-1:0] release_sb_reg;
    reg gcop_held_reg;
    reg gcop_done_reg;
    reg raw_done_reg;
    reg [`RNV_FTL_FST_W-1:0] gcop_status_reg;

    reg [SB_W-1:0] vic_sb_reg;
    reg [DIES-1:0] vic_dies_reg;
    reg [VPC_W-1:0] vic_vpc_reg;
    reg [VPC_W-1:0] invalid_reg;
    reg zero_reg;
    reg [PAGE_W-1:0] page_reg;
    reg [DIE_W-1:0] die_reg;
    reg first_reg;
    reg cap_step_reg;

    reg vic_valid_reg;
    reg gsl_valid_reg;
    reg gsl_out_reg;
    reg gop_valid_reg;
    reg gop_erase_reg;
    reg gfl_valid_reg;
    reg gfl_wait_reg;
    reg gfn_valid_reg;
    reg sbu_valid_reg;
    reg handed_reg;
    reg [7:0] stuck_reg;

    reg [DIES-1:0] erase_left_reg;
    reg [DIE_W:0] erase_out_reg;
    reg [DIES-1:0] erase_fail_reg;
    reg any_fail_reg;
    reg cnt_erase_reg;

    reg [CAP_W-1:0] sb_units_reg;
    reg [UNITS_W:0] room_sum_reg;
    reg [VPC_W-1:0] vic_room_reg;

    reg pace_on_reg;
    reg pace_valid_reg;
    reg read_only_reg;
    reg ro_evt_reg;

    reg evt_valid_reg;
    reg [`RNV_FTL_EVT_W-1:0] evt_type_reg;
    reg [`RNV_FTL_EVT_VALUE_W-1:0] evt_value_reg;

    // Raw operations
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the bound checker
    wire raw_busy;
    /* verilator lint_on UNUSEDSIGNAL */
    wire raw_finish;
    wire [`RNV_FTL_FST_W-1:0] raw_result;
    wire [`RNV_FTL_RST_W-1:0] raw_dstat;
    wire [`RNV_FTL_RST_W-1:0] raw_mstat;
    wire [`RNV_FTL_META_W-1:0] raw_meta;
    wire raw_slot_req;
    wire raw_rel_valid;
    wire [`RNV_FTL_SLOT_W-1:0] raw_rel_slot;
    wire raw_op_req;
    wire [`RNV_FTL_FOP_W-1:0] raw_op;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] raw_slots;
    wire lane_rel_valid;
    wire [`RNV_FTL_SLOT_W-1:0] lane_rel_slot;

    // Firmware operations: relocate and release are taken at once, a raw operation at its end
    wire gcop_is_raw = (gcop_req_cmd != `RNV_FTL_GCOP_RELOCATE) && (gcop_req_cmd != `RNV_FTL_GCOP_RELEASE);
    wire gcop_take = live && gcop_req_valid && !gcop_held_reg && !gcop_is_raw;
    wire raw_start = (state_reg == C_IDLE) && !map_fatal && live && gcop_req_valid && !gcop_held_reg && gcop_is_raw;
    wire raw_refuse = (state_reg == C_STOP) && live && gcop_req_valid && !gcop_held_reg && gcop_is_raw;
    wire raw_mode = (state_reg == C_RAW);
    wire raw_ack = live && raw_mode && raw_finish;

    // Lanes
    wire lanes_idle;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0] lanes_ready;
    wire lane_free;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] lane_slots;
    wire handed;
    wire lane_evt_req;
    wire [`RNV_FTL_EVT_W-1:0] lane_evt_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0] lane_evt_value;
    wire lane_evt_grant;

    wire gop_fire = gop_valid_reg && gop_req_ready;
    wire read_issue = gop_fire && !gop_erase_reg;
    wire abandon = (state_reg == C_DRAIN) && !gop_valid_reg;
    reg [PAGE_W-1:0] issue_page;
    reg [DIE_W-1:0] issue_die;
    // A page is read in one or two parts: the lanes ready first, then the rest
    reg [`RNV_FTL_UNITS_PER_PAGE-1:0] left_reg;
    reg [`RNV_FTL_UNITS_PER_PAGE-1:0] read_units_reg;
    wire page_open = (left_reg != {`RNV_FTL_UNITS_PER_PAGE{1'b0}});
    wire [`RNV_FTL_PPAGE_W-1:0] read_page = page_open ? {vic_sb_reg, page_reg, die_reg}
                                                      : {vic_sb_reg, issue_page, issue_die};
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0] ready_left = lanes_ready & left_reg;
    wire [2:0] ready_count = {2'b00, lanes_ready[0]} + {2'b00, lanes_ready[1]}
                           + {2'b00, lanes_ready[2]} + {2'b00, lanes_ready[3]};
    wire read_ok = page_open ? (ready_left == left_reg) : (ready_count >= 3'd2);
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0] read_units = page_open ? left_reg : lanes_ready;
    wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] read_slot_mask = {
        {`RNV_FTL_SLOT_W{read_units_reg[3]}},
        {`RNV_FTL_SLOT_W{read_units_reg[2]}},
        {`RNV_FTL_SLOT_W{read_units_reg[1]}},
        {`RNV_FTL_SLOT_W{read_units_reg[0]}}
    };

    rnv_ftl_gc_units u_units (
        .clk           (clk),
        .rst           (rst),
        .map_fatal     (map_fatal),
        .lane_page     (read_page),
        .assign_valid  (gsl_rsp_valid && !raw_mode),
        .assign_slot   (gsl_rsp_slot),
        .read_issue    ({`RNV_FTL_UNITS_PER_PAGE{read_issue}} & read_units_reg),
        .abandon       (abandon),
        .lanes_idle    (lanes_idle),
        .lanes_ready   (lanes_ready),
        .lane_free     (lane_free),
        .lane_slots    (lane_slots),
        .handed        (handed),
        .gop_rsp_valid (gop_rsp_valid),
        .gop_rsp_slot  (gop_rsp_slot),
        .gop_rsp_dstat (gop_rsp_dstat),
        .gop_rsp_mstat (gop_rsp_mstat),
        .gop_rsp_meta  (gop_rsp_meta),
        .gm_req_valid  (gm_req_valid),
        .gm_req_ready  (gm_req_ready),
        .gm_req_op     (gm_req_op),
        .gm_req_lpn    (gm_req_lpn),
        .gm_req_new    (gm_req_new),
        .gm_req_cmp    (gm_req_cmp),
        .gm_req_id     (gm_req_id),
        .gm_rsp_valid  (gm_rsp_valid),
        .gm_rsp_id     (gm_rsp_id),
        .gm_rsp_old    (gm_rsp_old),
        .gm_rsp_ok     (gm_rsp_ok),
        .gm_rsp_seq    (gm_rsp_seq),
        .gp_req_valid  (gp_req_valid),
        .gp_req_ready  (gp_req_ready),
        .gp_req_slot   (gp_req_slot),
        .gp_req_name   (gp_req_name),
        .gp_rsp_valid  (gp_rsp_valid),
        .gp_rsp_slot   (gp_rsp_slot),
        .gp_rsp_ppn    (gp_rsp_ppn),
        .gp_pos_valid  (gp_pos_valid),
        .gp_pos_slot   (gp_pos_slot),
        .gp_pos_pad    (gp_pos_pad),
        .gp_pos_seq    (gp_pos_seq),
        .gseg_req_valid(gseg_req_valid),
        .gseg_req_ready(gseg_req_ready),
        .gseg_req_slot (gseg_req_slot),
        .gseg_req_seg  (gseg_req_seg),
        .gseg_req_ppn  (gseg_req_ppn),
        .gseg_req_lost (gseg_req_lost),
        .gseg_rsp_valid(gseg_rsp_valid),
        .gseg_rsp_slot (gseg_rsp_slot),
        .gseg_rsp_taken(gseg_rsp_taken),
        .grel_valid    (lane_rel_valid),
        .grel_slot     (lane_rel_slot),
        .lane_evt_req  (lane_evt_req),
        .lane_evt_type (lane_evt_type),
        .lane_evt_value(lane_evt_value),
        .lane_evt_grant(lane_evt_grant)
    );

    rnv_ftl_gc_raw u_raw (
        .clk             (clk),
        .rst             (rst),
        .start           (raw_start),
        .cmd             (gcop_req_cmd),
        .unit_mask       (gcop_req_units),
        .addr            (gcop_req_addr),
        .busy            (raw_busy),
        .finish          (raw_finish),
        .ack             (raw_ack),
        .result          (raw_result),
        .result_dstat    (raw_dstat),
        .result_mstat    (raw_mstat),
        .result_meta     (raw_meta),
        .slot_req        (raw_slot_req),
        .slot_grant      (raw_slot_req && gsl_req_ready),
        .slot_rsp_valid  (raw_mode && gsl_rsp_valid),
        .slot_rsp_slot   (gsl_rsp_slot),
        .rel_valid       (raw_rel_valid),
        .rel_slot        (raw_rel_slot),
        .op_req          (raw_op_req),
        .op_fire         (raw_op_req && gop_req_ready),
        .op              (raw_op),
        .op_slots        (raw_slots),
        .rsp_valid       (raw_mode && gop_rsp_valid),
        .rsp_slot        (gop_rsp_slot),
        .rsp_dstat       (gop_rsp_dstat),
        .rsp_mstat       (gop_rsp_mstat),
        .rsp_meta        (gop_rsp_meta),
        .done_valid      (raw_mode && gop_done_valid),
        .done_status     (gop_done_status),
        .rmove_req_valid (rmove_req_valid),
        .rmove_req_ready (rmove_req_ready),
        .rmove_req_dir   (rmove_req_dir),
        .rmove_req_slot  (rmove_req_slot),
        .rmove_req_addr  (rmove_req_addr),
        .rmove_done_valid(rmove_done_valid)
    );

    // Room the GC and map streams hold, less one superblock kept for the map stream
    wire [PAGES_W-1:0] pages = {1'b0, cfg_last_page} + 1'b1;
    wire [DCNT_W+PAGES_W-1:0] mask_pages = {{PAGES_W{1'b0}}, die_count(cfg_die_mask)} * {{DCNT_W{1'b0}}, pages};
    wire [UNITS_W:0] sb_units_wide = {{(UNITS_W + 1 - CAP_W) {1'b0}}, sb_units_reg};
    wire [UNITS_W:0] room_left = room_sum_reg - sb_units_wide;
    wire room_none = (room_sum_reg <= sb_units_wide);
    wire room_big = (room_left[UNITS_W:VPC_W] != {(UNITS_W + 1 - VPC_W) {1'b0}});

    wire [VPC_W-1:0] room_now = room_none ? {VPC_W{1'b0}} : (room_big ? ROOM_MAX : room_left[VPC_W-1:0]);

    always @(posedge clk) begin
        sb_units_reg <= {mask_pages, 2'b00};
        room_sum_reg <= {{(UNITS_W + 1 - VPC_W) {1'b0}}, gc_stream_room} + {1'b0, free_units};
    end

    // Units of the victim
    wire [DCNT_W+PAGES_W-1:0] vic_pages = {{PAGES_W{1'b0}}, die_count(vic_dies_reg)} * {{DCNT_W{1'b0}}, pages};
    /* verilator lint_off UNUSEDSIGNAL */
    // At most 16 dies x 4,096 pages x 4 units, so the top bit is always 0
    wire [CAP_W-1:0] vic_cap = {vic_pages, 2'b00};
    /* verilator lint_on UNUSEDSIGNAL */

    // Scan cursor: next good die of the page, then the first die of the next page
    wire die_first_found;
    wire [DIE_W-1:0] die_first;
    wire die_next_found;
    wire [DIE_W-1:0] die_next;
    wire [DIES-1:0] dies_above = vic_dies_reg & (({DIES{1'b1}} << die_reg) << 1);
    wire erase_found;
    wire [DIE_W-1:0] erase_die;
    wire fail_found;
    wire [DIE_W-1:0] fail_die;

    rnv_find #(
        .N    (DIES),
        .IDX_W(DIE_W)
    ) u_find_first (
        .bits (vic_dies_reg),
        .found(die_first_found),
        .index(die_first)
    );

    rnv_find #(
        .N    (DIES),
        .IDX_W(DIE_W)
    ) u_find_next (
        .bits (dies_above),
        .found(die_next_found),
        .index(die_next)
    );

    rnv_find #(
        .N    (DIES),
        .IDX_W(DIE_W)
    ) u_find_erase (
        .bits (erase_left_reg),
        .found(erase_found),
        .index(erase_die)
    );

    rnv_find #(
        .N    (DIES),
        .IDX_W(DIE_W)
    ) u_find_fail (
        .bits (erase_fail_reg),
        .found(fail_found),
        .index(fail_die)
    );

    // The cursor names the page of the last read; each lane keeps the page of its own unit.
    // Work out the next read one cycle ahead, because no read issues in the cycle after the last one.
    always @(posedge clk) begin
        issue_page <= (first_reg || die_next_found) ? page_reg : page_reg + 1'b1;
        issue_die  <= first_reg ? die_reg : (die_next_found ? die_next : die_first);
    end
    wire scan_end = !die_first_found || (!page_open && !first_reg && !die_next_found && (page_reg == cfg_last_page));
    wire start_ok = cfg_enable && !cfg_pause && !map_fatal && (retry_reg == 8'd0) && (run_reg || named_pending_reg);
    wire gfl_free = !gfl_valid_reg && !gfl_wait_reg;
    wire evt_efail = (state_reg == C_EFAIL) && fail_found;
    wire evt_park = (state_reg == C_PARK);
    wire evt_ro = ro_evt_reg && !evt_efail && !evt_park;
    wire ctl_evt = evt_efail || evt_park || ro_evt_reg;
    wire [WM_W-1:0] free_now = free_count;
    wire at_reserve = (free_now <= cfg_wm_reserve);
    wire [SB_W-1:0] gcop_sb = gcop_req_page[`RNV_FTL_PPAGE_W-1:`RNV_FTL_PPAGE_W-SB_W];

    // Run a victim from pick to erase
    always @(posedge clk) begin
        if (rst) begin
            state_reg           <= C_IDLE;
            run_reg             <= 1'b0;
            retry_reg           <= 8'd0;
            asked_named_reg     <= 1'b0;
            named_reg           <= 1'b0;
            release_reg         <= 1'b0;
            asked_release_reg   <= 1'b0;
            vic_target_reg      <= {SB_W{1'b0}};
            named_pending_reg   <= 1'b0;
            named_sb_reg        <= {SB_W{1'b0}};
            release_pending_reg <= 1'b0;
            release_sb_reg      <= {SB_W{1'b0}};
            gcop_held_reg       <= 1'b0;
            gcop_done_reg       <= 1'b0;
            raw_done_reg        <= 1'b0;
            gcop_status_reg     <= `RNV_FTL_FST_DONE;
            vic_sb_reg          <= {SB_W{1'b0}};
            vic_dies_reg        <= {DIES{1'b0}};
            vic_vpc_reg         <= {VPC_W{1'b0}};
            invalid_reg         <= {VPC_W{1'b0}};
            zero_reg            <= 1'b0;
            page_reg            <= {PAGE_W{1'b0}};
            die_reg             <= {DIE_W{1'b0}};
            first_reg           <= 1'b0;
            cap_step_reg        <= 1'b0;
            left_reg            <= {`RNV_FTL_UNITS_PER_PAGE{1'b0}};
            read_units_reg      <= {`RNV_FTL_UNITS_PER_PAGE{1'b0}};
            vic_valid_reg       <= 1'b0;
            gsl_valid_reg       <= 1'b0;
            gsl_out_reg         <= 1'b0;
            gop_valid_reg       <= 1'b0;
            gop_erase_reg       <= 1'b0;
            gfl_valid_reg       <= 1'b0;
            gfl_wait_reg        <= 1'b0;
            gfn_valid_reg       <= 1'b0;
            sbu_valid_reg       <= 1'b0;
            handed_reg          <= 1'b0;
            stuck_reg           <= 8'd0;
            erase_left_reg      <= {DIES{1'b0}};
            erase_out_reg       <= {(DIE_W + 1) {1'b0}};
            erase_fail_reg      <= {DIES{1'b0}};
            any_fail_reg        <= 1'b0;
            cnt_erase_reg       <= 1'b0;
            vic_room_reg        <= {VPC_W{1'b0}};
            read_only_reg       <= 1'b0;
            ro_evt_reg          <= 1'b0;
        end else begin
            gcop_done_reg <= 1'b0;
            cnt_erase_reg <= 1'b0;

            // Watermarks
            if (free_now <= cfg_wm_start) begin
                run_reg <= 1'b1;
            end else if (free_now > cfg_wm_stop) begin
                run_reg <= 1'b0;
            end
            if (retry_reg != 8'd0) begin
                retry_reg <= retry_reg - 8'd1;
            end

            // Read-only ends when space is back above the reserve
            if (!at_reserve) begin
                read_only_reg <= 1'b0;
            end
            if (evt_ro) begin
                ro_evt_reg <= 1'b0;
            end

            // Relocate and release wait for their victim turn; a raw operation ends at its acknowledge
            if (gcop_take) begin
                gcop_held_reg <= 1'b1;
                if (gcop_req_cmd == `RNV_FTL_GCOP_RELOCATE) begin
                    named_pending_reg <= 1'b1;
                    named_sb_reg      <= gcop_sb;
                end else begin
                    release_pending_reg <= 1'b1;
                    release_sb_reg      <= gcop_sb;
                end
            end
            raw_done_reg <= raw_ack;
            if (raw_refuse) begin
                gcop_done_reg   <= 1'b1;
                gcop_status_reg <= `RNV_FTL_GCOP_REFUSED;
            end

            // Count the victim down
            if (vic_zero && (state_reg != C_IDLE)) begin
                zero_reg <= 1'b1;
            end

            // Slot requests
            if (gsl_valid_reg && gsl_req_ready) begin
                gsl_valid_reg <= 1'b0;
                gsl_out_reg   <= 1'b1;
                stuck_reg     <= 8'd0;
            end else if (gsl_valid_reg && (stuck_reg != STUCK_LIMIT)) begin
                stuck_reg <= stuck_reg + 8'd1;
            end
            if (gsl_rsp_valid) begin
                gsl_out_reg <= 1'b0;
            end

            // Flushes, including one when slots are short and units wait in open pages
            if (handed) begin
                handed_reg <= 1'b1;
            end
            if (gfl_valid_reg && gfl_req_ready) begin
                gfl_valid_reg <= 1'b0;
                gfl_wait_reg  <= 1'b1;
            end
            if (gfl_done_valid) begin
                gfl_wait_reg <= 1'b0;
            end
            if ((state_reg == C_SCAN) && gfl_free && handed_reg && (stuck_reg == STUCK_LIMIT)) begin
                gfl_valid_reg <= 1'b1;
                handed_reg    <= 1'b0;
            end

            // Flash operation transfers and erase ends
            if (read_issue) begin
                if (!page_open) begin
                    page_reg  <= issue_page;
                    die_reg   <= issue_die;
                    first_reg <= 1'b0;
                    left_reg  <= ~read_units_reg;
                end else begin
                    left_reg <= left_reg & ~read_units_reg;
                end
            end
            if (gop_fire) begin
                gop_valid_reg <= 1'b0;
                if (gop_erase_reg) begin
                    erase_left_reg[erase_die] <= 1'b0;
                end
            end
            if (gop_done_valid && !raw_mode) begin
                if (gop_done_status == `RNV_FTL_FST_ERASE_FAIL) begin
                    erase_fail_reg[gop_done_die] <= 1'b1;
                end else begin
                    cnt_erase_reg <= 1'b1;
                end
            end
            if (gop_done_valid && raw_mode && (raw_op == `RNV_FTL_FOP_ERASE) &&
                (gop_done_status == `RNV_FTL_FST_DONE)) begin
                cnt_erase_reg <= 1'b1;
            end
            erase_out_reg <= erase_out_reg + {{DIE_W{1'b0}}, gop_fire && gop_erase_reg} -
                {{DIE_W{1'b0}}, gop_done_valid && !raw_mode};

            if (gfn_valid_reg && gfn_req_ready) begin
                gfn_valid_reg <= 1'b0;
            end
            if (vic_valid_reg && vic_req_ready) begin
                vic_valid_reg <= 1'b0;
            end
            if (sbu_valid_reg && sbu_ready) begin
                sbu_valid_reg <= 1'b0;
            end

            case (state_reg)
                C_IDLE: begin
                    zero_reg      <= 1'b0;
                    named_reg     <= 1'b0;
                    release_reg   <= 1'b0;
                    gop_erase_reg <= 1'b0;
                    if (map_fatal) begin
                        state_reg <= C_STOP;
                    end else if (raw_start) begin
                        state_reg <= C_RAW;
                    end else if (release_pending_reg && cfg_enable && !map_fatal) begin
                        asked_named_reg   <= 1'b1;
                        asked_release_reg <= 1'b1;
                        vic_target_reg    <= release_sb_reg;
                        vic_valid_reg     <= 1'b1;
                        state_reg         <= C_VIC;
                    end else if (start_ok) begin
                        asked_named_reg   <= named_pending_reg;
                        asked_release_reg <= 1'b0;
                        vic_target_reg    <= named_sb_reg;
                        vic_room_reg      <= room_now;
                        vic_valid_reg     <= 1'b1;
                        state_reg         <= C_VIC;
                    end
                end

                C_VIC: begin
                    if (vic_valid_reg && vic_req_ready) begin
                        state_reg <= C_VWAIT;
                    end
                end

                C_VWAIT: begin
                    if (vic_rsp_valid) begin
                        if (asked_release_reg) begin
                            release_pending_reg <= 1'b0;
                        end else if (asked_named_reg) begin
                            named_pending_reg <= 1'b0;
                        end
                        if (vic_rsp_found) begin
                            named_reg    <= asked_named_reg;
                            release_reg  <= asked_release_reg;
                            vic_sb_reg   <= vic_rsp_sb;
                            vic_dies_reg <= vic_rsp_dies;
                            vic_vpc_reg  <= vic_rsp_vpc;
                            page_reg     <= {PAGE_W{1'b0}};
                            if (asked_release_reg) begin
                                // A released superblock is erased whatever its count.
                                zero_reg  <= 1'b1;
                                state_reg <= C_FLUSH;
                            end else begin
                                zero_reg  <= (vic_rsp_vpc == {VPC_W{1'b0}});
                                state_reg <= C_CAP;
                            end
                        end else begin
                            state_reg <= C_IDLE;
                            if (asked_named_reg) begin
                                gcop_held_reg   <= 1'b0;
                                gcop_done_reg   <= 1'b1;
                                gcop_status_reg <= `RNV_FTL_GCOP_REFUSED;
                            end else begin
                                retry_reg <= RETRY_WAIT;
                                if (at_reserve && !read_only_reg) begin
                                    read_only_reg <= 1'b1;
                                    ro_evt_reg    <= 1'b1;
                                end
                            end
                        end
                    end
                end

                // A victim with no invalid unit frees nothing.
                // Take the victim's unit count first, then the invalid units, to keep the multiply alone.
                C_CAP: begin
                    cap_step_reg <= !cap_step_reg;
                    if (!cap_step_reg) begin
                        invalid_reg <= vic_cap[VPC_W-1:0];
                    end else begin
                        invalid_reg <= invalid_reg - vic_vpc_reg;
                        die_reg     <= die_first;
                        first_reg   <= 1'b1;
                        left_reg    <= {`RNV_FTL_UNITS_PER_PAGE{1'b0}};
                        state_reg   <= C_SCAN;
                        if ((vic_vpc_reg >= invalid_reg) && at_reserve && !read_only_reg) begin
                            read_only_reg <= 1'b1;
                            ro_evt_reg    <= 1'b1;
                        end
                    end
                end

                C_SCAN: begin
                    if (zero_reg || scan_end || map_fatal) begin
                        state_reg <= C_DRAIN;
                    end else begin
                        if (!gsl_valid_reg && !gsl_out_reg && lane_free) begin
                            gsl_valid_reg <= 1'b1;
                        end
                        if (!gop_valid_reg && read_ok) begin
                            gop_valid_reg  <= 1'b1;
                            read_units_reg <= read_units;
                        end
                    end
                end

                C_DRAIN: begin
                    if (!gop_valid_reg && !gsl_valid_reg && !gsl_out_reg && lanes_idle) begin
                        state_reg <= map_fatal ? C_STOP : C_FLUSH;
                    end
                end

                C_FLUSH: begin
                    if (gfl_free) begin
                        gfl_valid_reg <= 1'b1;
                        handed_reg    <= 1'b0;
                        state_reg     <= C_FLUSH_W;
                    end
                end

                C_FLUSH_W: begin
                    if (gfl_done_valid) begin
                        state_reg     <= zero_reg ? C_FENCE_W : C_PARK;
                        gfn_valid_reg <= zero_reg;
                    end
                end

                C_FENCE_W: begin
                    if (gfn_done_valid) begin
                        erase_left_reg <= vic_dies_reg;
                        erase_fail_reg <= {DIES{1'b0}};
                        gop_erase_reg  <= 1'b1;
                        state_reg      <= C_ERASE;
                    end
                end

                C_ERASE: begin
                    if (erase_found && !gop_valid_reg) begin
                        gop_valid_reg <= 1'b1;
                    end
                    if (!erase_found && !gop_valid_reg && (erase_out_reg == {(DIE_W + 1) {1'b0}})) begin
                        sbu_valid_reg <= 1'b1;
                        state_reg     <= C_SBU;
                    end
                end

                // Log each failed die after the superblock manager has taken the mask
                C_EFAIL: begin
                    if (fail_found) begin
                        erase_fail_reg[fail_die] <= 1'b0;
                    end else begin
                        state_reg <= C_END;
                    end
                end

                C_PARK: begin
                    sbu_valid_reg <= 1'b1;
                    state_reg     <= C_SBU;
                end

                C_SBU: begin
                    if (sbu_valid_reg && sbu_ready) begin
                        any_fail_reg <= (erase_fail_reg != {DIES{1'b0}});
                        state_reg    <= C_EFAIL;
                    end
                end

                C_END: begin
                    state_reg <= C_IDLE;
                    if (named_reg || release_reg) begin
                        gcop_held_reg   <= 1'b0;
                        gcop_done_reg   <= 1'b1;
                        gcop_status_reg <= any_fail_reg ? `RNV_FTL_FST_ERASE_FAIL : `RNV_FTL_FST_DONE;
                    end
                end

                C_RAW: begin
                    if (raw_ack) begin
                        state_reg <= C_IDLE;
                    end
                end

                // After a map memory error every firmware operation is refused.
                C_STOP: begin
                    if (gcop_held_reg) begin
                        gcop_held_reg       <= 1'b0;
                        named_pending_reg   <= 1'b0;
                        release_pending_reg <= 1'b0;
                        gcop_done_reg       <= 1'b1;
                        gcop_status_reg     <= `RNV_FTL_GCOP_REFUSED;
                    end
                end

                default: begin
                    state_reg <= C_IDLE;
                end
            endcase
        end
    end

    // Events: the collector's own first, then the lanes'
    assign lane_evt_grant = lane_evt_req && !ctl_evt;

    always @(posedge clk) begin
        if (rst) begin
            evt_valid_reg <= 1'b0;
        end else begin
            evt_valid_reg <= ctl_evt || lane_evt_req;
        end
        if (evt_efail) begin
            evt_type_reg <= `RNV_FTL_EVT_ERASE_FAIL;
            evt_value_reg <= {
                {(`RNV_FTL_EVT_VALUE_W - `RNV_FTL_PPN_W) {1'b0}},
                vic_sb_reg,
                {PAGE_W{1'b0}},
                fail_die,
                {`RNV_FTL_UNIT_W{1'b0}}
            };
        end else if (evt_park) begin
            evt_type_reg  <= `RNV_FTL_EVT_VPC_LEFT;
            evt_value_reg <= {{(`RNV_FTL_EVT_VALUE_W - SB_W) {1'b0}}, vic_sb_reg};
        end else if (ro_evt_reg) begin
            evt_type_reg  <= `RNV_FTL_EVT_READ_ONLY;
            evt_value_reg <= {{(`RNV_FTL_EVT_VALUE_W - WM_W) {1'b0}}, free_now};
        end else begin
            evt_type_reg  <= lane_evt_type;
            evt_value_reg <= lane_evt_value;
        end
    end

    // Pace host writes while the free count is below the urgent watermark
    wire collecting = (state_reg != C_IDLE) && (state_reg != C_VIC) && (state_reg != C_VWAIT) && (state_reg != C_CAP) &&
        (state_reg != C_RAW) && (state_reg != C_STOP);
    wire pacing = collecting && !release_reg && (free_now < cfg_wm_urgent);

    always @(posedge clk) begin
        if (rst) begin
            pace_on_reg    <= 1'b0;
            pace_valid_reg <= 1'b0;
        end else begin
            pace_valid_reg <= (pacing != pace_on_reg);
            pace_on_reg    <= pacing;
        end
    end

    assign read_only = read_only_reg;

    // Lanes are idle while a raw operation runs, so the two release sources never meet.
    assign grel_valid = lane_rel_valid || raw_rel_valid;
    assign grel_slot = lane_rel_valid ? lane_rel_slot : raw_rel_slot;

    assign gfl_req_valid = live && gfl_valid_reg;
    // Program the host stream too before an erase, because a host unit that superseded a
    // victim unit may still wait in an open page while the victim holds its only durable copy
    assign gfl_req_streams = `RNV_FTL_FLUSH_GC | `RNV_FTL_FLUSH_MAP |
                             ((state_reg == C_FLUSH_W) ? `RNV_FTL_FLUSH_HOST : {`RNV_FTL_STREAMS_W{1'b0}});
    assign gfn_req_valid = live && gfn_valid_reg;

    assign pace_valid = live && pace_valid_reg;
    assign pace_on = pace_on_reg;
    assign pace_valid_units = vic_vpc_reg;
    assign pace_invalid_units = invalid_reg;

    assign gop_req_valid = (live && gop_valid_reg) || raw_op_req;
    assign gop_req_op = raw_mode ? raw_op : (gop_erase_reg ? `RNV_FTL_FOP_ERASE : `RNV_FTL_FOP_READ);
    assign gop_req_raw = raw_mode;
    assign gop_req_page  = raw_mode ? gcop_req_page :
        (gop_erase_reg ? {vic_sb_reg, {PAGE_W{1'b0}}, erase_die} : read_page);
    assign gop_req_units = raw_mode ? gcop_req_units :
        (gop_erase_reg ? {`RNV_FTL_UNITS_PER_PAGE{1'b0}} : read_units_reg);
    assign gop_req_slots = raw_mode ? raw_slots :
        (gop_erase_reg ? {(`RNV_FTL_UNITS_PER_PAGE * `RNV_FTL_SLOT_W) {1'b0}} : lane_slots & read_slot_mask);
    assign gop_req_name = raw_mode ? gcop_req_name : 32'b0;

    assign gsl_req_valid = (live && gsl_valid_reg) || raw_slot_req;
    assign gsl_req_class = raw_mode ? `RNV_FTL_CLASS_RAW : `RNV_FTL_CLASS_GC;

    assign gcop_req_ready = gcop_take || raw_ack || raw_refuse;
    assign gcop_done_valid = live && (gcop_done_reg || raw_done_reg);
    assign gcop_done_status = raw_done_reg ? raw_result : gcop_status_reg;
    assign gcop_raw_dstat = raw_dstat;
    assign gcop_raw_mstat = raw_mstat;
    assign gcop_raw_meta = raw_meta;

    assign gc_evt_valid = live && evt_valid_reg;
    assign gc_evt_type = evt_type_reg;
    assign gc_evt_value = evt_value_reg;
    assign cnt_erase = live && cnt_erase_reg;
    assign gc_active = (state_reg != C_IDLE) && (state_reg != C_STOP);

    assign vic_req_valid = live && vic_valid_reg;
    assign vic_req_named = asked_named_reg;
    assign vic_req_sb = vic_target_reg;
    assign vic_req_room = vic_room_reg;

    assign sbu_valid = live && sbu_valid_reg;
    assign sbu_free = zero_reg;
    assign sbu_sb = vic_sb_reg;
    assign sbu_dies = erase_fail_reg;

endmodule
