// FTL host data unit test
`include "rnv_ftl_defs.vh"

module tb_hdata;

    localparam WRITES = 600;
    localparam ROUTS = 500;
    localparam WATCHDOG = 400000;
    localparam RESET_AT = 6000;
    localparam RESET_LEN = 6;
    localparam WRITE_SLOTS = 16;
    localparam FIRST_READ_SLOT = 16;
    localparam NUM_SLOTS = 32;
    localparam BEATS = 128;
    localparam STREAM_CHUNKS = 24;

    typedef enum {
        SL_FREE,
        SL_OFFER,
        SL_INTAKE,
        SL_KEPT,
        SL_MERGE,
        SL_RELEASE,
        SL_POOL,
        SL_SEND
    } slot_state_t;

    typedef struct {
        bit [6:0]   tag;
        bit [5:0]   chunk;
        bit         keep;
        bit [2:0]   first;
        bit [3:0]   count;
        bit         flag;
        int         beats;
        bit         merge;
        bit         copy;
        int         source;
        bit [255:0] data [$];
    } packet_t;

    typedef struct {
        bit [6:0]   tag;
        bit [5:0]   chunk;
        bit         zero;
        int         slot;
        bit         release_slot;
        bit [2:0]   first;
        bit [3:0]   count;
    } rout_t;

    typedef struct {
        int       slot;
        bit       copy;
        int       source;
        bit [7:0] sectors;
        bit [2:0] first;
        bit [3:0] count;
    } merge_t;

    // Clock and reset
    reg clk = 1'b0;
    reg rst = 1'b1;
    always #1 clk = ~clk;

    // Unit ports
    reg          s_axis_h2m_tvalid;
    wire         s_axis_h2m_tready;
    reg  [255:0] s_axis_h2m_tdata;
    reg  [  6:0] s_axis_h2m_tid;
    reg  [  6:0] s_axis_h2m_tuser;
    reg          s_axis_h2m_tlast;
    wire         h2m_credit;
    wire         m_axis_m2h_tvalid;
    reg          m_axis_m2h_tready;
    wire [255:0] m_axis_m2h_tdata;
    wire [  6:0] m_axis_m2h_tid;
    wire [  5:0] m_axis_m2h_tuser;
    wire         m_axis_m2h_tlast;
    reg          cfg_enable;
    reg  [  3:0] cfg_lbads;
    wire         chk_req_valid;
    reg          chk_req_ready;
    wire [  6:0] chk_req_tag;
    wire [  5:0] chk_req_chunk;
    reg          chk_rsp_valid;
    reg          chk_rsp_keep;
    reg  [  2:0] chk_rsp_first;
    reg  [  3:0] chk_rsp_count;
    wire         hin_valid;
    wire [  4:0] hin_slot;
    wire         hin_flag;
    reg          rout_req_valid;
    wire         rout_req_ready;
    reg  [  6:0] rout_req_tag;
    reg  [  5:0] rout_req_chunk;
    reg          rout_req_zero;
    reg  [  4:0] rout_req_slot;
    reg          rout_req_release;
    reg  [  2:0] rout_req_first;
    reg  [  3:0] rout_req_count;
    wire         rout_done_valid;
    wire [  6:0] rout_done_tag;
    reg          merge_req_valid;
    wire         merge_req_ready;
    reg  [  4:0] merge_req_slot;
    reg          merge_req_copy;
    reg  [  4:0] merge_req_source;
    reg  [  7:0] merge_req_sectors;
    wire         merge_done_valid;
    wire         abort_busy;
    reg          credit_avail;
    wire         credit_take;
    wire         credit_drop;
    reg          hsl_valid;
    reg  [  4:0] hsl_slot;
    wire         hsl_take;
    wire         hrel_valid;
    wire [  4:0] hrel_slot;
    wire         unpin_valid;
    wire [  4:0] unpin_slot;
    wire         hbw_valid;
    reg          hbw_ready;
    wire [  4:0] hbw_slot;
    wire [  6:0] hbw_beat;
    wire [255:0] hbw_data;
    wire         hbr_req_valid;
    reg          hbr_req_ready;
    wire [  4:0] hbr_req_slot;
    wire [  6:0] hbr_req_beat;
    reg          hbr_rsp_valid;
    reg  [255:0] hbr_rsp_data;

    rnv_ftl_hdata u_dut (
        .clk              (clk),
        .rst              (rst),
        .s_axis_h2m_tvalid(s_axis_h2m_tvalid),
        .s_axis_h2m_tready(s_axis_h2m_tready),
        .s_axis_h2m_tdata (s_axis_h2m_tdata),
        .s_axis_h2m_tid   (s_axis_h2m_tid),
        .s_axis_h2m_tuser (s_axis_h2m_tuser),
        .s_axis_h2m_tlast (s_axis_h2m_tlast),
        .h2m_credit       (h2m_credit),
        .m_axis_m2h_tvalid(m_axis_m2h_tvalid),
        .m_axis_m2h_tready(m_axis_m2h_tready),
        .m_axis_m2h_tdata (m_axis_m2h_tdata),
        .m_axis_m2h_tid   (m_axis_m2h_tid),
        .m_axis_m2h_tuser (m_axis_m2h_tuser),
        .m_axis_m2h_tlast (m_axis_m2h_tlast),
        .cfg_enable       (cfg_enable),
        .cfg_lbads        (cfg_lbads),
        .chk_req_valid    (chk_req_valid),
        .chk_req_ready    (chk_req_ready),
        .chk_req_tag      (chk_req_tag),
        .chk_req_chunk    (chk_req_chunk),
        .chk_rsp_valid    (chk_rsp_valid),
        .chk_rsp_keep     (chk_rsp_keep),
        .chk_rsp_first    (chk_rsp_first),
        .chk_rsp_count    (chk_rsp_count),
        .hin_valid        (hin_valid),
        .hin_slot         (hin_slot),
        .hin_flag         (hin_flag),
        .rout_req_valid   (rout_req_valid),
        .rout_req_ready   (rout_req_ready),
        .rout_req_tag     (rout_req_tag),
        .rout_req_chunk   (rout_req_chunk),
        .rout_req_zero    (rout_req_zero),
        .rout_req_slot    (rout_req_slot),
        .rout_req_release (rout_req_release),
        .rout_req_first   (rout_req_first),
        .rout_req_count   (rout_req_count),
        .rout_done_valid  (rout_done_valid),
        .rout_done_tag    (rout_done_tag),
        .merge_req_valid  (merge_req_valid),
        .merge_req_ready  (merge_req_ready),
        .merge_req_slot   (merge_req_slot),
        .merge_req_copy   (merge_req_copy),
        .merge_req_source (merge_req_source),
        .merge_req_sectors(merge_req_sectors),
        .merge_done_valid (merge_done_valid),
        .abort_busy       (abort_busy),
        .credit_avail     (credit_avail),
        .credit_take      (credit_take),
        .credit_drop      (credit_drop),
        .hsl_valid        (hsl_valid),
        .hsl_slot         (hsl_slot),
        .hsl_take         (hsl_take),
        .hrel_valid       (hrel_valid),
        .hrel_slot        (hrel_slot),
        .unpin_valid      (unpin_valid),
        .unpin_slot       (unpin_slot),
        .hbw_valid        (hbw_valid),
        .hbw_ready        (hbw_ready),
        .hbw_slot         (hbw_slot),
        .hbw_beat         (hbw_beat),
        .hbw_data         (hbw_data),
        .hbr_req_valid    (hbr_req_valid),
        .hbr_req_ready    (hbr_req_ready),
        .hbr_req_slot     (hbr_req_slot),
        .hbr_req_beat     (hbr_req_beat),
        .hbr_rsp_valid    (hbr_rsp_valid),
        .hbr_rsp_data     (hbr_rsp_data)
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

    function automatic bit [255:0] random_beat();
        return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    endfunction

    // Buffer model: slot memory, owners, pins and reservations
    bit [255:0]  mem         [0:NUM_SLOTS-1][0:BEATS-1];
    slot_state_t slot_state  [0:NUM_SLOTS-1];
    int          pins        [0:NUM_SLOTS-1];
    int          reserved;
    int          credits_granted;
    int          credits_dropped;
    bit          read_pipe_valid [0:1];
    bit [255:0]  read_pipe_data  [0:1];

    // Host side: credits in hand, packets to send, their expected outcome at hin
    int          host_credits;
    packet_t     to_send     [$];
    packet_t     sent        [$];
    packet_t     checking    [$];
    packet_t     current;
    int          beat_index;
    bit          sending;
    int          writes_made;
    int          writes_done;

    // Chk answers owed by the command front end model
    int          chk_delay;
    bit          chk_pending;

    // Read packets and fills owed
    rout_t       routs_todo  [$];
    rout_t       routs_out   [$];
    bit [255:0]  m2h_expect  [$];
    bit [6:0]    m2h_tags    [$];
    bit [5:0]    m2h_chunks  [$];
    bit          m2h_lasts   [$];
    int          routs_made;
    int          routs_done;
    int          releases_due [0:NUM_SLOTS-1];
    int          unpins_due   [0:NUM_SLOTS-1];
    merge_t      merges_todo [$];
    merge_t      merges_out  [$];
    packet_t     merge_owner [0:NUM_SLOTS-1];
    bit          m2h_open;
    bit          in_reset;
    bit          offer_cancel;
    bit          fast;
    int          h2m_beats;
    int          m2h_beats;

    // Fill the read pool with fresh data
    task automatic refill(input int slot);
        for (int b = 0; b < BEATS; b++) begin
            mem[slot][b] = random_beat();
        end
        slot_state[slot] = SL_POOL;
    endtask

    task automatic model_reset();
        reserved = 0;
        credits_granted = 0;
        credits_dropped = 0;
        host_credits = 0;
        to_send.delete();
        sent.delete();
        checking.delete();
        routs_todo.delete();
        routs_out.delete();
        m2h_expect.delete();
        m2h_tags.delete();
        m2h_chunks.delete();
        m2h_lasts.delete();
        merges_todo.delete();
        merges_out.delete();
        sending = 1'b0;
        beat_index = 0;
        chk_pending = 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
            pins[s] = 0;
            releases_due[s] = 0;
            unpins_due[s] = 0;
            if (s < WRITE_SLOTS) begin
                slot_state[s] = SL_FREE;
            end else begin
                refill(s);
            end
        end
        read_pipe_valid[0] = 1'b0;
        read_pipe_valid[1] = 1'b0;
    endtask

    // Make one Write chunk with its chk answer
    task automatic make_write();
        packet_t p;
        int kind;
        p.tag = 7'($urandom_range(0, 127));
        p.chunk = 6'($urandom_range(0, 32));
        kind = $urandom_range(0, 99);
        p.keep = (kind >= 8);
        if ($urandom_range(0, 2) == 0) begin
            p.first = 3'd0;
            p.count = 4'd8;
        end else begin
            p.first = 3'($urandom_range(0, 7));
            p.count = 4'($urandom_range(1, 8 - p.first));
        end
        p.flag = (kind >= 8 && kind < 13);
        p.beats = 16 * p.count;
        if (kind >= 13 && kind < 16) begin
            p.beats = p.beats - $urandom_range(1, 15);
        end else if (kind >= 16 && kind < 19) begin
            p.beats = p.beats + $urandom_range(1, 20);
        end
        p.merge = p.keep && !(p.first == 0 && p.count == 8) && ($urandom_range(0, 3) != 0);
        p.copy = $urandom_range(0, 1);
        p.source = 0;
        p.data.delete();
        for (int b = 0; b < p.beats; b++) begin
            p.data.push_back(random_beat());
        end
        to_send.push_back(p);
        writes_made++;
    endtask

    // Make one Read chunk to send from the pool or as zeros
    task automatic make_rout();
        rout_t r;
        r.tag = 7'($urandom_range(0, 127));
        r.chunk = 6'($urandom_range(0, 32));
        r.zero = ($urandom_range(0, 5) == 0);
        r.slot = 0;
        r.release_slot = $urandom_range(0, 1);
        if ($urandom_range(0, 1) == 0) begin
            r.first = 3'd0;
            r.count = 4'd8;
        end else begin
            r.first = 3'($urandom_range(0, 7));
            r.count = 4'($urandom_range(1, 8 - r.first));
        end
        routs_todo.push_back(r);
        routs_made++;
    endtask

    function automatic int pool_slot();
        int picks [$];
        for (int s = FIRST_READ_SLOT; s < NUM_SLOTS; s++) begin
            if (slot_state[s] == SL_POOL && releases_due[s] == 0 && pins[s] == 0) begin
                picks.push_back(s);
            end
        end
        if (picks.size() == 0) begin
            return -1;
        end
        return picks[$urandom_range(0, picks.size() - 1)];
    endfunction

    function automatic int free_write_slot();
        for (int s = 0; s < WRITE_SLOTS; s++) begin
            if (slot_state[s] == SL_FREE) begin
                return s;
            end
        end
        return -1;
    endfunction

    function automatic int free_write_count();
        int n = 0;
        for (int s = 0; s < WRITE_SLOTS; s++) begin
            if (slot_state[s] == SL_FREE) begin
                n++;
            end
        end
        return n;
    endfunction

    // Check a landed chunk and the sectors a fill wrote
    task automatic check_chunk(input packet_t p, input int slot);
        bit ok = 1'b1;
        for (int b = 0; b < 16 * p.count; b++) begin
            if (mem[slot][16*p.first+b] !== p.data[b]) begin
                ok = 1'b0;
            end
        end
        check(ok, $sformatf("chunk tag %0d chunk %0d landed at sector %0d of slot %0d", p.tag, p.chunk, p.first, slot));
    endtask

    // Drive the ports from the models
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (rst) begin
            s_axis_h2m_tvalid <= 1'b0;
            s_axis_h2m_tlast  <= 1'b0;
            chk_rsp_valid     <= 1'b0;
            rout_req_valid    <= 1'b0;
            merge_req_valid   <= 1'b0;
            credit_avail      <= 1'b0;
            hsl_valid         <= 1'b0;
            hbr_rsp_valid     <= 1'b0;
            in_reset          <= 1'b1;
        end else begin
            in_reset <= 1'b0;

            // Buffer: arm a credit while write room lasts
            if (credit_take) begin
                check(credit_avail && cfg_enable, "credit taken while none was armed or while disabled");
                reserved++;
                credits_granted++;
            end
            credit_avail <= credit_take ? 1'b0 :
                            (credit_avail || (free_write_count() > reserved && ($urandom_range(0, 3) != 0 || fast)));
            offer_cancel = 1'b0;
            if (credit_drop) begin
                credits_dropped++;
                if (reserved > 0) begin
                    reserved--;
                end else begin
                    offer_cancel = 1'b1;
                    check(hsl_valid, "reservation returned with none held");
                    slot_state[hsl_slot] = SL_FREE;
                    hsl_valid <= 1'b0;
                end
            end

            // Buffer: offer a reserved slot
            if (offer_cancel) begin
            end else if (hsl_take) begin
                check(hsl_valid, "slot taken while none offered");
                slot_state[hsl_slot] = SL_INTAKE;
                hsl_valid <= 1'b0;
            end else if (!hsl_valid && reserved > 0 && free_write_slot() >= 0) begin
                hsl_slot <= 5'(free_write_slot());
                slot_state[free_write_slot()] = SL_OFFER;
                hsl_valid <= 1'b1;
                reserved--;
            end

            // Buffer: writes and reads at random speed
            hbw_ready <= fast || ($urandom_range(0, 9) < 8);
            hbr_req_ready <= fast || ($urandom_range(0, 9) < 8);
            if (hbw_valid && hbw_ready) begin
                check(slot_state[hbw_slot] == SL_INTAKE || slot_state[hbw_slot] == SL_MERGE,
                      $sformatf("write to slot %0d that is not being filled", hbw_slot));
                mem[hbw_slot][hbw_beat] = hbw_data;
            end
            hbr_rsp_valid <= read_pipe_valid[0];
            hbr_rsp_data  <= read_pipe_data[0];
            read_pipe_valid[0] = hbr_req_valid && hbr_req_ready;
            read_pipe_data[0]  = mem[hbr_req_slot][hbr_req_beat];
            if (hbr_req_valid && hbr_req_ready) begin
                check(slot_state[hbr_req_slot] == SL_SEND || pins[hbr_req_slot] > 0,
                      $sformatf("read of slot %0d that is not being sent", hbr_req_slot));
            end

            // Host: grant credits and send packets in order
            if (h2m_credit) begin
                host_credits++;
            end
            if (s_axis_h2m_tvalid && s_axis_h2m_tready) begin
                if (s_axis_h2m_tlast) begin
                    sending = 1'b0;
                end
            end
            if (!s_axis_h2m_tvalid || s_axis_h2m_tready) begin
                s_axis_h2m_tvalid <= 1'b0;
                if (!sending && host_credits > 0 && to_send.size() > 0 && ($urandom_range(0, 3) != 0 || fast)) begin
                    current = to_send.pop_front();
                    sent.push_back(current);
                    host_credits--;
                    sending = 1'b1;
                    beat_index = 0;
                end
                if (sending && beat_index < current.beats && ($urandom_range(0, 9) != 0 || fast)) begin
                    s_axis_h2m_tvalid <= 1'b1;
                    s_axis_h2m_tdata  <= current.data[beat_index];
                    s_axis_h2m_tid    <= current.tag;
                    s_axis_h2m_tuser  <= {current.flag && (beat_index == current.beats - 1), current.chunk};
                    s_axis_h2m_tlast  <= (beat_index == current.beats - 1);
                    beat_index++;
                end
            end

            // Command model: answer chk within eight cycles
            chk_req_ready <= fast || ($urandom_range(0, 3) != 0);
            chk_rsp_valid <= 1'b0;
            if (chk_req_valid && chk_req_ready) begin
                check(sent.size() > 0, "chk with no packet sent");
                if (sent.size() > 0) begin
                    check(chk_req_tag == sent[0].tag && chk_req_chunk == sent[0].chunk,
                          $sformatf("chk names tag %0d chunk %0d, expected %0d/%0d", chk_req_tag, chk_req_chunk,
                                    sent[0].tag, sent[0].chunk));
                end
                chk_pending = 1'b1;
                chk_delay = fast ? 0 : $urandom_range(0, 6);
            end else if (chk_pending) begin
                if (chk_delay == 0) begin
                    chk_rsp_valid <= 1'b1;
                    chk_rsp_keep  <= sent[0].keep;
                    chk_rsp_first <= sent[0].first;
                    chk_rsp_count <= sent[0].count;
                    checking.push_back(sent.pop_front());
                    chk_pending = 1'b0;
                end else begin
                    chk_delay--;
                end
            end

            // Command model: take each packet's end
            if (hin_valid) begin
                check(checking.size() > 0, "hin with no packet checked");
                if (checking.size() > 0) begin
                    automatic packet_t p = checking.pop_front();
                    automatic bit cut = p.flag || (p.beats != 16 * p.count);
                    writes_done++;
                    if (p.keep) begin
                        check(hin_flag == cut, $sformatf("hin flag %0d for tag %0d chunk %0d, expected %0d", hin_flag,
                                                         p.tag, p.chunk, cut));
                        check(slot_state[hin_slot] == SL_INTAKE, $sformatf("hin names slot %0d not in intake", hin_slot));
                        if (cut) begin
                            releases_due[hin_slot]++;
                            slot_state[hin_slot] = SL_RELEASE;
                        end else begin
                            check_chunk(p, hin_slot);
                            if (p.merge) begin
                                automatic merge_t m;
                                automatic int source = pool_slot();
                                m.slot = hin_slot;
                                m.copy = p.copy && source >= 0;
                                m.source = (source >= 0) ? source : FIRST_READ_SLOT;
                                m.sectors = ~(((8'd1 << p.count) - 8'd1) << p.first);
                                m.first = p.first;
                                m.count = p.count;
                                slot_state[hin_slot] = SL_MERGE;
                                merge_owner[hin_slot] = p;
                                if (m.copy) begin
                                    pins[m.source]++;
                                    unpins_due[m.source]++;
                                    slot_state[m.source] = SL_SEND;
                                end
                                merges_todo.push_back(m);
                            end else begin
                                slot_state[hin_slot] = SL_FREE;
                            end
                        end
                    end
                end
            end

            // Buffer: releases and unpins
            if (hrel_valid) begin
                check(releases_due[hrel_slot] > 0, $sformatf("release of slot %0d not owed", hrel_slot));
                if (releases_due[hrel_slot] > 0) begin
                    releases_due[hrel_slot]--;
                    if (hrel_slot < WRITE_SLOTS) begin
                        slot_state[hrel_slot] = SL_FREE;
                    end else begin
                        refill(hrel_slot);
                    end
                end
            end
            if (unpin_valid) begin
                check(unpins_due[unpin_slot] > 0 && pins[unpin_slot] > 0, $sformatf("unpin of slot %0d not owed", unpin_slot));
                if (pins[unpin_slot] > 0) begin
                    pins[unpin_slot]--;
                    unpins_due[unpin_slot]--;
                end
            end

            // Fills: offer in order, check each when done
            if (merge_req_valid && merge_req_ready) begin
                merges_out.push_back(merges_todo.pop_front());
                merge_req_valid <= 1'b0;
            end else if (!merge_req_valid && merges_todo.size() > 0) begin
                merge_req_valid   <= 1'b1;
                merge_req_slot    <= 5'(merges_todo[0].slot);
                merge_req_copy    <= merges_todo[0].copy;
                merge_req_source  <= 5'(merges_todo[0].source);
                merge_req_sectors <= merges_todo[0].sectors;
            end
            if (merge_done_valid) begin
                check(merges_out.size() > 0, "fill done with none outstanding");
                if (merges_out.size() > 0) begin
                    automatic merge_t m = merges_out.pop_front();
                    automatic packet_t p = merge_owner[m.slot];
                    automatic bit ok = 1'b1;
                    for (int b = 0; b < BEATS; b++) begin
                        automatic bit [255:0] want;
                        if (m.sectors[b/16]) begin
                            want = m.copy ? mem[m.source][b] : 256'd0;
                        end else begin
                            want = p.data[b-16*p.first];
                        end
                        if (mem[m.slot][b] !== want) begin
                            ok = 1'b0;
                        end
                    end
                    check(ok, $sformatf("fill of slot %0d sectors %02x copy %0d", m.slot, m.sectors, m.copy));
                    slot_state[m.slot] = SL_FREE;
                    if (m.copy) begin
                        slot_state[m.source] = SL_POOL;
                    end
                end
            end

            // Read packets: offer in order from the pool or as zeros
            if (rout_req_valid && rout_req_ready) begin
                automatic rout_t r = routs_todo.pop_front();
                routs_out.push_back(r);
                rout_req_valid <= 1'b0;
                for (int b = 16 * r.first; b < 16 * (r.first + r.count); b++) begin
                    m2h_expect.push_back(r.zero ? 256'd0 : mem[r.slot][b]);
                    m2h_tags.push_back(r.tag);
                    m2h_chunks.push_back(r.chunk);
                    m2h_lasts.push_back(b == 16 * (r.first + r.count) - 1);
                end
            end else if (!rout_req_valid && routs_todo.size() > 0 && ($urandom_range(0, 3) == 0 || in_reset || fast)) begin
                automatic int source = pool_slot();
                if (routs_todo[0].zero || source >= 0) begin
                    if (!routs_todo[0].zero) begin
                        routs_todo[0].slot = source;
                        slot_state[source] = SL_SEND;
                        if (routs_todo[0].release_slot) begin
                            releases_due[source]++;
                        end else begin
                            pins[source]++;
                            unpins_due[source]++;
                        end
                    end
                    rout_req_valid   <= 1'b1;
                    rout_req_tag     <= routs_todo[0].tag;
                    rout_req_chunk   <= routs_todo[0].chunk;
                    rout_req_zero    <= routs_todo[0].zero;
                    rout_req_slot    <= 5'(routs_todo[0].slot);
                    rout_req_release <= routs_todo[0].release_slot;
                    rout_req_first   <= routs_todo[0].first;
                    rout_req_count   <= routs_todo[0].count;
                end
            end

            // Read packets: compare every beat, then the done
            m_axis_m2h_tready <= fast || ($urandom_range(0, 9) < 7);
            if (m_axis_m2h_tvalid && m_axis_m2h_tready) begin
                check(m2h_expect.size() > 0, "M2H beat with none expected");
                if (m2h_expect.size() > 0) begin
                    check(m_axis_m2h_tdata === m2h_expect[0] && m_axis_m2h_tid == m2h_tags[0] &&
                          m_axis_m2h_tuser == m2h_chunks[0] && m_axis_m2h_tlast == m2h_lasts[0],
                          $sformatf("M2H beat of tag %0d chunk %0d", m2h_tags[0], m2h_chunks[0]));
                    void'(m2h_expect.pop_front());
                    void'(m2h_tags.pop_front());
                    void'(m2h_chunks.pop_front());
                    void'(m2h_lasts.pop_front());
                end
            end
            if (rout_done_valid) begin
                check(routs_out.size() > 0, "packet done with none outstanding");
                if (routs_out.size() > 0) begin
                    automatic rout_t r = routs_out.pop_front();
                    check(rout_done_tag == r.tag, $sformatf("packet done tag %0d, expected %0d", rout_done_tag, r.tag));
                    if (!r.zero && !r.release_slot) begin
                        slot_state[r.slot] = SL_POOL;
                    end
                    routs_done++;
                end
            end
        end
    end

    // Feed new work while the run lasts
    always @(posedge clk) begin
        if (!rst) begin
            if (writes_made < WRITES && to_send.size() < 8) begin
                make_write();
            end
            if (routs_made < ROUTS && (routs_todo.size() < 4 || in_reset)) begin
                make_rout();
            end
        end
    end

    // Count beats on both streams
    always @(posedge clk) begin
        if (!rst) begin
            if (s_axis_h2m_tvalid && s_axis_h2m_tready) h2m_beats++;
            if (m_axis_m2h_tvalid && m_axis_m2h_tready) m2h_beats++;
        end
    end

    // Measure the 16-cycle rules independently of the bound checker
    int h2m_stall = 0;
    int m2h_gap = 0;
    int worst_stall = 0;
    int worst_gap = 0;
    real h2m_rate = 0.0;
    real m2h_rate = 0.0;

    always @(posedge clk) begin
        if (rst) begin
            h2m_stall <= 0;
            m2h_gap <= 0;
            m2h_open <= 1'b0;
        end else begin
            h2m_stall <= (s_axis_h2m_tvalid && !s_axis_h2m_tready) ? h2m_stall + 1 : 0;
            if (m_axis_m2h_tvalid && m_axis_m2h_tready) begin
                m2h_open <= !m_axis_m2h_tlast;
            end
            m2h_gap <= (m2h_open && !m_axis_m2h_tvalid) ? m2h_gap + 1 : 0;
            if (h2m_stall > worst_stall) worst_stall <= h2m_stall;
            if (m2h_gap > worst_gap) worst_gap <= m2h_gap;
        end
    end

    // Run: traffic, a reset in mid-traffic, traffic to the end
    initial begin
        int seed;
        if ($value$plusargs("seed=%d", seed)) begin
            void'($urandom(seed));
        end
        cfg_enable = 1'b1;
        cfg_lbads = 4'd9;
        fast = 1'b0;
        h2m_beats = 0;
        m2h_beats = 0;
        m_axis_m2h_tready = 1'b0;
        hbw_ready = 1'b0;
        hbr_req_ready = 1'b0;
        chk_req_ready = 1'b0;
        writes_made = 0;
        writes_done = 0;
        routs_made = 0;
        routs_done = 0;
        model_reset();
        repeat (4) @(posedge clk);
        rst <= 1'b0;
        $display("tb_hdata: traffic started");

        // Reset in mid-traffic, then an access in the first cycle after it
        wait (cycle >= RESET_AT);
        @(posedge clk);
        rst <= 1'b1;
        repeat (RESET_LEN) @(posedge clk);
        check(!s_axis_h2m_tready && !m_axis_m2h_tvalid && !h2m_credit, "quiet in reset");
        model_reset();
        writes_made = writes_done;
        routs_made = routs_done;
        rst <= 1'b0;
        $display("tb_hdata: reset in mid-traffic done at cycle %0d, %0d chunks in and %0d packets out so far", cycle,
                 writes_done, routs_done);

        // Disable for a while: no credit may be granted
        repeat (200) @(posedge clk);
        cfg_enable = 1'b0;
        repeat (300) @(posedge clk);
        cfg_enable = 1'b1;

        wait ((writes_done >= WRITES && routs_done >= ROUTS && merges_out.size() == 0 && merges_todo.size() == 0) ||
              cycle >= WATCHDOG);
        repeat (50) @(posedge clk);

        // Stream whole chunks with no backpressure and measure both directions
        begin
            automatic int start_cycle;
            automatic int h2m_start;
            automatic int m2h_start;
            fast = 1'b1;
            repeat (20) @(posedge clk);
            h2m_start = h2m_beats;
            m2h_start = m2h_beats;
            start_cycle = cycle;
            for (int n = 0; n < STREAM_CHUNKS; n++) begin
                automatic packet_t p;
                automatic rout_t r;
                p.tag = 7'(n);
                p.chunk = 6'(n % 33);
                p.keep = 1'b1;
                p.first = 3'd0;
                p.count = 4'd8;
                p.flag = 1'b0;
                p.beats = BEATS;
                p.merge = 1'b0;
                p.copy = 1'b0;
                p.source = 0;
                p.data.delete();
                for (int b = 0; b < BEATS; b++) begin
                    p.data.push_back(random_beat());
                end
                to_send.push_back(p);
                r.tag = 7'(n);
                r.chunk = 6'(n % 33);
                r.zero = 1'b0;
                r.slot = 0;
                r.release_slot = 1'b0;
                r.first = 3'd0;
                r.count = 4'd8;
                routs_todo.push_back(r);
            end
            writes_made += STREAM_CHUNKS;
            routs_made += STREAM_CHUNKS;
            wait ((writes_done >= WRITES + STREAM_CHUNKS && routs_done >= ROUTS + STREAM_CHUNKS) || cycle >= WATCHDOG);
            h2m_rate = real'(h2m_beats - h2m_start) / real'(cycle - start_cycle);
            m2h_rate = real'(m2h_beats - m2h_start) / real'(cycle - start_cycle);
            check(h2m_rate >= 0.8, $sformatf("H2M at least 0.8 beat a cycle on whole chunks (%0.3f)", h2m_rate));
            check(m2h_rate >= 0.8, $sformatf("M2H at least 0.8 beat a cycle on whole chunks (%0.3f)", m2h_rate));
            fast = 1'b0;
        end
        repeat (50) @(posedge clk);
        check(cycle < WATCHDOG, $sformatf("finished before the watchdog (%0d chunks, %0d packets)", writes_done, routs_done));
        check(m2h_expect.size() == 0, "every M2H beat arrived");
        check(worst_stall <= 16, $sformatf("H2M tready low at most 16 cycles (worst %0d)", worst_stall));
        check(worst_gap <= 16, $sformatf("M2H tvalid low at most 16 cycles inside a packet (worst %0d)", worst_gap));
        for (int s = 0; s < NUM_SLOTS; s++) begin
            check(releases_due[s] == 0 && unpins_due[s] == 0, $sformatf("slot %0d released and unpinned as owed", s));
        end
        $display("tb_hdata: %0d chunks in, %0d packets out, %0d credits, %0d dropped, worst stall %0d, worst gap %0d",
                 writes_done, routs_done, credits_granted, credits_dropped, worst_stall, worst_gap);
        $display("tb_hdata: streaming whole chunks, H2M %0.3f and M2H %0.3f beats a cycle", h2m_rate, m2h_rate);
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
