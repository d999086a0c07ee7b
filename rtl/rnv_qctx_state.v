// Queue context sequencer state
`include "rnv_defs.vh"

module rnv_qctx_state (
    input  wire                        clk,
    input  wire                        clear,
    input  wire                        arb_take,
    input  wire [                 3:0] arb_grant,
    input  wire [                 1:0] arb_grant_idx,
    input  wire                        start,
    input  wire                        last,
    input  wire [  `RNV_QCTX_OP_W-1:0] sel_kind,
    input  wire                        pre_fail,
    input  wire [      `RNV_QID_W-1:0] sel_qid,
    input  wire [      `RNV_QID_W-1:0] sel_cq,
    input  wire [                 2:0] sel_count,
    input  wire [     `RNV_QPTR_W-1:0] qop_value_low,
    input  wire                        value_high,
    input  wire                        post_deferred,
    input  wire                        look_sq_deleting,
    input  wire [      `RNV_VEC_W-1:0] qop_vector,
    input  wire                        qop_ien,
    input  wire                        decide,
    input  wire                        decide_ok,
    input  wire                        respond_claim,
    input  wire                        respond_post,
    input  wire                        rsp_busy,
    input  wire [                 2:0] grant,
    input  wire                        mem_ce,
    input  wire                        mem_we,
    input  wire [`RNV_QCTX_WORD_W-1:0] mem_word,
    // The memory read port carries words narrower than the macro
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                63:0] mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                 3:0] accept,
    output wire [                 1:0] accept_idx,
    output wire                        active,
    output wire [                 2:0] op_step,
    output wire [  `RNV_QCTX_OP_W-1:0] op_kind,
    output wire                        op_refused,
    output wire                        op_ok,
    output wire                        post_busy,
    output wire [      `RNV_QID_W-1:0] op_qid,
    output wire [      `RNV_QID_W-1:0] op_cq,
    output wire [     `RNV_QPTR_W-1:0] op_value,
    output wire                        op_value_high,
    output wire [                 2:0] op_count,
    output wire                        op_deferred,
    output wire                        op_deleting,
    output wire [      `RNV_VEC_W-1:0] op_vector,
    output wire                        op_ien,
    output wire [                 2:0] op_grant,
    output wire [     `RNV_QPTR_W-1:0] sq_tail,
    output wire [     `RNV_QPTR_W-1:0] sq_fetch,
    output wire [     `RNV_QPTR_W-1:0] sq_head,
    output wire [   `RNV_SQ_OUT_W-1:0] sq_out,
    output wire [     `RNV_QPTR_W-1:0] sq_size,
    output wire [     `RNV_QPTR_W-1:0] cq_tail,
    output wire [     `RNV_QPTR_W-1:0] cq_head,
    output wire                        cq_phase,
    output wire [  `RNV_CQ_INFL_W-1:0] cq_infl,
    output wire [     `RNV_QPTR_W-1:0] cq_size,
    output wire [      `RNV_VEC_W-1:0] cq_vector,
    output wire                        cq_ien,
    output wire [     `RNV_PAGE_W-1:0] base,
    output wire [     `RNV_QPTR_W-1:0] rd_sq_head
);

    localparam QID_W = `RNV_QID_W;
    localparam PTR_W = `RNV_QPTR_W;
    localparam OUT_W = `RNV_SQ_OUT_W;
    localparam INFL_W = `RNV_CQ_INFL_W;
    localparam PAGE_W = `RNV_PAGE_W;
    localparam VEC_W = `RNV_VEC_W;
    localparam CNT_W = 3;
    localparam STEP_W = 3;
    localparam KIND_W = `RNV_QCTX_OP_W;
    localparam WORD_SEL_W = `RNV_QCTX_WORD_W;
    localparam NUM_PORTS = 4;
    localparam [1:0] PORT_QOP = 2'd0;

    // SQ pointer word
    localparam SQ_TAIL_LSB = 0;
    localparam SQ_FETCH_LSB = SQ_TAIL_LSB + PTR_W;
    localparam SQ_HEAD_LSB = SQ_FETCH_LSB + PTR_W;
    localparam SQ_OUT_LSB = SQ_HEAD_LSB + PTR_W;
    localparam SQ_SIZE_LSB = SQ_OUT_LSB + OUT_W;

    // CQ pointer word
    localparam CQ_TAIL_LSB = 0;
    localparam CQ_HEAD_LSB = CQ_TAIL_LSB + PTR_W;
    localparam CQ_PHASE_BIT = CQ_HEAD_LSB + PTR_W;
    localparam CQ_INFL_LSB = CQ_PHASE_BIT + 1;
    localparam CQ_SIZE_LSB = CQ_INFL_LSB + INFL_W;
    localparam CQ_VEC_LSB = CQ_SIZE_LSB + PTR_W;
    localparam CQ_IEN_BIT = CQ_VEC_LSB + VEC_W;

    // Engine state
    reg [ NUM_PORTS-1:0] accept_reg;
    reg [           1:0] accept_idx_reg;
    reg                  active_reg;
    reg [    STEP_W-1:0] step_reg;
    reg [    KIND_W-1:0] kind_reg;
    reg                  pre_fail_reg;
    reg                  ok_reg;
    reg                  post_busy_reg;

    // Operation arguments
    reg [     QID_W-1:0] op_qid_reg;
    reg [     QID_W-1:0] op_cq_reg;
    reg [     PTR_W-1:0] op_value_reg;
    reg                  op_value_high_reg;
    reg [     CNT_W-1:0] op_count_reg;
    reg                  op_deferred_reg;
    reg                  op_deleting_reg;
    reg [     VEC_W-1:0] op_vector_reg;
    reg                  op_ien_reg;
    reg [     CNT_W-1:0] grant_reg;

    // Words read from the memory
    reg                  rd_valid_reg;
    reg [WORD_SEL_W-1:0] rd_word_reg;
    reg [     PTR_W-1:0] sq_tail_reg;
    reg [     PTR_W-1:0] sq_fetch_reg;
    reg [     PTR_W-1:0] sq_head_reg;
    reg [     OUT_W-1:0] sq_out_reg;
    reg [     PTR_W-1:0] sq_size_reg;
    reg [     PTR_W-1:0] cq_tail_reg;
    reg [     PTR_W-1:0] cq_head_reg;
    reg                  cq_phase_reg;
    reg [    INFL_W-1:0] cq_infl_reg;
    reg [     PTR_W-1:0] cq_size_reg;
    reg [     VEC_W-1:0] cq_vector_reg;
    reg                  cq_ien_reg;
    reg [    PAGE_W-1:0] base_reg;

    // Sequence operations
    always @(posedge clk) begin
        if (clear) begin
            accept_reg     <= {NUM_PORTS{1'b0}};
            accept_idx_reg <= PORT_QOP;
            active_reg     <= 1'b0;
            step_reg       <= {STEP_W{1'b0}};
            kind_reg       <= `RNV_QCTX_OP_UNKNOWN;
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
            op_value_reg      <= qop_value_low;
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
                `RNV_QCTX_WORD_SQ_PTR: begin
                    sq_tail_reg  <= mem_rdata[SQ_TAIL_LSB+:PTR_W];
                    sq_fetch_reg <= mem_rdata[SQ_FETCH_LSB+:PTR_W];
                    sq_head_reg  <= mem_rdata[SQ_HEAD_LSB+:PTR_W];
                    sq_out_reg   <= mem_rdata[SQ_OUT_LSB+:OUT_W];
                    sq_size_reg  <= mem_rdata[SQ_SIZE_LSB+:PTR_W];
                end
                `RNV_QCTX_WORD_CQ_PTR: begin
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

    assign accept        = accept_reg;
    assign accept_idx    = accept_idx_reg;
    assign active        = active_reg;
    assign op_step       = step_reg;
    assign op_kind       = kind_reg;
    assign op_refused    = pre_fail_reg;
    assign op_ok         = ok_reg;
    assign post_busy     = post_busy_reg;
    assign op_qid        = op_qid_reg;
    assign op_cq         = op_cq_reg;
    assign op_value      = op_value_reg;
    assign op_value_high = op_value_high_reg;
    assign op_count      = op_count_reg;
    assign op_deferred   = op_deferred_reg;
    assign op_deleting   = op_deleting_reg;
    assign op_vector     = op_vector_reg;
    assign op_ien        = op_ien_reg;
    assign op_grant      = grant_reg;
    assign sq_tail       = sq_tail_reg;
    assign sq_fetch      = sq_fetch_reg;
    assign sq_head       = sq_head_reg;
    assign sq_out        = sq_out_reg;
    assign sq_size       = sq_size_reg;
    assign cq_tail       = cq_tail_reg;
    assign cq_head       = cq_head_reg;
    assign cq_phase      = cq_phase_reg;
    assign cq_infl       = cq_infl_reg;
    assign cq_size       = cq_size_reg;
    assign cq_vector     = cq_vector_reg;
    assign cq_ien        = cq_ien_reg;
    assign base          = base_reg;

    // The post reports the SQ head of the word on the read port
    assign rd_sq_head    = mem_rdata[SQ_HEAD_LSB+:PTR_W];

endmodule
