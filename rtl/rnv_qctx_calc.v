// Queue context ring arithmetic
`include "rnv_defs.vh"

module rnv_qctx_calc (
    input  wire                      clk,
    input  wire [   `RNV_QPTR_W-1:0] op_value,
    input  wire                      op_value_high,
    input  wire [               2:0] op_count,
    input  wire [               2:0] op_grant,
    input  wire                      addr_for_post,
    input  wire [   `RNV_QPTR_W-1:0] sq_tail,
    input  wire [   `RNV_QPTR_W-1:0] sq_fetch,
    input  wire [   `RNV_QPTR_W-1:0] sq_head,
    input  wire [   `RNV_QPTR_W-1:0] sq_size,
    input  wire [   `RNV_QPTR_W-1:0] cq_tail,
    input  wire [   `RNV_QPTR_W-1:0] cq_head,
    input  wire [`RNV_CQ_INFL_W-1:0] cq_infl,
    input  wire [   `RNV_QPTR_W-1:0] cq_size,
    input  wire [   `RNV_PAGE_W-1:0] base,
    output wire                      sq_db_range,
    output wire                      sq_db_pass,
    output wire                      cq_db_range,
    output wire                      cq_db_pass,
    output wire                      credit_none,
    output wire                      credit_none_held,
    output wire                      entries_held,
    output wire [               2:0] grant,
    output wire [   `RNV_QPTR_W-1:0] fetch_next,
    output wire [   `RNV_QPTR_W-1:0] head_next,
    output wire [   `RNV_QPTR_W-1:0] cq_tail_next,
    output wire                      cq_wrap,
    output wire [   `RNV_ADDR_W-1:0] entry_addr
);

    localparam PTR_W = `RNV_QPTR_W;
    localparam INFL_W = `RNV_CQ_INFL_W;
    localparam PAGE_W = `RNV_PAGE_W;
    localparam ADDR_W = `RNV_ADDR_W;
    localparam CNT_W = 3;
    localparam CALC_W = PTR_W + 2;
    localparam [CNT_W-1:0] GRANT_MAX = 3'd4;
    localparam [CNT_W-1:0] CNT_ONE = 3'd1;
    localparam [PTR_W-1:0] PTR_ONE = 1;
    localparam [PTR_W-1:0] PTR_NEAR = 3;
    localparam [PTR_W-1:0] PTR_FOUR = 4;

    // Host addresses of entries
    localparam PAGE_OFFSET_W = ADDR_W - PAGE_W;
    localparam SQE_SHIFT = 6;
    localparam CQE_SHIFT = 4;
    localparam SQE_PAGE_LOG = PAGE_OFFSET_W - SQE_SHIFT;
    localparam CQE_PAGE_LOG = PAGE_OFFSET_W - CQE_SHIFT;
    localparam PAGE_STEP_W = PTR_W - SQE_PAGE_LOG;

    // SQ stage
    reg [ CNT_W-1:0] sa_avail_reg;
    reg [ CNT_W-1:0] sa_page_room_reg;
    reg              sa_end_near_reg;
    reg [       1:0] sa_end_low_reg;
    reg              sa_room_near_reg;
    reg [       1:0] sa_room_low_reg;

    // CQ stages
    reg [CALC_W-1:0] ca_used_reg;
    reg [CALC_W-1:0] ca_spare_reg;
    reg [CALC_W-1:0] ca_gap_reg;
    reg              ca_wrap_reg;
    reg [ PTR_W-1:0] ca_tail_next_reg;
    reg [ CNT_W-1:0] cb_credit_reg;
    reg              cb_none_reg;

    // Check doorbell values against the ring
    assign sq_db_range = op_value_high || (op_value > sq_size);
    assign sq_db_pass = (sq_head <= sq_tail) ?
        ((op_value >= sq_head) && (op_value < sq_tail)) :
        ((op_value >= sq_head) || (op_value < sq_tail));
    assign cq_db_range = op_value_high || (op_value > cq_size);
    assign cq_db_pass = (cq_tail < cq_head) ?
        ((op_value > cq_tail) && (op_value < cq_head)) :
        ((op_value > cq_tail) || (op_value < cq_head));

    // Measure the SQ ring
    wire [  PTR_W:0] sq_to_tail = {1'b0, sq_tail} - {1'b0, sq_fetch};
    wire [PTR_W-1:0] sq_to_end = sq_size - sq_fetch;
    wire [PTR_W-1:0] sq_room = sq_size - sq_head;
    wire             sq_page_near = &sq_fetch[SQE_PAGE_LOG-1:2];

    always @(posedge clk) begin
        if (!sq_to_tail[PTR_W]) begin
            sa_avail_reg <= (|sq_to_tail[PTR_W-1:2]) ? GRANT_MAX : {1'b0, sq_to_tail[1:0]};
        end else begin
            sa_avail_reg <= (sq_to_end >= PTR_NEAR) ? GRANT_MAX :
                ({1'b0, sq_to_end[1:0]} + CNT_ONE);
        end
        sa_page_room_reg <= sq_page_near ? ({1'b0, ~sq_fetch[1:0]} + CNT_ONE) : GRANT_MAX;
        sa_end_near_reg  <= (sq_to_end < PTR_FOUR);
        sa_end_low_reg   <= sq_to_end[1:0];
        sa_room_near_reg <= (sq_room < PTR_FOUR);
        sa_room_low_reg  <= sq_room[1:0];
    end

    // Measure the CQ ring
    wire [CALC_W-1:0] cq_tail_ext = {2'b00, cq_tail};
    wire [CALC_W-1:0] cq_head_ext = {2'b00, cq_head};
    wire [CALC_W-1:0] cq_infl_ext = {{(CALC_W - INFL_W) {1'b0}}, cq_infl};
    wire              cq_at_end = (cq_tail == cq_size);

    always @(posedge clk) begin
        ca_used_reg      <= cq_tail_ext - cq_head_ext;
        ca_spare_reg     <= {2'b00, cq_size} - cq_infl_ext;
        ca_gap_reg       <= cq_head_ext + ~cq_tail_ext;
        ca_wrap_reg      <= cq_at_end;
        ca_tail_next_reg <= cq_at_end ? {PTR_W{1'b0}} : (cq_tail + PTR_ONE);
    end

    // Free CQ slots not promised to fetched commands
    wire [CALC_W-1:0] credit = ca_used_reg[CALC_W-1] ?
        (ca_gap_reg - cq_infl_ext) : (ca_spare_reg - ca_used_reg);
    wire [ CNT_W-1:0] credit_grant = credit_none ? {CNT_W{1'b0}} :
        (|credit[CALC_W-2:2]) ? GRANT_MAX : {1'b0, credit[1:0]};

    assign credit_none = credit[CALC_W-1] || (credit == {CALC_W{1'b0}});

    always @(posedge clk) begin
        cb_credit_reg <= credit_grant;
        cb_none_reg   <= credit_none;
    end

    // Grant the smallest of the limits
    wire [CNT_W-1:0] limit_sq = (sa_avail_reg < sa_page_room_reg) ? sa_avail_reg : sa_page_room_reg;
    wire [CNT_W-1:0] limit_req = (op_count < cb_credit_reg) ? op_count : cb_credit_reg;
    assign grant = (limit_sq < limit_req) ? limit_sq : limit_req;

    // Advance the fetch pointer, wrapping where the grant reaches the ring end
    wire fetch_wrap = sa_end_near_reg && (op_grant == ({1'b0, sa_end_low_reg} + CNT_ONE));

    assign fetch_next = fetch_wrap ? {PTR_W{1'b0}} :
        (sq_fetch + {{(PTR_W - CNT_W) {1'b0}}, op_grant});

    // Advance the head by a consume
    wire             head_wrap = sa_room_near_reg && (op_count > {1'b0, sa_room_low_reg});
    wire [CNT_W-1:0] head_over = op_count - {1'b0, sa_room_low_reg} - CNT_ONE;

    assign head_next = head_wrap ? {{(PTR_W - CNT_W) {1'b0}}, head_over} :
        (sq_head + {{(PTR_W - CNT_W) {1'b0}}, op_count});

    // Form entry addresses from the ring base
    wire [  PAGE_STEP_W-1:0] page_step = addr_for_post ?
        {{(PAGE_STEP_W - PTR_W + CQE_PAGE_LOG) {1'b0}}, cq_tail[PTR_W-1:CQE_PAGE_LOG]} :
        sq_fetch[PTR_W-1:SQE_PAGE_LOG];
    wire [PAGE_OFFSET_W-1:0] page_offset = addr_for_post ?
        {cq_tail[CQE_PAGE_LOG-1:0], {CQE_SHIFT{1'b0}}} :
        {sq_fetch[SQE_PAGE_LOG-1:0], {SQE_SHIFT{1'b0}}};
    wire [PAGE_W-1:0] page_next = base + {{(PAGE_W - PAGE_STEP_W) {1'b0}}, page_step};

    assign entry_addr       = {page_next, page_offset};

    assign credit_none_held = cb_none_reg;
    assign entries_held     = (sa_avail_reg != {CNT_W{1'b0}});
    assign cq_tail_next     = ca_tail_next_reg;
    assign cq_wrap          = ca_wrap_reg;

endmodule
