// FTL Read unit issue
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_reads (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          aborting,
    input  wire                          read_push,
    output wire                          read_ready,
    input  wire [  `RNV_FTL_TAG_W-1:0]   read_tag,
    input  wire [`RNV_FTL_CHUNK_W-1:0]   read_last_chunk,
    input  wire                          read_failed,
    output wire                          rsl_req_valid,
    input  wire                          rsl_req_ready,
    input  wire                          rsl_rsp_valid,
    output wire [  `RNV_FTL_TAG_W-1:0]   create_tag,
    output wire [`RNV_FTL_CHUNK_W-1:0]   create_chunk,
    output wire                          create_failed,
    output wire                          reads_idle
);

    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam QUEUE_W = TAG_W + CHUNK_W + 1;

    reg                issue_valid_reg;
    reg [   TAG_W-1:0] issue_tag_reg;
    reg [ CHUNK_W-1:0] issue_next_reg;
    reg [ CHUNK_W-1:0] issue_last_reg;
    reg                issue_failed_reg;
    reg                rsl_valid_reg;
    reg                rsl_wait_reg;

    // Queue Reads in arrival order; an abort drops the queue
    wire read_out_valid;
    wire [QUEUE_W-1:0] read_out;
    wire read_pop = read_out_valid && !issue_valid_reg && !aborting;
    // The queue is guarded by its ready
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2:0] read_count;
    /* verilator lint_on UNUSEDSIGNAL */

    rnv_fifo #(
        .WIDTH    (QUEUE_W),
        .DEPTH_LOG(2)
    ) u_queue (
        .clk      (clk),
        .rst      (rst),
        .clear    (aborting),
        .in_valid (read_push),
        .in_ready (read_ready),
        .in_data  ({read_failed, read_last_chunk, read_tag}),
        .out_valid(read_out_valid),
        .out_ready(read_pop),
        .out_data (read_out),
        .count    (read_count)
    );

    // Take one host-read slot per unit, in chunk order
    wire rsl_take = rsl_valid_reg && rsl_req_ready;
    wire issue_end = rsl_rsp_valid && (issue_next_reg == issue_last_reg);

    always @(posedge clk) begin
        if (rst) begin
            issue_valid_reg <= 1'b0;
            rsl_valid_reg   <= 1'b0;
            rsl_wait_reg    <= 1'b0;
        end else begin
            if (read_pop) begin
                issue_valid_reg <= 1'b1;
            end else if (issue_end || (aborting && !rsl_valid_reg && !rsl_wait_reg)) begin
                issue_valid_reg <= 1'b0;
            end
            if (rsl_take) begin
                rsl_valid_reg <= 1'b0;
                rsl_wait_reg  <= 1'b1;
            end else if (issue_valid_reg && !rsl_valid_reg && !rsl_wait_reg && !aborting) begin
                rsl_valid_reg <= 1'b1;
            end
            if (rsl_rsp_valid) begin
                rsl_wait_reg <= 1'b0;
            end
        end
        if (read_pop) begin
            issue_tag_reg    <= read_out[TAG_W-1:0];
            issue_last_reg   <= read_out[TAG_W+:CHUNK_W];
            issue_failed_reg <= read_out[TAG_W+CHUNK_W];
            issue_next_reg   <= {CHUNK_W{1'b0}};
        end else if (rsl_rsp_valid) begin
            issue_next_reg <= issue_next_reg + 1'b1;
        end
    end

    assign rsl_req_valid = rsl_valid_reg && !rst;
    assign create_tag = issue_tag_reg;
    assign create_chunk = issue_next_reg;
    assign create_failed = issue_failed_reg;
    assign reads_idle = !issue_valid_reg && !read_out_valid && !rsl_valid_reg && !rsl_wait_reg;

endmodule
