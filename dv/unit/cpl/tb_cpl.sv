// Completion engine unit test
`include "rnv_defs.vh"

module tb_cpl;

    localparam NUM_SQ = 6;
    localparam NUM_CQ = 3;
    localparam TOTAL = 3000;
    localparam WATCHDOG = 200000;
    localparam CLEAR_AT = 1000;
    localparam RESET_AT = 2000;

    typedef struct {
        bit [6:0]  tag;
        bit [5:0]  sqid;
        bit [15:0] cid;
        bit [14:0] status;
        bit [31:0] dw0;
        bit        deferred;
        bit        fw;
    } creq_t;

    typedef struct {
        creq_t     req;
        bit [63:0] addr;
        bit        phase;
        bit [9:0]  sqhd;
        bit [5:0]  vector;
        bit        ien;
    } entry_t;

    // Clock and reset
    reg clk = 1'b0;
    reg rst = 1'b1;
    reg ctl_clear = 1'b0;
    always #1 clk = ~clk;

    // Unit ports
    reg  [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat;
    reg                              creq_valid;
    wire                             creq_ready;
    reg  [           `RNV_TAG_W-1:0] creq_tag;
    reg  [           `RNV_QID_W-1:0] creq_sqid;
    reg  [           `RNV_CID_W-1:0] creq_cid;
    reg  [        `RNV_STATUS_W-1:0] creq_status;
    reg  [                     31:0] creq_dw0;
    reg                              creq_deferred;
    reg                              creq_fw;
    wire                             post_valid;
    reg                              post_ready;
    wire [           `RNV_QID_W-1:0] post_sqid;
    wire                             post_deferred;
    reg                              post_rsp_valid;
    reg                              post_rsp_busy;
    reg  [          `RNV_ADDR_W-1:0] post_rsp_addr;
    reg                              post_rsp_phase;
    reg  [          `RNV_QPTR_W-1:0] post_rsp_sqhd;
    reg  [           `RNV_VEC_W-1:0] post_rsp_vector;
    reg                              post_rsp_ien;
    wire                             cq_aw_valid;
    reg                              cq_aw_ready;
    wire [          `RNV_ADDR_W-1:0] cq_aw_addr;
    wire                             cq_w_valid;
    reg                              cq_w_ready;
    wire [          `RNV_DATA_W-1:0] cq_w_data;
    wire [          `RNV_STRB_W-1:0] cq_w_strb;
    wire                             irq_evt_valid;
    wire [           `RNV_VEC_W-1:0] irq_evt_vector;
    wire                             tag_free_valid;
    wire [           `RNV_TAG_W-1:0] tag_free_tag;
    wire                             fwpost_rsp_valid;
    wire                             fwpost_rsp_busy;

    rnv_cpl u_dut (
        .clk             (clk),
        .rst             (rst),
        .ctl_clear       (ctl_clear),
        .sq_cqid_flat    (sq_cqid_flat),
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
        .post_rsp_sqhd   (post_rsp_sqhd),
        .post_rsp_vector (post_rsp_vector),
        .post_rsp_ien    (post_rsp_ien),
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

    // Scoreboard counts
    integer passed = 0;
    integer failed = 0;
    integer cycle = 0;

    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("cycle %0d: %s", cycle, what);
        end
    endtask

    // Tracker model: tags and requests waiting to go out
    bit            tag_busy           [     0:127];
    creq_t         todo               [         $];
    creq_t         held;
    integer        issued = 0;
    integer        retired = 0;

    // Store model: per-CQ ring and per-SQ head
    bit     [63:0] cq_base            [0:NUM_CQ-1];
    int            cq_size            [0:NUM_CQ-1];
    int            cq_tail            [0:NUM_CQ-1];
    bit            cq_phase           [0:NUM_CQ-1];
    bit     [ 5:0] cq_vector          [0:NUM_CQ-1];
    bit            cq_ien             [0:NUM_CQ-1];
    bit     [ 9:0] sq_head            [0:NUM_SQ-1];
    bit            post_open;
    int            post_delay;
    bit     [ 5:0] post_sq;
    bit            post_def;
    entry_t        rsp_sent;
    bit            rsp_sent_busy;
    int            busy_count = 0;

    // Host ring model at the write sink
    int            ring_slot          [0:NUM_CQ-1];
    bit            ring_phase         [0:NUM_CQ-1];

    // Expected outputs
    entry_t        aw_exp             [         $];
    entry_t        w_exp              [         $];
    bit     [ 5:0] irq_exp            [         $];
    entry_t        free_exp           [         $];
    bit            fw_exp             [         $];
    int            aw_count = 0;
    int            free_count = 0;

    // Latency measurement
    int            rsp_cycle = -1;
    int            max_aw_latency = 0;
    bit            sink_idle_at_rsp;

    // Traffic knobs
    int            ready_pct = 70;
    bit            stall_sink = 0;
    bit            hold_issue = 0;

    function automatic int sq_to_cq(input int sq);
        return sq % NUM_CQ;
    endfunction

    function automatic bit [127:0] entry_bits(input entry_t e);
        return {
            e.req.status, e.phase, e.req.cid, 10'h0, e.req.sqid, 6'h0, e.sqhd, 32'h0, e.req.dw0
        };
    endfunction

    task automatic reset_models();
        for (int t = 0; t < 128; t++) tag_busy[t] = 0;
        todo.delete();
        aw_exp.delete();
        w_exp.delete();
        irq_exp.delete();
        free_exp.delete();
        fw_exp.delete();
        post_open = 0;
        for (int q = 0; q < NUM_CQ; q++) begin
            cq_base[q]   = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
            cq_size[q]   = 2 + $urandom_range(0, 9);
            cq_tail[q]   = 0;
            cq_phase[q]  = 1;
            cq_vector[q] = $urandom_range(0, 32);
            cq_ien[q]    = ($urandom_range(0, 3) != 0);
            ring_slot[q] = 0;
            ring_phase[q] = 1;
        end
        for (int s = 0; s < NUM_SQ; s++) sq_head[s] = $urandom;
        aw_count   = 0;
        free_count = 0;
    endtask

    function automatic int find_cq(input bit [63:0] addr);
        for (int q = 0; q < NUM_CQ; q++) begin
            if (addr >= cq_base[q] && addr < cq_base[q] + cq_size[q] * 16) return q;
        end
        return -1;
    endfunction

    // Generate new requests for free tags
    task automatic make_requests();
        while (issued < TOTAL && todo.size() < 4 && $urandom_range(
            0, 3
        ) == 0) begin
            creq_t r;
            int t;
            t = $urandom_range(0, 127);
            if (tag_busy[t]) break;
            tag_busy[t] = 1;
            r.tag       = t;
            r.sqid      = $urandom_range(0, NUM_SQ - 1);
            r.cid       = $urandom;
            r.status    = $urandom;
            r.dw0       = $urandom;
            r.fw        = ($urandom_range(0, 2) == 0);
            r.deferred  = r.fw && ($urandom_range(0, 2) == 0);
            if (!r.fw) r.dw0 = 0;
            todo.push_back(r);
            issued++;
        end
    endtask

    // Step every model once per cycle
    always @(posedge clk) begin
        cycle++;
        if (cycle > WATCHDOG) begin
            $fatal(1, "watchdog: %0d of %0d requests retired", retired, TOTAL);
        end
        if (rst) begin
            creq_valid     <= 0;
            post_ready     <= 0;
            post_rsp_valid <= 0;
            cq_aw_ready    <= 0;
            cq_w_ready     <= 0;
        end else begin
            // Take the completion request at the post response
            if (creq_valid && creq_ready) begin
                check(post_rsp_valid, "creq accepted without a post response");
                if (rsp_sent_busy) begin
                    check(held.deferred, "busy for a post that was not deferred");
                    fw_exp.push_back(1);
                    todo.push_back(held);
                    busy_count++;
                end else begin
                    entry_t e;
                    e = rsp_sent;
                    e.req = held;
                    aw_exp.push_back(e);
                    w_exp.push_back(e);
                    if (held.fw) fw_exp.push_back(0);
                    sink_idle_at_rsp = (aw_exp.size() == 1) && (w_exp.size() == 1);
                    rsp_cycle = cycle;
                end
            end

            // Store stub: accept one post, answer after a random delay
            post_rsp_valid <= 0;
            post_rsp_addr  <= {$urandom, $urandom};
            post_rsp_phase <= $urandom;
            post_rsp_busy  <= $urandom;
            post_rsp_ien   <= $urandom;
            if (post_valid && post_ready) begin
                check(!post_open, "second post while one is open");
                check(creq_valid && post_sqid == creq_sqid && post_deferred == creq_deferred,
                      "post does not carry the held request");
                post_open  = 1;
                post_delay = $urandom_range(1, 8);
                post_sq    = post_sqid;
                post_def   = post_deferred;
            end else if (post_open) begin
                post_delay--;
                if (post_delay == 0) begin
                    int q;
                    q = sq_to_cq(post_sq);
                    post_open = 0;
                    rsp_sent_busy = post_def && ($urandom_range(0, 1) == 0);
                    post_rsp_valid  <= 1;
                    post_rsp_busy   <= rsp_sent_busy;
                    post_rsp_vector <= cq_vector[q];
                    post_rsp_ien    <= cq_ien[q];
                    if (!rsp_sent_busy) begin
                        rsp_sent.addr   = cq_base[q] + cq_tail[q] * 16;
                        rsp_sent.phase  = cq_phase[q];
                        rsp_sent.sqhd   = sq_head[post_sq];
                        rsp_sent.vector = cq_vector[q];
                        rsp_sent.ien    = cq_ien[q];
                        sq_head[post_sq] = sq_head[post_sq] + $urandom_range(0, 3);
                        cq_tail[q]++;
                        if (cq_tail[q] == cq_size[q]) begin
                            cq_tail[q]  = 0;
                            cq_phase[q] = !cq_phase[q];
                        end
                        post_rsp_addr  <= rsp_sent.addr;
                        post_rsp_phase <= rsp_sent.phase;
                        post_rsp_sqhd  <= rsp_sent.sqhd;
                    end
                end
            end
            post_ready <= ($urandom_range(0, 99) < ready_pct);

            // Write sink: AW
            if (cq_aw_valid && rsp_cycle >= 0 && sink_idle_at_rsp) begin
                if (cycle - rsp_cycle > max_aw_latency) max_aw_latency = cycle - rsp_cycle;
                sink_idle_at_rsp = 0;
            end
            if (cq_aw_valid && cq_aw_ready) begin
                if (aw_exp.size() == 0) begin
                    check(0, "AW with no posted entry");
                end else begin
                    entry_t e;
                    e = aw_exp.pop_front();
                    check(cq_aw_addr == e.addr, $sformatf(
                          "AW address %h, expected %h", cq_aw_addr, e.addr));
                    if (e.ien) irq_exp.push_back(e.vector);
                    aw_count++;
                end
            end

            // Write sink: W, checked against the model and the host ring
            if (cq_w_valid && cq_w_ready) begin
                if (w_exp.size() == 0) begin
                    check(0, "W with no posted entry");
                end else begin
                    entry_t e;
                    bit [255:0] want_data;
                    bit [31:0] want_strb;
                    int q;
                    e = w_exp.pop_front();
                    want_data = e.addr[4] ? {entry_bits(e), 128'h0} : {128'h0, entry_bits(e)};
                    want_strb = e.addr[4] ? 32'hFFFF_0000 : 32'h0000_FFFF;
                    check(cq_w_data == want_data, $sformatf(
                          "W data %h, expected %h", cq_w_data, want_data));
                    check(cq_w_strb == want_strb, "W strobe");
                    q = find_cq(e.addr);
                    check(q >= 0 && e.addr == cq_base[q] + ring_slot[q] * 16,
                          "entry out of ring order");
                    if (q >= 0) begin
                        check((e.addr[4] ? cq_w_data[240] : cq_w_data[112]) == ring_phase[q],
                              "phase is not the pass parity");
                        ring_slot[q]++;
                        if (ring_slot[q] == cq_size[q]) begin
                            ring_slot[q]  = 0;
                            ring_phase[q] = !ring_phase[q];
                        end
                    end
                    free_exp.push_back(e);
                end
            end

            // Interrupt events follow the AW in posting order
            if (irq_evt_valid) begin
                if (irq_exp.size() == 0) begin
                    check(0, "interrupt event before its AW");
                end else begin
                    check(irq_evt_vector == irq_exp.pop_front(), "interrupt event vector");
                end
            end

            // Tag release follows the W beat in posting order
            if (tag_free_valid) begin
                if (free_exp.size() == 0) begin
                    check(0, "tag released before its W beat");
                end else begin
                    entry_t e;
                    e = free_exp.pop_front();
                    free_count++;
                    check(tag_free_tag == e.req.tag, $sformatf(
                          "tag release %0d, expected %0d", tag_free_tag, e.req.tag));
                    check(free_count <= aw_count, "tag released before its AW");
                    check(fwpost_rsp_valid == e.req.fw,
                          "firmware result does not match the release");
                    tag_busy[e.req.tag] = 0;
                    retired++;
                end
            end

            // Firmware results in posting order
            if (fwpost_rsp_valid) begin
                if (fw_exp.size() == 0) begin
                    check(0, "unexpected firmware result");
                end else begin
                    bit busy;
                    busy = fw_exp.pop_front();
                    check(fwpost_rsp_busy == busy, "firmware result busy flag");
                    check(busy || tag_free_valid, "firmware result without its release");
                end
            end

            // Tracker: present a request and hold it until accepted
            make_requests();
            if (creq_valid && !creq_ready) begin
                creq_valid <= 1;
            end else if (!hold_issue && todo.size() > 0 && $urandom_range(0, 3) != 0) begin
                held = todo.pop_front();
                creq_valid    <= 1;
                creq_tag      <= held.tag;
                creq_sqid     <= held.sqid;
                creq_cid      <= held.cid;
                creq_status   <= held.status;
                creq_dw0      <= held.dw0;
                creq_deferred <= held.deferred;
                creq_fw       <= held.fw;
            end else begin
                creq_valid <= 0;
            end

            cq_aw_ready <= !stall_sink && ($urandom_range(0, 99) < ready_pct);
            cq_w_ready  <= !stall_sink && ($urandom_range(0, 99) < ready_pct);
        end
    end

    // Wait until every posted entry is written and released
    task automatic wait_drained();
        int guard;
        guard = 0;
        while ((aw_exp.size() || w_exp.size() || free_exp.size() || fw_exp.size() ||
                creq_valid || post_open) && guard < 5000) begin
            @(posedge clk);
            guard++;
        end
        check(guard < 5000, "drain timed out");
    endtask

    // Run the phases
    initial begin
        sq_cqid_flat = '0;
        for (int s = 0; s < NUM_SQ; s++) sq_cqid_flat[s*6+:6] = sq_to_cq(s);
        reset_models();
        creq_valid = 0;
        repeat (4) @(posedge clk);
        rst <= 0;
        $display("tb_cpl: random traffic, %0d requests", TOTAL);

        // Random traffic up to the controller reset
        wait (issued >= CLEAR_AT);
        $display("tb_cpl: %0d issued, %0d passed so far; controller reset with entries held",
                 issued, passed);
        hold_issue = 1;
        stall_sink = 1;
        wait (!creq_valid && !post_open);
        repeat (6) @(posedge clk);
        check(aw_exp.size() > 0 || free_exp.size() > 0 || retired > 0,
              "entries queued before the clear");
        @(negedge clk);
        ctl_clear = 1;
        @(negedge clk);
        ctl_clear = 0;
        reset_models();
        for (int t = 0; t < 128; t++) tag_busy[t] = 0;
        repeat (3) @(negedge clk);
        check(!cq_aw_valid && !cq_w_valid, "write still offered after the clear");
        stall_sink = 0;
        hold_issue = 0;
        repeat (20) @(posedge clk);

        // Slow sink, then a reset input under traffic
        ready_pct = 25;
        wait (issued >= RESET_AT);
        $display("tb_cpl: %0d issued, %0d passed so far; reset input under traffic", issued,
                 passed);
        ready_pct = 70;
        @(negedge clk);
        rst = 1;
        repeat (3) @(negedge clk);
        reset_models();
        held.tag = 0;
        @(negedge clk);
        check(!cq_aw_valid && !cq_w_valid && !post_valid && !creq_ready, "outputs quiet in reset");
        rst = 0;
        // First cycle after reset: a request is already waiting
        todo.push_back('{tag: 7'd5, sqid: 6'd1, cid: 16'hBEEF, status: 15'h0004, dw0: 32'h0,
                       deferred: 1'b0, fw: 1'b0});
        tag_busy[5] = 1;

        // Finish the run
        wait (issued >= TOTAL);
        wait_drained();
        $display(
            "tb_cpl: %0d requests retired, %0d refused as busy, worst AW latency after an idle post response %0d cycle(s)",
            retired, busy_count, max_aw_latency);
        check(max_aw_latency <= 1, "AW followed the post response late");
        check(retired > TOTAL / 2, "too few requests retired");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
