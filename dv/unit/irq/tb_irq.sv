// Interrupt unit test
`include "rnv_defs.vh"

module tb_irq;

    localparam NV = 33;
    localparam WATCHDOG = 400000;
    localparam LIVENESS = 1500;
    localparam HI_TAG = 32'hA000_0000;

    // Clock and reset
    reg clk = 1'b0;
    reg rst = 1'b1;
    reg ctl_clear = 1'b0;
    always #1 clk = ~clk;

    // Unit ports
    reg                        msix_enable;
    reg                        msix_function_mask;
    reg  [                7:0] cfg_coal_thr;
    reg  [                7:0] cfg_coal_time;
    reg  [               15:0] cfg_tick_div;
    reg  [             NV-1:0] cfg_coal_disable;
    reg                        irq_evt_valid;
    reg  [     `RNV_VEC_W-1:0] irq_evt_vector;
    reg                        msix_req_valid;
    wire                       msix_req_ready;
    reg                        msix_req_write;
    reg  [`RNV_MSIX_IDX_W-1:0] msix_req_index;
    reg  [               31:0] msix_req_wdata;
    reg  [                3:0] msix_req_wstrb;
    wire                       msix_rsp_valid;
    wire [               31:0] msix_rsp_rdata;
    wire                       msg_aw_valid;
    reg                        msg_aw_ready;
    wire [    `RNV_ADDR_W-1:0] msg_aw_addr;
    wire                       msg_w_valid;
    reg                        msg_w_ready;
    wire [    `RNV_DATA_W-1:0] msg_w_data;
    wire [    `RNV_STRB_W-1:0] msg_w_strb;

    rnv_irq u_dut (
        .clk               (clk),
        .rst               (rst),
        .ctl_clear         (ctl_clear),
        .msix_enable       (msix_enable),
        .msix_function_mask(msix_function_mask),
        .cfg_coal_thr      (cfg_coal_thr),
        .cfg_coal_time     (cfg_coal_time),
        .cfg_tick_div      (cfg_tick_div),
        .cfg_coal_disable  (cfg_coal_disable),
        .irq_evt_valid     (irq_evt_valid),
        .irq_evt_vector    (irq_evt_vector),
        .msix_req_valid    (msix_req_valid),
        .msix_req_ready    (msix_req_ready),
        .msix_req_write    (msix_req_write),
        .msix_req_index    (msix_req_index),
        .msix_req_wdata    (msix_req_wdata),
        .msix_req_wstrb    (msix_req_wstrb),
        .msix_rsp_valid    (msix_rsp_valid),
        .msix_rsp_rdata    (msix_rsp_rdata),
        .msg_aw_valid      (msg_aw_valid),
        .msg_aw_ready      (msg_aw_ready),
        .msg_aw_addr       (msg_aw_addr),
        .msg_w_valid       (msg_w_valid),
        .msg_w_ready       (msg_w_ready),
        .msg_w_data        (msg_w_data),
        .msg_w_strb        (msg_w_strb)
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

    // Coalescing and pending model, state as seen during the current cycle
    int        m_count       [0:NV-1];
    int        m_age         [0:NV-1];
    bit        m_pending     [0:NV-1];
    bit        m_pending_prev[0:NV-1];
    int        m_tick_count;
    bit        m_tick;
    bit        enable_prev;
    bit        aw_prev;
    bit        fmask_prev;
    int        eligible_age  [0:NV-1];

    // Table model: dwords 0 to 2, the previous values, and the mask bits
    bit [31:0] m_table       [0:NV-1] [0:2];
    bit [31:0] m_table_old   [0:NV-1] [0:2];
    bit        m_mask        [0:NV-1];
    bit        mask_window   [0:NV-1];

    // Host access driver
    typedef struct {
        bit        write;
        bit [10:0] index;
        bit [31:0] wdata;
        bit [3:0]  wstrb;
    } access_t;

    access_t access_q          [     $];
    access_t open_access;
    bit      access_open = 0;
    bit      pba_seen          [0:NV-1] [0:1];
    int      accesses_done = 0;

    // Traffic knobs
    int      evt_pct = 0;
    int      sink_pct = 60;
    bit      sink_stop = 0;
    int      fires = 0;
    int      fires_count = 0;
    int      fires_age = 0;
    int      fires_at_once = 0;
    int      messages = 0;
    int      pba_checks = 0;
    int      evt_force = -1;
    int      sent_order        [     $];

    function automatic bit [31:0] merge(input bit [31:0] old, input bit [31:0] data,
                                        input bit [3:0] strb);
        bit [31:0] result;
        for (int b = 0; b < 4; b++) result[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
        return result;
    endfunction

    task automatic clear_model();
        for (int v = 0; v < NV; v++) begin
            m_count[v] = 0;
            m_age[v] = 0;
            m_pending[v] = 0;
            m_pending_prev[v] = 0;
            eligible_age[v] = 0;
        end
        m_tick_count = 0;
        m_tick = 0;
    endtask

    task automatic reset_model();
        clear_model();
        for (int v = 0; v < NV; v++) begin
            m_mask[v] = 1;
            mask_window[v] = 0;
        end
        access_q.delete();
        access_open = 0;
    endtask

    // Check a host response against the model
    task automatic finish_access();
        access_t a;
        bit [31:0] want;
        int v;
        int n;
        a = open_access;
        v = a.index[9:2];
        n = a.index[1:0];
        if (a.write) begin
            check(msix_rsp_rdata == 0, "write response data");
            if (!a.index[10] && v < NV) begin
                if (n == 3) begin
                    if (a.wstrb[0]) m_mask[v] = a.wdata[0];
                    mask_window[v] = 0;
                end else begin
                    m_table_old[v][n] = m_table[v][n];
                    m_table[v][n] = merge(m_table[v][n], a.wdata, a.wstrb);
                end
            end
        end else if (a.index == 11'h400 || a.index == 11'h401) begin
            bit ok;
            ok = 1;
            for (int b = 0; b < 32; b++) begin
                int bv;
                bit got;
                bv  = (a.index == 11'h400) ? b : 32 + b;
                got = msix_rsp_rdata[b];
                if (bv < NV) begin
                    if (!pba_seen[bv][got]) ok = 0;
                end else if (got) begin
                    ok = 0;
                end
            end
            check(ok, $sformatf(
                  "PBA dword %h read %h outside the model's window", a.index, msix_rsp_rdata));
            pba_checks++;
        end else begin
            if (a.index[10] || v >= NV) want = 0;
            else if (n == 3) want = {31'h0, m_mask[v]};
            else want = m_table[v][n];
            check(msix_rsp_rdata == want, $sformatf(
                  "read of index %h gave %h, expected %h", a.index, msix_rsp_rdata, want));
        end
        accesses_done++;
    endtask

    // Step the models once per cycle
    always @(posedge clk) begin
        bit fire[0:NV-1];
        bit sent[0:NV-1];
        cycle++;
        if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);

        if (rst) begin
            aw_prev = 0;
            msix_req_valid <= 0;
            msg_aw_ready   <= 0;
            msg_w_ready    <= 0;
            irq_evt_valid  <= 0;
        end else if (ctl_clear) begin
            clear_model();
            aw_prev = 0;
        end else begin
            for (int v = 0; v < NV; v++) sent[v] = 0;

            // Message sink
            if (msg_aw_valid && !aw_prev) begin
                int v;
                v = msg_aw_addr[37:32];
                check(msg_aw_addr[63:38] == HI_TAG[31:6] && v < NV,
                      "message address names no vector");
                if (v < NV) begin
                    check(
                        m_pending_prev[v] && (!m_mask[v] || mask_window[v]) && enable_prev && !fmask_prev,
                        $sformatf(
                        "message for vector %0d that was not pending, unmasked and enabled", v));
                end
            end
            if (msg_aw_valid && msg_aw_ready) begin
                int v;
                v = msg_aw_addr[37:32];
                if (v < NV) begin
                    check(m_pending[v], $sformatf("message for vector %0d with no pending bit", v));
                    check(
                        msg_aw_addr[31:0] == {m_table[v][0][31:2], 2'b00} ||
                          msg_aw_addr[31:0] == {m_table_old[v][0][31:2], 2'b00},
                        $sformatf("message address %h for vector %0d", msg_aw_addr, v));
                    sent[v] = 1;
                    messages++;
                    sent_order.push_back(v);
                end
            end
            if (msg_w_valid && msg_w_ready) begin
                int v;
                int lane;
                v = msg_aw_addr[37:32];
                lane = msg_aw_addr[4:2];
                check(msg_w_strb == (32'hF << (lane * 4)), "message strobe");
                if (v < NV) begin
                    check(
                        msg_w_data == ({224'h0, m_table[v][2]} << (lane * 32)) ||
                          msg_w_data == ({224'h0, m_table_old[v][2]} << (lane * 32)),
                        $sformatf("message data for vector %0d", v));
                end
            end

            // Coalescing model for this cycle
            for (int v = 0; v < NV; v++) begin
                bit hit;
                hit = irq_evt_valid && irq_evt_vector == v;
                if (v == 0) begin
                    fire[v] = hit;
                end else begin
                    fire[v] = (hit && (cfg_coal_disable[v] || cfg_coal_time == 0 || m_count[v] >= cfg_coal_thr)) ||
                              (m_tick && m_count[v] != 0 && m_age[v] + 1 >= cfg_coal_time);
                end
                if (fire[v]) begin
                    fires++;
                    if (!(irq_evt_valid && irq_evt_vector == v)) fires_age++;
                    else if (v == 0 || cfg_coal_disable[v] || cfg_coal_time == 0) fires_at_once++;
                    else fires_count++;
                end
            end
            for (int v = 0; v < NV; v++) begin
                m_pending_prev[v] = m_pending[v];
                if (fire[v]) begin
                    m_count[v] = 0;
                    m_age[v]   = 0;
                end else begin
                    if (m_tick && m_count[v] != 0) m_age[v]++;
                    if (irq_evt_valid && irq_evt_vector == v) m_count[v]++;
                end
                m_pending[v] = (m_pending[v] || fire[v]) && !sent[v];
            end
            if (m_tick_count >= cfg_tick_div) begin
                m_tick_count = 0;
                m_tick = 1;
            end else begin
                m_tick_count++;
                m_tick = 0;
            end
            enable_prev = msix_enable;
            aw_prev = msg_aw_valid;
            fmask_prev = msix_function_mask;

            // An eligible vector must be sent within the bound
            for (int v = 0; v < NV; v++) begin
                if (m_pending[v] && !m_mask[v] && !mask_window[v] && msix_enable && !msix_function_mask) begin
                    eligible_age[v]++;
                end else begin
                    eligible_age[v] = 0;
                end
                if (eligible_age[v] == LIVENESS)
                    check(0, $sformatf("vector %0d pending and eligible too long", v));
            end

            // Host accesses: finish, record the PBA window, start the next
            if (access_open) begin
                for (int v = 0; v < NV; v++) pba_seen[v][m_pending_prev[v]] = 1;
            end
            if (msix_rsp_valid) begin
                check(access_open, "response with no access open");
                finish_access();
                access_open = 0;
            end
            if (msix_req_valid && msix_req_ready) begin
                access_open = 1;
                open_access.write = msix_req_write;
                open_access.index = msix_req_index;
                open_access.wdata = msix_req_wdata;
                open_access.wstrb = msix_req_wstrb;
                for (int v = 0; v < NV; v++) begin
                    pba_seen[v][0] = 0;
                    pba_seen[v][1] = 0;
                end
                if (msix_req_write && msix_req_index[1:0] == 3 && !msix_req_index[10] && msix_req_index[9:2] < NV) begin
                    mask_window[msix_req_index[9:2]] = 1;
                end
                msix_req_valid <= 0;
            end
            if (!access_open && !(msix_req_valid && !msix_req_ready) && access_q.size() > 0 &&
                !(msix_req_valid && msix_req_ready)) begin
                access_t a;
                a = access_q.pop_front();
                msix_req_valid <= 1;
                msix_req_write <= a.write;
                msix_req_index <= a.index;
                msix_req_wdata <= a.wdata;
                msix_req_wstrb <= a.wstrb;
            end

            // Completion events and sink readiness
            if (evt_force >= 0) begin
                irq_evt_valid  <= 1'b1;
                irq_evt_vector <= evt_force[`RNV_VEC_W-1:0];
                evt_force = -1;
            end else begin
                irq_evt_valid  <= ($urandom_range(0, 99) < evt_pct);
                irq_evt_vector <= ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, NV - 1);
            end
            msg_aw_ready   <= !sink_stop && ($urandom_range(0, 99) < sink_pct);
            msg_w_ready    <= !sink_stop && ($urandom_range(0, 99) < sink_pct);
        end
    end

    // Queue one host access
    task automatic access (input bit write, input bit [10:0] index, input bit [31:0] wdata,
                           input bit [3:0] wstrb);
        access_t a;
        a.write = write;
        a.index = index;
        a.wdata = wdata;
        a.wstrb = wstrb;
        access_q.push_back(a);
    endtask

    task automatic wait_accesses();
        int guard;
        guard = 0;
        while ((access_q.size() > 0 || access_open || msix_req_valid) && guard < 20000) begin
            @(posedge clk);
            guard++;
        end
        check(guard < 20000, "host accesses stalled");
    endtask

    task automatic set_mask(input int v, input bit value);
        access (1, {1'b0, v[7:0], 2'd3}, {31'h0, value}, 4'b0001);
    endtask

    // Rewrite a masked vector's address and data, then unmask it
    task automatic rewrite_vector(input int v);
        set_mask(v, 1);
        access (1, {1'b0, v[7:0], 2'd0}, $urandom, 4'hF);
        access (1, {1'b0, v[7:0], 2'd2}, $urandom, 4'($urandom_range(1, 15)));
        access (0, {1'b0, v[7:0], 2'd0}, 0, 0);
        access (0, {1'b0, v[7:0], 2'd2}, 0, 0);
        set_mask(v, 0);
    endtask

    task automatic init_table();
        for (int v = 0; v < NV; v++) begin
            access (1, {1'b0, v[7:0], 2'd0}, $urandom, 4'hF);
            access (1, {1'b0, v[7:0], 2'd1}, HI_TAG | v, 4'hF);
            access (1, {1'b0, v[7:0], 2'd2}, $urandom, 4'hF);
            m_table_old[v][0] = 0;
            m_table_old[v][2] = 0;
        end
        wait_accesses();
        for (int v = 0; v < NV; v++) begin
            m_table_old[v][0] = m_table[v][0];
            m_table_old[v][2] = m_table[v][2];
        end
    endtask

    task automatic read_all();
        for (int v = 0; v < 40; v++) begin
            for (int n = 0; n < 4; n++) access (0, {1'b0, v[7:0], n[1:0]}, 0, 0);
        end
        access (0, 11'h400, 0, 0);
        access (0, 11'h401, 0, 0);
        access (0, 11'h402, 0, 0);
        access (0, 11'h7FF, 0, 0);
        wait_accesses();
    endtask

    task automatic poll_pba(input int rounds);
        for (int r = 0; r < rounds; r++) begin
            access (0, 11'h400, 0, 0);
            access (0, 11'h401, 0, 0);
            wait_accesses();
        end
    endtask

    // Fire one vector with a single event
    task automatic fire_vector(input int v);
        @(negedge clk);
        evt_force = v;
        @(negedge clk);
        while (evt_force >= 0) @(negedge clk);
    endtask

    // Order in which a round-robin pick from a cleared pointer sends the given vectors
    function automatic void rr_order(input bit pend[0:NV-1], output int order[$]);
        int last;
        bit left[0:NV-1];
        last = -1;
        left = pend;
        order.delete();
        forever begin
            int pick;
            pick = -1;
            for (int step = 1; step <= NV && pick < 0; step++) begin
                int v;
                v = (last + step) % NV;
                if (last < 0) v = step - 1;
                if (left[v]) pick = v;
            end
            if (pick < 0) break;
            order.push_back(pick);
            left[pick] = 0;
            last = pick;
        end
    endfunction

    // Run the phases
    initial begin
        msix_enable = 1;
        msix_function_mask = 0;
        cfg_coal_thr = 3;
        cfg_coal_time = 4;
        cfg_tick_div = 2;
        cfg_coal_disable = '0;
        irq_evt_valid = 0;
        irq_evt_vector = 0;
        msix_req_valid = 0;
        reset_model();
        enable_prev = 1;
        fmask_prev  = 0;
        repeat (4) @(posedge clk);
        rst <= 0;

        // Table writes and reads, ignored writes, reset mask bits
        $display("tb_irq: table set-up and read-back");
        init_table();
        access (1, 11'h400, 32'hFFFF_FFFF, 4'hF);
        access (1, 11'h401, 32'hFFFF_FFFF, 4'hF);
        access (1, {1'b0, 8'd40, 2'd0}, 32'h1234_5678, 4'hF);
        access (1, {1'b0, 8'd33, 2'd3}, 32'h0, 4'hF);
        read_all();

        // Partial-strobe writes
        $display("tb_irq: partial writes, %0d passed so far", passed);
        for (int i = 0; i < 60; i++) begin
            int v;
            v = $urandom_range(0, NV - 1);
            access (1, {1'b0, v[7:0], 2'($urandom_range(0, 3))}, $urandom, 4'($urandom));
        end
        for (int v = 0; v < NV; v++) begin
            access (1, {1'b0, v[7:0], 2'd1}, HI_TAG | v, 4'hF);
            set_mask(v, 1);
        end
        wait_accesses();
        for (int v = 0; v < NV; v++) begin
            m_table_old[v][0] = m_table[v][0];
            m_table_old[v][2] = m_table[v][2];
        end
        read_all();

        // Coalescing with every vector masked, watched through the PBA
        $display("tb_irq: coalescing while masked, %0d passed so far", passed);
        for (int phase = 0; phase < 4; phase++) begin
            cfg_coal_thr = (phase == 3) ? 0 : $urandom_range(0, 6);
            cfg_coal_time = (phase == 2) ? 0 : $urandom_range(1, 8);
            cfg_tick_div = $urandom_range(0, 5);
            cfg_coal_disable = {$urandom, $urandom} & {$urandom, $urandom};
            evt_pct = 30;
            poll_pba(60);
            evt_pct = 0;
            poll_pba(20);
        end
        check(pba_checks > 500, "too few PBA checks");

        // Unmask everything and let the messages flow
        $display("tb_irq: messages with random masking, %0d passed so far", passed);
        for (int v = 0; v < NV; v++) set_mask(v, 0);
        wait_accesses();
        cfg_coal_thr = 2;
        cfg_coal_time = 3;
        cfg_tick_div = 4;
        cfg_coal_disable = 33'h1_0000_00F0;
        evt_pct = 20;
        for (int round = 0; round < 120; round++) begin
            int v;
            v = $urandom_range(0, NV - 1);
            case ($urandom_range(
                0, 7
            ))
                0: begin
                    set_mask(v, 1);
                    wait_accesses();
                    repeat ($urandom_range(0, 40)) @(posedge clk);
                    set_mask(v, 0);
                end
                1: rewrite_vector(v);
                2: begin
                    @(negedge clk);
                    msix_function_mask = 1;
                    repeat ($urandom_range(1, 60)) @(negedge clk);
                    msix_function_mask = 0;
                end
                3: begin
                    @(negedge clk);
                    msix_enable = 0;
                    repeat ($urandom_range(1, 60)) @(negedge clk);
                    msix_enable = 1;
                end
                4: poll_pba(3);
                5: begin
                    sink_pct = $urandom_range(5, 100);
                    cfg_coal_thr = $urandom_range(0, 4);
                    cfg_coal_time = $urandom_range(0, 5);
                end
                default: begin
                    access (0, {1'b0, v[7:0], 2'($urandom_range(0, 3))}, 0, 0);
                end
            endcase
            wait_accesses();
            repeat ($urandom_range(0, 20)) @(posedge clk);
        end
        sink_pct = 60;

        // Controller reset with a message held at the sink
        $display("tb_irq: controller reset, %0d passed so far", passed);
        sink_stop = 1;
        repeat (100) @(posedge clk);
        check(msg_aw_valid, "a message waits at the stopped sink");
        @(negedge clk);
        evt_pct   = 0;
        ctl_clear = 1;
        @(negedge clk);
        ctl_clear = 0;
        @(negedge clk);
        check(!msg_aw_valid && !msg_w_valid, "message dropped by the clear");
        sink_stop = 0;
        poll_pba(2);
        read_all();

        // The clear restarts the round-robin pointer at vector 0
        $display("tb_irq: message order after a clear, %0d passed so far", passed);
        begin
            automatic logic [NV-1:0] saved_disable = cfg_coal_disable;
            bit   pend[0:NV-1];
            int   want[$];
            int   guard;
            for (int v = 0; v < NV; v++) set_mask(v, 0);
            wait_accesses();
            cfg_coal_disable = {NV{1'b1}};
            fire_vector(20);
            guard = 0;
            while ((m_pending[20] || msg_aw_valid) && guard < 2000) begin
                @(posedge clk);
                guard++;
            end
            check(!m_pending[20], "vector 20 sent before the clear");
            @(negedge clk);
            ctl_clear = 1;
            @(negedge clk);
            ctl_clear = 0;
            msix_function_mask = 1;
            fire_vector(3);
            fire_vector(30);
            fire_vector(11);
            fire_vector(25);
            repeat (4) @(negedge clk);
            for (int v = 0; v < NV; v++) pend[v] = m_pending[v];
            check(pend[3] && pend[11] && pend[25] && pend[30], "four vectors pending under the function mask");
            rr_order(pend, want);
            sent_order.delete();
            msix_function_mask = 0;
            guard = 0;
            while (sent_order.size() < want.size() && guard < 5000) begin
                @(posedge clk);
                guard++;
            end
            check(sent_order == want, $sformatf("messages after the clear in order %p, expected %p",
                                                sent_order, want));
            cfg_coal_disable = saved_disable;
        end

        // Reset input under traffic, then an access in the first cycle after it
        $display("tb_irq: reset input, %0d passed so far", passed);
        evt_pct = 20;
        repeat (200) @(posedge clk);
        @(negedge clk);
        rst = 1;
        evt_pct = 0;
        repeat (3) @(negedge clk);
        reset_model();
        msix_req_valid = 1;
        msix_req_write = 0;
        msix_req_index = {1'b0, 8'd4, 2'd3};
        rst = 0;
        access_open = 0;
        @(posedge clk);
        wait (access_open == 1 || msix_rsp_valid);
        check(open_access.index == {1'b0, 8'd4, 2'd3}, "first access after reset accepted");
        wait_accesses();
        init_table();
        read_all();

        // Drain: everything unmasked and enabled, every pending bit must clear
        $display("tb_irq: drain, %0d passed so far", passed);
        for (int v = 0; v < NV; v++) set_mask(v, 0);
        wait_accesses();
        evt_pct = 30;
        repeat (1500) @(posedge clk);
        evt_pct = 0;
        repeat (1500) @(posedge clk);
        for (int v = 0; v < NV; v++)
        check(!m_pending[v], $sformatf("vector %0d still pending after the drain", v));
        poll_pba(2);
        check(!msg_aw_valid && !msg_w_valid, "message left over after the drain");
        $display(
            "tb_irq: %0d fires (%0d by count, %0d by age, %0d at once), %0d messages, %0d PBA reads, %0d accesses",
            fires, fires_count, fires_age, fires_at_once, messages, pba_checks, accesses_done);
        check(fires_count > 50 && fires_age > 50 && fires_at_once > 50,
              "every firing rule exercised");
        check(messages > 200, "too few messages");
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
