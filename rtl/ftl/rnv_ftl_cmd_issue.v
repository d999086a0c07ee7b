// FTL unit step requests
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_issue (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               map_fatal,
    input  wire                               step_hm,
    input  wire [       `RNV_FTL_MOP_W-1:0]   step_hm_op,
    input  wire                               step_hp,
    input  wire                               step_opq,
    input  wire                               step_hrd,
    input  wire                               step_rout,
    input  wire                               step_merge,
    input  wire                               step_pad,
    input  wire                               step_crel,
    input  wire                               step_count_read,
    input  wire                               step_evt_uncorr,
    input  wire                               step_evt_erased,
    input  wire                               step_evt_merge,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   step_slot,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   step_hit_slot,
    input  wire                               step_hit,
    input  wire                               step_zero,
    input  wire                               step_write,
    input  wire [       `RNV_FTL_TAG_W-1:0]   step_tag,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   step_chunk,
    input  wire [                      1:0]   step_status,
    input  wire [       `RNV_FTL_PPN_W-1:0]   step_new,
    input  wire [       `RNV_FTL_PPN_W-1:0]   step_old,
    input  wire [       `RNV_FTL_LPN_W-1:0]   ctx_rd_lpn,
    input  wire [      `RNV_FTL_SECT_W-1:0]   ctx_rd_first,
    input  wire [      `RNV_FTL_SECT_W-1:0]   ctx_rd_last,
    input  wire [     `RNV_FTL_CHUNK_W-1:0]   ctx_rd_last_chunk,
    input  wire                               pos_valid,
    input  wire                               pos_exchanged,
    input  wire [      `RNV_FTL_SLOT_W-1:0]   pos_slot,
    input  wire [       `RNV_FTL_SEQ_W-1:0]   pos_seq,
    output wire                               hm_busy,
    output wire                               hp_busy,
    output wire                               opq_busy,
    output wire                               hrd_busy,
    output wire                               rout_busy,
    output wire                               merge_busy,
    output wire                               pad_busy,
    output wire                               hm_req_valid,
    input  wire                               hm_req_ready,
    output wire [       `RNV_FTL_MOP_W-1:0]   hm_req_op,
    output wire [       `RNV_FTL_LPN_W-1:0]   hm_req_lpn,
    output wire [     `RNV_FTL_ENTRY_W-1:0]   hm_req_new,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]   hm_req_id,
    output wire                               hp_req_valid,
    input  wire                               hp_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hp_req_slot,
    output wire [     `RNV_FTL_ENTRY_W-1:0]   hp_req_name,
    output wire                               hp_pos_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   hp_pos_slot,
    output wire                               hp_pos_pad,
    output wire [       `RNV_FTL_SEQ_W-1:0]   hp_pos_seq,
    output wire                               opq_req_valid,
    input  wire                               opq_req_ready,
    output wire [       `RNV_FTL_PPN_W-1:0]   opq_req_ppn,
    output wire [      `RNV_FTL_SLOT_W-1:0]   opq_slot,
    output wire                               hrd_req_valid,
    input  wire                               hrd_req_ready,
    output wire [     `RNV_FTL_PPAGE_W-1:0]   hrd_req_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] hrd_req_units,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] hrd_req_slots,
    output wire [`RNV_FTL_SECTS_PER_UNIT-1:0] hrd_req_sectors,
    output wire                               rout_req_valid,
    input  wire                               rout_req_ready,
    output wire [       `RNV_FTL_TAG_W-1:0]   rout_req_tag,
    output wire [     `RNV_FTL_CHUNK_W-1:0]   rout_req_chunk,
    output wire                               rout_req_zero,
    output wire [      `RNV_FTL_SLOT_W-1:0]   rout_req_slot,
    output wire                               rout_req_release,
    output wire [      `RNV_FTL_SECT_W-1:0]   rout_req_first,
    output wire [  `RNV_FTL_SECT_CNT_W-1:0]   rout_req_count,
    output wire [                      1:0]   rout_status,
    output wire                               rout_pinned,
    output wire                               merge_req_valid,
    input  wire                               merge_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_slot,
    output wire                               merge_req_copy,
    output wire [      `RNV_FTL_SLOT_W-1:0]   merge_req_source,
    output wire [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    output wire                               crel_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]   crel_slot,
    output wire                               evt_valid,
    output wire [       `RNV_FTL_EVT_W-1:0]   evt_type,
    output wire [ `RNV_FTL_EVT_VALUE_W-1:0]   evt_value,
    output wire                               cnt_host_read,
    output wire                               cnt_host_write
);

    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam LPN_W = `RNV_FTL_LPN_W;
    localparam PPN_W = `RNV_FTL_PPN_W;
    localparam ENTRY_W = `RNV_FTL_ENTRY_W;
    localparam SECT_W = `RNV_FTL_SECT_W;
    localparam SECTS = `RNV_FTL_SECTS_PER_UNIT;
    localparam SECT_CNT_W = `RNV_FTL_SECT_CNT_W;
    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam UNIT_W = `RNV_FTL_UNIT_W;
    localparam SEQ_W = `RNV_FTL_SEQ_W;
    localparam ID_W = `RNV_FTL_MOP_ID_W;
    localparam EVT_VALUE_W = `RNV_FTL_EVT_VALUE_W;
    localparam [SECTS-1:0] SECT_ONE = {{(SECTS - 1) {1'b0}}, 1'b1};

    // Find the unit's LPN and the sectors of its chunk
    wire [LPN_W-1:0] lpn = ctx_rd_lpn + {{(LPN_W - CHUNK_W) {1'b0}}, step_chunk};
    wire [SECT_W-1:0] first = (step_chunk == {CHUNK_W{1'b0}}) ? ctx_rd_first : {SECT_W{1'b0}};
    wire [SECT_W-1:0] last = (step_chunk == ctx_rd_last_chunk) ? ctx_rd_last : {SECT_W{1'b1}};
    wire [SECT_CNT_W-1:0] count = {1'b0, last} - {1'b0, first} + 1'b1;
    wire [SECTS-1:0] upto = (last == {SECT_W{1'b1}}) ? {SECTS{1'b1}} : ((SECT_ONE << (last + 1'b1)) - SECT_ONE);
    wire [SECTS-1:0] below = (SECT_ONE << first) - SECT_ONE;
    wire [SECTS-1:0] covered = upto & ~below;

    // Map operations
    reg hm_valid_reg;
    reg [`RNV_FTL_MOP_W-1:0] hm_op_reg;
    reg [LPN_W-1:0] hm_lpn_reg;
    reg [PPN_W-1:0] hm_new_reg;
    reg [SLOT_W-1:0] hm_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            hm_valid_reg <= 1'b0;
        end else if (step_hm) begin
            hm_valid_reg <= 1'b1;
        end else if (hm_req_ready) begin
            hm_valid_reg <= 1'b0;
        end
        if (step_hm) begin
            hm_op_reg   <= step_hm_op;
            hm_lpn_reg  <= lpn;
            hm_new_reg  <= step_new;
            hm_slot_reg <= step_slot;
        end
    end

    assign hm_busy = hm_valid_reg;
    assign hm_req_valid = hm_valid_reg && !rst;
    assign hm_req_op = hm_op_reg;
    assign hm_req_lpn = hm_lpn_reg;
    assign hm_req_new = {{(ENTRY_W - PPN_W) {1'b0}}, hm_new_reg};
    assign hm_req_id = {{(ID_W - SLOT_W) {1'b0}}, hm_slot_reg};

    // Stream positions
    reg hp_valid_reg;
    reg [SLOT_W-1:0] hp_slot_reg;
    reg [LPN_W-1:0] hp_name_reg;

    always @(posedge clk) begin
        if (rst) begin
            hp_valid_reg <= 1'b0;
        end else if (step_hp) begin
            hp_valid_reg <= 1'b1;
        end else if (hp_req_ready) begin
            hp_valid_reg <= 1'b0;
        end
        if (step_hp) begin
            hp_slot_reg <= step_slot;
            hp_name_reg <= lpn;
        end
    end

    assign hp_busy = hp_valid_reg;
    assign hp_req_valid = hp_valid_reg && !rst;
    assign hp_req_slot = hp_slot_reg;
    assign hp_req_name = {{(ENTRY_W - LPN_W) {1'b0}}, hp_name_reg};

    // Open-page queries
    reg opq_valid_reg;
    reg [PPN_W-1:0] opq_ppn_reg;
    reg [SLOT_W-1:0] opq_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            opq_valid_reg <= 1'b0;
        end else if (step_opq) begin
            opq_valid_reg <= 1'b1;
        end else if (opq_req_ready) begin
            opq_valid_reg <= 1'b0;
        end
        if (step_opq) begin
            opq_ppn_reg  <= step_old;
            opq_slot_reg <= step_slot;
        end
    end

    assign opq_busy = opq_valid_reg;
    assign opq_req_valid = opq_valid_reg && !rst;
    assign opq_req_ppn = opq_ppn_reg;
    assign opq_slot = opq_slot_reg;

    // Flash reads, one unit each
    reg hrd_valid_reg;
    reg [PPN_W-UNIT_W-1:0] hrd_page_reg;
    reg [UNIT_W-1:0] hrd_unit_reg;
    reg [SLOT_W-1:0] hrd_slot_reg;
    reg [SECTS-1:0] hrd_sectors_reg;

    always @(posedge clk) begin
        if (rst) begin
            hrd_valid_reg <= 1'b0;
        end else if (step_hrd) begin
            hrd_valid_reg <= 1'b1;
        end else if (hrd_req_ready) begin
            hrd_valid_reg <= 1'b0;
        end
        if (step_hrd) begin
            hrd_page_reg    <= step_old[PPN_W-1:UNIT_W];
            hrd_unit_reg    <= step_old[UNIT_W-1:0];
            hrd_slot_reg    <= step_slot;
            hrd_sectors_reg <= step_write ? ~covered : {SECTS{1'b1}};
        end
    end

    wire [UNITS-1:0] hrd_units = {{(UNITS - 1) {1'b0}}, 1'b1} << hrd_unit_reg;

    // Place the slot at the unit's position; the other positions are zero
    genvar g;
    generate
        for (g = 0; g < UNITS; g = g + 1) begin : g_unit_slot
            assign hrd_req_slots[g*SLOT_W+:SLOT_W] = {SLOT_W{hrd_units[g]}} & hrd_slot_reg;
        end
    endgenerate

    assign hrd_busy = hrd_valid_reg;
    assign hrd_req_valid = hrd_valid_reg && !rst;
    assign hrd_req_page = hrd_page_reg;
    assign hrd_req_units = hrd_units;
    assign hrd_req_sectors = hrd_sectors_reg;

    // Read packets, from the unit's own slot, a hit, or zeros
    reg rout_valid_reg;
    reg [TAG_W-1:0] rout_tag_reg;
    reg [CHUNK_W-1:0] rout_chunk_reg;
    reg rout_zero_reg;
    reg [SLOT_W-1:0] rout_slot_reg;
    reg rout_hit_reg;
    reg [SECT_W-1:0] rout_first_reg;
    reg [SECT_CNT_W-1:0] rout_count_reg;
    reg [1:0] rout_status_reg;

    always @(posedge clk) begin
        if (rst) begin
            rout_valid_reg <= 1'b0;
        end else if (step_rout) begin
            rout_valid_reg <= 1'b1;
        end else if (rout_req_ready) begin
            rout_valid_reg <= 1'b0;
        end
        if (step_rout) begin
            rout_tag_reg    <= step_tag;
            rout_chunk_reg  <= step_chunk;
            rout_zero_reg   <= step_zero;
            rout_slot_reg   <= step_hit ? step_hit_slot : step_slot;
            rout_hit_reg    <= step_hit;
            rout_first_reg  <= first;
            rout_count_reg  <= count;
            rout_status_reg <= step_status;
        end
    end

    assign rout_busy = rout_valid_reg;
    assign rout_req_valid = rout_valid_reg && !rst;
    assign rout_req_tag = rout_tag_reg;
    assign rout_req_chunk = rout_chunk_reg;
    assign rout_req_zero = rout_zero_reg;
    assign rout_req_slot = rout_slot_reg;
    assign rout_req_release = !rout_hit_reg;
    assign rout_req_first = rout_first_reg;
    assign rout_req_count = rout_count_reg;
    assign rout_status = rout_status_reg;
    assign rout_pinned = rout_hit_reg;

    // Merge fills: the sectors the host did not send, or one sector to drop a hit's pin
    reg merge_valid_reg;
    reg [SLOT_W-1:0] merge_slot_reg;
    reg merge_copy_reg;
    reg [SLOT_W-1:0] merge_source_reg;
    reg [SECTS-1:0] merge_sectors_reg;

    always @(posedge clk) begin
        if (rst) begin
            merge_valid_reg <= 1'b0;
        end else if (step_merge) begin
            merge_valid_reg <= 1'b1;
        end else if (merge_req_ready) begin
            merge_valid_reg <= 1'b0;
        end
        if (step_merge) begin
            merge_slot_reg    <= step_slot;
            merge_copy_reg    <= step_hit;
            merge_source_reg  <= step_hit_slot;
            merge_sectors_reg <= step_write ? ~covered : SECT_ONE;
        end
    end

    assign merge_busy = merge_valid_reg;
    assign merge_req_valid = merge_valid_reg && !rst;
    assign merge_req_slot = merge_slot_reg;
    assign merge_req_copy = merge_copy_reg;
    assign merge_req_source = merge_source_reg;
    assign merge_req_sectors = merge_sectors_reg;

    // Release the unit's own host-read slot when its data is not sent from it
    reg crel_valid_reg;
    reg [SLOT_W-1:0] crel_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            crel_valid_reg <= 1'b0;
        end else begin
            crel_valid_reg <= step_crel;
        end
        crel_slot_reg <= step_slot;
    end

    assign crel_valid = crel_valid_reg && !rst;
    assign crel_slot = crel_slot_reg;

    // Decide positions: map answers first, pads of dropped units in free cycles
    reg pad_valid_reg;
    reg [SLOT_W-1:0] pad_slot_reg;
    reg hp_pos_valid_reg;
    reg [SLOT_W-1:0] hp_pos_slot_reg;
    reg hp_pos_pad_reg;
    reg [SEQ_W-1:0] hp_pos_seq_reg;

    wire pad_send = pad_valid_reg && !pos_valid;

    always @(posedge clk) begin
        if (rst) begin
            pad_valid_reg    <= 1'b0;
            hp_pos_valid_reg <= 1'b0;
        end else begin
            if (step_pad) begin
                pad_valid_reg <= 1'b1;
            end else if (pad_send) begin
                pad_valid_reg <= 1'b0;
            end
            hp_pos_valid_reg <= pos_valid || pad_send;
        end
        if (step_pad) begin
            pad_slot_reg <= step_slot;
        end
        hp_pos_slot_reg <= pos_valid ? pos_slot : pad_slot_reg;
        hp_pos_pad_reg  <= !(pos_valid && pos_exchanged) || map_fatal;
        hp_pos_seq_reg  <= (pos_valid && pos_exchanged && !map_fatal) ? pos_seq : {SEQ_W{1'b0}};
    end

    assign pad_busy = pad_valid_reg;
    assign hp_pos_valid = hp_pos_valid_reg && !rst;
    assign hp_pos_slot = hp_pos_slot_reg;
    assign hp_pos_pad = hp_pos_pad_reg;
    assign hp_pos_seq = hp_pos_seq_reg;

    // Log lost host data and failed merges
    reg evt_valid_reg;
    reg [`RNV_FTL_EVT_W-1:0] evt_type_reg;
    reg [EVT_VALUE_W-1:0] evt_value_reg;

    always @(posedge clk) begin
        if (rst) begin
            evt_valid_reg <= 1'b0;
        end else begin
            evt_valid_reg <= step_evt_uncorr || step_evt_erased || step_evt_merge;
        end
        evt_type_reg  <= step_evt_uncorr ? `RNV_FTL_EVT_HOST_UNCORR :
                         (step_evt_erased ? `RNV_FTL_EVT_ERASED_READ : `RNV_FTL_EVT_MERGE_FAIL);
        evt_value_reg <= step_evt_merge ? {{(EVT_VALUE_W - LPN_W) {1'b0}}, lpn} :
                                          {{(EVT_VALUE_W - PPN_W) {1'b0}}, step_old};
    end

    assign evt_valid = evt_valid_reg && !rst;
    assign evt_type = evt_type_reg;
    assign evt_value = evt_value_reg;

    // Count units read and written
    reg cnt_read_reg;
    reg cnt_write_reg;

    always @(posedge clk) begin
        if (rst) begin
            cnt_read_reg  <= 1'b0;
            cnt_write_reg <= 1'b0;
        end else begin
            cnt_read_reg  <= step_count_read;
            cnt_write_reg <= pos_valid && pos_exchanged && !map_fatal;
        end
    end

    assign cnt_host_read = cnt_read_reg && !rst;
    assign cnt_host_write = cnt_write_reg && !rst;

endmodule
