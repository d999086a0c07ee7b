// Host-to-media data mover bench
`include "rnv_defs.vh"

module dma_h2m_bench (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

    localparam MAX_CMDS = 1024;
    localparam MAX_PAGES = 34;
    localparam MAX_CHUNKS = `RNV_MAX_CHUNKS;
    localparam WATCHDOG = 8000000;
    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam CREDITS = `RNV_H2M_CREDITS;

    // Device under test
    logic                        rst;
    logic                        ctl_clear;
    logic                        ctl_stop;
    logic                        h2m_cmd_valid;
    logic [    `RNV_TAG_W-1:0]   h2m_cmd_tag;
    logic                        h2m_credit;
    logic                        m2h_held_valid;
    logic [    `RNV_TAG_W-1:0]   m2h_held_tag;
    logic                        h2m_res_req_valid;
    logic                        h2m_res_req_ready;
    logic [    `RNV_TAG_W-1:0]   h2m_res_req_tag;
    logic [  `RNV_CHUNK_W-1:0]   h2m_res_req_chunk;
    logic                        h2m_res_rsp_valid;
    logic                        h2m_res_rsp_err;
    logic                        h2m_res_rsp_last;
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
        .h2m_cmd_tag      (h2m_cmd_tag),
        .h2m_credit       (h2m_credit),
        .m2h_held_valid   (m2h_held_valid),
        .m2h_held_tag     (m2h_held_tag),
        .h2m_res_req_valid(h2m_res_req_valid),
        .h2m_res_req_ready(h2m_res_req_ready),
        .h2m_res_req_tag  (h2m_res_req_tag),
        .h2m_res_req_chunk(h2m_res_req_chunk),
        .h2m_res_rsp_valid(h2m_res_rsp_valid),
        .h2m_res_rsp_err  (h2m_res_rsp_err),
        .h2m_res_rsp_last (h2m_res_rsp_last),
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
    int latency_min = 1;
    int rsp_delay_max = 8;
    int pulse_pct = 60;
    int held_pct = 0;
    int rsp_err_pct = 0;
    int credit_pct = 10;
    int credit_cap = CREDITS;
    int drought_rate = 0;
    int drought_max = 0;
    int unit_pct = 70;
    int split_pct = 0;
    logic credit_hold = 0;
    int ar_hold = 0;

    // Command model
    logic [    `RNV_TAG_W-1:0] cmd_tag      [MAX_CMDS];
    logic [    `RNV_LEN_W-1:0] cmd_len      [MAX_CMDS];
    logic [              11:0] cmd_off      [MAX_CMDS];
    int                        cmd_uoff     [MAX_CMDS];
    logic [              51:0] cmd_page     [MAX_CMDS][MAX_PAGES];
    int                        cmd_err_chunk[MAX_CMDS];
    logic                      cmd_pulsed   [MAX_CMDS];
    logic                      cmd_done     [MAX_CMDS];
    logic                      chunk_err    [MAX_CMDS][MAX_CHUNKS];
    int                        reads_issued [MAX_CMDS][MAX_CHUNKS];
    int                        tag_cmd      [NUM_TAGS];
    int                        err_expected [NUM_TAGS];
    int                        err_seen     [NUM_TAGS];
    int                        next_id = 0;
    int                        batch_first = 0;

    // Walker model: pending Writes, the Write being walked and the round-robin pointer
    logic [          NUM_TAGS-1:0] model_pend;
    logic                      model_busy = 0;
    int                        model_id = 0;
    int                        model_chunk = 0;
    logic [    `RNV_TAG_W-1:0] model_last;
    logic                      rsp_end_driven = 0;

    int                        drive_queue  [$];
    int                        exp_ar_id    [$];
    int                        exp_ar_chunk [$];
    logic [   `RNV_ADDR_W-1:0] exp_ar_addr  [$];
    logic [`RNV_AXI_LEN_W-1:0] exp_ar_len   [$];
    logic                      exp_ar_first [$];
    int                        exp_pkt_id   [$];
    int                        exp_pkt_chunk[$];
    logic                      exp_pkt_fill [$];
    logic                      exp_pkt_last [$];

    // Read responder state
    logic [   `RNV_ADDR_W-1:0] rd_addr      [$];
    logic [`RNV_AXI_LEN_W-1:0] rd_len       [$];
    int                        rd_err_beat  [$];
    longint                    rd_start     [$];
    int                        rd_beat = 0;

    // Media buffer state: credits granted and not yet used by a first beat
    int                        ftl_out = 0;
    logic                      ftl_first = 1;
    int                        low_run = 0;
    int                        drought_left = 0;
    logic                      manual_credit = 0;

    longint                    cycle = 0;
    logic                      stop_mode = 0;
    logic                      manual_drive = 0;
    int                        stop_packets = 0;
    int                        stop_filled = 0;
    int                        open_mismatch = 0;
    int                        beat_in_pkt = 0;
    int                        packets_sent = 0;
    logic                      rsp_pending = 0;
    int                        rsp_wait = 0;
    int                        rsp_id = 0;
    int                        rsp_chunk = 0;

    // Corner cases reached
    int                        starts = 0;
    int                        starts_reordered = 0;
    int                        starts_held = 0;
    int                        fill_packets = 0;
    int                        short_packets = 0;
    int                        max_chunk_seen = 0;
    int                        r_stall = 0;
    int                        r_stall_max = 0;
    int                        droughts = 0;
    int                        credit_waits = 0;
    int                        pulses_seen = 0;
    int                        stop_requests = 0;
    int                        withdrawn_firsts = 0;
    int                        reads_peak = 0;
    logic                      req_before = 0;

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

    // Lowest pending tag above the last start, else the lowest pending tag
    function automatic int round_robin(input logic [NUM_TAGS-1:0] pend,
                                       input logic [`RNV_TAG_W-1:0] last);
        for (int t = int'(last) + 1; t < NUM_TAGS; t++) begin
            if (pend[t]) begin
                return t;
            end
        end
        for (int t = 0; t < NUM_TAGS; t++) begin
            if (pend[t]) begin
                return t;
            end
        end
        return -1;
    endfunction

    // Chunks of a command on 4 KiB units, from its offset in the first unit
    function automatic int chunk_count(input int id);
        return ((cmd_uoff[id] + int'(cmd_len[id]) - 1) >> 12) + 1;
    endfunction

    // Chunk resolution as the PRP walker defines it, with an injected failure
    task automatic resolve(input int id, input int chunk, output logic err, output logic last,
                           output logic [63:0] addr0, output int len0,
                           output logic [63:0] addr1, output int len1);
        int first_byte;
        int end_byte;
        int page;
        int offset;
        first_byte = (chunk == 0) ? 0 : chunk * 4096 - cmd_uoff[id];
        end_byte = (chunk + 1) * 4096 - cmd_uoff[id];
        if (end_byte > int'(cmd_len[id])) begin
            end_byte = int'(cmd_len[id]);
        end
        err = (first_byte >= int'(cmd_len[id])) || (chunk == cmd_err_chunk[id]);
        last = !err && (end_byte == int'(cmd_len[id]));
        addr0 = '0;
        addr1 = '0;
        len0 = 0;
        len1 = 0;
        if (!err) begin
            page = (int'(cmd_off[id]) + first_byte) >> 12;
            offset = (int'(cmd_off[id]) + first_byte) & 4095;
            len0 = (end_byte - first_byte < 4096 - offset) ? end_byte - first_byte : 4096 - offset;
            len1 = end_byte - first_byte - len0;
            addr0 = {cmd_page[id][page], 12'(offset)};
            if (len1 != 0) begin
                addr1 = {cmd_page[id][page+1], 12'h000};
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

    // Build a batch of Writes in the order they will be pulsed
    task automatic make_batch(input int count, input int big_pct);
        int base;
        int step;
        base = $urandom_range(0, 127);
        step = ($urandom_range(0, 1) == 0) ? 37 : 91;
        batch_first = next_id;
        for (int i = 0; i < count; i++) begin
            int id;
            int blocks;
            int pages;
            id = next_id++;
            cmd_tag[id] = 7'((base + i * step) % 128);
            if ($urandom_range(0, 99) < big_pct) begin
                blocks = ($urandom_range(0, 9) == 0) ? 256 : $urandom_range(8, 256);
            end else begin
                blocks = $urandom_range(1, 8);
            end
            cmd_len[id] = 18'(blocks * 512);
            // A unit offset comes from 512-byte LBAs that start inside a 4 KiB unit
            cmd_uoff[id] = ($urandom_range(0, 99) < unit_pct) ? $urandom_range(1, 7) * 512 : 0;
            case ($urandom_range(0, 4))
                0: cmd_off[id] = 12'h000;
                1: cmd_off[id] = 12'hFFC;
                2: cmd_off[id] = 12'($urandom_range(0, 127) * 32);
                default: cmd_off[id] = 12'($urandom_range(0, 1023) * 4);
            endcase
            // Some rounds need chunks of two reads
            if ($urandom_range(0, 99) < split_pct) begin
                cmd_off[id] = 12'($urandom_range(1, 1023) * 4);
                cmd_uoff[id] = 0;
            end
            pages = (int'(cmd_off[id]) + int'(cmd_len[id]) + 4095) / 4096;
            for (int p = 0; p < MAX_PAGES; p++) begin
                if (p > 0 && $urandom_range(0, 3) == 0) begin
                    cmd_page[id][p] = cmd_page[id][p-1] + 1'b1;
                end else begin
                    cmd_page[id][p] = {$urandom, $urandom} >> 12;
                end
            end
            cmd_err_chunk[id] = -1;
            if ($urandom_range(0, 99) < rsp_err_pct) begin
                cmd_err_chunk[id] = $urandom_range(0, chunk_count(id) - 1);
            end
            cmd_pulsed[id] = 0;
            cmd_done[id] = 0;
            for (int c = 0; c < MAX_CHUNKS; c++) begin
                chunk_err[id][c] = 0;
                reads_issued[id][c] = 0;
            end
            tag_cmd[cmd_tag[id]] = id;
            err_expected[cmd_tag[id]] = 0;
            err_seen[cmd_tag[id]] = 0;
            drive_queue.push_back(id);
            if (pages > MAX_PAGES || chunk_count(id) > MAX_CHUNKS) begin
                $fatal(1, "h2m: bench page table too small");
            end
        end
    endtask

    function automatic int batch_chunks();
        int total;
        total = 0;
        for (int id = batch_first; id < next_id; id++) begin
            total += chunk_count(id);
        end
        return total;
    endfunction

    task automatic flush_model();
        drive_queue.delete();
        exp_ar_id.delete();
        exp_ar_chunk.delete();
        exp_ar_addr.delete();
        exp_ar_len.delete();
        exp_ar_first.delete();
        exp_pkt_id.delete();
        exp_pkt_chunk.delete();
        exp_pkt_fill.delete();
        exp_pkt_last.delete();
        rd_addr.delete();
        rd_len.delete();
        rd_err_beat.delete();
        rd_start.delete();
        rd_beat = 0;
        beat_in_pkt = 0;
        rsp_pending = 0;
        model_pend = '0;
        model_busy = 0;
        model_last = '1;
        rsp_end_driven = 0;
    endtask

    // Pulse Writes as the PRP walker does when the FTL accepts them
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (manual_drive) begin
            // The test itself drives the pulse
        end else if (rst || ctl_clear) begin
            h2m_cmd_valid <= 1'b0;
        end else begin
            h2m_cmd_valid <= 1'b0;
            if (drive_queue.size() != 0 && $urandom_range(0, 99) < pulse_pct) begin
                h2m_cmd_valid <= 1'b1;
                h2m_cmd_tag   <= cmd_tag[drive_queue[0]];
                void'(drive_queue.pop_front());
            end
        end
    end

    // Name a pending Write as held by M2H now and then
    int held_left = 0;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            m2h_held_valid <= 1'b0;
            held_left = 0;
        end else if (held_left != 0) begin
            held_left--;
            if (held_left == 0) begin
                m2h_held_valid <= 1'b0;
            end
        end else if ($urandom_range(0, 99) < held_pct) begin
            int choice;
            int seen;
            choice = -1;
            seen = 0;
            // Pick a pending tag uniformly, or any tag when none is pending
            for (int t = 0; t < NUM_TAGS; t++) begin
                if (model_pend[t]) begin
                    seen++;
                    if ($urandom_range(1, seen) == 1) begin
                        choice = t;
                    end
                end
            end
            if (choice < 0) begin
                choice = $urandom_range(0, 127);
            end
            m2h_held_valid <= 1'b1;
            m2h_held_tag   <= 7'(choice);
            held_left = $urandom_range(1, 30);
        end
    end

    // Walker model, and the chunk resolutions the PRP walker answers
    always @(posedge clk) begin
        h2m_res_rsp_valid <= 1'b0;
        if (rst || ctl_clear) begin
            h2m_res_req_ready <= 1'b0;
            rsp_pending = 0;
            model_pend = '0;
            model_busy = 0;
            model_last = '1;
            rsp_end_driven = 0;
            req_before = 0;
        end else begin
            // Start the next Write in the cycle after the last chunk resolved
            if (!model_busy && model_pend != '0 && !ctl_stop) begin
                int pick;
                int fair;
                fair = round_robin(model_pend, model_last);
                pick = (m2h_held_valid && model_pend[m2h_held_tag]) ? int'(m2h_held_tag) : fair;
                starts++;
                starts_held += (pick != fair);
                // A start that is not the oldest pending Write
                for (int id = batch_first; id < next_id; id++) begin
                    if (cmd_pulsed[id] && model_pend[cmd_tag[id]]) begin
                        starts_reordered += (id != tag_cmd[pick]);
                        break;
                    end
                end
                model_busy = 1;
                model_id = tag_cmd[pick];
                model_chunk = 0;
                model_last = 7'(pick);
                model_pend[pick] = 1'b0;
            end
            if (h2m_res_rsp_valid && rsp_end_driven) begin
                model_busy = 0;
                rsp_end_driven = 0;
            end
            if (h2m_cmd_valid) begin
                pulses_seen++;
                model_pend[h2m_cmd_tag] = 1'b1;
                cmd_pulsed[tag_cmd[h2m_cmd_tag]] = 1'b1;
            end

            if (ctl_stop && h2m_res_req_valid && !req_before) begin
                stop_requests++;
            end
            req_before = h2m_res_req_valid && !h2m_res_req_ready;

            h2m_res_req_ready <= !rsp_pending && $urandom_range(0, 99) < req_ready_pct;
            if (h2m_res_req_valid && h2m_res_req_ready) begin
                check(model_busy && h2m_res_req_tag == cmd_tag[model_id] &&
                      h2m_res_req_chunk == 6'(model_chunk),
                      $sformatf("request tag %0d chunk %0d, expected %0d %0d (walking %0d)",
                                h2m_res_req_tag, h2m_res_req_chunk, cmd_tag[model_id],
                                model_chunk, model_busy));
                rsp_id = model_id;
                rsp_chunk = model_chunk;
                rsp_pending = 1;
                rsp_wait = $urandom_range(0, rsp_delay_max);
                h2m_res_req_ready <= 1'b0;
            end else if (rsp_pending) begin
                if (rsp_wait == 0) begin
                    logic err;
                    logic last;
                    logic [63:0] addr0;
                    logic [63:0] addr1;
                    int len0;
                    int len1;
                    resolve(rsp_id, rsp_chunk, err, last, addr0, len0, addr1, len1);
                    h2m_res_rsp_valid <= 1'b1;
                    h2m_res_rsp_err   <= err;
                    h2m_res_rsp_last  <= last;
                    h2m_res_rsp_addr0 <= err ? 64'hDEAD_0000_0000_0000 : addr0;
                    h2m_res_rsp_len0  <= 13'(len0);
                    h2m_res_rsp_addr1 <= addr1;
                    h2m_res_rsp_len1  <= 13'(len1);
                    if (!err) begin
                        exp_ar_id.push_back(rsp_id);
                        exp_ar_chunk.push_back(rsp_chunk);
                        exp_ar_addr.push_back({addr0[63:5], 5'd0});
                        exp_ar_len.push_back(8'((int'(addr0[4:0]) + len0 - 1) / 32));
                        exp_ar_first.push_back(1'b1);
                        if (len1 != 0) begin
                            exp_ar_id.push_back(rsp_id);
                            exp_ar_chunk.push_back(rsp_chunk);
                            exp_ar_addr.push_back(addr1);
                            exp_ar_len.push_back(8'((len1 - 1) / 32));
                            exp_ar_first.push_back(1'b0);
                        end
                    end else begin
                        err_expected[cmd_tag[rsp_id]]++;
                    end
                    exp_pkt_id.push_back(rsp_id);
                    exp_pkt_chunk.push_back(rsp_chunk);
                    exp_pkt_fill.push_back(err);
                    exp_pkt_last.push_back(err || last);
                    model_chunk++;
                    rsp_end_driven = err || last;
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
                    reads_issued[exp_ar_id[0]][exp_ar_chunk[0]]++;
                    void'(exp_ar_id.pop_front());
                    void'(exp_ar_chunk.pop_front());
                    void'(exp_ar_addr.pop_front());
                    void'(exp_ar_len.pop_front());
                    void'(exp_ar_first.pop_front());
                    rd_addr.push_back(data_ar_addr);
                    rd_len.push_back(data_ar_len);
                    rd_err_beat.push_back(err_beat);
                    rd_start.push_back(cycle + $urandom_range(latency_min, latency_max));
                    if (rd_addr.size() > reads_peak) begin
                        reads_peak = rd_addr.size();
                    end
                end
            end

            // Take the next read, or hold back a first (1) or second (2) read when a test
            // asks for it
            data_ar_ready <= $urandom_range(0, 99) < ar_ready_pct;
            if (ar_hold != 0 && exp_ar_first.size() != 0 && exp_ar_first[0] == (ar_hold == 1)) begin
                data_ar_ready <= 1'b0;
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

            // Longest refusal of a read beat: the shared read channel stops meanwhile. A
            // filler chunk for a failed resolution holds later reads back, so it is left out.
            if (data_r_valid && !data_r_ready) begin
                r_stall++;
                if (r_stall > r_stall_max && !stop_mode &&
                    !(exp_pkt_fill.size() != 0 && exp_pkt_fill[0])) begin
                    r_stall_max = r_stall;
                end
            end else begin
                r_stall = 0;
            end
        end
    end

    // Media buffer: grant credits, never more than 32 outstanding, and take every beat with
    // tready low for at most 16 cycles at a time. Only rst clears the credits.
    always @(posedge clk) begin
        if (rst) begin
            m_axis_h2m_tready <= 1'b0;
            if (!manual_credit) begin
                h2m_credit <= 1'b0;
            end
            ftl_out = 0;
            ftl_first = 1;
            low_run = 0;
            drought_left = 0;
        end else begin
            logic want;
            logic grant;

            // A packet uses a credit with its first beat
            if (m_axis_h2m_tvalid && m_axis_h2m_tready && !ctl_clear) begin
                if (ftl_first) begin
                    check(ftl_out > 0, "packet without a credit");
                    ftl_out--;
                end
                ftl_first = m_axis_h2m_tlast;
            end

            grant = 0;
            if (drought_left != 0) begin
                drought_left--;
            end else if (drought_rate != 0 && $urandom_range(0, 9999) < drought_rate) begin
                drought_left = $urandom_range(drought_max / 4, drought_max);
                droughts++;
            end else if (ftl_out < credit_cap && $urandom_range(0, 99) < credit_pct) begin
                grant = 1;
            end
            if (!manual_credit) begin
                h2m_credit <= grant && !credit_hold;
                ftl_out += (grant && !credit_hold);
            end

            want = $urandom_range(0, 99) < t_ready_pct;
            if (!want && low_run >= 16) begin
                want = 1;
            end
            low_run = want ? 0 : low_run + 1;
            m_axis_h2m_tready <= want;
        end
    end

    // Media buffer: check every beat against host memory and the chunk rule. Bytes of a
    // read never issued are zero, and such a chunk is flagged.
    always @(posedge clk) begin
        if (!rst && !ctl_clear && m_axis_h2m_tvalid && m_axis_h2m_tready) begin
            if (exp_pkt_id.size() == 0) begin
                check(0, "stream beat with no packet expected");
            end else begin
                int id;
                int chunk;
                int beats;
                int reads;
                logic fill;
                logic err;
                logic last;
                logic whole;
                logic [63:0] addr0;
                logic [63:0] addr1;
                int len0;
                int len1;
                logic [255:0] expect_data;
                id = exp_pkt_id[0];
                chunk = exp_pkt_chunk[0];
                fill = exp_pkt_fill[0];
                resolve(id, chunk, err, last, addr0, len0, addr1, len1);
                beats = fill ? 128 : (len0 + len1) / 32;
                reads = reads_issued[id][chunk];
                whole = !fill && (reads == ((len1 != 0) ? 2 : 1));
                for (int lane = 0; lane < 32; lane++) begin
                    int k;
                    k = beat_in_pkt * 32 + lane;
                    expect_data[lane*8+:8] = fill ? 8'h00 :
                                             (k < len0) ? ((reads >= 1) ? host_byte(addr0 + k) : 8'h00) :
                                             ((reads >= 2) ? host_byte(addr1 + (k - len0)) : 8'h00);
                end
                if (beat_in_pkt == 0) begin
                    check(fill || reads != 0,
                          $sformatf("packet of tag %0d chunk %0d, whose reads never started",
                                    cmd_tag[id], chunk));
                end
                if (m_axis_h2m_tid != cmd_tag[id] || m_axis_h2m_tuser[5:0] != 6'(chunk)) begin
                    check(0, $sformatf("beat of tag %0d chunk %0d, expected %0d %0d",
                                       m_axis_h2m_tid, m_axis_h2m_tuser[5:0], cmd_tag[id],
                                       chunk));
                end
                if (m_axis_h2m_tlast != (beat_in_pkt == beats - 1)) begin
                    check(0, $sformatf("tlast %0d at beat %0d of %0d", m_axis_h2m_tlast,
                                       beat_in_pkt, beats));
                end
                if (m_axis_h2m_tdata != expect_data) begin
                    check(0, $sformatf("data of tag %0d chunk %0d beat %0d (%0d reads issued)",
                                       cmd_tag[id], chunk, beat_in_pkt, reads));
                end
                if (m_axis_h2m_tlast) begin
                    check(m_axis_h2m_tuser[6] == (fill || !whole || chunk_err[id][chunk]),
                          $sformatf("error flag %0d of tag %0d chunk %0d", m_axis_h2m_tuser[6],
                                    cmd_tag[id], chunk));
                    if (stop_mode) begin
                        stop_packets++;
                        stop_filled += !whole && !fill;
                    end
                    fill_packets += fill;
                    short_packets += (beats < 128);
                    if (chunk > max_chunk_seen) begin
                        max_chunk_seen = chunk;
                    end
                    if (exp_pkt_last[0]) begin
                        cmd_done[id] = 1'b1;
                    end
                    packets_sent++;
                    beat_in_pkt = 0;
                    void'(exp_pkt_id.pop_front());
                    void'(exp_pkt_chunk.pop_front());
                    void'(exp_pkt_fill.pop_front());
                    void'(exp_pkt_last.pop_front());
                end else begin
                    beat_in_pkt++;
                end
            end
        end
    end

    // Open Writes, sampled after every update of the cycle
    always @(negedge clk) begin
        if (!rst && !finished) begin
            logic [NUM_TAGS-1:0] open_expect;
            open_expect = '0;
            for (int id = batch_first; id < next_id; id++) begin
                if (cmd_pulsed[id] && !cmd_done[id]) begin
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

    // Errors, waits for credits and the watchdog
    always @(posedge clk) begin
        if (!rst) begin
            if (h2m_err_valid) begin
                err_seen[h2m_err_tag]++;
            end
            if (dut.plan_valid_reg && !dut.ar_phase_reg && dut.credit_reg == '0 && !ctl_stop) begin
                credit_waits++;
            end
        end
        if (cycle > WATCHDOG) begin
            $fatal(1, "h2m: watchdog expired");
        end
    end

    task automatic wait_drained(input string what);
        longint start;
        start = cycle;
        while (exp_pkt_id.size() != 0 || !h2m_idle || drive_queue.size() != 0 ||
               model_busy || model_pend != '0 || h2m_cmd_valid) begin
            @(posedge clk);
            if (cycle - start > 1000000) begin
                $display("h2m: ar %0d pkt %0d rd %0d drive %0d idle %0d busy %0d pend %h",
                         exp_ar_addr.size(), exp_pkt_id.size(), rd_addr.size(),
                         drive_queue.size(), h2m_idle, model_busy, model_pend);
                $fatal(1, "h2m: %s did not drain, %0d packets left", what, exp_pkt_id.size());
            end
        end
        repeat (20) @(posedge clk);
        check(h2m_idle && !m_axis_h2m_tvalid && rd_addr.size() == 0, {what, ": idle at the end"});
    endtask

    task automatic check_errors(input string what);
        int bad;
        int open;
        bad = 0;
        open = 0;
        for (int id = batch_first; id < next_id; id++) begin
            if (err_seen[cmd_tag[id]] != err_expected[cmd_tag[id]]) begin
                bad++;
            end
            open += !cmd_done[id];
        end
        check(bad == 0, $sformatf("%s: %0d tags with a wrong error count", what, bad));
        check(open == 0, $sformatf("%s: %0d Writes not finished", what, open));
        check(open_mismatch == 0, $sformatf("%s: %0d open-write mismatches", what, open_mismatch));
    endtask

    task automatic run_batch(input string what, input int count, input int big_pct);
        int beats;
        make_batch(count, big_pct);
        beats = 0;
        for (int id = batch_first; id < next_id; id++) begin
            beats += int'(cmd_len[id]) / 32;
        end
        $display("h2m: %s, %0d Writes, %0d chunks, %0d beats", what, count, batch_chunks(), beats);
        wait_drained(what);
        check_errors(what);
    endtask

    // Hold credits back and count the chunks the unit still sends: exactly the credits it
    // holds, while the batch has more chunks than that
    task automatic check_held_credits(input string what, input int held);
        int sent_before;
        int quiet;
        int expect_sent;
        expect_sent = (batch_chunks() < held) ? batch_chunks() : held;
        sent_before = packets_sent;
        quiet = 0;
        while (quiet < 1500) begin
            int sent;
            sent = packets_sent;
            @(posedge clk);
            quiet = (packets_sent == sent && !m_axis_h2m_tvalid) ? quiet + 1 : 0;
        end
        $display("h2m: %s: %0d packets on %0d held credits", what, packets_sent - sent_before,
                 held);
        check(packets_sent - sent_before == expect_sent,
              $sformatf("%s: %0d packets sent on %0d held credits", what,
                        packets_sent - sent_before, held));
        check(int'(dut.credit_reg) == held - expect_sent && ftl_out == held - expect_sent,
              $sformatf("%s: %0d credits left in the unit", what, dut.credit_reg));
    endtask

    // Full rate with a given host latency, 16 large Writes pulsed at once, a credit granted
    // whenever fewer than 32 are outstanding
    task automatic measure(input string what, input int lat_min, input int lat_max,
                           output longint beats, output longint cycles);
        longint start;
        t_ready_pct = 100;
        r_valid_pct = 100;
        ar_ready_pct = 100;
        req_ready_pct = 100;
        rsp_delay_max = 2;
        pulse_pct = 100;
        credit_pct = 100;
        latency_min = lat_min;
        latency_max = lat_max;
        err_pct = 0;
        reads_peak = 0;
        start = cycle;
        make_batch(16, 100);
        beats = 0;
        for (int id = batch_first; id < next_id; id++) begin
            beats += (int'(cmd_len[id]) / 32);
        end
        wait_drained(what);
        cycles = cycle - start - 20;
        $display("h2m: %s, host latency %0d to %0d: %0d beats in %0d cycles, %0d percent",
                 what, lat_min, lat_max, beats, cycles, beats * 100 / cycles);
        $display("h2m: at most %0d reads outstanding", reads_peak);
        check(reads_peak > 2, $sformatf("%s: no read-ahead across chunks", what));
        check_errors(what);
    endtask

    task automatic default_knobs();
        t_ready_pct = 85;
        r_valid_pct = 85;
        ar_ready_pct = 80;
        req_ready_pct = 75;
        rsp_delay_max = 8;
        err_pct = 6;
        latency_min = 1;
        latency_max = 40;
        pulse_pct = 60;
        held_pct = 0;
        rsp_err_pct = 0;
        credit_pct = 10;
        credit_cap = CREDITS;
        drought_rate = 0;
        drought_max = 0;
        unit_pct = 70;
        split_pct = 0;
    endtask

    // Controller reset in mid-transfer: credits stay, every started chunk is sent
    task automatic controller_reset(input int round);
        int kind;
        int held;
        kind = round % 3;
        $display("h2m: controller reset, round %0d", round);
        ar_ready_pct = 80;
        latency_max = (round % 2 == 1) ? 4 : 40;
        pulse_pct = 100;
        t_ready_pct = (round % 4 == 3) ? 20 : 85;
        credit_pct = 20;
        // Leave room for the credit granted in the first cycle after the clear
        credit_cap = (round % 2 == 1) ? CREDITS - 1 : $urandom_range(4, CREDITS - 2);
        split_pct = (kind == 2) ? 100 : 0;
        make_batch(12, 100);
        repeat ($urandom_range(20, 1500)) @(posedge clk);

        if (kind == 1) begin
            // Hold the read port and stop 0 to 3 cycles after a chunk's first read is offered
            ar_hold = 1;
            for (int wait_cycle = 0; wait_cycle < 50000; wait_cycle++) begin
                @(posedge clk);
                if (data_ar_valid && !data_ar_ready && exp_ar_first.size() != 0 &&
                    exp_ar_first[0]) begin
                    break;
                end
            end
            check(data_ar_valid && exp_ar_first[0], "stop: no first read offered");
            repeat ($urandom_range(0, 3)) @(posedge clk);
            $display("h2m: stopping with a first read offered and not taken");
            withdrawn_firsts++;
        end else if (kind == 2) begin
            // Stop with a chunk's first read taken and its second held back
            ar_hold = 2;
            for (int wait_cycle = 0; wait_cycle < 50000; wait_cycle++) begin
                @(posedge clk);
                if (data_ar_valid && !data_ar_ready && exp_ar_first.size() != 0 &&
                    !exp_ar_first[0]) begin
                    break;
                end
            end
            check(data_ar_valid && !exp_ar_first[0], "stop: no second read offered");
            repeat ($urandom_range(0, 3)) @(posedge clk);
            $display("h2m: stopping with a second read held back");
        end

        $display("h2m: stopping with %0d Writes pending, %0d credits at the FTL",
                 $countones(model_pend), ftl_out);
        ctl_stop <= 1;
        stop_mode = 1;
        @(posedge clk);
        ar_hold = 0;
        begin
            longint start;
            start = cycle;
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
        check(stop_requests == 0, "stop: a request raised during the stop");

        // Chunks left unsent are exactly those whose first read was never taken
        begin
            int started_left;
            started_left = 0;
            for (int i = 0; i < exp_pkt_id.size(); i++) begin
                started_left += (reads_issued[exp_pkt_id[i]][exp_pkt_chunk[i]] != 0);
            end
            check(started_left == 0,
                  $sformatf("stop: %0d started chunks left without a packet", started_left));
        end

        // Credits held by the unit match the FTL's count
        credit_hold = 1;
        repeat (3) @(posedge clk);
        held = ftl_out;
        check(int'(dut.credit_reg) == held,
              $sformatf("stop: unit holds %0d credits, the FTL counts %0d", dut.credit_reg,
                        held));

        // Clear, then a Write and a credit in the first cycle after it
        ctl_clear <= 1;
        @(posedge clk);
        ctl_clear <= 0;
        flush_model();
        batch_first = next_id;
        default_knobs();
        credit_pct = 20;
        make_batch(8, 100);
        manual_drive = 1;
        manual_credit = 1;
        h2m_cmd_valid <= 1'b1;
        h2m_cmd_tag <= cmd_tag[drive_queue[0]];
        void'(drive_queue.pop_front());
        if (ftl_out < CREDITS) begin
            h2m_credit <= 1'b1;
            ftl_out++;
            held++;
        end
        ctl_stop <= 0;
        stop_mode = 0;
        @(negedge clk);
        check(dut.open_reg == '0 && dut.pend_reg == '0, "clear: no open or pending Writes");
        @(posedge clk);
        h2m_cmd_valid <= 1'b0;
        h2m_credit <= 1'b0;
        @(negedge clk);
        manual_drive = 0;
        manual_credit = 0;
        check(int'(dut.credit_reg) == held,
              $sformatf("clear: %0d credits after the clear, %0d expected", dut.credit_reg,
                        held));
        check_held_credits("after controller reset", held);
        credit_hold = 0;
        wait_drained("after controller reset");
        check_errors("after controller reset");
    endtask

    initial begin
        finished = 0;
        h2m_cmd_valid = 0;
        h2m_credit = 0;
        h2m_res_rsp_valid = 0;
        data_r_valid = 0;
        m2h_held_valid = 0;
        m2h_held_tag = 0;
        passed = 0;
        failed = 0;
        rst = 1;
        ctl_stop = 0;
        ctl_clear = 0;
        model_pend = '0;
        model_last = '1;
        for (int t = 0; t < NUM_TAGS; t++) begin
            tag_cmd[t] = 0;
            err_expected[t] = 0;
            err_seen[t] = 0;
        end
        repeat (5) @(posedge clk);
        rst <= 0;
        @(posedge clk);

        // Random Writes with errors and backpressure
        run_batch("mixed lengths and offsets", 60, 50);

        // Writes pile up and start round robin by tag, out of pulse order
        t_ready_pct = 40;
        pulse_pct = 100;
        run_batch("many pending", 40, 30);

        // Writes named by a held done start first
        held_pct = 20;
        run_batch("held dones", 40, 30);
        default_knobs();

        // Resolutions that fail send a flagged chunk of filler on a credit and end the Write
        rsp_err_pct = 40;
        run_batch("failed resolutions", 30, 60);
        default_knobs();

        // Slow media buffer, fast host
        t_ready_pct = 30;
        latency_max = 5;
        credit_pct = 50;
        run_batch("slow stream", 20, 70);
        default_knobs();

        // Credits now and then withheld for a long time
        drought_rate = 20;
        drought_max = 3000;
        credit_pct = 30;
        run_batch("credit droughts", 20, 70);
        default_knobs();

        // Few credits: the unit waits for each one
        credit_pct = 1;
        latency_max = 8;
        run_batch("one credit at a time", 10, 50);
        default_knobs();

        // Chunks of two reads throughout, at 4 KiB units and sector offsets
        split_pct = 100;
        run_batch("two reads per chunk", 20, 80);
        default_knobs();

        // Fast media buffer, slow host
        t_ready_pct = 100;
        r_valid_pct = 40;
        ar_ready_pct = 30;
        latency_max = 120;
        credit_pct = 50;
        run_batch("slow host", 20, 70);
        default_knobs();

        // Full rate, no errors, at several host latencies
        begin
            longint beats;
            longint cycles;
            measure("full rate", 1, 4, beats, cycles);
            check(beats * 100 / cycles >= 90, "full rate below 90 percent at short latency");
            measure("full rate", 1, 60, beats, cycles);
            if ($test$plusargs("RATE_LAT60")) begin
                check(beats * 100 / cycles >= 80, "full rate below 80 percent at latency up to 60");
            end
            measure("full rate", 100, 200, beats, cycles);
        end
        default_knobs();

        // Controller reset in mid-transfer, with Writes still pending
        for (int round = 0; round < 9; round++) begin
            controller_reset(round);
        end

        // Reset input in mid-transfer, then a Write and a credit in the first cycle after it
        for (int round = 0; round < 3; round++) begin
            $display("h2m: reset input, round %0d", round);
            credit_pct = 20;
            make_batch(8, 100);
            repeat ($urandom_range(20, 1500)) @(posedge clk);
            rst <= 1;
            repeat (3) @(posedge clk);
            check(dut.credit_reg == '0, "reset: credits cleared");
            flush_model();
            make_batch(6, 100);
            manual_drive = 1;
            manual_credit = 1;
            credit_hold = 1;
            h2m_cmd_valid <= 1'b1;
            h2m_cmd_tag   <= cmd_tag[drive_queue[0]];
            void'(drive_queue.pop_front());
            h2m_credit <= 1'b1;
            rst <= 0;
            @(posedge clk);
            ftl_out = 1;
            h2m_cmd_valid <= 1'b0;
            h2m_credit <= 1'b0;
            @(negedge clk);
            manual_drive = 0;
            manual_credit = 0;
            check_held_credits("after reset input", 1);
            credit_hold = 0;
            wait_drained("after reset input");
            check_errors("after reset input");
        end

        $display("h2m: %0d starts, %0d out of pulse order, %0d for a held done", starts,
                 starts_reordered, starts_held);
        $display("h2m: %0d filler chunks for failed resolutions, %0d short chunks, highest chunk %0d",
                 fill_packets, short_packets, max_chunk_seen);
        $display("h2m: %0d credit droughts, %0d cycles a resolved chunk waited for a credit",
                 droughts, credit_waits);
        $display("h2m: %0d packets finished during stops, %0d with filler, %0d first reads withdrawn",
                 stop_packets, stop_filled, withdrawn_firsts);
        $display("h2m: longest refused read beat %0d cycles", r_stall_max);
        check(stop_filled != 0, "no stop exercised filler");
        check(starts_reordered != 0 && starts_held != 0 && fill_packets != 0 && droughts != 0 &&
              credit_waits != 0 && short_packets != 0 && max_chunk_seen == MAX_CHUNKS - 1,
              "a corner case was never reached");
        check(r_stall_max <= 20, "a read beat waited on the media buffer for over 20 cycles");
        $display("h2m: %0d passed, %0d failed after %0d cycles", passed, failed, cycle);
        finished = 1;
    end

endmodule
