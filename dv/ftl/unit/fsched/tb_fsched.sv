// FTL flash scheduler unit test
`include "rnv_ftl_defs.vh"

module tb_fsched;

    localparam NUM_SLOTS = 32;
    localparam BEATS = 128;
    localparam NUM_DIES = 16;
    localparam NUM_OPS = 32;
    localparam PAGES = 16;
    localparam RANDOM_REQS = 500;
    localparam WATCHDOG = 2000000;

    localparam P_HRD = 0;
    localparam P_MRD = 1;
    localparam P_GOP = 2;
    localparam P_PG = 3;

    localparam K_READ = 0;
    localparam K_PROG = 1;
    localparam K_ERASE = 2;

    localparam [`RNV_FTL_META_W-1:0] PAD_META = {`RNV_FTL_KIND_PAD, 48'h0, 32'h0};

    reg clk = 1'b0;
    reg rst = 1'b1;

    always #1 clk = ~clk;

    // Flash commands and data
    wire                                m_flash_cmd_valid;
    reg                                 m_flash_cmd_ready;
    wire [      `RNV_FTL_OP_ID_W-1:0]   m_flash_cmd_id;
    wire [        `RNV_FTL_FOP_W-1:0]   m_flash_cmd_op;
    wire [        `RNV_FTL_DIE_W-1:0]   m_flash_cmd_die;
    wire [         `RNV_FTL_SB_W-1:0]   m_flash_cmd_block;
    wire [       `RNV_FTL_PAGE_W-1:0]   m_flash_cmd_page;
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0]  m_flash_cmd_units;
    wire                                m_axis_fprog_tvalid;
    reg                                 m_axis_fprog_tready;
    wire [       `RNV_FTL_DATA_W-1:0]   m_axis_fprog_tdata;
    wire [      `RNV_FTL_OP_ID_W-1:0]   m_axis_fprog_tid;
    wire [       `RNV_FTL_UNIT_W-1:0]   m_axis_fprog_tdest;
    wire [ `RNV_FTL_FPROG_USER_W-1:0]   m_axis_fprog_tuser;
    wire                                m_axis_fprog_tlast;
    reg                                 s_axis_fread_tvalid;
    wire                                s_axis_fread_tready;
    reg  [       `RNV_FTL_DATA_W-1:0]   s_axis_fread_tdata;
    reg  [      `RNV_FTL_OP_ID_W-1:0]   s_axis_fread_tid;
    reg  [       `RNV_FTL_UNIT_W-1:0]   s_axis_fread_tdest;
    reg  [ `RNV_FTL_FREAD_USER_W-1:0]   s_axis_fread_tuser;
    reg                                 s_axis_fread_tlast;
    reg                                 s_flash_done_valid;
    wire                                s_flash_done_ready;
    reg  [      `RNV_FTL_OP_ID_W-1:0]   s_flash_done_id;
    reg  [        `RNV_FTL_FST_W-1:0]   s_flash_done_status;
    wire                                fsched_idle;
    reg                                 pace_valid;
    reg                                 pace_on;

    // Requesters
    reg                                 hrd_req_valid;
    wire                                hrd_req_ready;
    reg  [      `RNV_FTL_PPAGE_W-1:0]   hrd_req_page;
    reg  [`RNV_FTL_UNITS_PER_PAGE-1:0]  hrd_req_units;
    reg  [                      19:0]   hrd_req_slots;
    reg  [                       7:0]   hrd_req_sectors;
    wire                                hrd_rsp_valid;
    wire [       `RNV_FTL_SLOT_W-1:0]   hrd_rsp_slot;
    wire [        `RNV_FTL_RST_W-1:0]   hrd_rsp_dstat;
    reg                                 mrd_req_valid;
    wire                                mrd_req_ready;
    reg  [        `RNV_FTL_PPN_W-1:0]   mrd_req_ppn;
    reg  [       `RNV_FTL_SLOT_W-1:0]   mrd_req_slot;
    wire                                mrd_rsp_valid;
    wire [       `RNV_FTL_SLOT_W-1:0]   mrd_rsp_slot;
    wire [        `RNV_FTL_RST_W-1:0]   mrd_rsp_dstat;
    wire [        `RNV_FTL_RST_W-1:0]   mrd_rsp_mstat;
    wire [       `RNV_FTL_META_W-1:0]   mrd_rsp_meta;
    reg                                 gop_req_valid;
    wire                                gop_req_ready;
    reg  [        `RNV_FTL_FOP_W-1:0]   gop_req_op;
    reg                                 gop_req_raw;
    reg  [      `RNV_FTL_PPAGE_W-1:0]   gop_req_page;
    reg  [`RNV_FTL_UNITS_PER_PAGE-1:0]  gop_req_units;
    reg  [                      19:0]   gop_req_slots;
    reg  [                      31:0]   gop_req_name;
    wire                                gop_rsp_valid;
    wire [       `RNV_FTL_SLOT_W-1:0]   gop_rsp_slot;
    wire [        `RNV_FTL_RST_W-1:0]   gop_rsp_dstat;
    wire [        `RNV_FTL_RST_W-1:0]   gop_rsp_mstat;
    wire [       `RNV_FTL_META_W-1:0]   gop_rsp_meta;
    wire                                gop_done_valid;
    wire [        `RNV_FTL_DIE_W-1:0]   gop_done_die;
    wire [        `RNV_FTL_FST_W-1:0]   gop_done_status;
    reg                                 pg_req_valid;
    wire                                pg_req_ready;
    reg  [      `RNV_FTL_PPAGE_W-1:0]   pg_req_page;
    reg  [                      19:0]   pg_req_slots;
    reg  [`RNV_FTL_UNITS_PER_PAGE-1:0]  pg_req_pads;
    reg  [     `RNV_FTL_STREAM_W-1:0]   pg_req_stream;
    wire                                pg_done_valid;
    wire [      `RNV_FTL_PPAGE_W-1:0]   pg_done_page;
    wire [        `RNV_FTL_FST_W-1:0]   pg_done_status;
    wire                                meta_rd_valid;
    wire [       `RNV_FTL_SLOT_W-1:0]   meta_rd_slot;
    reg  [       `RNV_FTL_META_W-1:0]   meta_rd_data;

    // Buffer ports
    wire                                fbw_valid;
    reg                                 fbw_ready;
    wire [       `RNV_FTL_SLOT_W-1:0]   fbw_slot;
    wire [       `RNV_FTL_BEAT_W-1:0]   fbw_beat;
    wire [       `RNV_FTL_DATA_W-1:0]   fbw_data;
    wire                                fbr_req_valid;
    reg                                 fbr_req_ready;
    wire [       `RNV_FTL_SLOT_W-1:0]   fbr_req_slot;
    wire [       `RNV_FTL_BEAT_W-1:0]   fbr_req_beat;
    reg                                 fbr_rsp_valid;
    reg  [       `RNV_FTL_DATA_W-1:0]   fbr_rsp_data;

    rnv_ftl_fsched u_dut (
        .clk                 (clk),
        .rst                 (rst),
        .m_flash_cmd_valid   (m_flash_cmd_valid),
        .m_flash_cmd_ready   (m_flash_cmd_ready),
        .m_flash_cmd_id      (m_flash_cmd_id),
        .m_flash_cmd_op      (m_flash_cmd_op),
        .m_flash_cmd_die     (m_flash_cmd_die),
        .m_flash_cmd_block   (m_flash_cmd_block),
        .m_flash_cmd_page    (m_flash_cmd_page),
        .m_flash_cmd_units   (m_flash_cmd_units),
        .m_axis_fprog_tvalid (m_axis_fprog_tvalid),
        .m_axis_fprog_tready (m_axis_fprog_tready),
        .m_axis_fprog_tdata  (m_axis_fprog_tdata),
        .m_axis_fprog_tid    (m_axis_fprog_tid),
        .m_axis_fprog_tdest  (m_axis_fprog_tdest),
        .m_axis_fprog_tuser  (m_axis_fprog_tuser),
        .m_axis_fprog_tlast  (m_axis_fprog_tlast),
        .s_axis_fread_tvalid (s_axis_fread_tvalid),
        .s_axis_fread_tready (s_axis_fread_tready),
        .s_axis_fread_tdata  (s_axis_fread_tdata),
        .s_axis_fread_tid    (s_axis_fread_tid),
        .s_axis_fread_tdest  (s_axis_fread_tdest),
        .s_axis_fread_tuser  (s_axis_fread_tuser),
        .s_axis_fread_tlast  (s_axis_fread_tlast),
        .s_flash_done_valid  (s_flash_done_valid),
        .s_flash_done_ready  (s_flash_done_ready),
        .s_flash_done_id     (s_flash_done_id),
        .s_flash_done_status (s_flash_done_status),
        .fsched_idle         (fsched_idle),
        .pace_valid          (pace_valid),
        .pace_on             (pace_on),
        .hrd_req_valid       (hrd_req_valid),
        .hrd_req_ready       (hrd_req_ready),
        .hrd_req_page        (hrd_req_page),
        .hrd_req_units       (hrd_req_units),
        .hrd_req_slots       (hrd_req_slots),
        .hrd_req_sectors     (hrd_req_sectors),
        .hrd_rsp_valid       (hrd_rsp_valid),
        .hrd_rsp_slot        (hrd_rsp_slot),
        .hrd_rsp_dstat       (hrd_rsp_dstat),
        .mrd_req_valid       (mrd_req_valid),
        .mrd_req_ready       (mrd_req_ready),
        .mrd_req_ppn         (mrd_req_ppn),
        .mrd_req_slot        (mrd_req_slot),
        .mrd_rsp_valid       (mrd_rsp_valid),
        .mrd_rsp_slot        (mrd_rsp_slot),
        .mrd_rsp_dstat       (mrd_rsp_dstat),
        .mrd_rsp_mstat       (mrd_rsp_mstat),
        .mrd_rsp_meta        (mrd_rsp_meta),
        .gop_req_valid       (gop_req_valid),
        .gop_req_ready       (gop_req_ready),
        .gop_req_op          (gop_req_op),
        .gop_req_raw         (gop_req_raw),
        .gop_req_page        (gop_req_page),
        .gop_req_units       (gop_req_units),
        .gop_req_slots       (gop_req_slots),
        .gop_req_name        (gop_req_name),
        .gop_rsp_valid       (gop_rsp_valid),
        .gop_rsp_slot        (gop_rsp_slot),
        .gop_rsp_dstat       (gop_rsp_dstat),
        .gop_rsp_mstat       (gop_rsp_mstat),
        .gop_rsp_meta        (gop_rsp_meta),
        .gop_done_valid      (gop_done_valid),
        .gop_done_die        (gop_done_die),
        .gop_done_status     (gop_done_status),
        .fbw_valid           (fbw_valid),
        .fbw_ready           (fbw_ready),
        .fbw_slot            (fbw_slot),
        .fbw_beat            (fbw_beat),
        .fbw_data            (fbw_data),
        .fbr_req_valid       (fbr_req_valid),
        .fbr_req_ready       (fbr_req_ready),
        .fbr_req_slot        (fbr_req_slot),
        .fbr_req_beat        (fbr_req_beat),
        .fbr_rsp_valid       (fbr_rsp_valid),
        .fbr_rsp_data        (fbr_rsp_data),
        .pg_req_valid        (pg_req_valid),
        .pg_req_ready        (pg_req_ready),
        .pg_req_page         (pg_req_page),
        .pg_req_slots        (pg_req_slots),
        .pg_req_pads         (pg_req_pads),
        .pg_req_stream       (pg_req_stream),
        .pg_done_valid       (pg_done_valid),
        .pg_done_page        (pg_done_page),
        .pg_done_status      (pg_done_status),
        .meta_rd_valid       (meta_rd_valid),
        .meta_rd_slot        (meta_rd_slot),
        .meta_rd_data        (meta_rd_data)
    );

    // Results
    int passed;
    int failed;
    int cycle;

    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            if (failed <= 20) begin
                $display("[%0d] FAIL: %s", cycle, what);
            end
        end
    endtask

    // Beat contents from a seed; seed 0 is the zero pad
    function automatic [255:0] pattern(input int seed, input int beat);
        bit [255:0] value;
        for (int w = 0; w < 8; w++) begin
            value[w*32+:32] = (seed * 32'h9E37_79B1) ^ (beat * 32'h85EB_CA6B) ^ (w * 32'hC2B2_AE35) ^ 32'h2545_F491;
        end
        return (seed == 0) ? 256'h0 : value;
    endfunction

    function automatic int flash_key(input int die, input int block, input int page, input int unit);
        return (((die * 1024) + block) * 4096 + page) * 4 + unit;
    endfunction

    function automatic int page_key(input int die, input int block, input int page);
        return ((die * 1024) + block) * 4096 + page;
    endfunction

    function automatic [`RNV_FTL_PPAGE_W-1:0] page_addr(input int die, input int block, input int page);
        return {block[9:0], page[11:0], die[3:0]};
    endfunction

    // Requests, from each port
    typedef struct {
        int        port;
        int        kind;
        bit        raw;
        bit        gc_stream;
        int        die;
        int        block;
        int        page;
        bit [3:0]  units;
        int        slots[4];
        bit [7:0]  sectors;
        bit [31:0] name;
        int        pre_seed[4];
        bit        accepted;
        bit        issued;
        int        op_id;
        int        rsp_due;
        int        next_unit;
        bit        finished;
    } req_t;

    req_t reqs[$];
    int port_queue[4][$];
    int accepted_order[4][NUM_DIES][$];
    int issue_log[$];
    int prog_fail_every;

    // Buffer model
    bit [255:0] slot_mem[NUM_SLOTS][BEATS];
    bit [95:0] slot_meta[NUM_SLOTS];
    bit slot_busy[NUM_SLOTS];
    bit [255:0] fbr_data_pipe[2];
    bit fbr_valid_pipe[2];
    int fbw_pct;
    int fbr_pct;

    // Flash model state
    int flash_seed[int];
    bit [95:0] flash_meta[int];
    bit [1:0] flash_dstat[int];
    bit [1:0] flash_mstat[int];
    bit page_done[int];
    int next_page[int];
    int block_users[int];
    bit block_dead[int];
    int last_prog_page[int];

    typedef struct {
        int       id;
        int       op;
        int       die;
        int       block;
        int       page;
        bit [3:0] units;
        int       wait_cycles;
        bit       data_done;
        int       req;
    } bop_t;

    bop_t die_q[NUM_DIES][$];
    bit in_use[NUM_OPS];
    int id_req[NUM_OPS];
    int prog_q[$];
    int prog_unit;
    int prog_beat;
    int cmd_pct;
    bit cmd_stall;
    int read_pkts[$];
    int read_pkt_unit[$];
    int read_beat;
    bit read_active;
    int done_ids[$];
    int done_status_q[$];
    int done_gap;
    bit bop_read_sent[NUM_OPS];
    int read_pkts_left[NUM_OPS];
    bit [255:0] prog_expect_meta;

    // Free slots, never two requests on one slot
    function automatic int take_slot();
        int picks[$];
        for (int s = 0; s < NUM_SLOTS; s++) begin
            if (!slot_busy[s]) begin
                picks.push_back(s);
            end
        end
        if (picks.size() == 0) begin
            return -1;
        end
        return picks[$urandom_range(0, picks.size() - 1)];
    endfunction

    function automatic int free_slots();
        int count = 0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
            count += !slot_busy[s];
        end
        return count;
    endfunction

    task automatic fill_slot(input int slot, input int seed);
        for (int b = 0; b < BEATS; b++) begin
            slot_mem[slot][b] = pattern(seed, b);
        end
    endtask

    function automatic int block_id(input int die, input int block);
        return die * 1024 + block;
    endfunction

    // Request builders
    function automatic int add_req(input req_t r);
        r.accepted = 0;
        r.issued = 0;
        r.op_id = -1;
        r.next_unit = 0;
        while (r.next_unit < 3 && !r.units[r.next_unit]) begin
            r.next_unit++;
        end
        r.finished = 0;
        reqs.push_back(r);
        port_queue[r.port].push_back(reqs.size() - 1);
        block_users[block_id(r.die, r.block)] = block_users.exists(block_id(r.die, r.block))
                                              ? block_users[block_id(r.die, r.block)] + 1 : 1;
        return reqs.size() - 1;
    endfunction

    task automatic new_program(input int die, input int block, input bit gc_stream, input bit raw,
                               input bit [3:0] pads);
        req_t r;
        int key = block_id(die, block);
        r = '{default: 0};
        r.port = raw ? P_GOP : P_PG;
        r.kind = K_PROG;
        r.raw = raw;
        r.gc_stream = gc_stream;
        r.die = die;
        r.block = block;
        r.page = next_page.exists(key) ? next_page[key] : 0;
        next_page[key] = r.page + 1;
        r.units = raw ? ~pads : 4'hF;
        r.name = $urandom;
        r.sectors = 8'hFF;
        for (int u = 0; u < 4; u++) begin
            r.slots[u] = 0;
            if (!pads[u]) begin
                r.slots[u] = take_slot();
                slot_busy[r.slots[u]] = 1;
                r.pre_seed[u] = $urandom_range(1, 32'h7FFF_FFFF);
                fill_slot(r.slots[u], r.pre_seed[u]);
                slot_meta[r.slots[u]] = {gc_stream ? `RNV_FTL_KIND_DATA : `RNV_FTL_KIND_MAP, 16'h0,
                                         $urandom, $urandom};
            end
        end
        if (!raw) begin
            r.units = ~pads;
        end
        void'(add_req(r));
    endtask

    task automatic new_read(input int port, input int die, input int block, input int page,
                            input bit [3:0] units, input bit [7:0] sectors, input bit raw);
        req_t r;
        r = '{default: 0};
        r.port = port;
        r.kind = K_READ;
        r.raw = raw;
        r.die = die;
        r.block = block;
        r.page = page;
        r.units = units;
        r.sectors = sectors;
        for (int u = 0; u < 4; u++) begin
            r.slots[u] = 0;
            if (units[u]) begin
                r.slots[u] = take_slot();
                slot_busy[r.slots[u]] = 1;
                r.pre_seed[u] = $urandom_range(1, 32'h7FFF_FFFF);
                fill_slot(r.slots[u], r.pre_seed[u]);
            end
        end
        void'(add_req(r));
    endtask

    task automatic new_erase(input int die, input int block, input bit raw);
        req_t r;
        r = '{default: 0};
        r.port = P_GOP;
        r.kind = K_ERASE;
        r.raw = raw;
        r.die = die;
        r.block = block;
        r.page = 0;
        r.units = 4'h0;
        void'(add_req(r));
        next_page[block_id(die, block)] = 0;
    endtask

    function automatic bit [19:0] pack_slots(input req_t r);
        return {r.slots[3][4:0], r.slots[2][4:0], r.slots[1][4:0], r.slots[0][4:0]};
    endfunction

    // Drive each port from its queue
    int drive_req[4];
    int req_pct;

    task automatic drive_ports();
        for (int p = 0; p < 4; p++) begin
            if (drive_req[p] < 0 && port_queue[p].size() != 0 && $urandom_range(0, 99) < req_pct) begin
                drive_req[p] = port_queue[p].pop_front();
            end
        end
        hrd_req_valid <= drive_req[P_HRD] >= 0;
        mrd_req_valid <= drive_req[P_MRD] >= 0;
        gop_req_valid <= drive_req[P_GOP] >= 0;
        pg_req_valid <= drive_req[P_PG] >= 0;
        if (drive_req[P_HRD] >= 0) begin
            req_t r = reqs[drive_req[P_HRD]];
            hrd_req_page <= page_addr(r.die, r.block, r.page);
            hrd_req_units <= r.units;
            hrd_req_slots <= pack_slots(r);
            hrd_req_sectors <= r.sectors;
        end
        if (drive_req[P_MRD] >= 0) begin
            req_t r = reqs[drive_req[P_MRD]];
            int unit = 0;
            for (int u = 0; u < 4; u++) begin
                if (r.units[u]) begin
                    unit = u;
                end
            end
            mrd_req_ppn <= {page_addr(r.die, r.block, r.page), unit[1:0]};
            mrd_req_slot <= r.slots[unit][4:0];
        end
        if (drive_req[P_GOP] >= 0) begin
            req_t r = reqs[drive_req[P_GOP]];
            gop_req_op <= (r.kind == K_READ) ? `RNV_FTL_FOP_READ
                        : (r.kind == K_PROG) ? `RNV_FTL_FOP_PROGRAM : `RNV_FTL_FOP_ERASE;
            gop_req_raw <= r.raw;
            gop_req_page <= page_addr(r.die, r.block, r.page);
            gop_req_units <= r.units;
            gop_req_slots <= pack_slots(r);
            gop_req_name <= r.name;
        end
        if (drive_req[P_PG] >= 0) begin
            req_t r = reqs[drive_req[P_PG]];
            pg_req_page <= page_addr(r.die, r.block, r.page);
            pg_req_slots <= pack_slots(r);
            pg_req_pads <= ~r.units;
            pg_req_stream <= r.gc_stream ? `RNV_FTL_STREAM_GC : `RNV_FTL_STREAM_HOST;
        end
    endtask

    task automatic note_accept(input int p, input bit ready);
        if (ready && drive_req[p] >= 0) begin
            reqs[drive_req[p]].accepted = 1;
            accepted_order[p][reqs[drive_req[p]].die].push_back(drive_req[p]);
            drive_req[p] = -1;
        end
    endtask

    // Match a command to its request, in acceptance order per die and port
    task automatic note_command();
        int found = -1;
        for (int p = 0; p < 4 && found < 0; p++) begin
            int d = m_flash_cmd_die;
            for (int i = 0; i < accepted_order[p][d].size() && found < 0; i++) begin
                req_t r = reqs[accepted_order[p][d][i]];
                bit [1:0] op = (r.kind == K_READ) ? `RNV_FTL_FOP_READ
                             : (r.kind == K_PROG) ? `RNV_FTL_FOP_PROGRAM : `RNV_FTL_FOP_ERASE;
                if (op == m_flash_cmd_op && r.block == m_flash_cmd_block
                        && (r.kind == K_ERASE || r.page == m_flash_cmd_page)
                        && (r.kind != K_READ || r.units == m_flash_cmd_units)) begin
                    found = accepted_order[p][d][i];
                    check(i == 0, $sformatf("die %0d port %0d: command out of acceptance order", d, p));
                    accepted_order[p][d].delete(i);
                end
            end
        end
        check(found >= 0, $sformatf("command id %0d op %0d die %0d block %0d page %0d matches no request",
                                    m_flash_cmd_id, m_flash_cmd_op, m_flash_cmd_die, m_flash_cmd_block,
                                    m_flash_cmd_page));
        if (found >= 0) begin
            bop_t b;
            reqs[found].issued = 1;
            reqs[found].op_id = m_flash_cmd_id;
            check(reqs[found].kind != K_ERASE || (m_flash_cmd_page == 0 && m_flash_cmd_units == 0),
                  "erase command fields");
            check(reqs[found].kind != K_PROG || m_flash_cmd_units == 4'hF, "program command units");
            issue_log.push_back(found);
            check(!in_use[m_flash_cmd_id], "operation id reused while in use");
            check(die_q[m_flash_cmd_die].size() < 2, "more than two operations on a die");
            in_use[m_flash_cmd_id] = 1;
            id_req[m_flash_cmd_id] = found;
            b.id = m_flash_cmd_id;
            b.op = reqs[found].kind;
            b.die = m_flash_cmd_die;
            b.block = m_flash_cmd_block;
            b.page = m_flash_cmd_page;
            b.units = m_flash_cmd_units;
            b.wait_cycles = $urandom_range(0, 40);
            b.data_done = 0;
            b.req = found;
            if (b.op == K_ERASE) begin
                foreach (in_use[i]) begin
                    if (in_use[i] && i != m_flash_cmd_id && reqs[id_req[i]].die == b.die
                            && reqs[id_req[i]].block == b.block) begin
                        check(0, "erase of a block that an operation in use names");
                    end
                end
            end
            if (b.op == K_PROG) begin
                int bkey = block_id(b.die, b.block);
                check(!last_prog_page.exists(bkey) || b.page > last_prog_page[bkey],
                      $sformatf("die %0d block %0d: page %0d programmed out of order", b.die, b.block, b.page));
                last_prog_page[bkey] = b.page;
                prog_q.push_back(m_flash_cmd_id);
            end
            if (b.op == K_ERASE) begin
                last_prog_page.delete(block_id(b.die, b.block));
            end
            if (b.op == K_READ) begin
                bop_read_sent[b.id] = 0;
            end
            die_q[m_flash_cmd_die].push_back(b);
        end
    endtask

    // Program data, in command order, checked against the slots
    task automatic note_prog_beat();
        int id;
        req_t r;
        bit [255:0] want;
        check(prog_q.size() != 0 && m_axis_fprog_tid == prog_q[0], "program data out of command order");
        if (prog_q.size() == 0) begin
            return;
        end
        id = prog_q[0];
        r = reqs[id_req[id]];
        check(m_axis_fprog_tdest == prog_unit[1:0], "program packet unit");
        want = r.units[prog_unit] ? slot_mem[r.slots[prog_unit]][prog_beat] : 256'h0;
        check(m_axis_fprog_tdata == want, $sformatf("program data id %0d unit %0d beat %0d: %h, want %h (slot %0d, units %b)",
                                                    id, prog_unit, prog_beat, m_axis_fprog_tdata[31:0], want[31:0],
                                                    r.slots[prog_unit], r.units));
        check(m_axis_fprog_tlast == (prog_beat == BEATS - 1), "program packet length");
        if (m_axis_fprog_tlast) begin
            bit [95:0] meta = !r.units[prog_unit] ? PAD_META
                            : r.raw ? {`RNV_FTL_KIND_RAW, 48'h0, r.name}
                            : slot_meta[r.slots[prog_unit]];
            int key = flash_key(r.die, r.block, r.page, prog_unit);
            check(m_axis_fprog_tuser == meta, $sformatf("program metadata id %0d unit %0d", id, prog_unit));
            flash_seed[key] = r.units[prog_unit] ? r.pre_seed[prog_unit] : 0;
            flash_meta[key] = meta;
            flash_dstat[key] = $urandom_range(0, 1);
            flash_mstat[key] = $urandom_range(0, 1);
            prog_beat = 0;
            prog_unit++;
            if (prog_unit == 4) begin
                prog_unit = 0;
                void'(prog_q.pop_front());
                for (int d = 0; d < NUM_DIES; d++) begin
                    foreach (die_q[d][i]) begin
                        if (die_q[d][i].id == id) begin
                            die_q[d][i].data_done = 1;
                        end
                    end
                end
            end
        end else begin
            prog_beat++;
        end
    endtask

    // Run the head operation of each die
    task automatic run_dies();
        for (int d = 0; d < NUM_DIES; d++) begin
            if (die_q[d].size() != 0) begin
                if (die_q[d][0].wait_cycles > 0) begin
                    die_q[d][0].wait_cycles--;
                end else begin
                    bop_t b = die_q[d][0];
                    if (b.op == K_READ) begin
                        if (!bop_read_sent[b.id]) begin
                            bop_read_sent[b.id] = 1;
                            read_pkts_left[b.id] = 0;
                            for (int u = 0; u < 4; u++) begin
                                if (b.units[u]) begin
                                    read_pkts.push_back(b.id);
                                    read_pkt_unit.push_back(u);
                                    read_pkts_left[b.id]++;
                                end
                            end
                        end else if (read_pkts_left[b.id] == 0) begin
                            done_ids.push_back(b.id);
                            done_status_q.push_back(`RNV_FTL_FST_DONE);
                            void'(die_q[d].pop_front());
                        end
                    end else if (b.op == K_PROG) begin
                        if (b.data_done) begin
                            int status = `RNV_FTL_FST_DONE;
                            if (prog_fail_every != 0 && $urandom_range(1, prog_fail_every) == 1) begin
                                status = `RNV_FTL_FST_PROG_FAIL;
                            end
                            done_ids.push_back(b.id);
                            done_status_q.push_back(status);
                            void'(die_q[d].pop_front());
                        end
                    end else begin
                        for (int pg = 0; pg < PAGES * 2; pg++) begin
                            page_done.delete(page_key(b.die, b.block, pg));
                        end
                        done_ids.push_back(b.id);
                        done_status_q.push_back(`RNV_FTL_FST_DONE);
                        void'(die_q[d].pop_front());
                    end
                end
            end
        end
    endtask

    // Read data channel, one packet at a time
    int read_id;
    int read_unit;

    task automatic drive_read();
        bit hold = s_axis_fread_tvalid && !s_axis_fread_tready;
        if (s_axis_fread_tvalid && s_axis_fread_tready) begin
            if (s_axis_fread_tlast) begin
                read_pkts_left[read_id]--;
                read_active = 0;
            end else begin
                read_beat++;
            end
        end
        if (hold) begin
            return;
        end
        if (!read_active && read_pkts.size() != 0) begin
            read_active = 1;
            read_id = read_pkts.pop_front();
            read_unit = read_pkt_unit.pop_front();
            read_beat = 0;
        end
        if (read_active && $urandom_range(0, 9) < 8) begin
            req_t r = reqs[id_req[read_id]];
            int key = flash_key(r.die, r.block, r.page, read_unit);
            s_axis_fread_tvalid <= 1'b1;
            s_axis_fread_tid <= read_id[4:0];
            s_axis_fread_tdest <= read_unit[1:0];
            s_axis_fread_tdata <= pattern(flash_seed.exists(key) ? flash_seed[key] : 0, read_beat);
            s_axis_fread_tlast <= (read_beat == BEATS - 1);
            s_axis_fread_tuser <= {flash_mstat.exists(key) ? flash_mstat[key] : 2'd3,
                                   flash_dstat.exists(key) ? flash_dstat[key] : 2'd3,
                                   flash_meta.exists(key) ? flash_meta[key] : 96'h0};
        end else begin
            s_axis_fread_tvalid <= 1'b0;
        end
    endtask

    // Unit responses
    task automatic note_read_rsp(input int port, input int slot, input bit [1:0] dstat, input bit [1:0] mstat,
                                 input bit [95:0] meta);
        int found = -1;
        foreach (reqs[i]) begin
            if (found < 0 && reqs[i].port == port && reqs[i].kind == K_READ && reqs[i].issued
                    && !reqs[i].finished && reqs[i].next_unit < 4 && reqs[i].slots[reqs[i].next_unit] == slot) begin
                found = i;
            end
        end
        check(found >= 0, $sformatf("port %0d response for slot %0d matches no read", port, slot));
        if (found >= 0) begin
            req_t r = reqs[found];
            int u = r.next_unit;
            int key = flash_key(r.die, r.block, r.page, u);
            bit ok = 1;
            check(flash_dstat[key] == dstat, "read data status");
            if (port != P_HRD) begin
                check(flash_mstat[key] == mstat, "read metadata status");
                check(flash_meta[key] == meta, "read metadata");
            end
            for (int b = 0; b < BEATS; b++) begin
                bit [255:0] want = r.sectors[b / 16] ? pattern(flash_seed[key], b) : pattern(r.pre_seed[u], b);
                if (slot_mem[slot][b] != want) begin
                    ok = 0;
                end
            end
            check(ok, $sformatf("read data in slot %0d (die %0d block %0d page %0d unit %0d)", slot, r.die,
                                r.block, r.page, u));
            u++;
            while (u < 4 && !r.units[u]) begin
                u++;
            end
            reqs[found].next_unit = u;
            if (u == 4) begin
                finish_req(found);
            end
        end
    endtask

    task automatic finish_req(input int i);
        reqs[i].finished = 1;
        for (int u = 0; u < 4; u++) begin
            if (reqs[i].units[u] && (reqs[i].kind != K_ERASE)) begin
                slot_busy[reqs[i].slots[u]] = 0;
            end
        end
        block_users[block_id(reqs[i].die, reqs[i].block)]--;
        if (reqs[i].kind == K_PROG) begin
            page_done[page_key(reqs[i].die, reqs[i].block, reqs[i].page)] = 1;
        end
    endtask

    int end_ids[$];
    int end_status[$];

    task automatic note_done(input bit pg, input int die, input bit [25:0] page, input bit [1:0] status);
        int found = -1;
        foreach (reqs[i]) begin
            if (found < 0 && end_ids.size() != 0 && reqs[i].issued && !reqs[i].finished
                    && reqs[i].kind != K_READ && reqs[i].op_id == end_ids[0] && (reqs[i].port == P_PG) == pg) begin
                found = i;
            end
        end
        check(found >= 0, $sformatf("%s done matches no operation", pg ? "page" : "collector"));
        if (found >= 0) begin
            req_t r = reqs[found];
            if (pg) begin
                check(page == page_addr(r.die, r.block, r.page), "page done names the page");
            end else begin
                check(die == r.die, "collector done names the die");
            end
            check(status == end_status[0], "done status");
            finish_req(found);
        end
        if (end_ids.size() != 0) begin
            void'(end_ids.pop_front());
            void'(end_status.pop_front());
        end
    endtask

    // Count responses pending after each done
    int pending_done[$];

    // Choose a random request that the flash state allows
    int prog_blocks[NUM_DIES];
    int full_blocks[$];
    int block_base;

    task automatic random_request();
        int kind = $urandom_range(0, 99);
        int die = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 15) : $urandom_range(0, 3);
        int pages[$];
        int pick;
        foreach (page_done[k]) begin
            if (k / (1024 * 4096) == die && !block_dead[k / 4096] && !page_reading(k)) begin
                pages.push_back(k);
            end
        end
        if (kind < 35 && pages.size() != 0 && free_slots() >= 8) begin
            int units = $urandom_range(1, 15);
            int sectors = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 255) : 255;
            pick = pages[$urandom_range(0, pages.size() - 1)];
            new_read(P_HRD, die, (pick / 4096) % 1024, pick % 4096, units[3:0], sectors[7:0], 0);
        end else if (kind < 45 && pages.size() != 0 && free_slots() >= 8) begin
            int unit = $urandom_range(0, 3);
            pick = pages[$urandom_range(0, pages.size() - 1)];
            new_read(P_MRD, die, (pick / 4096) % 1024, pick % 4096, 4'b0001 << unit, 8'hFF, 0);
        end else if (kind < 60 && pages.size() != 0 && free_slots() >= 8) begin
            int units = ($urandom_range(0, 1) == 0) ? 15 : $urandom_range(1, 15);
            pick = pages[$urandom_range(0, pages.size() - 1)];
            new_read(P_GOP, die, (pick / 4096) % 1024, pick % 4096, units[3:0], 8'hFF, $urandom_range(0, 4) == 0);
        end else if (kind < 92 && free_slots() >= 8) begin
            int block = prog_blocks[die];
            int pads = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 14) : 0;
            int key = block_id(die, block);
            if (next_page.exists(key) && next_page[key] >= PAGES) begin
                // Move to a fresh block, and erase a full one once nobody uses it
                prog_blocks[die] = block + 1;
                full_blocks.push_back(key);
            end else if (full_blocks.size() != 0 && $urandom_range(0, 3) == 0
                         && block_users[full_blocks[0]] == 0) begin
                int old = full_blocks.pop_front();
                for (int pg = 0; pg < PAGES; pg++) begin
                    page_done.delete(page_key(old / 1024, old % 1024, pg));
                end
                new_erase(old / 1024, old % 1024, $urandom_range(0, 3) == 0);
            end else begin
                new_program(die, block, $urandom_range(0, 1), 0, pads[3:0]);
            end
        end else if (free_slots() >= 8 && !raw_program_open()) begin
            int pads = $urandom_range(0, 14);
            new_program(die, 1000 + die, 0, 1, pads[3:0]);
        end
    endtask

    function automatic bit page_reading(input int key);
        foreach (reqs[i]) begin
            if (reqs[i].kind == K_READ && !reqs[i].finished
                    && page_key(reqs[i].die, reqs[i].block, reqs[i].page) == key) begin
                return 1;
            end
        end
        return 0;
    endfunction

    function automatic bit raw_program_open();
        foreach (reqs[i]) begin
            if (reqs[i].raw && reqs[i].kind == K_PROG && !reqs[i].finished) begin
                return 1;
            end
        end
        return 0;
    endfunction

    function automatic int open_reqs();
        int count = 0;
        foreach (reqs[i]) begin
            count += !reqs[i].finished;
        end
        return count;
    endfunction

    // Per-cycle models
    bit model_on;

    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (!model_on) begin
            m_flash_cmd_ready <= 1'b0;
            m_axis_fprog_tready <= 1'b0;
            s_axis_fread_tvalid <= 1'b0;
            s_flash_done_valid <= 1'b0;
            fbw_ready <= 1'b0;
            fbr_req_ready <= 1'b0;
            fbr_rsp_valid <= 1'b0;
            fbr_valid_pipe[0] <= 1'b0;
            fbr_valid_pipe[1] <= 1'b0;
            hrd_req_valid <= 1'b0;
            mrd_req_valid <= 1'b0;
            gop_req_valid <= 1'b0;
            pg_req_valid <= 1'b0;
        end else begin
            // Port handshakes of this cycle
            note_accept(P_HRD, hrd_req_valid && hrd_req_ready);
            note_accept(P_MRD, mrd_req_valid && mrd_req_ready);
            note_accept(P_GOP, gop_req_valid && gop_req_ready);
            note_accept(P_PG, pg_req_valid && pg_req_ready);
            if (m_flash_cmd_valid && m_flash_cmd_ready) begin
                note_command();
            end
            if (m_axis_fprog_tvalid && m_axis_fprog_tready) begin
                note_prog_beat();
            end
            if (fbw_valid && fbw_ready) begin
                slot_mem[fbw_slot][fbw_beat] = fbw_data;
            end
            // Unit and operation responses
            if (hrd_rsp_valid) begin
                note_read_rsp(P_HRD, hrd_rsp_slot, hrd_rsp_dstat, 2'd0, 96'h0);
            end
            if (mrd_rsp_valid) begin
                note_read_rsp(P_MRD, mrd_rsp_slot, mrd_rsp_dstat, mrd_rsp_mstat, mrd_rsp_meta);
            end
            if (gop_rsp_valid) begin
                note_read_rsp(P_GOP, gop_rsp_slot, gop_rsp_dstat, gop_rsp_mstat, gop_rsp_meta);
            end
            if (pg_done_valid) begin
                note_done(1, 0, pg_done_page, pg_done_status);
            end
            if (gop_done_valid) begin
                note_done(0, gop_done_die, 26'h0, gop_done_status);
            end

            if (s_flash_done_valid) begin
                check(s_flash_done_ready, "flash done not taken at once");
                in_use[s_flash_done_id] = 0;
                if (reqs[id_req[s_flash_done_id]].kind != K_READ) begin
                    end_ids.push_back(s_flash_done_id);
                    end_status.push_back(s_flash_done_status);
                end
            end

            // Buffer reads answer two cycles after the request
            fbr_valid_pipe[0] <= fbr_req_valid && fbr_req_ready;
            fbr_data_pipe[0] <= slot_mem[fbr_req_slot][fbr_req_beat];
            fbr_valid_pipe[1] <= fbr_valid_pipe[0];
            fbr_data_pipe[1] <= fbr_data_pipe[0];
            fbr_rsp_valid <= fbr_valid_pipe[0];
            fbr_rsp_data <= fbr_valid_pipe[0] ? fbr_data_pipe[0] : {8{$urandom}};
            fbw_ready <= $urandom_range(0, 99) < fbw_pct;
            fbr_req_ready <= $urandom_range(0, 99) < fbr_pct;
            meta_rd_data <= meta_rd_valid ? slot_meta[meta_rd_slot] : {$urandom, $urandom, $urandom};

            // Back end
            m_flash_cmd_ready <= !cmd_stall && ($urandom_range(0, 99) < cmd_pct);
            m_axis_fprog_tready <= $urandom_range(0, 9) < 8;
            run_dies();
            drive_read();
            if (s_flash_done_valid || done_gap > 0) begin
                s_flash_done_valid <= 1'b0;
                done_gap = (done_gap > 0) ? done_gap - 1 : $urandom_range(0, 3);
            end else if (done_ids.size() != 0) begin
                s_flash_done_valid <= 1'b1;
                s_flash_done_id <= done_ids.pop_front();
                s_flash_done_status <= done_status_q.pop_front();
            end

            drive_ports();
        end
    end

    // Wait for every request to finish
    task automatic wait_all(input string phase);
        int start = cycle;
        while (open_reqs() != 0 && cycle - start < WATCHDOG) begin
            @(posedge clk);
        end
        check(open_reqs() == 0, $sformatf("%s: %0d requests never finished", phase, open_reqs()));
        repeat (20) @(posedge clk);
        check(fsched_idle, $sformatf("%s: scheduler not idle at the end", phase));
        $display("[%0d] %s done, %0d checks passed so far", cycle, phase, passed);
    endtask

    task automatic wait_slots(input int count);
        while (free_slots() < count) begin
            @(posedge clk);
        end
    endtask

    task automatic wait_accepted();
        int start = cycle;
        while ((port_queue[0].size() + port_queue[1].size() + port_queue[2].size() + port_queue[3].size() != 0
                || drive_req[0] >= 0 || drive_req[1] >= 0 || drive_req[2] >= 0 || drive_req[3] >= 0)
                && cycle - start < 1000) begin
            @(posedge clk);
        end
        repeat (4) @(posedge clk);
    endtask

    // Reset the models with the design
    task automatic reset_models();
        model_on = 0;
        foreach (reqs[i]) begin
            if (!reqs[i].finished) begin
                reqs[i].finished = 1;
                block_dead[block_id(reqs[i].die, reqs[i].block)] = 1;
            end
        end
        for (int s = 0; s < NUM_SLOTS; s++) begin
            slot_busy[s] = 0;
        end
        for (int p = 0; p < 4; p++) begin
            port_queue[p].delete();
            drive_req[p] = -1;
            for (int d = 0; d < NUM_DIES; d++) begin
                accepted_order[p][d].delete();
            end
        end
        for (int d = 0; d < NUM_DIES; d++) begin
            die_q[d].delete();
        end
        for (int i = 0; i < NUM_OPS; i++) begin
            in_use[i] = 0;
        end
        prog_q.delete();
        prog_unit = 0;
        prog_beat = 0;
        read_pkts.delete();
        read_pkt_unit.delete();
        read_active = 0;
        done_ids.delete();
        done_status_q.delete();
        done_gap = 0;
        block_base += 200;
        full_blocks.delete();
        for (int d = 0; d < NUM_DIES; d++) begin
            prog_blocks[d] = block_base;
        end
    endtask

    // Directed order of the priority levels
    task automatic priority_test(input bit paced);
        int first;
        int want[$];
        int rank[int];
        int got[$];
        $display("[%0d] priority order, %s", cycle, paced ? "paced" : "not paced");
        cmd_stall = 1;
        pace_valid <= 1'b1;
        pace_on <= paced;
        @(posedge clk);
        pace_valid <= 1'b0;

        // Fill the command queue with two reads of die 0
        begin
            int pick = -1;
            foreach (page_done[k]) begin
                if (pick < 0 && k / (1024 * 4096) == 0 && !block_dead[k / 4096]) begin
                    pick = k;
                end
            end
            new_read(P_HRD, 0, (pick / 4096) % 1024, pick % 4096, 4'h1, 8'hFF, 0);
            new_read(P_HRD, 0, (pick / 4096) % 1024, pick % 4096, 4'h2, 8'hFF, 0);
        end
        wait_accepted();
        first = reqs.size();

        // One candidate of each level on dies of their own
        new_erase(3, block_base + 150, 0);
        rank[reqs.size() - 1] = 4;
        begin
            int pick = -1;
            foreach (page_done[k]) begin
                if (pick < 0 && k / (1024 * 4096) == 2 && !block_dead[k / 4096]) begin
                    pick = k;
                end
            end
            new_read(P_GOP, 2, (pick / 4096) % 1024, pick % 4096, 4'hF, 8'hFF, 0);
            rank[reqs.size() - 1] = paced ? 1 : 3;
        end
        new_program(1, prog_blocks[1], 0, 0, 4'h0);
        rank[reqs.size() - 1] = 2;
        new_program(5, prog_blocks[5], 1, 0, 4'h0);
        rank[reqs.size() - 1] = paced ? 1 : 2;
        begin
            int pick = -1;
            foreach (page_done[k]) begin
                if (pick < 0 && k / (1024 * 4096) == 4 && !block_dead[k / 4096]) begin
                    pick = k;
                end
            end
            new_read(P_MRD, 4, (pick / 4096) % 1024, pick % 4096, 4'h4, 8'hFF, 0);
            rank[reqs.size() - 1] = 0;
            foreach (page_done[k]) begin
                if (k / (1024 * 4096) == 6 && !block_dead[k / 4096]) begin
                    pick = k;
                end
            end
            new_read(P_HRD, 6, (pick / 4096) % 1024, pick % 4096, 4'h8, 8'hFF, 0);
            rank[reqs.size() - 1] = 0;
        end
        wait_accepted();
        repeat (10) @(posedge clk);
        issue_log.delete();
        cmd_stall = 0;
        wait_all(paced ? "priority, paced" : "priority");
        foreach (issue_log[i]) begin
            if (issue_log[i] >= first) begin
                got.push_back(issue_log[i]);
            end
        end
        check(got.size() == 6, "every priority candidate was issued");
        for (int i = 1; i < got.size(); i++) begin
            check(rank[got[i - 1]] <= rank[got[i]], $sformatf("priority: level %0d issued before level %0d",
                                                             rank[got[i - 1]], rank[got[i]]));
        end
        pace_valid <= 1'b1;
        pace_on <= 1'b0;
        @(posedge clk);
        pace_valid <= 1'b0;
    endtask

    // Many operations queued on one die
    task automatic one_die_test();
        $display("[%0d] one die, deep queue", cycle);
        for (int i = 0; i < 6; i++) begin
            new_program(7, prog_blocks[7], i % 2, 0, 4'h0);
        end
        check(free_slots() >= 0, "slots for the deep queue");
        wait_all("one die programs");
        for (int i = 0; i < 6; i++) begin
            new_read(P_HRD, 7, prog_blocks[7], i, 4'hF, 8'hFF, 0);
        end
        wait_all("one die reads");
    endtask

    // Idle Read latency against the stage budget
    task automatic latency_test();
        int pick = -1;
        int t_req;
        int t_cmd;
        int t_last;
        int t_rsp;
        $display("[%0d] idle read latency", cycle);
        foreach (page_done[k]) begin
            if (pick < 0 && k / (1024 * 4096) == 9 && !block_dead[k / 4096]) begin
                pick = k;
            end
        end
        req_pct = 100;
        cmd_pct = 100;
        fbw_pct = 100;
        new_read(P_HRD, 9, (pick / 4096) % 1024, pick % 4096, 4'h1, 8'hFF, 0);
        do @(posedge clk); while (!(hrd_req_valid && hrd_req_ready));
        t_req = cycle;
        do @(posedge clk); while (!m_flash_cmd_valid);
        t_cmd = cycle;
        do @(posedge clk); while (!(s_axis_fread_tvalid && s_axis_fread_tready && s_axis_fread_tlast));
        t_last = cycle;
        do @(posedge clk); while (!hrd_rsp_valid);
        t_rsp = cycle;
        $display("[%0d] hrd_req to command %0d cycles, last beat to response %0d cycles", cycle, t_cmd - t_req,
                 t_rsp - t_last);
        check(t_cmd - t_req <= 4, "hrd_req to m_flash_cmd_valid within 4 cycles");
        check(t_rsp - t_last <= 3, "last read beat to hrd_rsp within 3 cycles");
        wait_all("idle read latency");
        req_pct = 70;
        cmd_pct = 60;
        fbw_pct = 80;
    endtask

    task automatic random_phase(input string name, input int count);
        int made = 0;
        $display("[%0d] %s: %0d requests", cycle, name, count);
        while (made < count) begin
            if (open_reqs() < 24 && free_slots() >= 8) begin
                random_request();
                made++;
            end
            @(posedge clk);
        end
        wait_all(name);
    endtask

    initial begin
        passed = 0;
        failed = 0;
        cycle = 0;
        block_base = -200;
        prog_fail_every = 0;
        fbw_pct = 80;
        fbr_pct = 80;
        cmd_pct = 60;
        req_pct = 70;
        cmd_stall = 0;
        pace_valid = 1'b0;
        pace_on = 1'b0;
        model_on = 0;
        hrd_req_valid = 1'b0;
        mrd_req_valid = 1'b0;
        gop_req_valid = 1'b0;
        pg_req_valid = 1'b0;
        s_axis_fread_tvalid = 1'b0;
        s_flash_done_valid = 1'b0;
        reset_models();
        repeat (5) @(posedge clk);
        rst <= 1'b0;
        model_on = 1;

        // Program a first page on every die
        $display("[%0d] first pages", cycle);
        for (int d = 0; d < NUM_DIES; d++) begin
            wait_slots(8);
            new_program(d, prog_blocks[d], d % 2, 0, 4'h0);
            new_program(d, prog_blocks[d], 0, 0, 4'h6);
        end
        wait_all("first pages");

        latency_test();
        priority_test(0);
        priority_test(1);
        one_die_test();

        random_phase("random", RANDOM_REQS);

        // Full speed, no backpressure
        fbw_pct = 100;
        fbr_pct = 100;
        cmd_pct = 100;
        req_pct = 100;
        random_phase("random, no backpressure", RANDOM_REQS / 2);

        // Heavy backpressure and failed programs
        fbw_pct = 30;
        fbr_pct = 30;
        cmd_pct = 20;
        req_pct = 40;
        prog_fail_every = 5;
        random_phase("random, backpressure", RANDOM_REQS / 2);
        prog_fail_every = 0;
        fbw_pct = 80;
        fbr_pct = 80;
        cmd_pct = 60;
        req_pct = 70;

        // Reset in mid-traffic, with requests offered as it ends
        $display("[%0d] reset under traffic", cycle);
        begin
            int made = 0;
            while (made < 40) begin
                if (open_reqs() < 24 && free_slots() >= 8) begin
                    random_request();
                    made++;
                end
                @(posedge clk);
            end
        end
        rst <= 1'b1;
        @(posedge clk);
        reset_models();
        repeat (4) @(posedge clk);
        for (int d = 0; d < 6; d++) begin
            new_program(d, prog_blocks[d], 0, 0, 4'h0);
        end
        model_on = 1;
        req_pct = 100;
        rst <= 1'b0;
        wait_all("after reset");
        req_pct = 70;
        random_phase("random after reset", RANDOM_REQS / 2);

        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

    initial begin
        #(WATCHDOG * 4);
        $display("watchdog expired at cycle %0d", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
    end

endmodule
