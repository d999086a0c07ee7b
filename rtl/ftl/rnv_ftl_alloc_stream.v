// FTL write stream position
`include "rnv_ftl_defs.vh"

module rnv_ftl_alloc_stream #(
    parameter HAS_ROOM = 0
) (
    input wire clk,
    input wire rst,

    input wire                       cfg_enable,
    input wire [`RNV_FTL_PAGE_W-1:0] cfg_last_page,
    input wire [`RNV_FTL_IDLE_W-1:0] cfg_idle_time,

    // Superblock granted to this stream
    input wire                         open_valid,
    input wire [    `RNV_FTL_SB_W-1:0] open_sb,
    input wire [`RNV_FTL_NUM_DIES-1:0] open_dies,

    // Position taken, or the rest of the page padded
    input wire grant,
    input wire pad,
    input wire close_done,

    output wire                               sb_valid,
    output wire                               opening,
    output wire [         `RNV_FTL_PPN_W-1:0] ppn,
    output wire                               page_first,
    output wire                               page_last,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] page_rest,
    output wire                               exhaust_block,
    output wire                               idle_expired,
    output wire                               pause_quiet,
    output wire                               closing_valid,
    output wire [          `RNV_FTL_SB_W-1:0] closing_sb,
    output wire [         `RNV_FTL_VPC_W-1:0] room
);

    localparam SB_W = `RNV_FTL_SB_W;
    localparam PAGE_W = `RNV_FTL_PAGE_W;
    localparam DIE_W = `RNV_FTL_DIE_W;
    localparam NUM_DIES = `RNV_FTL_NUM_DIES;
    localparam UNIT_W = `RNV_FTL_UNIT_W;
    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam VPC_W = `RNV_FTL_VPC_W;
    localparam IDLE_W = `RNV_FTL_IDLE_W;
    localparam TIMER_W = IDLE_W + 8;
    localparam [UNIT_W-1:0] LAST_UNIT = {UNIT_W{1'b1}};
    localparam PAUSE_WAIT_LOG = 12;

    reg sb_valid_reg;
    reg [1:0] open_stage_reg;
    reg [SB_W-1:0] sb_reg;
    reg [NUM_DIES-1:0] dies_reg;
    reg [PAGE_W-1:0] page_reg;
    reg [DIE_W-1:0] die_reg;
    reg [UNIT_W-1:0] unit_reg;
    reg closing_valid_reg;
    reg [SB_W-1:0] closing_sb_reg;
    reg [TIMER_W-1:0] timer_reg;

    // Next good die, wrapping to the next page
    wire [DIE_W-1:0] next_die;
    wire [DIE_W-1:0] first_die;

    // A granted superblock always has a good die
    /* verilator lint_off UNUSEDSIGNAL */
    wire next_found;
    wire first_found;
    /* verilator lint_on UNUSEDSIGNAL */

    rnv_rr_find #(
        .N    (NUM_DIES),
        .IDX_W(DIE_W)
    ) u_next (
        .bits (dies_reg),
        .last (die_reg),
        .found(next_found),
        .index(next_die)
    );

    rnv_find #(
        .N    (NUM_DIES),
        .IDX_W(DIE_W)
    ) u_first (
        .bits (open_dies),
        .found(first_found),
        .index(first_die)
    );

    wire wrap = !(next_die > die_reg);
    wire last_page_of_sb = wrap && (page_reg == cfg_last_page);
    wire page_end = (grant && (unit_reg == LAST_UNIT)) || pad;
    wire exhaust = page_end && last_page_of_sb;

    assign sb_valid = sb_valid_reg;
    assign opening = (open_stage_reg != 2'd0);
    assign ppn = {sb_reg, page_reg, die_reg, unit_reg};
    assign page_first = (unit_reg == {UNIT_W{1'b0}});
    assign page_last = (unit_reg == LAST_UNIT);
    assign page_rest = {UNITS{1'b1}} << unit_reg;
    assign exhaust_block = last_page_of_sb && closing_valid_reg;
    assign closing_valid = closing_valid_reg;
    assign closing_sb = closing_sb_reg;

    // Walk units, dies and pages of the open superblock
    always @(posedge clk) begin
        if (rst) begin
            sb_valid_reg <= 1'b0;
            open_stage_reg <= 2'd0;
            closing_valid_reg <= 1'b0;
            unit_reg <= {UNIT_W{1'b0}};
        end else begin
            open_stage_reg <= {open_stage_reg[0], open_valid};
            if (open_stage_reg[1]) begin
                sb_valid_reg <= 1'b1;
            end else if (exhaust) begin
                sb_valid_reg <= 1'b0;
            end

            if (exhaust) begin
                closing_valid_reg <= 1'b1;
            end else if (close_done) begin
                closing_valid_reg <= 1'b0;
            end

            if (open_valid || page_end) begin
                unit_reg <= {UNIT_W{1'b0}};
            end else if (grant) begin
                unit_reg <= unit_reg + 1'b1;
            end
        end

        if (open_valid) begin
            sb_reg   <= open_sb;
            dies_reg <= open_dies;
            page_reg <= {PAGE_W{1'b0}};
            die_reg  <= first_die;
        end else if (page_end && !last_page_of_sb) begin
            die_reg <= next_die;
            if (wrap) begin
                page_reg <= page_reg + 1'b1;
            end
        end

        if (exhaust) begin
            closing_sb_reg <= sb_reg;
        end
    end

    // Time an open page that gets no new position
    wire filling = sb_valid_reg && !page_first;
    wire timer_full = &timer_reg;

    always @(posedge clk) begin
        if (rst || grant || !filling) begin
            timer_reg <= {TIMER_W{1'b0}};
        end else if (cfg_enable && !timer_full) begin
            timer_reg <= timer_reg + 1'b1;
        end
    end

    assign idle_expired = filling && (cfg_idle_time != {IDLE_W{1'b0}})
                       && (timer_reg[TIMER_W-1:8] >= cfg_idle_time);

    // Pad for a pause only after 4,096 quiet cycles, because the units of a running
    // victim or flush-all arrive with gaps, and padding each gap would waste a page a unit
    assign pause_quiet = filling && (timer_reg[TIMER_W-1:PAUSE_WAIT_LOG] != {(TIMER_W - PAUSE_WAIT_LOG) {1'b0}});

    // Count the positions left in the superblock
    generate
        if (HAS_ROOM != 0) begin : g_room
            reg [DIE_W:0] good_dies_reg;
            reg [VPC_W-1:0] room_reg;
            integer d;
            reg [DIE_W:0] good_dies;

            always @(*) begin
                good_dies = {(DIE_W + 1) {1'b0}};
                for (d = 0; d < NUM_DIES; d = d + 1) begin
                    good_dies = good_dies + {{DIE_W{1'b0}}, open_dies[d]};
                end
            end

            wire [PAGE_W:0] pages = {1'b0, cfg_last_page} + 1'b1;
            wire [VPC_W-UNIT_W-1:0] sb_pages = {{(VPC_W - UNIT_W - PAGE_W - 1) {1'b0}}, pages}
                                             * {{(VPC_W - UNIT_W - DIE_W - 1) {1'b0}}, good_dies_reg};
            wire [VPC_W-1:0] sb_units = {sb_pages, {UNIT_W{1'b0}}};
            wire [UNIT_W:0] left_on_page = {1'b0, ~unit_reg} + 1'b1;

            always @(posedge clk) begin
                if (open_valid) begin
                    good_dies_reg <= good_dies;
                end
                if (rst) begin
                    room_reg <= {VPC_W{1'b0}};
                end else if (open_stage_reg[0]) begin
                    room_reg <= sb_units;
                end else if (pad) begin
                    room_reg <= room_reg - {{(VPC_W - UNIT_W - 1) {1'b0}}, left_on_page};
                end else if (grant) begin
                    room_reg <= room_reg - 1'b1;
                end
            end

            assign room = room_reg;
        end else begin : g_no_room
            assign room = {VPC_W{1'b0}};
        end
    endgenerate

endmodule
