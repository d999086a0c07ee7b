// Queue context store proof harness
`include "rnv_defs.vh"

module rnv_formal_qctx (
    input logic                     clk,
    input logic                     env_qop_go,
    input logic [              1:0] env_qop_kind,
    input logic                     env_qop_sq,
    input logic [             15:0] env_qop_value,
    input logic [              1:0] env_qop_tag,
    input logic                     env_claim_go,
    input logic                     env_claim_sq,
    input logic [              2:0] env_claim_count,
    input logic                     env_consume_go,
    input logic                     env_post_go,
    input logic [              1:0] env_post_tag,
    input logic                     env_write_go
);

    localparam int QID_W = `RNV_QID_W;
    localparam int PAGE_W = `RNV_PAGE_W;
    localparam int ADDR_W = `RNV_ADDR_W;
    localparam int VEC_W = `RNV_VEC_W;
    localparam int PTR_W = `RNV_QPTR_W;

    // Reduced sizes
    localparam int NUM_TAGS = 4;
    localparam int SLOTS = 4;
    localparam [QID_W-1:0] CQ_ID = 6'd1;
    localparam [QID_W-1:0] SQ_A = 6'd1;
    localparam [QID_W-1:0] SQ_B = 6'd2;
    localparam [15:0] CQ_SIZE_M1 = 16'd3;

    // Tag life cycle
    localparam [2:0] T_FREE = 3'd0;
    localparam [2:0] T_CLAIMED = 3'd1;
    localparam [2:0] T_FETCHED = 3'd2;
    localparam [2:0] T_DEFERRING = 3'd3;
    localparam [2:0] T_DEFERRED = 3'd4;

    // Client states
    localparam [1:0] Q_IDLE = 2'd0;
    localparam [1:0] Q_REQ = 2'd1;
    localparam [1:0] Q_WAIT = 2'd2;

    localparam [2:0] F_IDLE = 3'd0;
    localparam [2:0] F_CLAIM = 3'd1;
    localparam [2:0] F_CLAIM_WAIT = 3'd2;
    localparam [2:0] F_HOLD = 3'd3;
    localparam [2:0] F_CONSUME = 3'd4;
    localparam [2:0] F_CONSUME_WAIT = 3'd5;

    integer i;

    // Reset for the first cycle only
    logic boot_reg = 1'b1;
    wire  rst = boot_reg;

    always_ff @(posedge clk) begin
        boot_reg <= 1'b0;
    end

    // Hold values chosen once at the start
    // Registers without an initial value start anywhere and keep it, so each acts
    // as a free constant of the run.
    logic [PAGE_W-1:0] cq_base_page;
    logic [       2:0] sq_size_a;
    logic [       2:0] sq_size_b;
    logic [ VEC_W-1:0] cq_vector;
    logic              cq_ien;

    always_ff @(posedge clk) begin
        cq_base_page <= cq_base_page;
        sq_size_a    <= sq_size_a;
        sq_size_b    <= sq_size_b;
        cq_vector    <= cq_vector;
        cq_ien       <= cq_ien;
    end

    always @(posedge clk) begin
        m_sq_size_a : assume (sq_size_a != 3'd0);
        m_sq_size_b : assume (sq_size_b != 3'd0);
    end

    // Unit under proof
    logic                        qop_valid;
    logic                        qop_ready;
    logic [    `RNV_QOP_W-1:0]   qop_code;
    logic [         QID_W-1:0]   qop_qid;
    logic [              15:0]   qop_value;
    logic [        PAGE_W-1:0]   qop_base;
    logic                        qop_rsp_valid;
    logic [   `RNV_QRES_W-1:0]   qop_rsp_status;
    logic                        sq_del_done_valid;
    logic [         QID_W-1:0]   sq_del_done_qid;
    logic                        claim_valid;
    logic                        claim_ready;
    logic [         QID_W-1:0]   claim_sqid;
    logic [               2:0]   claim_count;
    logic                        claim_rsp_valid;
    logic [               2:0]   claim_rsp_count;
    logic [        ADDR_W-1:0]   claim_rsp_addr;
    logic                        consume_valid;
    logic                        consume_ready;
    logic [         QID_W-1:0]   consume_sqid;
    logic [               2:0]   consume_count;
    logic                        consume_rsp_valid;
    logic                        post_valid;
    logic                        post_ready;
    logic [         QID_W-1:0]   post_sqid;
    logic                        post_deferred;
    logic                        post_rsp_valid;
    logic                        post_rsp_busy;
    logic [        ADDR_W-1:0]   post_rsp_addr;
    logic                        post_rsp_phase;
    logic [         PTR_W-1:0]   post_rsp_sqhd;
    logic [         VEC_W-1:0]   post_rsp_vector;
    logic                        post_rsp_ien;
    logic [    `RNV_NUM_Q-1:0]   sq_ready;
    logic [`RNV_NUM_Q*QID_W-1:0] sq_cqid_flat;

    rnv_qctx u_qctx (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (1'b0),
        .qop_valid        (qop_valid),
        .qop_ready        (qop_ready),
        .qop_code         (qop_code),
        .qop_qid          (qop_qid),
        .qop_value        (qop_value),
        .qop_base         (qop_base),
        .qop_cqid         (CQ_ID),
        .qop_vector       (cq_vector),
        .qop_ien          (cq_ien),
        .qop_rsp_valid    (qop_rsp_valid),
        .qop_rsp_status   (qop_rsp_status),
        .sq_del_done_valid(sq_del_done_valid),
        .sq_del_done_qid  (sq_del_done_qid),
        .claim_valid      (claim_valid),
        .claim_ready      (claim_ready),
        .claim_sqid       (claim_sqid),
        .claim_count      (claim_count),
        .claim_rsp_valid  (claim_rsp_valid),
        .claim_rsp_count  (claim_rsp_count),
        .claim_rsp_addr   (claim_rsp_addr),
        .consume_valid    (consume_valid),
        .consume_ready    (consume_ready),
        .consume_sqid     (consume_sqid),
        .consume_count    (consume_count),
        .consume_rsp_valid(consume_rsp_valid),
        .post_valid       (post_valid),
        .post_ready       (post_ready),
        .post_sqid        (post_sqid),
        .post_deferred    (post_deferred),
        .post_rsp_valid   (post_rsp_valid),
        .post_rsp_busy    (post_rsp_busy),
        .post_rsp_addr    (post_rsp_addr),
        .post_rsp_phase   (post_rsp_phase),
        .post_rsp_sqhd    (post_rsp_sqhd),
        .post_rsp_vector  (post_rsp_vector),
        .post_rsp_ien     (post_rsp_ien),
        .sq_ready         (sq_ready),
        .sq_cqid_flat     (sq_cqid_flat)
    );

    // Ghost state of the tags
    logic [2:0] tag_state_reg[0:NUM_TAGS-1];
    logic       tag_sq_reg   [0:NUM_TAGS-1];

    // Ghost state of the CQ ring
    // Posted entries become host-owned in posting order once the completion
    // engine has written them, which the completion engine proof shows.
    logic [      1:0] post_ptr_reg;
    logic             post_phase_reg;
    logic [      1:0] post_pass_reg;
    logic [SLOTS-1:0] owned_reg;
    logic [      1:0] host_head_reg;
    logic [      2:0] posted_reg;

    wire  [      2:0] owned_count = {2'b00, owned_reg[0]} + {2'b00, owned_reg[1]} +
                                    {2'b00, owned_reg[2]} + {2'b00, owned_reg[3]};
    wire  [      3:0] occupied = {1'b0, owned_count} + {1'b0, posted_reg};

    // Count tags by state
    logic [2:0] free_count;
    logic [2:0] claimed_count;
    logic [2:0] fetched_count;
    logic [2:0] deferring_count;

    always_comb begin
        free_count      = 3'd0;
        claimed_count   = 3'd0;
        fetched_count   = 3'd0;
        deferring_count = 3'd0;
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (tag_state_reg[i] == T_FREE) free_count = free_count + 3'd1;
            if (tag_state_reg[i] == T_CLAIMED) claimed_count = claimed_count + 3'd1;
            if (tag_state_reg[i] == T_FETCHED) fetched_count = fetched_count + 3'd1;
            if (tag_state_reg[i] == T_DEFERRING) deferring_count = deferring_count + 3'd1;
        end
    end

    // Commands holding a CQ credit
    wire [3:0] inflight = {1'b0, claimed_count} + {1'b0, fetched_count} + {1'b0, deferring_count};
    wire [4:0] promised = {1'b0, occupied} + {1'b0, inflight};

    // Queue operation client: firmware creates, host doorbells, deferral
    logic [           1:0] qop_state_reg;
    logic [           1:0] setup_reg;
    logic [`RNV_QOP_W-1:0] qop_code_reg;
    logic [     QID_W-1:0] qop_qid_reg;
    logic [          15:0] qop_value_reg;
    logic [    PAGE_W-1:0] qop_base_reg;
    logic [           1:0] qop_tag_reg;
    logic [           1:0] head_dist_reg;

    logic                  post_state_reg;
    logic                  post_wait_reg;
    logic [           1:0] post_tag_reg;
    logic                  post_deferred_reg;
    wire                   post_issue;

    wire setup_done = (setup_reg == 2'd3);
    wire qop_take = qop_valid && qop_ready;
    wire qop_free = (qop_state_reg == Q_IDLE) && !rst;
    wire host_go = qop_free && setup_done && env_qop_go;
    wire pick_cq_head = host_go && (env_qop_kind == 2'd1);
    wire pick_defer = host_go && (env_qop_kind == 2'd2);
    wire pick_sq_tail = host_go && !pick_cq_head && !pick_defer;
    wire qop_issue = qop_free && (!setup_done || host_go);
    wire [1:0] head_dist = env_qop_value[1:0] - host_head_reg;

    assign qop_valid = (qop_state_reg == Q_REQ);
    assign qop_code  = qop_code_reg;
    assign qop_qid   = qop_qid_reg;
    assign qop_value = qop_value_reg;
    assign qop_base  = qop_base_reg;

    // Ring CQ head doorbells only over entries already written
    // A deferral names a fetched command whose post has not started.
    always @(posedge clk) begin
        if (pick_cq_head) begin
            m_head_in_ring : assume (env_qop_value < 16'd4);
            m_head_seen : assume ({1'b0, head_dist} <= owned_count);
        end
        if (pick_defer) begin
            m_defer_fetched : assume (tag_state_reg[env_qop_tag] == T_FETCHED &&
                                      !(post_state_reg && post_tag_reg == env_qop_tag) &&
                                      !(post_issue && env_post_tag == env_qop_tag));
        end
        if (pick_sq_tail) begin
            m_sq_tail_small : assume (env_qop_value < 16'd16);
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            qop_state_reg <= Q_IDLE;
            setup_reg     <= 2'd0;
        end else begin
            case (qop_state_reg)
                Q_IDLE: begin
                    if (qop_issue) begin
                        qop_state_reg <= Q_REQ;
                    end
                end
                Q_REQ: begin
                    if (qop_ready) begin
                        qop_state_reg <= Q_WAIT;
                    end
                end
                default: begin
                    if (qop_rsp_valid) begin
                        qop_state_reg <= Q_IDLE;
                        if (!setup_done) begin
                            setup_reg <= setup_reg + 2'd1;
                        end
                    end
                end
            endcase
        end

        if (qop_issue) begin
            qop_base_reg  <= cq_base_page;
            qop_tag_reg   <= env_qop_tag;
            head_dist_reg <= head_dist;
            case (setup_reg)
                2'd0: begin
                    qop_code_reg  <= `RNV_QOP_CREATE_CQ;
                    qop_qid_reg   <= CQ_ID;
                    qop_value_reg <= CQ_SIZE_M1;
                end
                2'd1: begin
                    qop_code_reg  <= `RNV_QOP_CREATE_SQ;
                    qop_qid_reg   <= SQ_A;
                    qop_value_reg <= {13'd0, sq_size_a};
                    qop_base_reg  <= ~cq_base_page;
                end
                2'd2: begin
                    qop_code_reg  <= `RNV_QOP_CREATE_SQ;
                    qop_qid_reg   <= SQ_B;
                    qop_value_reg <= {13'd0, sq_size_b};
                    qop_base_reg  <= cq_base_page + 1'b1;
                end
                default: begin
                    qop_value_reg <= env_qop_value;
                    if (pick_cq_head) begin
                        qop_code_reg <= `RNV_QOP_DB_CQ_HEAD;
                        qop_qid_reg  <= CQ_ID;
                    end else if (pick_defer) begin
                        qop_code_reg <= `RNV_QOP_DEFER;
                        qop_qid_reg  <= tag_sq_reg[env_qop_tag] ? SQ_B : SQ_A;
                    end else begin
                        qop_code_reg <= `RNV_QOP_DB_SQ_TAIL;
                        qop_qid_reg  <= env_qop_sq ? SQ_B : SQ_A;
                    end
                end
            endcase
        end
    end

    // Fetch client: claim, then consume the granted entries
    logic [         2:0] fetch_state_reg;
    logic                claim_sq_reg;
    logic [         2:0] claim_count_reg;
    logic [         2:0] grant_reg;
    logic [NUM_TAGS-1:0] batch_reg;

    wire claim_issue = (fetch_state_reg == F_IDLE) && !rst && setup_done && env_claim_go &&
                       (free_count != 3'd0);

    assign claim_sqid    = claim_sq_reg ? SQ_B : SQ_A;
    assign claim_count   = claim_count_reg;
    assign claim_valid   = (fetch_state_reg == F_CLAIM);
    assign consume_sqid  = claim_sqid;
    assign consume_count = grant_reg;
    assign consume_valid = (fetch_state_reg == F_CONSUME);

    always @(posedge clk) begin
        if (claim_issue) begin
            m_claim_count : assume (env_claim_count != 3'd0 && env_claim_count <= 3'd4 &&
                                    env_claim_count <= free_count);
        end
    end

    // Pick the lowest free tags for the granted entries
    logic [NUM_TAGS-1:0] alloc_mask;
    logic [         2:0] alloc_seen;

    always_comb begin
        alloc_mask = {NUM_TAGS{1'b0}};
        alloc_seen = 3'd0;
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (tag_state_reg[i] == T_FREE && alloc_seen < claim_rsp_count) begin
                alloc_mask[i] = 1'b1;
                alloc_seen    = alloc_seen + 3'd1;
            end
        end
    end

    wire claim_done = claim_rsp_valid && (fetch_state_reg == F_CLAIM_WAIT);
    wire consume_done = consume_rsp_valid && (fetch_state_reg == F_CONSUME_WAIT);

    always_ff @(posedge clk) begin
        if (rst) begin
            fetch_state_reg <= F_IDLE;
        end else begin
            case (fetch_state_reg)
                F_IDLE: begin
                    if (claim_issue) begin
                        fetch_state_reg <= F_CLAIM;
                    end
                end
                F_CLAIM: begin
                    if (claim_ready) begin
                        fetch_state_reg <= F_CLAIM_WAIT;
                    end
                end
                F_CLAIM_WAIT: begin
                    if (claim_rsp_valid) begin
                        fetch_state_reg <= (claim_rsp_count == 3'd0) ? F_IDLE : F_HOLD;
                    end
                end
                F_HOLD: begin
                    if (env_consume_go) begin
                        fetch_state_reg <= F_CONSUME;
                    end
                end
                F_CONSUME: begin
                    if (consume_ready) begin
                        fetch_state_reg <= F_CONSUME_WAIT;
                    end
                end
                default: begin
                    if (consume_rsp_valid) begin
                        fetch_state_reg <= F_IDLE;
                    end
                end
            endcase
        end

        if (claim_issue) begin
            claim_sq_reg    <= env_claim_sq;
            claim_count_reg <= env_claim_count;
        end
        if (claim_done) begin
            grant_reg <= claim_rsp_count;
            batch_reg <= alloc_mask;
        end
    end

    // Completion client: post fetched and deferred commands
    // A tag is released at its post response, earlier than the completion
    // engine releases it, which only allows more claims.
    wire [2:0] pick_state = tag_state_reg[env_post_tag];

    assign post_issue = !post_state_reg && !rst && env_post_go &&
                        ((pick_state == T_FETCHED) || (pick_state == T_DEFERRED));

    wire post_take = post_valid && post_ready;
    wire post_done = post_rsp_valid && post_wait_reg;
    wire post_slot = post_done && !post_rsp_busy;

    assign post_valid    = post_state_reg && !post_wait_reg;
    assign post_sqid     = tag_sq_reg[post_tag_reg] ? SQ_B : SQ_A;
    assign post_deferred = post_deferred_reg;

    always_ff @(posedge clk) begin
        if (rst) begin
            post_state_reg <= 1'b0;
            post_wait_reg  <= 1'b0;
        end else begin
            if (post_issue) begin
                post_state_reg <= 1'b1;
            end else if (post_done) begin
                post_state_reg <= 1'b0;
            end
            if (post_take) begin
                post_wait_reg <= 1'b1;
            end else if (post_done) begin
                post_wait_reg <= 1'b0;
            end
        end

        if (post_issue) begin
            post_tag_reg      <= env_post_tag;
            post_deferred_reg <= (pick_state == T_DEFERRED);
        end
    end

    // Write model: posted entries reach the host in posting order
    wire write_one = env_write_go && !rst && (posted_reg != 3'd0);
    wire [1:0] write_slot = host_head_reg + owned_count[1:0];

    // Release slots from the host head on a CQ head doorbell
    logic [SLOTS-1:0] release_mask;

    always_comb begin
        release_mask = {SLOTS{1'b0}};
        for (i = 0; i < SLOTS; i = i + 1) begin
            if (i[1:0] - host_head_reg < head_dist_reg) begin
                release_mask[i] = 1'b1;
            end
        end
    end

    wire host_release = qop_take && (qop_code_reg == `RNV_QOP_DB_CQ_HEAD);

    // Advance the ghost ring
    always_ff @(posedge clk) begin
        if (rst) begin
            post_ptr_reg   <= 2'd0;
            post_phase_reg <= 1'b1;
            post_pass_reg  <= 2'd0;
            owned_reg      <= {SLOTS{1'b0}};
            host_head_reg  <= 2'd0;
            posted_reg     <= 3'd0;
        end else begin
            if (post_slot) begin
                post_ptr_reg <= post_ptr_reg + 2'd1;
                if (post_ptr_reg == 2'd3) begin
                    post_phase_reg <= !post_phase_reg;
                    if (post_pass_reg != 2'd3) begin
                        post_pass_reg <= post_pass_reg + 2'd1;
                    end
                end
            end
            owned_reg <= (owned_reg | (write_one ? (4'd1 << write_slot) : 4'd0)) &
                         ~(host_release ? release_mask : {SLOTS{1'b0}});
            if (host_release) begin
                host_head_reg <= qop_value_reg[1:0];
            end
            posted_reg <= posted_reg + {2'b00, post_slot} - {2'b00, write_one};
        end
    end

    // Advance the ghost tags
    wire defer_issue = qop_issue && pick_defer;
    wire defer_done = qop_rsp_valid && (qop_state_reg == Q_WAIT) &&
                      (qop_code_reg == `RNV_QOP_DEFER);

    always_ff @(posedge clk) begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (rst) begin
                tag_state_reg[i] <= T_FREE;
            end else begin
                if (claim_done && alloc_mask[i]) begin
                    tag_state_reg[i] <= T_CLAIMED;
                end
                if (consume_done && batch_reg[i]) begin
                    tag_state_reg[i] <= T_FETCHED;
                end
                if (defer_issue && env_qop_tag == i[1:0]) begin
                    tag_state_reg[i] <= T_DEFERRING;
                end
                if (defer_done && qop_tag_reg == i[1:0]) begin
                    tag_state_reg[i] <= T_DEFERRED;
                end
                if (post_done && post_tag_reg == i[1:0]) begin
                    tag_state_reg[i] <= post_rsp_busy ? T_DEFERRED : T_FREE;
                end
            end

            if (claim_done && alloc_mask[i]) begin
                tag_sq_reg[i] <= claim_sq_reg;
            end
        end
    end

    // Expected slot addresses
    wire [ADDR_W-1:0] post_addr_expect = {cq_base_page, 6'd0, post_ptr_reg, 4'd0};

    // Invariant 1 and 3: each post returns the next slot, released, with the pass parity
    always @(posedge clk) begin
        if (!rst && post_slot) begin
            a_post_slot : assert (post_rsp_addr == post_addr_expect);
            a_post_phase : assert (post_rsp_phase == post_phase_reg);
        end
    end

    // Invariant 4: a post never finds the CQ full
    always @(posedge clk) begin
        if (!rst && post_slot) begin
            a_post_room : assert (occupied < SLOTS - 1);
        end
        if (!rst && post_done) begin
            a_busy_only_deferred : assert (!post_rsp_busy || post_deferred_reg);
            a_deferred_credit : assert (!post_deferred_reg ||
                                        post_rsp_busy == (promised >= SLOTS - 1));
        end
    end

    // Operations of a legal host and firmware succeed
    always @(posedge clk) begin
        if (!rst && qop_rsp_valid && qop_state_reg == Q_WAIT &&
            qop_code_reg != `RNV_QOP_DB_SQ_TAIL) begin
            a_qop_ok : assert (qop_rsp_status == `RNV_QRES_OK);
        end
        if (!rst && claim_done) begin
            a_grant_within_request : assert (claim_rsp_count <= claim_count_reg);
        end
    end


    // Helper invariants for the induction
    // The store finishes every operation within eight cycles, so the induction
    // only needs the queue state at the cycles between operations. These tie the
    // flags and the CQ words of the memory to the ghost state there.
    localparam int CQ_WORD = 2;
    localparam int CQ_BASE_WORD = 3;

    wire        store_idle = !u_qctx.u_state.active_reg;
    wire [63:0] cq_word = u_qctx.u_ram.mem_reg[CQ_WORD];
    wire [63:0] cq_base_word = u_qctx.u_ram.mem_reg[CQ_BASE_WORD];
    wire        qop_open = (qop_state_reg == Q_WAIT) && store_idle;
    wire        cq_made = (setup_reg != 2'd0) || qop_open;
    wire        sq_a_made = (setup_reg >= 2'd2) || (setup_reg == 2'd1 && qop_open);
    wire        sq_b_made = (setup_reg == 2'd3) || (setup_reg == 2'd2 && qop_open);
    wire [`RNV_NUM_Q*QID_W-1:0] cqid_map = u_qctx.u_flags.sq_cqid_reg;
    wire        claim_held = (fetch_state_reg == F_HOLD) || (fetch_state_reg == F_CONSUME) ||
                             (fetch_state_reg == F_CONSUME_WAIT);
    wire        defer_open = (qop_state_reg != Q_IDLE) && (qop_code_reg == `RNV_QOP_DEFER);

    logic [NUM_TAGS-1:0] claimed_mask;

    always_comb begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            claimed_mask[i] = (tag_state_reg[i] == T_CLAIMED);
        end
    end

    always @(posedge clk) begin
        if (!rst) begin
            h_ring : assert (post_ptr_reg == host_head_reg + owned_count[1:0] + posted_reg[1:0]);
            h_promised : assert (promised <= SLOTS - 1);
            for (i = 0; i < SLOTS; i = i + 1) begin
                assert (owned_reg[i] == ((i[1:0] - host_head_reg) < owned_count[1:0]));
            end
            h_claimed : assert (claim_held ? (batch_reg == claimed_mask && grant_reg != 3'd0 &&
                                              {1'b0, claimed_count} == {1'b0, grant_reg}) :
                                             (claimed_count == 3'd0));
            h_deferring : assert (deferring_count == {2'b00, defer_open});
            h_claim_count : assert (!(fetch_state_reg == F_CLAIM || fetch_state_reg == F_CLAIM_WAIT) ||
                                    (claim_count_reg != 3'd0 && claim_count_reg <= free_count &&
                                     claim_count_reg <= 3'd4));
            h_post_tag : assert (!post_state_reg ||
                                 (tag_state_reg[post_tag_reg] == (post_deferred_reg ? T_DEFERRED :
                                                                                   T_FETCHED)));
            h_post_wait : assert (post_state_reg || !post_wait_reg);
            if (defer_open) begin
                h_defer_tag : assert (tag_state_reg[qop_tag_reg] == T_DEFERRING &&
                                      qop_qid_reg == (tag_sq_reg[qop_tag_reg] ? SQ_B : SQ_A));
            end
            if (!setup_done) begin
                h_setup_quiet : assert (free_count == 3'd4 && fetch_state_reg == F_IDLE &&
                                        !post_state_reg && posted_reg == 3'd0 &&
                                        owned_reg == 4'd0 && post_ptr_reg == 2'd0 &&
                                        host_head_reg == 2'd0 && post_phase_reg &&
                                        post_pass_reg == 2'd0);
            end
            if (qop_state_reg != Q_IDLE) begin
                case (setup_reg)
                    2'd0: h_setup_cq : assert (qop_code_reg == `RNV_QOP_CREATE_CQ &&
                                               qop_qid_reg == CQ_ID && qop_value_reg == CQ_SIZE_M1 &&
                                               qop_base_reg == cq_base_page);
                    2'd1: h_setup_sq_a : assert (qop_code_reg == `RNV_QOP_CREATE_SQ &&
                                                 qop_qid_reg == SQ_A);
                    2'd2: h_setup_sq_b : assert (qop_code_reg == `RNV_QOP_CREATE_SQ &&
                                                 qop_qid_reg == SQ_B);
                    default: h_host_op : assert (
                        (qop_code_reg == `RNV_QOP_DB_SQ_TAIL &&
                         (qop_qid_reg == SQ_A || qop_qid_reg == SQ_B)) ||
                        (qop_code_reg == `RNV_QOP_DB_CQ_HEAD && qop_qid_reg == CQ_ID &&
                         qop_value_reg < 16'd4) ||
                        (qop_code_reg == `RNV_QOP_DEFER));
                endcase
            end
            if (qop_state_reg == Q_REQ && qop_code_reg == `RNV_QOP_DB_CQ_HEAD) begin
                h_head_legal : assert (head_dist_reg == qop_value_reg[1:0] - host_head_reg &&
                                       {1'b0, head_dist_reg} <= owned_count);
            end

            h_sq_valid : assert (u_qctx.u_flags.sq_valid_reg == {sq_b_made, sq_a_made, 1'b0});
            h_cq_valid : assert (u_qctx.u_flags.cq_valid_reg == {1'b0, cq_made, 1'b0});
            h_sq_deleting : assert (u_qctx.u_flags.sq_deleting_reg == 3'd0);
            h_sq_map_a : assert (!sq_a_made || cqid_map[QID_W+:QID_W] == CQ_ID);
            h_sq_map_b : assert (!sq_b_made || cqid_map[2*QID_W+:QID_W] == CQ_ID);
            h_accept_one : assert ((u_qctx.u_state.accept_reg &
                                    (u_qctx.u_state.accept_reg - 4'd1)) == 4'd0);
            h_accept_idle : assert (u_qctx.u_state.accept_reg == 4'd0 || store_idle);
            h_accept_qop : assert (!u_qctx.u_state.accept_reg[0] || qop_state_reg == Q_REQ);
            h_accept_claim : assert (!u_qctx.u_state.accept_reg[1] || fetch_state_reg == F_CLAIM);
            h_accept_consume : assert (!u_qctx.u_state.accept_reg[2] || fetch_state_reg == F_CONSUME);
            h_accept_post : assert (!u_qctx.u_state.accept_reg[3] || post_valid);
            h_rsp_qop : assert (!u_qctx.qop_rsp_valid_reg || qop_state_reg == Q_WAIT);
            h_rsp_claim : assert (!u_qctx.claim_rsp_valid_reg || fetch_state_reg == F_CLAIM_WAIT);
            h_rsp_consume : assert (!u_qctx.consume_rsp_valid_reg ||
                                    fetch_state_reg == F_CONSUME_WAIT);
            h_rsp_post : assert (!u_qctx.post_rsp_valid_reg || post_wait_reg);

            if (cq_made) begin
                h_cq_base : assert (cq_base_word[PAGE_W-1:0] == cq_base_page);
            end
            if (cq_made && store_idle) begin
                h_cq_tail : assert (cq_word[9:0] == {8'd0, post_ptr_reg});
                h_cq_head : assert (cq_word[19:10] == {8'd0, host_head_reg});
                h_cq_phase : assert (cq_word[20] == post_phase_reg);
                h_cq_infl : assert (cq_word[28:21] == {4'd0, inflight});
                h_cq_size : assert (cq_word[38:29] == 10'd3);
            end
        end
    end


    // Tie the operation in progress to the client that asked for it
    wire [3:0] op_kind = u_qctx.u_state.kind_reg;
    wire [2:0] op_step = u_qctx.u_state.step_reg;
    logic      op_owned;
    logic      op_step_ok;

    always_comb begin
        op_owned   = 1'b0;
        op_step_ok = 1'b0;
        case (op_kind)
            4'd0: begin
                op_owned   = (qop_state_reg == Q_WAIT) && (qop_code_reg == `RNV_QOP_DB_SQ_TAIL);
                op_step_ok = (op_step <= 3'd3);
            end
            4'd1: begin
                op_owned   = (qop_state_reg == Q_WAIT) && (qop_code_reg == `RNV_QOP_DB_CQ_HEAD);
                op_step_ok = (op_step <= 3'd3);
            end
            4'd2: begin
                op_owned   = (qop_state_reg == Q_WAIT) && (qop_code_reg == `RNV_QOP_CREATE_SQ);
                op_step_ok = (op_step <= 3'd1);
            end
            4'd3: begin
                op_owned   = (qop_state_reg == Q_WAIT) && (qop_code_reg == `RNV_QOP_CREATE_CQ);
                op_step_ok = (op_step <= 3'd1);
            end
            4'd6: begin
                op_owned   = (qop_state_reg == Q_WAIT) && (qop_code_reg == `RNV_QOP_DEFER);
                op_step_ok = (op_step <= 3'd3);
            end
            4'd7: begin
                // The claim answers in step 4 and writes the CQ word in step 6.
                op_owned   = ((fetch_state_reg == F_CLAIM_WAIT) ||
                              (op_step == 3'd6 && claim_held)) &&
                             (u_qctx.u_state.op_count_reg == claim_count_reg);
                op_step_ok = (op_step <= 3'd6);
            end
            4'd8: begin
                op_owned   = (fetch_state_reg == F_CONSUME_WAIT) &&
                             (u_qctx.u_state.op_count_reg == grant_reg);
                op_step_ok = (op_step <= 3'd3);
            end
            4'd9: begin
                // The post answers in step 3 and writes the SQ word in step 5.
                op_owned   = (post_wait_reg || op_step == 3'd5) &&
                             (u_qctx.u_state.op_deferred_reg == post_deferred_reg);
                op_step_ok = (op_step <= 3'd5);
            end
            default: begin
            end
        endcase
    end

    wire [QID_W-1:0] op_client_qid = (op_kind == 4'd9) ? post_sqid :
                                     (op_kind == 4'd7 || op_kind == 4'd8) ? claim_sqid :
                                     qop_qid_reg;

    always @(posedge clk) begin
        if (!rst && u_qctx.u_state.active_reg) begin
            h_op_owned : assert (op_owned && op_step_ok && op_step != 3'd0);
            h_op_checked : assert (!u_qctx.u_state.pre_fail_reg);
            h_op_queue : assert (u_qctx.u_state.op_qid_reg == op_client_qid &&
                                 u_qctx.u_state.op_cq_reg == CQ_ID);
            if (op_kind <= 4'd6) begin
                h_op_value : assert (u_qctx.u_state.op_value_reg == qop_value_reg[PTR_W-1:0]);
            end
        end
    end

    // Reachable corner cases
    wire ring_full = (occupied == SLOTS - 1);
    wire ring_wrap = post_slot && post_pass_reg == 2'd1 && post_ptr_reg == 2'd0;
    wire whole_ring_freed = host_release && head_dist_reg == 2'd3;
    wire deferred_refused = post_done && post_rsp_busy;
    wire deferred_posted = post_slot && post_deferred_reg;
    wire credit_blocked = claim_done && claim_rsp_count == 3'd0 && promised == 5'd3;

    always @(posedge clk) begin
        if (!rst) begin
            c_ring_full : cover (ring_full);
            c_ring_wrap : cover (ring_wrap);
            c_whole_ring_freed : cover (whole_ring_freed);
            c_deferred_refused : cover (deferred_refused);
            c_deferred_posted : cover (deferred_posted);
            c_credit_blocked : cover (credit_blocked);
        end
    end

endmodule
