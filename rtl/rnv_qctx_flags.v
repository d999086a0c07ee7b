// Queue context flags
`include "rnv_defs.vh"

module rnv_qctx_flags (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             ctl_clear,
    input  wire [           `RNV_QID_W-1:0] look_qid,
    input  wire [           `RNV_QID_W-1:0] look_new_cqid,
    output wire                             look_sq_valid,
    output wire                             look_sq_deleting,
    output wire                             look_cq_valid,
    output wire                             look_new_cq_valid,
    output reg  [           `RNV_QID_W-1:0] look_sq_cqid,
    input  wire [           `RNV_QID_W-1:0] op_qid,
    input  wire [           `RNV_QID_W-1:0] op_cq,
    input  wire                             sq_create,
    input  wire                             sq_mark_delete,
    input  wire                             sq_remove,
    input  wire                             work_write,
    input  wire                             work_value,
    input  wire                             cq_create,
    input  wire                             cq_remove,
    input  wire                             block_write,
    input  wire                             block_value,
    output wire                             cq_in_use,
    output wire [           `RNV_NUM_Q-1:0] sq_ready,
    output wire [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat
);

    localparam NUM_Q = `RNV_NUM_Q;
    localparam QID_W = `RNV_QID_W;
    localparam LOOK_N = 1 << QID_W;
    localparam PAD_W = LOOK_N - NUM_Q;

    reg     [      NUM_Q-1:0] sq_valid_reg;
    reg     [      NUM_Q-1:0] sq_deleting_reg;
    reg     [      NUM_Q-1:0] sq_work_reg;
    reg     [      NUM_Q-1:0] sq_blocked_reg;
    reg     [NUM_Q*QID_W-1:0] sq_cqid_reg;
    reg     [      NUM_Q-1:0] cq_valid_reg;
    reg     [      NUM_Q-1:0] cq_blocked_reg;
    reg     [      NUM_Q-1:0] cq_match;

    wire                      clear = rst || ctl_clear;

    // Pad to every queue number so that a number past the last queue reads as absent
    wire    [     LOOK_N-1:0] sq_valid_pad = {{PAD_W{1'b0}}, sq_valid_reg};
    wire    [     LOOK_N-1:0] sq_deleting_pad = {{PAD_W{1'b0}}, sq_deleting_reg};
    wire    [     LOOK_N-1:0] cq_valid_pad = {{PAD_W{1'b0}}, cq_valid_reg};
    wire    [     LOOK_N-1:0] cq_blocked_pad = {{PAD_W{1'b0}}, cq_blocked_reg};

    integer                   i;

    // Look up the requested queue
    assign look_sq_valid     = sq_valid_pad[look_qid];
    assign look_sq_deleting  = sq_deleting_pad[look_qid];
    assign look_cq_valid     = cq_valid_pad[look_qid];
    assign look_new_cq_valid = cq_valid_pad[look_new_cqid];

    always @(*) begin
        look_sq_cqid = {QID_W{1'b0}};
        for (i = 0; i < NUM_Q; i = i + 1) begin
            if (look_qid == i[QID_W-1:0]) begin
                look_sq_cqid = sq_cqid_reg[i*QID_W+:QID_W];
            end
        end
    end

    // Match every SQ against the CQ in progress
    always @(*) begin
        for (i = 0; i < NUM_Q; i = i + 1) begin
            cq_match[i] = (sq_cqid_reg[i*QID_W+:QID_W] == op_cq);
        end
    end

    assign cq_in_use = |(cq_match & sq_valid_reg);

    // Apply the CQ blocked state to its SQs as well
    // Each SQ keeps its own copy of its CQ's blocked flag, so that the ready vector
    // needs no CQ multiplexer per SQ.
    wire block_update = block_write || cq_create;
    wire new_sq_blocked = cq_blocked_pad[op_cq];

    always @(posedge clk) begin
        if (clear) begin
            sq_valid_reg    <= {NUM_Q{1'b0}};
            sq_deleting_reg <= {NUM_Q{1'b0}};
            sq_work_reg     <= {NUM_Q{1'b0}};
            sq_blocked_reg  <= {NUM_Q{1'b0}};
            cq_valid_reg    <= {NUM_Q{1'b0}};
            cq_blocked_reg  <= {NUM_Q{1'b0}};
        end else begin
            for (i = 0; i < NUM_Q; i = i + 1) begin
                if (block_update && cq_match[i]) begin
                    sq_blocked_reg[i] <= block_value;
                end
                if (op_qid == i[QID_W-1:0]) begin
                    if (sq_create) begin
                        sq_valid_reg[i]    <= 1'b1;
                        sq_deleting_reg[i] <= 1'b0;
                        sq_work_reg[i]     <= 1'b0;
                        sq_blocked_reg[i]  <= new_sq_blocked;
                    end
                    if (sq_mark_delete) begin
                        sq_deleting_reg[i] <= 1'b1;
                    end
                    if (sq_remove) begin
                        sq_valid_reg[i]    <= 1'b0;
                        sq_deleting_reg[i] <= 1'b0;
                        sq_work_reg[i]     <= 1'b0;
                    end
                    if (work_write) begin
                        sq_work_reg[i] <= work_value;
                    end
                end
                if (op_cq == i[QID_W-1:0]) begin
                    if (cq_create) begin
                        cq_valid_reg[i] <= 1'b1;
                    end
                    if (cq_remove) begin
                        cq_valid_reg[i] <= 1'b0;
                    end
                    if (block_update) begin
                        cq_blocked_reg[i] <= block_value;
                    end
                end
            end
        end
    end

    // Keep the CQ of each SQ
    // The map is reset so that the match vector never carries unknown values.
    always @(posedge clk) begin
        if (rst) begin
            sq_cqid_reg <= {(NUM_Q * QID_W) {1'b0}};
        end else if (sq_create) begin
            for (i = 0; i < NUM_Q; i = i + 1) begin
                if (op_qid == i[QID_W-1:0]) begin
                    sq_cqid_reg[i*QID_W+:QID_W] <= op_cq;
                end
            end
        end
    end

    // Report SQs with work to fetch
    assign sq_ready     = rst ? {NUM_Q{1'b0}} :
        (sq_valid_reg & ~sq_deleting_reg & sq_work_reg & ~sq_blocked_reg);
    assign sq_cqid_flat = sq_cqid_reg;

endmodule
