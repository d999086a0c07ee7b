// Queue context request check
`include "rnv_defs.vh"

module rnv_qctx_open (
    input  wire                        start,
    input  wire                        sel_qop,
    input  wire                        sel_claim,
    input  wire                        sel_consume,
    input  wire                        sel_post,
    input  wire [      `RNV_QID_W-1:0] sel_qid,
    input  wire [      `RNV_QOP_W-1:0] qop_code,
    input  wire [                15:0] qop_value,
    input  wire [     `RNV_PAGE_W-1:0] qop_base,
    input  wire [      `RNV_QID_W-1:0] qop_cqid,
    input  wire                        look_sq_valid,
    input  wire                        look_sq_deleting,
    input  wire                        look_cq_valid,
    input  wire                        look_new_cq_valid,
    input  wire [      `RNV_QID_W-1:0] look_sq_cqid,
    input  wire [      `RNV_QID_W-1:0] op_qid,
    output reg  [  `RNV_QCTX_OP_W-1:0] sel_kind,
    output reg  [      `RNV_QID_W-1:0] sel_cq,
    output reg                         pre_fail,
    output wire                        value_high,
    output reg                         open_mem_ce,
    output reg                         open_mem_we,
    output reg  [      `RNV_QID_W-1:0] open_mem_queue,
    output reg  [`RNV_QCTX_WORD_W-1:0] open_mem_word,
    output wire [                63:0] open_mem_wdata,
    output reg                         open_respond_qop,
    output reg                         open_respond_claim,
    output reg                         open_respond_consume,
    output reg                         open_respond_post,
    output reg  [     `RNV_QRES_W-1:0] open_rsp_status,
    output reg                         open_rsp_busy
);

    localparam NUM_Q = `RNV_NUM_Q;
    localparam QID_W = `RNV_QID_W;
    localparam PTR_W = `RNV_QPTR_W;
    localparam PAGE_W = `RNV_PAGE_W;
    localparam RES_W = `RNV_QRES_W;
    localparam VALUE_W = 16;
    localparam KIND_W = `RNV_QCTX_OP_W;
    localparam MEM_WORD_W = 64;
    localparam [QID_W-1:0] QID_LIMIT = NUM_Q;

    // Decode the operation kind
    reg [KIND_W-1:0] qop_kind;

    always @(*) begin
        case (qop_code)
            `RNV_QOP_DB_SQ_TAIL: qop_kind = `RNV_QCTX_OP_SQ_TAIL;
            `RNV_QOP_DB_CQ_HEAD: qop_kind = `RNV_QCTX_OP_CQ_HEAD;
            `RNV_QOP_CREATE_SQ:  qop_kind = `RNV_QCTX_OP_CREATE_SQ;
            `RNV_QOP_CREATE_CQ:  qop_kind = `RNV_QCTX_OP_CREATE_CQ;
            `RNV_QOP_DELETE_SQ:  qop_kind = `RNV_QCTX_OP_DELETE_SQ;
            `RNV_QOP_DELETE_CQ:  qop_kind = `RNV_QCTX_OP_DELETE_CQ;
            `RNV_QOP_DEFER:      qop_kind = `RNV_QCTX_OP_DEFER;
            default:             qop_kind = `RNV_QCTX_OP_UNKNOWN;
        endcase

        if (sel_claim) begin
            sel_kind = `RNV_QCTX_OP_CLAIM;
        end else if (sel_consume) begin
            sel_kind = `RNV_QCTX_OP_CONSUME;
        end else if (sel_post) begin
            sel_kind = `RNV_QCTX_OP_POST;
        end else begin
            sel_kind = qop_kind;
        end
    end

    // Check the request against the flags
    wire             sel_qid_ok = (sel_qid < QID_LIMIT);
    wire             bad_size = value_high || (qop_value[PTR_W-1:0] == {PTR_W{1'b0}});

    reg  [RES_W-1:0] pre_status;

    assign value_high = |qop_value[VALUE_W-1:PTR_W];

    always @(*) begin
        pre_fail   = 1'b0;
        pre_status = `RNV_QRES_OK;
        if (sel_qop && !sel_qid_ok) begin
            pre_fail   = 1'b1;
            pre_status = `RNV_QRES_BAD_QID;
        end else begin
            case (sel_kind)
                `RNV_QCTX_OP_SQ_TAIL, `RNV_QCTX_OP_DELETE_SQ, `RNV_QCTX_OP_CLAIM: begin
                    if (!look_sq_valid || look_sq_deleting) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_QUEUE;
                    end
                end
                `RNV_QCTX_OP_CQ_HEAD, `RNV_QCTX_OP_DELETE_CQ: begin
                    if (!look_cq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_QUEUE;
                    end
                end
                `RNV_QCTX_OP_CREATE_SQ: begin
                    if (look_sq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_Q_EXISTS;
                    end else if (bad_size) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_BAD_SIZE;
                    end else if (!look_new_cq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_CQ;
                    end
                end
                `RNV_QCTX_OP_CREATE_CQ: begin
                    if (look_cq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_Q_EXISTS;
                    end else if (bad_size) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_BAD_SIZE;
                    end
                end
                `RNV_QCTX_OP_DEFER, `RNV_QCTX_OP_CONSUME, `RNV_QCTX_OP_POST: begin
                    if (!look_sq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_QUEUE;
                    end
                end
                default: begin
                    pre_fail   = 1'b1;
                    pre_status = `RNV_QRES_NO_QUEUE;
                end
            endcase
        end
    end

    // Pick the CQ the operation works on
    always @(*) begin
        case (sel_kind)
            `RNV_QCTX_OP_CQ_HEAD, `RNV_QCTX_OP_CREATE_CQ, `RNV_QCTX_OP_DELETE_CQ: sel_cq = sel_qid;
            `RNV_QCTX_OP_CREATE_SQ: sel_cq = qop_cqid;
            default: sel_cq = look_sq_cqid;
        endcase
    end

    assign open_mem_wdata = {{(MEM_WORD_W - PAGE_W) {1'b0}}, qop_base};

    // Refuse or open the operation
    always @(*) begin
        open_mem_ce          = 1'b0;
        open_mem_we          = 1'b0;
        open_mem_queue       = op_qid;
        open_mem_word        = `RNV_QCTX_WORD_SQ_PTR;
        open_respond_qop     = 1'b0;
        open_respond_claim   = 1'b0;
        open_respond_consume = 1'b0;
        open_respond_post    = 1'b0;
        open_rsp_status      = `RNV_QRES_OK;
        open_rsp_busy        = 1'b0;

        if (start) begin
            if (pre_fail) begin
                open_rsp_status      = pre_status;
                open_rsp_busy        = 1'b1;
                open_respond_qop     = sel_qop;
                open_respond_claim   = sel_claim;
                open_respond_consume = sel_consume;
                open_respond_post    = sel_post;
            end else begin
                open_mem_ce = 1'b1;
                case (sel_kind)
                    `RNV_QCTX_OP_SQ_TAIL, `RNV_QCTX_OP_DELETE_SQ, `RNV_QCTX_OP_CONSUME: begin
                        open_mem_queue = sel_qid;
                        open_mem_word  = `RNV_QCTX_WORD_SQ_PTR;
                    end
                    `RNV_QCTX_OP_CQ_HEAD: begin
                        open_mem_queue = sel_qid;
                        open_mem_word  = `RNV_QCTX_WORD_CQ_PTR;
                    end
                    `RNV_QCTX_OP_CREATE_SQ: begin
                        open_mem_we    = 1'b1;
                        open_mem_queue = sel_qid;
                        open_mem_word  = `RNV_QCTX_WORD_SQ_BASE;
                    end
                    `RNV_QCTX_OP_CREATE_CQ: begin
                        open_mem_we    = 1'b1;
                        open_mem_queue = sel_qid;
                        open_mem_word  = `RNV_QCTX_WORD_CQ_BASE;
                    end
                    `RNV_QCTX_OP_DEFER, `RNV_QCTX_OP_CLAIM, `RNV_QCTX_OP_POST: begin
                        open_mem_queue = look_sq_cqid;
                        open_mem_word  = `RNV_QCTX_WORD_CQ_PTR;
                    end
                    default: begin
                        open_mem_ce = 1'b0;
                    end
                endcase
            end
        end
    end

endmodule
