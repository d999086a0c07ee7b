// Host-to-media data mover bench
`include "rnv_defs.vh"

module dma_h2m_bench (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

    localparam MAX_CMDS = 512;
    localparam MAX_PAGES = 34;
    localparam WATCHDOG = 3000000;

    // Device under test
    logic                        rst;
    logic                        ctl_clear;
    logic                        ctl_stop;
    logic                        h2m_cmd_valid;
    logic                        h2m_cmd_ready;
    logic [    `RNV_TAG_W-1:0]   h2m_cmd_tag;
    logic [    `RNV_LEN_W-1:0]   h2m_cmd_len;
    logic                        h2m_res_req_valid;
    logic                        h2m_res_req_ready;
    logic [    `RNV_TAG_W-1:0]   h2m_res_req_tag;
    logic [  `RNV_CHUNK_W-1:0]   h2m_res_req_chunk;
    logic                        h2m_res_rsp_valid;
    logic                        h2m_res_rsp_err;
    logic [   `RNV_ADDR_W-1:0]   h2m_res_rsp_addr0;
    logic [`RNV_SEG_LEN_W-1:0]   h2m_res_rsp_len0;
    logic [   `RNV_ADDR_W-1:0]   h2m_res_rsp_addr1;
    logic [`RNV_SEG_LEN_W-1:0]   h2m_res_rsp_len1;
    logic                        data_ar_valid;
    logic                        data_ar_ready;
    logic [   `RNV_ADDR_W-1:0]   data_ar_addr;
    logic [`RNV_AXI_LEN_W-1:0]   data_ar_len;
    logic                        data_r_valid;
    logic                        data_r_ready;
    logic [   `RNV_DATA_W-1:0]   data_r_data;
    logic [                1:0]  data_r_resp;
    logic                        data_r_last;
    logic                        m_axis_h2m_tvalid;
    logic                        m_axis_h2m_tready;
    logic [   `RNV_DATA_W-1:0]   m_axis_h2m_tdata;
    logic [    `RNV_TAG_W-1:0]   m_axis_h2m_tid;
    logic [    `RNV_CHUNK_W:0]   m_axis_h2m_tuser;
    logic                        m_axis_h2m_tlast;
    logic [ `RNV_NUM_TAGS-1:0]   h2m_open;
    logic                        h2m_err_valid;
    logic [    `RNV_TAG_W-1:0]   h2m_err_tag;
    logic                        h2m_idle;

    rnv_dma_h2m dut (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .ctl_stop         (ctl_stop),
        .h2m_cmd_valid    (h2m_cmd_valid),
        .h2m_cmd_ready    (h2m_cmd_ready),
        .h2m_cmd_tag      (h2m_cmd_tag),
        .h2m_cmd_len      (h2m_cmd_len),
        .h2m_res_req_valid(h2m_res_req_valid),
        .h2m_res_req_ready(h2m_res_req_ready),
        .h2m_res_req_tag  (h2m_res_req_tag),
        .h2m_res_req_chunk(h2m_res_req_chunk),
        .h2m_res_rsp_valid(h2m_res_rsp_valid),
        .h2m_res_rsp_err  (h2m_res_rsp_err),
        .h2m_res_rsp_addr0(h2m_res_rsp_addr0),
        .h2m_res_rsp_len0 (h2m_res_rsp_len0),
        .h2m_res_rsp_addr1(h2m_res_rsp_addr1),
        .h2m_res_rsp_len1 (h2m_res_rsp_len1),
        .data_ar_valid    (data_ar_valid),
        .data_ar_ready    (data_ar_ready),
        .data_ar_addr     (data_ar_addr),
        .data_ar_len      (data_ar_len),
        .data_r_valid     (data_r_valid),
        .data_r_ready     (data_r_ready),
        .data_r_data      (data_r_data),
        .data_r_resp      (data_r_resp),
        .data_r_last      (data_r_last),
        .m_axis_h2m_tvalid(m_axis_h2m_tvalid),
        .m_axis_h2m_tready(m_axis_h2m_tready),
        .m_axis_h2m_tdata (m_axis_h2m_tdata),
        .m_axis_h2m_tid   (m_axis_h2m_tid),
        .m_axis_h2m_tuser (m_axis_h2m_tuser),
        .m_axis_h2m_tlast (m_axis_h2m_tlast),
        .h2m_open         (h2m_open),
        .h2m_err_valid    (h2m_err_valid),
        .h2m_err_tag      (h2m_err_tag),
        .h2m_idle         (h2m_idle)
    );

    // Traffic knobs
    int ar_ready_pct = 80;
    int r_valid_pct = 85;
    int t_ready_pct = 85;
    int req_ready_pct = 75;
    int err_pct = 6;
    int latency_max = 40;
    int rsp_delay_max = 8;

    // Command model
    logic [    `RNV_TAG_W-1:0] cmd_tag      [MAX_CMDS];
    logic [    `RNV_LEN_W-1:0] cmd_len      [MAX_CMDS];
    logic [              11:0] cmd_off      [MAX_CMDS];
    logic [              51:0] cmd_page     [MAX_CMDS][MAX_PAGES];
    logic                      cmd_accepted [MAX_CMDS];
    logic                      cmd_done     [MAX_CMDS];
    logic                      chunk_err    [MAX_CMDS][32];
    int                        tag_cmd      [`RNV_NUM_TAGS];
    int                        err_expected [`RNV_NUM_TAGS];
    int                        err_seen     [`RNV_NUM_TAGS];
    int                        next_id = 0;
    int                        batch_first = 0;

    int                        drive_queue  [$];
    int                        exp_req_id   [$];
    int                        exp_req_chunk[$];
    int                        exp_ar_id    [$];
    int                        exp_ar_chunk [$];
    logic [   `RNV_ADDR_W-1:0] exp_ar_addr  [$];
    logic [`RNV_AXI_LEN_W-1:0] exp_ar_len   [$];
    int                        exp_pkt_id   [$];
    int                        exp_pkt_chunk[$];

    // Read responder state
    logic [   `RNV_ADDR_W-1:0] rd_addr      [$];
    logic [`RNV_AXI_LEN_W-1:0] rd_len       [$];
    int                        rd_err_beat  [$];
    longint                    rd_start     [$];
    int                        rd_beat = 0;

    longint                    cycle = 0;
    logic                      stop_mode = 0;
    logic                      manual_drive = 0;
    int                        stop_packets = 0;
    int                        stop_filled = 0;
    int                        open_mismatch = 0;
    int                        beat_in_pkt = 0;
    logic                      pkt_bad = 0;
    logic                      rsp_pending = 0;
    int                        rsp_wait = 0;
    int                        rsp_id = 0;
    int                        rsp_chunk = 0;

    function automatic logic [7:0] host_byte(input logic [63:0] addr);
        logic [63:0] mixed;
        mixed = (addr ^ (addr >> 17)) * 64'h9E3779B97F4A7C15;
        return mixed[63:56];
    endfunction

    function automatic logic [255:0] host_beat(input logic [63:0] addr);
        logic [255:0] beat;
        for (int lane = 0; lane < 32; lane++) begin
            beat[lane*8+:8] = host_byte(addr + lane);
        end
        return beat;
    endfunction

    // Chunk resolution as the PRP walker defines it
    task automatic resolve(input int id, input int chunk, output logic err,
                           output logic [63:0] addr0, output int len0,
                           output logic [63:0] addr1, output int len1);
        int rest;
        int chunk_len;
        rest = int'(cmd_len[id]) - chunk * 4096;
        err = (rest <= 0);
        addr0 = '0;
        addr1 = '0;
        len0 = 0;
        len1 = 0;
        if (!err) begin
            chunk_len = (rest > 4096) ? 4096 : rest;
            addr0 = {cmd_page[id][chunk], cmd_off[id]};
            len0 = (chunk_len < 4096 - int'(cmd_off[id])) ? chunk_len : 4096 - int'(cmd_off[id]);
            len1 = chunk_len - len0;
            if (len1 != 0) begin
                addr1 = {cmd_page[id][chunk+1], 12'h000};
            end
        end
    endtask

    task automatic check(input logic ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("h2m: %s", what);
        end
    endtask

    // Build a batch of Writes and everything expected from it
    task automatic make_batch(input int count, input int big_pct);
        int base;
        base = $urandom_range(0, 127);
        batch_first = next_id;
        for (int i = 0; i < count; i++) begin
            int id;
            int blocks;
            int pages;
            logic err;
            logic [63:0] addr0;
            logic [63:0] addr1;
            int len0;
            int len1;
            id = next_id++;
            cmd_tag[id] = 7'((base + i * 37) % 128);
            if ($urandom_range(0, 99) < big_pct) begin
                blocks = $urandom_range(8, 256);
            end else begin
                blocks = $urandom_range(1, 8);
            end
            cmd_len[id] = 18'(blocks * 512);
            case ($urandom_range(0, 4))
                0: cmd_off[id] = 12'h000;
                1: cmd_off[id] = 12'hFFC;
                2: cmd_off[id] = 12'($urandom_range(0, 127) * 32);
                default: cmd_off[id] = 12'($urandom_range(0, 1023) * 4);
            endcase
            pages = (int'(cmd_off[id]) + int'(cmd_len[id]) + 4095) / 4096;
            for (int p = 0; p < MAX_PAGES; p++) begin
                if (p > 0 && $urandom_range(0, 3) == 0) begin
                    cmd_page[id][p] = cmd_page[id][p-1] + 1'b1;
                end else begin
                    cmd_page[id][p] = {$urandom, $urandom} >> 12;
                end
            end
            cmd_accepted[id] = 0;
            cmd_done[id] = 0;
            tag_cmd[cmd_tag[id]] = id;
            err_expected[cmd_tag[id]] = 0;
            err_seen[cmd_tag[id]] = 0;
            drive_queue.push_back(id);
            for (int c = 0; c * 4096 < int'(cmd_len[id]); c++) begin
                chunk_err[id][c] = 0;
                resolve(id, c, err, addr0, len0, addr1, len1);
                exp_req_id.push_back(id);
                exp_req_chunk.push_back(c);
                exp_ar_id.push_back(id);
                exp_ar_chunk.push_back(c);
                exp_ar_addr.push_back({addr0[63:5], 5'd0});
                exp_ar_len.push_back(8'((int'(addr0[4:0]) + len0 - 1) / 32));
                if (len1 != 0) begin
                    exp_ar_id.push_back(id);
                    exp_ar_chunk.push_back(c);
                    exp_ar_addr.push_back(addr1);
                    exp_ar_len.push_back(8'((len1 - 1) / 32));
                end
                exp_pkt_id.push_back(id);
                exp_pkt_chunk.push_back(c);
            end
            if (pages > MAX_PAGES) begin
                $fatal(1, "h2m: bench page table too small");
            end
        end
    endtask

    task automatic flush_model();
        drive_queue.delete();
        exp_req_id.delete();
        exp_req_chunk.delete();
        exp_ar_id.delete();
        exp_ar_chunk.delete();
        exp_ar_addr.delete();
        exp_ar_len.delete();
        exp_pkt_id.delete();
        exp_pkt_chunk.delete();
        rd_addr.delete();
        rd_len.delete();
        rd_err_beat.delete();
        rd_start.delete();
        rd_beat = 0;
        beat_in_pkt = 0;
        pkt_bad = 0;
        rsp_pending = 0;
    endtask

    // Drive Writes from the PRP walker side
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (manual_drive) begin
            // The test itself holds the first Write after a reset
        end else if (rst || ctl_clear) begin
            h2m_cmd_valid <= 1'b0;
        end else begin
            if (h2m_cmd_valid && h2m_cmd_ready) begin
                cmd_accepted[drive_queue[0]] = 1'b1;
                void'(drive_queue.pop_front());
                h2m_cmd_valid <= 1'b0;
            end
            if ((!h2m_cmd_valid || h2m_cmd_ready) && drive_queue.size() != 0 &&
                $urandom_range(0, 2) != 0) begin
                h2m_cmd_valid <= 1'b1;
                h2m_cmd_tag   <= cmd_tag[drive_queue[0]];
                h2m_cmd_len   <= cmd_len[drive_queue[0]];
            end
        end
    end

    // Answer chunk resolutions
    always @(posedge clk) begin
        h2m_res_rsp_valid <= 1'b0;
        if (rst || ctl_clear) begin
            h2m_res_req_ready <= 1'b0;
            rsp_pending = 0;
        end else begin
            h2m_res_req_ready <= !rsp_pending && $urandom_range(0, 99) < req_ready_pct;
            if (h2m_res_req_valid && h2m_res_req_ready) begin
                if (exp_req_id.size() == 0) begin
                    check(0, "resolution request with none expected");
                end else begin
                    check(h2m_res_req_tag == cmd_tag[exp_req_id[0]] &&
                          h2m_res_req_chunk == 5'(exp_req_chunk[0]),
                          $sformatf("request tag %0d chunk %0d, expected %0d %0d",
                                    h2m_res_req_tag, h2m_res_req_chunk,
                                    cmd_tag[exp_req_id[0]], exp_req_chunk[0]));
                    rsp_id = exp_req_id.pop_front();
                    rsp_chunk = exp_req_chunk.pop_front();
                end
                rsp_pending = 1;
                rsp_wait = $urandom_range(0, rsp_delay_max);
                h2m_res_req_ready <= 1'b0;
            end else if (rsp_pending) begin
                if (rsp_wait == 0) begin
                    logic err;
                    logic [63:0] addr0;
                    logic [63:0] addr1;
                    int len0;
                    int len1;
                    resolve(rsp_id, rsp_chunk, err, addr0, len0, addr1, len1);
                    h2m_res_rsp_valid <= 1'b1;
                    h2m_res_rsp_err   <= err;
                    h2m_res_rsp_addr0 <= addr0;
                    h2m_res_rsp_len0  <= 13'(len0);
                    h2m_res_rsp_addr1 <= addr1;
                    h2m_res_rsp_len1  <= 13'(len1);
                    rsp_pending = 0;
                end else begin
                    rsp_wait--;
                end
            end
        end
    end

    // Host memory: take reads and return beats in order
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            data_ar_ready <= 1'b0;
            data_r_valid  <= 1'b0;
        end else begin
            data_ar_ready <= $urandom_range(0, 99) < ar_ready_pct;
            if (data_ar_valid && data_ar_ready) begin
                int err_beat;
                if (exp_ar_addr.size() == 0) begin
                    check(0, "read with none expected");
                end else begin
                    check(data_ar_addr == exp_ar_addr[0] && data_ar_len == exp_ar_len[0],
                          $sformatf("read %h len %0d, expected %h len %0d", data_ar_addr,
                                    data_ar_len, exp_ar_addr[0], exp_ar_len[0]));
                    err_beat = -1;
                    if ($urandom_range(0, 99) < err_pct) begin
                        err_beat = $urandom_range(0, int'(data_ar_len));
                        if (!chunk_err[exp_ar_id[0]][exp_ar_chunk[0]]) begin
                            err_expected[cmd_tag[exp_ar_id[0]]]++;
                        end
                        chunk_err[exp_ar_id[0]][exp_ar_chunk[0]] = 1'b1;
                    end
                    void'(exp_ar_id.pop_front());
                    void'(exp_ar_chunk.pop_front());
                    void'(exp_ar_addr.pop_front());
                    void'(exp_ar_len.pop_front());
                    rd_addr.push_back(data_ar_addr);
                    rd_len.push_back(data_ar_len);
                    rd_err_beat.push_back(err_beat);
                    rd_start.push_back(cycle + $urandom_range(1, latency_max));
                end
            end

            if (data_r_valid && data_r_ready) begin
                if (data_r_last) begin
                    void'(rd_addr.pop_front());
                    void'(rd_len.pop_front());
                    void'(rd_err_beat.pop_front());
                    void'(rd_start.pop_front());
                    rd_beat = 0;
                end else begin
                    rd_beat++;
                end
            end
            if (!data_r_valid || data_r_ready) begin
                if (rd_addr.size() != 0 && cycle >= rd_start[0] &&
                    $urandom_range(0, 99) < r_valid_pct) begin
                    data_r_valid <= 1'b1;
                    data_r_data  <= host_beat(rd_addr[0] + 64'(rd_beat * 32));
                    data_r_resp  <= (rd_beat == rd_err_beat[0]) ? 2'b10 : 2'b00;
                    data_r_last  <= (rd_beat == int'(rd_len[0]));
                end else begin
                    data_r_valid <= 1'b0;
                end
            end
        end
    end

    // Media buffer: check every beat against host memory
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            m_axis_h2m_tready <= 1'b0;
        end else begin
            m_axis_h2m_tready <= $urandom_range(0, 99) < t_ready_pct;
            if (m_axis_h2m_tvalid && m_axis_h2m_tready) begin
                if (exp_pkt_id.size() == 0) begin
                    check(0, "stream beat with no packet expected");
                end else begin
                    int id;
                    int chunk;
                    int beats;
                    logic err;
                    logic [63:0] addr0;
                    logic [63:0] addr1;
                    int len0;
                    int len1;
                    logic [255:0] expect_data;
                    id = exp_pkt_id[0];
                    chunk = exp_pkt_chunk[0];
                    resolve(id, chunk, err, addr0, len0, addr1, len1);
                    beats = (len0 + len1) / 32;
                    for (int lane = 0; lane < 32; lane++) begin
                        int k;
                        k = beat_in_pkt * 32 + lane;
                        expect_data[lane*8+:8] = (k < len0) ? host_byte(addr0 + k) :
                                                              host_byte(addr1 + (k - len0));
                    end
                    if (m_axis_h2m_tid != cmd_tag[id] || m_axis_h2m_tuser[4:0] != 5'(chunk)) begin
                        check(0, $sformatf("beat of tag %0d chunk %0d, expected %0d %0d",
                                           m_axis_h2m_tid, m_axis_h2m_tuser[4:0], cmd_tag[id],
                                           chunk));
                    end
                    if (m_axis_h2m_tlast != (beat_in_pkt == beats - 1)) begin
                        check(0, $sformatf("tlast %0d at beat %0d of %0d", m_axis_h2m_tlast,
                                           beat_in_pkt, beats));
                    end
                    if (m_axis_h2m_tdata != expect_data) begin
                        if (stop_mode) begin
                            pkt_bad = 1;
                        end else begin
                            check(0, $sformatf("data of tag %0d chunk %0d beat %0d",
                                               cmd_tag[id], chunk, beat_in_pkt));
                        end
                    end
                    if (m_axis_h2m_tlast) begin
                        if (stop_mode) begin
                            stop_packets++;
                            stop_filled += pkt_bad;
                            check(!pkt_bad || m_axis_h2m_tuser[5],
                                  "unflagged packet with filler during stop");
                            check(m_axis_h2m_tuser[5] || !chunk_err[id][chunk],
                                  "read error not flagged during stop");
                        end else begin
                            check(m_axis_h2m_tuser[5] == chunk_err[id][chunk],
                                  $sformatf("error flag %0d of tag %0d chunk %0d",
                                            m_axis_h2m_tuser[5], cmd_tag[id], chunk));
                        end
                        if ((chunk + 1) * 4096 >= int'(cmd_len[id])) begin
                            cmd_done[id] = 1'b1;
                        end
                        beat_in_pkt = 0;
                        pkt_bad = 0;
                        void'(exp_pkt_id.pop_front());
                        void'(exp_pkt_chunk.pop_front());
                    end else begin
                        beat_in_pkt++;
                    end
                end
            end
        end
    end

    // Open Writes, sampled after every update of the cycle
    always @(negedge clk) begin
        if (!rst) begin
            logic [`RNV_NUM_TAGS-1:0] open_expect;
            open_expect = '0;
            for (int id = batch_first; id < next_id; id++) begin
                if (cmd_accepted[id] && !cmd_done[id]) begin
                    open_expect[cmd_tag[id]] = 1'b1;
                end
            end
            if (h2m_cmd_valid) begin
                open_expect[h2m_cmd_tag] = 1'b1;
            end
            if (h2m_open != open_expect) begin
                open_mismatch++;
                if (open_mismatch < 5) begin
                    $error("h2m: open writes %h, expected %h", h2m_open, open_expect);
                end
            end
        end
    end

    // Errors and the watchdog
    always @(posedge clk) begin
        if (!rst) begin
            if (h2m_err_valid) begin
                err_seen[h2m_err_tag]++;
            end
        end
        if (cycle > WATCHDOG) begin
            $fatal(1, "h2m: watchdog expired");
        end
    end

    task automatic wait_drained(input string what);
        longint start;
        start = cycle;
        while (exp_pkt_id.size() != 0 || !h2m_idle || drive_queue.size() != 0) begin
            @(posedge clk);
            if (cycle - start > 500000) begin
                $display("h2m: tready %0d passed %0d cycle %0d", m_axis_h2m_tready, passed, cycle);
                $display("h2m: req %0d ar %0d pkt %0d rd %0d drive %0d idle %0d walk %0d reqv %0d wait %0d plan %0d info %0d fill %0d open %0d tvalid %0d",
                         exp_req_id.size(), exp_ar_addr.size(), exp_pkt_id.size(), rd_addr.size(),
                         drive_queue.size(), h2m_idle, dut.walk_valid_reg, dut.req_valid_reg,
                         dut.req_wait_reg, dut.plan_valid_reg, dut.info_valid, dut.fill_reg,
                         dut.pkt_open_reg, m_axis_h2m_tvalid);
                $fatal(1, "h2m: %s did not drain, %0d packets left", what, exp_pkt_id.size());
            end
        end
        repeat (20) @(posedge clk);
        check(h2m_idle && !m_axis_h2m_tvalid && rd_addr.size() == 0, {what, ": idle at the end"});
    endtask

    task automatic check_errors(input string what);
        int bad;
        bad = 0;
        for (int id = batch_first; id < next_id; id++) begin
            if (err_seen[cmd_tag[id]] != err_expected[cmd_tag[id]]) begin
                bad++;
            end
        end
        check(bad == 0, $sformatf("%s: %0d tags with a wrong error count", what, bad));
        check(open_mismatch == 0, $sformatf("%s: %0d open-write mismatches", what, open_mismatch));
    endtask

    task automatic run_batch(input string what, input int count, input int big_pct);
        int beats;
        make_batch(count, big_pct);
        beats = 0;
        for (int id = batch_first; id < next_id; id++) begin
            beats += int'(cmd_len[id]) / 32;
        end
        $display("h2m: %s, %0d Writes, %0d beats", what, count, beats);
        wait_drained(what);
        check_errors(what);
    endtask

    initial begin
        finished = 0;
        h2m_cmd_valid = 0;
        h2m_res_rsp_valid = 0;
        data_r_valid = 0;
        passed = 0;
        failed = 0;
        rst = 1;
        ctl_stop = 0;
        ctl_clear = 0;
        for (int t = 0; t < `RNV_NUM_TAGS; t++) begin
            tag_cmd[t] = 0;
            err_expected[t] = 0;
            err_seen[t] = 0;
        end
        repeat (5) @(posedge clk);
        rst <= 0;
        @(posedge clk);

        // Random Writes with errors and backpressure
        run_batch("mixed lengths and offsets", 60, 50);

        // Slow media buffer, fast host
        t_ready_pct = 30;
        latency_max = 5;
        run_batch("slow stream", 20, 70);

        // Fast media buffer, slow host
        t_ready_pct = 100;
        r_valid_pct = 40;
        ar_ready_pct = 30;
        latency_max = 120;
        run_batch("slow host", 20, 70);

        // Full rate, no errors
        t_ready_pct = 100;
        r_valid_pct = 100;
        ar_ready_pct = 100;
        req_ready_pct = 100;
        latency_max = 60;
        err_pct = 0;
        begin
            longint start;
            longint beats;
            start = cycle;
            make_batch(16, 100);
            beats = 0;
            for (int id = batch_first; id < next_id; id++) begin
                beats += (int'(cmd_len[id]) / 32);
            end
            wait_drained("full rate");
            $display("h2m: full rate, %0d beats in %0d cycles", beats, cycle - start);
            check(beats * 100 / (cycle - start) >= 80, "full rate below 80 percent");
            check_errors("full rate");
        end

        // Controller reset in mid-transfer
        t_ready_pct = 85;
        r_valid_pct = 85;
        ar_ready_pct = 80;
        req_ready_pct = 75;
        err_pct = 6;
        latency_max = 40;
        for (int round = 0; round < 6; round++) begin
            $display("h2m: controller reset, round %0d", round);
            // Starve the address channel on odd rounds, so that the open packet outruns its reads
            ar_ready_pct = (round % 2 == 1) ? 1 : 80;
            latency_max = (round % 2 == 1) ? 4 : 40;
            make_batch(8, 100);
            repeat ($urandom_range(20, 1500)) @(posedge clk);
            // On odd rounds stop just when the open packet has no read outstanding
            if (round % 2 == 1) begin
                for (int wait_cycle = 0; wait_cycle < 20000; wait_cycle++) begin
                    if (dut.pkt_open_reg && !dut.info_valid) begin
                        $display("h2m: stopping with the open packet waiting for its read");
                        break;
                    end
                    @(posedge clk);
                end
            end
            ctl_stop <= 1;
            stop_mode = 1;
            begin
                longint start;
                start = cycle;
                @(posedge clk);
                while (!h2m_idle) begin
                    @(posedge clk);
                    if (cycle - start > 20000) begin
                        $fatal(1, "h2m: not idle after stop");
                    end
                end
            end
            repeat (30) @(posedge clk);
            check(h2m_idle && !m_axis_h2m_tvalid && rd_addr.size() == 0 && beat_in_pkt == 0,
                  "stop: packet finished and reads drained");
            ctl_clear <= 1;
            @(posedge clk);
            ctl_clear <= 0;
            flush_model();
            batch_first = next_id;
            @(posedge clk);
            check(h2m_open == '0, "clear: no open Writes");
            ctl_stop <= 0;
            stop_mode = 0;
            ar_ready_pct = 80;
            latency_max = 40;
            run_batch("after controller reset", 6, 50);
        end

        // Reset input in mid-transfer, then a Write in the first cycle after it
        for (int round = 0; round < 3; round++) begin
            $display("h2m: reset input, round %0d", round);
            make_batch(8, 100);
            repeat ($urandom_range(20, 1500)) @(posedge clk);
            rst <= 1;
            repeat (3) @(posedge clk);
            flush_model();
            make_batch(6, 50);
            manual_drive = 1;
            h2m_cmd_valid <= 1'b1;
            h2m_cmd_tag   <= cmd_tag[drive_queue[0]];
            h2m_cmd_len   <= cmd_len[drive_queue[0]];
            rst <= 0;
            @(posedge clk);
            check(!h2m_cmd_ready, "reset: no Write taken in the first cycle");
            manual_drive = 0;
            wait_drained("after reset input");
            check_errors("after reset input");
        end

        $display("h2m: %0d packets finished during stops, %0d with filler", stop_packets,
                 stop_filled);
        check(stop_filled != 0, "no stop exercised filler");
        $display("h2m: %0d passed, %0d failed", passed, failed);
        finished = 1;
    end

endmodule
