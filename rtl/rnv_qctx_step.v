// Queue context operation steps
`include "rnv_defs.vh"

module rnv_qctx_step (
    input  wire                        active,
    input  wire                        op_refused,
    input  wire [  `RNV_QCTX_OP_W-1:0] op_kind,
    input  wire [                 2:0] op_step,
    input  wire                        op_ok,
    input  wire                        post_busy,
    input  wire [      `RNV_QID_W-1:0] op_cq,
    input  wire [     `RNV_QPTR_W-1:0] op_value,
    input  wire                        op_deferred,
    input  wire                        op_deleting,
    input  wire [      `RNV_VEC_W-1:0] op_vector,
    input  wire                        op_ien,
    input  wire [                 2:0] op_grant,
    input  wire [     `RNV_QPTR_W-1:0] sq_tail,
    input  wire [     `RNV_QPTR_W-1:0] sq_fetch,
    input  wire [     `RNV_QPTR_W-1:0] sq_head,
    input  wire [   `RNV_SQ_OUT_W-1:0] sq_out,
    input  wire [     `RNV_QPTR_W-1:0] sq_size,
    input  wire [     `RNV_QPTR_W-1:0] cq_tail,
    input  wire [     `RNV_QPTR_W-1:0] cq_head,
    input  wire                        cq_phase,
    input  wire [  `RNV_CQ_INFL_W-1:0] cq_infl,
    input  wire [     `RNV_QPTR_W-1:0] cq_size,
    input  wire [      `RNV_VEC_W-1:0] cq_vector,
    input  wire                        cq_ien,
    input  wire                        sq_db_range,
    input  wire                        sq_db_pass,
    input  wire                        cq_db_range,
    input  wire                        cq_db_pass,
    input  wire                        credit_none,
    input  wire                        credit_none_held,
    input  wire                        entries_held,
    input  wire [     `RNV_QPTR_W-1:0] fetch_next,
    input  wire [     `RNV_QPTR_W-1:0] head_next,
    input  wire [     `RNV_QPTR_W-1:0] cq_tail_next,
    input  wire                        cq_wrap,
    input  wire                        cq_in_use,
    input  wire                        open_mem_ce,
    input  wire                        open_mem_we,
    input  wire [      `RNV_QID_W-1:0] open_mem_queue,
    input  wire [`RNV_QCTX_WORD_W-1:0] open_mem_word,
    input  wire [                63:0] open_mem_wdata,
    input  wire                        open_respond_qop,
    input  wire                        open_respond_claim,
    input  wire                        open_respond_consume,
    input  wire                        open_respond_post,
    input  wire [     `RNV_QRES_W-1:0] open_rsp_status,
    input  wire                        open_rsp_busy,
    output reg                         last,
    output reg                         mem_ce,
    output reg                         mem_we,
    output reg  [      `RNV_QID_W-1:0] mem_queue,
    output reg  [`RNV_QCTX_WORD_W-1:0] mem_word,
    output reg  [                63:0] mem_wdata,
    output reg                         respond_qop,
    output reg                         respond_claim,
    output reg                         respond_consume,
    output reg                         respond_post,
    output reg  [     `RNV_QRES_W-1:0] rsp_status,
    output reg                         rsp_busy,
    output reg                         load_addr,
    output reg                         load_post_fields,
    output reg                         decide,
    output reg                         decide_ok,
    output reg                         sq_create,
    output reg                         sq_mark_delete,
    output reg                         sq_remove,
    output reg                         work_write,
    output reg                         work_value,
    output reg                         cq_create,
    output reg                         cq_remove,
    output reg                         block_write,
    output reg                         block_value,
    output reg                         del_done
);

    localparam PTR_W = `RNV_QPTR_W;
    localparam OUT_W = `RNV_SQ_OUT_W;
    localparam INFL_W = `RNV_CQ_INFL_W;
    localparam VEC_W = `RNV_VEC_W;
    localparam CNT_W = 3;
    localparam MEM_WORD_W = 64;

    // Pointer word widths
    localparam SQ_WORD_W = 4 * PTR_W + OUT_W;
    localparam CQ_WORD_W = 3 * PTR_W + INFL_W + VEC_W + 2;

    localparam [OUT_W-1:0] OUT_ONE = 1;
    localparam [INFL_W-1:0] INFL_ONE = 1;

    // Pack pointer words
    function [MEM_WORD_W-1:0] sq_word;
        input [PTR_W-1:0] tail;
        input [PTR_W-1:0] fetch;
        input [PTR_W-1:0] head;
        input [OUT_W-1:0] out;
        input [PTR_W-1:0] size;
        begin
            sq_word = {{(MEM_WORD_W - SQ_WORD_W) {1'b0}}, size, out, head, fetch, tail};
        end
    endfunction

    function [MEM_WORD_W-1:0] cq_word;
        input [PTR_W-1:0] tail;
        input [PTR_W-1:0] head;
        input phase;
        input [INFL_W-1:0] infl;
        input [PTR_W-1:0] size;
        input [VEC_W-1:0] vector;
        input ien;
        begin
            cq_word = {
                {(MEM_WORD_W - CQ_WORD_W) {1'b0}}, ien, vector, size, infl, phase, head, tail
            };
        end
    endfunction

    // Step through the operation
    // Outputs that no step drives keep the step 0 values from the request check.
    always @(*) begin
        last             = 1'b0;
        mem_ce           = open_mem_ce;
        mem_we           = open_mem_we;
        mem_queue        = open_mem_queue;
        mem_word         = open_mem_word;
        mem_wdata        = open_mem_wdata;
        respond_qop      = open_respond_qop;
        respond_claim    = open_respond_claim;
        respond_consume  = open_respond_consume;
        respond_post     = open_respond_post;
        rsp_status       = open_rsp_status;
        rsp_busy         = open_rsp_busy;
        load_addr        = 1'b0;
        load_post_fields = 1'b0;
        decide           = 1'b0;
        decide_ok        = 1'b0;
        sq_create        = 1'b0;
        sq_mark_delete   = 1'b0;
        sq_remove        = 1'b0;
        work_write       = 1'b0;
        work_value       = 1'b0;
        cq_create        = 1'b0;
        cq_remove        = 1'b0;
        block_write      = 1'b0;
        block_value      = 1'b0;
        del_done         = 1'b0;

        // Run the steps of the open operation
        if (active) begin
            if (op_refused) begin
                last = 1'b1;
            end else begin
                case (op_kind)
                    `RNV_QCTX_OP_SQ_TAIL: begin
                        if (op_step == 3'd2) begin
                            decide = 1'b1;
                            decide_ok = !sq_db_range && !sq_db_pass;
                            respond_qop = 1'b1;
                            rsp_status  = sq_db_range ? `RNV_QRES_DB_RANGE :
                                          sq_db_pass ? `RNV_QRES_DB_SQ_PASS : `RNV_QRES_OK;
                        end
                        if (op_step == 3'd3) begin
                            last = 1'b1;
                            if (op_ok) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_word = `RNV_QCTX_WORD_SQ_PTR;
                                mem_wdata = sq_word(op_value, sq_fetch, sq_head, sq_out, sq_size);
                                work_write = 1'b1;
                                work_value = (op_value != sq_fetch);
                            end
                        end
                    end

                    `RNV_QCTX_OP_CQ_HEAD: begin
                        if (op_step == 3'd2) begin
                            decide = 1'b1;
                            decide_ok = !cq_db_range && !cq_db_pass;
                            respond_qop = 1'b1;
                            rsp_status  = cq_db_range ? `RNV_QRES_DB_RANGE :
                                          cq_db_pass ? `RNV_QRES_DB_CQ_PASS : `RNV_QRES_OK;
                        end
                        if (op_step == 3'd3) begin
                            last = 1'b1;
                            if (op_ok) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq;
                                mem_word = `RNV_QCTX_WORD_CQ_PTR;
                                mem_wdata = cq_word(cq_tail, op_value, cq_phase, cq_infl, cq_size,
                                                    cq_vector, cq_ien);
                                block_write = 1'b1;
                            end
                        end
                    end

                    `RNV_QCTX_OP_CREATE_SQ: begin
                        last = 1'b1;
                        mem_ce = 1'b1;
                        mem_we = 1'b1;
                        mem_word = `RNV_QCTX_WORD_SQ_PTR;
                        mem_wdata = sq_word({PTR_W{1'b0}}, {PTR_W{1'b0}}, {PTR_W{1'b0}},
                                            {OUT_W{1'b0}}, op_value);
                        sq_create = 1'b1;
                        respond_qop = 1'b1;
                    end

                    `RNV_QCTX_OP_CREATE_CQ: begin
                        last = 1'b1;
                        mem_ce = 1'b1;
                        mem_we = 1'b1;
                        mem_queue = op_cq;
                        mem_word = `RNV_QCTX_WORD_CQ_PTR;
                        mem_wdata = cq_word(
                            {PTR_W{1'b0}},
                            {PTR_W{1'b0}},
                            1'b1,
                            {INFL_W{1'b0}},
                            op_value,
                            op_vector,
                            op_ien
                        );
                        cq_create = 1'b1;
                        respond_qop = 1'b1;
                    end

                    `RNV_QCTX_OP_DELETE_SQ: begin
                        if (op_step == 3'd2) begin
                            last        = 1'b1;
                            respond_qop = 1'b1;
                            if (sq_out == {OUT_W{1'b0}}) begin
                                sq_remove = 1'b1;
                                del_done  = 1'b1;
                            end else begin
                                sq_mark_delete = 1'b1;
                            end
                        end
                    end

                    `RNV_QCTX_OP_DELETE_CQ: begin
                        last        = 1'b1;
                        respond_qop = 1'b1;
                        if (cq_in_use) begin
                            rsp_status = `RNV_QRES_CQ_IN_USE;
                        end else begin
                            cq_remove = 1'b1;
                        end
                    end

                    `RNV_QCTX_OP_DEFER: begin
                        if (op_step == 3'd2) begin
                            decide      = 1'b1;
                            decide_ok   = (cq_infl != {INFL_W{1'b0}});
                            respond_qop = 1'b1;
                            rsp_status  = decide_ok ? `RNV_QRES_OK : `RNV_QRES_NOT_OUT;
                        end
                        if (op_step == 3'd3) begin
                            last = 1'b1;
                            if (op_ok) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq;
                                mem_word = `RNV_QCTX_WORD_CQ_PTR;
                                mem_wdata = cq_word(
                                    cq_tail,
                                    cq_head,
                                    cq_phase,
                                    cq_infl - INFL_ONE,
                                    cq_size,
                                    cq_vector,
                                    cq_ien
                                );
                                block_write = 1'b1;
                            end
                        end
                    end

                    `RNV_QCTX_OP_CLAIM: begin
                        case (op_step)
                            3'd1: begin
                                mem_ce   = 1'b1;
                                mem_word = `RNV_QCTX_WORD_SQ_PTR;
                            end
                            3'd2: begin
                                mem_ce   = 1'b1;
                                mem_word = `RNV_QCTX_WORD_SQ_BASE;
                            end
                            3'd4: begin
                                respond_claim = 1'b1;
                                load_addr     = 1'b1;
                                if (credit_none_held && entries_held) begin
                                    block_write = 1'b1;
                                    block_value = 1'b1;
                                end
                            end
                            3'd5: begin
                                if (op_grant == {CNT_W{1'b0}}) begin
                                    last = 1'b1;
                                end else begin
                                    mem_ce = 1'b1;
                                    mem_we = 1'b1;
                                    mem_word = `RNV_QCTX_WORD_SQ_PTR;
                                    mem_wdata = sq_word(
                                        sq_tail,
                                        fetch_next,
                                        sq_head,
                                        sq_out + {{(OUT_W - CNT_W) {1'b0}}, op_grant},
                                        sq_size
                                    );
                                    work_write = 1'b1;
                                    work_value = (sq_tail != fetch_next);
                                end
                            end
                            3'd6: begin
                                last = 1'b1;
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq;
                                mem_word = `RNV_QCTX_WORD_CQ_PTR;
                                mem_wdata = cq_word(
                                    cq_tail,
                                    cq_head,
                                    cq_phase,
                                    cq_infl + {{(INFL_W - CNT_W) {1'b0}}, op_grant},
                                    cq_size,
                                    cq_vector,
                                    cq_ien
                                );
                            end
                            default: begin
                            end
                        endcase
                    end

                    `RNV_QCTX_OP_CONSUME: begin
                        if (op_step == 3'd3) begin
                            last = 1'b1;
                            mem_ce = 1'b1;
                            mem_we = 1'b1;
                            mem_word = `RNV_QCTX_WORD_SQ_PTR;
                            mem_wdata = sq_word(sq_tail, sq_fetch, head_next, sq_out, sq_size);
                            respond_consume = 1'b1;
                        end
                    end

                    `RNV_QCTX_OP_POST: begin
                        case (op_step)
                            3'd1: begin
                                mem_ce    = 1'b1;
                                mem_queue = op_cq;
                                mem_word  = `RNV_QCTX_WORD_CQ_BASE;
                            end
                            3'd2: begin
                                mem_ce   = 1'b1;
                                mem_word = `RNV_QCTX_WORD_SQ_PTR;
                            end
                            3'd3: begin
                                respond_post     = 1'b1;
                                rsp_busy         = op_deferred && credit_none;
                                load_addr        = 1'b1;
                                load_post_fields = 1'b1;
                            end
                            3'd4: begin
                                if (post_busy) begin
                                    last = 1'b1;
                                end else begin
                                    mem_ce = 1'b1;
                                    mem_we = 1'b1;
                                    mem_queue = op_cq;
                                    mem_word = `RNV_QCTX_WORD_CQ_PTR;
                                    mem_wdata = cq_word(
                                        cq_tail_next,
                                        cq_head,
                                        cq_phase ^ cq_wrap,
                                        op_deferred ? cq_infl : (cq_infl - INFL_ONE),
                                        cq_size,
                                        cq_vector,
                                        cq_ien
                                    );
                                end
                            end
                            3'd5: begin
                                last = 1'b1;
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_word = `RNV_QCTX_WORD_SQ_PTR;
                                mem_wdata =
                                    sq_word(sq_tail, sq_fetch, sq_head, sq_out - OUT_ONE, sq_size);
                                if (op_deleting && (sq_out == OUT_ONE)) begin
                                    sq_remove = 1'b1;
                                    del_done  = 1'b1;
                                end
                            end
                            default: begin
                            end
                        endcase
                    end

                    default: begin
                        last = 1'b1;
                    end
                endcase
            end
        end
    end

endmodule
