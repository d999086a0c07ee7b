// Media-to-host data mover bench
`include "rnv_defs.vh"

module dma_m2h_bench (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

    localparam MAX_CMDS = 1024;
    localparam MAX_PAGES = 34;
    localparam WATCHDOG = 4000000;
    localparam NUM_TAGS = `RNV_NUM_TAGS;

    // Packet kinds
    localparam KIND_EXACT = 0;
    localparam KIND_EARLY = 1;
    localparam KIND_LATE = 2;
    localparam KIND_OUTSIDE = 3;
    localparam KIND_STRAY = 4;
    localparam KIND_WRITE = 5;

    // Device under test
    logic                        rst;
    logic                        ctl_clear;
    logic                        ctl_stop;
    logic                        s_axis_m2h_tvalid;
    logic                        s_axis_m2h_tready;
    logic [   `RNV_DATA_W-1:0]   s_axis_m2h_tdata;
    logic [    `RNV_TAG_W-1:0]   s_axis_m2h_tid;
    logic [  `RNV_CHUNK_W-1:0]   s_axis_m2h_tuser;
    logic                        s_axis_m2h_tlast;
    logic                        s_media_done_valid;
    logic                        s_media_done_ready;
    logic [    `RNV_TAG_W-1:0]   s_media_done_tag;
    logic [ `RNV_STATUS_W-1:0]   s_media_done_status;
    logic                        m2h_res_req_valid;
    logic                        m2h_res_req_ready;
    logic [    `RNV_TAG_W-1:0]   m2h_res_req_tag;
    logic [  `RNV_CHUNK_W-1:0]   m2h_res_req_chunk;
    logic                        m2h_res_rsp_valid;
    logic                        m2h_res_rsp_err;
    logic [   `RNV_ADDR_W-1:0]   m2h_res_rsp_addr0;
    logic [`RNV_SEG_LEN_W-1:0]   m2h_res_rsp_len0;
    logic [   `RNV_ADDR_W-1:0]   m2h_res_rsp_addr1;
    logic [`RNV_SEG_LEN_W-1:0]   m2h_res_rsp_len1;
    logic                        m2h_aw_valid;
    logic                        m2h_aw_ready;
    logic [   `RNV_ADDR_W-1:0]   m2h_aw_addr;
    logic [`RNV_AXI_LEN_W-1:0]   m2h_aw_len;
    logic [    `RNV_TAG_W-1:0]   m2h_aw_tag;
    logic                        m2h_w_valid;
    logic                        m2h_w_ready;
    logic [   `RNV_DATA_W-1:0]   m2h_w_data;
    logic [   `RNV_STRB_W-1:0]   m2h_w_strb;
    logic                        m2h_w_last;
    logic [ `RNV_WR_CNT_W-1:0]   wr_issue_count;
    logic [ `RNV_NUM_TAGS-1:0]   h2m_open;
    logic                        media_acc_valid;
    logic [    `RNV_TAG_W-1:0]   media_acc_tag;
    logic                        m2h_held_valid;
    logic [    `RNV_TAG_W-1:0]   m2h_held_tag;
    logic                        done_valid;
    logic                        done_ready;
    logic [    `RNV_TAG_W-1:0]   done_tag;
    logic [ `RNV_STATUS_W-1:0]   done_status;
    logic [ `RNV_WR_CNT_W-1:0]   done_fence;
    logic                        ftl_err_valid;
    logic [    `RNV_TAG_W-1:0]   ftl_err_tag;
    logic                        ftl_evt_valid;
    logic [    `RNV_TAG_W-1:0]   ftl_evt_tag;
    logic                        m2h_idle;

    rnv_dma_m2h dut (
        .clk                (clk),
        .rst                (rst),
        .ctl_clear          (ctl_clear),
        .ctl_stop           (ctl_stop),
        .s_axis_m2h_tvalid  (s_axis_m2h_tvalid),
        .s_axis_m2h_tready  (s_axis_m2h_tready),
        .s_axis_m2h_tdata   (s_axis_m2h_tdata),
        .s_axis_m2h_tid     (s_axis_m2h_tid),
        .s_axis_m2h_tuser   (s_axis_m2h_tuser),
        .s_axis_m2h_tlast   (s_axis_m2h_tlast),
        .s_media_done_valid (s_media_done_valid),
        .s_media_done_ready (s_media_done_ready),
        .s_media_done_tag   (s_media_done_tag),
        .s_media_done_status(s_media_done_status),
        .m2h_res_req_valid  (m2h_res_req_valid),
        .m2h_res_req_ready  (m2h_res_req_ready),
        .m2h_res_req_tag    (m2h_res_req_tag),
        .m2h_res_req_chunk  (m2h_res_req_chunk),
        .m2h_res_rsp_valid  (m2h_res_rsp_valid),
        .m2h_res_rsp_err    (m2h_res_rsp_err),
        .m2h_res_rsp_addr0  (m2h_res_rsp_addr0),
        .m2h_res_rsp_len0   (m2h_res_rsp_len0),
        .m2h_res_rsp_addr1  (m2h_res_rsp_addr1),
        .m2h_res_rsp_len1   (m2h_res_rsp_len1),
        .m2h_aw_valid       (m2h_aw_valid),
        .m2h_aw_ready       (m2h_aw_ready),
        .m2h_aw_addr        (m2h_aw_addr),
        .m2h_aw_len         (m2h_aw_len),
        .m2h_aw_tag         (m2h_aw_tag),
        .m2h_w_valid        (m2h_w_valid),
        .m2h_w_ready        (m2h_w_ready),
        .m2h_w_data         (m2h_w_data),
        .m2h_w_strb         (m2h_w_strb),
        .m2h_w_last         (m2h_w_last),
        .wr_issue_count     (wr_issue_count),
        .h2m_open           (h2m_open),
        .media_acc_valid    (media_acc_valid),
        .media_acc_tag      (media_acc_tag),
        .m2h_held_valid     (m2h_held_valid),
        .m2h_held_tag       (m2h_held_tag),
        .done_valid         (done_valid),
        .done_ready         (done_ready),
        .done_tag           (done_tag),
        .done_status        (done_status),
        .done_fence         (done_fence),
        .ftl_err_valid      (ftl_err_valid),
        .ftl_err_tag        (ftl_err_tag),
        .ftl_evt_valid      (ftl_evt_valid),
        .ftl_evt_tag        (ftl_evt_tag),
        .m2h_idle           (m2h_idle)
    );

    // Traffic knobs
    int t_valid_pct = 85;
    int aw_ready_pct = 80;
    int w_ready_pct = 85;
    int req_ready_pct = 75;
    int done_ready_pct = 80;
    int rsp_delay_max = 8;
    int bad_pct = 8;
    int phantom_pct = 5;
    int done_delay_max = 40;
    int short_tail_pct = 0;
    int gap_max = 0;
    int stray_pct = 0;
    int write_pkt_pct = 0;
    int mid_done_pct = 0;

    // Command model
    logic [    `RNV_TAG_W-1:0] cmd_tag      [MAX_CMDS];
    logic [    `RNV_LEN_W-1:0] cmd_len      [MAX_CMDS];
    logic [              11:0] cmd_off      [MAX_CMDS];
    int                        cmd_uoff     [MAX_CMDS];
    logic [              51:0] cmd_page     [MAX_CMDS][MAX_PAGES];
    logic                      cmd_write    [MAX_CMDS];
    logic                      cmd_accepted [MAX_CMDS];
    logic                      cmd_early_done [MAX_CMDS];
    int                        cmd_left     [MAX_CMDS];
    int                        tag_cmd      [NUM_TAGS];
    int                        err_expected [NUM_TAGS];
    int                        err_seen     [NUM_TAGS];
    int                        evt_expected [NUM_TAGS];
    int                        evt_seen     [NUM_TAGS];
    logic                      done_sent    [NUM_TAGS];
    logic                      done_out     [NUM_TAGS];
    longint                    aw_index     [NUM_TAGS][$];
    longint                    issue_abs = 0;
    longint unsigned           burst_lo     [$];
    longint unsigned           burst_hi     [$];
    longint unsigned           seg_lo       [2];
    longint unsigned           seg_hi       [2];
    int                        aw_second = 0;
    longint                    fence_abs;
    int                        next_id = 0;
    int                        batch_first = 0;

    // Tags at the FTL as the specification defines them
    logic [          NUM_TAGS-1:0] at_ftl;

    // Packets waiting to be sent; a stray packet has no command
    int                        pkt_id       [$];
    logic [    `RNV_TAG_W-1:0] pkt_tag      [$];
    int                        pkt_chunk    [$];
    int                        pkt_beats    [$];
    int                        pkt_kind     [$];
    int                        pkt_mid_done [$];
    logic [   `RNV_DATA_W-1:0] pkt_data     [$][$];
    int                        src_beat = 0;
    int                        src_gap = 0;
    logic                      port_open = 0;
    logic [    `RNV_TAG_W-1:0] port_tag = 0;

    // Commands waiting for their media accept pulse
    int                        acc_queue    [$];

    // Expected host memory after the writes
    logic [               7:0] exp_byte     [longint unsigned];
    logic [               7:0] host_mem     [longint unsigned];

    // Dones
    int                        done_queue_tag   [$];
    longint                    done_queue_time  [$];
    logic [`RNV_STATUS_W-1:0]  done_queue_status[$];
    logic                      done_queue_stray [$];
    int                        taken_tag        [$];
    logic [`RNV_STATUS_W-1:0]  taken_status     [$];
    longint                    open_until   [NUM_TAGS];

    // Write unit state
    logic [   `RNV_ADDR_W-1:0] wr_addr      [$];
    logic [`RNV_AXI_LEN_W-1:0] wr_len       [$];
    int                        wr_beat = 0;

    longint                    cycle = 0;
    logic                      stop_mode = 0;
    logic                      manual_drive = 0;
    logic                      manual_done = 0;
    logic                      rsp_pending = 0;
    int                        rsp_wait = 0;
    int                        rsp_tag = 0;
    int                        rsp_chunk = 0;
    int                        dones_forwarded = 0;
    longint                    w_beats = 0;

    // Corner cases reached
    int                        cover_stray_pkt = 0;
    int                        cover_stray_done = 0;
    int                        cover_write_pkt = 0;
    int                        cover_mid_done = 0;
    int                        cover_same_cycle = 0;
    int                        cover_held_shown = 0;
    int                        cover_evt_wait = 0;
    int                        cover_flush_pkt = 0;

    function automatic logic [7:0] old_byte(input logic [63:0] addr);
        logic [63:0] mixed;
        mixed = (addr ^ (addr >> 19)) * 64'hC2B2AE3D27D4EB4F;
        return mixed[63:56];
    endfunction

    // Chunks of a command on 4 KiB units, from its offset in the first unit
    function automatic int chunk_count(input int id);
        return (cmd_len[id] == '0) ? 0 : ((cmd_uoff[id] + int'(cmd_len[id]) - 1) >> 12) + 1;
    endfunction

    // Chunk resolution as the PRP walker defines it. A chunk that starts at or past the
    // end fails, so every chunk of a tag without data (a Flush) fails.
    task automatic resolve(input int id, input int chunk, output logic err,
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
        err = (first_byte >= int'(cmd_len[id])) || cmd_write[id];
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
            $error("m2h: %s", what);
        end
    endtask

    function automatic logic [255:0] random_beat();
        return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    endfunction

    // Queue one packet of a command and the bytes it must leave in host memory
    task automatic add_packet(input int id, input int chunk, input int kind);
        logic err;
        logic [63:0] addr0;
        logic [63:0] addr1;
        int len0;
        int len1;
        int beats;
        int sent;
        logic [255:0] beat_data[$];
        resolve(id, chunk, err, addr0, len0, addr1, len1);
        beats = (len0 + len1) / 32;
        case (kind)
            KIND_EARLY: begin
                sent = (beats > 1) ? $urandom_range(1, beats - 1) : 1;
                if ($urandom_range(0, 1) == 0) begin
                    sent = (beats > 2) ? $urandom_range(1, 2) : 1;
                end
            end
            KIND_LATE: sent = beats + $urandom_range(1, 6);
            KIND_OUTSIDE, KIND_WRITE: sent = $urandom_range(1, 20);
            default: sent = beats;
        endcase
        for (int b = 0; b < sent; b++) begin
            logic [255:0] value;
            value = random_beat();
            beat_data.push_back(value);
            if (!err && b < beats) begin
                for (int lane = 0; lane < 32; lane++) begin
                    int k;
                    logic [63:0] addr;
                    k = b * 32 + lane;
                    addr = (k < len0) ? addr0 + k : addr1 + (k - len0);
                    exp_byte[addr] = value[lane*8+:8];
                end
            end
        end
        pkt_id.push_back(id);
        pkt_tag.push_back(cmd_tag[id]);
        pkt_chunk.push_back(chunk);
        pkt_beats.push_back(sent);
        pkt_kind.push_back((kind == KIND_EARLY && sent == beats) ? KIND_EXACT : kind);
        pkt_mid_done.push_back(-1);
        pkt_data.push_back(beat_data);
        cmd_left[id]++;
    endtask

    // Queue a packet for a tag that is not at the FTL
    task automatic add_stray_packet(input int tag);
        logic [255:0] beat_data[$];
        int sent;
        sent = $urandom_range(1, 6);
        for (int b = 0; b < sent; b++) begin
            beat_data.push_back(random_beat());
        end
        pkt_id.push_back(-1);
        pkt_tag.push_back(7'(tag));
        pkt_chunk.push_back($urandom_range(0, 63));
        pkt_beats.push_back(sent);
        pkt_kind.push_back(KIND_STRAY);
        pkt_mid_done.push_back(-1);
        pkt_data.push_back(beat_data);
    endtask

    task automatic queue_done(input int tag, input longint when, input logic stray);
        done_queue_tag.push_back(tag);
        done_queue_time.push_back(when);
        done_queue_status.push_back(15'($urandom_range(0, 3) == 0 ? $urandom : 0));
        done_queue_stray.push_back(stray);
    endtask

    // A tag that no command of the batch uses
    function automatic int free_tag();
        int tag;
        do begin
            tag = $urandom_range(0, 127);
        end while (tag_cmd[tag] >= batch_first);
        return tag;
    endfunction

    task automatic clear_counts();
        for (int t = 0; t < NUM_TAGS; t++) begin
            err_expected[t] = 0;
            err_seen[t] = 0;
            evt_expected[t] = 0;
            evt_seen[t] = 0;
        end
    endtask

    // Build a batch of Reads (and a few Writes) with their packets in a shuffled order
    task automatic make_batch(input int count, input int big_pct, input int bad_rate);
        int base;
        int order_id[$];
        int order_chunk[$];
        base = $urandom_range(0, 127);
        batch_first = next_id;
        exp_byte.delete();
        host_mem.delete();
        clear_counts();
        for (int i = 0; i < count; i++) begin
            int id;
            int blocks;
            id = next_id++;
            cmd_tag[id] = 7'((base + i * 37) % 128);
            if ($urandom_range(0, 99) < big_pct) begin
                blocks = $urandom_range(8, 256);
            end else begin
                blocks = $urandom_range(1, 8);
            end
            cmd_len[id] = 18'(blocks * 512);
            // A unit offset comes from 512-byte LBAs that start inside a 4 KiB unit
            cmd_uoff[id] = ($urandom_range(0, 99) < 70) ? $urandom_range(1, 7) * 512 : 0;
            // Offsets below one beat leave a full chunk with a second segment of rot bytes,
            // which carries only the tail of the last stream beat
            if (short_tail_pct != 0 && $urandom_range(0, 99) < short_tail_pct) begin
                cmd_off[id] = 12'($urandom_range(1, 7) * 4);
            end else begin
                case ($urandom_range(0, 4))
                    0: cmd_off[id] = 12'h000;
                    1: cmd_off[id] = 12'hFFC;
                    2: cmd_off[id] = 12'($urandom_range(0, 127) * 32);
                    default: cmd_off[id] = 12'($urandom_range(0, 1023) * 4);
                endcase
            end
            for (int p = 0; p < MAX_PAGES; p++) begin
                if (p > 0 && $urandom_range(0, 3) == 0) begin
                    cmd_page[id][p] = cmd_page[id][p-1] + 1'b1;
                end else begin
                    cmd_page[id][p] = {$urandom, $urandom} >> 12;
                end
            end
            cmd_write[id] = ($urandom_range(0, 9) == 0);
            cmd_accepted[id] = 0;
            cmd_early_done[id] = 0;
            cmd_left[id] = 0;
            tag_cmd[cmd_tag[id]] = id;
            done_sent[cmd_tag[id]] = 0;
            done_out[cmd_tag[id]] = 0;
            aw_index[cmd_tag[id]].delete();
            acc_queue.push_back(id);
            // A Flush has no data, and the FTL sends it one packet anyway
            if (!cmd_write[id] && $urandom_range(0, 19) == 0) begin
                cmd_len[id] = '0;
                order_id.push_back(id);
                order_chunk.push_back(-2);
            end else if (!cmd_write[id]) begin
                for (int c = 0; c < chunk_count(id); c++) begin
                    order_id.push_back(id);
                    order_chunk.push_back(c);
                end
            end else if ($urandom_range(0, 99) < write_pkt_pct) begin
                order_id.push_back(id);
                order_chunk.push_back(-1);
            end
        end
        // Shuffle chunks across commands
        for (int i = order_id.size() - 1; i > 0; i--) begin
            int j;
            int swap;
            j = $urandom_range(0, i);
            swap = order_id[i];
            order_id[i] = order_id[j];
            order_id[j] = swap;
            swap = order_chunk[i];
            order_chunk[i] = order_chunk[j];
            order_chunk[j] = swap;
        end
        for (int i = 0; i < order_id.size(); i++) begin
            int kind;
            if (stray_pct != 0 && $urandom_range(0, 99) < stray_pct) begin
                add_stray_packet(free_tag());
            end
            if (order_chunk[i] == -1) begin
                add_packet(order_id[i], 0, KIND_WRITE);
                continue;
            end
            if (order_chunk[i] == -2) begin
                add_packet(order_id[i], ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 63),
                           KIND_OUTSIDE);
                cover_flush_pkt++;
                continue;
            end
            kind = KIND_EXACT;
            if ($urandom_range(0, 99) < bad_rate) begin
                kind = $urandom_range(KIND_EARLY, KIND_OUTSIDE);
            end
            if (kind == KIND_OUTSIDE) begin
                int chunks;
                chunks = chunk_count(order_id[i]);
                if (chunks < 64) begin
                    add_packet(order_id[i], $urandom_range(chunks, 63), KIND_OUTSIDE);
                end
                kind = KIND_EXACT;
            end
            add_packet(order_id[i], order_chunk[i], kind);
            // Now and then the FTL gives the done in the middle of the command's only packet
            if (kind == KIND_EXACT && cmd_left[order_id[i]] == 1 && pkt_beats[$] > 2 &&
                chunk_count(order_id[i]) == 1 && $urandom_range(0, 99) < mid_done_pct) begin
                pkt_mid_done[$] = $urandom_range(1, pkt_beats[$] - 2);
                cmd_early_done[order_id[i]] = 1;
            end
        end
        // Dones naming tags no command holds
        if (stray_pct != 0) begin
            for (int i = 0; i < count / 4; i++) begin
                queue_done(free_tag(), cycle + $urandom_range(0, 400), 1'b1);
            end
        end
    endtask

    task automatic flush_model();
        pkt_id.delete();
        pkt_tag.delete();
        pkt_chunk.delete();
        pkt_beats.delete();
        pkt_kind.delete();
        pkt_mid_done.delete();
        pkt_data.delete();
        acc_queue.delete();
        src_beat = 0;
        src_gap = 0;
        done_queue_tag.delete();
        done_queue_time.delete();
        done_queue_status.delete();
        done_queue_stray.delete();
        taken_tag.delete();
        taken_status.delete();
        wr_addr.delete();
        wr_len.delete();
        wr_beat = 0;
        rsp_pending = 0;
        h2m_open = '0;
    endtask

    // Predict what a first beat taken now does: dropped (not at the FTL, or a done of its
    // tag taken in the same cycle), rejected at the FTL, or short or long
    task automatic expect_packet(input int id, input int tag, input int kind);
        logic same_done;
        same_done = s_media_done_valid && s_media_done_ready && s_media_done_tag == 7'(tag);
        if (!at_ftl[tag] || same_done) begin
            evt_expected[tag]++;
            cover_same_cycle += same_done && at_ftl[tag];
            cover_stray_pkt++;
            check(kind == KIND_STRAY || kind == KIND_WRITE,
                  $sformatf("packet of tag %0d dropped that the bench meant to be kept", tag));
        end else if (kind == KIND_WRITE || kind == KIND_OUTSIDE || kind == KIND_EARLY ||
                     kind == KIND_LATE) begin
            err_expected[tag]++;
            evt_expected[tag]++;
            cover_write_pkt += (kind == KIND_WRITE);
        end else begin
            check(kind != KIND_STRAY, $sformatf("stray packet of tag %0d found at the FTL", tag));
        end
    endtask

    // Media buffer: send packets, finishing the one in progress on a stop
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (manual_drive) begin
            // The test itself drives the stream
        end else if (rst || ctl_clear) begin
            s_axis_m2h_tvalid <= 1'b0;
        end else begin
            if (s_axis_m2h_tvalid && s_axis_m2h_tready) begin
                if (src_beat == 0 && !stop_mode) begin
                    expect_packet(pkt_id[0], int'(pkt_tag[0]), pkt_kind[0]);
                end
                if (pkt_mid_done[0] == src_beat && !stop_mode) begin
                    queue_done(int'(pkt_tag[0]), cycle, 1'b0);
                    src_gap = 12;
                end
                if (s_axis_m2h_tlast) begin
                    int id;
                    id = pkt_id[0];
                    if (id >= 0) begin
                        cmd_left[id]--;
                        if (cmd_left[id] == 0 && !stop_mode && !cmd_early_done[id]) begin
                            queue_done(cmd_tag[id], cycle + $urandom_range(0, done_delay_max),
                                       1'b0);
                        end
                    end
                    void'(pkt_id.pop_front());
                    void'(pkt_tag.pop_front());
                    void'(pkt_chunk.pop_front());
                    void'(pkt_beats.pop_front());
                    void'(pkt_kind.pop_front());
                    void'(pkt_mid_done.pop_front());
                    void'(pkt_data.pop_front());
                    src_beat = 0;
                    if (gap_max != 0) begin
                        src_gap = $urandom_range(0, gap_max);
                    end
                end else begin
                    src_beat++;
                end
            end
            if (!s_axis_m2h_tvalid || s_axis_m2h_tready) begin
                if (src_gap != 0) begin
                    // Idle between packets, or inside one for at most 16 cycles
                    src_gap--;
                    s_axis_m2h_tvalid <= 1'b0;
                end else if (pkt_id.size() != 0 && (!stop_mode || src_beat != 0) &&
                             (src_beat != 0 || pkt_id[0] < 0 ||
                              ((pkt_kind[0] == KIND_WRITE) ? cmd_accepted[pkt_id[0]]
                                                           : at_ftl[pkt_tag[0]])) &&
                             $urandom_range(0, 99) < t_valid_pct) begin
                    s_axis_m2h_tvalid <= 1'b1;
                    s_axis_m2h_tdata  <= pkt_data[0][src_beat];
                    s_axis_m2h_tid    <= pkt_tag[0];
                    s_axis_m2h_tuser  <= 6'(pkt_chunk[0]);
                    s_axis_m2h_tlast  <= (src_beat == pkt_beats[0] - 1);
                end else begin
                    s_axis_m2h_tvalid <= 1'b0;
                end
            end
        end
    end

    // Follow the packet open at the port
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            port_open <= 1'b0;
        end else if (s_axis_m2h_tvalid && s_axis_m2h_tready) begin
            if (!port_open) begin
                port_tag <= s_axis_m2h_tid;
            end
            port_open <= !s_axis_m2h_tlast;
        end
    end

    // Answer chunk resolutions
    always @(posedge clk) begin
        m2h_res_rsp_valid <= 1'b0;
        if (rst || ctl_clear) begin
            m2h_res_req_ready <= 1'b0;
            rsp_pending = 0;
        end else begin
            m2h_res_req_ready <= !rsp_pending && $urandom_range(0, 99) < req_ready_pct;
            if (m2h_res_req_valid && m2h_res_req_ready) begin
                rsp_pending = 1;
                rsp_wait = $urandom_range(0, rsp_delay_max);
                rsp_tag = m2h_res_req_tag;
                rsp_chunk = m2h_res_req_chunk;
                m2h_res_req_ready <= 1'b0;
                check(tag_cmd[rsp_tag] >= batch_first,
                      $sformatf("resolution asked for tag %0d of no command", rsp_tag));
            end else if (rsp_pending) begin
                if (rsp_wait == 0) begin
                    logic err;
                    logic [63:0] addr0;
                    logic [63:0] addr1;
                    int len0;
                    int len1;
                    resolve(tag_cmd[rsp_tag], rsp_chunk, err, addr0, len0, addr1, len1);
                    m2h_res_rsp_valid <= 1'b1;
                    m2h_res_rsp_err   <= err;
                    seg_lo[0] = addr0;
                    seg_hi[0] = addr0 + len0;
                    seg_lo[1] = addr1;
                    seg_hi[1] = addr1 + len1;
                    aw_second = 0;
                    m2h_res_rsp_addr0 <= addr0;
                    m2h_res_rsp_len0  <= 13'(len0);
                    m2h_res_rsp_addr1 <= addr1;
                    m2h_res_rsp_len1  <= 13'(len1);
                    rsp_pending = 0;
                end else begin
                    rsp_wait--;
                end
            end
        end
    end

    // Write unit and tracker: take bursts, count them, write host memory, check dones
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            m2h_aw_ready   <= 1'b0;
            m2h_w_ready    <= 1'b0;
            done_ready     <= 1'b0;
            wr_issue_count <= '0;
            issue_abs = 0;
        end else begin
            logic phantom;
            m2h_aw_ready <= $urandom_range(0, 99) < aw_ready_pct;
            m2h_w_ready  <= $urandom_range(0, 99) < w_ready_pct;
            done_ready   <= $urandom_range(0, 99) < done_ready_pct;
            phantom = $urandom_range(0, 99) < phantom_pct;

            // Forwarded dones
            if (done_valid && done_ready) begin
                dones_forwarded++;
                check(!h2m_open[done_tag], $sformatf("done of open Write %0d", done_tag));
                check(8'(wr_issue_count - done_fence) < 8'd128,
                      $sformatf("fence %0d ahead of issue count %0d", done_fence, wr_issue_count));
                fence_abs = issue_abs - longint'(8'(wr_issue_count - done_fence));
                for (int i = 0; i < aw_index[done_tag].size(); i++) begin
                    if (aw_index[done_tag][i] >= fence_abs) begin
                        check(0, $sformatf("fence %0d does not cover write %0d of tag %0d",
                                           fence_abs, aw_index[done_tag][i], done_tag));
                    end
                end
                if (stop_mode) begin
                    int found;
                    found = -1;
                    foreach (taken_tag[i]) begin
                        if (found < 0 && taken_tag[i] == done_tag) begin
                            found = i;
                        end
                    end
                    check(found >= 0, "done forwarded that was never taken");
                    if (found >= 0) begin
                        taken_tag.delete(found);
                        taken_status.delete(found);
                    end
                end else if (taken_tag.size() == 0) begin
                    check(0, "done forwarded that was never taken");
                end else begin
                    check(done_tag == 7'(taken_tag[0]) && done_status == taken_status[0],
                          $sformatf("done %0d status %h, expected %0d %h", done_tag, done_status,
                                    taken_tag[0], taken_status[0]));
                    void'(taken_tag.pop_front());
                    void'(taken_status.pop_front());
                end
                done_out[done_tag] = 1'b1;
            end

            // Addresses
            if (m2h_aw_valid && m2h_aw_ready) begin
                if (done_out[m2h_aw_tag]) begin
                    check(0, $sformatf("write of tag %0d after its done", m2h_aw_tag));
                end
                aw_index[m2h_aw_tag].push_back(issue_abs);
                burst_lo.push_back(seg_lo[aw_second]);
                burst_hi.push_back(seg_hi[aw_second]);
                aw_second = 1;
                wr_addr.push_back(m2h_aw_addr);
                wr_len.push_back(m2h_aw_len);
            end
            wr_issue_count <= wr_issue_count + (m2h_aw_valid && m2h_aw_ready) + phantom;
            issue_abs = issue_abs + (m2h_aw_valid && m2h_aw_ready) + phantom;

            // Data beats
            if (m2h_w_valid && m2h_w_ready) begin
                w_beats++;
                if (wr_addr.size() == 0) begin
                    check(0, "write beat without an address");
                end else begin
                    for (int lane = 0; lane < 32; lane++) begin
                        if (m2h_w_strb[lane]) begin
                            longint unsigned addr;
                            addr = wr_addr[0] + wr_beat * 32 + lane;
                            if (!exp_byte.exists(addr)) begin
                                check(0, $sformatf("strobe outside the expected bytes at %h", addr));
                            end else if (host_mem.exists(addr)) begin
                                check(0, $sformatf("byte %h written twice", addr));
                            end else if (exp_byte[addr] != m2h_w_data[lane*8+:8]) begin
                                check(0, $sformatf("byte %h is %h, expected %h", addr,
                                                   m2h_w_data[lane*8+:8], exp_byte[addr]));
                            end
                            host_mem[addr] = m2h_w_data[lane*8+:8];
                        end
                    end
                    passed++;
                    if (m2h_w_last != (wr_beat == int'(wr_len[0]))) begin
                        check(0, $sformatf("wlast %0d at beat %0d of %0d", m2h_w_last, wr_beat,
                                           wr_len[0]));
                    end
                    if (m2h_w_last) begin
                        void'(wr_addr.pop_front());
                        void'(wr_len.pop_front());
                        wr_beat = 0;
                    end else begin
                        wr_beat++;
                    end
                end
            end
        end
    end

    // Media accepts, dones, and the Writes that H2M holds open
    logic held_expect = 0;
    logic [`RNV_TAG_W-1:0] held_expect_tag = 0;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            at_ftl <= '0;
            held_expect = 0;
        end else begin
            // The done port and the packet open at the port
            if (s_media_done_valid && s_media_done_ready) begin
                logic [`RNV_TAG_W-1:0] tag;
                tag = s_media_done_tag;
                check(stop_mode || !h2m_open[tag], $sformatf("done of open Write %0d taken", tag));
                check(stop_mode || !port_open || port_tag != tag,
                      $sformatf("done of tag %0d taken inside its packet", tag));
                if (!stop_mode) begin
                    if (at_ftl[tag]) begin
                        taken_tag.push_back(tag);
                        taken_status.push_back(s_media_done_status);
                    end else begin
                        evt_expected[tag]++;
                        cover_stray_done++;
                    end
                end
                at_ftl[tag] <= 1'b0;
                done_sent[tag] = 1'b1;
            end
            if (media_acc_valid) begin
                at_ftl[media_acc_tag] <= 1'b1;
            end
            if (s_media_done_valid && !s_media_done_ready && port_open &&
                port_tag == s_media_done_tag) begin
                cover_mid_done++;
            end

            // A done that waits for H2M names its Write from the next cycle
            if (!stop_mode) begin
                check(m2h_held_valid == held_expect && (!held_expect || m2h_held_tag == held_expect_tag),
                      $sformatf("held done shown %0d tag %0d, expected %0d tag %0d",
                                m2h_held_valid, m2h_held_tag, held_expect, held_expect_tag));
                cover_held_shown += m2h_held_valid;
            end
            held_expect = s_media_done_valid && !s_media_done_ready && !ctl_stop &&
                          h2m_open[s_media_done_tag];
            held_expect_tag = s_media_done_tag;
        end
    end

    always @(posedge clk) begin
        if (manual_done) begin
            // The test itself drives accepts and dones
        end else if (rst || ctl_clear) begin
            s_media_done_valid <= 1'b0;
            media_acc_valid    <= 1'b0;
        end else begin
            // Release open Writes
            if (h2m_open != '0) begin
                for (int t = 0; t < NUM_TAGS; t++) begin
                    if (h2m_open[t] && cycle >= open_until[t]) begin
                        h2m_open[t] <= 1'b0;
                    end
                end
            end

            // Accept media commands; a Write opens in H2M in the same cycle
            media_acc_valid <= 1'b0;
            if (acc_queue.size() != 0 && $urandom_range(0, 3) != 0) begin
                int id;
                id = acc_queue.pop_front();
                media_acc_valid <= 1'b1;
                media_acc_tag   <= cmd_tag[id];
                cmd_accepted[id] = 1'b1;
                // A Write with a packet of its own gets its done after that packet
                if (cmd_write[id]) begin
                    h2m_open[cmd_tag[id]] <= 1'b1;
                    open_until[cmd_tag[id]] = cycle + $urandom_range(0, 600);
                    if (cmd_left[id] == 0) begin
                        queue_done(cmd_tag[id], cycle + 1 + $urandom_range(0, 300), 1'b0);
                    end
                end
            end

            if (s_media_done_valid && s_media_done_ready) begin
                s_media_done_valid <= 1'b0;
            end
            if ((!s_media_done_valid || s_media_done_ready) && done_queue_tag.size() != 0 &&
                cycle >= done_queue_time[0]) begin
                s_media_done_valid  <= 1'b1;
                s_media_done_tag    <= 7'(done_queue_tag[0]);
                s_media_done_status <= done_queue_status[0];
                void'(done_queue_tag.pop_front());
                void'(done_queue_time.pop_front());
                void'(done_queue_status.pop_front());
                void'(done_queue_stray.pop_front());
            end
        end
    end

    // Protocol errors and the watchdog
    always @(posedge clk) begin
        if (!rst && ftl_err_valid) begin
            err_seen[ftl_err_tag]++;
        end
        if (!rst && ftl_evt_valid) begin
            evt_seen[ftl_evt_tag]++;
        end
        if (!rst) begin
            cover_evt_wait += dut.done_stray_reg && !ftl_evt_valid;
            cover_evt_wait += dut.done_stray_reg && ftl_evt_valid &&
                              ftl_evt_tag != dut.done_stray_tag_reg;
        end
        if (cycle > WATCHDOG) begin
            $fatal(1, "m2h: watchdog expired");
        end
    end

    // Count the corner cases reached
    int cover_cancel = 0;
    int cover_early = 0;
    int cover_excess = 0;
    int cover_stop_drop = 0;
    int cover_held = 0;
    int cover_bypass = 0;
    int cover_uncovered = 0;
    int cover_owed = 0;

    always @(posedge clk) begin
        if (!rst) begin
            cover_cancel += dut.cancel;
            cover_early += dut.early_end;
            cover_excess += dut.excess && dut.head_last;
            cover_stop_drop += dut.in_stream && ctl_stop && !dut.aw0_done_reg;
            cover_held += dut.held_go;
            cover_bypass += dut.bypass_go;
            cover_uncovered += dut.held_valid_reg && !dut.held_covered && !ctl_stop;
            cover_owed += dut.aw_owed && !ctl_stop &&
                          ((dut.held_valid_reg && dut.held_covered) ||
                           (dut.done_kept && dut.covered_reg == dut.mark_now));
        end
    end

    task automatic wait_drained(input string what);
        longint start;
        start = cycle;
        while (pkt_id.size() != 0 || done_queue_tag.size() != 0 || s_media_done_valid ||
               taken_tag.size() != 0 || done_valid || !m2h_idle || acc_queue.size() != 0 ||
               dut.done_stray_reg) begin
            @(posedge clk);
            if (cycle - start > 500000) begin
                $fatal(1, "m2h: %s did not drain, %0d packets and %0d dones left", what,
                       pkt_id.size(), done_queue_tag.size() + taken_tag.size());
            end
        end
        repeat (20) @(posedge clk);
        check(m2h_idle && wr_addr.size() == 0, {what, ": idle at the end"});
    endtask

    // Every expected byte written, faults counted, every done forwarded
    task automatic check_batch(input string what);
        int missing;
        int bad_tags;
        int undone;
        missing = 0;
        bad_tags = 0;
        undone = 0;
        foreach (exp_byte[addr]) begin
            if (!host_mem.exists(addr)) begin
                missing++;
            end
        end
        for (int t = 0; t < NUM_TAGS; t++) begin
            if (err_seen[t] != err_expected[t] || evt_seen[t] != evt_expected[t]) begin
                bad_tags++;
                if (bad_tags < 4) begin
                    $display("m2h: tag %0d errors %0d expected %0d, events %0d expected %0d", t,
                             err_seen[t], err_expected[t], evt_seen[t], evt_expected[t]);
                end
            end
        end
        for (int id = batch_first; id < next_id; id++) begin
            if (!done_out[cmd_tag[id]]) begin
                undone++;
            end
        end
        check(missing == 0, $sformatf("%s: %0d bytes never written", what, missing));
        check(bad_tags == 0, $sformatf("%s: %0d tags with a wrong fault count", what, bad_tags));
        check(undone == 0, $sformatf("%s: %0d commands without a done", what, undone));
    endtask

    // Stop the controller at a chosen point: before the first address, while the second
    // address waits, or in the cycle that ends the first burst while the second waits
    task automatic wait_for_stop_point(input int point);
        for (int wait_cycle = 0; wait_cycle < 20000; wait_cycle++) begin
            if (point == 0 && dut.in_stream && !dut.aw0_done_reg) begin
                break;
            end
            if (point == 1 && dut.in_stream && dut.aw0_done_reg && dut.has1_reg &&
                !dut.aw1_done_reg) begin
                break;
            end
            if (point == 2 && dut.in_stream && dut.aw0_done_reg && dut.has1_reg &&
                !dut.aw1_done_reg && !dut.burst_reg && dut.emit &&
                dut.beat_reg + 1 == dut.aw0_len_reg) begin
                break;
            end
            @(posedge clk);
        end
    endtask

    // Every expected byte inside a burst that was issued has been written
    task automatic check_issued_bursts();
        int missing;
        missing = 0;
        foreach (burst_lo[i]) begin
            for (longint unsigned addr = burst_lo[i]; addr < burst_hi[i]; addr++) begin
                if (exp_byte.exists(addr) && !host_mem.exists(addr)) begin
                    missing++;
                end
            end
        end
        check(missing == 0, $sformatf("stop: %0d bytes of issued bursts never written", missing));
    endtask

    // Compare the idle report with the bench's own view of the port for a few cycles
    task automatic check_idle(input string what);
        repeat (4) begin
            @(posedge clk);
            check(m2h_idle == (pkt_id.size() == 0 && src_beat == 0 && !s_axis_m2h_tvalid &&
                               wr_addr.size() == 0),
                  $sformatf("%s: idle report %0d with %0d packets queued", what, m2h_idle,
                            pkt_id.size()));
        end
    endtask

    task automatic run_batch(input string what, input int count, input int big_pct);
        make_batch(count, big_pct, bad_pct);
        $display("m2h: %s, %0d commands, %0d packets", what, count, pkt_id.size());
        wait_drained(what);
        check_batch(what);
    endtask

    // One Read of a few beats, accepted now, for the directed cases
    task automatic make_single(output int id, input int beats);
        make_batch(0, 0, 0);
        id = next_id++;
        cmd_tag[id] = 7'($urandom_range(0, 127));
        cmd_len[id] = 18'(beats * 32);
        cmd_off[id] = 12'($urandom_range(0, 1023) * 4);
        cmd_uoff[id] = 0;
        for (int p = 0; p < MAX_PAGES; p++) begin
            cmd_page[id][p] = {$urandom, $urandom} >> 12;
        end
        cmd_write[id] = 0;
        cmd_accepted[id] = 0;
        cmd_early_done[id] = 0;
        cmd_left[id] = 0;
        tag_cmd[cmd_tag[id]] = id;
        done_sent[cmd_tag[id]] = 0;
        done_out[cmd_tag[id]] = 0;
        aw_index[cmd_tag[id]].delete();
    endtask

    // A done and the first beat of its own tag in one cycle: the done wins, the packet is
    // dropped
    task automatic same_cycle_case();
        int id;
        int tag;
        make_single(id, 4);
        tag = cmd_tag[id];
        manual_done = 1;
        manual_drive = 1;
        @(posedge clk);
        media_acc_valid <= 1'b1;
        media_acc_tag   <= 7'(tag);
        @(posedge clk);
        media_acc_valid <= 1'b0;
        repeat (3) @(posedge clk);
        // Offer the done a cycle ahead, so that it is taken as the beat arrives
        s_media_done_valid  <= 1'b1;
        s_media_done_tag    <= 7'(tag);
        s_media_done_status <= 15'h0;
        @(posedge clk);
        s_axis_m2h_tvalid <= 1'b1;
        s_axis_m2h_tid    <= 7'(tag);
        s_axis_m2h_tuser  <= 5'd0;
        s_axis_m2h_tlast  <= 1'b0;
        s_axis_m2h_tdata  <= random_beat();
        for (int beat = 0; beat < 4; ) begin
            @(posedge clk);
            if (s_media_done_valid && s_media_done_ready) begin
                s_media_done_valid <= 1'b0;
            end
            if (s_axis_m2h_tvalid && s_axis_m2h_tready) begin
                if (beat == 0) begin
                    expect_packet(-1, tag, KIND_STRAY);
                end
                beat++;
                s_axis_m2h_tlast <= (beat == 3);
                s_axis_m2h_tdata <= random_beat();
                if (beat == 4) begin
                    s_axis_m2h_tvalid <= 1'b0;
                end
            end
        end
        @(negedge clk);
        manual_drive = 0;
        manual_done = 0;
        wait_drained("done with the first beat of its tag");
        check(cover_same_cycle != 0, "done and first beat did not meet in one cycle");
        check_batch("done with the first beat of its tag");
    endtask

    // A Write whose accept comes with a done in the next cycle: the done waits for H2M
    task automatic early_write_done_case();
        int id;
        int tag;
        make_single(id, 4);
        cmd_write[id] = 1;
        tag = cmd_tag[id];
        manual_done = 1;
        @(posedge clk);
        media_acc_valid <= 1'b1;
        media_acc_tag   <= 7'(tag);
        h2m_open[tag]   <= 1'b1;
        @(posedge clk);
        media_acc_valid     <= 1'b0;
        s_media_done_valid  <= 1'b1;
        s_media_done_tag    <= 7'(tag);
        s_media_done_status <= 15'h0002;
        repeat (2) @(posedge clk);
        check(m2h_held_valid && m2h_held_tag == 7'(tag), "held Write not shown to H2M");
        repeat (40) begin
            @(posedge clk);
            check(!s_media_done_ready, "done of an open Write ready");
        end
        h2m_open[tag] <= 1'b0;
        while (!(s_media_done_valid && s_media_done_ready)) begin
            @(posedge clk);
        end
        s_media_done_valid <= 1'b0;
        @(negedge clk);
        manual_done = 0;
        wait_drained("Write done after its accept");
        check(done_out[tag], "Write done not forwarded");
        check_batch("Write done after its accept");
    endtask

    // A done fault and a packet fault in one cycle: the done's event waits a cycle
    task automatic fault_meeting_case();
        int packet_tag;
        int done_tag_free;
        make_batch(0, 0, 0);
        for (int attempt = 0; attempt < 4 && cover_evt_wait == 0; attempt++) begin
            packet_tag = free_tag();
            do begin
                done_tag_free = free_tag();
            end while (done_tag_free == packet_tag);
            manual_done = 1;
            manual_drive = 1;
            @(posedge clk);
            s_axis_m2h_tvalid   <= 1'b1;
            s_axis_m2h_tid      <= 7'(packet_tag);
            s_axis_m2h_tuser    <= 5'd3;
            s_axis_m2h_tlast    <= 1'b1;
            s_axis_m2h_tdata    <= random_beat();
            repeat (attempt) @(posedge clk);
            s_media_done_valid  <= 1'b1;
            s_media_done_tag    <= 7'(done_tag_free);
            s_media_done_status <= 15'h0;
            do begin
                @(posedge clk);
                if (s_axis_m2h_tvalid && s_axis_m2h_tready) begin
                    expect_packet(-1, packet_tag, KIND_STRAY);
                    s_axis_m2h_tvalid <= 1'b0;
                end
                if (s_media_done_valid && s_media_done_ready) begin
                    s_media_done_valid <= 1'b0;
                end
            end while (s_axis_m2h_tvalid || s_media_done_valid);
            @(negedge clk);
            manual_drive = 0;
            manual_done = 0;
            wait_drained("done fault with a packet fault");
        end
        check(cover_evt_wait != 0, "done fault never waited for a packet fault");
        check_batch("done fault with a packet fault");
    endtask

    // A done taken in the cycle its tag is accepted is dropped, and the tag stays at the FTL
    task automatic accept_with_done_case();
        int id;
        int tag;
        int met;
        make_single(id, 4);
        tag = cmd_tag[id];
        met = 0;
        manual_done = 1;
        @(posedge clk);
        s_media_done_valid  <= 1'b1;
        s_media_done_tag    <= 7'(tag);
        s_media_done_status <= 15'h0;
        @(posedge clk);
        media_acc_valid <= 1'b1;
        media_acc_tag   <= 7'(tag);
        cmd_accepted[id] = 1'b1;
        @(posedge clk);
        media_acc_valid <= 1'b0;
        met = s_media_done_valid && s_media_done_ready;
        while (!(s_media_done_valid && s_media_done_ready)) begin
            @(posedge clk);
        end
        s_media_done_valid <= 1'b0;
        @(negedge clk);
        manual_done = 0;
        check(met != 0, "done and accept of one tag did not meet in one cycle");
        add_packet(id, 0, KIND_EXACT);
        wait_drained("done in the cycle of its accept");
        check(evt_expected[tag] == 1 && done_out[tag], "done in the cycle of its accept: wrong outcome");
        check_batch("done in the cycle of its accept");
    endtask

    // Packets and dones for a tag already done
    task automatic done_tag_case();
        int id;
        int tag;
        make_single(id, 4);
        tag = cmd_tag[id];
        acc_queue.push_back(id);
        add_packet(id, 0, KIND_EXACT);
        wait_drained("single Read");
        check(done_out[tag], "single Read not done");
        exp_byte.delete();
        host_mem.delete();
        clear_counts();
        add_stray_packet(tag);
        queue_done(tag, cycle, 1'b1);
        add_stray_packet(tag);
        wait_drained("packets and done after the done");
        check(evt_expected[tag] == 3, "after the done: not every fault expected");
        check_batch("packets and done after the done");
    endtask

    initial begin
        finished = 0;
        passed = 0;
        failed = 0;
        rst = 1;
        ctl_stop = 0;
        ctl_clear = 0;
        s_axis_m2h_tvalid = 0;
        s_media_done_valid = 0;
        media_acc_valid = 0;
        media_acc_tag = 0;
        m2h_res_rsp_valid = 0;
        h2m_open = '0;
        for (int t = 0; t < NUM_TAGS; t++) begin
            tag_cmd[t] = -1;
            open_until[t] = 0;
        end
        clear_counts();
        repeat (5) @(posedge clk);
        rst <= 0;
        @(posedge clk);
        check_idle("after reset");

        // Random Reads with early, late and misplaced packets
        run_batch("mixed lengths and offsets", 60, 50);

        // Packets and dones for tags not at the FTL, packets for Writes, dones inside packets
        stray_pct = 10;
        write_pkt_pct = 60;
        mid_done_pct = 50;
        run_batch("faults of tags not at the FTL", 40, 20);
        run_batch("faults of tags not at the FTL", 40, 20);

        // Slow host writes
        aw_ready_pct = 20;
        w_ready_pct = 40;
        run_batch("slow host", 20, 60);

        // Slow media buffer and late dones
        aw_ready_pct = 80;
        w_ready_pct = 85;
        t_valid_pct = 25;
        done_ready_pct = 20;
        run_batch("slow stream", 20, 60);
        stray_pct = 0;
        write_pkt_pct = 0;
        mid_done_pct = 0;

        // Dones right after the last beat while addresses wait
        t_valid_pct = 100;
        done_ready_pct = 10;
        aw_ready_pct = 4;
        w_ready_pct = 100;
        done_delay_max = 0;
        phantom_pct = 0;
        bad_pct = 30;
        run_batch("eager dones", 30, 10);

        // Exact packets whose last bytes go out in a second burst that waits for its address
        aw_ready_pct = 1;
        bad_pct = 0;
        short_tail_pct = 100;
        gap_max = 16;
        run_batch("short second segments", 12, 60);
        short_tail_pct = 0;
        gap_max = 0;
        done_delay_max = 40;
        phantom_pct = 5;
        bad_pct = 8;

        // Directed meetings of dones, accepts and packets
        aw_ready_pct = 80;
        w_ready_pct = 85;
        t_valid_pct = 85;
        done_ready_pct = 80;
        same_cycle_case();
        fault_meeting_case();
        early_write_done_case();
        accept_with_done_case();
        done_tag_case();

        // Back-to-back 4 KiB packets at full rate
        t_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        req_ready_pct = 100;
        done_ready_pct = 100;
        rsp_delay_max = 5;
        phantom_pct = 0;
        begin
            longint start;
            longint beats;
            make_batch(0, 0, 0);
            for (int i = 0; i < 24; i++) begin
                int id;
                id = next_id++;
                cmd_tag[id] = 7'(i);
                cmd_len[id] = 18'd4096;
                cmd_off[id] = 12'(i * 4);
                cmd_uoff[id] = 0;
                for (int p = 0; p < MAX_PAGES; p++) begin
                    cmd_page[id][p] = {$urandom, $urandom} >> 12;
                end
                cmd_write[id] = 0;
                cmd_accepted[id] = 0;
                cmd_early_done[id] = 0;
                cmd_left[id] = 0;
                tag_cmd[i] = id;
                done_out[i] = 0;
                aw_index[i].delete();
                acc_queue.push_back(id);
                add_packet(id, 0, KIND_EXACT);
            end
            // Accept every command before measuring
            while (acc_queue.size() != 0) begin
                @(posedge clk);
            end
            start = cycle;
            beats = w_beats;
            wait_drained("full rate");
            $display("m2h: full rate, %0d write beats in %0d cycles", w_beats - beats,
                     cycle - start);
            check((w_beats - beats) * 100 / (cycle - start) >= 85, "full rate below 85 percent");
            check_batch("full rate");
        end

        // Controller reset in mid-transfer
        t_valid_pct = 85;
        aw_ready_pct = 80;
        w_ready_pct = 85;
        req_ready_pct = 75;
        done_ready_pct = 80;
        rsp_delay_max = 8;
        phantom_pct = 5;
        for (int round = 0; round < 12; round++) begin
            $display("m2h: controller reset, round %0d", round);
            // Starve the address channel on odd rounds and stop while an address waits
            aw_ready_pct = (round % 2 == 1) ? 2 : 80;
            stray_pct = (round % 4 == 0) ? 10 : 0;
            make_batch(10, 80, bad_pct);
            burst_lo.delete();
            burst_hi.delete();
            repeat ($urandom_range(20, 1500)) @(posedge clk);
            if (round % 6 == 1) begin
                wait_for_stop_point(0);
            end else if (round % 6 == 3) begin
                wait_for_stop_point(1);
            end else if (round % 6 == 5) begin
                t_valid_pct = 100;
                w_ready_pct = 100;
                wait_for_stop_point(2);
                t_valid_pct = 85;
                w_ready_pct = 85;
            end
            ctl_stop <= 1;
            stop_mode = 1;
            begin
                longint start;
                start = cycle;
                @(posedge clk);
                while (!m2h_idle || src_beat != 0 || s_axis_m2h_tvalid) begin
                    @(posedge clk);
                    if (cycle - start > 20000) begin
                        $fatal(1, "m2h: not idle after stop");
                    end
                end
            end
            repeat (30) @(posedge clk);
            check(m2h_idle && wr_addr.size() == 0, "stop: every burst finished");
            check_issued_bursts();
            ctl_clear <= 1;
            @(posedge clk);
            ctl_clear <= 0;
            flush_model();
            batch_first = next_id;
            @(posedge clk);
            check_idle("after controller reset");
            check(dut.at_ftl_reg == '0, "clear: tags left at the FTL");
            ctl_stop <= 0;
            stop_mode = 0;
            aw_ready_pct = 80;
            stray_pct = 0;
            run_batch("after controller reset", 8, 50);
        end

        // Reset input in mid-transfer, then an accept and a beat in the first cycle after it
        for (int round = 0; round < 3; round++) begin
            $display("m2h: reset input, round %0d", round);
            make_batch(10, 80, bad_pct);
            repeat ($urandom_range(20, 1500)) @(posedge clk);
            rst <= 1;
            repeat (3) @(posedge clk);
            flush_model();
            make_batch(8, 50, bad_pct);
            manual_drive = 1;
            manual_done = 1;
            begin
                int first;
                first = pkt_id[0];
                foreach (acc_queue[i]) begin
                    if (acc_queue[i] == first) begin
                        acc_queue.delete(i);
                        break;
                    end
                end
                media_acc_valid <= 1'b1;
                media_acc_tag   <= cmd_tag[first];
                cmd_accepted[first] = 1'b1;
            end
            s_axis_m2h_tvalid <= 1'b1;
            s_axis_m2h_tdata  <= pkt_data[0][0];
            s_axis_m2h_tid    <= pkt_tag[0];
            s_axis_m2h_tuser  <= 6'(pkt_chunk[0]);
            s_axis_m2h_tlast  <= (pkt_beats[0] == 1);
            rst <= 0;
            @(posedge clk);
            check(!s_axis_m2h_tready, "reset: no beat taken in the first cycle");
            media_acc_valid <= 1'b0;
            @(negedge clk);
            manual_drive = 0;
            manual_done = 0;
            wait_drained("after reset input");
            check_batch("after reset input");
        end

        $display("m2h: %0d dones forwarded, %0d held and %0d direct, %0d cycles waiting for addresses",
                 dones_forwarded, cover_held, cover_bypass, cover_uncovered);
        $display("m2h: %0d cycles a covered done waited for a second address", cover_owed);
        $display("m2h: %0d early and %0d late packet ends, %0d second bursts given up, %0d packets dropped at a stop",
                 cover_early, cover_excess, cover_cancel, cover_stop_drop);
        $display("m2h: %0d packets and %0d dones of tags not at the FTL, %0d with a done in one cycle",
                 cover_stray_pkt, cover_stray_done, cover_same_cycle);
        $display("m2h: %0d packets of Writes at the FTL, %0d cycles a done waited inside its packet",
                 cover_write_pkt, cover_mid_done);
        $display("m2h: %0d cycles a held Write was shown, %0d cycles a done fault waited",
                 cover_held_shown, cover_evt_wait);
        $display("m2h: %0d packets of Flush tags", cover_flush_pkt);
        check(cover_held != 0 && cover_bypass != 0 && cover_uncovered != 0 && cover_early != 0 &&
              cover_excess != 0 && cover_cancel != 0 && cover_stop_drop != 0 && cover_owed != 0,
              "a corner case was never reached");
        check(cover_stray_pkt != 0 && cover_stray_done != 0 && cover_same_cycle != 0 &&
              cover_write_pkt != 0 && cover_mid_done != 0 && cover_held_shown != 0 &&
              cover_flush_pkt != 0,
              "a tag-at-the-FTL case was never reached");
        $display("m2h: %0d passed, %0d failed after %0d cycles", passed, failed, cycle);
        finished = 1;
    end

endmodule
