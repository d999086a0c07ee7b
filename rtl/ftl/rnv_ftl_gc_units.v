// Relocation lanes of one victim page
`include "rnv_ftl_defs.vh"

module rnv_ftl_gc_units (
    input wire clk,
    input wire rst,

    // Lane control
    input  wire                                               map_fatal,
    input  wire [                       `RNV_FTL_PPAGE_W-1:0] lane_page,
    input  wire                                               assign_valid,
    input  wire [                        `RNV_FTL_SLOT_W-1:0] assign_slot,
    input  wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] read_issue,
    input  wire                                               abandon,
    output wire                                               lanes_idle,
    output wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] lanes_ready,
    output wire                                               lane_free,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] lane_slots,
    output wire                                               handed,

    // Read data of the victim
    input wire                       gop_rsp_valid,
    input wire [`RNV_FTL_SLOT_W-1:0] gop_rsp_slot,
    input wire [ `RNV_FTL_RST_W-1:0] gop_rsp_dstat,
    input wire [ `RNV_FTL_RST_W-1:0] gop_rsp_mstat,
    input wire [`RNV_FTL_META_W-1:0] gop_rsp_meta,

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

    // GC-stream positions
    output wire                       gp_req_valid,
    input  wire                       gp_req_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] gp_req_slot,
    output wire [               31:0] gp_req_name,
    input  wire                       gp_rsp_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] gp_rsp_slot,
    input  wire [ `RNV_FTL_PPN_W-1:0] gp_rsp_ppn,
    output wire                       gp_pos_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] gp_pos_slot,
    output wire                       gp_pos_pad,
    output wire [ `RNV_FTL_SEQ_W-1:0] gp_pos_seq,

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

    // Slot release and lane events
    output wire                            grel_valid,
    output wire [     `RNV_FTL_SLOT_W-1:0] grel_slot,
    output wire                            lane_evt_req,
    output wire [      `RNV_FTL_EVT_W-1:0] lane_evt_type,
    output wire [`RNV_FTL_EVT_VALUE_W-1:0] lane_evt_value,
    input  wire                            lane_evt_grant
);

    localparam LANES = `RNV_FTL_UNITS_PER_PAGE;
    localparam IDX_W = `RNV_FTL_UNIT_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam PPN_W = `RNV_FTL_PPN_W;
    localparam ENTRY_W = `RNV_FTL_ENTRY_W;
    localparam EVT_W = `RNV_FTL_EVT_W;
    localparam VALUE_W = `RNV_FTL_EVT_VALUE_W;

    wire live = !rst;

    wire [LANES-1:0] idle;
    wire [LANES-1:0] ready;
    wire [LANES-1:0] reading;
    wire [LANES-1:0] cas_wait;
    wire [SLOT_W-1:0] slot_of[0:LANES-1];
    wire [LANES-1:0] gm_want;
    wire [`RNV_FTL_MOP_W-1:0] gm_op_of[0:LANES-1];
    wire [`RNV_FTL_LPN_W-1:0] gm_lpn_of[0:LANES-1];
    wire [ENTRY_W-1:0] gm_new_of[0:LANES-1];
    wire [LANES-1:0] gp_want;
    wire [31:0] gp_name_of[0:LANES-1];
    wire [LANES-1:0] gseg_want;
    wire [`RNV_FTL_SEG_W-1:0] gseg_seg_of[0:LANES-1];
    wire [LANES-1:0] gseg_lost_all;
    wire [LANES-1:0] rel_want;
    wire [LANES-1:0] evt_want;
    wire [EVT_W-1:0] evt_type_of[0:LANES-1];
    wire [VALUE_W-1:0] evt_value_of[0:LANES-1];

    reg gm_busy_reg;
    reg [IDX_W-1:0] gm_sel_reg;
    reg gp_busy_reg;
    reg [IDX_W-1:0] gp_sel_reg;
    reg gseg_busy_reg;
    reg [IDX_W-1:0] gseg_sel_reg;
    reg grel_valid_reg;
    reg [SLOT_W-1:0] grel_slot_reg;
    reg pos_valid_reg;
    reg [SLOT_W-1:0] pos_slot_reg;
    reg pos_pad_reg;
    reg [`RNV_FTL_SEQ_W-1:0] pos_seq_reg;

    // Lowest lane of each request kind
    wire idle_found;
    wire [IDX_W-1:0] idle_index;
    wire gm_found;
    wire [IDX_W-1:0] gm_index;
    wire gp_found;
    wire [IDX_W-1:0] gp_index;
    wire gseg_found;
    wire [IDX_W-1:0] gseg_index;
    wire rel_found;
    wire [IDX_W-1:0] rel_index;
    wire evt_found;
    wire [IDX_W-1:0] evt_index;

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_idle (
        .bits (idle),
        .found(idle_found),
        .index(idle_index)
    );

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_gm (
        .bits (gm_want),
        .found(gm_found),
        .index(gm_index)
    );

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_gp (
        .bits (gp_want),
        .found(gp_found),
        .index(gp_index)
    );

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_gseg (
        .bits (gseg_want),
        .found(gseg_found),
        .index(gseg_index)
    );

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_rel (
        .bits (rel_want),
        .found(rel_found),
        .index(rel_index)
    );

    rnv_find #(
        .N    (LANES),
        .IDX_W(IDX_W)
    ) u_find_evt (
        .bits (evt_want),
        .found(evt_found),
        .index(evt_index)
    );

    // Keep the page each lane read, because the next page's read can start before every lane is done
    localparam PPAGE_W = `RNV_FTL_PPAGE_W;
    reg [PPAGE_W-1:0] page_of_reg[0:LANES-1];
    integer k;

    always @(posedge clk) begin
        for (k = 0; k < LANES; k = k + 1) begin
            if (read_issue[k]) begin
                page_of_reg[k] <= lane_page;
            end
        end
    end

    // Lanes
    wire gm_id_ours = (gm_rsp_id[`RNV_FTL_MOP_ID_W-1:IDX_W] == {(`RNV_FTL_MOP_ID_W - IDX_W) {1'b0}});
    wire gm_fire = gm_busy_reg && gm_req_ready;
    wire gp_fire = gp_busy_reg && gp_req_ready;
    wire gseg_fire = gseg_busy_reg && gseg_req_ready;

    genvar i;
    generate
        for (i = 0; i < LANES; i = i + 1) begin : g_lane
            localparam [IDX_W-1:0] LANE = i;

            rnv_ftl_gc_lane u_lane (
                .clk           (clk),
                .rst           (rst),
                .unit_ppn      ({page_of_reg[i], LANE}),
                .map_fatal     (map_fatal),
                .assign_valid  (assign_valid && idle_found && (idle_index == LANE)),
                .assign_slot   (assign_slot),
                .read_issue    (read_issue[i]),
                .abandon       (abandon),
                .lane_idle     (idle[i]),
                .lane_ready    (ready[i]),
                .lane_read     (reading[i]),
                .lane_cas      (cas_wait[i]),
                .slot          (slot_of[i]),
                .rsp_hit       (gop_rsp_valid && reading[i] && (gop_rsp_slot == slot_of[i])),
                .rsp_dstat     (gop_rsp_dstat),
                .rsp_mstat     (gop_rsp_mstat),
                .rsp_meta      (gop_rsp_meta),
                .gm_req        (gm_want[i]),
                .gm_op         (gm_op_of[i]),
                .gm_lpn        (gm_lpn_of[i]),
                .gm_new        (gm_new_of[i]),
                .gm_grant      (gm_fire && (gm_sel_reg == LANE)),
                .gm_rsp_hit    (gm_rsp_valid && gm_id_ours && (gm_rsp_id[IDX_W-1:0] == LANE)),
                .gm_rsp_old    (gm_rsp_old),
                .gm_rsp_ok     (gm_rsp_ok),
                .gp_req        (gp_want[i]),
                .gp_name       (gp_name_of[i]),
                .gp_grant      (gp_fire && (gp_sel_reg == LANE)),
                .gp_rsp_hit    (gp_rsp_valid && (gp_rsp_slot == slot_of[i])),
                .gp_rsp_ppn    (gp_rsp_ppn),
                .gseg_req      (gseg_want[i]),
                .gseg_seg      (gseg_seg_of[i]),
                .gseg_lost     (gseg_lost_all[i]),
                .gseg_grant    (gseg_fire && (gseg_sel_reg == LANE)),
                .gseg_rsp_hit  (gseg_rsp_valid && (gseg_rsp_slot == slot_of[i])),
                .gseg_rsp_taken(gseg_rsp_taken),
                .rel_req       (rel_want[i]),
                .rel_grant     (rel_found && (rel_index == LANE)),
                .evt_req       (evt_want[i]),
                .evt_type      (evt_type_of[i]),
                .evt_value     (evt_value_of[i]),
                .evt_grant     (lane_evt_grant && (evt_index == LANE))
            );
        end
    endgenerate

    // Hold each handshake on one lane until it transfers
    always @(posedge clk) begin
        if (rst) begin
            gm_busy_reg   <= 1'b0;
            gm_sel_reg    <= {IDX_W{1'b0}};
            gp_busy_reg   <= 1'b0;
            gp_sel_reg    <= {IDX_W{1'b0}};
            gseg_busy_reg <= 1'b0;
            gseg_sel_reg  <= {IDX_W{1'b0}};
        end else begin
            if (gm_fire) begin
                gm_busy_reg <= 1'b0;
            end else if (!gm_busy_reg && gm_found) begin
                gm_busy_reg <= 1'b1;
                gm_sel_reg  <= gm_index;
            end
            if (gp_fire) begin
                gp_busy_reg <= 1'b0;
            end else if (!gp_busy_reg && gp_found) begin
                gp_busy_reg <= 1'b1;
                gp_sel_reg  <= gp_index;
            end
            if (gseg_fire) begin
                gseg_busy_reg <= 1'b0;
            end else if (!gseg_busy_reg && gseg_found) begin
                gseg_busy_reg <= 1'b1;
                gseg_sel_reg  <= gseg_index;
            end
        end
    end

    // Release one slot a cycle, and decide a position when its CAS answers
    wire [IDX_W-1:0] rsp_lane = gm_rsp_id[IDX_W-1:0];
    wire pos_hit = gm_rsp_valid && gm_id_ours && cas_wait[rsp_lane];

    always @(posedge clk) begin
        if (rst) begin
            grel_valid_reg <= 1'b0;
            pos_valid_reg  <= 1'b0;
        end else begin
            grel_valid_reg <= rel_found;
            pos_valid_reg  <= pos_hit;
        end
        grel_slot_reg <= slot_of[rel_index];
        pos_slot_reg  <= slot_of[rsp_lane];
        pos_pad_reg   <= !gm_rsp_ok || map_fatal;
        pos_seq_reg   <= gm_rsp_seq;
    end

    assign gm_req_valid   = live && gm_busy_reg;
    assign gm_req_op      = gm_op_of[gm_sel_reg];
    assign gm_req_lpn     = gm_lpn_of[gm_sel_reg];
    assign gm_req_new     = gm_new_of[gm_sel_reg];
    assign gm_req_cmp     = {{(ENTRY_W - PPN_W) {1'b0}}, page_of_reg[gm_sel_reg], gm_sel_reg};
    assign gm_req_id      = {{(`RNV_FTL_MOP_ID_W - IDX_W) {1'b0}}, gm_sel_reg};

    assign gp_req_valid   = live && gp_busy_reg;
    assign gp_req_slot    = slot_of[gp_sel_reg];
    assign gp_req_name    = gp_name_of[gp_sel_reg];
    assign gp_pos_valid   = live && pos_valid_reg;
    assign gp_pos_slot    = pos_slot_reg;
    assign gp_pos_pad     = pos_pad_reg;
    assign gp_pos_seq     = pos_seq_reg;

    assign gseg_req_valid = live && gseg_busy_reg;
    assign gseg_req_slot  = slot_of[gseg_sel_reg];
    assign gseg_req_seg   = gseg_seg_of[gseg_sel_reg];
    assign gseg_req_ppn   = {page_of_reg[gseg_sel_reg], gseg_sel_reg};
    assign gseg_req_lost  = gseg_lost_all[gseg_sel_reg];

    assign grel_valid     = live && grel_valid_reg;
    assign grel_slot      = grel_slot_reg;

    assign lane_evt_req   = evt_found;
    assign lane_evt_type  = evt_type_of[evt_index];
    assign lane_evt_value = evt_value_of[evt_index];

    assign lanes_idle     = (idle == {LANES{1'b1}});
    assign lanes_ready    = ready;
    assign lane_free      = idle_found;
    assign lane_slots     = {slot_of[3], slot_of[2], slot_of[1], slot_of[0]};
    assign handed         = pos_valid_reg;

endmodule
