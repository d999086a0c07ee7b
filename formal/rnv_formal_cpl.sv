// Completion engine proof harness
`include "rnv_defs.vh"

module rnv_formal_cpl (
    input logic                      clk,
    input logic                      env_post_ready,
    input logic                      env_rsp_go,
    input logic                      env_busy,
    input logic [   `RNV_QPTR_W-1:0] env_sqhd,
    input logic [    `RNV_VEC_W-1:0] env_vector,
    input logic                      env_ien,
    input logic                      env_fetch_go,
    input logic [               1:0] env_fetch_tag,
    input logic                      env_fetch_sq,
    input logic [    `RNV_CID_W-1:0] env_cid,
    input logic                      env_defer_go,
    input logic [               1:0] env_defer_tag,
    input logic                      env_creq_go,
    input logic [               1:0] env_creq_tag,
    input logic                      env_creq_fw,
    input logic [ `RNV_STATUS_W-1:0] env_creq_status,
    input logic [              31:0] env_creq_dw0,
    input logic                      env_head_go,
    input logic [               1:0] env_head_value,
    input logic                      env_aw_ready,
    input logic                      env_w_ready
);

    localparam int QID_W = `RNV_QID_W;
    localparam int CID_W = `RNV_CID_W;
    localparam int TAG_W = `RNV_TAG_W;
    localparam int PAGE_W = `RNV_PAGE_W;
    localparam int ADDR_W = `RNV_ADDR_W;
    localparam int VEC_W = `RNV_VEC_W;
    localparam int STATUS_W = `RNV_STATUS_W;

    // Reduced sizes
    localparam int NUM_TAGS = 4;
    localparam int SLOTS = 4;
    localparam [QID_W-1:0] SQ_A = 6'd1;
    localparam [QID_W-1:0] SQ_B = 6'd2;

    // Bounds of the response properties
    localparam int SINK_STALL_MAX = 2;
    localparam int WRITE_BOUND = 8;
    localparam int FREE_BOUND = 3;

    // Tag life cycle
    localparam [2:0] T_FREE = 3'd0;
    localparam [2:0] T_FETCHED = 3'd1;
    localparam [2:0] T_DEFERRED = 3'd2;
    localparam [2:0] T_REQUESTED = 3'd3;
    localparam [2:0] T_REFUSED = 3'd4;
    localparam [2:0] T_WRITTEN = 3'd5;

    integer i;
    integer j;

    // Reset for the first cycle only
    logic boot_reg = 1'b1;
    logic settled_reg = 1'b0;
    wire  rst = boot_reg;

    always_ff @(posedge clk) begin
        boot_reg    <= 1'b0;
        settled_reg <= !boot_reg;
    end

    // Hold the ring base chosen at the start
    logic [PAGE_W-1:0] cq_base_page;

    always_ff @(posedge clk) begin
        cq_base_page <= cq_base_page;
    end

    // Unit under proof
    logic                   post_valid;
    logic                   post_ready;
    logic [    QID_W-1:0]   post_sqid;
    logic                   post_deferred;
    logic                   post_rsp_valid;
    logic                   post_rsp_busy;
    logic [   ADDR_W-1:0]   post_rsp_addr;
    logic                   post_rsp_phase;
    logic                   creq_valid;
    logic                   creq_ready;
    logic [    TAG_W-1:0]   creq_tag;
    logic [    QID_W-1:0]   creq_sqid;
    logic [    CID_W-1:0]   creq_cid;
    logic [ STATUS_W-1:0]   creq_status;
    logic [         31:0]   creq_dw0;
    logic                   creq_deferred;
    logic                   creq_fw;
    logic                   cq_aw_valid;
    logic                   cq_aw_ready;
    logic [   ADDR_W-1:0]   cq_aw_addr;
    logic                   cq_w_valid;
    logic                   cq_w_ready;
    logic [`RNV_DATA_W-1:0] cq_w_data;
    logic [`RNV_STRB_W-1:0] cq_w_strb;
    logic                   irq_evt_valid;
    logic [    VEC_W-1:0]   irq_evt_vector;
    logic                   tag_free_valid;
    logic [    TAG_W-1:0]   tag_free_tag;
    logic                   fwpost_rsp_valid;
    logic                   fwpost_rsp_busy;

    rnv_cpl u_cpl (
        .clk             (clk),
        .rst             (rst),
        .ctl_clear       (1'b0),
        .sq_cqid_flat    ({(`RNV_NUM_Q * QID_W) {1'b0}}),
        .creq_valid      (creq_valid),
        .creq_ready      (creq_ready),
        .creq_tag        (creq_tag),
        .creq_sqid       (creq_sqid),
        .creq_cid        (creq_cid),
        .creq_status     (creq_status),
        .creq_dw0        (creq_dw0),
        .creq_deferred   (creq_deferred),
        .creq_fw         (creq_fw),
        .post_valid      (post_valid),
        .post_ready      (post_ready),
        .post_sqid       (post_sqid),
        .post_deferred   (post_deferred),
        .post_rsp_valid  (post_rsp_valid),
        .post_rsp_busy   (post_rsp_busy),
        .post_rsp_addr   (post_rsp_addr),
        .post_rsp_phase  (post_rsp_phase),
        .post_rsp_sqhd   (env_sqhd),
        .post_rsp_vector (env_vector),
        .post_rsp_ien    (env_ien),
        .cq_aw_valid     (cq_aw_valid),
        .cq_aw_ready     (cq_aw_ready),
        .cq_aw_addr      (cq_aw_addr),
        .cq_w_valid      (cq_w_valid),
        .cq_w_ready      (cq_w_ready),
        .cq_w_data       (cq_w_data),
        .cq_w_strb       (cq_w_strb),
        .irq_evt_valid   (irq_evt_valid),
        .irq_evt_vector  (irq_evt_vector),
        .tag_free_valid  (tag_free_valid),
        .tag_free_tag    (tag_free_tag),
        .fwpost_rsp_valid(fwpost_rsp_valid),
        .fwpost_rsp_busy (fwpost_rsp_busy)
    );

    // Ghost state of the tags
    logic [      2:0] tag_state_reg[0:NUM_TAGS-1];
    logic             tag_sq_reg   [0:NUM_TAGS-1];
    logic [CID_W-1:0] tag_cid_reg  [0:NUM_TAGS-1];
    logic [      3:0] tag_age_reg  [0:NUM_TAGS-1];

    // Ghost state of the CQ ring
    logic [      1:0] post_ptr_reg;
    logic             post_phase_reg;
    logic [      1:0] aw_ptr_reg;
    logic [      1:0] w_ptr_reg;
    logic             w_phase_reg;
    logic [      1:0] w_pass_reg;
    logic [SLOTS-1:0] aw_done_reg;
    logic [SLOTS-1:0] w_done_reg;
    logic [SLOTS-1:0] owned_reg;
    logic [      1:0] host_head_reg;
    logic [      2:0] posted_reg;

    wire  [      2:0] owned_count = {2'b00, owned_reg[0]} + {2'b00, owned_reg[1]} +
                                    {2'b00, owned_reg[2]} + {2'b00, owned_reg[3]};
    wire  [      3:0] occupied = {1'b0, owned_count} + {1'b0, posted_reg};

    // Count commands holding a CQ credit
    logic [2:0] inflight;

    always_comb begin
        inflight = 3'd0;
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (tag_state_reg[i] == T_FETCHED) begin
                inflight = inflight + 3'd1;
            end
        end
    end

    wire [3:0] promised = occupied + {1'b0, inflight};
    wire       credit_none = (promised >= SLOTS - 1);

    // Store model: answer each post after one or more cycles
    // The store hands out slots in ring order with the pass parity, and gives a
    // deferred post a slot only beyond the credit of fetched commands. A busy
    // answer to a deferred post is allowed at any time.
    logic post_open_reg;
    logic post_deferred_reg;

    assign post_ready     = env_post_ready;
    assign post_rsp_valid = post_open_reg && env_rsp_go && !rst;
    assign post_rsp_busy  = post_deferred_reg && (credit_none || env_busy);
    assign post_rsp_addr  = {cq_base_page, 6'd0, post_ptr_reg, 4'd0};
    assign post_rsp_phase = post_phase_reg;

    wire post_take = post_valid && post_ready;
    wire post_slot = post_rsp_valid && !post_rsp_busy;

    always_ff @(posedge clk) begin
        if (rst) begin
            post_open_reg <= 1'b0;
        end else if (post_take) begin
            post_open_reg <= 1'b1;
        end else if (post_rsp_valid) begin
            post_open_reg <= 1'b0;
        end
        if (post_take) begin
            post_deferred_reg <= post_deferred;
        end
    end

    // Fetch model: a command takes a free tag and one CQ credit
    // The store runs one operation at a time, so no claim meets a post response.
    wire fetch_issue = env_fetch_go && !rst && (tag_state_reg[env_fetch_tag] == T_FREE) &&
                       !credit_none && !post_rsp_valid;

    // Firmware model: defer a fetched command whose post has not started
    logic       creq_state_reg;
    logic [1:0] creq_tag_reg;

    wire creq_issue;
    wire defer_issue = env_defer_go && !rst && (tag_state_reg[env_defer_tag] == T_FETCHED) &&
                       !(creq_state_reg && creq_tag_reg == env_defer_tag) &&
                       !(creq_issue && env_creq_tag == env_defer_tag);

    // Tracker model: request one completion at a time
    logic                creq_deferred_reg;
    logic                creq_fw_reg;
    logic [STATUS_W-1:0] creq_status_reg;
    logic [        31:0] creq_dw0_reg;
    logic                fw_open_reg;
    logic [         1:0] fw_tag_reg;

    wire [2:0] pick_state = tag_state_reg[env_creq_tag];
    assign creq_issue = !creq_state_reg && !rst && env_creq_go &&
                      ((pick_state == T_FETCHED) || (pick_state == T_DEFERRED && !fw_open_reg));
    wire creq_take = creq_valid && creq_ready;

    assign creq_valid    = creq_state_reg;
    assign creq_tag      = {{(TAG_W - 2) {1'b0}}, creq_tag_reg};
    assign creq_sqid     = tag_sq_reg[creq_tag_reg] ? SQ_B : SQ_A;
    assign creq_cid      = tag_cid_reg[creq_tag_reg];
    assign creq_status   = creq_status_reg;
    assign creq_dw0      = creq_dw0_reg;
    assign creq_deferred = creq_deferred_reg;
    assign creq_fw       = creq_fw_reg;

    always_ff @(posedge clk) begin
        if (rst) begin
            creq_state_reg <= 1'b0;
            fw_open_reg    <= 1'b0;
        end else begin
            if (creq_issue) begin
                creq_state_reg <= 1'b1;
            end else if (creq_take) begin
                creq_state_reg <= 1'b0;
            end
            if (creq_take && creq_fw_reg) begin
                fw_open_reg <= 1'b1;
            end else if (fwpost_rsp_valid) begin
                fw_open_reg <= 1'b0;
            end
        end

        if (creq_issue) begin
            creq_tag_reg      <= env_creq_tag;
            creq_deferred_reg <= (pick_state == T_DEFERRED);
            creq_fw_reg       <= (pick_state == T_DEFERRED) || (env_creq_fw && !fw_open_reg);
            creq_status_reg   <= env_creq_status;
            creq_dw0_reg      <= env_creq_dw0;
        end
        if (creq_take && creq_fw_reg) begin
            fw_tag_reg <= creq_tag_reg;
        end
    end

    // Write sink with independent ready on AW and W
    logic [1:0] aw_stall_reg;
    logic [1:0] w_stall_reg;

    assign cq_aw_ready = env_aw_ready;
    assign cq_w_ready  = env_w_ready;

    wire aw_fire = cq_aw_valid && cq_aw_ready;
    wire w_fire = cq_w_valid && cq_w_ready;

    always_ff @(posedge clk) begin
        if (rst) begin
            aw_stall_reg <= 2'd0;
            w_stall_reg  <= 2'd0;
        end else begin
            aw_stall_reg <= (cq_aw_valid && !cq_aw_ready) ? aw_stall_reg + 2'd1 : 2'd0;
            w_stall_reg  <= (cq_w_valid && !cq_w_ready) ? w_stall_reg + 2'd1 : 2'd0;
        end
    end

`ifdef RNV_FORMAL_FAIR_SINK
    // Accept a write within a few cycles, for the response bounds only
    always @(posedge clk) begin
        m_aw_fair : assume (!(cq_aw_valid && !cq_aw_ready && aw_stall_reg == SINK_STALL_MAX));
        m_w_fair : assume (!(cq_w_valid && !cq_w_ready && w_stall_reg == SINK_STALL_MAX));
    end
`endif

    // Decode the written entry in the lanes of its slot
    wire [127:0] w_entry = w_ptr_reg[0] ? cq_w_data[255:128] : cq_w_data[127:0];
    wire [ 15:0] w_sqid = w_entry[95:80];
    wire [ 15:0] w_cid = w_entry[111:96];
    wire         w_phase = w_entry[112];
    wire [ 31:0] w_strb_expect = w_ptr_reg[0] ? {16'hFFFF, 16'h0000} : {16'h0000, 16'hFFFF};

    logic [NUM_TAGS-1:0] w_match;

    always_comb begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            w_match[i] = (tag_state_reg[i] == T_REQUESTED) &&
                         (w_sqid == {10'd0, (tag_sq_reg[i] ? SQ_B : SQ_A)}) &&
                         (w_cid == tag_cid_reg[i]);
        end
    end

    wire [ADDR_W-1:0] aw_addr_expect = {cq_base_page, 6'd0, aw_ptr_reg, 4'd0};

    // Host model: release seen entries with a CQ head doorbell
    wire [1:0] head_dist = env_head_value - host_head_reg;
    wire host_release = env_head_go && !rst && ({1'b0, head_dist} <= owned_count);

    logic [SLOTS-1:0] release_mask;

    always_comb begin
        release_mask = {SLOTS{1'b0}};
        for (i = 0; i < SLOTS; i = i + 1) begin
            if (i[1:0] - host_head_reg < head_dist) begin
                release_mask[i] = 1'b1;
            end
        end
    end

    // Advance the ghost ring
    logic [SLOTS-1:0] aw_done_next;
    logic [SLOTS-1:0] w_done_next;
    logic [SLOTS-1:0] complete;

    always_comb begin
        aw_done_next = aw_done_reg;
        w_done_next  = w_done_reg;
        if (aw_fire) begin
            aw_done_next[aw_ptr_reg] = 1'b1;
        end
        if (w_fire) begin
            w_done_next[w_ptr_reg] = 1'b1;
        end
        complete = aw_done_next & w_done_next;
    end

    wire [2:0] complete_count = {2'b00, complete[0]} + {2'b00, complete[1]} +
                                {2'b00, complete[2]} + {2'b00, complete[3]};

    always_ff @(posedge clk) begin
        if (rst) begin
            post_ptr_reg   <= 2'd0;
            post_phase_reg <= 1'b1;
            aw_ptr_reg     <= 2'd0;
            w_ptr_reg      <= 2'd0;
            w_phase_reg    <= 1'b1;
            w_pass_reg     <= 2'd0;
            aw_done_reg    <= {SLOTS{1'b0}};
            w_done_reg     <= {SLOTS{1'b0}};
            owned_reg      <= {SLOTS{1'b0}};
            host_head_reg  <= 2'd0;
            posted_reg     <= 3'd0;
        end else begin
            if (post_slot) begin
                post_ptr_reg <= post_ptr_reg + 2'd1;
                if (post_ptr_reg == 2'd3) begin
                    post_phase_reg <= !post_phase_reg;
                end
            end
            if (aw_fire) begin
                aw_ptr_reg <= aw_ptr_reg + 2'd1;
            end
            if (w_fire) begin
                w_ptr_reg <= w_ptr_reg + 2'd1;
                if (w_ptr_reg == 2'd3) begin
                    w_phase_reg <= !w_phase_reg;
                    if (w_pass_reg != 2'd3) begin
                        w_pass_reg <= w_pass_reg + 2'd1;
                    end
                end
            end
            aw_done_reg <= aw_done_next & ~complete;
            w_done_reg  <= w_done_next & ~complete;
            owned_reg   <= (owned_reg | complete) & ~(host_release ? release_mask : {SLOTS{1'b0}});
            if (host_release) begin
                host_head_reg <= env_head_value;
            end
            posted_reg <= posted_reg + {2'b00, post_slot} - complete_count;
        end
    end

    // Advance the ghost tags
    always_ff @(posedge clk) begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (rst) begin
                tag_state_reg[i] <= T_FREE;
                tag_age_reg[i]   <= 4'd0;
            end else begin
                if (fetch_issue && env_fetch_tag == i[1:0]) begin
                    tag_state_reg[i] <= T_FETCHED;
                end
                if (defer_issue && env_defer_tag == i[1:0]) begin
                    tag_state_reg[i] <= T_DEFERRED;
                end
                if (creq_take && creq_tag_reg == i[1:0]) begin
                    tag_state_reg[i] <= post_rsp_busy ? T_REFUSED : T_REQUESTED;
                end
                if (fwpost_rsp_valid && fwpost_rsp_busy && fw_tag_reg == i[1:0]) begin
                    tag_state_reg[i] <= T_DEFERRED;
                end
                if (w_fire && w_match[i]) begin
                    tag_state_reg[i] <= T_WRITTEN;
                end
                if (tag_free_valid && tag_free_tag == i[TAG_W-1:0]) begin
                    tag_state_reg[i] <= T_FREE;
                end
                if ((tag_state_reg[i] == T_REQUESTED || tag_state_reg[i] == T_REFUSED ||
                     tag_state_reg[i] == T_WRITTEN) &&
                    !(w_fire && w_match[i])) begin
                    if (tag_age_reg[i] != 4'd15) begin
                        tag_age_reg[i] <= tag_age_reg[i] + 4'd1;
                    end
                end else begin
                    tag_age_reg[i] <= 4'd0;
                end
            end

            if (fetch_issue && env_fetch_tag == i[1:0]) begin
                tag_sq_reg[i]  <= env_fetch_sq;
                tag_cid_reg[i] <= env_cid;
            end
        end
    end

    // Keep command identifiers unique among the commands of one SQ
    always @(posedge clk) begin
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            for (j = i + 1; j < NUM_TAGS; j = j + 1) begin
                assume (!(tag_state_reg[i] != T_FREE && tag_state_reg[j] != T_FREE &&
                          tag_sq_reg[i] == tag_sq_reg[j] && tag_cid_reg[i] == tag_cid_reg[j]));
            end
        end
    end

    // Invariant 1: no CQ write to a slot the host has not released
    always @(posedge clk) begin
        if (!rst && aw_fire) begin
            a_aw_in_order : assert (cq_aw_addr == aw_addr_expect);
            a_aw_released : assert (!owned_reg[aw_ptr_reg]);
        end
        if (!rst && w_fire) begin
            a_w_released : assert (!owned_reg[w_ptr_reg]);
            a_w_lanes : assert (cq_w_strb == w_strb_expect);
        end
    end

    // Invariant 2: one entry per fetched command, with its SQID and CID
    always @(posedge clk) begin
        if (!rst && w_fire) begin
            a_entry_owed : assert (w_match != {NUM_TAGS{1'b0}});
        end
        if (!rst && tag_free_valid) begin
            a_free_after_entry : assert (tag_free_tag < NUM_TAGS &&
                                         tag_state_reg[tag_free_tag[1:0]] == T_WRITTEN);
        end
        if (!rst && fwpost_rsp_valid) begin
            a_fw_result_owed : assert (fw_open_reg);
            a_fw_result_busy : assert (fwpost_rsp_busy == (tag_state_reg[fw_tag_reg] == T_REFUSED));
        end
    end

    // Invariant 3: each phase tag equals the pass parity of its slot
    always @(posedge clk) begin
        if (!rst && w_fire) begin
            a_phase_parity : assert (w_phase == w_phase_reg);
        end
    end

    // Keep the store model within its own contract
    always @(posedge clk) begin
        if (!rst) begin
            a_model_ring_bound : assert (occupied <= SLOTS - 1);
            a_model_post_open : assert (!(post_take && post_open_reg));
        end
    end


    // Helper invariants for the induction
    // These tie the entry queue of the unit to the ghost state, so that k-induction
    // needs no more steps than one post and one write.
    localparam int SLOT_W = ADDR_W - 4;
    localparam int E_TAG = 9;
    localparam int E_SLOT = 16;
    localparam int E_PHASE = E_SLOT + SLOT_W;
    localparam int E_CID = E_PHASE + 1 + STATUS_W;
    localparam int E_SQID = E_CID + CID_W + `RNV_QPTR_W;
    localparam int ENTRY_W = E_SQID + QID_W + 32;

    wire [1:0] q_count = u_cpl.u_entries.count_reg;
    wire       q_rd = u_cpl.u_entries.rd_ptr_reg;
    wire [ENTRY_W-1:0] e0 = u_cpl.u_entries.mem_reg[q_rd];
    wire [ENTRY_W-1:0] e1 = u_cpl.u_entries.mem_reg[!q_rd];
    wire       e0_valid = (q_count != 2'd0);
    wire       e1_valid = (q_count == 2'd2);
    wire       e0_busy = e0_valid && e0[0];
    wire       e1_busy = e1_valid && e1[0];
    wire       e0_nb = e0_valid && !e0[0];
    wire       e1_nb = e1_valid && !e1[0];
    wire       e0_fw = e0_valid && e0[1];
    wire       e1_fw = e1_valid && e1[1];
    wire [TAG_W-1:0] e0_tag = e0[E_TAG+:TAG_W];
    wire [TAG_W-1:0] e1_tag = e1[E_TAG+:TAG_W];
    wire       aw_d = u_cpl.aw_done_reg;
    wire       w_d = u_cpl.w_done_reg;
    wire [1:0] pend_aw = {1'b0, e0_nb} + {1'b0, e1_nb} - {1'b0, aw_d};
    wire [1:0] pend_w = {1'b0, e0_nb} + {1'b0, e1_nb} - {1'b0, w_d};
    wire [1:0] e0_slot = aw_ptr_reg - {1'b0, aw_d};
    wire [1:0] e1_slot = e0_slot + {1'b0, e0_nb};
    wire       e0_phase = w_d ? (w_phase_reg ^ (w_ptr_reg == 2'd0)) : w_phase_reg;
    wire       e1_phase = w_phase_reg ^ (w_ptr_reg == 2'd3 && e0_nb && !w_d);
    wire [2:0] w_reach = {1'b0, w_ptr_reg} + {1'b0, pend_w};

    logic [2:0] req_count;
    logic [2:0] written_count;
    logic [2:0] refused_count;

    always_comb begin
        req_count     = 3'd0;
        written_count = 3'd0;
        refused_count = 3'd0;
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (tag_state_reg[i] == T_REQUESTED) req_count = req_count + 3'd1;
            if (tag_state_reg[i] == T_WRITTEN) written_count = written_count + 3'd1;
            if (tag_state_reg[i] == T_REFUSED) refused_count = refused_count + 3'd1;
        end
    end

    function automatic logic entry_matches(input logic [ENTRY_W-1:0] entry,
                                           input logic [1:0] tag);
        entry_matches = (entry[E_SQID+:QID_W] == (tag_sq_reg[tag] ? SQ_B : SQ_A)) &&
                        (entry[E_CID+:CID_W] == tag_cid_reg[tag]);
    endfunction

    always @(posedge clk) begin
        if (!rst) begin
            h_live : assert (u_cpl.u_entries.live_reg || !settled_reg);
            h_count : assert (q_count <= 2'd2);
            h_wr_ptr : assert (u_cpl.u_entries.wr_ptr_reg == (q_rd ^ q_count[0]));
            h_post_open : assert (u_cpl.post_wait_reg == post_open_reg);
            h_post_creq : assert (!post_open_reg ||
                                  (creq_state_reg && post_deferred_reg == creq_deferred_reg));
            h_wait_room : assert (!post_open_reg || q_count != 2'd2);
            h_aw_done : assert (!aw_d || e0_nb);
            h_w_done : assert (!w_d || e0_nb);
            h_aw_ptr : assert (post_ptr_reg == aw_ptr_reg + pend_aw);
            h_w_ptr : assert (post_ptr_reg == w_ptr_reg + pend_w);
            h_posted : assert (posted_reg == {2'b00, e0_nb} + {2'b00, e1_nb});
            h_ring : assert (post_ptr_reg == host_head_reg + owned_count[1:0] + posted_reg[1:0]);
            h_promised : assert (promised <= SLOTS - 1);
            h_ghost_aw : assert (aw_done_reg == (aw_d ? (4'd1 << e0_slot) : 4'd0));
            h_ghost_w : assert (w_done_reg == (w_d ? (4'd1 << e0_slot) : 4'd0));
            h_post_phase : assert (post_phase_reg == (w_phase_reg ^ w_reach[2]));
            h_req_count : assert (req_count == {2'b00, e0_nb && !w_d} + {2'b00, e1_nb});
            h_written_count : assert (written_count == {2'b00, e0_nb && w_d} +
                                                       {2'b00, u_cpl.tag_free_valid_reg});
            h_refused_count : assert (refused_count == {2'b00, e0_busy} + {2'b00, e1_busy} +
                                      {2'b00, u_cpl.fwpost_rsp_valid_reg && u_cpl.fwpost_rsp_busy_reg});
            h_fw_open : assert (fw_open_reg == (e0_fw || e1_fw || u_cpl.fwpost_rsp_valid_reg));
            h_fw_single : assert (!(e0_fw && e1_fw) &&
                                  !(u_cpl.fwpost_rsp_valid_reg && (e0_fw || e1_fw)));
            h_creq_state : assert (!creq_state_reg ||
                                   (creq_deferred_reg ? tag_state_reg[creq_tag_reg] == T_DEFERRED :
                                                        tag_state_reg[creq_tag_reg] == T_FETCHED));
            h_creq_fw : assert (!creq_state_reg || !creq_fw_reg || !fw_open_reg);
            h_creq_deferred_fw : assert (!creq_state_reg || !creq_deferred_reg || creq_fw_reg);
            for (i = 0; i < SLOTS; i = i + 1) begin
                assert (owned_reg[i] == ((i[1:0] - host_head_reg) < owned_count[1:0] ||
                                         owned_count == 3'd4));
            end
            if (e0_valid) begin
                h_e0_tag : assert (e0_tag < NUM_TAGS);
            end
            if (e1_valid) begin
                h_e1_tag : assert (e1_tag < NUM_TAGS && e1_tag != e0_tag);
            end
            if (e0_nb) begin
                h_e0_slot : assert (e0[E_SLOT+:SLOT_W] == {cq_base_page, 6'd0, e0_slot});
                h_e0_phase : assert (e0[E_PHASE] == e0_phase);
                h_e0_state : assert (tag_state_reg[e0_tag[1:0]] == (w_d ? T_WRITTEN : T_REQUESTED));
                h_e0_match : assert (entry_matches(e0, e0_tag[1:0]));
            end
            if (e1_nb) begin
                h_e1_slot : assert (e1[E_SLOT+:SLOT_W] == {cq_base_page, 6'd0, e1_slot});
                h_e1_phase : assert (e1[E_PHASE] == e1_phase);
                h_e1_state : assert (tag_state_reg[e1_tag[1:0]] == T_REQUESTED);
                h_e1_match : assert (entry_matches(e1, e1_tag[1:0]));
            end
            if (e0_busy) begin
                h_e0_refused : assert (tag_state_reg[e0_tag[1:0]] == T_REFUSED && e0_fw &&
                                       fw_tag_reg == e0_tag[1:0]);
            end
            if (e1_busy) begin
                h_e1_refused : assert (tag_state_reg[e1_tag[1:0]] == T_REFUSED && e1_fw &&
                                       fw_tag_reg == e1_tag[1:0]);
            end
            if (e0_fw) begin
                h_e0_fw_tag : assert (fw_tag_reg == e0_tag[1:0]);
            end
            if (e1_fw) begin
                h_e1_fw_tag : assert (fw_tag_reg == e1_tag[1:0]);
            end
            if (u_cpl.tag_free_valid_reg) begin
                h_free_tag : assert (u_cpl.tag_free_tag_reg < NUM_TAGS);
            end
            if (u_cpl.fwpost_rsp_valid_reg) begin
                h_fw_result : assert (u_cpl.fwpost_rsp_busy_reg ?
                                      tag_state_reg[fw_tag_reg] == T_REFUSED :
                                      (u_cpl.tag_free_valid_reg &&
                                       u_cpl.tag_free_tag_reg == {{(TAG_W - 2) {1'b0}}, fw_tag_reg}));
            end
        end
    end

`ifdef RNV_FORMAL_FAIR_SINK
    // Nothing is lost: every answered request is written and released in time
    always @(posedge clk) begin
        if (!rst) begin
            for (i = 0; i < NUM_TAGS; i = i + 1) begin
                if (tag_state_reg[i] == T_REQUESTED || tag_state_reg[i] == T_REFUSED) begin
                    assert (tag_age_reg[i] < WRITE_BOUND);
                end
                if (tag_state_reg[i] == T_WRITTEN) begin
                    assert (tag_age_reg[i] < FREE_BOUND);
                end
            end
        end
    end
`endif

    // Reachable corner cases
    wire ring_full = (occupied == SLOTS - 1);
    wire third_pass = w_fire && w_pass_reg == 2'd2 && w_ptr_reg == 2'd3;
    wire whole_ring_freed = host_release && head_dist == 2'd3;
    wire deferred_refused = fwpost_rsp_valid && fwpost_rsp_busy;
    wire deferred_written = w_fire && creq_state_reg == 1'b0 && fw_open_reg &&
                            tag_state_reg[fw_tag_reg] == T_REQUESTED;
    wire w_before_aw = w_fire && !aw_fire && cq_aw_valid;

`ifdef RNV_FORMAL_REACH
    // Narrow the models for the search
    // Payload values do not steer the unit, and the store and tracker models act
    // as early as they can. Both only remove behaviour, so a trace found here is
    // a trace of the full models, and the search becomes far cheaper.
    always @(posedge clk) begin
        m_reach_cid : assume (env_cid == {{(CID_W - 2) {1'b0}}, env_fetch_tag});
        m_reach_payload : assume (env_creq_status == '0 && env_creq_dw0 == '0 && env_sqhd == '0 &&
                                  env_vector == '0 && !env_ien && cq_base_page == '0);
        m_reach_eager : assume (env_post_ready && env_rsp_go && env_fetch_go && env_creq_go);
    end

    // Record every corner case reached so far
    // One bounded run then finds a single trace through all of them, which is far
    // cheaper than one cover search per case at this depth.
    logic [5:0] reached_reg;

    always_ff @(posedge clk) begin
        if (rst) begin
            reached_reg <= 6'd0;
        end else begin
            reached_reg <= reached_reg | {ring_full, third_pass, whole_ring_freed,
                                          deferred_refused, deferred_written, w_before_aw};
        end
    end

    always @(posedge clk) begin
        if (!rst) begin
            r_all_reached : assert (reached_reg != 6'h3F);
        end
    end
`else
    always @(posedge clk) begin
        if (!rst) begin
            c_ring_full : cover (ring_full);
            c_third_pass : cover (third_pass);
            c_whole_ring_freed : cover (whole_ring_freed);
            c_deferred_refused : cover (deferred_refused);
            c_deferred_written : cover (deferred_written);
            c_w_before_aw : cover (w_before_aw);
        end
    end
`endif

endmodule
