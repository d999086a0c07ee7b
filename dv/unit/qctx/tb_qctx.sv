// Queue context store testbench
`include "rnv_defs.vh"

module tb_qctx;

    localparam int NUM_Q = `RNV_NUM_Q;
    localparam int MAX_CYCLES = 400000;
    localparam int RSP_TIMEOUT = 64;
    localparam int QUIET_CHECK = 3;

    localparam int SQ_IDS[6] = '{0, 1, 2, 3, 7, 32};
    localparam int CQ_IDS[4] = '{0, 1, 2, 32};

    // Clock and reset
    logic clk = 1'b0;
    logic rst = 1'b1;
    logic ctl_clear = 1'b0;

    always #1 clk = ~clk;

    // Ports
    logic                              qop_valid = 1'b0;
    logic                              qop_ready;
    logic [          `RNV_QOP_W-1:0] qop_code = '0;
    logic [          `RNV_QID_W-1:0] qop_qid = '0;
    logic [                    15:0] qop_value = '0;
    logic [         `RNV_PAGE_W-1:0] qop_base = '0;
    logic [          `RNV_QID_W-1:0] qop_cqid = '0;
    logic [          `RNV_VEC_W-1:0] qop_vector = '0;
    logic                              qop_ien = 1'b0;
    logic                              qop_rsp_valid;
    logic [         `RNV_QRES_W-1:0] qop_rsp_status;
    logic                              sq_del_done_valid;
    logic [          `RNV_QID_W-1:0] sq_del_done_qid;
    logic                              claim_valid = 1'b0;
    logic                              claim_ready;
    logic [          `RNV_QID_W-1:0] claim_sqid = '0;
    logic [                     2:0] claim_count = '0;
    logic                              claim_rsp_valid;
    logic [                     2:0] claim_rsp_count;
    logic [         `RNV_ADDR_W-1:0] claim_rsp_addr;
    logic                              consume_valid = 1'b0;
    logic                              consume_ready;
    logic [          `RNV_QID_W-1:0] consume_sqid = '0;
    logic [                     2:0] consume_count = '0;
    logic                              consume_rsp_valid;
    logic                              post_valid = 1'b0;
    logic                              post_ready;
    logic [          `RNV_QID_W-1:0] post_sqid = '0;
    logic                              post_deferred = 1'b0;
    logic                              post_rsp_valid;
    logic                              post_rsp_busy;
    logic [         `RNV_ADDR_W-1:0] post_rsp_addr;
    logic                              post_rsp_phase;
    logic [         `RNV_QPTR_W-1:0] post_rsp_sqhd;
    logic [          `RNV_VEC_W-1:0] post_rsp_vector;
    logic                              post_rsp_ien;
    logic [          `RNV_NUM_Q-1:0] sq_ready;
    logic [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat;

    rnv_qctx dut (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .qop_valid        (qop_valid),
        .qop_ready        (qop_ready),
        .qop_code         (qop_code),
        .qop_qid          (qop_qid),
        .qop_value        (qop_value),
        .qop_base         (qop_base),
        .qop_cqid         (qop_cqid),
        .qop_vector       (qop_vector),
        .qop_ien          (qop_ien),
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

    // Results
    int passed = 0;
    int failed = 0;
    int cycle = 0;

    function automatic void check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $display("FAIL at cycle %0d: %s", cycle, what);
        end
    endfunction

    // ------------------------------------------------------------------
    // Reference model of the queue state
    // ------------------------------------------------------------------
    bit                  m_sq_valid   [NUM_Q];
    bit                  m_sq_del     [NUM_Q];
    int                  m_sq_tail    [NUM_Q];
    int                  m_sq_fetch   [NUM_Q];
    int                  m_sq_head    [NUM_Q];
    int                  m_sq_out     [NUM_Q];
    int                  m_sq_size    [NUM_Q];
    int                  m_sq_cq      [NUM_Q];
    logic [`RNV_PAGE_W-1:0] m_sq_base [NUM_Q];
    bit                  m_cq_valid   [NUM_Q];
    bit                  m_cq_blocked [NUM_Q];
    bit                  m_cq_phase   [NUM_Q];
    bit                  m_cq_ien     [NUM_Q];
    int                  m_cq_tail    [NUM_Q];
    int                  m_cq_head    [NUM_Q];
    int                  m_cq_infl    [NUM_Q];
    int                  m_cq_size    [NUM_Q];
    int                  m_cq_vec     [NUM_Q];
    logic [`RNV_PAGE_W-1:0] m_cq_base [NUM_Q];

    // Fetched commands by state: claimed, consumed, deferred
    int                  pool_uncons  [NUM_Q];
    int                  pool_live    [NUM_Q];
    int                  pool_def     [NUM_Q];

    int                  del_expect[$];

    // Coverage of the cases the test must reach
    int                  cov_status   [16];
    int                  cov_grant    [5];
    int                  cov_block_set;
    int                  cov_unblock_head;
    int                  cov_unblock_defer;
    int                  cov_unblock_create;
    int                  cov_del_now;
    int                  cov_del_at_post;
    int                  cov_phase_wrap;
    int                  cov_def_busy;
    int                  cov_def_post;
    int                  cov_page_limit;
    int                  cov_fetch_wrap;
    int                  cov_head_wrap;
    int                  cov_page_carry;

    function automatic int mod(input int a, input int n);
        int r;
        r = a % n;
        if (r < 0) r += n;
        return r;
    endfunction

    function automatic int min2(input int a, input int b);
        return (a < b) ? a : b;
    endfunction

    function automatic int cq_free(input int c);
        return m_cq_size[c] - 1 - mod(m_cq_tail[c] - m_cq_head[c], m_cq_size[c]);
    endfunction

    function automatic bit model_ready(input int q);
        return m_sq_valid[q] && !m_sq_del[q] && (m_sq_tail[q] != m_sq_fetch[q]) && !m_cq_blocked[m_sq_cq[q]];
    endfunction

    function automatic void model_reset();
        for (int q = 0; q < NUM_Q; q++) begin
            m_sq_valid[q]   = 0;
            m_sq_del[q]     = 0;
            m_cq_valid[q]   = 0;
            m_cq_blocked[q] = 0;
            pool_uncons[q]  = 0;
            pool_live[q]    = 0;
            pool_def[q]     = 0;
        end
        del_expect.delete();
    endfunction

    function automatic void note_block_clear(input int c, inout int counter);
        if (m_cq_blocked[c]) counter++;
        m_cq_blocked[c] = 0;
    endfunction

    // Queue operation, applied when the store accepts it
    function automatic int model_qop(input int code, input int qid, input int value,
                                     input logic [`RNV_PAGE_W-1:0] base, input int cqid,
                                     input int vector, input bit ien);
        if (qid >= NUM_Q) return `RNV_QRES_BAD_QID;
        case (code)
            `RNV_QOP_DB_SQ_TAIL: begin
                int added, room;
                if (!m_sq_valid[qid] || m_sq_del[qid]) return `RNV_QRES_NO_QUEUE;
                if (value >= m_sq_size[qid]) return `RNV_QRES_DB_RANGE;
                added = mod(value - m_sq_tail[qid], m_sq_size[qid]);
                room  = mod(m_sq_head[qid] - m_sq_tail[qid] - 1, m_sq_size[qid]);
                if (added > room) return `RNV_QRES_DB_SQ_PASS;
                m_sq_tail[qid] = value;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DB_CQ_HEAD: begin
                if (!m_cq_valid[qid]) return `RNV_QRES_NO_QUEUE;
                if (value >= m_cq_size[qid]) return `RNV_QRES_DB_RANGE;
                if (mod(value - m_cq_head[qid], m_cq_size[qid]) > mod(m_cq_tail[qid] - m_cq_head[qid], m_cq_size[qid]))
                    return `RNV_QRES_DB_CQ_PASS;
                m_cq_head[qid] = value;
                note_block_clear(qid, cov_unblock_head);
                return `RNV_QRES_OK;
            end
            `RNV_QOP_CREATE_SQ: begin
                if (m_sq_valid[qid]) return `RNV_QRES_Q_EXISTS;
                if (value < 1 || value > 1023) return `RNV_QRES_BAD_SIZE;
                if (cqid >= NUM_Q || !m_cq_valid[cqid]) return `RNV_QRES_NO_CQ;
                m_sq_valid[qid] = 1;
                m_sq_del[qid]   = 0;
                m_sq_tail[qid]  = 0;
                m_sq_fetch[qid] = 0;
                m_sq_head[qid]  = 0;
                m_sq_out[qid]   = 0;
                m_sq_size[qid]  = value + 1;
                m_sq_cq[qid]    = cqid;
                m_sq_base[qid]  = base;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_CREATE_CQ: begin
                if (m_cq_valid[qid]) return `RNV_QRES_Q_EXISTS;
                if (value < 1 || value > 1023) return `RNV_QRES_BAD_SIZE;
                m_cq_valid[qid] = 1;
                m_cq_tail[qid]  = 0;
                m_cq_head[qid]  = 0;
                m_cq_phase[qid] = 1;
                m_cq_infl[qid]  = 0;
                m_cq_size[qid]  = value + 1;
                m_cq_vec[qid]   = vector;
                m_cq_ien[qid]   = ien;
                m_cq_base[qid]  = base;
                note_block_clear(qid, cov_unblock_create);
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DELETE_SQ: begin
                if (!m_sq_valid[qid] || m_sq_del[qid]) return `RNV_QRES_NO_QUEUE;
                if (m_sq_out[qid] == 0) begin
                    m_sq_valid[qid] = 0;
                    del_expect.push_back(qid);
                    cov_del_now++;
                end else begin
                    m_sq_del[qid] = 1;
                end
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DELETE_CQ: begin
                if (!m_cq_valid[qid]) return `RNV_QRES_NO_QUEUE;
                for (int q = 0; q < NUM_Q; q++) begin
                    if (m_sq_valid[q] && m_sq_cq[q] == qid) return `RNV_QRES_CQ_IN_USE;
                end
                m_cq_valid[qid] = 0;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DEFER: begin
                int c;
                if (!m_sq_valid[qid]) return `RNV_QRES_NO_QUEUE;
                c = m_sq_cq[qid];
                if (m_cq_infl[c] == 0) return `RNV_QRES_NOT_OUT;
                m_cq_infl[c]--;
                note_block_clear(c, cov_unblock_defer);
                return `RNV_QRES_OK;
            end
            default: return `RNV_QRES_NO_QUEUE;
        endcase
    endfunction

    // Claim: grant entries against the ring, the page and the CQ credit
    function automatic void model_claim(input int q, input int count, output int n,
                                        output logic [63:0] addr);
        int c, to_tail, to_end, to_page, credit;
        n    = 0;
        addr = 'x;
        if (q >= NUM_Q || !m_sq_valid[q] || m_sq_del[q]) return;
        c       = m_sq_cq[q];
        to_tail = mod(m_sq_tail[q] - m_sq_fetch[q], m_sq_size[q]);
        to_end  = m_sq_size[q] - m_sq_fetch[q];
        to_page = 64 - (m_sq_fetch[q] % 64);
        credit  = cq_free(c) - m_cq_infl[c];
        if (credit < 0) credit = 0;
        n = min2(min2(count, to_tail), min2(min2(to_end, to_page), credit));
        if (credit == 0 && to_tail > 0) begin
            if (!m_cq_blocked[c]) cov_block_set++;
            m_cq_blocked[c] = 1;
        end
        if (to_page < min2(min2(count, to_tail), min2(to_end, credit))) cov_page_limit++;
        if (n == 0) return;
        addr = {m_sq_base[q], 12'h000} + 64'(m_sq_fetch[q]) * 64;
        if (addr[63:12] != m_sq_base[q]) cov_page_carry++;
        m_sq_fetch[q] = m_sq_fetch[q] + n;
        if (m_sq_fetch[q] == m_sq_size[q]) begin
            m_sq_fetch[q] = 0;
            cov_fetch_wrap++;
        end
        m_sq_out[q]  += n;
        m_cq_infl[c] += n;
    endfunction

    function automatic void model_consume(input int q, input int count);
        if (q >= NUM_Q || !m_sq_valid[q]) return;
        if (m_sq_head[q] + count >= m_sq_size[q]) cov_head_wrap++;
        m_sq_head[q] = mod(m_sq_head[q] + count, m_sq_size[q]);
    endfunction

    // Post: take the CQ tail slot unless a deferred post finds no free slot
    function automatic void model_post(input int q, input bit deferred, output bit busy,
                                       output logic [63:0] addr, output bit phase, output int sqhd,
                                       output int vector, output bit ien);
        int c;
        busy   = 1;
        addr   = 'x;
        phase  = 0;
        sqhd   = 0;
        vector = 0;
        ien    = 0;
        if (q >= NUM_Q || !m_sq_valid[q]) return;
        c = m_sq_cq[q];
        if (deferred && (cq_free(c) - m_cq_infl[c]) <= 0) begin
            cov_def_busy++;
            return;
        end
        check(cq_free(c) > 0, "model: post found its CQ full");
        busy   = 0;
        addr   = {m_cq_base[c], 12'h000} + 64'(m_cq_tail[c]) * 16;
        phase  = m_cq_phase[c];
        sqhd   = m_sq_head[q];
        vector = m_cq_vec[c];
        ien    = m_cq_ien[c];
        m_cq_tail[c]++;
        if (m_cq_tail[c] == m_cq_size[c]) begin
            m_cq_tail[c]  = 0;
            m_cq_phase[c] = !m_cq_phase[c];
            cov_phase_wrap++;
        end
        if (deferred) begin
            cov_def_post++;
        end else begin
            check(m_cq_infl[c] > 0, "model: post with nothing in flight");
            m_cq_infl[c]--;
        end
        m_sq_out[q]--;
        if (m_sq_out[q] == 0 && m_sq_del[q]) begin
            m_sq_valid[q] = 0;
            m_sq_del[q]   = 0;
            del_expect.push_back(q);
            cov_del_at_post++;
        end
    endfunction

    // ------------------------------------------------------------------
    // Stimulus choices
    // ------------------------------------------------------------------
    function automatic int rnd(input int lo, input int hi);
        return $urandom_range(hi, lo);
    endfunction

    function automatic int pick_sq();
        return SQ_IDS[rnd(0, 5)];
    endfunction

    function automatic int pick_cq();
        return CQ_IDS[rnd(0, 3)];
    endfunction

    function automatic int pick_size();
        int r;
        r = rnd(0, 99);
        if (r < 55) return rnd(2, 5);
        if (r < 80) return rnd(6, 16);
        if (r < 90) return rnd(60, 140);
        if (r < 97) return rnd(250, 400);
        return 1024;
    endfunction

    function automatic logic [`RNV_PAGE_W-1:0] pick_base();
        logic [`RNV_PAGE_W-1:0] b;
        b = {$urandom, $urandom};
        case (rnd(0, 9))
            0, 1:    b[7:0] = 8'hFF;
            2:       b = '1;
            default: ;
        endcase
        return b;
    endfunction

    // ------------------------------------------------------------------
    // Request and response tracking
    // ------------------------------------------------------------------
    // Random stimulus is on while traffic is set; directed steps load a port's
    // request and wait for its response.
    bit                     traffic = 0;
    bit                     qop_wait = 0;
    bit                     claim_wait = 0;
    bit                     consume_wait = 0;
    bit                     post_wait = 0;
    int                     qop_age;
    int                     claim_age;
    int                     consume_age;
    int                     post_age;
    bit                     qop_reserved;
    int                     exp_qop_status;
    int                     exp_claim_n;
    logic [63:0]            exp_claim_addr;
    bit                     exp_post_busy;
    logic [63:0]            exp_post_addr;
    bit                     exp_post_phase;
    int                     exp_post_sqhd;
    int                     exp_post_vector;
    bit                     exp_post_ien;
    int                     last_qop_status;
    int                     last_claim_n;
    bit                     last_post_busy;
    int                     responses = 0;
    int                     quiet = 0;
    int                     qop_sent = -1;
    int                     claim_sent = -1;
    int                     post_sent = -1;
    int                     qop_latency;
    int                     claim_latency;
    int                     post_latency;

    task automatic drive_qop(input int code, input int qid, input int value,
                             input logic [`RNV_PAGE_W-1:0] base, input int cqid,
                             input int vector, input bit ien, input bit reserved);
        qop_valid    <= 1'b1;
        qop_code     <= code[`RNV_QOP_W-1:0];
        qop_qid      <= qid[`RNV_QID_W-1:0];
        qop_value    <= value[15:0];
        qop_base     <= base;
        qop_cqid     <= cqid[`RNV_QID_W-1:0];
        qop_vector   <= vector[`RNV_VEC_W-1:0];
        qop_ien      <= ien;
        qop_reserved = reserved;
        qop_wait     = 1;
        qop_age      = 0;
    endtask

    task automatic drive_claim(input int q, input int count);
        claim_valid <= 1'b1;
        claim_sqid  <= q[`RNV_QID_W-1:0];
        claim_count <= count[2:0];
        claim_wait  = 1;
        claim_age   = 0;
    endtask

    task automatic drive_consume(input int q, input int count);
        consume_valid <= 1'b1;
        consume_sqid  <= q[`RNV_QID_W-1:0];
        consume_count <= count[2:0];
        consume_wait  = 1;
        consume_age   = 0;
    endtask

    task automatic drive_post(input int q, input bit deferred);
        post_valid    <= 1'b1;
        post_sqid     <= q[`RNV_QID_W-1:0];
        post_deferred <= deferred;
        post_wait     = 1;
        post_age      = 0;
    endtask

    // Random queue operation
    task automatic random_qop();
        int r, q, c, v, size, used, room, cnt;
        r = rnd(0, 99);
        if (r < 28) begin
            q = pick_sq();
            v = $urandom & 16'hFFFF;
            if (m_sq_valid[q]) begin
                size = m_sq_size[q];
                room = mod(m_sq_head[q] - m_sq_tail[q] - 1, size);
                used = mod(m_sq_tail[q] - m_sq_head[q], size);
                cnt  = rnd(0, 99);
                if (cnt < 75) v = mod(m_sq_tail[q] + rnd(0, room), size);
                else if (cnt < 85) v = size + rnd(0, 40);
                else if (cnt < 95 && used > 0) v = mod(m_sq_head[q] + rnd(0, used - 1), size);
            end
            drive_qop(`RNV_QOP_DB_SQ_TAIL, q, v, '0, 0, 0, 0, 0);
        end else if (r < 50) begin
            c = pick_cq();
            v = $urandom & 16'hFFFF;
            if (m_cq_valid[c]) begin
                size = m_cq_size[c];
                used = mod(m_cq_tail[c] - m_cq_head[c], size);
                room = size - 1 - used;
                cnt  = rnd(0, 99);
                if (cnt < 40) v = m_cq_tail[c];
                else if (cnt < 75) v = mod(m_cq_head[c] + rnd(0, used), size);
                else if (cnt < 85) v = size + rnd(0, 40);
                else if (cnt < 95 && room > 0) v = mod(m_cq_tail[c] + 1 + rnd(0, room - 1), size);
            end
            drive_qop(`RNV_QOP_DB_CQ_HEAD, c, v, '0, 0, 0, 0, 0);
        end else if (r < 60) begin
            q = pick_sq();
            c = pick_cq();
            if (rnd(0, 9) == 0) c = rnd(33, 63);
            v = (rnd(0, 9) == 0) ? ((rnd(0, 1) == 1) ? 0 : rnd(1024, 65535)) : pick_size() - 1;
            drive_qop(`RNV_QOP_CREATE_SQ, q, v, pick_base(), c, 0, 0, 0);
        end else if (r < 68) begin
            c = pick_cq();
            v = (rnd(0, 9) == 0) ? ((rnd(0, 1) == 1) ? 0 : rnd(1024, 65535)) : pick_size() - 1;
            drive_qop(`RNV_QOP_CREATE_CQ, c, v, pick_base(), 0, rnd(0, 32), rnd(0, 1), 0);
        end else if (r < 74) begin
            drive_qop(`RNV_QOP_DELETE_SQ, pick_sq(), 0, '0, 0, 0, 0, 0);
        end else if (r < 79) begin
            drive_qop(`RNV_QOP_DELETE_CQ, pick_cq(), 0, '0, 0, 0, 0, 0);
        end else if (r < 92) begin
            // Defer a consumed command, or ask for one where the answer cannot change
            q = pick_sq();
            if (pool_live[q] > 0) begin
                pool_live[q]--;
                drive_qop(`RNV_QOP_DEFER, q, 0, '0, 0, 0, 0, 1);
            end else if (!m_sq_valid[q] || defer_refused_safely(q)) begin
                drive_qop(`RNV_QOP_DEFER, q, 0, '0, 0, 0, 0, 0);
            end
        end else if (r < 95) begin
            drive_qop(rnd(0, 1) == 1 ? 0 : rnd(8, 15), pick_sq(), 0, '0, 0, 0, 0, 0);
        end else begin
            drive_qop(rnd(1, 7), rnd(33, 63), rnd(1, 20), pick_base(), pick_cq(), 0, 0, 0);
        end
    endtask

    // A defer is sure to be refused when the CQ has nothing in flight and no SQ on
    // it has entries to claim, because only this port could change either.
    function automatic bit defer_refused_safely(input int q);
        int c;
        c = m_sq_cq[q];
        if (m_cq_infl[c] != 0) return 0;
        for (int s = 0; s < NUM_Q; s++) begin
            if (m_sq_valid[s] && m_sq_cq[s] == c && m_sq_tail[s] != m_sq_fetch[s]) return 0;
        end
        return 1;
    endfunction

    // Keep the commands in flight within the tag count, as the tracker does
    function automatic bit tags_left();
        int total;
        total = 0;
        for (int q = 0; q < NUM_Q; q++) if (m_sq_valid[q]) total += m_sq_out[q];
        return total <= `RNV_NUM_TAGS - 4;
    endfunction

    task automatic random_claim();
        int choices[$];
        int q;
        if (!tags_left()) return;
        for (int s = 0; s < NUM_Q; s++) if (model_ready(s)) choices.push_back(s);
        if (choices.size() > 0 && rnd(0, 9) < 7) q = choices[rnd(0, choices.size() - 1)];
        else if (rnd(0, 19) == 0) q = rnd(33, 63);
        else q = pick_sq();
        drive_claim(q, rnd(1, 4));
    endtask

    task automatic random_consume();
        int choices[$];
        int q, n;
        for (int s = 0; s < NUM_Q; s++) if (pool_uncons[s] > 0) choices.push_back(s);
        if (choices.size() == 0) return;
        q = choices[rnd(0, choices.size() - 1)];
        n = rnd(1, min2(4, pool_uncons[q]));
        pool_uncons[q] -= n;
        drive_consume(q, n);
    endtask

    task automatic random_post();
        int live[$];
        int held[$];
        int q;
        for (int s = 0; s < NUM_Q; s++) begin
            if (pool_live[s] > 0) live.push_back(s);
            if (pool_def[s] > 0) held.push_back(s);
        end
        if (held.size() > 0 && (live.size() == 0 || rnd(0, 3) == 0)) begin
            q = held[rnd(0, held.size() - 1)];
            pool_def[q]--;
            drive_post(q, 1);
        end else if (live.size() > 0) begin
            q = live[rnd(0, live.size() - 1)];
            pool_live[q]--;
            drive_post(q, 0);
        end
    endtask

    // ------------------------------------------------------------------
    // Monitor: model every accepted request and check every response
    // ------------------------------------------------------------------
    always @(posedge clk) begin
        cycle++;
        if (cycle > MAX_CYCLES) $fatal(1, "watchdog: test still running after %0d cycles", MAX_CYCLES);

        if (rst) begin
            check(!qop_ready && !claim_ready && !consume_ready && !post_ready && !qop_rsp_valid &&
                  !claim_rsp_valid && !consume_rsp_valid && !post_rsp_valid && !sq_del_done_valid &&
                  sq_ready == '0, "outputs quiet in reset");
        end else begin
            bit activity;
            activity = 0;

            // Note when each request was first presented
            if (qop_valid && qop_sent < 0) qop_sent = cycle;
            if (claim_valid && claim_sent < 0) claim_sent = cycle;
            if (post_valid && post_sent < 0) post_sent = cycle;

            // Responses
            if (qop_rsp_valid) begin
                activity = 1;
                check(qop_wait, "queue operation response without request");
                check(qop_rsp_status == exp_qop_status[`RNV_QRES_W-1:0],
                      $sformatf("qop status %0d, expected %0d", qop_rsp_status, exp_qop_status));
                last_qop_status = qop_rsp_status;
                qop_latency     = cycle - qop_sent;
                qop_sent        = -1;
                qop_wait        = 0;
                responses++;
            end
            if (claim_rsp_valid) begin
                activity = 1;
                check(claim_wait, "claim response without request");
                check(claim_rsp_count == exp_claim_n[2:0],
                      $sformatf("claim count %0d, expected %0d", claim_rsp_count, exp_claim_n));
                if (exp_claim_n != 0) begin
                    check(claim_rsp_addr == exp_claim_addr,
                          $sformatf("claim address %h, expected %h", claim_rsp_addr, exp_claim_addr));
                end
                last_claim_n  = claim_rsp_count;
                claim_latency = cycle - claim_sent;
                claim_sent    = -1;
                claim_wait    = 0;
                responses++;
            end
            if (consume_rsp_valid) begin
                activity = 1;
                check(consume_wait, "consume response without request");
                consume_wait = 0;
                responses++;
            end
            if (post_rsp_valid) begin
                activity = 1;
                check(post_wait, "post response without request");
                check(post_rsp_busy == exp_post_busy,
                      $sformatf("post busy %0d, expected %0d", post_rsp_busy, exp_post_busy));
                if (!exp_post_busy) begin
                    check(post_rsp_addr == exp_post_addr,
                          $sformatf("post address %h, expected %h", post_rsp_addr, exp_post_addr));
                    check(post_rsp_phase == exp_post_phase, "post phase");
                    check(post_rsp_sqhd == exp_post_sqhd[`RNV_QPTR_W-1:0],
                          $sformatf("post SQHD %0d, expected %0d", post_rsp_sqhd, exp_post_sqhd));
                    check(post_rsp_vector == exp_post_vector[`RNV_VEC_W-1:0], "post vector");
                    check(post_rsp_ien == exp_post_ien, "post interrupt enable");
                end
                last_post_busy = post_rsp_busy;
                post_latency   = cycle - post_sent;
                post_sent      = -1;
                post_wait      = 0;
                responses++;
            end
            if (sq_del_done_valid) begin
                activity = 1;
                if (del_expect.size() == 0) begin
                    check(0, $sformatf("unexpected SQ delete done for %0d", sq_del_done_qid));
                end else begin
                    check(sq_del_done_qid == del_expect[0][`RNV_QID_W-1:0],
                          $sformatf("SQ delete done for %0d, expected %0d", sq_del_done_qid, del_expect[0]));
                    void'(del_expect.pop_front());
                end
            end

            // Accepted requests, in the order the store takes them
            if ((qop_valid && qop_ready) || (claim_valid && claim_ready) ||
                (consume_valid && consume_ready) || (post_valid && post_ready)) begin
                check($onehot0({qop_valid && qop_ready, claim_valid && claim_ready,
                                consume_valid && consume_ready, post_valid && post_ready}),
                      "one request accepted at a time");
            end
            if (qop_valid && qop_ready) begin
                activity = 1;
                exp_qop_status = model_qop(qop_code, qop_qid, qop_value, qop_base, qop_cqid, qop_vector, qop_ien);
                cov_status[exp_qop_status]++;
                if (qop_code == `RNV_QOP_DEFER && qop_reserved) begin
                    if (exp_qop_status == `RNV_QRES_OK) pool_def[qop_qid]++;
                    else pool_live[qop_qid]++;
                end
                qop_valid <= 1'b0;
            end
            if (claim_valid && claim_ready) begin
                activity = 1;
                model_claim(claim_sqid, claim_count, exp_claim_n, exp_claim_addr);
                cov_grant[exp_claim_n]++;
                if (claim_sqid < NUM_Q) pool_uncons[claim_sqid] += exp_claim_n;
                claim_valid <= 1'b0;
            end
            if (consume_valid && consume_ready) begin
                activity = 1;
                model_consume(consume_sqid, consume_count);
                pool_live[consume_sqid] += consume_count;
                consume_valid <= 1'b0;
            end
            if (post_valid && post_ready) begin
                activity = 1;
                model_post(post_sqid, post_deferred, exp_post_busy, exp_post_addr, exp_post_phase,
                           exp_post_sqhd, exp_post_vector, exp_post_ien);
                if (exp_post_busy && post_deferred) pool_def[post_sqid]++;
                post_valid <= 1'b0;
            end

            // Response deadlines
            if (qop_wait && ++qop_age > RSP_TIMEOUT) $fatal(1, "queue operation response missing");
            if (claim_wait && ++claim_age > RSP_TIMEOUT) $fatal(1, "claim response missing");
            if (consume_wait && ++consume_age > RSP_TIMEOUT) $fatal(1, "consume response missing");
            if (post_wait && ++post_age > RSP_TIMEOUT) $fatal(1, "post response missing");

            // Compare the flags once the store has been quiet for a few cycles
            if (activity || qop_wait || claim_wait || consume_wait || post_wait) quiet = 0;
            else quiet++;
            if (quiet == QUIET_CHECK) check_flags();

            // New random requests
            if (traffic) begin
                if (!qop_wait && rnd(0, 3) == 0) random_qop();
                if (!claim_wait && rnd(0, 2) == 0) random_claim();
                if (!consume_wait && rnd(0, 1) == 0) random_consume();
                if (!post_wait && rnd(0, 1) == 0) random_post();
            end
        end
    end

    task automatic check_flags();
        logic [NUM_Q-1:0] expect_ready;
        bit               cqid_ok;
        cqid_ok = 1;
        for (int q = 0; q < NUM_Q; q++) begin
            expect_ready[q] = model_ready(q);
            if (m_sq_valid[q] && sq_cqid_flat[q*`RNV_QID_W+:`RNV_QID_W] != m_sq_cq[q][`RNV_QID_W-1:0]) cqid_ok = 0;
        end
        check(sq_ready == expect_ready, $sformatf("sq_ready %h, expected %h", sq_ready, expect_ready));
        check(cqid_ok, "sq_cqid_flat of valid SQs");
        check(del_expect.size() == 0, "every expected SQ delete done arrived");
    endtask

    // ------------------------------------------------------------------
    // Directed steps
    // ------------------------------------------------------------------
    task automatic settle();
        while (qop_wait || claim_wait || consume_wait || post_wait) @(posedge clk);
        repeat (QUIET_CHECK + 1) @(posedge clk);
    endtask

    task automatic qop(input int code, input int qid, input int value, input int cqid, input int expect_status);
        @(posedge clk);
        drive_qop(code, qid, value, pick_base(), cqid, qid, 1, 0);
        settle();
        check(last_qop_status == expect_status,
              $sformatf("directed qop %0d on %0d: status %0d, expected %0d", code, qid, last_qop_status, expect_status));
    endtask

    task automatic claim(input int q, input int count, input int expect_n);
        @(posedge clk);
        drive_claim(q, count);
        settle();
        check(last_claim_n == expect_n,
              $sformatf("directed claim on %0d: granted %0d, expected %0d", q, last_claim_n, expect_n));
    endtask

    task automatic consume(input int q, input int count);
        @(posedge clk);
        pool_uncons[q] -= count;
        drive_consume(q, count);
        settle();
    endtask

    task automatic post(input int q, input bit deferred, input bit expect_busy);
        @(posedge clk);
        if (deferred) pool_def[q]--;
        else pool_live[q]--;
        drive_post(q, deferred);
        settle();
        check(last_post_busy == expect_busy, $sformatf("directed post on %0d: busy %0d", q, last_post_busy));
    endtask

    task automatic defer(input int q, input int expect_status);
        @(posedge clk);
        if (expect_status == `RNV_QRES_OK) pool_live[q]--;
        drive_qop(`RNV_QOP_DEFER, q, 0, '0, 0, 0, 0, expect_status == `RNV_QRES_OK);
        settle();
        check(last_qop_status == expect_status, $sformatf("directed defer on %0d: status %0d", q, last_qop_status));
    endtask

    task automatic expect_ready(input int q, input bit value);
        check(sq_ready[q] == value, $sformatf("directed sq_ready[%0d] = %0d, expected %0d", q, sq_ready[q], value));
    endtask

    task automatic directed();
        int ready_latency;
        $display("directed: credit, blocking and defer");
        qop(`RNV_QOP_CREATE_CQ, 1, 3, 0, `RNV_QRES_OK);
        qop(`RNV_QOP_CREATE_SQ, 1, 7, 1, `RNV_QRES_OK);
        expect_ready(1, 0);

        // Time the doorbell to the ready flag, and the claim, on an idle store
        @(posedge clk);
        drive_qop(`RNV_QOP_DB_SQ_TAIL, 1, 7, '0, 0, 0, 0, 0);
        for (int wait_cycles = 0; wait_cycles < 20 && !sq_ready[1]; wait_cycles++) begin
            @(posedge clk);
            ready_latency = wait_cycles;
        end
        settle();
        check(last_qop_status == `RNV_QRES_OK, "first tail doorbell accepted");
        $display("latency: tail doorbell response %0d cycles, SQ ready %0d cycles", qop_latency,
                 ready_latency);
        check(qop_latency <= 5, "tail doorbell response within 5 cycles");
        check(ready_latency <= 5, "SQ ready within 5 cycles of the doorbell");
        expect_ready(1, 1);
        claim(1, 4, 3);
        $display("latency: claim response %0d cycles", claim_latency);
        check(claim_latency <= 7, "claim response within 7 cycles");
        claim(1, 4, 0);
        expect_ready(1, 0);
        consume(1, 3);
        defer(1, `RNV_QRES_OK);
        expect_ready(1, 1);
        claim(1, 4, 1);
        claim(1, 2, 0);
        expect_ready(1, 0);
        consume(1, 1);
        post(1, 0, 0);
        $display("latency: post response %0d cycles", post_latency);
        check(post_latency <= 5, "post response within 5 cycles");
        post(1, 0, 0);
        post(1, 0, 0);
        post(1, 1, 1);
        qop(`RNV_QOP_DB_CQ_HEAD, 1, 3, 0, `RNV_QRES_OK);
        expect_ready(1, 1);
        post(1, 1, 0);
        qop(`RNV_QOP_DB_CQ_HEAD, 1, 0, 0, `RNV_QRES_OK);

        $display("directed: invalid doorbells");
        qop(`RNV_QOP_DB_SQ_TAIL, 1, 8, 0, `RNV_QRES_DB_RANGE);
        qop(`RNV_QOP_DB_SQ_TAIL, 1, 16'hFFFF, 0, `RNV_QRES_DB_RANGE);
        qop(`RNV_QOP_DB_SQ_TAIL, 1, 5, 0, `RNV_QRES_DB_SQ_PASS);
        qop(`RNV_QOP_DB_SQ_TAIL, 4, 0, 0, `RNV_QRES_NO_QUEUE);
        qop(`RNV_QOP_DB_SQ_TAIL, 40, 0, 0, `RNV_QRES_BAD_QID);
        qop(`RNV_QOP_DB_CQ_HEAD, 1, 4, 0, `RNV_QRES_DB_RANGE);
        qop(`RNV_QOP_DB_CQ_HEAD, 1, 2, 0, `RNV_QRES_DB_CQ_PASS);
        qop(`RNV_QOP_DB_CQ_HEAD, 5, 0, 0, `RNV_QRES_NO_QUEUE);
        qop(`RNV_QOP_DEFER, 1, 0, 0, `RNV_QRES_NOT_OUT);

        $display("directed: create and delete refusals");
        qop(`RNV_QOP_CREATE_SQ, 1, 7, 1, `RNV_QRES_Q_EXISTS);
        qop(`RNV_QOP_CREATE_SQ, 2, 0, 1, `RNV_QRES_BAD_SIZE);
        qop(`RNV_QOP_CREATE_SQ, 2, 1024, 1, `RNV_QRES_BAD_SIZE);
        qop(`RNV_QOP_CREATE_SQ, 2, 7, 3, `RNV_QRES_NO_CQ);
        qop(`RNV_QOP_CREATE_SQ, 2, 7, 45, `RNV_QRES_NO_CQ);
        qop(`RNV_QOP_CREATE_CQ, 1, 3, 0, `RNV_QRES_Q_EXISTS);
        qop(`RNV_QOP_CREATE_CQ, 2, 0, 0, `RNV_QRES_BAD_SIZE);
        qop(`RNV_QOP_DELETE_CQ, 1, 0, 0, `RNV_QRES_CQ_IN_USE);
        qop(`RNV_QOP_DELETE_CQ, 9, 0, 0, `RNV_QRES_NO_QUEUE);
        qop(`RNV_QOP_DELETE_SQ, 9, 0, 0, `RNV_QRES_NO_QUEUE);
        qop(0, 1, 0, 0, `RNV_QRES_NO_QUEUE);

        $display("directed: delete SQ finishing at its last post");
        qop(`RNV_QOP_DB_SQ_TAIL, 1, 1, 0, `RNV_QRES_OK);
        claim(1, 4, 3);
        consume(1, 3);
        qop(`RNV_QOP_DELETE_SQ, 1, 0, 0, `RNV_QRES_OK);
        expect_ready(1, 0);
        qop(`RNV_QOP_DELETE_SQ, 1, 0, 0, `RNV_QRES_NO_QUEUE);
        qop(`RNV_QOP_DB_SQ_TAIL, 1, 3, 0, `RNV_QRES_NO_QUEUE);
        claim(1, 1, 0);
        qop(`RNV_QOP_DELETE_CQ, 1, 0, 0, `RNV_QRES_CQ_IN_USE);
        post(1, 0, 0);
        post(1, 0, 0);
        check(cov_del_at_post == 0, "delete waits for the last post");
        expect_ready(1, 0);
        post(1, 0, 0);
        check(cov_del_at_post == 1, "delete finished at the last post");
        qop(`RNV_QOP_DB_CQ_HEAD, 1, 2, 0, `RNV_QRES_OK);

        $display("directed: a new CQ starts unblocked");
        qop(`RNV_QOP_CREATE_CQ, 2, 1, 0, `RNV_QRES_OK);
        qop(`RNV_QOP_CREATE_SQ, 2, 7, 2, `RNV_QRES_OK);
        qop(`RNV_QOP_DB_SQ_TAIL, 2, 3, 0, `RNV_QRES_OK);
        claim(2, 4, 1);
        claim(2, 4, 0);
        expect_ready(2, 0);
        consume(2, 1);
        post(2, 0, 0);
        qop(`RNV_QOP_DELETE_SQ, 2, 0, 0, `RNV_QRES_OK);
        qop(`RNV_QOP_DELETE_CQ, 2, 0, 0, `RNV_QRES_OK);
        qop(`RNV_QOP_CREATE_CQ, 2, 3, 0, `RNV_QRES_OK);
        qop(`RNV_QOP_CREATE_SQ, 2, 7, 2, `RNV_QRES_OK);
        qop(`RNV_QOP_DB_SQ_TAIL, 2, 1, 0, `RNV_QRES_OK);
        expect_ready(2, 1);
        claim(2, 4, 1);

        $display("directed: claims cut at a 4 KiB page");
        @(posedge clk);
        drive_qop(`RNV_QOP_CREATE_CQ, 32, 1023, 52'hA_BCDE_FFFF_FFFF, 0, 32, 0, 0);
        settle();
        @(posedge clk);
        drive_qop(`RNV_QOP_CREATE_SQ, 32, 129, 52'h1_2345_FFFF_FFFF, 32, 0, 0, 0);
        settle();
        qop(`RNV_QOP_DB_SQ_TAIL, 32, 100, 0, `RNV_QRES_OK);
        claim(32, 2, 2);
        for (int i = 0; i < 15; i++) claim(32, 4, 4);
        claim(32, 4, 2);
        check(cov_page_limit > 0, "claim cut at the page end");
        claim(32, 4, 4);
        check(cov_page_carry > 0, "claim address in the next page");
    endtask

    // ------------------------------------------------------------------
    // Test sequence
    // ------------------------------------------------------------------
    task automatic run_traffic(input int cycles);
        for (int i = 0; i < cycles; i += 400) begin
            traffic = 1;
            repeat (400) @(posedge clk);
            traffic = 0;
            settle();
            if (i % 4000 == 0) $display("traffic: cycle %0d, %0d responses, %0d checks passed", cycle, responses, passed);
        end
    endtask

    task automatic clear_queues();
        @(posedge clk);
        ctl_clear <= 1'b1;
        @(posedge clk);
        ctl_clear <= 1'b0;
        model_reset();
        repeat (2) @(posedge clk);
        check(sq_ready == '0, "no SQ ready after clear");
    endtask

    initial begin
        model_reset();
        for (int i = 0; i < 16; i++) cov_status[i] = 0;
        for (int i = 0; i < 5; i++) cov_grant[i] = 0;
        repeat (4) @(posedge clk);
        rst <= 1'b0;
        repeat (2) @(posedge clk);

        directed();

        $display("random: traffic on 6 SQs and 4 CQs");
        run_traffic(16000);

        $display("random: controller clear, then queues over stale memory");
        clear_queues();
        run_traffic(16000);

        $display("random: reset in mid-traffic");
        traffic = 1;
        repeat (777) @(posedge clk);
        traffic = 0;

        // Change reset between clock edges, away from the monitor
        @(negedge clk);
        rst           = 1'b1;
        qop_valid     = 1'b0;
        claim_valid   = 1'b0;
        consume_valid = 1'b0;
        post_valid    = 1'b0;
        qop_wait      = 0;
        claim_wait    = 0;
        consume_wait  = 0;
        post_wait     = 0;
        model_reset();
        repeat (3) @(negedge clk);

        // Present a request in the first cycle out of reset
        rst = 1'b0;
        drive_qop(`RNV_QOP_CREATE_CQ, 0, 5, pick_base(), 0, 0, 1, 0);
        settle();
        check(last_qop_status == `RNV_QRES_OK, "request in the first cycle after reset");
        run_traffic(16000);

        $display("coverage: statuses and cases reached");
        for (int s = `RNV_QRES_OK; s <= `RNV_QRES_NOT_OUT; s++) begin
            check(cov_status[s] > 0, $sformatf("status %0d produced", s));
        end
        for (int n = 0; n <= 4; n++) begin
            check(cov_grant[n] > 0, $sformatf("claim granting %0d seen", n));
        end
        check(cov_block_set > 0, "CQ blocked by a claim");
        check(cov_unblock_head > 0, "blocked CQ released by a head doorbell");
        check(cov_unblock_defer > 0, "blocked CQ released by a defer");
        check(cov_unblock_create > 0, "blocked CQ cleared by its create");
        check(cov_del_now > 0, "SQ delete finished at once");
        check(cov_del_at_post > 1, "SQ delete finished at a post");
        check(cov_phase_wrap > 0, "CQ phase inverted at wrap");
        check(cov_def_busy > 0, "deferred post refused");
        check(cov_def_post > 0, "deferred post placed");
        check(cov_page_limit > 0, "claim cut at a 4 KiB page");
        check(cov_fetch_wrap > 0, "fetch pointer wrapped");
        check(cov_head_wrap > 0, "SQ head wrapped");
        check(cov_page_carry > 0, "entry address in a later page");
        $display("coverage: %0d blocks, %0d phase wraps, %0d deletes at post, %0d busy deferred posts",
                 cov_block_set, cov_phase_wrap, cov_del_at_post, cov_def_busy);

        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) $error("tb_qctx: %0d checks failed", failed);
        $finish;
    end

endmodule
