// Completion request path
`include "rnv_defs.vh"

module rnv_tracker_creq #(
    parameter FENCE_DEPTH_LOG = 3
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     ctl_clear,
    input  wire                     done_valid,
    output wire                     done_ready,
    input  wire [   `RNV_TAG_W-1:0] done_tag,
    input  wire [`RNV_STATUS_W-1:0] done_status,
    input  wire [`RNV_WR_CNT_W-1:0] done_fence,
    input  wire [`RNV_WR_CNT_W-1:0] wr_ack_count,
    input  wire                     fwpost_valid,
    output wire                     fwpost_ready,
    input  wire [   `RNV_TAG_W-1:0] fwpost_tag,
    input  wire [`RNV_STATUS_W-1:0] fwpost_status,
    input  wire [             31:0] fwpost_dw0,
    input  wire                     fwpost_deferred,
    input  wire                     rej_valid,
    output wire                     rej_ready,
    input  wire [   `RNV_TAG_W-1:0] rej_tag,
    input  wire [`RNV_STATUS_W-1:0] rej_status,
    input  wire [`RNV_NUM_TAGS-1:0] err_vec,
    output wire                     rd_req,
    output wire [   `RNV_TAG_W-1:0] rd_tag,
    input  wire                     rd_grant,
    input  wire [   `RNV_QID_W-1:0] rd_sqid,
    input  wire [   `RNV_CID_W-1:0] rd_cid,
    output wire                     creq_valid,
    input  wire                     creq_ready,
    output wire [   `RNV_TAG_W-1:0] creq_tag,
    output wire [   `RNV_QID_W-1:0] creq_sqid,
    output wire [   `RNV_CID_W-1:0] creq_cid,
    output wire [`RNV_STATUS_W-1:0] creq_status,
    output wire [             31:0] creq_dw0,
    output wire                     creq_deferred,
    output wire                     creq_fw
);

    localparam TAG_W = `RNV_TAG_W;
    localparam QID_W = `RNV_QID_W;
    localparam CID_W = `RNV_CID_W;
    localparam STATUS_W = `RNV_STATUS_W;
    localparam CNT_W = `RNV_WR_CNT_W;
    localparam FENCE_W = TAG_W + STATUS_W + CNT_W;

    // Source order in the arbiter
    localparam SRC_DONE = 0;
    localparam SRC_FW = 1;
    localparam SRC_REJ = 2;

    reg                      fw_hold_valid_reg;
    reg  [        TAG_W-1:0] fw_hold_tag_reg;
    reg  [     STATUS_W-1:0] fw_hold_status_reg;
    reg  [             31:0] fw_hold_dw0_reg;
    reg                      fw_hold_deferred_reg;
    reg                      rej_hold_valid_reg;
    reg  [        TAG_W-1:0] rej_hold_tag_reg;
    reg  [     STATUS_W-1:0] rej_hold_status_reg;
    reg                      win_valid_reg;
    reg                      win_data_reg;
    reg  [        TAG_W-1:0] win_tag_reg;
    reg  [     STATUS_W-1:0] win_status_reg;
    reg  [             31:0] win_dw0_reg;
    reg                      win_deferred_reg;
    reg                      win_fw_reg;
    reg                      creq_valid_reg;
    reg  [        TAG_W-1:0] creq_tag_reg;
    reg  [        QID_W-1:0] creq_sqid_reg;
    reg  [        CID_W-1:0] creq_cid_reg;
    reg  [     STATUS_W-1:0] creq_status_reg;
    reg  [             31:0] creq_dw0_reg;
    reg                      creq_deferred_reg;
    reg                      creq_fw_reg;
    reg                      live_reg;

    wire                     fence_in_ready;
    wire                     fence_out_valid;
    wire [      FENCE_W-1:0] fence_out_data;
    wire [              2:0] source_grant;
    wire [              1:0] source_index;
    wire                     source_any;

    // The fill level is read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [FENCE_DEPTH_LOG:0] fence_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the fence head
    wire [        TAG_W-1:0] head_tag = fence_out_data[FENCE_W-1-:TAG_W];
    wire [     STATUS_W-1:0] head_status = fence_out_data[CNT_W+:STATUS_W];
    wire [        CNT_W-1:0] head_fence = fence_out_data[CNT_W-1:0];

    // Release the head once the acknowledged count reaches its fence
    wire [        CNT_W-1:0] fence_distance = wr_ack_count - head_fence;
    wire                     fence_released = fence_out_valid && !fence_distance[CNT_W-1];

    // Load a winner when the stage is empty or its data returns now
    wire                     win_open = !win_valid_reg || win_data_reg;
    wire                     win_load = win_open && source_any;

    wire                     done_take = win_load && source_grant[SRC_DONE];
    wire                     fw_take = win_load && source_grant[SRC_FW];
    wire                     rej_take = win_load && source_grant[SRC_REJ];

    // Read the tag table only when the output can take the data next cycle
    wire                     out_open = !creq_valid_reg || creq_ready;

    assign done_ready    = fence_in_ready;
    assign fwpost_ready  = live_reg && !fw_hold_valid_reg;
    assign rej_ready     = live_reg && !rej_hold_valid_reg;
    assign rd_req        = win_valid_reg && !win_data_reg && out_open;
    assign rd_tag        = win_tag_reg;
    assign creq_valid    = creq_valid_reg;
    assign creq_tag      = creq_tag_reg;
    assign creq_sqid     = creq_sqid_reg;
    assign creq_cid      = creq_cid_reg;
    assign creq_status   = creq_status_reg;
    assign creq_dw0      = creq_dw0_reg;
    assign creq_deferred = creq_deferred_reg;
    assign creq_fw       = creq_fw_reg;

    // Hold media dones in fence order
    rnv_fifo #(
        .WIDTH    (FENCE_W),
        .DEPTH_LOG(FENCE_DEPTH_LOG)
    ) u_fence (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (done_valid),
        .in_ready (fence_in_ready),
        .in_data  ({done_tag, done_status, done_fence}),
        .out_valid(fence_out_valid),
        .out_ready(done_take),
        .out_data (fence_out_data),
        .count    (fence_count)
    );

    // Hold one firmware post and one rejection
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            fw_hold_valid_reg  <= 1'b0;
            rej_hold_valid_reg <= 1'b0;
        end else begin
            if (fwpost_valid && fwpost_ready) begin
                fw_hold_valid_reg <= 1'b1;
            end else if (fw_take) begin
                fw_hold_valid_reg <= 1'b0;
            end
            if (rej_valid && rej_ready) begin
                rej_hold_valid_reg <= 1'b1;
            end else if (rej_take) begin
                rej_hold_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (fwpost_valid && fwpost_ready) begin
            fw_hold_tag_reg      <= fwpost_tag;
            fw_hold_status_reg   <= fwpost_status;
            fw_hold_dw0_reg      <= fwpost_dw0;
            fw_hold_deferred_reg <= fwpost_deferred;
        end
        if (rej_valid && rej_ready) begin
            rej_hold_tag_reg    <= rej_tag;
            rej_hold_status_reg <= rej_status;
        end
    end

    // Pick a source round robin
    rnv_rr_arb #(
        .N    (3),
        .IDX_W(2)
    ) u_source_arb (
        .clk        (clk),
        .rst        (rst || ctl_clear),
        .req        ({rej_hold_valid_reg, fw_hold_valid_reg, fence_released}),
        .advance    (win_open),
        .grant      (source_grant),
        .grant_idx  (source_index),
        .grant_valid(source_any)
    );

    // Move the winner into the table read stage
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            win_valid_reg <= 1'b0;
            win_data_reg  <= 1'b0;
        end else begin
            if (win_open) begin
                win_valid_reg <= source_any;
            end
            win_data_reg <= rd_req && rd_grant;
        end
    end

    always @(posedge clk) begin
        if (win_load) begin
            case (source_index)
                2'd0: begin
                    win_tag_reg      <= head_tag;
                    win_status_reg   <= head_status;
                    win_dw0_reg      <= 32'd0;
                    win_deferred_reg <= 1'b0;
                    win_fw_reg       <= 1'b0;
                end
                2'd1: begin
                    win_tag_reg      <= fw_hold_tag_reg;
                    win_status_reg   <= fw_hold_status_reg;
                    win_dw0_reg      <= fw_hold_dw0_reg;
                    win_deferred_reg <= fw_hold_deferred_reg;
                    win_fw_reg       <= 1'b1;
                end
                default: begin
                    win_tag_reg      <= rej_hold_tag_reg;
                    win_status_reg   <= rej_hold_status_reg;
                    win_dw0_reg      <= 32'd0;
                    win_deferred_reg <= 1'b0;
                    win_fw_reg       <= 1'b0;
                end
            endcase
        end
    end

    // Present the request with SQID and CID from the table
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            creq_valid_reg <= 1'b0;
        end else if (win_data_reg) begin
            creq_valid_reg <= 1'b1;
        end else if (creq_ready) begin
            creq_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (win_data_reg) begin
            creq_tag_reg      <= win_tag_reg;
            creq_sqid_reg     <= rd_sqid;
            creq_cid_reg      <= rd_cid;
            creq_status_reg   <= err_vec[win_tag_reg] ? `RNV_ST_DATA_XFER_ERR : win_status_reg;
            creq_dw0_reg      <= win_dw0_reg;
            creq_deferred_reg <= win_deferred_reg;
            creq_fw_reg       <= win_fw_reg;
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
