// Superblock manager testbench
`include "rnv_ftl_defs.vh"

module tb_blk;

    localparam int NUM_SB = `RNV_FTL_NUM_SB;
    localparam int DIES = `RNV_FTL_NUM_DIES;
    localparam int VPC_W = `RNV_FTL_VPC_W;
    localparam int RSP_TIMEOUT = 200;
    localparam int RANDOM_OPS = 2500;

    localparam int ST_FREE = 0;
    localparam int ST_OPEN = 1;
    localparam int ST_CLOSED = 2;
    localparam int ST_VICTIM = 3;
    localparam int ST_PARKED = 4;
    localparam int ST_FIRMWARE = 5;
    localparam int ST_RETIRED = 6;

    // Clock and reset
    logic clk = 1'b0;
    logic rst = 1'b1;

    always #1 clk = ~clk;

    // Ports
    logic [`RNV_FTL_NUM_DIES-1:0] cfg_die_mask = '0;
    logic [`RNV_FTL_SB_W:0] cfg_wm_reserve = '0;
    logic [`RNV_FTL_BSHIFT_W-1:0] cfg_bucket_shift = '0;
    logic [`RNV_FTL_PAGE_W-1:0] cfg_last_page = '0;
    logic vpc_valid = 1'b0;
    logic vpc_ready;
    logic vpc_inc = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] vpc_inc_sb = '0;
    logic vpc_dec = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] vpc_dec_sb = '0;
    logic sbq_req_valid = 1'b0;
    logic sbq_req_ready;
    logic [`RNV_FTL_STREAM_W-1:0] sbq_req_stream = '0;
    logic sbq_rsp_valid;
    logic [`RNV_FTL_SB_W-1:0] sbq_rsp_sb;
    logic [`RNV_FTL_NUM_DIES-1:0] sbq_rsp_dies;
    logic sbc_valid = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] sbc_sb = '0;
    logic pfail_valid = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] pfail_sb = '0;
    logic [`RNV_FTL_DIE_W-1:0] pfail_die = '0;
    logic tbl_req_valid = 1'b0;
    logic tbl_req_ready;
    logic tbl_req_write = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] tbl_req_sb = '0;
    logic [`RNV_FTL_SBE_W-1:0] tbl_req_entry = '0;
    logic tbl_rsp_valid;
    logic [`RNV_FTL_SBE_W-1:0] tbl_rsp_entry;
    logic free_push_valid = 1'b0;
    logic free_push_ready;
    logic [`RNV_FTL_SB_W-1:0] free_push_sb = '0;
    logic [`RNV_FTL_SB_W:0] free_count;
    logic [`RNV_FTL_FREE_UNITS_W-1:0] free_units;
    logic vic_req_valid = 1'b0;
    logic vic_req_ready;
    logic vic_req_named = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] vic_req_sb = '0;
    logic [`RNV_FTL_VPC_W-1:0] vic_req_room = '0;
    logic vic_rsp_valid;
    logic vic_rsp_found;
    logic [`RNV_FTL_SB_W-1:0] vic_rsp_sb;
    logic [`RNV_FTL_VPC_W-1:0] vic_rsp_vpc;
    logic [`RNV_FTL_NUM_DIES-1:0] vic_rsp_dies;
    logic vic_rsp_map;
    logic vic_zero;
    logic sbu_valid = 1'b0;
    logic sbu_ready;
    logic sbu_free = 1'b0;
    logic [`RNV_FTL_SB_W-1:0] sbu_sb = '0;
    logic [`RNV_FTL_NUM_DIES-1:0] sbu_dies = '0;

    rnv_ftl_blk dut (
        .clk             (clk),
        .rst             (rst),
        .cfg_die_mask    (cfg_die_mask),
        .cfg_wm_reserve  (cfg_wm_reserve),
        .cfg_bucket_shift(cfg_bucket_shift),
        .cfg_last_page   (cfg_last_page),
        .vpc_valid       (vpc_valid),
        .vpc_ready       (vpc_ready),
        .vpc_inc         (vpc_inc),
        .vpc_inc_sb      (vpc_inc_sb),
        .vpc_dec         (vpc_dec),
        .vpc_dec_sb      (vpc_dec_sb),
        .sbq_req_valid   (sbq_req_valid),
        .sbq_req_ready   (sbq_req_ready),
        .sbq_req_stream  (sbq_req_stream),
        .sbq_rsp_valid   (sbq_rsp_valid),
        .sbq_rsp_sb      (sbq_rsp_sb),
        .sbq_rsp_dies    (sbq_rsp_dies),
        .sbc_valid       (sbc_valid),
        .sbc_sb          (sbc_sb),
        .pfail_valid     (pfail_valid),
        .pfail_sb        (pfail_sb),
        .pfail_die       (pfail_die),
        .tbl_req_valid   (tbl_req_valid),
        .tbl_req_ready   (tbl_req_ready),
        .tbl_req_write   (tbl_req_write),
        .tbl_req_sb      (tbl_req_sb),
        .tbl_req_entry   (tbl_req_entry),
        .tbl_rsp_valid   (tbl_rsp_valid),
        .tbl_rsp_entry   (tbl_rsp_entry),
        .free_push_valid (free_push_valid),
        .free_push_ready (free_push_ready),
        .free_push_sb    (free_push_sb),
        .free_count      (free_count),
        .free_units      (free_units),
        .vic_req_valid   (vic_req_valid),
        .vic_req_ready   (vic_req_ready),
        .vic_req_named   (vic_req_named),
        .vic_req_sb      (vic_req_sb),
        .vic_req_room    (vic_req_room),
        .vic_rsp_valid   (vic_rsp_valid),
        .vic_rsp_found   (vic_rsp_found),
        .vic_rsp_sb      (vic_rsp_sb),
        .vic_rsp_vpc     (vic_rsp_vpc),
        .vic_rsp_dies    (vic_rsp_dies),
        .vic_rsp_map     (vic_rsp_map),
        .vic_zero        (vic_zero),
        .sbu_valid       (sbu_valid),
        .sbu_ready       (sbu_ready),
        .sbu_free        (sbu_free),
        .sbu_sb          (sbu_sb),
        .sbu_dies        (sbu_dies)
    );

    // Results
    int passed = 0;
    int failed = 0;
    int cycle = 0;

    always @(posedge clk) cycle <= cycle + 1;

    function automatic void check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $display("FAIL at cycle %0d: %s", cycle, what);
        end
    endfunction

    // Reference model of the table, the free list and the victim
    int m_state[NUM_SB];
    int m_vpc[NUM_SB];
    bit m_map[NUM_SB];
    int m_erases[NUM_SB];
    logic [DIES-1:0] m_dies[NUM_SB];
    logic [DIES-1:0] m_pending[NUM_SB];
    int m_free[$];
    longint m_units;
    bit m_victim_valid;
    int m_victim;
    int zero_seen = 0;
    int zero_due = 0;
    int last_taken;

    always @(posedge clk) begin
        if (!rst && vic_zero) begin
            zero_seen++;
        end
    end

    function automatic int popcount(input logic [DIES-1:0] mask);
        int count = 0;
        for (int i = 0; i < DIES; i++) begin
            count += mask[i];
        end
        return count;
    endfunction

    function automatic longint sb_units(input logic [DIES-1:0] dies);
        return longint'(popcount(dies & cfg_die_mask)) * (longint'(cfg_last_page) + 1) * 4;
    endfunction

    function automatic int capacity(input int sb);
        return popcount(m_dies[sb]) * (int'(cfg_last_page) + 1) * 4;
    endfunction

    function automatic int bucket(input int vpc);
        int shifted = vpc >> cfg_bucket_shift;
        return (shifted > 31) ? 31 : shifted;
    endfunction

    function automatic logic [63:0] entry_of(input int sb);
        logic [63:0] entry = '0;
        entry[`RNV_FTL_SBE_VPC] = (m_state[sb] == ST_FREE) ? '0 : m_vpc[sb];
        entry[`RNV_FTL_SBE_STATE] = m_state[sb];
        entry[`RNV_FTL_SBE_MAP] = m_map[sb];
        entry[`RNV_FTL_SBE_ERASES] = m_erases[sb];
        entry[`RNV_FTL_SBE_DIES] = m_dies[sb];
        return entry;
    endfunction

    // Lowest superblock of the lowest non-empty bucket, -1 if none
    function automatic int best_candidate();
        int best = -1;
        int best_bucket = 32;
        for (int sb = 0; sb < NUM_SB; sb++) begin
            if ((m_state[sb] == ST_CLOSED) && (bucket(m_vpc[sb]) < best_bucket)) begin
                best = sb;
                best_bucket = bucket(m_vpc[sb]);
            end
        end
        return best;
    endfunction

    function automatic logic [DIES-1:0] random_dies();
        logic [DIES-1:0] dies;
        dies = $urandom & cfg_die_mask;
        if (dies == '0) begin
            dies = cfg_die_mask;
        end
        return dies;
    endfunction

    // Drivers, one request each; every request waits for its ready
    localparam int P_TBL = 0;
    localparam int P_PUSH = 1;
    localparam int P_SBQ = 2;
    localparam int P_VPC = 3;
    localparam int P_VIC = 4;
    localparam int P_SBU = 5;

    function automatic bit port_ready(input int port);
        case (port)
            P_TBL:   return tbl_req_ready;
            P_PUSH:  return free_push_ready;
            P_SBQ:   return sbq_req_ready;
            P_VPC:   return vpc_ready;
            P_VIC:   return vic_req_ready;
            default: return sbu_ready;
        endcase
    endfunction

    task automatic wait_ready(input int port, input string what);
        int waited = 0;
        @(posedge clk);
        while (!port_ready(
            port
        )) begin
            waited++;
            if (waited > RSP_TIMEOUT) begin
                check(0, {what, ": no ready"});
                return;
            end
            @(posedge clk);
        end
    endtask

    task automatic tbl_write(input int sb, input logic [63:0] entry);
        tbl_req_valid <= 1'b1;
        tbl_req_write <= 1'b1;
        tbl_req_sb    <= sb;
        tbl_req_entry <= entry;
        wait_ready(P_TBL, "table write");
        tbl_req_valid <= 1'b0;
        m_state[sb] = entry[`RNV_FTL_SBE_STATE];
        m_vpc[sb] = entry[`RNV_FTL_SBE_VPC];
        m_map[sb] = entry[`RNV_FTL_SBE_MAP];
        m_erases[sb] = entry[`RNV_FTL_SBE_ERASES];
        m_dies[sb] = entry[`RNV_FTL_SBE_DIES];
        m_pending[sb] = '0;
    endtask

    task automatic tbl_read_check(input int sb);
        tbl_req_valid <= 1'b1;
        tbl_req_write <= 1'b0;
        tbl_req_sb    <= sb;
        wait_ready(P_TBL, "table read");
        tbl_req_valid <= 1'b0;
        @(posedge clk);
        check(tbl_rsp_valid, "table read answered the cycle after");
        check(tbl_rsp_entry == entry_of(sb), $sformatf(
              "table entry %0d reads %h, model %h", sb, tbl_rsp_entry, entry_of(sb)));
    endtask

    task automatic push(input int sb);
        free_push_valid <= 1'b1;
        free_push_sb    <= sb;
        wait_ready(P_PUSH, "free push");
        free_push_valid <= 1'b0;
        m_free.push_back(sb);
        m_units += sb_units(m_dies[sb]);
    endtask

    task automatic take_sb(input int stream);
        int expect_sb;
        sbq_req_valid  <= 1'b1;
        sbq_req_stream <= stream;
        wait_ready(P_SBQ, "superblock request");
        sbq_req_valid <= 1'b0;
        @(posedge clk);
        expect_sb = m_free.pop_front();
        check(sbq_rsp_valid, "superblock granted the cycle after");
        check(sbq_rsp_sb == expect_sb, $sformatf("granted superblock %0d, oldest free %0d", sbq_rsp_sb, expect_sb));
        check(sbq_rsp_dies == (m_dies[expect_sb] & cfg_die_mask), "granted dies are the good dies present");
        m_units -= sb_units(m_dies[expect_sb]);
        last_taken = expect_sb;
        m_state[expect_sb] = ST_OPEN;
        m_vpc[expect_sb] = 0;
        m_map[expect_sb] = (stream == `RNV_FTL_STREAM_MAP);
    endtask

    task automatic vpc_change(input bit inc, input int inc_sb, input bit dec, input int dec_sb);
        vpc_valid  <= 1'b1;
        vpc_inc    <= inc;
        vpc_inc_sb <= inc_sb;
        vpc_dec    <= dec;
        vpc_dec_sb <= dec_sb;
        wait_ready(P_VPC, "count change");
        vpc_valid <= 1'b0;
        if (inc) begin
            m_vpc[inc_sb]++;
        end
        if (dec) begin
            m_vpc[dec_sb]--;
            if (m_victim_valid && (dec_sb == m_victim) && (m_vpc[dec_sb] == 0)) begin
                zero_due++;
            end
        end
    endtask

    task automatic close_sb(input int sb);
        sbc_valid <= 1'b1;
        sbc_sb    <= sb;
        @(posedge clk);
        sbc_valid <= 1'b0;
        m_state[sb] = ST_CLOSED;
    endtask

    task automatic program_fail(input int sb, input int die);
        pfail_valid <= 1'b1;
        pfail_sb    <= sb;
        pfail_die   <= die;
        @(posedge clk);
        pfail_valid <= 1'b0;
        m_pending[sb][die] = 1'b1;
    endtask

    task automatic pick(input bit named, input int sb, input int room);
        int expect_sb;
        bit expect_found;
        if (named) begin
            expect_sb = sb;
            expect_found = (m_state[sb] == ST_CLOSED) || (m_state[sb] == ST_PARKED);
        end else begin
            expect_sb = best_candidate();
            expect_found = (expect_sb >= 0) && (m_vpc[expect_sb] <= room);
        end
        vic_req_valid <= 1'b1;
        vic_req_named <= named;
        vic_req_sb    <= sb;
        vic_req_room  <= room;
        wait_ready(P_VIC, "victim request");
        vic_req_valid <= 1'b0;
        @(posedge clk);
        check(vic_rsp_valid, "victim answered the cycle after");
        check(vic_rsp_found == expect_found, $sformatf(
              "victim found %0d, model %0d (named %0d, sb %0d)", vic_rsp_found, expect_found, named, expect_sb));
        if (expect_found && vic_rsp_found) begin
            check(vic_rsp_sb == expect_sb, $sformatf("victim %0d, model %0d", vic_rsp_sb, expect_sb));
            check(vic_rsp_vpc == m_vpc[expect_sb], "victim count");
            check(vic_rsp_dies == m_dies[expect_sb], "victim dies");
            check(vic_rsp_map == m_map[expect_sb], "victim kind");
            m_state[expect_sb] = ST_VICTIM;
            m_victim_valid = 1'b1;
            m_victim = expect_sb;
        end
    endtask

    task automatic end_victim(input bit free, input int sb, input logic [DIES-1:0] failed_dies);
        sbu_valid <= 1'b1;
        sbu_free  <= free;
        sbu_sb    <= sb;
        sbu_dies  <= failed_dies;
        wait_ready(P_SBU, "victim end");
        sbu_valid <= 1'b0;
        if (free) begin
            m_state[sb] = ST_FREE;
            m_erases[sb] = (m_erases[sb] + 1) & 16'hFFFF;
            m_dies[sb] = m_dies[sb] & ~failed_dies & ~m_pending[sb];
            m_pending[sb] = '0;
            m_vpc[sb] = 0;
            m_free.push_back(sb);
            m_units += sb_units(m_dies[sb]);
        end else begin
            m_state[sb] = ST_PARKED;
        end
        if (m_victim_valid && (m_victim == sb)) begin
            m_victim_valid = 1'b0;
        end
    endtask

    task automatic check_levels(input string where);
        repeat (6) @(posedge clk);
        check(free_count == m_free.size(), $sformatf("%s: free count %0d, model %0d", where, free_count, m_free.size()
              ));
        check(free_units == m_units, $sformatf("%s: free units %0d, model %0d", where, free_units, m_units));
        check(zero_seen == zero_due, $sformatf("%s: %0d zero counts, model %0d", where, zero_seen, zero_due));
    endtask

    // Bring up: a table of every kind of entry, then the free list
    task automatic bring_up(input int free_target);
        int free_list[$];
        logic [63:0] entry;
        m_free.delete();
        m_units = 0;
        m_victim_valid = 1'b0;
        for (int sb = 0; sb < NUM_SB; sb++) begin
            int kind = $urandom_range(99);
            entry = '0;
            entry[`RNV_FTL_SBE_DIES] = random_dies();
            entry[`RNV_FTL_SBE_ERASES] = $urandom_range(16'hFFFF);
            if (free_list.size() < free_target && kind < 30) begin
                entry[`RNV_FTL_SBE_STATE] = ST_FREE;
                free_list.push_back(sb);
            end else if (kind < 80) begin
                entry[`RNV_FTL_SBE_STATE] = ST_CLOSED;
                entry[`RNV_FTL_SBE_MAP] = $urandom_range(1);
                entry[`RNV_FTL_SBE_VPC] =
                    $urandom_range(popcount(entry[`RNV_FTL_SBE_DIES]) * (int'(cfg_last_page) + 1) * 4);
            end else if (kind < 90) begin
                entry[`RNV_FTL_SBE_STATE] = ST_FIRMWARE;
            end else begin
                entry[`RNV_FTL_SBE_STATE] = ST_RETIRED;
            end
            tbl_write(sb, entry);
        end
        free_list.shuffle();
        foreach (free_list[i]) begin
            push(free_list[i]);
        end
    endtask

    // Random traffic of the streams, the map engine and the collector
    // Counts, closes and program failures at once, on disjoint superblocks so that their order is free
    task automatic concurrent(input int rounds);
        int open_sbs[$];
        int counted[$];
        int closing[$];
        while (m_free.size() < 8) begin
            automatic int best = best_candidate();
            pick(1'b1, best, 0);
            end_victim(1'b1, best, '0);
        end
        repeat (6) begin
            take_sb(`RNV_FTL_STREAM_GC);
            open_sbs.push_back(last_taken);
        end
        counted = open_sbs[0:2];
        closing = open_sbs[3:5];
        fork
            begin
                repeat (rounds) begin
                    vpc_change(1'b1, counted[$urandom_range(2)], 1'b0, 0);
                end
            end
            begin
                foreach (closing[i]) begin
                    repeat ($urandom_range(20, 2)) @(posedge clk);
                    close_sb(closing[i]);
                    repeat ($urandom_range(3)) @(posedge clk);
                    program_fail(counted[i], $urandom_range(DIES - 1));
                end
            end
        join
        repeat (20) @(posedge clk);
        foreach (open_sbs[i]) begin
            tbl_read_check(open_sbs[i]);
        end
        foreach (counted[i]) begin
            close_sb(counted[i]);
        end
        repeat (10) @(posedge clk);
        pick(1'b0, 0, (1 << VPC_W) - 1);
    endtask

    task automatic traffic(input int ops);
        int open_sbs[$];
        for (int op = 0; op < ops; op++) begin
            int choice = $urandom_range(99);
            if (op % 500 == 0) begin
                $display("traffic: operation %0d, %0d free, %0d checks passed", op, m_free.size(), passed);
            end
            if (choice < 8 && m_free.size() > 6) begin
                int stream = $urandom_range(2);
                take_sb(stream);
                open_sbs.push_back(last_taken);
            end else if (choice < 45 && open_sbs.size() > 0) begin
                int target = open_sbs[$urandom_range(open_sbs.size()-1)];
                int victim_sb = $urandom_range(NUM_SB - 1);
                bit dec = (m_state[victim_sb] == ST_CLOSED || m_state[victim_sb] == ST_VICTIM ||
                    m_state[victim_sb] == ST_OPEN) && (m_vpc[victim_sb] > 0) && (victim_sb != target);
                vpc_change(1'b1, target, dec, victim_sb);
            end else if (choice < 55 && m_victim_valid) begin
                if (m_vpc[m_victim] > 0) begin
                    vpc_change(1'b0, 0, 1'b1, m_victim);
                end else begin
                    end_victim($urandom_range(3) != 0, m_victim, $urandom_range(7) == 0 ? random_dies() : '0);
                end
            end else if (choice < 62 && open_sbs.size() > 0) begin
                int index = $urandom_range(open_sbs.size() - 1);
                close_sb(open_sbs[index]);
                open_sbs.delete(index);
            end else if (choice < 65 && open_sbs.size() > 0) begin
                automatic int target = open_sbs[$urandom_range(open_sbs.size()-1)];
                automatic int low_die = $clog2(m_dies[target] & ~(m_dies[target] - 1));
                program_fail(target, $urandom_range(1) ? $urandom_range(DIES - 1) : low_die);
            end else if (choice < 75 && !m_victim_valid) begin
                repeat (8) @(posedge clk);
                if ($urandom_range(3) == 0) begin
                    automatic int named_sb = $urandom_range(NUM_SB - 1);
                    for (int sb = 0; sb < NUM_SB; sb++) begin
                        if ((m_state[sb] == ST_PARKED) && $urandom_range(1)) begin
                            named_sb = sb;
                        end
                    end
                    pick(1'b1, named_sb, 0);
                end else begin
                    pick(1'b0, 0, $urandom_range(1) ? (1 << VPC_W) - 1 : $urandom_range(400));
                end
            end else if (choice < 85) begin
                repeat (4) @(posedge clk);
                tbl_read_check($urandom_range(NUM_SB - 1));
            end else begin
                repeat ($urandom_range(3)) @(posedge clk);
            end
        end
    endtask

    initial begin
        cfg_die_mask     = 16'h00FF;
        cfg_last_page    = 12'd63;
        cfg_bucket_shift = 5'(3 * $urandom_range(3));
        $display("setup: bucket shift %0d", cfg_bucket_shift);
        cfg_wm_reserve   = 11'd4;

        // First cycle after reset: the table takes a write at once
        repeat (4) @(posedge clk);
        rst <= 1'b0;
        $display("bring-up: table, free list and reads");
        bring_up(80);
        check_levels("bring-up");
        for (int i = 0; i < 64; i++) begin
            tbl_read_check($urandom_range(NUM_SB - 1));
        end

        $display("directed: the host stream waits at the reserve");
        while (m_free.size() > 5) begin
            take_sb(`RNV_FTL_STREAM_GC);
        end
        take_sb(`RNV_FTL_STREAM_MAP);
        fork
            begin
                take_sb(`RNV_FTL_STREAM_HOST);
                check(m_free.size() == 4, "host superblock taken only after one was freed");
            end
            begin
                automatic int held = best_candidate();
                repeat (40) begin
                    @(posedge clk);
                    check(!sbq_req_ready, "host stream held at the reserve");
                end
                pick(1'b1, held, 0);
                end_victim(1'b1, held, '0);
            end
        join
        check_levels("reserve");

        $display("directed: victim counted to zero, freed with failed dies");
        begin
            automatic int best = best_candidate();
            pick(1'b0, 0, (1 << VPC_W) - 1);
            if (m_victim_valid) begin
                automatic logic [DIES-1:0] dies = m_dies[m_victim];
                automatic int high_die = DIES - 1;
                while (!dies[high_die]) begin
                    high_die--;
                end
                program_fail(m_victim, high_die);
                while (m_vpc[m_victim] > 0) begin
                    vpc_change(1'b0, 0, 1'b1, m_victim);
                end
                end_victim(1'b1, best, dies & ~(dies - 1));
                check(m_free[m_free.size()-1] == best, "freed victim at the end of the free list");
                check(m_dies[best] == (dies & ~(dies & ~(dies - 1)) & ~(1 << high_die)) || (popcount(dies) == 1),
                      "model drops the failed dies");
                tbl_read_check(best);
            end
        end
        check_levels("victim freed");

        $display("concurrent: counts with closes and program failures in flight");
        if (m_victim_valid) begin
            end_victim(1'b0, m_victim, '0);
        end
        concurrent(60);

        $display("random: streams, counts, victims and program failures");
        traffic(RANDOM_OPS);
        check_levels("random traffic");

        $display("reset: in mid-traffic, then a table write in the first cycle after");
        fork
            begin
                vpc_change(1'b1, 0, 1'b0, 0);
            end
            begin
                repeat (2) @(posedge clk);
                rst <= 1'b1;
            end
        join_any
        disable fork;
        vpc_valid <= 1'b0;
        repeat (3) @(posedge clk);
        check(!vpc_ready && !tbl_req_ready && !sbq_req_ready && !vic_req_ready, "no ready in reset");
        tbl_req_valid <= 1'b1;
        tbl_req_write <= 1'b1;
        tbl_req_sb    <= 10'd5;
        tbl_req_entry <= '0;
        rst <= 1'b0;
        wait_ready(P_TBL, "table write after reset");
        tbl_req_valid <= 1'b0;
        check(free_count == 0, "free list empty after reset");
        bring_up(60);
        check_levels("second bring-up");
        traffic(RANDOM_OPS / 2);
        check_levels("traffic after reset");

        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

    // Watchdog
    initial begin
        #4000000;
        $display("FAIL: watchdog");
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
    end

endmodule
