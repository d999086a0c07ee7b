// Queue context store
`include "rnv_defs.vh"

module rnv_qctx (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             ctl_clear,
    input  wire                             qop_valid,
    output wire                             qop_ready,
    input  wire [           `RNV_QOP_W-1:0] qop_code,
    input  wire [           `RNV_QID_W-1:0] qop_qid,
    input  wire [                     15:0] qop_value,
    input  wire [          `RNV_PAGE_W-1:0] qop_base,
    input  wire [           `RNV_QID_W-1:0] qop_cqid,
    input  wire [           `RNV_VEC_W-1:0] qop_vector,
    input  wire                             qop_ien,
    output wire                             qop_rsp_valid,
    output wire [          `RNV_QRES_W-1:0] qop_rsp_status,
    output wire                             sq_del_done_valid,
    output wire [           `RNV_QID_W-1:0] sq_del_done_qid,
    input  wire                             claim_valid,
    output wire                             claim_ready,
    input  wire [           `RNV_QID_W-1:0] claim_sqid,
    input  wire [                      2:0] claim_count,
    output wire                             claim_rsp_valid,
    output wire [                      2:0] claim_rsp_count,
    output wire [          `RNV_ADDR_W-1:0] claim_rsp_addr,
    input  wire                             consume_valid,
    output wire                             consume_ready,
    input  wire [           `RNV_QID_W-1:0] consume_sqid,
    input  wire [                      2:0] consume_count,
    output wire                             consume_rsp_valid,
    input  wire                             post_valid,
    output wire                             post_ready,
    input  wire [           `RNV_QID_W-1:0] post_sqid,
    input  wire                             post_deferred,
    output wire                             post_rsp_valid,
    output wire                             post_rsp_busy,
    output wire [          `RNV_ADDR_W-1:0] post_rsp_addr,
    output wire                             post_rsp_phase,
    output wire [          `RNV_QPTR_W-1:0] post_rsp_sqhd,
    output wire [           `RNV_VEC_W-1:0] post_rsp_vector,
    output wire                             post_rsp_ien,
    output wire [           `RNV_NUM_Q-1:0] sq_ready,
    output wire [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat
);

    localparam NUM_Q = `RNV_NUM_Q;
    localparam QID_W = `RNV_QID_W;
    localparam PTR_W = `RNV_QPTR_W;
    localparam OUT_W = `RNV_SQ_OUT_W;
    localparam INFL_W = `RNV_CQ_INFL_W;
    localparam PAGE_W = `RNV_PAGE_W;
    localparam ADDR_W = `RNV_ADDR_W;
    localparam VEC_W = `RNV_VEC_W;
    localparam RES_W = `RNV_QRES_W;
    localparam VALUE_W = 16;
    localparam CNT_W = 3;
    localparam STEP_W = 3;
    localparam KIND_W = 4;
    localparam [QID_W-1:0] QID_LIMIT = NUM_Q;
    localparam [OUT_W-1:0] OUT_ONE = 1;
    localparam [INFL_W-1:0] INFL_ONE = 1;

    // Memory
    localparam MEM_DEPTH = 256;
    localparam MEM_WORD_W = 64;
    localparam MEM_ADDR_W = 8;
    localparam WORD_SEL_W = 2;
    localparam [WORD_SEL_W-1:0] WORD_SQ_PTR = 2'd0;
    localparam [WORD_SEL_W-1:0] WORD_SQ_BASE = 2'd1;
    localparam [WORD_SEL_W-1:0] WORD_CQ_PTR = 2'd2;
    localparam [WORD_SEL_W-1:0] WORD_CQ_BASE = 2'd3;

    // SQ pointer word
    localparam SQ_TAIL_LSB = 0;
    localparam SQ_FETCH_LSB = SQ_TAIL_LSB + PTR_W;
    localparam SQ_HEAD_LSB = SQ_FETCH_LSB + PTR_W;
    localparam SQ_OUT_LSB = SQ_HEAD_LSB + PTR_W;
    localparam SQ_SIZE_LSB = SQ_OUT_LSB + OUT_W;
    localparam SQ_WORD_W = SQ_SIZE_LSB + PTR_W;

    // CQ pointer word
    localparam CQ_TAIL_LSB = 0;
    localparam CQ_HEAD_LSB = CQ_TAIL_LSB + PTR_W;
    localparam CQ_PHASE_BIT = CQ_HEAD_LSB + PTR_W;
    localparam CQ_INFL_LSB = CQ_PHASE_BIT + 1;
    localparam CQ_SIZE_LSB = CQ_INFL_LSB + INFL_W;
    localparam CQ_VEC_LSB = CQ_SIZE_LSB + PTR_W;
    localparam CQ_IEN_BIT = CQ_VEC_LSB + VEC_W;
    localparam CQ_WORD_W = CQ_IEN_BIT + 1;

    // Operations
    localparam [KIND_W-1:0] OP_SQ_TAIL = 4'd0;
    localparam [KIND_W-1:0] OP_CQ_HEAD = 4'd1;
    localparam [KIND_W-1:0] OP_CREATE_SQ = 4'd2;
    localparam [KIND_W-1:0] OP_CREATE_CQ = 4'd3;
    localparam [KIND_W-1:0] OP_DELETE_SQ = 4'd4;
    localparam [KIND_W-1:0] OP_DELETE_CQ = 4'd5;
    localparam [KIND_W-1:0] OP_DEFER = 4'd6;
    localparam [KIND_W-1:0] OP_CLAIM = 4'd7;
    localparam [KIND_W-1:0] OP_CONSUME = 4'd8;
    localparam [KIND_W-1:0] OP_POST = 4'd9;
    localparam [KIND_W-1:0] OP_UNKNOWN = 4'd10;

    // Request ports
    localparam NUM_PORTS = 4;
    localparam [1:0] PORT_QOP = 2'd0;
    localparam [1:0] PORT_CLAIM = 2'd1;
    localparam [1:0] PORT_CONSUME = 2'd2;
    localparam [1:0] PORT_POST = 2'd3;

    wire                  clear = rst || ctl_clear;

    // Engine state
    reg  [ NUM_PORTS-1:0] accept_reg;
    reg  [           1:0] accept_idx_reg;
    reg                   active_reg;
    reg  [    STEP_W-1:0] step_reg;
    reg  [    KIND_W-1:0] kind_reg;
    reg                   pre_fail_reg;
    reg                   ok_reg;
    reg                   post_busy_reg;

    // Operation arguments
    reg  [     QID_W-1:0] op_qid_reg;
    reg  [     QID_W-1:0] op_cq_reg;
    reg  [     PTR_W-1:0] op_value_reg;
    reg                   op_value_high_reg;
    reg  [     CNT_W-1:0] op_count_reg;
    reg                   op_deferred_reg;
    reg                   op_deleting_reg;
    reg  [     VEC_W-1:0] op_vector_reg;
    reg                   op_ien_reg;
    reg  [     CNT_W-1:0] grant_reg;

    // Words read from the memory
    reg                   rd_valid_reg;
    reg  [WORD_SEL_W-1:0] rd_word_reg;
    reg  [     PTR_W-1:0] sq_tail_reg;
    reg  [     PTR_W-1:0] sq_fetch_reg;
    reg  [     PTR_W-1:0] sq_head_reg;
    reg  [     OUT_W-1:0] sq_out_reg;
    reg  [     PTR_W-1:0] sq_size_reg;
    reg  [     PTR_W-1:0] cq_tail_reg;
    reg  [     PTR_W-1:0] cq_head_reg;
    reg                   cq_phase_reg;
    reg  [    INFL_W-1:0] cq_infl_reg;
    reg  [     PTR_W-1:0] cq_size_reg;
    reg  [     VEC_W-1:0] cq_vector_reg;
    reg                   cq_ien_reg;
    reg  [    PAGE_W-1:0] base_reg;

    // Ring arithmetic results
    wire                  sq_db_range;
    wire                  sq_db_pass;
    wire                  cq_db_range;
    wire                  cq_db_pass;
    wire                  credit_none;
    wire                  credit_none_held;
    wire                  entries_held;
    wire [     CNT_W-1:0] grant;
    wire [     PTR_W-1:0] fetch_next;
    wire [     PTR_W-1:0] head_next;
    wire [     PTR_W-1:0] cq_tail_next;
    wire                  cq_wrap;
    wire [    ADDR_W-1:0] entry_addr;

    // Responses
    reg                   qop_rsp_valid_reg;
    reg  [     RES_W-1:0] qop_status_reg;
    reg                   claim_rsp_valid_reg;
    reg  [     CNT_W-1:0] claim_count_reg;
    reg                   consume_rsp_valid_reg;
    reg                   post_rsp_valid_reg;
    reg                   post_busy_rsp_reg;
    reg                   post_phase_reg;
    reg  [     PTR_W-1:0] post_sqhd_reg;
    reg  [     VEC_W-1:0] post_vector_reg;
    reg                   post_ien_reg;
    reg  [    ADDR_W-1:0] rsp_addr_reg;
    reg                   del_done_valid_reg;
    reg  [     QID_W-1:0] del_done_qid_reg;

    // Flag lookups and commands
    wire                  look_sq_valid;
    wire                  look_sq_deleting;
    wire                  look_cq_valid;
    wire                  look_new_cq_valid;
    wire [     QID_W-1:0] look_sq_cqid;
    wire                  cq_in_use;

    wire [ NUM_PORTS-1:0] arb_grant;
    wire [           1:0] arb_grant_idx;

    reg                   last;
    reg                   mem_ce;
    reg                   mem_we;
    reg  [     QID_W-1:0] mem_queue;
    reg  [WORD_SEL_W-1:0] mem_word;
    reg  [MEM_WORD_W-1:0] mem_wdata;
    reg                   respond_qop;
    reg                   respond_claim;
    reg                   respond_consume;
    reg                   respond_post;
    reg  [     RES_W-1:0] rsp_status;
    reg                   rsp_busy;
    reg                   load_addr;
    reg                   load_post_fields;
    reg                   decide;
    reg                   decide_ok;
    reg                   sq_create;
    reg                   sq_mark_delete;
    reg                   sq_remove;
    reg                   work_write;
    reg                   work_value;
    reg                   cq_create;
    reg                   cq_remove;
    reg                   block_write;
    reg                   block_value;
    reg                   del_done;

    // The memory read port carries words narrower than the macro
    /* verilator lint_off UNUSEDSIGNAL */
    wire [MEM_WORD_W-1:0] mem_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Grant one request port at a time
    wire [ NUM_PORTS-1:0] port_valid = {post_valid, consume_valid, claim_valid, qop_valid};
    wire                  arb_grant_valid;
    wire                  start = |(accept_reg & port_valid) && !clear;
    wire                  engine_free = !start && !(active_reg && !last);
    wire                  arb_take = engine_free && arb_grant_valid && !clear;

    rnv_rr_arb #(
        .N    (NUM_PORTS),
        .IDX_W(2)
    ) u_arb (
        .clk        (clk),
        .rst        (clear),
        .req        (port_valid),
        .advance    (arb_take),
        .grant      (arb_grant),
        .grant_idx  (arb_grant_idx),
        .grant_valid(arb_grant_valid)
    );

    assign qop_ready     = accept_reg[PORT_QOP] && !clear;
    assign claim_ready   = accept_reg[PORT_CLAIM] && !clear;
    assign consume_ready = accept_reg[PORT_CONSUME] && !clear;
    assign post_ready    = accept_reg[PORT_POST] && !clear;

    // Select the accepted request
    wire sel_qop = accept_reg[PORT_QOP];
    wire sel_claim = accept_reg[PORT_CLAIM];
    wire sel_consume = accept_reg[PORT_CONSUME];
    wire sel_post = accept_reg[PORT_POST];

    reg [QID_W-1:0] sel_qid;

    always @(*) begin
        case (accept_idx_reg)
            PORT_CLAIM:   sel_qid = claim_sqid;
            PORT_CONSUME: sel_qid = consume_sqid;
            PORT_POST:    sel_qid = post_sqid;
            default:      sel_qid = qop_qid;
        endcase
    end

    wire [ CNT_W-1:0] sel_count = sel_claim ? claim_count : consume_count;

    reg  [KIND_W-1:0] qop_kind;
    reg  [KIND_W-1:0] sel_kind;

    always @(*) begin
        case (qop_code)
            `RNV_QOP_DB_SQ_TAIL: qop_kind = OP_SQ_TAIL;
            `RNV_QOP_DB_CQ_HEAD: qop_kind = OP_CQ_HEAD;
            `RNV_QOP_CREATE_SQ:  qop_kind = OP_CREATE_SQ;
            `RNV_QOP_CREATE_CQ:  qop_kind = OP_CREATE_CQ;
            `RNV_QOP_DELETE_SQ:  qop_kind = OP_DELETE_SQ;
            `RNV_QOP_DELETE_CQ:  qop_kind = OP_DELETE_CQ;
            `RNV_QOP_DEFER:      qop_kind = OP_DEFER;
            default:             qop_kind = OP_UNKNOWN;
        endcase

        if (sel_claim) begin
            sel_kind = OP_CLAIM;
        end else if (sel_consume) begin
            sel_kind = OP_CONSUME;
        end else if (sel_post) begin
            sel_kind = OP_POST;
        end else begin
            sel_kind = qop_kind;
        end
    end

    rnv_qctx_flags u_flags (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .look_qid         (sel_qid),
        .look_new_cqid    (qop_cqid),
        .look_sq_valid    (look_sq_valid),
        .look_sq_deleting (look_sq_deleting),
        .look_cq_valid    (look_cq_valid),
        .look_new_cq_valid(look_new_cq_valid),
        .look_sq_cqid     (look_sq_cqid),
        .op_qid           (op_qid_reg),
        .op_cq            (op_cq_reg),
        .sq_create        (sq_create),
        .sq_mark_delete   (sq_mark_delete),
        .sq_remove        (sq_remove),
        .work_write       (work_write),
        .work_value       (work_value),
        .cq_create        (cq_create),
        .cq_remove        (cq_remove),
        .block_write      (block_write),
        .block_value      (block_value),
        .cq_in_use        (cq_in_use),
        .sq_ready         (sq_ready),
        .sq_cqid_flat     (sq_cqid_flat)
    );

    // Check the request against the flags
    wire             sel_qid_ok = (sel_qid < QID_LIMIT);
    wire             value_high = |qop_value[VALUE_W-1:PTR_W];
    wire             bad_size = value_high || (qop_value[PTR_W-1:0] == {PTR_W{1'b0}});

    reg              pre_fail;
    reg  [RES_W-1:0] pre_status;

    always @(*) begin
        pre_fail   = 1'b0;
        pre_status = `RNV_QRES_OK;
        if (sel_qop && !sel_qid_ok) begin
            pre_fail   = 1'b1;
            pre_status = `RNV_QRES_BAD_QID;
        end else begin
            case (sel_kind)
                OP_SQ_TAIL, OP_DELETE_SQ, OP_CLAIM: begin
                    if (!look_sq_valid || look_sq_deleting) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_QUEUE;
                    end
                end
                OP_CQ_HEAD, OP_DELETE_CQ: begin
                    if (!look_cq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_NO_QUEUE;
                    end
                end
                OP_CREATE_SQ: begin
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
                OP_CREATE_CQ: begin
                    if (look_cq_valid) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_Q_EXISTS;
                    end else if (bad_size) begin
                        pre_fail   = 1'b1;
                        pre_status = `RNV_QRES_BAD_SIZE;
                    end
                end
                OP_DEFER, OP_CONSUME, OP_POST: begin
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
    reg [QID_W-1:0] sel_cq;

    always @(*) begin
        case (sel_kind)
            OP_CQ_HEAD, OP_CREATE_CQ, OP_DELETE_CQ: sel_cq = sel_qid;
            OP_CREATE_SQ:                           sel_cq = qop_cqid;
            default:                                sel_cq = look_sq_cqid;
        endcase
    end

    // Ring arithmetic
    rnv_qctx_calc u_calc (
        .clk             (clk),
        .op_value        (op_value_reg),
        .op_value_high   (op_value_high_reg),
        .op_count        (op_count_reg),
        .op_grant        (grant_reg),
        .addr_for_post   (kind_reg == OP_POST),
        .sq_tail         (sq_tail_reg),
        .sq_fetch        (sq_fetch_reg),
        .sq_head         (sq_head_reg),
        .sq_size         (sq_size_reg),
        .cq_tail         (cq_tail_reg),
        .cq_head         (cq_head_reg),
        .cq_infl         (cq_infl_reg),
        .cq_size         (cq_size_reg),
        .base            (base_reg),
        .sq_db_range     (sq_db_range),
        .sq_db_pass      (sq_db_pass),
        .cq_db_range     (cq_db_range),
        .cq_db_pass      (cq_db_pass),
        .credit_none     (credit_none),
        .credit_none_held(credit_none_held),
        .entries_held    (entries_held),
        .grant           (grant),
        .fetch_next      (fetch_next),
        .head_next       (head_next),
        .cq_tail_next    (cq_tail_next),
        .cq_wrap         (cq_wrap),
        .entry_addr      (entry_addr)
    );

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

    wire [MEM_WORD_W-1:0] base_word = {{(MEM_WORD_W - PAGE_W) {1'b0}}, qop_base};

    // Step through the operation
    always @(*) begin
        last             = 1'b0;
        mem_ce           = 1'b0;
        mem_we           = 1'b0;
        mem_queue        = op_qid_reg;
        mem_word         = WORD_SQ_PTR;
        mem_wdata        = base_word;
        respond_qop      = 1'b0;
        respond_claim    = 1'b0;
        respond_consume  = 1'b0;
        respond_post     = 1'b0;
        rsp_status       = `RNV_QRES_OK;
        rsp_busy         = 1'b0;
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

        // Refuse or open the operation
        if (start) begin
            if (pre_fail) begin
                rsp_status      = pre_status;
                rsp_busy        = 1'b1;
                respond_qop     = sel_qop;
                respond_claim   = sel_claim;
                respond_consume = sel_consume;
                respond_post    = sel_post;
            end else begin
                mem_ce = 1'b1;
                case (sel_kind)
                    OP_SQ_TAIL, OP_DELETE_SQ, OP_CONSUME: begin
                        mem_queue = sel_qid;
                        mem_word  = WORD_SQ_PTR;
                    end
                    OP_CQ_HEAD: begin
                        mem_queue = sel_qid;
                        mem_word  = WORD_CQ_PTR;
                    end
                    OP_CREATE_SQ: begin
                        mem_we    = 1'b1;
                        mem_queue = sel_qid;
                        mem_word  = WORD_SQ_BASE;
                    end
                    OP_CREATE_CQ: begin
                        mem_we    = 1'b1;
                        mem_queue = sel_qid;
                        mem_word  = WORD_CQ_BASE;
                    end
                    OP_DEFER, OP_CLAIM, OP_POST: begin
                        mem_queue = look_sq_cqid;
                        mem_word  = WORD_CQ_PTR;
                    end
                    default: begin
                        mem_ce = 1'b0;
                    end
                endcase
            end
        end

        // Run the steps of the open operation
        if (active_reg) begin
            if (pre_fail_reg) begin
                last = 1'b1;
            end else begin
                case (kind_reg)
                    OP_SQ_TAIL: begin
                        if (step_reg == 3'd2) begin
                            decide = 1'b1;
                            decide_ok = !sq_db_range && !sq_db_pass;
                            respond_qop = 1'b1;
                            rsp_status  = sq_db_range ? `RNV_QRES_DB_RANGE :
                                          sq_db_pass ? `RNV_QRES_DB_SQ_PASS : `RNV_QRES_OK;
                        end
                        if (step_reg == 3'd3) begin
                            last = 1'b1;
                            if (ok_reg) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_word = WORD_SQ_PTR;
                                mem_wdata = sq_word(op_value_reg, sq_fetch_reg, sq_head_reg,
                                                    sq_out_reg, sq_size_reg);
                                work_write = 1'b1;
                                work_value = (op_value_reg != sq_fetch_reg);
                            end
                        end
                    end

                    OP_CQ_HEAD: begin
                        if (step_reg == 3'd2) begin
                            decide = 1'b1;
                            decide_ok = !cq_db_range && !cq_db_pass;
                            respond_qop = 1'b1;
                            rsp_status  = cq_db_range ? `RNV_QRES_DB_RANGE :
                                          cq_db_pass ? `RNV_QRES_DB_CQ_PASS : `RNV_QRES_OK;
                        end
                        if (step_reg == 3'd3) begin
                            last = 1'b1;
                            if (ok_reg) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq_reg;
                                mem_word = WORD_CQ_PTR;
                                mem_wdata = cq_word(
                                    cq_tail_reg,
                                    op_value_reg,
                                    cq_phase_reg,
                                    cq_infl_reg,
                                    cq_size_reg,
                                    cq_vector_reg,
                                    cq_ien_reg
                                );
                                block_write = 1'b1;
                            end
                        end
                    end

                    OP_CREATE_SQ: begin
                        last = 1'b1;
                        mem_ce = 1'b1;
                        mem_we = 1'b1;
                        mem_word = WORD_SQ_PTR;
                        mem_wdata = sq_word({PTR_W{1'b0}}, {PTR_W{1'b0}}, {PTR_W{1'b0}},
                                            {OUT_W{1'b0}}, op_value_reg);
                        sq_create = 1'b1;
                        respond_qop = 1'b1;
                    end

                    OP_CREATE_CQ: begin
                        last = 1'b1;
                        mem_ce = 1'b1;
                        mem_we = 1'b1;
                        mem_queue = op_cq_reg;
                        mem_word = WORD_CQ_PTR;
                        mem_wdata = cq_word(
                            {PTR_W{1'b0}},
                            {PTR_W{1'b0}},
                            1'b1,
                            {INFL_W{1'b0}},
                            op_value_reg,
                            op_vector_reg,
                            op_ien_reg
                        );
                        cq_create = 1'b1;
                        respond_qop = 1'b1;
                    end

                    OP_DELETE_SQ: begin
                        if (step_reg == 3'd2) begin
                            last        = 1'b1;
                            respond_qop = 1'b1;
                            if (sq_out_reg == {OUT_W{1'b0}}) begin
                                sq_remove = 1'b1;
                                del_done  = 1'b1;
                            end else begin
                                sq_mark_delete = 1'b1;
                            end
                        end
                    end

                    OP_DELETE_CQ: begin
                        last        = 1'b1;
                        respond_qop = 1'b1;
                        if (cq_in_use) begin
                            rsp_status = `RNV_QRES_CQ_IN_USE;
                        end else begin
                            cq_remove = 1'b1;
                        end
                    end

                    OP_DEFER: begin
                        if (step_reg == 3'd2) begin
                            decide      = 1'b1;
                            decide_ok   = (cq_infl_reg != {INFL_W{1'b0}});
                            respond_qop = 1'b1;
                            rsp_status  = decide_ok ? `RNV_QRES_OK : `RNV_QRES_NOT_OUT;
                        end
                        if (step_reg == 3'd3) begin
                            last = 1'b1;
                            if (ok_reg) begin
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq_reg;
                                mem_word = WORD_CQ_PTR;
                                mem_wdata = cq_word(
                                    cq_tail_reg,
                                    cq_head_reg,
                                    cq_phase_reg,
                                    cq_infl_reg - INFL_ONE,
                                    cq_size_reg,
                                    cq_vector_reg,
                                    cq_ien_reg
                                );
                                block_write = 1'b1;
                            end
                        end
                    end

                    OP_CLAIM: begin
                        case (step_reg)
                            3'd1: begin
                                mem_ce   = 1'b1;
                                mem_word = WORD_SQ_PTR;
                            end
                            3'd2: begin
                                mem_ce   = 1'b1;
                                mem_word = WORD_SQ_BASE;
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
                                if (grant_reg == {CNT_W{1'b0}}) begin
                                    last = 1'b1;
                                end else begin
                                    mem_ce = 1'b1;
                                    mem_we = 1'b1;
                                    mem_word = WORD_SQ_PTR;
                                    mem_wdata = sq_word(
                                        sq_tail_reg,
                                        fetch_next,
                                        sq_head_reg,
                                        sq_out_reg + {{(OUT_W - CNT_W) {1'b0}}, grant_reg},
                                        sq_size_reg
                                    );
                                    work_write = 1'b1;
                                    work_value = (sq_tail_reg != fetch_next);
                                end
                            end
                            3'd6: begin
                                last = 1'b1;
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_queue = op_cq_reg;
                                mem_word = WORD_CQ_PTR;
                                mem_wdata = cq_word(
                                    cq_tail_reg,
                                    cq_head_reg,
                                    cq_phase_reg,
                                    cq_infl_reg + {{(INFL_W - CNT_W) {1'b0}}, grant_reg},
                                    cq_size_reg,
                                    cq_vector_reg,
                                    cq_ien_reg
                                );
                            end
                            default: begin
                            end
                        endcase
                    end

                    OP_CONSUME: begin
                        if (step_reg == 3'd3) begin
                            last = 1'b1;
                            mem_ce = 1'b1;
                            mem_we = 1'b1;
                            mem_word = WORD_SQ_PTR;
                            mem_wdata = sq_word(sq_tail_reg, sq_fetch_reg, head_next, sq_out_reg,
                                                sq_size_reg);
                            respond_consume = 1'b1;
                        end
                    end

                    OP_POST: begin
                        case (step_reg)
                            3'd1: begin
                                mem_ce    = 1'b1;
                                mem_queue = op_cq_reg;
                                mem_word  = WORD_CQ_BASE;
                            end
                            3'd2: begin
                                mem_ce   = 1'b1;
                                mem_word = WORD_SQ_PTR;
                            end
                            3'd3: begin
                                respond_post     = 1'b1;
                                rsp_busy         = op_deferred_reg && credit_none;
                                load_addr        = 1'b1;
                                load_post_fields = 1'b1;
                            end
                            3'd4: begin
                                if (post_busy_reg) begin
                                    last = 1'b1;
                                end else begin
                                    mem_ce = 1'b1;
                                    mem_we = 1'b1;
                                    mem_queue = op_cq_reg;
                                    mem_word = WORD_CQ_PTR;
                                    mem_wdata = cq_word(
                                        cq_tail_next,
                                        cq_head_reg,
                                        cq_phase_reg ^ cq_wrap,
                                        op_deferred_reg ? cq_infl_reg : (cq_infl_reg - INFL_ONE),
                                        cq_size_reg,
                                        cq_vector_reg,
                                        cq_ien_reg
                                    );
                                end
                            end
                            3'd5: begin
                                last = 1'b1;
                                mem_ce = 1'b1;
                                mem_we = 1'b1;
                                mem_word = WORD_SQ_PTR;
                                mem_wdata = sq_word(
                                    sq_tail_reg,
                                    sq_fetch_reg,
                                    sq_head_reg,
                                    sq_out_reg - OUT_ONE,
                                    sq_size_reg
                                );
                                if (op_deleting_reg && (sq_out_reg == OUT_ONE)) begin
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

    // Sequence operations
    always @(posedge clk) begin
        if (clear) begin
            accept_reg     <= {NUM_PORTS{1'b0}};
            accept_idx_reg <= PORT_QOP;
            active_reg     <= 1'b0;
            step_reg       <= {STEP_W{1'b0}};
            kind_reg       <= OP_UNKNOWN;
            pre_fail_reg   <= 1'b0;
            ok_reg         <= 1'b0;
            post_busy_reg  <= 1'b0;
            rd_valid_reg   <= 1'b0;
            op_qid_reg     <= {QID_W{1'b0}};
            op_cq_reg      <= {QID_W{1'b0}};
        end else begin
            accept_reg <= arb_take ? arb_grant : {NUM_PORTS{1'b0}};
            if (arb_take) begin
                accept_idx_reg <= arb_grant_idx;
            end
            rd_valid_reg <= mem_ce && !mem_we;

            if (start) begin
                active_reg   <= 1'b1;
                step_reg     <= 3'd1;
                kind_reg     <= sel_kind;
                pre_fail_reg <= pre_fail;
                op_qid_reg   <= sel_qid;
                op_cq_reg    <= sel_cq;
            end else if (active_reg) begin
                if (last) begin
                    active_reg <= 1'b0;
                end
                step_reg <= step_reg + 3'd1;
            end

            if (decide) begin
                ok_reg <= decide_ok;
            end
            if (respond_post) begin
                post_busy_reg <= rsp_busy;
            end
        end
    end

    // Keep the operation arguments
    always @(posedge clk) begin
        if (start) begin
            op_value_reg      <= qop_value[PTR_W-1:0];
            op_value_high_reg <= value_high;
            op_count_reg      <= sel_count;
            op_deferred_reg   <= post_deferred;
            op_deleting_reg   <= look_sq_deleting;
            op_vector_reg     <= qop_vector;
            op_ien_reg        <= qop_ien;
        end
        if (respond_claim) begin
            grant_reg <= grant;
        end
    end

    // Capture words read in the previous cycle
    always @(posedge clk) begin
        rd_word_reg <= mem_word;
        if (rd_valid_reg) begin
            case (rd_word_reg)
                WORD_SQ_PTR: begin
                    sq_tail_reg  <= mem_rdata[SQ_TAIL_LSB+:PTR_W];
                    sq_fetch_reg <= mem_rdata[SQ_FETCH_LSB+:PTR_W];
                    sq_head_reg  <= mem_rdata[SQ_HEAD_LSB+:PTR_W];
                    sq_out_reg   <= mem_rdata[SQ_OUT_LSB+:OUT_W];
                    sq_size_reg  <= mem_rdata[SQ_SIZE_LSB+:PTR_W];
                end
                WORD_CQ_PTR: begin
                    cq_tail_reg   <= mem_rdata[CQ_TAIL_LSB+:PTR_W];
                    cq_head_reg   <= mem_rdata[CQ_HEAD_LSB+:PTR_W];
                    cq_phase_reg  <= mem_rdata[CQ_PHASE_BIT];
                    cq_infl_reg   <= mem_rdata[CQ_INFL_LSB+:INFL_W];
                    cq_size_reg   <= mem_rdata[CQ_SIZE_LSB+:PTR_W];
                    cq_vector_reg <= mem_rdata[CQ_VEC_LSB+:VEC_W];
                    cq_ien_reg    <= mem_rdata[CQ_IEN_BIT];
                end
                default: begin
                    base_reg <= mem_rdata[PAGE_W-1:0];
                end
            endcase
        end
    end

    rnv_ram_sp #(
        .DEPTH (MEM_DEPTH),
        .WIDTH (MEM_WORD_W),
        .ADDR_W(MEM_ADDR_W)
    ) u_ram (
        .clk  (clk),
        .ce   (mem_ce),
        .we   (mem_we),
        .addr ({mem_queue, mem_word}),
        .wdata(mem_wdata),
        .rdata(mem_rdata)
    );

    // Drive response pulses
    always @(posedge clk) begin
        if (clear) begin
            qop_rsp_valid_reg     <= 1'b0;
            claim_rsp_valid_reg   <= 1'b0;
            consume_rsp_valid_reg <= 1'b0;
            post_rsp_valid_reg    <= 1'b0;
            del_done_valid_reg    <= 1'b0;
        end else begin
            qop_rsp_valid_reg     <= respond_qop;
            claim_rsp_valid_reg   <= respond_claim;
            consume_rsp_valid_reg <= respond_consume;
            post_rsp_valid_reg    <= respond_post;
            del_done_valid_reg    <= del_done;
        end
    end

    // Load response payloads
    // A refused claim reports no entries and a refused post reports busy, with the
    // other fields left as they were.
    always @(posedge clk) begin
        if (respond_qop) begin
            qop_status_reg <= rsp_status;
        end
        if (respond_claim) begin
            claim_count_reg <= start ? {CNT_W{1'b0}} : grant;
        end
        if (respond_post) begin
            post_busy_rsp_reg <= rsp_busy;
        end
        if (load_addr) begin
            rsp_addr_reg <= entry_addr;
        end
        if (load_post_fields) begin
            post_phase_reg  <= cq_phase_reg;
            post_sqhd_reg   <= mem_rdata[SQ_HEAD_LSB+:PTR_W];
            post_vector_reg <= cq_vector_reg;
            post_ien_reg    <= cq_ien_reg;
        end
        if (del_done) begin
            del_done_qid_reg <= op_qid_reg;
        end
    end

    assign qop_rsp_valid     = qop_rsp_valid_reg && !rst;
    assign qop_rsp_status    = qop_status_reg;
    assign claim_rsp_valid   = claim_rsp_valid_reg && !rst;
    assign claim_rsp_count   = claim_count_reg;
    assign claim_rsp_addr    = rsp_addr_reg;
    assign consume_rsp_valid = consume_rsp_valid_reg && !rst;
    assign post_rsp_valid    = post_rsp_valid_reg && !rst;
    assign post_rsp_busy     = post_busy_rsp_reg;
    assign post_rsp_addr     = rsp_addr_reg;
    assign post_rsp_phase    = post_phase_reg;
    assign post_rsp_sqhd     = post_sqhd_reg;
    assign post_rsp_vector   = post_vector_reg;
    assign post_rsp_ien      = post_ien_reg;
    assign sq_del_done_valid = del_done_valid_reg && !rst;
    assign sq_del_done_qid   = del_done_qid_reg;

endmodule
