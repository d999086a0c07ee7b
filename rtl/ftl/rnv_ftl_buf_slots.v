// FTL buffer slot pool
`include "rnv_ftl_defs.vh"

module rnv_ftl_buf_slots (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         gsl_req_valid,
    output wire                         gsl_req_ready,
    input  wire [`RNV_FTL_CLASS_W-1:0]  gsl_req_class,
    output wire                         gsl_rsp_valid,
    output wire [ `RNV_FTL_SLOT_W-1:0]  gsl_rsp_slot,
    input  wire                         msl_req_valid,
    output wire                         msl_req_ready,
    output wire                         msl_rsp_valid,
    output wire [ `RNV_FTL_SLOT_W-1:0]  msl_rsp_slot,
    input  wire                         grel_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  grel_slot,
    input  wire                         mrel_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  mrel_slot,
    input  wire                         arel_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  arel_slot,
    input  wire                         pin_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  pin_slot,
    output wire                         credit_avail,
    input  wire                         credit_take,
    input  wire                         credit_drop,
    output wire                         hsl_valid,
    output wire [ `RNV_FTL_SLOT_W-1:0]  hsl_slot,
    input  wire                         hsl_take,
    input  wire                         rsl_req_valid,
    output wire                         rsl_req_ready,
    output wire                         rsl_rsp_valid,
    output wire [ `RNV_FTL_SLOT_W-1:0]  rsl_rsp_slot,
    input  wire                         crel_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  crel_slot,
    input  wire                         hrel_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  hrel_slot,
    input  wire                         unpin_valid,
    input  wire [ `RNV_FTL_SLOT_W-1:0]  unpin_slot
);

    localparam NUM_SLOTS = `RNV_FTL_NUM_SLOTS;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam CLASS_W = `RNV_FTL_CLASS_W;
    localparam CNT_W = SLOT_W + 1;
    localparam PIN_W = 4;
    localparam [SLOT_W:0] TOTAL = NUM_SLOTS;
    localparam [CNT_W-1:0] RSV_HWRITE = `RNV_FTL_RSV_HWRITE;
    localparam [CNT_W-1:0] RSV_HREAD = `RNV_FTL_RSV_HREAD;
    localparam [CNT_W-1:0] RSV_GC = `RNV_FTL_RSV_GC;
    localparam [CNT_W-1:0] RSV_RAW = `RNV_FTL_RSV_RAW;
    localparam [CNT_W-1:0] MAX_RESERVED = 8;

    // Allocation requesters, one winner a cycle
    localparam [2:0] REQ_ARM = 3'd0;
    localparam [2:0] REQ_OFFER = 3'd1;
    localparam [2:0] REQ_GSL = 3'd2;
    localparam [2:0] REQ_MSL = 3'd3;
    localparam [2:0] REQ_RSL = 3'd4;
    localparam NUM_REQ = 5;

    localparam [NUM_SLOTS-1:0] SLOT_ONE = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1};
    localparam [PIN_W-1:0] PIN_ONE = {{(PIN_W - 1) {1'b0}}, 1'b1};
    localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

    reg                   live_reg;
    reg [  NUM_SLOTS-1:0] busy_reg;
    reg [  NUM_SLOTS-1:0] released_reg;
    reg [    CLASS_W-1:0] class_reg     [0:NUM_SLOTS-1];
    reg [      PIN_W-1:0] pins_reg      [0:NUM_SLOTS-1];
    reg [      CNT_W-1:0] used_reg      [0:3];
    reg [      CNT_W-1:0] reserved_reg;
    reg                   armed_reg;
    reg                   offer_valid_reg;
    reg [     SLOT_W-1:0] offer_slot_reg;
    reg                   gsl_rsp_valid_reg;
    reg                   msl_rsp_valid_reg;
    reg                   rsl_rsp_valid_reg;
    reg [     SLOT_W-1:0] rsp_slot_reg;

    wire open = live_reg && !rst;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Count each class, host-write reservations included
    wire [CNT_W-1:0] count_hwrite = used_reg[0] + reserved_reg + {{(CNT_W - 1) {1'b0}}, armed_reg};
    wire [CNT_W-1:0] count_hread = used_reg[1];
    wire [CNT_W-1:0] count_gc = used_reg[2];
    wire [CNT_W-1:0] count_raw = used_reg[3];
    wire [CNT_W-1:0] room = TOTAL - count_hwrite - count_hread - count_gc - count_raw;

    wire [CNT_W-1:0] unused_hwrite = (count_hwrite < RSV_HWRITE) ? RSV_HWRITE - count_hwrite : {CNT_W{1'b0}};
    wire [CNT_W-1:0] unused_hread = (count_hread < RSV_HREAD) ? RSV_HREAD - count_hread : {CNT_W{1'b0}};
    wire [CNT_W-1:0] unused_gc = (count_gc < RSV_GC) ? RSV_GC - count_gc : {CNT_W{1'b0}};
    wire [CNT_W-1:0] unused_raw = (count_raw < RSV_RAW) ? RSV_RAW - count_raw : {CNT_W{1'b0}};
    wire [CNT_W-1:0] unused_all = unused_hwrite + unused_hread + unused_gc + unused_raw;

    // A class may allocate inside its own reserve or above the others' unused reserves
    wire fit_hwrite = (count_hwrite < RSV_HWRITE) || (room > unused_all - unused_hwrite);
    wire fit_hread = (count_hread < RSV_HREAD) || (room > unused_all - unused_hread);
    wire fit_gc = (count_gc < RSV_GC) || (room > unused_all - unused_gc);
    wire fit_raw = (count_raw < RSV_RAW) || (room > unused_all - unused_raw);
    wire gsl_raw = (gsl_req_class == `RNV_FTL_CLASS_RAW);
    wire fit_gsl = gsl_raw ? fit_raw : fit_gc;

    // Find the lowest free slot
    wire free_found;
    wire [SLOT_W-1:0] free_slot;

    rnv_find #(
        .N    (NUM_SLOTS),
        .IDX_W(SLOT_W)
    ) u_free_find (
        .bits (~busy_reg),
        .found(free_found),
        .index(free_slot)
    );

    // Pick one allocation a cycle
    wire [NUM_REQ-1:0] alloc_req;
    wire [NUM_REQ-1:0] alloc_grant;
    wire [2:0] alloc_index;
    wire alloc_any;

    // Keep at most 8 host-write slots reserved ahead of their packets. Credits that the
    // host interface holds for Writes it has not fetched would otherwise fill the shared
    // slots and leave Reads their reserve of 4.
    wire reserve_room = reserved_reg < MAX_RESERVED;

    assign alloc_req[REQ_ARM] = open && !armed_reg && fit_hwrite && reserve_room;
    assign alloc_req[REQ_OFFER] = open && !offer_valid_reg && (reserved_reg != 0) && !credit_drop && free_found;
    assign alloc_req[REQ_GSL] = open && gsl_req_valid && fit_gsl && free_found;
    assign alloc_req[REQ_MSL] = open && msl_req_valid && fit_gc && free_found;
    assign alloc_req[REQ_RSL] = open && rsl_req_valid && fit_hread && free_found;

    rnv_rr_arb #(
        .N    (NUM_REQ),
        .IDX_W(3)
    ) u_alloc_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (alloc_req),
        .advance    (1'b1),
        .grant      (alloc_grant),
        .grant_idx  (alloc_index),
        .grant_valid(alloc_any)
    );

    assign gsl_req_ready = alloc_grant[REQ_GSL];
    assign msl_req_ready = alloc_grant[REQ_MSL];
    assign rsl_req_ready = alloc_grant[REQ_RSL];

    wire take_slot = alloc_any && (alloc_index != REQ_ARM);
    wire [CLASS_W-1:0] take_class = alloc_grant[REQ_RSL] ? `RNV_FTL_CLASS_HREAD :
                                    alloc_grant[REQ_MSL] ? `RNV_FTL_CLASS_GC :
                                    alloc_grant[REQ_GSL] ? (gsl_raw ? `RNV_FTL_CLASS_RAW : `RNV_FTL_CLASS_GC) :
                                    `RNV_FTL_CLASS_HWRITE;

    // Free one released, unpinned slot a cycle
    wire [NUM_SLOTS-1:0] done_bits;
    wire done_found;
    wire [SLOT_W-1:0] done_slot;

    genvar s;
    generate
        for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_done
            assign done_bits[s] = busy_reg[s] && released_reg[s] && (pins_reg[s] == {PIN_W{1'b0}});
        end
    endgenerate

    rnv_find #(
        .N    (NUM_SLOTS),
        .IDX_W(SLOT_W)
    ) u_done_find (
        .bits (done_bits),
        .found(done_found),
        .index(done_slot)
    );

    wire [CLASS_W-1:0] done_class = class_reg[done_slot];

    // A sunk packet returns a reservation; when every one has become the offered slot, the
    // offer is withdrawn and its slot released instead.
    wire drop_bare = credit_drop && (reserved_reg != {CNT_W{1'b0}});
    wire drop_offer = credit_drop && (reserved_reg == {CNT_W{1'b0}}) && offer_valid_reg;

    // Decode releases and pins
    wire [NUM_SLOTS-1:0] release_bits = ({NUM_SLOTS{drop_offer}} & (SLOT_ONE << offer_slot_reg)) |
                                        ({NUM_SLOTS{crel_valid}} & (SLOT_ONE << crel_slot)) |
                                        ({NUM_SLOTS{hrel_valid}} & (SLOT_ONE << hrel_slot)) |
                                        ({NUM_SLOTS{grel_valid}} & (SLOT_ONE << grel_slot)) |
                                        ({NUM_SLOTS{mrel_valid}} & (SLOT_ONE << mrel_slot)) |
                                        ({NUM_SLOTS{arel_valid}} & (SLOT_ONE << arel_slot));
    wire [NUM_SLOTS-1:0] pin_bits = {NUM_SLOTS{pin_valid}} & (SLOT_ONE << pin_slot);
    wire [NUM_SLOTS-1:0] unpin_bits = {NUM_SLOTS{unpin_valid}} & (SLOT_ONE << unpin_slot);
    wire [NUM_SLOTS-1:0] take_bits = {NUM_SLOTS{take_slot}} & (SLOT_ONE << free_slot);
    wire [NUM_SLOTS-1:0] free_bits = {NUM_SLOTS{done_found}} & (SLOT_ONE << done_slot);

    // Keep each slot's state
    integer i;
    always @(posedge clk) begin
        if (rst) begin
            busy_reg     <= {NUM_SLOTS{1'b0}};
            released_reg <= {NUM_SLOTS{1'b0}};
            for (i = 0; i < NUM_SLOTS; i = i + 1) begin
                pins_reg[i]  <= {PIN_W{1'b0}};
                class_reg[i] <= {CLASS_W{1'b0}};
            end
        end else begin
            busy_reg     <= (busy_reg | take_bits) & ~free_bits;
            released_reg <= (released_reg | release_bits) & ~free_bits & ~take_bits;
            for (i = 0; i < NUM_SLOTS; i = i + 1) begin
                if (take_bits[i]) begin
                    class_reg[i] <= take_class;
                end
                if (pin_bits[i] && !unpin_bits[i]) begin
                    pins_reg[i] <= pins_reg[i] + PIN_ONE;
                end else if (unpin_bits[i] && !pin_bits[i]) begin
                    pins_reg[i] <= pins_reg[i] - PIN_ONE;
                end
            end
        end
    end

    // Count slots of each class
    always @(posedge clk) begin
        if (rst) begin
            for (i = 0; i < 4; i = i + 1) begin
                used_reg[i] <= {CNT_W{1'b0}};
            end
        end else begin
            for (i = 0; i < 4; i = i + 1) begin
                used_reg[i] <= used_reg[i] +
                               ((take_slot && take_class == i[CLASS_W-1:0]) ? CNT_ONE : {CNT_W{1'b0}}) -
                               ((done_found && done_class == i[CLASS_W-1:0]) ? CNT_ONE : {CNT_W{1'b0}});
            end
        end
    end

    // Hold one credit armed, and turn reservations into offered slots
    wire arm = alloc_grant[REQ_ARM];
    wire offer = alloc_grant[REQ_OFFER];
    wire take_credit = credit_take && armed_reg;
    wire take_offer = hsl_take && offer_valid_reg;


    always @(posedge clk) begin
        if (rst) begin
            armed_reg       <= 1'b0;
            reserved_reg    <= {CNT_W{1'b0}};
            offer_valid_reg <= 1'b0;
            offer_slot_reg  <= {SLOT_W{1'b0}};
        end else begin
            armed_reg    <= (armed_reg && !take_credit) || arm;
            reserved_reg <= reserved_reg +
                            (take_credit ? CNT_ONE : {CNT_W{1'b0}}) -
                            (offer ? CNT_ONE : {CNT_W{1'b0}}) -
                            (drop_bare ? CNT_ONE : {CNT_W{1'b0}});
            if (offer) begin
                offer_valid_reg <= 1'b1;
                offer_slot_reg  <= free_slot;
            end else if (take_offer || drop_offer) begin
                offer_valid_reg <= 1'b0;
            end
        end
    end

    assign credit_avail = armed_reg && !rst;
    assign hsl_valid = offer_valid_reg && !rst;
    assign hsl_slot = offer_slot_reg;

    // Answer slot requests the next cycle
    always @(posedge clk) begin
        if (rst) begin
            gsl_rsp_valid_reg <= 1'b0;
            msl_rsp_valid_reg <= 1'b0;
            rsl_rsp_valid_reg <= 1'b0;
            rsp_slot_reg      <= {SLOT_W{1'b0}};
        end else begin
            gsl_rsp_valid_reg <= alloc_grant[REQ_GSL];
            msl_rsp_valid_reg <= alloc_grant[REQ_MSL];
            rsl_rsp_valid_reg <= alloc_grant[REQ_RSL];
            if (take_slot) begin
                rsp_slot_reg <= free_slot;
            end
        end
    end

    assign gsl_rsp_valid = gsl_rsp_valid_reg && !rst;
    assign msl_rsp_valid = msl_rsp_valid_reg && !rst;
    assign rsl_rsp_valid = rsl_rsp_valid_reg && !rst;
    assign gsl_rsp_slot = rsp_slot_reg;
    assign msl_rsp_slot = rsp_slot_reg;
    assign rsl_rsp_slot = rsp_slot_reg;

endmodule
