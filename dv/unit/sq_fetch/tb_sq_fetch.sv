// SQ fetch unit testbench
`timescale 1ns / 1ps
`include "rnv_defs.vh"

module tb_sq_fetch;

    localparam int NQ = `RNV_NUM_Q;
    localparam int WATCHDOG_CYCLES = 400000;

    logic clk = 1'b0;
    logic rst = 1'b1;
    logic ctl_clear = 1'b0;

    always #1.5 clk = ~clk;

    // DUT ports
    logic                      fetch_en_admin;
    logic                      fetch_en_io;
    logic [               2:0] cfg_arb_burst;
    logic [            NQ-1:0] sq_ready;
    wire  [               2:0] rsv_avail;
    wire  [               2:0] rsv_avail_io;
    logic                      rsv_valid;
    logic [               2:0] rsv_count;
    logic                      unrsv_valid;
    logic [               2:0] unrsv_count;
    logic                      claim_valid;
    logic                      claim_ready;
    logic [    `RNV_QID_W-1:0] claim_sqid;
    logic [               2:0] claim_count;
    logic                      claim_rsp_valid;
    logic [               2:0] claim_rsp_count;
    logic [   `RNV_ADDR_W-1:0] claim_rsp_addr;
    logic                      consume_valid;
    logic                      consume_ready;
    logic [    `RNV_QID_W-1:0] consume_sqid;
    logic [               2:0] consume_count;
    logic                      consume_rsp_valid;
    logic                      fetch_ar_valid;
    logic                      fetch_ar_ready;
    logic [   `RNV_ADDR_W-1:0] fetch_ar_addr;
    logic [`RNV_AXI_LEN_W-1:0] fetch_ar_len;
    logic                      fetch_r_valid;
    logic                      fetch_r_ready;
    logic [   `RNV_DATA_W-1:0] fetch_r_data;
    logic [               1:0] fetch_r_resp;
    logic                      fetch_r_last;
    logic                      fbeat_valid;
    logic [    `RNV_QID_W-1:0] fbeat_sqid;
    logic                      fbeat_half;
    logic [   `RNV_DATA_W-1:0] fbeat_data;
    logic                      fbeat_drop;
    logic                      cons_done_valid;
    logic [               2:0] cons_done_count;
    logic                      fetch_fatal;
    logic                      io_ar_pending;
    logic                      io_fetch_open;

    rnv_sq_fetch u_dut (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .fetch_en_admin   (fetch_en_admin),
        .fetch_en_io      (fetch_en_io),
        .cfg_arb_burst    (cfg_arb_burst),
        .sq_ready         (sq_ready),
        .rsv_avail        (rsv_avail),
        .rsv_avail_io     (rsv_avail_io),
        .rsv_valid        (rsv_valid),
        .rsv_count        (rsv_count),
        .unrsv_valid      (unrsv_valid),
        .unrsv_count      (unrsv_count),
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
        .fetch_ar_valid   (fetch_ar_valid),
        .fetch_ar_ready   (fetch_ar_ready),
        .fetch_ar_addr    (fetch_ar_addr),
        .fetch_ar_len     (fetch_ar_len),
        .fetch_r_valid    (fetch_r_valid),
        .fetch_r_ready    (fetch_r_ready),
        .fetch_r_data     (fetch_r_data),
        .fetch_r_resp     (fetch_r_resp),
        .fetch_r_last     (fetch_r_last),
        .fbeat_valid      (fbeat_valid),
        .fbeat_sqid       (fbeat_sqid),
        .fbeat_half       (fbeat_half),
        .fbeat_data       (fbeat_data),
        .fbeat_drop       (fbeat_drop),
        .cons_done_valid  (cons_done_valid),
        .cons_done_count  (cons_done_count),
        .fetch_fatal      (fetch_fatal),
        .io_ar_pending    (io_ar_pending),
        .io_fetch_open    (io_fetch_open)
    );

    // Scoreboard
    int passed = 0;
    int failed = 0;

    function automatic void check(bit ok, string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("check failed: %s", what);
        end
    endfunction

    function automatic logic [`RNV_DATA_W-1:0] pattern(logic [63:0] address);
        return {address ^ 64'hA5A5_5A5A_0F0F_F0F0, ~address, address + 64'd17, address};
    endfunction

    function automatic int min2(int a, int b);
        return (a < b) ? a : b;
    endfunction

    typedef struct {
        logic [63:0] addr;
        int          count;
        int          sqid;
    } read_t;

    typedef struct {
        int          sqid;
        int          half;
        logic [63:0] addr;
        bit          drop;
    } beat_t;

    typedef struct {
        int sqid;
        int count;
    } consume_t;

    // Phase settings
    bit                doorbells_on;
    bit                toggle_enables;
    int                pool_size;
    int                error_per_mille;
    int                credit_cut_percent;
    int                claim_latency_min;
    int                claim_latency_span;
    bit                claim_always_ready;
    int                zero_grants_forced;
    int                zero_grants_seen;

    // Host rings as the store sees them
    logic     [  51:0] ring_base             [NQ];
    int                ring_size             [NQ];
    int                ring_tail             [NQ];
    int                ring_fetch            [NQ];
    int                ring_head             [NQ];
    bit                ring_valid            [NQ];
    int                ring_blocked          [NQ];

    // Expectations
    read_t             ar_expect             [ $];
    read_t             reads_at_bus          [ $];
    beat_t             beat_expect           [ $];
    consume_t          consume_expect        [ $];
    int                cons_done_expect      [ $];
    int                fatal_seen;
    bit                error_injected;

    // Reference arbiter
    int                ref_pointer;
    int                ref_current;
    bit                ref_open;
    bit                ref_unlimited;
    int                ref_left;
    logic     [NQ-1:0] eligible_last;
    logic     [   2:0] rsv_avail_last;
    logic     [   2:0] rsv_avail_io_last;
    bit                claim_valid_last;

    int                claims_seen;
    int                io_claims_seen;
    int                admin_cut_in;
    bit                admin_reserve;
    int                bursts_seen;
    int                burst_commands;
    int                burst_commands_max;

    // Store: rings, claims and consumes
    bit                claim_busy;
    int                claim_timer;
    int                claim_handshake_count;
    int                claim_handshake_sqid;
    bit                consume_busy;
    int                consume_timer;
    int                consume_pending_count;
    int                consume_pending_sqid;
    int                unrsv_expect;
    bit                unrsv_due;
    bit                cons_done_due;

    always @(posedge clk) begin
        logic [NQ-1:0] ready_next;
        if (rst || ctl_clear) begin
            claim_ready       <= 1'b0;
            claim_rsp_valid   <= 1'b0;
            claim_rsp_count   <= '0;
            claim_rsp_addr    <= '0;
            consume_ready     <= 1'b0;
            consume_rsp_valid <= 1'b0;
            sq_ready          <= '0;
            claim_busy = 0;
            consume_busy = 0;
            unrsv_due = 0;
            cons_done_due = 0;
        end else begin
            // Check unreserve and consume completions one cycle after the response
            if (unrsv_due) begin
                check(
                    unrsv_valid == (unrsv_expect != 0) &&
                      (unrsv_expect == 0 || unrsv_count == unrsv_expect),
                    $sformatf(
                    "unreserve %0d expected, saw valid %0d count %0d",
                    unrsv_expect,
                    unrsv_valid,
                    unrsv_count
                    ));
            end else if (unrsv_valid) begin
                check(0, "unreserve without claim response");
            end
            unrsv_due = claim_rsp_valid;
            if (cons_done_valid || cons_done_due) begin
                check(cons_done_valid == cons_done_due, "consume done pulse timing");
            end
            cons_done_due = consume_rsp_valid;

            // Ring doorbells
            if (doorbells_on && ($urandom % 3 == 0)) begin
                automatic int q = $urandom % NQ;
                if (ring_valid[q]) begin
                    automatic
                    int
                    used = (ring_tail[q] - ring_head[q] + ring_size[q]) % ring_size[q];
                    automatic int room = ring_size[q] - 1 - used;
                    automatic int add = min2(1 + $urandom % 8, room);
                    ring_tail[q] = (ring_tail[q] + add) % ring_size[q];
                end
            end

            // Take a claim
            claim_rsp_valid <= 1'b0;
            if (claim_valid && claim_ready) begin
                claim_busy = 1;
                claim_timer = claim_latency_min + $urandom % claim_latency_span;
                claim_handshake_count = claim_count;
                claim_handshake_sqid = claim_sqid;
            end else if (claim_busy) begin
                claim_timer--;
                if (claim_timer <= 0) begin
                    automatic int q = claim_handshake_sqid;
                    automatic int grant = 0;
                    automatic int credit = (zero_grants_forced > 0) ? 0 :
                                           (($urandom % 100 < credit_cut_percent) ? $urandom % 4 : 4);
                    automatic
                    logic [63:0]
                    address = {ring_base[q], 12'd0} + 64'(ring_fetch[q]) * 64;
                    if (ring_valid[q]) begin
                        automatic
                        int
                        to_tail = (ring_tail[q] - ring_fetch[q] + ring_size[q]) % ring_size[q];
                        automatic int to_end = ring_size[q] - ring_fetch[q];
                        automatic int to_page = 64 - (ring_fetch[q] % 64);
                        grant = min2(min2(claim_handshake_count, to_tail), min2(to_end, to_page));
                        if (credit < grant) begin
                            grant = credit;
                            if (credit == 0) begin
                                ring_blocked[q] = 5 + $urandom % 30;
                            end
                        end
                    end
                    claim_rsp_valid <= 1'b1;
                    claim_rsp_count <= 3'(grant);
                    claim_rsp_addr  <= address;
                    if (grant != 0) begin
                        read_t read;
                        read.addr  = address;
                        read.count = grant;
                        read.sqid  = q;
                        ar_expect.push_back(read);
                        ring_fetch[q] = (ring_fetch[q] + grant) % ring_size[q];
                    end
                    // Follow the burst in the reference arbiter
                    ref_left -= grant;
                    burst_commands += grant;
                    if (burst_commands > burst_commands_max) begin
                        burst_commands_max = burst_commands;
                    end
                    if (!ref_unlimited) begin
                        check(burst_commands <= (1 << cfg_arb_burst), $sformatf(
                              "burst of %0d commands over limit %0d",
                              burst_commands,
                              1 << cfg_arb_burst
                              ));
                    end
                    if (grant == 0) begin
                        ref_open = 0;
                        zero_grants_seen++;
                    end
                    if (zero_grants_forced > 0) begin
                        zero_grants_forced--;
                    end
                    unrsv_expect = claim_handshake_count - grant;
                    claim_busy   = 0;
                end
            end
            claim_ready <= !claim_busy && !(claim_valid && claim_ready) &&
                           (claim_always_ready || ($urandom % 4 != 0));

            // Take a consume
            consume_rsp_valid <= 1'b0;
            if (consume_valid && consume_ready) begin
                consume_t expected;
                check(consume_expect.size() != 0, "consume with no finished read");
                if (consume_expect.size() != 0) begin
                    expected = consume_expect.pop_front();
                    check(consume_sqid == expected.sqid && consume_count == expected.count,
                          $sformatf(
                          "consume sq %0d count %0d, expected sq %0d count %0d",
                          consume_sqid,
                          consume_count,
                          expected.sqid,
                          expected.count
                          ));
                end
                consume_busy = 1;
                consume_timer = 1 + $urandom % 6;
                consume_pending_count = consume_count;
                consume_pending_sqid = consume_sqid;
            end else if (consume_busy) begin
                consume_timer--;
                if (consume_timer <= 0) begin
                    consume_rsp_valid <= 1'b1;
                    ring_head[consume_pending_sqid] =
                        (ring_head[consume_pending_sqid] + consume_pending_count) %
                        ring_size[consume_pending_sqid];
                    cons_done_expect.push_back(consume_pending_count);
                    consume_busy = 0;
                end
            end
            consume_ready <= !consume_busy && !(consume_valid && consume_ready) &&
                             ($urandom % 3 != 0);

            // Publish ready flags as store flops
            for (int q = 0; q < NQ; q++) begin
                if (ring_blocked[q] > 0) begin
                    ring_blocked[q]--;
                end
                ready_next[q] = ring_valid[q] && (ring_fetch[q] != ring_tail[q]) &&
                                (ring_blocked[q] == 0);
            end
            sq_ready <= ready_next;
        end
    end

    // Reference arbiter check on each new claim
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            claim_valid_last = 0;
        end else begin
            if (claim_valid && !claim_valid_last) begin
                int expected_sq;
                int room;
                int expected_count;
                automatic
                bit
                hold = ref_open && eligible_last[ref_current] && (ref_unlimited || ref_left > 0);
                if (hold) begin
                    expected_sq = ref_current;
                    room = ref_unlimited ? 4 : min2(ref_left, 4);
                end else begin
                    expected_sq = -1;
                    for (int step = 1; step <= NQ && expected_sq < 0; step++) begin
                        automatic int q = (ref_pointer + step) % NQ;
                        if (eligible_last[q]) begin
                            expected_sq = q;
                        end
                    end
                    room = (cfg_arb_burst == 3'd7) ? 4 : min2(1 << cfg_arb_burst, 4);
                end
                expected_count = min2(min2(int'(expected_sq == 0 ? rsv_avail_last : rsv_avail_io_last), 4),
                                      room);
                check(claim_sqid == expected_sq && claim_count == expected_count, $sformatf(
                      "claim sq %0d count %0d, expected sq %0d count %0d",
                      claim_sqid,
                      claim_count,
                      expected_sq,
                      expected_count
                      ));
                check(rsv_valid && rsv_count == claim_count, "reservation with the claim");
                if (claim_sqid != 0) begin
                    io_claims_seen++;
                    check(rsv_avail_io_last != 0, $sformatf(
                          "claim on I/O SQ %0d while no tag is left for I/O SQs", claim_sqid));
                end else if (rsv_avail_io_last == 0 && ref_open && ref_current != 0) begin
                    admin_cut_in++;
                end
                if (!hold) begin
                    ref_pointer   = expected_sq;
                    ref_current   = expected_sq;
                    ref_open      = 1;
                    ref_unlimited = (cfg_arb_burst == 3'd7);
                    ref_left      = 1 << cfg_arb_burst;
                    bursts_seen++;
                    burst_commands = 0;
                end
                claims_seen++;
            end
            claim_valid_last = claim_valid;
        end
        eligible_last     = sq_ready & {{(NQ - 1) {fetch_en_io && (rsv_avail_io != 0)}}, fetch_en_admin};
        rsv_avail_last    = rsv_avail;
        rsv_avail_io_last = rsv_avail_io;
    end

    // Tracker: reservations and busy tags
    int reserved;
    int busy;

    int free_tags;

    assign free_tags = pool_size - reserved - busy;
    assign rsv_avail = 3'(free_tags > 4 ? 4 : (free_tags < 0 ? 0 : free_tags));

    // While media commands wait, four tags stay back for the admin SQ
    assign rsv_avail_io = !admin_reserve ? rsv_avail
                        : 3'(free_tags > 8 ? 4 : (free_tags < 4 ? 0 : free_tags - 4));

    always @(posedge clk) begin
        int reserved_next;
        int busy_next;
        if (rst || ctl_clear) begin
            reserved <= 0;
            busy     <= 0;
        end else begin
            reserved_next = reserved;
            busy_next = busy;
            if (rsv_valid) begin
                check(int'(rsv_count) <= pool_size - reserved - busy, "reservation over free tags");
                reserved_next += rsv_count;
            end
            if (unrsv_valid) begin
                reserved_next -= unrsv_count;
            end
            if (fbeat_valid && fbeat_half) begin
                reserved_next -= 1;
                if (!fbeat_drop) begin
                    busy_next += 1;
                end
            end
            if (busy_next > 0 && ($urandom % 6 == 0)) begin
                busy_next -= 1;
            end
            if (reserved_next != reserved) begin
                check(reserved_next >= 0, "reservations went negative");
            end
            reserved <= reserved_next;
            busy     <= busy_next;
        end
    end

    // Host memory: address channel and read beats
    read_t current_read;
    bit    read_active;
    int    beat_number;
    bit    read_has_error;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            fetch_ar_ready <= 1'b0;
            fetch_r_valid  <= 1'b0;
            fetch_r_data   <= '0;
            fetch_r_resp   <= '0;
            fetch_r_last   <= 1'b0;
            read_active = 0;
        end else begin
            // Accept addresses
            if (fetch_ar_valid && fetch_ar_ready) begin
                read_t expected;
                check(ar_expect.size() != 0, "read address with no granted claim");
                if (ar_expect.size() != 0) begin
                    expected = ar_expect.pop_front();
                    check(
                        fetch_ar_addr == expected.addr && fetch_ar_len == 8'(2 * expected.count - 1),
                        $sformatf(
                        "read address %h len %0d, expected %h len %0d",
                        fetch_ar_addr,
                        fetch_ar_len,
                        expected.addr,
                        2 * expected.count - 1
                        ));
                    reads_at_bus.push_back(expected);
                end
            end
            fetch_ar_ready <= ($urandom % 3 != 0);

            // Retire the beat just taken
            if (fetch_r_valid && fetch_r_ready) begin
                beat_t beat;
                automatic bit error_now = (fetch_r_resp != 2'b00);
                read_has_error |= error_now;
                beat.sqid = current_read.sqid;
                beat.half = beat_number % 2;
                beat.addr = current_read.addr + 64'(beat_number) * 32;
                beat.drop = (beat.half == 1) && read_has_error;
                beat_expect.push_back(beat);
                beat_number++;
                if (beat_number == 2 * current_read.count) begin
                    if (!read_has_error) begin
                        consume_t consume;
                        consume.sqid  = current_read.sqid;
                        consume.count = current_read.count;
                        consume_expect.push_back(consume);
                    end
                    read_active = 0;
                end
                fetch_r_valid <= 1'b0;
            end

            // Offer the next beat
            if (!read_active && reads_at_bus.size() != 0) begin
                current_read = reads_at_bus.pop_front();
                read_active = 1;
                beat_number = 0;
                read_has_error = 0;
            end
            if (read_active && !(fetch_r_valid && !fetch_r_ready) && ($urandom % 4 != 0)) begin
                automatic logic [63:0] address = current_read.addr + 64'(beat_number) * 32;
                automatic bit error_now = ($urandom % 1000) < error_per_mille;
                fetch_r_valid <= 1'b1;
                fetch_r_data  <= pattern(address);
                fetch_r_resp  <= error_now ? 2'b10 : 2'b00;
                fetch_r_last  <= (beat_number == 2 * current_read.count - 1);
                if (error_now) begin
                    error_injected = 1;
                end
            end
        end
    end

    // Fetched beats, consume completions and fatal reports
    always @(posedge clk) begin
        if (!rst && !ctl_clear) begin
            if (fbeat_valid) begin
                beat_t expected;
                check(beat_expect.size() != 0, "fetched beat with nothing expected");
                if (beat_expect.size() != 0) begin
                    expected = beat_expect.pop_front();
                    check(
                        fbeat_sqid == expected.sqid && fbeat_half == expected.half &&
                          fbeat_data == pattern(
                        expected.addr) && (fbeat_half == 0 || fbeat_drop == expected.drop),
                        $sformatf(
                        "beat sq %0d half %0d drop %0d, expected sq %0d half %0d drop %0d",
                        fbeat_sqid,
                        fbeat_half,
                        fbeat_drop,
                        expected.sqid,
                        expected.half,
                        expected.drop
                        ));
                end
            end
            if (cons_done_valid) begin
                check(cons_done_expect.size() != 0 && cons_done_count == cons_done_expect[0],
                      "consume done count");
                if (cons_done_expect.size() != 0) begin
                    void'(cons_done_expect.pop_front());
                end
            end
            if (fetch_fatal) begin
                fatal_seen++;
            end
        end
    end

    // Watchdog
    int cycle = 0;
    always @(posedge clk) begin
        cycle++;
        if (cycle > WATCHDOG_CYCLES) begin
            $fatal(1, "watchdog: no progress after %0d cycles", cycle);
        end
    end

    // Enable toggling
    always @(posedge clk) begin
        if (rst || !toggle_enables) begin
            fetch_en_io    <= 1'b1;
            fetch_en_admin <= 1'b1;
        end else begin
            if ($urandom % 40 == 0) begin
                fetch_en_io <= !fetch_en_io;
            end
            if ($urandom % 60 == 0) begin
                fetch_en_admin <= !fetch_en_admin;
            end
        end
    end

    task automatic make_rings(int valid_percent, int size_kind);
        for (int q = 0; q < NQ; q++) begin
            ring_valid[q] = (q == 0) || ($urandom % 100 < valid_percent);
            ring_base[q]  = {$urandom, $urandom} & 52'hF_FFFF_FFFF_FFFF;
            case (size_kind)
                0:       ring_size[q] = 2 + $urandom % 15;
                1:       ring_size[q] = 60 + $urandom % 80;
                default: ring_size[q] = (q % 3 == 0) ? 1024 : 2 + $urandom % 200;
            endcase
            ring_tail[q]    = $urandom % ring_size[q];
            ring_fetch[q]   = ring_tail[q];
            ring_head[q]    = ring_tail[q];
            ring_blocked[q] = 0;
        end
    endtask

    function automatic bit all_quiet();
        return !claim_busy && !claim_valid && ar_expect.size() == 0 && reads_at_bus.size() == 0 &&
               !read_active && !fetch_r_valid && consume_expect.size() == 0 && !consume_busy &&
               cons_done_expect.size() == 0 && beat_expect.size() == 0 && !fetch_ar_valid;
    endfunction

    function automatic bit rings_drained();
        for (int q = 0; q < NQ; q++) begin
            if (ring_valid[q] && ring_fetch[q] != ring_tail[q]) begin
                return 0;
            end
        end
        return 1;
    endfunction

    task automatic clear_unit();
        @(posedge clk);
        ctl_clear <= 1'b1;
        @(posedge clk);
        ctl_clear <= 1'b0;
        ref_pointer = NQ - 1;
        ref_open    = 0;
        fatal_seen  = 0;
        error_injected = 0;
    endtask

    task automatic run_phase(string name, int burst, int pool, int errors, int cuts, int size_kind,
                             bit toggles, int cycles);
        int quiet_cycles;
        automatic int claims_before = claims_seen;
        automatic int bursts_before = bursts_seen;
        $display("phase %s: burst %0d, pool %0d, errors %0d/1000, credit cuts %0d%%", name, burst,
                 pool, errors, cuts);
        cfg_arb_burst <= 3'(burst);
        pool_size          = pool;
        error_per_mille    = errors;
        credit_cut_percent = cuts;
        burst_commands_max = 0;
        make_rings(70, size_kind);
        toggle_enables = toggles;
        doorbells_on   = 1;
        repeat (cycles) @(posedge clk);
        doorbells_on   = 0;
        toggle_enables = 0;

        // Drain, or stop after a fatal error
        quiet_cycles   = 0;
        while (quiet_cycles < 40) begin
            @(posedge clk);
            if (all_quiet() && (rings_drained() || fatal_seen != 0)) begin
                quiet_cycles++;
            end else begin
                quiet_cycles = 0;
            end
        end
        check(reserved == 0, $sformatf("%0d reservations left after the phase", reserved));
        check(fatal_seen == (error_injected ? 1 : 0), $sformatf(
              "fatal pulses %0d with error %0d", fatal_seen, error_injected));
        if (errors == 0) begin
            check(rings_drained(), "every ring fetched");
        end
        $display(
            "phase %s: %0d claims in %0d bursts, longest burst %0d commands, %0d passed so far",
            name, claims_seen - claims_before, bursts_seen - bursts_before, burst_commands_max,
            passed);
        clear_unit();
    endtask

    // Measure idle fetch latency
    task automatic latency_phase();
        realtime start;
        realtime finish;
        int      cycles_taken;
        $display("phase latency: one doorbell on an idle unit");
        cfg_arb_burst <= 3'd7;
        pool_size          = 16;
        error_per_mille    = 0;
        credit_cut_percent = 0;
        claim_latency_min  = 7;
        claim_latency_span = 1;
        claim_always_ready = 1;
        make_rings(0, 0);
        ring_valid[5] = 1;
        repeat (10) @(posedge clk);
        ring_tail[5] = (ring_tail[5] + 1) % ring_size[5];
        @(posedge clk);
        while (!sq_ready[5]) @(posedge clk);
        start = $realtime;
        while (!fetch_ar_valid) @(posedge clk);
        finish = $realtime;
        cycles_taken = int'((finish - start) / 3.0);
        // The model answers one cycle after its countdown from the claim handshake
        $display(
            "phase latency: read address %0d cycles after the ready flag, store answered %0d cycles after the claim",
            cycles_taken, claim_latency_min + 1);
        check(cycles_taken - (claim_latency_min + 1) <= 2, "fetch unit adds at most 2 cycles");
        repeat (40) @(posedge clk);
        check(all_quiet() && rings_drained(), "latency phase drained");
        clear_unit();
        claim_latency_min  = 2;
        claim_latency_span = 7;
        claim_always_ready = 0;
    endtask

    // Zero grant in the middle of a burst on the only busy SQ
    task automatic zero_grant_phase();
        int claims_before;
        int zeros_before;
        int bursts_before;
        $display("phase zero_grant: a zero grant ends the burst of the only busy SQ");
        cfg_arb_burst <= 3'd3;
        pool_size          = 16;
        error_per_mille    = 0;
        credit_cut_percent = 0;
        make_rings(0, 0);
        ring_valid[7] = 1;
        ring_size[7]  = 256;
        ring_tail[7]  = 0;
        ring_fetch[7] = 0;
        ring_head[7]  = 0;
        repeat (20) @(posedge clk);

        // Take six of the eight commands, leaving two in the burst
        bursts_before = bursts_seen;
        ring_tail[7] = 6;
        while (!all_quiet() || !rings_drained() || busy != 0) @(posedge clk);
        repeat (10) @(posedge clk);
        check(bursts_seen == bursts_before + 1 && ref_open && ref_left == 2, $sformatf(
              "zero_grant: one open burst with 2 commands left, saw %0d bursts, open %0d, left %0d",
              bursts_seen - bursts_before, ref_open, ref_left));

        // Answer the next claim with no entries, then let the SQ return
        zeros_before = zero_grants_seen;
        zero_grants_forced = 1;
        ring_tail[7] = 12;
        while (zero_grants_seen == zeros_before) @(posedge clk);
        check(!ref_open, "zero_grant: the reference burst closed");
        bursts_before = bursts_seen;
        claims_before = claims_seen;
        while (claims_seen == claims_before) @(posedge clk);
        check(bursts_seen == bursts_before + 1 && ref_current == 7, $sformatf(
              "zero_grant: the next claim opens a new burst on SQ 7, saw %0d bursts on SQ %0d",
              bursts_seen - bursts_before, ref_current));
        while (!all_quiet() || !rings_drained()) @(posedge clk);
        repeat (20) @(posedge clk);
        check(reserved == 0, "zero_grant: no reservation left");
        $display("phase zero_grant: %0d claims, %0d passed so far", claims_seen - claims_before,
                 passed);
        clear_unit();
    endtask

    // Admin SQ served while no tag is left for I/O SQs
    task automatic admin_reserve_phase();
        int io_before;
        int guard;
        bit untouched;
        $display("phase admin_reserve: media commands wait, four tags kept for the admin SQ");
        cfg_arb_burst <= 3'd7;
        pool_size          = 4;
        error_per_mille    = 0;
        credit_cut_percent = 0;
        admin_reserve      = 1;
        make_rings(100, 1);
        repeat (5) @(posedge clk);
        io_before = io_claims_seen;
        for (int q = 0; q < NQ; q++) begin
            ring_tail[q] = (ring_fetch[q] + 20) % ring_size[q];
        end
        guard = 0;
        while ((ring_fetch[0] != ring_tail[0] || !all_quiet()) && guard < 20000) begin
            @(posedge clk);
            guard++;
        end
        check(ring_fetch[0] == ring_tail[0], "admin_reserve: the admin SQ is fetched with no I/O tag");
        untouched = 1;
        for (int q = 1; q < NQ; q++) begin
            untouched &= (ring_fetch[q] != ring_tail[q]);
        end
        check(untouched && io_claims_seen == io_before, $sformatf(
              "admin_reserve: no I/O claim while rsv_avail_io is 0, saw %0d", io_claims_seen - io_before));

        // Let the reserve come and go under an unlimited burst
        pool_size <= 7;
        guard     = 0;
        while ((!rings_drained() || !all_quiet()) && guard < 60000) begin
            @(posedge clk);
            guard++;
            if (guard % 97 == 0) begin
                admin_reserve <= !admin_reserve;
            end
            if (guard % 151 == 0) begin
                ring_tail[0] = (ring_tail[0] + 1 + $urandom % 3) % ring_size[0];
            end
        end
        admin_reserve <= 0;
        repeat (40) @(posedge clk);
        check(rings_drained() && all_quiet(), "admin_reserve: every ring fetched once the reserve ends");
        check(reserved == 0, "admin_reserve: no reservation left");
        $display("phase admin_reserve: %0d I/O claims, %0d admin claims cut into an I/O burst, %0d passed so far",
                 io_claims_seen - io_before, admin_cut_in, passed);
        clear_unit();
    endtask

    initial begin
        cfg_arb_burst      = 3'd7;
        pool_size          = 16;
        error_per_mille    = 0;
        credit_cut_percent = 0;
        claim_latency_min  = 2;
        claim_latency_span = 7;
        claim_always_ready = 0;
        doorbells_on       = 0;
        toggle_enables     = 0;
        ref_pointer        = NQ - 1;
        ref_open           = 0;
        fatal_seen         = 0;
        error_injected     = 0;
        zero_grants_forced = 0;
        zero_grants_seen   = 0;
        io_claims_seen     = 0;
        admin_cut_in       = 0;
        admin_reserve      = 0;
        make_rings(0, 0);
        repeat (5) @(posedge clk);
        rst <= 1'b0;
        repeat (2) @(posedge clk);

        latency_phase();
        run_phase("unlimited", 7, 16, 0, 10, 2, 0, 4000);
        run_phase("burst1", 0, 5, 0, 10, 0, 0, 3000);
        run_phase("burst2", 1, 6, 0, 20, 1, 1, 3000);
        run_phase("burst4", 2, 16, 0, 10, 2, 1, 3000);
        run_phase("burst8", 3, 3, 0, 5, 1, 0, 3000);
        run_phase("burst64", 6, 16, 0, 5, 2, 0, 3000);
        for (int round = 0; round < 12; round++) begin
            run_phase($sformatf("errors%0d", round), round % 4, 16, 4 + 40 * (round % 3), 10,
                      round % 3, 0, 300);
        end
        run_phase("after_error", 1, 9, 0, 10, 1, 0, 2000);

        // Reset in mid-traffic, then work again at once
        $display("phase reset: reset with reads in flight");
        make_rings(70, 1);
        doorbells_on = 1;
        repeat (500) @(posedge clk);
        doorbells_on = 0;
        rst <= 1'b1;
        @(posedge clk);
        ar_expect.delete();
        reads_at_bus.delete();
        beat_expect.delete();
        consume_expect.delete();
        cons_done_expect.delete();
        @(posedge clk);
        rst <= 1'b0;
        ref_pointer = NQ - 1;
        ref_open = 0;
        fatal_seen = 0;
        error_injected = 0;
        make_rings(0, 0);
        run_phase("after_reset", 4, 12, 0, 10, 0, 0, 2000);
        zero_grant_phase();
        admin_reserve_phase();
        check(admin_cut_in != 0, "an admin claim cut into an I/O burst while no I/O tag was left");

        $display("%0d claims, %0d bursts checked", claims_seen, bursts_seen);
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
