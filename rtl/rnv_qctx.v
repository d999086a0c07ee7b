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

    localparam QID_W = `RNV_QID_W;
    localparam PTR_W = `RNV_QPTR_W;
    localparam OUT_W = `RNV_SQ_OUT_W;
    localparam INFL_W = `RNV_CQ_INFL_W;
    localparam PAGE_W = `RNV_PAGE_W;
    localparam ADDR_W = `RNV_ADDR_W;
    localparam VEC_W = `RNV_VEC_W;
    localparam RES_W = `RNV_QRES_W;
    localparam CNT_W = 3;
    localparam STEP_W = 3;
    localparam KIND_W = `RNV_QCTX_OP_W;

    // Memory
    localparam MEM_DEPTH = 256;
    localparam MEM_WORD_W = 64;
    localparam MEM_ADDR_W = 8;
    localparam WORD_SEL_W = `RNV_QCTX_WORD_W;

    // Request ports
    localparam NUM_PORTS = 4;
    localparam [1:0] PORT_QOP = 2'd0;
    localparam [1:0] PORT_CLAIM = 2'd1;
    localparam [1:0] PORT_CONSUME = 2'd2;
    localparam [1:0] PORT_POST = 2'd3;

    wire                  clear = rst || ctl_clear;

    // Sequencer state
    wire [ NUM_PORTS-1:0] accept;
    wire [           1:0] accept_idx;
    wire                  active;
    wire [    STEP_W-1:0] op_step;
    wire [    KIND_W-1:0] op_kind;
    wire                  op_refused;
    wire                  op_ok;
    wire                  post_busy;

    // Operation arguments
    wire [     QID_W-1:0] op_qid;
    wire [     QID_W-1:0] op_cq;
    wire [     PTR_W-1:0] op_value;
    wire                  op_value_high;
    wire [     CNT_W-1:0] op_count;
    wire                  op_deferred;
    wire                  op_deleting;
    wire [     VEC_W-1:0] op_vector;
    wire                  op_ien;
    wire [     CNT_W-1:0] op_grant;

    // Words read from the memory
    wire [     PTR_W-1:0] sq_tail;
    wire [     PTR_W-1:0] sq_fetch;
    wire [     PTR_W-1:0] sq_head;
    wire [     OUT_W-1:0] sq_out;
    wire [     PTR_W-1:0] sq_size;
    wire [     PTR_W-1:0] cq_tail;
    wire [     PTR_W-1:0] cq_head;
    wire                  cq_phase;
    wire [    INFL_W-1:0] cq_infl;
    wire [     PTR_W-1:0] cq_size;
    wire [     VEC_W-1:0] cq_vector;
    wire                  cq_ien;
    wire [    PAGE_W-1:0] base;
    wire [     PTR_W-1:0] rd_sq_head;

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

    // Flag lookups
    wire                  look_sq_valid;
    wire                  look_sq_deleting;
    wire                  look_cq_valid;
    wire                  look_new_cq_valid;
    wire [     QID_W-1:0] look_sq_cqid;
    wire                  cq_in_use;

    // Request check
    wire [    KIND_W-1:0] sel_kind;
    wire [     QID_W-1:0] sel_cq;
    wire                  pre_fail;
    wire                  value_high;

    // Step 0 access and refusal
    wire                  open_mem_ce;
    wire                  open_mem_we;
    wire [     QID_W-1:0] open_mem_queue;
    wire [WORD_SEL_W-1:0] open_mem_word;
    wire [MEM_WORD_W-1:0] open_mem_wdata;
    wire                  open_respond_qop;
    wire                  open_respond_claim;
    wire                  open_respond_consume;
    wire                  open_respond_post;
    wire [     RES_W-1:0] open_rsp_status;
    wire                  open_rsp_busy;

    // Sequencer commands
    wire                  last;
    wire                  mem_ce;
    wire                  mem_we;
    wire [     QID_W-1:0] mem_queue;
    wire [WORD_SEL_W-1:0] mem_word;
    wire [MEM_WORD_W-1:0] mem_wdata;
    wire [MEM_WORD_W-1:0] mem_rdata;
    wire                  respond_qop;
    wire                  respond_claim;
    wire                  respond_consume;
    wire                  respond_post;
    wire [     RES_W-1:0] rsp_status;
    wire                  rsp_busy;
    wire                  load_addr;
    wire                  load_post_fields;
    wire                  decide;
    wire                  decide_ok;
    wire                  sq_create;
    wire                  sq_mark_delete;
    wire                  sq_remove;
    wire                  work_write;
    wire                  work_value;
    wire                  cq_create;
    wire                  cq_remove;
    wire                  block_write;
    wire                  block_value;
    wire                  del_done;

    wire [ NUM_PORTS-1:0] arb_grant;
    wire [           1:0] arb_grant_idx;

    // Grant one request port at a time
    wire [ NUM_PORTS-1:0] port_valid = {post_valid, consume_valid, claim_valid, qop_valid};
    wire                  arb_grant_valid;
    wire                  start = |(accept & port_valid) && !clear;
    wire                  engine_free = !start && !(active && !last);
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

    assign qop_ready     = accept[PORT_QOP] && !clear;
    assign claim_ready   = accept[PORT_CLAIM] && !clear;
    assign consume_ready = accept[PORT_CONSUME] && !clear;
    assign post_ready    = accept[PORT_POST] && !clear;

    // Select the accepted request
    wire sel_qop = accept[PORT_QOP];
    wire sel_claim = accept[PORT_CLAIM];
    wire sel_consume = accept[PORT_CONSUME];
    wire sel_post = accept[PORT_POST];

    reg [QID_W-1:0] sel_qid;

    always @(*) begin
        case (accept_idx)
            PORT_CLAIM:   sel_qid = claim_sqid;
            PORT_CONSUME: sel_qid = consume_sqid;
            PORT_POST:    sel_qid = post_sqid;
            default:      sel_qid = qop_qid;
        endcase
    end

    wire [CNT_W-1:0] sel_count = sel_claim ? claim_count : consume_count;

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
        .op_qid           (op_qid),
        .op_cq            (op_cq),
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

    // Check the request and open the operation
    rnv_qctx_open u_open (
        .start               (start),
        .sel_qop             (sel_qop),
        .sel_claim           (sel_claim),
        .sel_consume         (sel_consume),
        .sel_post            (sel_post),
        .sel_qid             (sel_qid),
        .qop_code            (qop_code),
        .qop_value           (qop_value),
        .qop_base            (qop_base),
        .qop_cqid            (qop_cqid),
        .look_sq_valid       (look_sq_valid),
        .look_sq_deleting    (look_sq_deleting),
        .look_cq_valid       (look_cq_valid),
        .look_new_cq_valid   (look_new_cq_valid),
        .look_sq_cqid        (look_sq_cqid),
        .op_qid              (op_qid),
        .sel_kind            (sel_kind),
        .sel_cq              (sel_cq),
        .pre_fail            (pre_fail),
        .value_high          (value_high),
        .open_mem_ce         (open_mem_ce),
        .open_mem_we         (open_mem_we),
        .open_mem_queue      (open_mem_queue),
        .open_mem_word       (open_mem_word),
        .open_mem_wdata      (open_mem_wdata),
        .open_respond_qop    (open_respond_qop),
        .open_respond_claim  (open_respond_claim),
        .open_respond_consume(open_respond_consume),
        .open_respond_post   (open_respond_post),
        .open_rsp_status     (open_rsp_status),
        .open_rsp_busy       (open_rsp_busy)
    );

    // Ring arithmetic
    rnv_qctx_calc u_calc (
        .clk             (clk),
        .op_value        (op_value),
        .op_value_high   (op_value_high),
        .op_count        (op_count),
        .op_grant        (op_grant),
        .addr_for_post   (op_kind == `RNV_QCTX_OP_POST),
        .sq_tail         (sq_tail),
        .sq_fetch        (sq_fetch),
        .sq_head         (sq_head),
        .sq_size         (sq_size),
        .cq_tail         (cq_tail),
        .cq_head         (cq_head),
        .cq_infl         (cq_infl),
        .cq_size         (cq_size),
        .base            (base),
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

    // Step through the operation
    rnv_qctx_step u_step (
        .active              (active),
        .op_refused          (op_refused),
        .op_kind             (op_kind),
        .op_step             (op_step),
        .op_ok               (op_ok),
        .post_busy           (post_busy),
        .op_cq               (op_cq),
        .op_value            (op_value),
        .op_deferred         (op_deferred),
        .op_deleting         (op_deleting),
        .op_vector           (op_vector),
        .op_ien              (op_ien),
        .op_grant            (op_grant),
        .sq_tail             (sq_tail),
        .sq_fetch            (sq_fetch),
        .sq_head             (sq_head),
        .sq_out              (sq_out),
        .sq_size             (sq_size),
        .cq_tail             (cq_tail),
        .cq_head             (cq_head),
        .cq_phase            (cq_phase),
        .cq_infl             (cq_infl),
        .cq_size             (cq_size),
        .cq_vector           (cq_vector),
        .cq_ien              (cq_ien),
        .sq_db_range         (sq_db_range),
        .sq_db_pass          (sq_db_pass),
        .cq_db_range         (cq_db_range),
        .cq_db_pass          (cq_db_pass),
        .credit_none         (credit_none),
        .credit_none_held    (credit_none_held),
        .entries_held        (entries_held),
        .fetch_next          (fetch_next),
        .head_next           (head_next),
        .cq_tail_next        (cq_tail_next),
        .cq_wrap             (cq_wrap),
        .cq_in_use           (cq_in_use),
        .open_mem_ce         (open_mem_ce),
        .open_mem_we         (open_mem_we),
        .open_mem_queue      (open_mem_queue),
        .open_mem_word       (open_mem_word),
        .open_mem_wdata      (open_mem_wdata),
        .open_respond_qop    (open_respond_qop),
        .open_respond_claim  (open_respond_claim),
        .open_respond_consume(open_respond_consume),
        .open_respond_post   (open_respond_post),
        .open_rsp_status     (open_rsp_status),
        .open_rsp_busy       (open_rsp_busy),
        .last                (last),
        .mem_ce              (mem_ce),
        .mem_we              (mem_we),
        .mem_queue           (mem_queue),
        .mem_word            (mem_word),
        .mem_wdata           (mem_wdata),
        .respond_qop         (respond_qop),
        .respond_claim       (respond_claim),
        .respond_consume     (respond_consume),
        .respond_post        (respond_post),
        .rsp_status          (rsp_status),
        .rsp_busy            (rsp_busy),
        .load_addr           (load_addr),
        .load_post_fields    (load_post_fields),
        .decide              (decide),
        .decide_ok           (decide_ok),
        .sq_create           (sq_create),
        .sq_mark_delete      (sq_mark_delete),
        .sq_remove           (sq_remove),
        .work_write          (work_write),
        .work_value          (work_value),
        .cq_create           (cq_create),
        .cq_remove           (cq_remove),
        .block_write         (block_write),
        .block_value         (block_value),
        .del_done            (del_done)
    );

    // Hold the sequencer state and the words read
    rnv_qctx_state u_state (
        .clk             (clk),
        .clear           (clear),
        .arb_take        (arb_take),
        .arb_grant       (arb_grant),
        .arb_grant_idx   (arb_grant_idx),
        .start           (start),
        .last            (last),
        .sel_kind        (sel_kind),
        .pre_fail        (pre_fail),
        .sel_qid         (sel_qid),
        .sel_cq          (sel_cq),
        .sel_count       (sel_count),
        .qop_value_low   (qop_value[PTR_W-1:0]),
        .value_high      (value_high),
        .post_deferred   (post_deferred),
        .look_sq_deleting(look_sq_deleting),
        .qop_vector      (qop_vector),
        .qop_ien         (qop_ien),
        .decide          (decide),
        .decide_ok       (decide_ok),
        .respond_claim   (respond_claim),
        .respond_post    (respond_post),
        .rsp_busy        (rsp_busy),
        .grant           (grant),
        .mem_ce          (mem_ce),
        .mem_we          (mem_we),
        .mem_word        (mem_word),
        .mem_rdata       (mem_rdata),
        .accept          (accept),
        .accept_idx      (accept_idx),
        .active          (active),
        .op_step         (op_step),
        .op_kind         (op_kind),
        .op_refused      (op_refused),
        .op_ok           (op_ok),
        .post_busy       (post_busy),
        .op_qid          (op_qid),
        .op_cq           (op_cq),
        .op_value        (op_value),
        .op_value_high   (op_value_high),
        .op_count        (op_count),
        .op_deferred     (op_deferred),
        .op_deleting     (op_deleting),
        .op_vector       (op_vector),
        .op_ien          (op_ien),
        .op_grant        (op_grant),
        .sq_tail         (sq_tail),
        .sq_fetch        (sq_fetch),
        .sq_head         (sq_head),
        .sq_out          (sq_out),
        .sq_size         (sq_size),
        .cq_tail         (cq_tail),
        .cq_head         (cq_head),
        .cq_phase        (cq_phase),
        .cq_infl         (cq_infl),
        .cq_size         (cq_size),
        .cq_vector       (cq_vector),
        .cq_ien          (cq_ien),
        .base            (base),
        .rd_sq_head      (rd_sq_head)
    );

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
            post_phase_reg  <= cq_phase;
            post_sqhd_reg   <= rd_sq_head;
            post_vector_reg <= cq_vector;
            post_ien_reg    <= cq_ien;
        end
        if (del_done) begin
            del_done_qid_reg <= op_qid;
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
