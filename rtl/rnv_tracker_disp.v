// Dispatch queue and firmware mailbox
`include "rnv_defs.vh"

module rnv_tracker_disp #(
    parameter DEPTH_LOG = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     ctl_clear,
    input  wire                     ctl_stop,
    input  wire                     fetch_fatal,
    input  wire                     push_valid,
    input  wire [   `RNV_TAG_W-1:0] push_tag,
    input  wire                     push_media,
    input  wire [ `RNV_CLASS_W-1:0] push_class,
    input  wire                     push_write,
    input  wire                     cons_done_valid,
    input  wire [              2:0] cons_done_count,
    output wire                     place_free,
    output wire                     media_valid,
    output wire [   `RNV_TAG_W-1:0] media_tag,
    output wire [ `RNV_CLASS_W-1:0] media_class,
    output wire                     media_write,
    output wire                     mbx_set_valid,
    output wire                     mbx_clear_valid,
    input  wire [`RNV_NUM_TAGS-1:0] mbx_pend,
    output wire                     mbx_rd_req,
    output wire [   `RNV_TAG_W-1:0] mbx_rd_tag,
    input  wire                     mbx_rd_grant,
    input  wire [   `RNV_QID_W-1:0] mbx_rd_sqid,
    output wire                     mbx_valid,
    output wire [   `RNV_TAG_W-1:0] mbx_tag,
    output wire [   `RNV_QID_W-1:0] mbx_sqid,
    input  wire                     mbx_pop
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam QID_W = `RNV_QID_W;
    localparam CLASS_W = `RNV_CLASS_W;
    localparam ENTRY_W = 1 + CLASS_W + TAG_W;
    localparam REL_W = DEPTH_LOG + 1;

    // Queue entries carry the class of a media command, or this value for the mailbox
    localparam [CLASS_W-1:0] KIND_MAILBOX = {CLASS_W{1'b1}};

    // Mailbox states
    localparam [1:0] MBX_IDLE = 2'd0;
    localparam [1:0] MBX_LOOKUP = 2'd1;
    localparam [1:0] MBX_READ = 2'd2;
    localparam [1:0] MBX_SHOW = 2'd3;

    reg [REL_W-1:0] release_count_reg;
    reg [1:0] mbx_state_reg;
    reg mbx_valid_reg;
    reg [TAG_W-1:0] mbx_tag_reg;
    reg [TAG_W-1:0] mbx_last_reg;
    reg [QID_W-1:0] mbx_sqid_reg;

    wire queue_in_ready;
    wire queue_out_valid;
    wire [ENTRY_W-1:0] queue_out_data;
    // The fill level is read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DEPTH_LOG:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    wire pend_any;
    wire [TAG_W-1:0] mbx_pick;

    wire [CLASS_W-1:0] push_kind = push_media ? push_class : KIND_MAILBOX;

    // Split the queue head
    wire head_write = queue_out_data[ENTRY_W-1];
    wire [CLASS_W-1:0] head_class = queue_out_data[ENTRY_W-2-:CLASS_W];
    wire head_media = (head_class != KIND_MAILBOX);
    wire [TAG_W-1:0] head_tag = queue_out_data[TAG_W-1:0];

    // Release the head once consumed, never while stopped, and never hold it
    // A failed fetch read leaves entries that no consume covers, and a later consume would
    // release them in place of its own, so the queue stops at the first fetch error.
    reg fatal_stop_reg;
    wire head_pop = queue_out_valid && (release_count_reg != {REL_W{1'b0}}) && !ctl_stop &&
                    !fatal_stop_reg;
    wire head_to_mbx = head_pop && !head_media;

    wire [REL_W-1:0] release_add = cons_done_valid
                                 ? {{(REL_W - 3) {1'b0}}, cons_done_count} : {REL_W{1'b0}};

    assign place_free      = head_pop;
    assign media_valid     = head_pop && head_media;
    assign media_tag       = head_tag;
    assign media_class     = head_class;
    assign media_write     = head_write;
    assign mbx_set_valid   = head_to_mbx;
    assign mbx_clear_valid = (mbx_state_reg == MBX_LOOKUP);
    assign mbx_rd_req      = (mbx_state_reg == MBX_LOOKUP);
    assign mbx_rd_tag      = mbx_tag_reg;
    assign mbx_valid       = mbx_valid_reg;
    assign mbx_tag         = mbx_tag_reg;
    assign mbx_sqid        = mbx_sqid_reg;

    // Hold entries in fetch order
    rnv_fifo #(
        .WIDTH    (ENTRY_W),
        .DEPTH_LOG(DEPTH_LOG)
    ) u_queue (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (push_valid && queue_in_ready),
        .in_ready (queue_in_ready),
        .in_data  ({push_write, push_kind, push_tag}),
        .out_valid(queue_out_valid),
        .out_ready(head_pop),
        .out_data (queue_out_data),
        .count    (queue_count)
    );

    // Stop at a fetch error until the controller reset clears it
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            fatal_stop_reg <= 1'b0;
        end else if (fetch_fatal) begin
            fatal_stop_reg <= 1'b1;
        end
    end

    // Count entries covered by a consume
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            release_count_reg <= {REL_W{1'b0}};
        end else begin
            release_count_reg <= release_count_reg + release_add - {{(REL_W - 1) {1'b0}}, head_pop};
        end
    end

    // Pick the next pending tag round robin
    rnv_rr_find #(
        .N    (NUM_TAGS),
        .IDX_W(TAG_W)
    ) u_pend_find (
        .bits (mbx_pend),
        .last (mbx_last_reg),
        .found(pend_any),
        .index(mbx_pick)
    );

    // Look up the SQID and hold the mailbox until popped
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            mbx_state_reg <= MBX_IDLE;
            mbx_valid_reg <= 1'b0;
            mbx_tag_reg   <= {TAG_W{1'b0}};
            mbx_last_reg  <= {TAG_W{1'b1}};
        end else begin
            case (mbx_state_reg)
                MBX_IDLE: begin
                    if (pend_any) begin
                        mbx_tag_reg   <= mbx_pick;
                        mbx_last_reg  <= mbx_pick;
                        mbx_state_reg <= MBX_LOOKUP;
                    end
                end
                MBX_LOOKUP: begin
                    if (mbx_rd_grant) begin
                        mbx_state_reg <= MBX_READ;
                    end
                end
                MBX_READ: begin
                    mbx_valid_reg <= 1'b1;
                    mbx_state_reg <= MBX_SHOW;
                end
                default: begin
                    if (mbx_pop) begin
                        mbx_valid_reg <= 1'b0;
                        mbx_state_reg <= MBX_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (mbx_state_reg == MBX_READ) begin
            mbx_sqid_reg <= mbx_rd_sqid;
        end
    end

endmodule
