// FTL write allocator
`include "rnv_ftl_defs.vh"

module rnv_ftl_alloc (
    input wire clk,
    input wire rst,

    // Configuration and status
    input  wire                            cfg_enable,
    input  wire                            cfg_pause,
    input  wire [     `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input  wire [     `RNV_FTL_IDLE_W-1:0] cfg_idle_time,
    input  wire [         `RNV_FTL_SB_W:0] cfg_wm_reserve,
    input  wire [         `RNV_FTL_SB_W:0] free_count,
    output wire                            alloc_idle,
    // A fatal map error changes nothing here until re-placement is built
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                            map_fatal,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            alloc_evt_valid,
    output wire [      `RNV_FTL_EVT_W-1:0] alloc_evt_type,
    output wire [`RNV_FTL_EVT_VALUE_W-1:0] alloc_evt_value,
    output wire                            cnt_gc_unit,
    output wire                            cnt_map_unit,

    // Re-placement map operations, kept idle until the failure path is built
    output wire                         am_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         am_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [   `RNV_FTL_MOP_W-1:0] am_req_op,
    output wire [   `RNV_FTL_LPN_W-1:0] am_req_lpn,
    output wire [ `RNV_FTL_ENTRY_W-1:0] am_req_new,
    output wire [ `RNV_FTL_ENTRY_W-1:0] am_req_cmp,
    output wire [`RNV_FTL_MOP_ID_W-1:0] am_req_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         am_rsp_valid,
    input  wire [`RNV_FTL_MOP_ID_W-1:0] am_rsp_id,
    input  wire [ `RNV_FTL_ENTRY_W-1:0] am_rsp_old,
    input  wire                         am_rsp_ok,
    input  wire [   `RNV_FTL_SEQ_W-1:0] am_rsp_seq,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host stream positions
    input  wire                       hp_req_valid,
    output wire                       hp_req_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0] hp_req_slot,
    input  wire [               31:0] hp_req_name,
    output wire                       hp_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] hp_rsp_slot,
    output wire [ `RNV_FTL_PPN_W-1:0] hp_rsp_ppn,
    input  wire                       hp_pos_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] hp_pos_slot,
    input  wire                       hp_pos_pad,
    input  wire [ `RNV_FTL_SEQ_W-1:0] hp_pos_seq,

    // GC stream positions
    input  wire                       gp_req_valid,
    output wire                       gp_req_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0] gp_req_slot,
    input  wire [               31:0] gp_req_name,
    output wire                       gp_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] gp_rsp_slot,
    output wire [ `RNV_FTL_PPN_W-1:0] gp_rsp_ppn,
    input  wire                       gp_pos_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] gp_pos_slot,
    input  wire                       gp_pos_pad,
    input  wire [ `RNV_FTL_SEQ_W-1:0] gp_pos_seq,

    // Map stream positions
    input  wire                       mp_req_valid,
    output wire                       mp_req_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0] mp_req_slot,
    input  wire [               31:0] mp_req_name,
    output wire                       mp_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] mp_rsp_slot,
    output wire [ `RNV_FTL_PPN_W-1:0] mp_rsp_ppn,
    input  wire                       mp_pos_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] mp_pos_slot,
    input  wire                       mp_pos_pad,
    input  wire [ `RNV_FTL_SEQ_W-1:0] mp_pos_seq,

    // Flushes
    input  wire                          hfl_req_valid,
    output wire                          hfl_req_ready,
    input  wire [`RNV_FTL_STREAMS_W-1:0] hfl_req_streams,
    output wire                          hfl_done_valid,
    input  wire                          gfl_req_valid,
    output wire                          gfl_req_ready,
    input  wire [`RNV_FTL_STREAMS_W-1:0] gfl_req_streams,
    output wire                          gfl_done_valid,
    input  wire                          mfl_req_valid,
    output wire                          mfl_req_ready,
    input  wire [`RNV_FTL_STREAMS_W-1:0] mfl_req_streams,
    output wire                          mfl_done_valid,

    // Open-page query
    input  wire                       opq_req_valid,
    output wire                       opq_req_ready,
    input  wire [ `RNV_FTL_PPN_W-1:0] opq_req_ppn,
    output wire                       opq_rsp_valid,
    output wire                       opq_rsp_hit,
    output wire [`RNV_FTL_SLOT_W-1:0] opq_rsp_slot,

    // Read fence for a failed page, unused until the failure path is built
    output wire afn_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire afn_req_ready,
    input  wire afn_done_valid,
    /* verilator lint_on UNUSEDSIGNAL */

    // Superblocks
    output wire                         sbq_req_valid,
    input  wire                         sbq_req_ready,
    output wire [`RNV_FTL_STREAM_W-1:0] sbq_req_stream,
    input  wire                         sbq_rsp_valid,
    input  wire [    `RNV_FTL_SB_W-1:0] sbq_rsp_sb,
    input  wire [`RNV_FTL_NUM_DIES-1:0] sbq_rsp_dies,
    output wire                         sbc_valid,
    output wire [    `RNV_FTL_SB_W-1:0] sbc_sb,
    output wire                         pfail_valid,
    output wire [    `RNV_FTL_SB_W-1:0] pfail_sb,
    output wire [   `RNV_FTL_DIE_W-1:0] pfail_die,

    // Pacing
    input wire                       pace_valid,
    input wire                       pace_on,
    input wire [`RNV_FTL_PACE_W-1:0] pace_valid_units,
    input wire [`RNV_FTL_PACE_W-1:0] pace_invalid_units,

    // Slot releases and pins
    output wire                       arel_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] arel_slot,
    output wire                       pin_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] pin_slot,

    // Pages to the flash scheduler
    output wire                                               pg_req_valid,
    input  wire                                               pg_req_ready,
    output wire [                       `RNV_FTL_PPAGE_W-1:0] pg_req_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] pg_req_slots,
    output wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] pg_req_pads,
    output wire [                      `RNV_FTL_STREAM_W-1:0] pg_req_stream,
    input  wire                                               pg_done_valid,
    input  wire [                       `RNV_FTL_PPAGE_W-1:0] pg_done_page,
    input  wire [                         `RNV_FTL_FST_W-1:0] pg_done_status,
    input  wire                                               meta_rd_valid,
    input  wire [                        `RNV_FTL_SLOT_W-1:0] meta_rd_slot,
    output wire [                        `RNV_FTL_META_W-1:0] meta_rd_data,

    // Room left in the GC stream
    output wire [`RNV_FTL_VPC_W-1:0] gc_stream_room,

    // Map-unit re-placement, kept idle until the failure path is built
    output wire                      mrp_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      mrp_req_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`RNV_FTL_SEG_W-1:0] mrp_req_seg,
    output wire [`RNV_FTL_PPN_W-1:0] mrp_req_old,
    output wire [`RNV_FTL_PPN_W-1:0] mrp_req_new,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      mrp_rsp_valid,
    input  wire                      mrp_rsp_ok
    /* verilator lint_on UNUSEDSIGNAL */
);

    localparam NUM_STREAMS = 3;
    localparam HOST = 0;
    localparam GC = 1;
    localparam MAP = 2;
    localparam STREAM_W = `RNV_FTL_STREAM_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam UNIT_W = `RNV_FTL_UNIT_W;
    localparam SLOTS_W = UNITS * SLOT_W;
    localparam PPN_W = `RNV_FTL_PPN_W;
    localparam PPAGE_W = `RNV_FTL_PPAGE_W;
    localparam SB_W = `RNV_FTL_SB_W;
    localparam DIE_W = `RNV_FTL_DIE_W;
    localparam VPC_W = `RNV_FTL_VPC_W;
    localparam PACE_W = `RNV_FTL_PACE_W;
    localparam SB_LSB = `RNV_FTL_PPN_SB_LSB - UNIT_W;

    // Page table
    localparam ENTRY_W = 3;
    localparam NUM_ENTRIES = 1 << ENTRY_W;

    localparam [STREAM_W-1:0] S_HOST = `RNV_FTL_STREAM_HOST;
    localparam [STREAM_W-1:0] S_GC = `RNV_FTL_STREAM_GC;
    localparam [STREAM_W-1:0] S_MAP = `RNV_FTL_STREAM_MAP;

    function automatic [SLOT_W-1:0] slot_of;
        input [SLOTS_W-1:0] slots;
        input [UNIT_W-1:0] unit;
        begin
            case (unit)
                2'd0: slot_of = slots[0*SLOT_W+:SLOT_W];
                2'd1: slot_of = slots[1*SLOT_W+:SLOT_W];
                2'd2: slot_of = slots[2*SLOT_W+:SLOT_W];
                default: slot_of = slots[3*SLOT_W+:SLOT_W];
            endcase
        end
    endfunction

    function automatic [SLOTS_W-1:0] set_slot;
        input [SLOTS_W-1:0] slots;
        input [UNIT_W-1:0] unit;
        input [SLOT_W-1:0] slot;
        begin
            set_slot = slots;
            case (unit)
                2'd0: set_slot[0*SLOT_W+:SLOT_W] = slot;
                2'd1: set_slot[1*SLOT_W+:SLOT_W] = slot;
                2'd2: set_slot[2*SLOT_W+:SLOT_W] = slot;
                default: set_slot[3*SLOT_W+:SLOT_W] = slot;
            endcase
        end
    endfunction

    // Gate outputs with the reset itself, because the registers clear a cycle later
    reg  live_reg;
    wire live = live_reg && !rst;

    always @(posedge clk) begin
        live_reg <= !rst;
    end

    wire [NUM_STREAMS-1:0] req_valid = {mp_req_valid, gp_req_valid, hp_req_valid};
    wire [NUM_STREAMS-1:0] pos_valid = {mp_pos_valid, gp_pos_valid, hp_pos_valid};
    wire [SLOT_W-1:0] pos_slot[0:NUM_STREAMS-1];
    wire [NUM_STREAMS-1:0] pos_pad = {mp_pos_pad, gp_pos_pad, hp_pos_pad};

    assign pos_slot[HOST] = hp_pos_slot;
    assign pos_slot[GC]   = gp_pos_slot;
    assign pos_slot[MAP]  = mp_pos_slot;

    // Page table entries
    reg [NUM_ENTRIES-1:0] ent_valid_reg;
    reg [NUM_ENTRIES-1:0] ent_sent_reg;
    reg [NUM_ENTRIES-1:0] ent_done_reg;
    reg [NUM_ENTRIES-1:0] ent_releasing_reg;
    reg [STREAM_W-1:0] ent_stream_reg[0:NUM_ENTRIES-1];
    reg [PPAGE_W-1:0] ent_page_reg[0:NUM_ENTRIES-1];
    reg [SLOTS_W-1:0] ent_slots_reg[0:NUM_ENTRIES-1];
    reg [UNITS-1:0] ent_filled_reg[0:NUM_ENTRIES-1];
    reg [UNITS-1:0] ent_decided_reg[0:NUM_ENTRIES-1];
    reg [UNITS-1:0] ent_pad_reg[0:NUM_ENTRIES-1];

    // Stream positions
    wire [NUM_STREAMS-1:0] open_valid;
    wire [NUM_STREAMS-1:0] grant;
    wire [NUM_STREAMS-1:0] pad_now;
    wire [NUM_STREAMS-1:0] close_done;
    wire [NUM_STREAMS-1:0] sb_valid;
    wire [NUM_STREAMS-1:0] opening;
    wire [NUM_STREAMS-1:0] page_first;
    wire [NUM_STREAMS-1:0] page_last;
    wire [NUM_STREAMS-1:0] exhaust_block;
    wire [NUM_STREAMS-1:0] idle_expired;
    wire [NUM_STREAMS-1:0] pause_quiet;
    wire [NUM_STREAMS-1:0] closing_valid;
    wire [PPN_W-1:0] stream_ppn[0:NUM_STREAMS-1];
    wire [UNITS-1:0] page_rest[0:NUM_STREAMS-1];
    wire [SB_W-1:0] closing_sb[0:NUM_STREAMS-1];
    wire [VPC_W-1:0] room[0:NUM_STREAMS-1];

    genvar s;
    generate
        for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_stream
            rnv_ftl_alloc_stream #(
                .HAS_ROOM(s == GC)
            ) u_stream (
                .clk          (clk),
                .rst          (rst),
                .cfg_enable   (cfg_enable),
                .cfg_last_page(cfg_last_page),
                .cfg_idle_time(cfg_idle_time),
                .open_valid   (open_valid[s]),
                .open_sb      (sbq_rsp_sb),
                .open_dies    (sbq_rsp_dies),
                .grant        (grant[s]),
                .pad          (pad_now[s]),
                .close_done   (close_done[s]),
                .sb_valid     (sb_valid[s]),
                .opening      (opening[s]),
                .ppn          (stream_ppn[s]),
                .page_first   (page_first[s]),
                .page_last    (page_last[s]),
                .page_rest    (page_rest[s]),
                .exhaust_block(exhaust_block[s]),
                .idle_expired (idle_expired[s]),
                .pause_quiet  (pause_quiet[s]),
                .closing_valid(closing_valid[s]),
                .closing_sb   (closing_sb[s]),
                .room         (room[s])
            );
        end
    endgenerate

    assign gc_stream_room = room[GC];

    // Free page-table entries, one always left for the map stream
    localparam [ENTRY_W:0] ONE_ENTRY = 1;
    reg [ENTRY_W:0] free_entries;
    integer e;
    integer u;
    integer p;

    always @(*) begin
        free_entries = {(ENTRY_W + 1) {1'b0}};
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            free_entries = free_entries + {{ENTRY_W{1'b0}}, !ent_valid_reg[e]};
        end
    end

    wire free_found;
    wire [ENTRY_W-1:0] free_entry;

    rnv_find #(
        .N    (NUM_ENTRIES),
        .IDX_W(ENTRY_W)
    ) u_free (
        .bits (~ent_valid_reg),
        .found(free_found),
        .index(free_entry)
    );

    // Host pacing
    reg pace_on_reg;
    reg pace_ok_reg;
    reg pace_hold_reg;
    reg [PACE_W-1:0] pace_valid_reg;
    reg [PACE_W-1:0] pace_invalid_reg;
    reg [PACE_W-1:0] pace_acc_reg;

    wire host_pace_ok = !pace_on_reg || (pace_ok_reg && !pace_hold_reg);

    // Pads for the idle timer, flushes and pause
    wire [NUM_STREAMS-1:0] pad_want;
    wire pause_pad = cfg_pause && !hp_req_valid && !gp_req_valid;
    wire [NUM_STREAMS-1:0] filling = sb_valid & ~page_first;

    assign pad_now = filling & ~exhaust_block & (idle_expired | pad_want | ({NUM_STREAMS{pause_pad}} & pause_quiet));

    // Grant one position a cycle
    reg [NUM_STREAMS-1:0] stream_ok;

    always @(*) begin
        stream_ok[HOST] = (!page_first[HOST] || (free_entries > ONE_ENTRY)) && host_pace_ok;
        stream_ok[GC] = !page_first[GC] || (free_entries > ONE_ENTRY);
        stream_ok[MAP] = !page_first[MAP] || free_found;
        stream_ok = stream_ok & sb_valid & ~(exhaust_block & page_last) & ~pad_now
                  & {NUM_STREAMS{live_reg}};
    end

    wire [1:0] grant_index;
    wire grant_any;

    rnv_rr_arb #(
        .N    (NUM_STREAMS),
        .IDX_W(2)
    ) u_grant_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (req_valid & stream_ok),
        .advance    (1'b1),
        .grant      (grant),
        .grant_idx  (grant_index),
        .grant_valid(grant_any)
    );

    // Gate the readies with rst here only, so rst stays out of the page-table writes
    assign hp_req_ready = grant[HOST] && live;
    assign gp_req_ready = grant[GC] && live;
    assign mp_req_ready = grant[MAP] && live;

    // Select the granted request by case, so no index passes the third stream
    reg [SLOT_W-1:0] grant_slot;
    reg [31:0] grant_name;
    reg [PPN_W-1:0] grant_ppn;
    reg grant_new_page;
    reg [ENTRY_W-1:0] fill_entry_reg[0:NUM_STREAMS-1];

    always @(*) begin
        case (grant_index)
            S_GC: begin
                grant_slot = gp_req_slot;
                grant_name = gp_req_name;
                grant_ppn = stream_ppn[GC];
                grant_new_page = page_first[GC];
            end
            S_MAP: begin
                grant_slot = mp_req_slot;
                grant_name = mp_req_name;
                grant_ppn = stream_ppn[MAP];
                grant_new_page = page_first[MAP];
            end
            default: begin
                grant_slot = hp_req_slot;
                grant_name = hp_req_name;
                grant_ppn = stream_ppn[HOST];
                grant_new_page = page_first[HOST];
            end
        endcase
    end

    // Answer each request the cycle after its grant
    reg [NUM_STREAMS-1:0] rsp_valid_reg;
    reg [SLOT_W-1:0] rsp_slot_reg;
    reg [PPN_W-1:0] rsp_ppn_reg;

    always @(posedge clk) begin
        if (rst) begin
            rsp_valid_reg <= {NUM_STREAMS{1'b0}};
        end else begin
            rsp_valid_reg <= grant;
        end
        if (grant_any) begin
            rsp_slot_reg <= grant_slot;
            rsp_ppn_reg  <= grant_ppn;
        end
    end

    assign hp_rsp_valid = rsp_valid_reg[HOST] && live;
    assign gp_rsp_valid = rsp_valid_reg[GC] && live;
    assign mp_rsp_valid = rsp_valid_reg[MAP] && live;
    assign hp_rsp_slot  = rsp_slot_reg;
    assign gp_rsp_slot  = rsp_slot_reg;
    assign mp_rsp_slot  = rsp_slot_reg;
    assign hp_rsp_ppn   = rsp_ppn_reg;
    assign gp_rsp_ppn   = rsp_ppn_reg;
    assign mp_rsp_ppn   = rsp_ppn_reg;

    // Keep the filling entry of each stream and its pages in order
    wire [NUM_STREAMS-1:0] order_valid;
    wire [ENTRY_W-1:0] order_head[0:NUM_STREAMS-1];
    wire [NUM_STREAMS-1:0] order_pop;

    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [NUM_STREAMS-1:0] order_in_ready;
    wire [ENTRY_W:0] order_count[0:NUM_STREAMS-1];
    /* verilator lint_on UNUSEDSIGNAL */

    generate
        for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_order
            rnv_fifo #(
                .WIDTH    (ENTRY_W),
                .DEPTH_LOG(ENTRY_W)
            ) u_order (
                .clk      (clk),
                .rst      (rst),
                .clear    (1'b0),
                .in_valid (grant[s] && page_first[s]),
                .in_ready (order_in_ready[s]),
                .in_data  (free_entry),
                .out_valid(order_valid[s]),
                .out_ready(order_pop[s]),
                .out_data (order_head[s]),
                .count    (order_count[s])
            );
        end
    endgenerate

    // Registered position decisions
    reg [NUM_STREAMS-1:0] pos_valid_reg;
    reg [NUM_STREAMS-1:0] pos_pad_reg;
    reg [SLOT_W-1:0] pos_slot_reg[0:NUM_STREAMS-1];
    integer n;

    always @(posedge clk) begin
        if (rst) begin
            pos_valid_reg <= {NUM_STREAMS{1'b0}};
        end else begin
            pos_valid_reg <= pos_valid;
        end
        pos_pad_reg <= pos_pad;
        for (n = 0; n < NUM_STREAMS; n = n + 1) begin
            pos_slot_reg[n] <= pos_slot[n];
        end
    end

    // Page handed to the flash scheduler
    reg pg_valid_reg;
    reg [PPAGE_W-1:0] pg_page_reg;
    reg [SLOTS_W-1:0] pg_slots_reg;
    reg [UNITS-1:0] pg_pads_reg;
    reg [STREAM_W-1:0] pg_stream_reg;

    reg [NUM_STREAMS-1:0] head_ready;

    always @(*) begin
        for (n = 0; n < NUM_STREAMS; n = n + 1) begin
            head_ready[n] = order_valid[n] && (ent_decided_reg[order_head[n]] == {UNITS{1'b1}});
        end
    end

    wire pg_load = live && !pg_valid_reg && (|head_ready);
    wire [1:0] pg_pick = head_ready[MAP] ? S_MAP : head_ready[GC] ? S_GC : S_HOST;
    reg [ENTRY_W-1:0] pg_entry;

    always @(*) begin
        case (pg_pick)
            S_GC: pg_entry = order_head[GC];
            S_MAP: pg_entry = order_head[MAP];
            default: pg_entry = order_head[HOST];
        endcase
    end

    assign order_pop = {NUM_STREAMS{pg_load}} & ({{(NUM_STREAMS - 1) {1'b0}}, 1'b1} << pg_pick);

    always @(posedge clk) begin
        if (rst) begin
            pg_valid_reg <= 1'b0;
        end else if (pg_load) begin
            pg_valid_reg <= 1'b1;
        end else if (pg_req_ready && live) begin
            pg_valid_reg <= 1'b0;
        end
        if (pg_load) begin
            pg_page_reg   <= ent_page_reg[pg_entry];
            pg_slots_reg  <= ent_slots_reg[pg_entry];
            pg_pads_reg   <= ent_pad_reg[pg_entry];
            pg_stream_reg <= pg_pick;
        end
    end

    assign pg_req_valid  = pg_valid_reg && live;
    assign pg_req_page   = pg_page_reg;
    assign pg_req_slots  = pg_slots_reg;
    assign pg_req_pads   = pg_pads_reg;
    assign pg_req_stream = pg_stream_reg;

    // Programs finished
    reg done_valid_reg;
    reg [PPAGE_W-1:0] done_page_reg;
    reg [`RNV_FTL_FST_W-1:0] done_status_reg;
    reg [NUM_ENTRIES-1:0] done_match;

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg <= 1'b0;
        end else begin
            done_valid_reg <= pg_done_valid;
        end
        done_page_reg   <= pg_done_page;
        done_status_reg <= pg_done_status;
    end

    always @(*) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            done_match[e] = done_valid_reg && ent_valid_reg[e] && ent_sent_reg[e] && !ent_done_reg[e]
                         && (ent_page_reg[e] == done_page_reg);
        end
    end

    // Release the slots of programmed pages, one a cycle
    reg rel_active_reg;
    reg [ENTRY_W-1:0] rel_entry_reg;
    reg [UNIT_W-1:0] rel_unit_reg;
    reg arel_valid_reg;
    reg [SLOT_W-1:0] arel_slot_reg;
    reg cnt_gc_reg;
    reg cnt_map_reg;

    wire rel_found;
    wire [ENTRY_W-1:0] rel_pick;

    rnv_find #(
        .N    (NUM_ENTRIES),
        .IDX_W(ENTRY_W)
    ) u_release (
        .bits (ent_done_reg & ~ent_releasing_reg),
        .found(rel_found),
        .index(rel_pick)
    );

    wire rel_start = !rel_active_reg && rel_found;
    wire rel_end = rel_active_reg && (rel_unit_reg == {UNIT_W{1'b1}});
    wire [SLOTS_W-1:0] rel_slots = ent_slots_reg[rel_entry_reg];
    wire rel_filled = ent_filled_reg[rel_entry_reg][rel_unit_reg];
    wire rel_pad = ent_pad_reg[rel_entry_reg][rel_unit_reg];
    wire [STREAM_W-1:0] rel_stream = ent_stream_reg[rel_entry_reg];

    always @(posedge clk) begin
        if (rst) begin
            rel_active_reg <= 1'b0;
            arel_valid_reg <= 1'b0;
            cnt_gc_reg <= 1'b0;
            cnt_map_reg <= 1'b0;
        end else begin
            if (rel_start) begin
                rel_active_reg <= 1'b1;
            end else if (rel_end) begin
                rel_active_reg <= 1'b0;
            end
            arel_valid_reg <= rel_active_reg && rel_filled;
            cnt_gc_reg <= rel_active_reg && rel_filled && !rel_pad && (rel_stream == S_GC);
            cnt_map_reg <= rel_active_reg && rel_filled && !rel_pad && (rel_stream == S_MAP);
        end
        if (rel_start) begin
            rel_entry_reg <= rel_pick;
            rel_unit_reg  <= {UNIT_W{1'b0}};
        end else if (rel_active_reg) begin
            rel_unit_reg <= rel_unit_reg + 1'b1;
        end
        arel_slot_reg <= slot_of(rel_slots, rel_unit_reg);
    end

    assign arel_valid = arel_valid_reg && live;
    assign arel_slot = arel_slot_reg;
    assign cnt_gc_unit = cnt_gc_reg && live;
    assign cnt_map_unit = cnt_map_reg && live;

    // Match position decisions and pads to their entries
    reg [UNITS-1:0] decide_bits[0:NUM_ENTRIES-1];
    reg [UNITS-1:0] pad_bits[0:NUM_ENTRIES-1];

    always @(*) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            decide_bits[e] = {UNITS{1'b0}};
            pad_bits[e] = {UNITS{1'b0}};
            for (u = 0; u < UNITS; u = u + 1) begin
                for (p = 0; p < NUM_STREAMS; p = p + 1) begin
                    if (pos_valid_reg[p] && ent_valid_reg[e] && (ent_stream_reg[e] == p[STREAM_W-1:0])
                            && ent_filled_reg[e][u] && !ent_decided_reg[e][u]
                            && (slot_of(
                            ent_slots_reg[e], u[UNIT_W-1:0]
                        ) == pos_slot_reg[p])) begin
                        decide_bits[e][u] = 1'b1;
                        pad_bits[e][u] = pos_pad_reg[p];
                    end
                end
            end
            for (p = 0; p < NUM_STREAMS; p = p + 1) begin
                if (pad_now[p] && (fill_entry_reg[p] == e[ENTRY_W-1:0])) begin
                    decide_bits[e] = decide_bits[e] | page_rest[p];
                    pad_bits[e] = pad_bits[e] | page_rest[p];
                end
            end
        end
    end

    // Work out each stream's next slot list before the grant, which then only selects
    wire [SLOT_W-1:0] stream_slot[0:NUM_STREAMS-1];
    reg [SLOTS_W-1:0] fill_slots[0:NUM_STREAMS-1];

    assign stream_slot[HOST] = hp_req_slot;
    assign stream_slot[GC]   = gp_req_slot;
    assign stream_slot[MAP]  = mp_req_slot;

    always @(*) begin
        for (n = 0; n < NUM_STREAMS; n = n + 1) begin
            fill_slots[n] = set_slot(ent_slots_reg[fill_entry_reg[n]], stream_ppn[n][UNIT_W-1:0], stream_slot[n]);
        end
    end

    // Update the page table
    always @(posedge clk) begin
        if (rst) begin
            ent_valid_reg <= {NUM_ENTRIES{1'b0}};
            ent_sent_reg <= {NUM_ENTRIES{1'b0}};
            ent_done_reg <= {NUM_ENTRIES{1'b0}};
            ent_releasing_reg <= {NUM_ENTRIES{1'b0}};
        end else begin
            ent_done_reg <= ent_done_reg | done_match;

            if (pg_load) begin
                ent_sent_reg[pg_entry] <= 1'b1;
            end

            if (rel_start) begin
                ent_releasing_reg[rel_pick] <= 1'b1;
            end

            if (rel_end) begin
                ent_valid_reg[rel_entry_reg] <= 1'b0;
            end

            if (grant_any && grant_new_page) begin
                ent_valid_reg[free_entry] <= 1'b1;
                ent_sent_reg[free_entry] <= 1'b0;
                ent_done_reg[free_entry] <= 1'b0;
                ent_releasing_reg[free_entry] <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            ent_decided_reg[e] <= ent_decided_reg[e] | decide_bits[e];
            ent_pad_reg[e] <= (ent_pad_reg[e] & ~decide_bits[e]) | pad_bits[e];
        end

        if (grant_any && grant_new_page) begin
            ent_stream_reg[free_entry] <= grant_index;
            ent_page_reg[free_entry] <= grant_ppn[PPN_W-1:UNIT_W];
            ent_slots_reg[free_entry] <= {{(SLOTS_W - SLOT_W) {1'b0}}, grant_slot};
            ent_filled_reg[free_entry] <= {{(UNITS - 1) {1'b0}}, 1'b1};
            ent_decided_reg[free_entry] <= {UNITS{1'b0}};
            ent_pad_reg[free_entry] <= {UNITS{1'b0}};
            fill_entry_reg[grant_index] <= free_entry;
        end
        for (n = 0; n < NUM_STREAMS; n = n + 1) begin
            if (grant[n] && !page_first[n]) begin
                ent_slots_reg[fill_entry_reg[n]] <= fill_slots[n];
                ent_filled_reg[fill_entry_reg[n]][stream_ppn[n][UNIT_W-1:0]] <= 1'b1;
            end
        end
    end

    // Open-page query, answered two cycles after the request
    reg opq_valid_reg;
    reg [PPN_W-1:0] opq_ppn_reg;
    reg opq_rsp_valid_reg;
    reg opq_hit_reg;
    reg [SLOT_W-1:0] opq_slot_reg;
    reg [NUM_ENTRIES-1:0] opq_match;

    assign opq_req_ready = live;

    wire [UNIT_W-1:0] opq_unit = opq_ppn_reg[UNIT_W-1:0];

    always @(*) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            opq_match[e] = ent_valid_reg[e] && !ent_releasing_reg[e]
                        && (ent_page_reg[e] == opq_ppn_reg[PPN_W-1:UNIT_W])
                        && ent_filled_reg[e][opq_unit] && !ent_pad_reg[e][opq_unit];
        end
    end

    wire opq_found;
    wire [ENTRY_W-1:0] opq_entry;

    rnv_find #(
        .N    (NUM_ENTRIES),
        .IDX_W(ENTRY_W)
    ) u_opq (
        .bits (opq_match),
        .found(opq_found),
        .index(opq_entry)
    );

    wire [SLOTS_W-1:0] opq_slots = ent_slots_reg[opq_entry];

    always @(posedge clk) begin
        if (rst) begin
            opq_valid_reg <= 1'b0;
            opq_rsp_valid_reg <= 1'b0;
            opq_hit_reg <= 1'b0;
        end else begin
            opq_valid_reg <= opq_req_valid && opq_req_ready;
            opq_rsp_valid_reg <= opq_valid_reg;
            opq_hit_reg <= opq_valid_reg && opq_found;
        end
        if (opq_req_valid && opq_req_ready) begin
            opq_ppn_reg <= opq_req_ppn;
        end
        opq_slot_reg <= slot_of(opq_slots, opq_unit);
    end

    assign opq_rsp_valid = opq_rsp_valid_reg && live;
    assign opq_rsp_hit = opq_hit_reg;
    assign opq_rsp_slot = opq_slot_reg;
    assign pin_valid = opq_hit_reg && live;
    assign pin_slot = opq_slot_reg;

    // Flushes, each a snapshot of the pages of its streams
    wire [NUM_STREAMS-1:0] fl_ready;
    wire [NUM_STREAMS-1:0] fl_done;

    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [NUM_STREAMS-1:0] fl_active;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [NUM_ENTRIES-1:0] ent_open;
    reg [NUM_ENTRIES*STREAM_W-1:0] ent_streams;

    always @(*) begin
        for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
            ent_open[e] = ent_valid_reg[e] && !ent_done_reg[e];
            ent_streams[e*STREAM_W+:STREAM_W] = ent_stream_reg[e];
        end
    end

    rnv_ftl_alloc_flush #(
        .NUM_ENTRIES(NUM_ENTRIES)
    ) u_flush (
        .clk        (clk),
        .rst        (rst),
        .live       (live),
        .req_valid  ({mfl_req_valid, gfl_req_valid, hfl_req_valid}),
        .req_ready  (fl_ready),
        .req_streams({mfl_req_streams, gfl_req_streams, hfl_req_streams}),
        .done_valid (fl_done),
        .ent_open   (ent_open),
        .ent_streams(ent_streams),
        .filling    (filling),
        .pad_now    (pad_now),
        .pad_want   (pad_want),
        .active     (fl_active)
    );

    assign hfl_req_ready  = fl_ready[HOST];
    assign gfl_req_ready  = fl_ready[GC];
    assign mfl_req_ready  = fl_ready[MAP];
    assign hfl_done_valid = fl_done[HOST];
    assign gfl_done_valid = fl_done[GC];
    assign mfl_done_valid = fl_done[MAP];

    // Superblock requests, one outstanding
    reg sbq_valid_reg;
    reg sbq_wait_reg;
    reg [STREAM_W-1:0] sbq_stream_reg;
    reg [1:0] sbq_hold_reg;
    reg [NUM_STREAMS-1:0] need_sb;

    always @(*) begin
        need_sb = req_valid & ~sb_valid & ~opening;
        need_sb[HOST] = need_sb[HOST] && (free_count > cfg_wm_reserve) && (sbq_hold_reg == 2'd0);
    end

    wire sbq_start = live && !sbq_valid_reg && !sbq_wait_reg && (|need_sb);
    wire [STREAM_W-1:0] sbq_pick = need_sb[MAP] ? S_MAP : need_sb[GC] ? S_GC : S_HOST;

    always @(posedge clk) begin
        if (rst) begin
            sbq_valid_reg <= 1'b0;
            sbq_wait_reg  <= 1'b0;
            sbq_hold_reg  <= 2'd0;
        end else begin
            if (sbq_start) begin
                sbq_valid_reg <= 1'b1;
            end else if (sbq_req_ready && live) begin
                sbq_valid_reg <= 1'b0;
            end
            if (sbq_valid_reg && sbq_req_ready) begin
                sbq_wait_reg <= 1'b1;
            end else if (sbq_rsp_valid) begin
                sbq_wait_reg <= 1'b0;
            end
            if (sbq_rsp_valid) begin
                sbq_hold_reg <= 2'd3;
            end else if (sbq_hold_reg != 2'd0) begin
                sbq_hold_reg <= sbq_hold_reg - 1'b1;
            end
        end
        if (sbq_start) begin
            sbq_stream_reg <= sbq_pick;
        end
    end

    assign sbq_req_valid  = sbq_valid_reg && live;
    assign sbq_req_stream = sbq_stream_reg;

    generate
        for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_open
            assign open_valid[s] = sbq_rsp_valid && (sbq_stream_reg == s);
        end
    endgenerate

    // Close a superblock once none of its pages is held
    reg [NUM_STREAMS-1:0] close_ready;
    reg sbc_valid_reg;
    reg [SB_W-1:0] sbc_sb_reg;

    always @(*) begin
        for (n = 0; n < NUM_STREAMS; n = n + 1) begin
            close_ready[n] = closing_valid[n];
            for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
                if (ent_valid_reg[e] && (ent_stream_reg[e] == n[STREAM_W-1:0])
                        && (ent_page_reg[e][SB_LSB+:SB_W] == closing_sb[n])) begin
                    close_ready[n] = 1'b0;
                end
            end
        end
    end

    wire [1:0] close_pick = close_ready[MAP] ? S_MAP : close_ready[GC] ? S_GC : S_HOST;

    assign close_done = {NUM_STREAMS{|close_ready}} & ({{(NUM_STREAMS - 1) {1'b0}}, 1'b1} << close_pick);

    always @(posedge clk) begin
        if (rst) begin
            sbc_valid_reg <= 1'b0;
        end else begin
            sbc_valid_reg <= |close_ready;
        end
        case (close_pick)
            S_GC: sbc_sb_reg <= closing_sb[GC];
            S_MAP: sbc_sb_reg <= closing_sb[MAP];
            default: sbc_sb_reg <= closing_sb[HOST];
        endcase
    end

    assign sbc_valid = sbc_valid_reg && live;
    assign sbc_sb = sbc_sb_reg;

    // Report failed programs
    reg fail_valid_reg;
    reg [PPAGE_W-1:0] fail_page_reg;

    always @(posedge clk) begin
        if (rst) begin
            fail_valid_reg <= 1'b0;
        end else begin
            fail_valid_reg <= done_valid_reg && (done_status_reg != `RNV_FTL_FST_DONE);
        end
        fail_page_reg <= done_page_reg;
    end

    assign pfail_valid = fail_valid_reg && live;
    assign pfail_sb = fail_page_reg[SB_LSB+:SB_W];
    assign pfail_die = fail_page_reg[DIE_W-1:0];
    assign alloc_evt_valid = fail_valid_reg && live;
    assign alloc_evt_type = `RNV_FTL_EVT_PROG_FAIL;
    assign alloc_evt_value = {
        {(`RNV_FTL_EVT_VALUE_W - PPN_W) {1'b0}}, fail_page_reg, {UNIT_W{1'b0}}
    };

    // Pace host grants against GC grants
    wire [PACE_W:0] pace_sum = {1'b0, pace_acc_reg} + {1'b0, pace_invalid_reg};

    always @(posedge clk) begin
        if (rst) begin
            pace_on_reg   <= 1'b0;
            pace_ok_reg   <= 1'b0;
            pace_hold_reg <= 1'b0;
            pace_acc_reg  <= {PACE_W{1'b0}};
        end else begin
            pace_ok_reg   <= (pace_acc_reg >= pace_valid_reg);
            pace_hold_reg <= grant[HOST] || pace_valid;
            if (pace_valid) begin
                pace_on_reg <= pace_on;
                if (!pace_on) begin
                    pace_acc_reg <= {PACE_W{1'b0}};
                end
            end else if (pace_on_reg && grant[HOST]) begin
                pace_acc_reg <= pace_acc_reg - pace_valid_reg;
            end else if (pace_on_reg && grant[GC]) begin
                pace_acc_reg <= pace_sum[PACE_W] ? {PACE_W{1'b1}} : pace_sum[PACE_W-1:0];
            end
        end
        if (pace_valid && pace_on) begin
            pace_valid_reg   <= pace_valid_units;
            pace_invalid_reg <= pace_invalid_units;
        end
    end

    // Store slot metadata for the flash scheduler
    rnv_ftl_alloc_meta u_meta (
        .clk          (clk),
        .grant        (grant_any),
        .grant_slot   (grant_slot),
        .grant_stream (grant_index),
        .grant_name   (grant_name),
        .pos_valid    (pos_valid),
        .pos_slots    ({mp_pos_slot, gp_pos_slot, hp_pos_slot}),
        .pos_seqs     ({mp_pos_seq, gp_pos_seq, hp_pos_seq}),
        .meta_rd_valid(meta_rd_valid),
        .meta_rd_slot (meta_rd_slot),
        .meta_rd_data (meta_rd_data)
    );

    assign alloc_idle = !(|ent_valid_reg);

    // Failure path ports, idle for now
    assign am_req_valid = 1'b0;
    assign am_req_op = `RNV_FTL_MOP_CAS;
    assign am_req_lpn = {`RNV_FTL_LPN_W{1'b0}};
    assign am_req_new = {`RNV_FTL_ENTRY_W{1'b0}};
    assign am_req_cmp = {`RNV_FTL_ENTRY_W{1'b0}};
    assign am_req_id = {`RNV_FTL_MOP_ID_W{1'b0}};
    assign afn_req_valid = 1'b0;
    assign mrp_req_valid = 1'b0;
    assign mrp_req_seg = {`RNV_FTL_SEG_W{1'b0}};
    assign mrp_req_old = {PPN_W{1'b0}};
    assign mrp_req_new = {PPN_W{1'b0}};

endmodule
