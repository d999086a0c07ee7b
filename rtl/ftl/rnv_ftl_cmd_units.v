// FTL unit steps of Reads and Writes
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_units (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               aborting,
    input  wire                               map_fatal,
    input  wire                               read_push,
    output wire                               read_ready,
    input  wire [       `RNV_FTL_TAG_W-1:0]   read_tag,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   read_last_chunk,
    input  wire                               read_failed,
    input  wire                               ctx_busy,
    output wire                               ctx_rd_valid,
    output wire [       `RNV_FTL_TAG_W-1:0]   ctx_rd_tag,
    input  wire [       `RNV_FTL_LPN_W-1:0]   ctx_rd_lpn,
    input  wire [      `RNV_FTL_SECT_W-1:0]   ctx_rd_first,
    input  wire [      `RNV_FTL_SECT_W-1:0]   ctx_rd_last,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   ctx_rd_last_chunk,
    input  wire                               chk_rsp_keep,
    input  wire [       `RNV_FTL_TAG_W-1:0]   chk_tag,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   chk_chunk,
    input  wire                               chk_partial,
    input  wire                               hin_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   hin_slot,
    input  wire                               hin_flag,
    output wire                               fin_valid,
    input  wire                               fin_ready,
    output wire [       `RNV_FTL_TAG_W-1:0]   fin_tag,
    output wire [                      1:0]   fin_status,
    output wire                               hm_req_valid,
    input  wire                               hm_req_ready,
    output wire [       `RNV_FTL_MOP_W-1:0]   hm_req_op,
    output wire [       `RNV_FTL_LPN_W-1:0]   hm_req_lpn,
    output wire [     `RNV_FTL_ENTRY_W-1:0]   hm_req_new,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]   hm_req_id,
    input  wire                               hm_rsp_valid,
    // Labels carry the slot in their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `RNV_FTL_MOP_ID_W-1:0]   hm_rsp_id,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // Packets finish in request order, so the tag is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `RNV_FTL_TAG_W-1:0]   rout_done_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               merge_req_valid,
    input  wire                               merge_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_slot,
    output wire                               merge_req_copy,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_source,
    output wire [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    input  wire                               merge_done_valid,
    output wire                               rsl_req_valid,
    input  wire                               rsl_req_ready,
    input  wire                               rsl_rsp_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   rsl_rsp_slot,
    output wire                               crel_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   crel_slot,
    output wire                               evt_valid,
    output wire [       `RNV_FTL_EVT_W-1:0]   evt_type,
    output wire [ `RNV_FTL_EVT_VALUE_W-1:0]   evt_value,
    output wire                               cnt_host_read,
    output wire                               cnt_host_write,
    output wire                               units_idle
);

    localparam NUM_SLOTS = `RNV_FTL_NUM_SLOTS;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam PPN_W = `RNV_FTL_PPN_W;
    localparam WORD_W = 64;
    localparam ADDR_W = 7;
    localparam ST_W = 5;
    localparam LOCK_W = 4;
    localparam PIN_W = 4;
    localparam [LOCK_W-1:0] MAX_LOCKS = 8;
    localparam ENTRY_W = 6;
    localparam [ENTRY_W-1:0] MAX_ENTRIES = `RNV_FTL_MAP_OPS - 2 * `RNV_FTL_MAP_OPS_KEPT;
    localparam [PIN_W-1:0] MAX_PINS = `RNV_FTL_MAX_PINS;

    // Unit states: steps waiting for a port, then waits for an answer
    localparam [ST_W-1:0] S_FREE = 5'd0;
    localparam [ST_W-1:0] S_LOOKUP = 5'd1;
    localparam [ST_W-1:0] S_OPQ = 5'd2;
    localparam [ST_W-1:0] S_HRD = 5'd3;
    localparam [ST_W-1:0] S_ROUT = 5'd4;
    localparam [ST_W-1:0] S_ROUTZ = 5'd5;
    localparam [ST_W-1:0] S_ROUTU = 5'd6;
    localparam [ST_W-1:0] S_ROUTX = 5'd7;
    localparam [ST_W-1:0] S_ROUTF = 5'd8;
    localparam [ST_W-1:0] S_HPREQ = 5'd9;
    localparam [ST_W-1:0] S_XCHG = 5'd10;
    localparam [ST_W-1:0] S_LOCK = 5'd11;
    localparam [ST_W-1:0] S_MERGEZ = 5'd12;
    localparam [ST_W-1:0] S_HELD = 5'd13;
    localparam [ST_W-1:0] S_UNLOCK = 5'd14;
    localparam [ST_W-1:0] S_CREL = 5'd16;
    localparam [ST_W-1:0] W_LOOKUP = 5'd18;
    localparam [ST_W-1:0] W_OPQ = 5'd19;
    localparam [ST_W-1:0] W_HIT = 5'd20;
    localparam [ST_W-1:0] W_HRD = 5'd21;
    localparam [ST_W-1:0] W_HP = 5'd22;
    localparam [ST_W-1:0] W_XCHG = 5'd23;
    localparam [ST_W-1:0] W_LOCK = 5'd24;
    localparam [ST_W-1:0] W_MERGE = 5'd25;
    localparam [ST_W-1:0] W_HELD = 5'd26;
    localparam [ST_W-1:0] W_UNLOCK = 5'd27;

    // Actions a picked unit takes
    localparam [3:0] ACT_NONE = 4'd0;
    localparam [3:0] ACT_LOOKUP = 4'd1;
    localparam [3:0] ACT_OPQ = 4'd2;
    localparam [3:0] ACT_HRD = 4'd3;
    localparam [3:0] ACT_ROUT = 4'd4;
    localparam [3:0] ACT_HP = 4'd5;
    localparam [3:0] ACT_XCHG = 4'd6;
    localparam [3:0] ACT_LOCK = 4'd7;
    localparam [3:0] ACT_MERGE = 4'd8;
    localparam [3:0] ACT_HELD = 4'd9;
    localparam [3:0] ACT_UNLOCK = 4'd10;
    localparam [3:0] ACT_CREL = 4'd12;
    localparam [3:0] ACT_PAD = 4'd13;
    localparam [3:0] ACT_DROP = 4'd14;

    // Unit status, merged into the command's code
    localparam [1:0] UST_OK = 2'd0;
    localparam [1:0] UST_UNRECOVERED = 2'd1;
    localparam [1:0] UST_WRITE_FAULT = 2'd2;
    localparam [1:0] UST_INTERNAL = 2'd3;

    localparam [LOCK_W-1:0] LOCK_ONE = {{(LOCK_W - 1) {1'b0}}, 1'b1};
    localparam [PIN_W-1:0] PIN_ONE = {{(PIN_W - 1) {1'b0}}, 1'b1};

    wire [2:0] opq_count;
    wire [2:0] hit_count;
    // The other FIFOs are guarded by their own ready
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2:0] merge_count;
    wire [2:0] rout_count;
    /* verilator lint_on UNUSEDSIGNAL */

    reg                 live_reg;
    reg [     ST_W-1:0] state_reg   [0:NUM_SLOTS-1];
    reg [    TAG_W-1:0] tag_reg     [0:NUM_SLOTS-1];
    reg [  CHUNK_W-1:0] chunk_reg   [0:NUM_SLOTS-1];
    reg [          1:0] status_reg  [0:NUM_SLOTS-1];
    reg [NUM_SLOTS-1:0] write_reg;
    reg [NUM_SLOTS-1:0] partial_reg;
    reg [NUM_SLOTS-1:0] epoch_reg;

    wire open = live_reg && !rst;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Read commands waiting for their units

    wire [TAG_W-1:0] create_tag;
    wire [CHUNK_W-1:0] create_chunk;
    wire create_failed;
    wire reads_idle;

    rnv_ftl_cmd_reads u_reads (
        .clk            (clk),
        .rst            (rst),
        .aborting       (aborting),
        .read_push      (read_push),
        .read_ready     (read_ready),
        .read_tag       (read_tag),
        .read_last_chunk(read_last_chunk),
        .read_failed    (read_failed),
        .rsl_req_valid  (rsl_req_valid),
        .rsl_req_ready  (rsl_req_ready),
        .rsl_rsp_valid  (rsl_rsp_valid),
        .create_tag     (create_tag),
        .create_chunk   (create_chunk),
        .create_failed  (create_failed),
        .reads_idle     (reads_idle)
    );

    // Answer orders: open-page queries, hits and merges

    wire opq_take = opq_req_valid && opq_req_ready;
    wire merge_take = merge_req_valid && merge_req_ready;
    wire opq_out_valid;
    wire [SLOT_W-1:0] opq_out_slot;
    wire opq_room;
    wire hit_valid;
    wire [2*SLOT_W-1:0] hit_head;
    // The query limit keeps the hit queue from filling
    /* verilator lint_off UNUSEDSIGNAL */
    wire hit_room;
    /* verilator lint_on UNUSEDSIGNAL */
    wire hit_pop;
    wire merge_out_valid;
    wire [SLOT_W:0] merge_out;
    wire merge_room;
    wire [SLOT_W-1:0] opq_slot;

    rnv_fifo #(
        .WIDTH    (SLOT_W),
        .DEPTH_LOG(2)
    ) u_opq_order (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (opq_take),
        .in_ready (opq_room),
        .in_data  (opq_slot),
        .out_valid(opq_out_valid),
        .out_ready(opq_rsp_valid),
        .out_data (opq_out_slot),
        .count    (opq_count)
    );

    rnv_fifo #(
        .WIDTH    (2 * SLOT_W),
        .DEPTH_LOG(2)
    ) u_hits (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (opq_rsp_valid && opq_rsp_hit),
        .in_ready (hit_room),
        .in_data  ({opq_rsp_slot, opq_out_slot}),
        .out_valid(hit_valid),
        .out_ready(hit_pop),
        .out_data (hit_head),
        .count    (hit_count)
    );

    rnv_fifo #(
        .WIDTH    (SLOT_W + 1),
        .DEPTH_LOG(2)
    ) u_merge_order (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (merge_take),
        .in_ready (merge_room),
        .in_data  ({merge_req_copy, merge_req_slot}),
        .out_valid(merge_out_valid),
        .out_ready(merge_done_valid),
        .out_data (merge_out),
        .count    (merge_count)
    );

    wire [SLOT_W-1:0] hit_slot = hit_head[SLOT_W-1:0];
    wire [SLOT_W-1:0] hit_source = hit_head[SLOT_W+:SLOT_W];
    wire [SLOT_W-1:0] merge_done_slot = merge_out[SLOT_W-1:0];
    wire merge_done_copy = merge_out[SLOT_W];

    // Read packets, finished in request order
    wire [      1:0] rout_status;
    wire             rout_pinned;
    reg [      2:0] routs_done_reg;

    wire rout_take = rout_req_valid && rout_req_ready;
    wire rout_room;
    wire rout_out_valid;
    wire [TAG_W+2:0] rout_out;
    wire rout_pop;

    rnv_fifo #(
        .WIDTH    (TAG_W + 3),
        .DEPTH_LOG(2)
    ) u_routs (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (rout_take),
        .in_ready (rout_room),
        .in_data  ({rout_pinned, rout_status, rout_req_tag}),
        .out_valid(rout_out_valid),
        .out_ready(rout_pop),
        .out_data (rout_out),
        .count    (rout_count)
    );

    always @(posedge clk) begin
        if (rst) begin
            routs_done_reg <= 3'd0;
        end else begin
            routs_done_reg <= routs_done_reg + {2'b00, rout_done_valid} - {2'b00, rout_pop};
        end
    end

    // Pick a unit step, hits first

    reg [          3:0] s1_act_reg;
    reg                 s1_valid_reg;
    reg [   SLOT_W-1:0] s1_slot_reg;
    reg [   SLOT_W-1:0] s1_hit_reg;
    reg [     ST_W-1:0] s1_state_reg;
    reg [   SLOT_W-1:0] last_pick_reg;
    reg [   LOCK_W-1:0] locks_reg;
    reg [  ENTRY_W-1:0] lookups_reg;
    reg [    PIN_W-1:0] pins_reg;

    wire                hm_busy;
    wire                hp_busy;
    wire                opq_busy;
    wire                hrd_busy;
    wire                rout_busy;
    wire                merge_busy;
    wire                pad_busy;

    // Step kinds in stage 1, kept as flags so the next pick does not decode s1_act_reg
    reg s1_hm_reg;
    reg s1_hp_reg;
    reg s1_opq_reg;
    reg s1_hrd_reg;
    reg s1_rout_reg;
    reg s1_merge_reg;
    reg s1_pad_reg;
    reg free_hm_reg;

    wire s1_hm = s1_hm_reg;
    wire free_hm = free_hm_reg;
    wire free_hp = !hp_busy && !s1_hp_reg;
    // A query's hit waits in the hit queue after the query has left its own, so queries in
    // flight and hits waiting together stay within the four entries of the hit queue
    wire hit_space = ({1'b0, opq_count} + {1'b0, hit_count}) < 4'd4;
    wire free_opq = !opq_busy && !s1_opq_reg && opq_room && hit_space && (pins_reg != MAX_PINS);
    wire free_hrd = !hrd_busy && !s1_hrd_reg;
    wire free_rout = !rout_busy && !s1_rout_reg && rout_room;
    wire free_merge = !merge_busy && !s1_merge_reg && merge_room;
    wire free_pad = !pad_busy && !s1_pad_reg;
    wire [LOCK_W-1:0] finish_count;
    wire free_lock = ({1'b0, locks_reg} + {1'b0, finish_count}) < {1'b0, MAX_LOCKS};

    // Keep lookups plus locking operations, held locks included, within the map engine's
    // entries for hm, and let a waiting XCHG_HELD or UNLOCK go ahead of any new operation.
    // A new operation then never waits at hm for an entry that only a release would free.
    wire free_entry = (lookups_reg + {{(ENTRY_W - LOCK_W) {1'b0}}, locks_reg}) < MAX_ENTRIES;

    // Choose each unit's action from its state; an abort turns host-facing steps into drops.
    // Both picks are made and the abort level selects one at the end, because
    // media_abort_req comes straight from a port.
    reg [3:0] act_run [0:NUM_SLOTS-1];
    reg [3:0] act_abort [0:NUM_SLOTS-1];
    reg release_run;

    // Ports the unit would take if picked now, with and without an abort
    reg [NUM_SLOTS-1:0] kind_lookup;
    reg [NUM_SLOTS-1:0] kind_hm;
    reg [NUM_SLOTS-1:0] kind_hp;
    reg [NUM_SLOTS-1:0] kind_opq;
    reg [NUM_SLOTS-1:0] kind_hrd;
    reg [NUM_SLOTS-1:0] kind_rout;
    reg [NUM_SLOTS-1:0] kind_merge;
    reg [NUM_SLOTS-1:0] kind_abort_hm;
    reg [NUM_SLOTS-1:0] kind_abort_pad;

    integer s;
    always @(*) begin
        release_run = 1'b0;
        for (s = 0; s < NUM_SLOTS; s = s + 1) begin
            case (state_reg[s])
                S_LOOKUP: act_run[s] = ACT_LOOKUP;
                S_OPQ: act_run[s] = ACT_OPQ;
                S_HRD: act_run[s] = ACT_HRD;
                S_ROUT, S_ROUTZ, S_ROUTU, S_ROUTX, S_ROUTF: act_run[s] = ACT_ROUT;
                S_HPREQ: act_run[s] = ACT_HP;
                S_XCHG: act_run[s] = ACT_XCHG;
                S_LOCK: act_run[s] = ACT_LOCK;
                S_MERGEZ: act_run[s] = ACT_MERGE;
                S_HELD: act_run[s] = ACT_HELD;
                S_UNLOCK: act_run[s] = ACT_UNLOCK;
                S_CREL: act_run[s] = ACT_CREL;
                default: act_run[s] = ACT_NONE;
            endcase
            case (state_reg[s])
                S_LOOKUP, S_HPREQ, S_CREL: act_abort[s] = ACT_CREL;
                S_ROUT, S_ROUTZ, S_ROUTU, S_ROUTX, S_ROUTF: act_abort[s] = ACT_CREL;
                S_OPQ, S_HRD: act_abort[s] = write_reg[s] ? ACT_UNLOCK : ACT_DROP;
                S_XCHG, S_LOCK: act_abort[s] = ACT_PAD;
                S_MERGEZ, S_HELD, S_UNLOCK: act_abort[s] = ACT_UNLOCK;
                default: act_abort[s] = ACT_NONE;
            endcase
            if (state_reg[s] == S_HELD || state_reg[s] == S_UNLOCK) begin
                release_run = 1'b1;
            end

            kind_lookup[s]    = (state_reg[s] == S_LOOKUP) || (state_reg[s] == S_LOCK);
            kind_hm[s]        = (act_run[s] == ACT_LOOKUP) || (act_run[s] == ACT_XCHG) || (act_run[s] == ACT_LOCK) ||
                                (act_run[s] == ACT_HELD) || (act_run[s] == ACT_UNLOCK);
            kind_hp[s]        = (act_run[s] == ACT_HP);
            kind_opq[s]       = (act_run[s] == ACT_OPQ);
            kind_hrd[s]       = (act_run[s] == ACT_HRD);
            kind_rout[s]      = (act_run[s] == ACT_ROUT);
            kind_merge[s]     = (act_run[s] == ACT_MERGE);
            kind_abort_hm[s]  = (act_abort[s] == ACT_UNLOCK);
            kind_abort_pad[s] = (act_abort[s] == ACT_PAD);
        end
    end

    // Gate each kind of map step once, ahead of the per-unit checks
    wire gate_lookup = free_hm && free_entry && !release_run;
    wire gate_lock = gate_lookup && free_lock;

    reg [NUM_SLOTS-1:0] ok_run;
    reg [NUM_SLOTS-1:0] ok_abort;

    integer k;
    always @(*) begin
        for (k = 0; k < NUM_SLOTS; k = k + 1) begin
            case (act_run[k])
                ACT_HELD, ACT_UNLOCK: ok_run[k] = free_hm;
                ACT_LOOKUP: ok_run[k] = gate_lookup;
                ACT_XCHG, ACT_LOCK: ok_run[k] = gate_lock;
                ACT_OPQ: ok_run[k] = free_opq;
                ACT_HRD: ok_run[k] = free_hrd;
                ACT_ROUT: ok_run[k] = free_rout;
                ACT_HP: ok_run[k] = free_hp;
                ACT_MERGE: ok_run[k] = free_merge;
                ACT_CREL: ok_run[k] = 1'b1;
                default: ok_run[k] = 1'b0;
            endcase
            case (act_abort[k])
                ACT_UNLOCK: ok_abort[k] = free_hm;
                ACT_PAD: ok_abort[k] = free_pad;
                ACT_CREL, ACT_DROP: ok_abort[k] = 1'b1;
                default: ok_abort[k] = 1'b0;
            endcase
        end
    end

    // Pick one-hot, round robin from the unit after the last pick. The search above the
    // last pick and the search over all units run side by side, and each finds its lowest
    // set bit with a prefix OR, so the grant stays a few gates deep.
    function [NUM_SLOTS-1:0] lowest_bit;
        input [NUM_SLOTS-1:0] bits;
        reg [NUM_SLOTS-1:0] seen;
        integer d;
        begin
            seen = bits;
            for (d = 1; d < NUM_SLOTS; d = d * 2) begin
                seen = seen | (seen << d);
            end
            lowest_bit = bits & ~(seen << 1);
        end
    endfunction

    reg [NUM_SLOTS-1:0] above_mask;

    integer a;
    always @(*) begin
        for (a = 0; a < NUM_SLOTS; a = a + 1) begin
            above_mask[a] = (a[SLOT_W-1:0] > last_pick_reg);
        end
    end

    wire [NUM_SLOTS-1:0] run_above = ok_run & above_mask;
    wire [NUM_SLOTS-1:0] abort_above = ok_abort & above_mask;
    wire [NUM_SLOTS-1:0] grant_run = (run_above != {NUM_SLOTS{1'b0}}) ? lowest_bit(run_above) : lowest_bit(ok_run);
    wire [NUM_SLOTS-1:0] grant_abort = (abort_above != {NUM_SLOTS{1'b0}}) ? lowest_bit(abort_above) :
                                                                             lowest_bit(ok_abort);
    wire [NUM_SLOTS-1:0] grant = aborting ? grant_abort : grant_run;
    wire pick_found = aborting ? (ok_abort != {NUM_SLOTS{1'b0}}) : (ok_run != {NUM_SLOTS{1'b0}});

    // Encode the grant and select the granted unit's action and fields
    reg [SLOT_W-1:0] pick_slot;
    reg [3:0] run_slot_act;
    reg [3:0] abort_slot_act;
    reg [NUM_SLOTS-1:0] grant_drop;
    reg [TAG_W-1:0] grant_tag;
    reg [ST_W-1:0] grant_state;

    integer e;
    always @(*) begin
        pick_slot      = {SLOT_W{1'b0}};
        run_slot_act   = ACT_NONE;
        abort_slot_act = ACT_NONE;
        grant_tag      = {TAG_W{1'b0}};
        grant_state    = {ST_W{1'b0}};
        for (e = 0; e < NUM_SLOTS; e = e + 1) begin
            pick_slot      = pick_slot | ({SLOT_W{grant[e]}} & e[SLOT_W-1:0]);
            run_slot_act   = run_slot_act | ({4{grant_run[e]}} & act_run[e]);
            abort_slot_act = abort_slot_act | ({4{grant_abort[e]}} & act_abort[e]);
            grant_tag      = grant_tag | ({TAG_W{grant[e]}} & tag_reg[e]);
            grant_state    = grant_state | ({ST_W{grant[e]}} & state_reg[e]);
            grant_drop[e]  = grant[e] && (state_reg[e] == S_OPQ || state_reg[e] == S_HRD);
        end
    end

    // A hit goes to M2H for a Read, or fills a partial Write; during an abort a Read's hit
    // still runs a one-sector fill into the unit's own slot, because that is what drops the pin.
    wire hit_write = write_reg[hit_slot];
    wire hit_fill = hit_write || aborting;
    wire hit_ok = hit_valid && (hit_fill ? free_merge : free_rout);
    wire unit_go = open && !ctx_busy && !hit_ok;
    wire pick_hit = open && !ctx_busy && hit_ok;
    wire pick_unit = unit_go && pick_found;
    wire [NUM_SLOTS-1:0] take = {NUM_SLOTS{unit_go}} & grant;
    wire [3:0] pick_slot_act = aborting ? abort_slot_act : run_slot_act;
    wire [3:0] pick_act = hit_ok ? (hit_fill ? ACT_MERGE : ACT_ROUT) : pick_slot_act;
    wire pick = pick_hit || pick_unit;

    // Select the hit's slot and tag on hit_ok alone, because nothing reads them unless
    // the pick is made, and ctx_busy arrives late from the chunk checks
    wire [SLOT_W-1:0] picked = hit_ok ? hit_slot : pick_slot;

    assign hit_pop = pick_hit;
    assign ctx_rd_valid = pick;
    assign ctx_rd_tag = hit_ok ? tag_reg[hit_slot] : grant_tag;

    // State after the pick, for the hit and for every unit
    function [ST_W-1:0] next_state;
        input [3:0] action;
        begin
            case (action)
                ACT_LOOKUP: next_state = W_LOOKUP;
                ACT_OPQ: next_state = W_OPQ;
                ACT_HRD: next_state = W_HRD;
                ACT_HP: next_state = W_HP;
                ACT_XCHG: next_state = W_XCHG;
                ACT_LOCK: next_state = W_LOCK;
                ACT_MERGE: next_state = W_MERGE;
                ACT_HELD: next_state = W_HELD;
                ACT_UNLOCK: next_state = W_UNLOCK;
                default: next_state = S_FREE;
            endcase
        end
    endfunction

    wire [ST_W-1:0] hit_next = hit_fill ? W_MERGE : S_FREE;
    reg [ST_W-1:0] unit_next [0:NUM_SLOTS-1];

    integer n;
    always @(*) begin
        for (n = 0; n < NUM_SLOTS; n = n + 1) begin
            unit_next[n] = aborting ? next_state(act_abort[n]) : next_state(act_run[n]);
        end
    end

    // Sort the step by port straight from the grants, and apply the abort level last
    wire run_go = unit_go && !aborting;
    wire abort_go = unit_go && aborting;
    wire run_hm = (grant_run & kind_hm) != {NUM_SLOTS{1'b0}};
    wire abort_hm = (grant_abort & kind_abort_hm) != {NUM_SLOTS{1'b0}};
    wire step_hm_next = unit_go && (aborting ? abort_hm : run_hm);
    wire step_hp_next = run_go && ((grant_run & kind_hp) != {NUM_SLOTS{1'b0}});
    wire step_opq_next = run_go && ((grant_run & kind_opq) != {NUM_SLOTS{1'b0}});
    wire step_hrd_next = run_go && ((grant_run & kind_hrd) != {NUM_SLOTS{1'b0}});
    wire step_rout_next = (pick_hit && !hit_fill) || (run_go && ((grant_run & kind_rout) != {NUM_SLOTS{1'b0}}));
    wire step_merge_next = (pick_hit && hit_fill) || (run_go && ((grant_run & kind_merge) != {NUM_SLOTS{1'b0}}));
    wire step_pad_next = abort_go && ((grant_abort & kind_abort_pad) != {NUM_SLOTS{1'b0}});

    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg  <= 1'b0;
            last_pick_reg <= {SLOT_W{1'b0}};
        end else begin
            s1_valid_reg <= pick;
            if (pick_unit) begin
                last_pick_reg <= pick_slot;
            end
        end
        if (rst) begin
            s1_hm_reg    <= 1'b0;
            s1_hp_reg    <= 1'b0;
            s1_opq_reg   <= 1'b0;
            s1_hrd_reg   <= 1'b0;
            s1_rout_reg  <= 1'b0;
            s1_merge_reg <= 1'b0;
            s1_pad_reg   <= 1'b0;
        end else begin
            s1_hm_reg    <= step_hm_next;
            s1_hp_reg    <= step_hp_next;
            s1_opq_reg   <= step_opq_next;
            s1_hrd_reg   <= step_hrd_next;
            s1_rout_reg  <= step_rout_next;
            s1_merge_reg <= step_merge_next;
            s1_pad_reg   <= step_pad_next;
        end
        s1_act_reg   <= pick_act;
        s1_slot_reg  <= picked;
        s1_hit_reg   <= hit_source;
        s1_state_reg <= hit_ok ? state_reg[hit_slot] : grant_state;
    end

    // Keep the hm port's freedom in its own register, because s1_hm_reg also enables the
    // request registers and is too heavily loaded to start the pick. The value is exact:
    // a step picked now, or a request still waiting at hm, keeps the port busy next cycle.
    always @(posedge clk) begin
        if (rst) begin
            free_hm_reg <= 1'b1;
        end else begin
            free_hm_reg <= !step_hm_next && !s1_hm_reg && !(hm_busy && !hm_req_ready);
        end
    end

    // Read the picked unit's fields in stage 1 from its own entry. A unit in stage 1 still
    // holds its slot, so no create can overwrite the entry before the step is issued.
    wire [TAG_W-1:0] s1_tag = tag_reg[s1_slot_reg];
    wire [CHUNK_W-1:0] s1_chunk = chunk_reg[s1_slot_reg];
    wire s1_write = write_reg[s1_slot_reg];
    wire [1:0] s1_status = status_reg[s1_slot_reg];

    // Unit payloads: new PPN from hp, old entry from a lookup

    // Only the PPN bits of the payload words are used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WORD_W-1:0] new_word;
    wire [WORD_W-1:0] old_word;
    /* verilator lint_on UNUSEDSIGNAL */
    wire hm_is_lookup;
    wire old_write = hm_rsp_valid && hm_is_lookup && (hm_rsp_old[`RNV_FTL_ENTRY_KIND] == `RNV_FTL_ENTRY_PPN);
    wire [SLOT_W-1:0] rsp_slot = hm_rsp_id[SLOT_W-1:0];

    rnv_ram_1r1w #(
        .DEPTH (128),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
    ) u_new_ppn (
        .clk    (clk),
        .rd_en  (pick),
        .rd_addr({2'b00, picked}),
        .rd_data(new_word),
        .wr_en  (hp_rsp_valid),
        .wr_addr({2'b00, hp_rsp_slot}),
        .wr_data({{(WORD_W - PPN_W) {1'b0}}, hp_rsp_ppn}),
        .wr_mask({WORD_W{1'b1}})
    );

    rnv_ram_1r1w #(
        .DEPTH (128),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
    ) u_old_ppn (
        .clk    (clk),
        .rd_en  (pick),
        .rd_addr({2'b00, picked}),
        .rd_data(old_word),
        .wr_en  (old_write),
        .wr_addr({2'b00, rsp_slot}),
        .wr_data({{(WORD_W - PPN_W) {1'b0}}, hm_rsp_old[PPN_W-1:0]}),
        .wr_mask({WORD_W{1'b1}})
    );


    // Stage 1: turn the step into its request

    wire s1_hit = (s1_state_reg == W_HIT);
    wire s1_zero = (s1_state_reg == S_ROUTZ) || (s1_state_reg == S_ROUTU) || (s1_state_reg == S_ROUTX) ||
                   (s1_state_reg == S_ROUTF);
    wire s1_is_rout = s1_valid_reg && (s1_act_reg == ACT_ROUT);
    reg [`RNV_FTL_MOP_W-1:0] s1_hm_op;

    always @(*) begin
        case (s1_act_reg)
            ACT_LOOKUP: s1_hm_op = `RNV_FTL_MOP_LOOKUP;
            ACT_LOCK: s1_hm_op = `RNV_FTL_MOP_LOOKUP_LOCK;
            ACT_XCHG: s1_hm_op = `RNV_FTL_MOP_EXCHANGE;
            ACT_HELD: s1_hm_op = `RNV_FTL_MOP_XCHG_HELD;
            default: s1_hm_op = `RNV_FTL_MOP_UNLOCK;
        endcase
    end

    wire [ST_W-1:0] rsp_state = state_reg[rsp_slot];
    wire rsp_exchanged = hm_rsp_valid && ((rsp_state == W_XCHG) || (rsp_state == W_HELD));
    wire rsp_unlocked = hm_rsp_valid && (rsp_state == W_UNLOCK);
    wire rsp_position = rsp_exchanged || rsp_unlocked;

    rnv_ftl_cmd_issue u_issue (
        .clk              (clk),
        .rst              (rst),
        .map_fatal        (map_fatal),
        .step_hm          (s1_hm),
        .step_hm_op       (s1_hm_op),
        .step_hp          (s1_valid_reg && s1_act_reg == ACT_HP),
        .step_opq         (s1_valid_reg && s1_act_reg == ACT_OPQ),
        .step_hrd         (s1_valid_reg && s1_act_reg == ACT_HRD),
        .step_rout        (s1_is_rout),
        .step_merge       (s1_valid_reg && s1_act_reg == ACT_MERGE),
        .step_pad         (s1_valid_reg && s1_act_reg == ACT_PAD),
        .step_crel        (s1_valid_reg && ((s1_act_reg == ACT_CREL) || (s1_act_reg == ACT_DROP) ||
                                            (s1_act_reg == ACT_ROUT && (s1_zero || s1_hit)))),
        .step_count_read  (s1_is_rout && s1_state_reg != S_ROUTF),
        .step_evt_uncorr  (s1_is_rout && s1_state_reg == S_ROUTU),
        .step_evt_erased  (s1_is_rout && s1_state_reg == S_ROUTX),
        .step_evt_merge   (s1_valid_reg && s1_act_reg == ACT_UNLOCK && s1_status == UST_WRITE_FAULT &&
                           !aborting),
        .step_slot        (s1_slot_reg),
        .step_hit_slot    (s1_hit_reg),
        .step_hit         (s1_hit),
        .step_zero        (s1_zero),
        .step_write       (s1_write),
        .step_tag         (s1_tag),
        .step_chunk       (s1_chunk),
        .step_status      (s1_status),
        .step_new         (new_word[PPN_W-1:0]),
        .step_old         (old_word[PPN_W-1:0]),
        .ctx_rd_lpn       (ctx_rd_lpn),
        .ctx_rd_first     (ctx_rd_first),
        .ctx_rd_last      (ctx_rd_last),
        .ctx_rd_last_chunk(ctx_rd_last_chunk),
        .pos_valid        (rsp_position),
        .pos_exchanged    (rsp_exchanged),
        .pos_slot         (rsp_slot),
        .pos_seq          (hm_rsp_seq),
        .hm_busy          (hm_busy),
        .hp_busy          (hp_busy),
        .opq_busy         (opq_busy),
        .hrd_busy         (hrd_busy),
        .rout_busy        (rout_busy),
        .merge_busy       (merge_busy),
        .pad_busy         (pad_busy),
        .hm_req_valid     (hm_req_valid),
        .hm_req_ready     (hm_req_ready),
        .hm_req_op        (hm_req_op),
        .hm_req_lpn       (hm_req_lpn),
        .hm_req_new       (hm_req_new),
        .hm_req_id        (hm_req_id),
        .hp_req_valid     (hp_req_valid),
        .hp_req_ready     (hp_req_ready),
        .hp_req_slot      (hp_req_slot),
        .hp_req_name      (hp_req_name),
        .hp_pos_valid     (hp_pos_valid),
        .hp_pos_slot      (hp_pos_slot),
        .hp_pos_pad       (hp_pos_pad),
        .hp_pos_seq       (hp_pos_seq),
        .opq_req_valid    (opq_req_valid),
        .opq_req_ready    (opq_req_ready),
        .opq_req_ppn      (opq_req_ppn),
        .opq_slot         (opq_slot),
        .hrd_req_valid    (hrd_req_valid),
        .hrd_req_ready    (hrd_req_ready),
        .hrd_req_page     (hrd_req_page),
        .hrd_req_units    (hrd_req_units),
        .hrd_req_slots    (hrd_req_slots),
        .hrd_req_sectors  (hrd_req_sectors),
        .rout_req_valid   (rout_req_valid),
        .rout_req_ready   (rout_req_ready),
        .rout_req_tag     (rout_req_tag),
        .rout_req_chunk   (rout_req_chunk),
        .rout_req_zero    (rout_req_zero),
        .rout_req_slot    (rout_req_slot),
        .rout_req_release (rout_req_release),
        .rout_req_first   (rout_req_first),
        .rout_req_count   (rout_req_count),
        .rout_status      (rout_status),
        .rout_pinned      (rout_pinned),
        .merge_req_valid  (merge_req_valid),
        .merge_req_ready  (merge_req_ready),
        .merge_req_slot   (merge_req_slot),
        .merge_req_copy   (merge_req_copy),
        .merge_req_source (merge_req_source),
        .merge_req_sectors(merge_req_sectors),
        .crel_valid       (crel_valid),
        .crel_slot        (crel_slot),
        .evt_valid        (evt_valid),
        .evt_type         (evt_type),
        .evt_value        (evt_value),
        .cnt_host_read    (cnt_host_read),
        .cnt_host_write   (cnt_host_write)
    );

    // Finished units: packets in order, flagged chunks, then written units
    // A written unit's finish is queued at its last map answer, so its slot entry is free at
    // once. Locking operations in flight plus queued finishes stay within the lock limit,
    // so the queue never fills.
    reg             flag_valid_reg;
    reg [TAG_W-1:0] flag_tag_reg;

    wire rout_ready_head = rout_out_valid && (routs_done_reg != 3'd0);
    wire fin_take = fin_valid && fin_ready;
    wire flag_event = hin_valid && chk_rsp_keep && hin_flag;
    wire finish_push = rsp_position && !aborting;
    wire [1:0] finish_status = (rsp_exchanged && map_fatal) ? UST_INTERNAL : status_reg[rsp_slot];
    wire finish_valid;
    wire [TAG_W+1:0] finish_head;
    // The lock limit keeps the queue from filling
    /* verilator lint_off UNUSEDSIGNAL */
    wire finish_room;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rout_pop = fin_take && rout_ready_head;
    wire flag_pop = fin_take && !rout_ready_head && flag_valid_reg;
    wire finish_pop = fin_take && !rout_ready_head && !flag_valid_reg;

    rnv_fifo #(
        .WIDTH    (TAG_W + 2),
        .DEPTH_LOG(3)
    ) u_finish (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (finish_push),
        .in_ready (finish_room),
        .in_data  ({finish_status, tag_reg[rsp_slot]}),
        .out_valid(finish_valid),
        .out_ready(finish_pop),
        .out_data (finish_head),
        .count    (finish_count)
    );

    always @(posedge clk) begin
        if (rst) begin
            flag_valid_reg <= 1'b0;
        end else if (flag_event) begin
            flag_valid_reg <= 1'b1;
        end else if (flag_pop) begin
            flag_valid_reg <= 1'b0;
        end
        if (flag_event) begin
            flag_tag_reg <= chk_tag;
        end
    end

    assign fin_valid = rout_ready_head || flag_valid_reg || finish_valid;
    assign fin_tag = rout_ready_head ? rout_out[TAG_W-1:0] : (flag_valid_reg ? flag_tag_reg : finish_head[TAG_W-1:0]);
    assign fin_status = rout_ready_head ? rout_out[TAG_W+:2] : (flag_valid_reg ? UST_OK : finish_head[TAG_W+:2]);

    // Unit state updates

    wire hm_reserved = (hm_rsp_old[`RNV_FTL_ENTRY_KIND] != `RNV_FTL_ENTRY_PPN);
    wire hm_unmapped = (hm_rsp_old == `RNV_FTL_UNMAPPED);
    wire hrd_bad = (hrd_rsp_dstat == `RNV_FTL_RST_UNCORR) || (hrd_rsp_dstat == `RNV_FTL_RST_ERASED);

    assign hm_is_lookup = (rsp_state == W_LOOKUP) || (rsp_state == W_LOCK);

    wire hin_create = hin_valid && chk_rsp_keep && !hin_flag;

    integer u;
    always @(posedge clk) begin
        if (rst) begin
            for (u = 0; u < NUM_SLOTS; u = u + 1) begin
                state_reg[u]  <= S_FREE;
                status_reg[u] <= UST_OK;
            end
            write_reg   <= {NUM_SLOTS{1'b0}};
            partial_reg <= {NUM_SLOTS{1'b0}};
        end else begin
            // Create Read units on slot grants, Write units on kept chunks
            if (rsl_rsp_valid) begin
                state_reg[rsl_rsp_slot]  <= create_failed ? S_ROUTF : S_LOOKUP;
                tag_reg[rsl_rsp_slot]    <= create_tag;
                chunk_reg[rsl_rsp_slot]  <= create_chunk;
                status_reg[rsl_rsp_slot] <= UST_OK;
                write_reg[rsl_rsp_slot]  <= 1'b0;
            end
            if (hin_create) begin
                state_reg[hin_slot]   <= S_HPREQ;
                tag_reg[hin_slot]     <= chk_tag;
                chunk_reg[hin_slot]   <= chk_chunk;
                status_reg[hin_slot]  <= UST_OK;
                write_reg[hin_slot]   <= 1'b1;
                partial_reg[hin_slot] <= chk_partial;
            end

            // Lookup and exchange answers
            if (hm_rsp_valid) begin
                case (rsp_state)
                    W_LOOKUP, W_LOCK: begin
                        if (map_fatal) begin
                            status_reg[rsp_slot] <= UST_INTERNAL;
                            state_reg[rsp_slot]  <= write_reg[rsp_slot] ? S_UNLOCK : S_ROUTZ;
                        end else if (hm_unmapped) begin
                            state_reg[rsp_slot] <= write_reg[rsp_slot] ? S_MERGEZ : S_ROUTZ;
                        end else if (hm_reserved) begin
                            status_reg[rsp_slot] <= write_reg[rsp_slot] ? UST_WRITE_FAULT : UST_UNRECOVERED;
                            state_reg[rsp_slot]  <= write_reg[rsp_slot] ? S_UNLOCK : S_ROUTZ;
                        end else begin
                            state_reg[rsp_slot] <= S_OPQ;
                        end
                    end
                    W_XCHG, W_HELD: begin
                        if (map_fatal) begin
                            status_reg[rsp_slot] <= UST_INTERNAL;
                        end
                        state_reg[rsp_slot] <= S_FREE;
                    end
                    W_UNLOCK: begin
                        state_reg[rsp_slot] <= S_FREE;
                    end
                    default: begin
                    end
                endcase
            end

            // Positions granted
            if (hp_rsp_valid) begin
                state_reg[hp_rsp_slot] <= partial_reg[hp_rsp_slot] ? S_LOCK : S_XCHG;
            end

            // Open-page answers
            if (opq_rsp_valid) begin
                state_reg[opq_out_slot] <= opq_rsp_hit ? W_HIT : S_HRD;
            end

            // Flash reads landed
            if (hrd_rsp_valid) begin
                if (write_reg[hrd_rsp_slot]) begin
                    if (hrd_bad) begin
                        status_reg[hrd_rsp_slot] <= UST_WRITE_FAULT;
                        state_reg[hrd_rsp_slot]  <= S_UNLOCK;
                    end else begin
                        state_reg[hrd_rsp_slot] <= S_HELD;
                    end
                end else if (hrd_rsp_dstat == `RNV_FTL_RST_UNCORR) begin
                    status_reg[hrd_rsp_slot] <= UST_UNRECOVERED;
                    state_reg[hrd_rsp_slot]  <= S_ROUTU;
                end else if (hrd_rsp_dstat == `RNV_FTL_RST_ERASED) begin
                    status_reg[hrd_rsp_slot] <= UST_UNRECOVERED;
                    state_reg[hrd_rsp_slot]  <= S_ROUTX;
                end else begin
                    state_reg[hrd_rsp_slot] <= S_ROUT;
                end
            end

            // Fills finished
            if (merge_done_valid) begin
                state_reg[merge_done_slot] <= write_reg[merge_done_slot] ? S_HELD : S_CREL;
            end

            // Move the picked unit on. A picked unit waits for no answer, so no update above
            // names it, and the pick goes last to keep it nearest the register.
            if (pick_hit) begin
                state_reg[hit_slot] <= hit_next;
            end
            for (u = 0; u < NUM_SLOTS; u = u + 1) begin
                if (take[u]) begin
                    state_reg[u] <= unit_next[u];
                end
            end
        end
    end

    // Lock and pin limits

    wire lock_inc = s1_valid_reg && (s1_act_reg == ACT_LOCK || s1_act_reg == ACT_XCHG);
    wire lock_dec = hm_rsp_valid && ((rsp_state == W_XCHG) || (rsp_state == W_HELD) || (rsp_state == W_UNLOCK));
    wire lookup_inc = s1_valid_reg && (s1_act_reg == ACT_LOOKUP);
    wire lookup_dec = hm_rsp_valid && (rsp_state == W_LOOKUP);
    wire pin_inc = s1_valid_reg && (s1_act_reg == ACT_OPQ);
    wire pin_dec_miss = opq_rsp_valid && !opq_rsp_hit;
    wire pin_dec_rout = rout_pop && rout_out[TAG_W+2];
    wire pin_dec_merge = merge_done_valid && merge_done_copy;

    always @(posedge clk) begin
        if (rst) begin
            locks_reg   <= {LOCK_W{1'b0}};
            lookups_reg <= {ENTRY_W{1'b0}};
            pins_reg    <= {PIN_W{1'b0}};
        end else begin
            locks_reg   <= locks_reg + (lock_inc ? LOCK_ONE : {LOCK_W{1'b0}}) - (lock_dec ? LOCK_ONE : {LOCK_W{1'b0}});
            lookups_reg <= lookups_reg + {{(ENTRY_W - 1) {1'b0}}, lookup_inc} - {{(ENTRY_W - 1) {1'b0}}, lookup_dec};
            pins_reg    <= pins_reg + (pin_inc ? PIN_ONE : {PIN_W{1'b0}}) -
                           (pin_dec_miss ? PIN_ONE : {PIN_W{1'b0}}) -
                           (pin_dec_rout ? PIN_ONE : {PIN_W{1'b0}}) -
                           (pin_dec_merge ? PIN_ONE : {PIN_W{1'b0}});
        end
    end

    // Read fences: lookups counted in two epochs, retired when their PPN is no longer used

    wire lookup_issue = !aborting && ((take & kind_lookup) != {NUM_SLOTS{1'b0}});
    wire retire_hm = hm_rsp_valid && hm_is_lookup && (map_fatal || hm_reserved);
    wire retire_opq = opq_rsp_valid && opq_rsp_hit;
    wire retire_hrd = hrd_rsp_valid;
    wire retire_drop = pick_unit && aborting && (grant_drop != {NUM_SLOTS{1'b0}});
    wire retire_hm_epoch = epoch_reg[rsp_slot];
    wire retire_opq_epoch = epoch_reg[opq_out_slot];
    wire retire_hrd_epoch = epoch_reg[hrd_rsp_slot];
    wire retire_drop_epoch = ((grant & epoch_reg) != {NUM_SLOTS{1'b0}});

    wire fence_epoch;

    rnv_ftl_cmd_fence u_fence (
        .clk           (clk),
        .rst           (rst),
        .lookup_issue  (lookup_issue),
        .retire_hm     (retire_hm),
        .retire_hm_odd (retire_hm_epoch),
        .retire_opq    (retire_opq),
        .retire_opq_odd(retire_opq_epoch),
        .retire_hrd    (retire_hrd),
        .retire_hrd_odd(retire_hrd_epoch),
        .retire_drop   (retire_drop),
        .retire_drop_odd(retire_drop_epoch),
        .gfn_req_valid (gfn_req_valid),
        .gfn_req_ready (gfn_req_ready),
        .gfn_done_valid(gfn_done_valid),
        .afn_req_valid (afn_req_valid),
        .afn_req_ready (afn_req_ready),
        .afn_done_valid(afn_done_valid),
        .fence_epoch   (fence_epoch)
    );

    integer f;
    always @(posedge clk) begin
        for (f = 0; f < NUM_SLOTS; f = f + 1) begin
            if (take[f] && kind_lookup[f] && !aborting) begin
                epoch_reg[f] <= fence_epoch;
            end
        end
    end


    // Idle once every unit and queue is empty

    reg [NUM_SLOTS-1:0] unit_busy;

    always @(*) begin
        for (s = 0; s < NUM_SLOTS; s = s + 1) begin
            unit_busy[s] = (state_reg[s] != S_FREE);
        end
    end

    assign units_idle = (unit_busy == {NUM_SLOTS{1'b0}}) && reads_idle && !s1_valid_reg && !hm_busy && !hp_busy && !opq_busy && !hrd_busy &&
                        !rout_busy && !merge_busy && !pad_busy && !hp_pos_valid && !finish_valid && !flag_valid_reg && !rout_out_valid &&
                        !merge_out_valid && !opq_out_valid && !hit_valid;

endmodule
