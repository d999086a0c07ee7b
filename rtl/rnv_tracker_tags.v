// Tag pool and reservation credits
`include "rnv_defs.vh"

module rnv_tracker_tags #(
    parameter PLACES      = 16,
    parameter PLACE_CNT_W = 5
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       ctl_clear,
    input  wire                       rsv_valid,
    input  wire [                2:0] rsv_count,
    input  wire                       unrsv_valid,
    input  wire [                2:0] unrsv_count,
    output wire [                2:0] rsv_avail,
    output wire [                2:0] rsv_avail_io,
    input  wire                       media_waiting,
    input  wire                       alloc_valid,
    output wire [     `RNV_TAG_W-1:0] alloc_tag,
    input  wire                       drop_valid,
    input  wire [     `RNV_TAG_W-1:0] drop_tag,
    input  wire                       place_free,
    input  wire                       free_valid,
    input  wire [     `RNV_TAG_W-1:0] free_tag,
    input  wire                       wr_err_valid,
    input  wire [     `RNV_TAG_W-1:0] wr_err_tag,
    input  wire                       h2m_err_valid,
    input  wire [     `RNV_TAG_W-1:0] h2m_err_tag,
    input  wire                       ftl_err_valid,
    input  wire [     `RNV_TAG_W-1:0] ftl_err_tag,
    output wire [  `RNV_NUM_TAGS-1:0] err_vec,
    output wire [`RNV_BUSY_CNT_W-1:0] busy_count
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam CNT_W = `RNV_BUSY_CNT_W;
    localparam RSV_MAX = 4;
    localparam ADMIN_RESERVE = 4;

    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};
    localparam [CNT_W-1:0] TAG_CREDITS = NUM_TAGS;
    localparam [PLACE_CNT_W-1:0] PLACE_FULL = PLACES;
    localparam [2:0] RSV_LIMIT = RSV_MAX;
    localparam [CNT_W-1:0] IO_FLOOR = ADMIN_RESERVE;
    localparam [CNT_W-1:0] IO_FULL = ADMIN_RESERVE + RSV_MAX;

    reg [NUM_TAGS-1:0] busy_reg;
    reg [NUM_TAGS-1:0] err_reg;
    reg [TAG_W-1:0] next_free_reg;
    reg next_free_valid_reg;
    reg [CNT_W-1:0] busy_count_reg;
    reg [CNT_W-1:0] tag_credit_reg;
    reg [PLACE_CNT_W-1:0] place_credit_reg;
    reg live_reg;

    wire free_found;
    wire [TAG_W-1:0] free_index;

    // Take a tag only when the precomputed pick is current
    wire alloc_take = alloc_valid && next_free_valid_reg;

    // Decode the tags touched this cycle
    wire [NUM_TAGS-1:0] alloc_onehot = alloc_take ? (TAG_ONE << next_free_reg) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] drop_onehot = drop_valid ? (TAG_ONE << drop_tag) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] free_onehot = free_valid ? (TAG_ONE << free_tag) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] err_onehot   = (wr_err_valid ? (TAG_ONE << wr_err_tag) : {NUM_TAGS{1'b0}})
                                     | (h2m_err_valid ? (TAG_ONE << h2m_err_tag) : {NUM_TAGS{1'b0}})
                                     | (ftl_err_valid ? (TAG_ONE << ftl_err_tag) : {NUM_TAGS{1'b0}});

    // Count credit changes
    wire [CNT_W-1:0] rsv_taken = rsv_valid ? {{(CNT_W - 3) {1'b0}}, rsv_count} : {CNT_W{1'b0}};
    wire [CNT_W-1:0] rsv_returned = unrsv_valid ? {{(CNT_W - 3) {1'b0}}, unrsv_count} : {CNT_W{1'b0}};
    wire [CNT_W-1:0] tags_freed   = {{(CNT_W - 1) {1'b0}}, drop_valid}
                                  + {{(CNT_W - 1) {1'b0}}, free_valid};
    wire [PLACE_CNT_W-1:0] places_freed = {{(PLACE_CNT_W - 1) {1'b0}}, drop_valid}
                                        + {{(PLACE_CNT_W - 1) {1'b0}}, place_free};

    wire [2:0] tag_limit   = (tag_credit_reg >= {{(CNT_W - 3) {1'b0}}, RSV_LIMIT})
                           ? RSV_LIMIT : tag_credit_reg[2:0];
    wire [2:0] place_limit = (place_credit_reg >= {{(PLACE_CNT_W - 3) {1'b0}}, RSV_LIMIT})
                           ? RSV_LIMIT : place_credit_reg[2:0];

    // Keep tags back for the admin SQ while media commands wait
    wire [2:0] io_credit = tag_credit_reg[2:0] - IO_FLOOR[2:0];
    wire [2:0] io_tag_limit = (tag_credit_reg >= IO_FULL) ? RSV_LIMIT
                            : ((tag_credit_reg > IO_FLOOR) ? io_credit : 3'd0);
    wire [2:0] io_limit = media_waiting ? io_tag_limit : tag_limit;

    assign rsv_avail    = !live_reg ? 3'd0 : ((tag_limit < place_limit) ? tag_limit : place_limit);
    assign rsv_avail_io = !live_reg ? 3'd0 : ((io_limit < place_limit) ? io_limit : place_limit);
    assign alloc_tag    = next_free_reg;
    assign err_vec      = err_reg;
    assign busy_count   = busy_count_reg;

    // Find the lowest free tag
    rnv_find #(
        .N    (NUM_TAGS),
        .IDX_W(TAG_W)
    ) u_free_find (
        .bits (~busy_reg),
        .found(free_found),
        .index(free_index)
    );

    // Track busy tags and their count
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            busy_reg            <= {NUM_TAGS{1'b0}};
            busy_count_reg      <= {CNT_W{1'b0}};
            next_free_reg       <= {TAG_W{1'b0}};
            next_free_valid_reg <= 1'b0;
        end else begin
            busy_reg            <= (busy_reg & ~drop_onehot & ~free_onehot) | alloc_onehot;
            busy_count_reg      <= busy_count_reg + {{(CNT_W - 1) {1'b0}}, alloc_take} - tags_freed;
            next_free_reg       <= free_index;
            // The pick made in an allocation cycle still names the tag just taken, so it
            // is held invalid for one cycle. Entries arrive at most every two cycles.
            next_free_valid_reg <= free_found && !alloc_valid;
        end
    end

    // Mark errors, clear them for a new command
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            err_reg <= {NUM_TAGS{1'b0}};
        end else begin
            err_reg <= (err_reg | err_onehot) & ~alloc_onehot;
        end
    end

    // Keep reservation credits
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            tag_credit_reg   <= TAG_CREDITS;
            place_credit_reg <= PLACE_FULL;
        end else begin
            tag_credit_reg <= tag_credit_reg + rsv_returned + tags_freed - rsv_taken;
            place_credit_reg <= place_credit_reg + rsv_returned[PLACE_CNT_W-1:0]
                              + places_freed - rsv_taken[PLACE_CNT_W-1:0];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            live_reg <= 1'b0;
        end else begin
            live_reg <= 1'b1;
        end
    end

endmodule
