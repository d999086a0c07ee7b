// Queue context store checker
`include "rnv_defs.vh"

module rnv_qctx_checker (
    input logic                                clk,
    input logic                                rst,
    input logic                                ctl_clear,
    input logic                                qop_valid,
    input logic                                qop_ready,
    input logic [            `RNV_QOP_W-1:0] qop_code,
    input logic [            `RNV_QID_W-1:0] qop_qid,
    input logic [                      15:0] qop_value,
    input logic [           `RNV_PAGE_W-1:0] qop_base,
    input logic [            `RNV_QID_W-1:0] qop_cqid,
    input logic [            `RNV_VEC_W-1:0] qop_vector,
    input logic                                qop_ien,
    input logic                                qop_rsp_valid,
    input logic                                sq_del_done_valid,
    input logic [            `RNV_QID_W-1:0] sq_del_done_qid,
    input logic                                claim_valid,
    input logic                                claim_ready,
    input logic [            `RNV_QID_W-1:0] claim_sqid,
    input logic [                       2:0] claim_count,
    input logic                                claim_rsp_valid,
    input logic [                       2:0] claim_rsp_count,
    input logic                                consume_valid,
    input logic                                consume_ready,
    input logic [            `RNV_QID_W-1:0] consume_sqid,
    input logic [                       2:0] consume_count,
    input logic                                consume_rsp_valid,
    input logic                                post_valid,
    input logic                                post_ready,
    input logic [            `RNV_QID_W-1:0] post_sqid,
    input logic                                post_deferred,
    input logic                                post_rsp_valid,
    input logic                                post_rsp_busy,
    input logic [            `RNV_NUM_Q-1:0] sq_ready,
    input logic [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat,
    input logic                                start,
    input logic                                active_reg,
    input logic                                mem_ce,
    input logic                                mem_we,
    input logic [            `RNV_QID_W-1:0] mem_queue,
    input logic [                       1:0] mem_word,
    input logic [                      63:0] mem_rdata,
    input logic                                rd_valid_reg,
    input logic [                       1:0] rd_word_reg,
    input logic [            `RNV_NUM_Q-1:0] sq_valid,
    input logic [            `RNV_NUM_Q-1:0] sq_deleting,
    input logic [            `RNV_NUM_Q-1:0] sq_blocked,
    input logic [            `RNV_NUM_Q-1:0] cq_valid,
    input logic [            `RNV_NUM_Q-1:0] cq_blocked
);

    localparam int NUM_Q = `RNV_NUM_Q;
    localparam int QID_W = `RNV_QID_W;
    localparam int PTR_W = `RNV_QPTR_W;

    // CQ pointer word fields, as the specification lays them out
    localparam int CQ_TAIL_LSB = 0;
    localparam int CQ_HEAD_LSB = 10;
    localparam int CQ_INFL_LSB = 21;
    localparam int CQ_SIZE_LSB = 29;

    logic       qop_open;
    logic       claim_open;
    logic       consume_open;
    logic       post_open;
    logic [2:0] claim_asked;
    logic       post_was_deferred;
    logic       post_first_cq_read;

    wire        clear = rst || ctl_clear;

    // Track the request outstanding on each port
    always_ff @(posedge clk) begin
        if (clear) begin
            qop_open           <= 1'b0;
            claim_open         <= 1'b0;
            consume_open       <= 1'b0;
            post_open          <= 1'b0;
            post_first_cq_read <= 1'b0;
        end else begin
            if (qop_valid && qop_ready) qop_open <= 1'b1;
            else if (qop_rsp_valid) qop_open <= 1'b0;
            if (claim_valid && claim_ready) claim_open <= 1'b1;
            else if (claim_rsp_valid) claim_open <= 1'b0;
            if (consume_valid && consume_ready) consume_open <= 1'b1;
            else if (consume_rsp_valid) consume_open <= 1'b0;
            if (post_valid && post_ready) post_open <= 1'b1;
            else if (post_rsp_valid) post_open <= 1'b0;

            if (post_valid && post_ready) begin
                post_first_cq_read <= 1'b1;
            end else if (rd_valid_reg && rd_word_reg == 2'd2) begin
                post_first_cq_read <= 1'b0;
            end
        end
        if (claim_valid && claim_ready) claim_asked <= claim_count;
        if (post_valid && post_ready) post_was_deferred <= post_deferred;
    end

    // Ring occupancy of the CQ word on the read port
    wire [PTR_W-1:0] rd_cq_tail = mem_rdata[CQ_TAIL_LSB+:PTR_W];
    wire [PTR_W-1:0] rd_cq_head = mem_rdata[CQ_HEAD_LSB+:PTR_W];
    wire [      7:0] rd_cq_infl = mem_rdata[CQ_INFL_LSB+:8];
    wire [PTR_W-1:0] rd_cq_size_m1 = mem_rdata[CQ_SIZE_LSB+:PTR_W];
    int              rd_cq_used;
    int              rd_cq_free;

    always_comb begin
        rd_cq_used = int'(rd_cq_tail) - int'(rd_cq_head);
        if (rd_cq_used < 0) rd_cq_used = rd_cq_used + int'(rd_cq_size_m1) + 1;
        rd_cq_free = int'(rd_cq_size_m1) - rd_cq_used;
    end

    // Quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |->
        !qop_ready && !claim_ready && !consume_ready && !post_ready && !qop_rsp_valid &&
        !claim_rsp_valid && !consume_rsp_valid && !post_rsp_valid && !sq_del_done_valid &&
        sq_ready == '0);

    // Requests hold until taken
    a_qop_stable :
    assert property (@(posedge clk) disable iff (clear)
        qop_valid && !qop_ready && !ctl_clear |=> qop_valid && $stable({qop_code, qop_qid, qop_value, qop_base,
                                                          qop_cqid, qop_vector, qop_ien}));

    a_claim_stable :
    assert property (@(posedge clk) disable iff (clear)
        claim_valid && !claim_ready && !ctl_clear |=> claim_valid && $stable({claim_sqid, claim_count}));

    a_consume_stable :
    assert property (@(posedge clk) disable iff (clear)
        consume_valid && !consume_ready && !ctl_clear |=> consume_valid && $stable({consume_sqid, consume_count}));

    a_post_stable :
    assert property (@(posedge clk) disable iff (clear)
        post_valid && !post_ready && !ctl_clear |=> post_valid && $stable({post_sqid, post_deferred}));

    // One request outstanding per port, and responses only to requests
    a_qop_single :
    assert property (@(posedge clk) disable iff (clear) qop_ready |-> !qop_open);

    a_claim_single :
    assert property (@(posedge clk) disable iff (clear) claim_ready |-> !claim_open);

    a_consume_single :
    assert property (@(posedge clk) disable iff (clear) consume_ready |-> !consume_open);

    a_post_single :
    assert property (@(posedge clk) disable iff (clear) post_ready |-> !post_open);

    a_qop_rsp_expected :
    assert property (@(posedge clk) disable iff (clear) qop_rsp_valid |-> qop_open);

    a_claim_rsp_expected :
    assert property (@(posedge clk) disable iff (clear)
        claim_rsp_valid |-> claim_open && claim_rsp_count <= claim_asked && claim_rsp_count <= 3'd4);

    a_consume_rsp_expected :
    assert property (@(posedge clk) disable iff (clear) consume_rsp_valid |-> consume_open);

    a_post_rsp_expected :
    assert property (@(posedge clk) disable iff (clear) post_rsp_valid |-> post_open);

    a_post_busy_deferred :
    assert property (@(posedge clk) disable iff (clear)
        post_rsp_valid && post_rsp_busy |-> post_was_deferred);

    // Consume and post name queues that exist
    a_consume_sq_valid :
    assert property (@(posedge clk) disable iff (clear)
        consume_valid && consume_ready |-> consume_sqid < NUM_Q && sq_valid[consume_sqid]);

    a_post_sq_valid :
    assert property (@(posedge clk) disable iff (clear)
        post_valid && post_ready |-> post_sqid < NUM_Q && sq_valid[post_sqid]);

    // One operation at a time
    a_ready_onehot :
    assert property (@(posedge clk) $onehot0({qop_ready, claim_ready, consume_ready, post_ready}));

    a_start_idle :
    assert property (@(posedge clk) disable iff (clear) start |-> !active_reg);

    a_memory_in_operation :
    assert property (@(posedge clk) disable iff (clear) mem_ce |-> start || active_reg);

    // Nothing reads the words of a queue that does not exist
    a_read_valid_queue :
    assert property (@(posedge clk) disable iff (clear)
        mem_ce && !mem_we |-> mem_queue < NUM_Q &&
        (mem_word[1] ? cq_valid[mem_queue] : sq_valid[mem_queue]));

    // Flags agree with each other
    a_ready_valid :
    assert property (@(posedge clk) disable iff (clear) (sq_ready & ~(sq_valid & ~sq_deleting)) == '0);

    a_deleting_valid :
    assert property (@(posedge clk) disable iff (clear) (sq_deleting & ~sq_valid) == '0);

    a_del_done_removed :
    assert property (@(posedge clk) disable iff (clear)
        sq_del_done_valid |-> sq_del_done_qid < NUM_Q && !sq_valid[sq_del_done_qid]);

    genvar q;
    generate
        for (q = 0; q < NUM_Q; q = q + 1) begin : g_queue
            wire [QID_W-1:0] cqid = sq_cqid_flat[q*QID_W+:QID_W];

            a_cq_exists :
            assert property (@(posedge clk) disable iff (clear)
                sq_valid[q] |-> cqid < NUM_Q && cq_valid[cqid]);

            a_blocked_copy :
            assert property (@(posedge clk) disable iff (clear)
                sq_valid[q] |-> sq_blocked[q] == cq_blocked[cqid]);
        end
    endgenerate

    // In-flight commands never exceed the free CQ slots
    a_inflight_within_free :
    assert property (@(posedge clk) disable iff (clear)
        rd_valid_reg && rd_word_reg == 2'd2 |-> int'(rd_cq_infl) <= rd_cq_free);

    // A post never finds its CQ full
    a_post_finds_slot :
    assert property (@(posedge clk) disable iff (clear)
        rd_valid_reg && rd_word_reg == 2'd2 && post_first_cq_read && !post_was_deferred |->
        rd_cq_free > 0 && rd_cq_infl != 8'd0);

endmodule

bind rnv_qctx rnv_qctx_checker u_checker (
    .*,
    .active_reg  (u_state.active_reg),
    .rd_valid_reg(u_state.rd_valid_reg),
    .rd_word_reg (u_state.rd_word_reg),
    .sq_valid    (u_flags.sq_valid_reg),
    .sq_deleting (u_flags.sq_deleting_reg),
    .sq_blocked  (u_flags.sq_blocked_reg),
    .cq_valid    (u_flags.cq_valid_reg),
    .cq_blocked  (u_flags.cq_blocked_reg)
);
