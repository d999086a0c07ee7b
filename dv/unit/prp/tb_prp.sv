// PRP walker unit testbench
`include "rnv_defs.vh"

module tb_prp;

    localparam int NUM_TAGS = `RNV_NUM_TAGS;
    localparam int MAX_PAGES = 33;
    localparam int PERIOD = 3;
    localparam longint WATCHDOG_CYCLES = 600000;

    localparam logic [14:0] ST_IF_DNR  = `RNV_ST_INVALID_FIELD | 15'h4000;
    localparam logic [14:0] ST_INS_DNR = `RNV_ST_INVALID_NS | 15'h4000;
    localparam logic [14:0] ST_PRP_DNR = `RNV_ST_PRP_OFFSET | 15'h4000;
    localparam logic [14:0] ST_DTE     = `RNV_ST_DATA_XFER_ERR;

    typedef enum int {
        INJ_NONE,
        INJ_FUSE,
        INJ_PSDT,
        INJ_NS_ZERO,
        INJ_NS_HIGH,
        INJ_MDTS,
        INJ_PRP1_LOW,
        INJ_PRP2_OFF,
        INJ_ENTRY,
        INJ_POINTER,
        INJ_READ_ERR,
        INJ_NS_ALL
    } inject_t;

    // Clock and reset
    logic clk = 1'b0;
    logic rst = 1'b1;
    always #(PERIOD / 2.0) clk = ~clk;

    // Unit ports
    logic                        ctl_clear;
    logic                        ctl_stop;
    logic [3:0]                  cfg_lbads;
    logic [31:0]                 cfg_nn;
    logic                        disp_valid;
    logic                        disp_ready;
    logic [`RNV_TAG_W-1:0]       disp_tag;
    logic                        prp_cmd_req_valid;
    logic                        prp_cmd_req_ready;
    logic [`RNV_TAG_W:0]         prp_cmd_req_addr;
    logic                        prp_cmd_rsp_valid;
    logic [`RNV_DATA_W-1:0]      prp_cmd_rsp_data;
    logic                        ttw_valid;
    logic                        ttw_ready;
    logic [`RNV_TAG_W-1:0]       ttw_tag;
    logic [`RNV_LEN_W-1:0]       ttw_len;
    logic [`RNV_SLOT_W-1:0]      ttw_slot;
    logic                        ttw_slot_valid;
    logic                        ttr_req_valid;
    logic                        ttr_req_ready;
    logic [`RNV_TAG_W-1:0]       ttr_req_tag;
    logic                        ttr_rsp_valid;
    logic [`RNV_LEN_W-1:0]       ttr_rsp_len;
    logic [`RNV_SLOT_W-1:0]      ttr_rsp_slot;
    logic                        ttr_rsp_slot_valid;
    logic                        rej_valid;
    logic                        rej_ready;
    logic [`RNV_TAG_W-1:0]       rej_tag;
    logic [`RNV_STATUS_W-1:0]    rej_status;
    logic                        list_ar_valid;
    logic                        list_ar_ready;
    logic [`RNV_ADDR_W-1:0]      list_ar_addr;
    logic [`RNV_AXI_LEN_W-1:0]   list_ar_len;
    logic                        list_r_valid;
    logic                        list_r_ready;
    logic [`RNV_DATA_W-1:0]      list_r_data;
    logic [1:0]                  list_r_resp;
    logic                        list_r_last;
    logic                        m_media_cmd_valid;
    logic                        m_media_cmd_ready;
    logic [`RNV_TAG_W-1:0]       m_media_cmd_tag;
    logic [`RNV_OPC_W-1:0]       m_media_cmd_opcode;
    logic [31:0]                 m_media_cmd_nsid;
    logic [63:0]                 m_media_cmd_slba;
    logic [31:0]                 m_media_cmd_cdw12;
    logic [31:0]                 m_media_cmd_cdw13;
    logic [31:0]                 m_media_cmd_cdw14;
    logic [31:0]                 m_media_cmd_cdw15;
    logic [`RNV_LEN_W-1:0]       m_media_cmd_len;
    logic                        h2m_cmd_valid;
    logic                        h2m_cmd_ready;
    logic [`RNV_TAG_W-1:0]       h2m_cmd_tag;
    logic [`RNV_LEN_W-1:0]       h2m_cmd_len;
    logic                        h2m_res_req_valid;
    logic                        h2m_res_req_ready;
    logic [`RNV_TAG_W-1:0]       h2m_res_req_tag;
    logic [`RNV_CHUNK_W-1:0]     h2m_res_req_chunk;
    logic                        h2m_res_rsp_valid;
    logic                        h2m_res_rsp_err;
    logic [`RNV_ADDR_W-1:0]      h2m_res_rsp_addr0;
    logic [`RNV_SEG_LEN_W-1:0]   h2m_res_rsp_len0;
    logic [`RNV_ADDR_W-1:0]      h2m_res_rsp_addr1;
    logic [`RNV_SEG_LEN_W-1:0]   h2m_res_rsp_len1;
    logic                        m2h_res_req_valid;
    logic                        m2h_res_req_ready;
    logic [`RNV_TAG_W-1:0]       m2h_res_req_tag;
    logic [`RNV_CHUNK_W-1:0]     m2h_res_req_chunk;
    logic                        m2h_res_rsp_valid;
    logic                        m2h_res_rsp_err;
    logic [`RNV_ADDR_W-1:0]      m2h_res_rsp_addr0;
    logic [`RNV_SEG_LEN_W-1:0]   m2h_res_rsp_len0;
    logic [`RNV_ADDR_W-1:0]      m2h_res_rsp_addr1;
    logic [`RNV_SEG_LEN_W-1:0]   m2h_res_rsp_len1;
    logic                        tag_free_valid;
    logic [`RNV_TAG_W-1:0]       tag_free_tag;

    rnv_prp dut (.*);

    // Results
    int n_pass = 0;
    int n_fail = 0;

    function automatic void check(input bit cond, input string what);
        if (cond) begin
            n_pass++;
        end else begin
            n_fail++;
            $error("check failed at %0t: %s", $time, what);
        end
    endfunction

    function automatic bit chance(input int percent);
        return ($urandom % 100) < percent;
    endfunction

    function automatic int urange(input int low, input int high);
        return low + int'($urandom % (high - low + 1));
    endfunction

    // Timing knobs
    int cmd_lat_min = 1;
    int cmd_lat_max = 4;
    int ttr_lat_min = 1;
    int ttr_lat_max = 4;
    int r_lat_min = 2;
    int r_lat_max = 40;
    int pct_cmd = 70;
    int pct_ttr = 70;
    int pct_ttw = 70;
    int pct_rej = 60;
    int pct_media = 60;
    int pct_h2m = 60;
    int pct_ar = 60;
    int pct_r = 70;
    int pct_res = 50;
    int pct_disp = 60;
    int free_delay_max = 30;
    int fast_latency = 2;
    bit hold_free = 1'b0;
    bit serial_res = 1'b0;

    // Command store, tag table and host memory models
    logic [255:0] cmd_mem [0:255];
    logic [`RNV_LEN_W-1:0]  tt_len [NUM_TAGS];
    logic [`RNV_SLOT_W-1:0] tt_slot [NUM_TAGS];
    logic                   tt_slot_valid [NUM_TAGS];
    bit [63:0] host_mem [bit [63:0]];
    bit        err_beat [bit [63:0]];
    longint    list_page_next = 0;

    function automatic bit [63:0] host_read(input bit [63:0] addr);
        if (host_mem.exists(addr)) return host_mem[addr];
        return (addr ^ 64'h5A5A_0000_0000_0000) | 64'h0000_0000_0000_0BAD;
    endfunction

    function automatic bit [63:0] random_page();
        bit [63:0] page;
        page = {$urandom, $urandom};
        page[11:0] = 12'd0;
        return page;
    endfunction

    function automatic bit [63:0] new_list_page();
        list_page_next++;
        return 64'h0000_7000_0000_0000 + (list_page_next << 12) + ({32'd0, $urandom} << 32);
    endfunction

    // Expected outcome per tag, from the reference model
    bit                  exp_live [NUM_TAGS];
    logic [14:0]         exp_status [NUM_TAGS];
    int                  exp_len [NUM_TAGS];
    int                  exp_off [NUM_TAGS];
    int                  exp_pages [NUM_TAGS];
    bit [63:0]           exp_page [NUM_TAGS][MAX_PAGES + 1];
    logic [7:0]          exp_opcode [NUM_TAGS];
    logic [31:0]         exp_nsid [NUM_TAGS];
    logic [63:0]         exp_slba [NUM_TAGS];
    logic [127:0]        exp_cdw [NUM_TAGS];
    bit                  ttw_seen [NUM_TAGS];
    int                  jobs_left [NUM_TAGS];
    bit                  h2m_wait [NUM_TAGS];
    int                  slot_user [8];

    // Reference model of the checks and the list walk
    function automatic void model_cmd(input int tag);
        logic [511:0] c;
        logic [7:0]   opc;
        logic [31:0]  nsid;
        logic [63:0]  prp1;
        logic [63:0]  prp2;
        logic [15:0]  nlb;
        logic [14:0]  status;
        longint       blen;
        int           off;
        int           pages;
        int           n;
        int           k;
        bit [63:0]    a;
        bit [63:0]    e;
        bit           is_data;
        bit           is_flush;
        c        = {cmd_mem[{tag[6:0], 1'b1}], cmd_mem[{tag[6:0], 1'b0}]};
        opc      = c[7:0];
        nsid     = c[63:32];
        prp1     = c[255:192];
        prp2     = c[319:256];
        nlb      = c[399:384];
        is_flush = (opc == 8'h00);
        is_data  = (opc == 8'h01) || (opc == 8'h02);
        status   = 15'd0;
        blen     = 0;
        off      = 0;
        pages    = 0;
        exp_opcode[tag] = opc;
        exp_nsid[tag]   = nsid;
        exp_slba[tag]   = c[383:320];
        exp_cdw[tag]    = c[511:384];
        if (c[9:8] != 0 || c[15:14] != 0) begin
            status = ST_IF_DNR;
        end else if (!((nsid >= 1 && nsid <= cfg_nn) || (is_flush && nsid == 32'hFFFF_FFFF))) begin
            status = ST_INS_DNR;
        end else if (is_data) begin
            blen = (longint'(nlb) + 1) << cfg_lbads;
            if (blen > 131072) begin
                status = ST_IF_DNR;
            end else if (prp1[1:0] != 0) begin
                status = ST_PRP_DNR;
            end else begin
                off   = int'(prp1[11:0]);
                pages = int'((off + blen + 4095) / 4096);
                exp_page[tag][0] = prp1 & ~64'hFFF;
                if (pages == 2) begin
                    if (prp2[11:0] != 0) status = ST_PRP_DNR;
                    else exp_page[tag][1] = prp2;
                end else if (pages > 2) begin
                    if (prp2[2:0] != 0) begin
                        status = ST_PRP_DNR;
                    end else begin
                        a = prp2;
                        n = pages - 1;
                        k = 0;
                        while (k < n && status == 0) begin
                            if (err_beat.exists(a & ~64'h1F)) begin
                                status = ST_DTE;
                            end else if (a[11:0] == 12'hFF8 && (n - k) > 1) begin
                                e = host_read(a);
                                if (e[11:0] != 0) status = ST_PRP_DNR;
                                else a = e;
                            end else begin
                                e = host_read(a);
                                if (e[11:0] != 0) begin
                                    status = ST_PRP_DNR;
                                end else begin
                                    exp_page[tag][k+1] = e;
                                    k++;
                                    a = a + 8;
                                end
                            end
                        end
                    end
                end
            end
        end
        exp_status[tag] = status;
        exp_len[tag]    = is_data ? int'(blen) : 0;
        exp_off[tag]    = off;
        exp_pages[tag]  = pages;
    endfunction

    // Build one command and its PRP list in host memory
    function automatic void make_cmd(input int tag, input logic [7:0] opc, input int nlb, input int off,
                                     input int list_qword, input inject_t inj);
        logic [511:0] c;
        longint       blen;
        int           pages;
        int           n;
        int           bad_k;
        bit [63:0]    a;
        bit [63:0]    e;
        bit [63:0]    page;
        bit [63:0]    used [$];
        for (int w = 0; w < 16; w++) c[w*32+:32] = $urandom;
        c[7:0]     = opc;
        c[9:8]     = 2'd0;
        c[15:14]   = 2'd0;
        c[63:32]   = 1 + ($urandom % cfg_nn);
        c[255:192] = random_page() | 64'(off);
        c[399:384] = nlb[15:0];
        blen  = (longint'(nlb) + 1) << cfg_lbads;
        pages = int'((off + blen + 4095) / 4096);
        if (opc == 8'h00) pages = 0;
        c[319:256] = random_page();
        if (pages > 2 && blen <= 131072) begin
            page = new_list_page();
            a = page + 64'(list_qword * 8);
            c[319:256] = a;
            n = pages - 1;
            bad_k = (inj == INJ_ENTRY) ? urange(0, n - 1) : -1;
            for (int k = 0; k < n; k++) begin
                if (a[11:0] == 12'hFF8 && (n - k) > 1) begin
                    page = new_list_page();
                    host_mem[a] = page | ((inj == INJ_POINTER) ? 64'h100 : 64'h0);
                    used.push_back(a);
                    a = page;
                end
                e = random_page();
                if (k == bad_k) e[7:3] = 5'h11;
                host_mem[a] = e;
                used.push_back(a);
                a = a + 8;
            end
            if (inj == INJ_READ_ERR) err_beat[used[urange(0, used.size() - 1)] & ~64'h1F] = 1'b1;
        end
        case (inj)
            INJ_FUSE:     c[9:8] = 2'd1;
            INJ_PSDT:     c[15:14] = 2'd2;
            INJ_NS_ZERO:  c[63:32] = 32'd0;
            INJ_NS_HIGH:  c[63:32] = cfg_nn + 1 + ($urandom % 16);
            INJ_NS_ALL:   c[63:32] = 32'hFFFF_FFFF;
            INJ_PRP1_LOW: c[193:192] = 2'd2;
            INJ_PRP2_OFF: c[258:256] = 3'(urange(1, 7));
            default: ;
        endcase
        if (inj == INJ_PRP2_OFF && pages == 2) c[267:256] = chance(30) ? 12'h800 : 12'(urange(1, 4095));
        cmd_mem[{tag[6:0], 1'b0}] = c[255:0];
        cmd_mem[{tag[6:0], 1'b1}] = c[511:256];
    endfunction

    // Free tags and dispatch queue
    int tag_pool [$];
    int disp_q [$];
    int order_q [$];
    int media_count = 0;
    int rej_count = 0;
    int res_count = 0;
    int res_err_count = 0;
    int list_cmd_count = 0;
    int chain_count = 0;
    longint media_times [$];
    int res_lat_max = 0;
    int res_lat_count = 0;
    int res_lat_hist [16];
    longint disp_done = 0;

    typedef struct {
        int tag;
        int chunk;
    } job_t;
    job_t res_q [2][$];

    typedef struct {
        int     tag;
        longint due;
    } free_t;
    free_t free_q [$];

    function automatic void reset_books();
        tag_pool.delete();
        for (int t = 0; t < NUM_TAGS; t++) begin
            tag_pool.push_back(t);
            exp_live[t]  = 1'b0;
            ttw_seen[t]  = 1'b0;
            jobs_left[t] = 0;
            h2m_wait[t]  = 1'b0;
        end
        for (int s = 0; s < 8; s++) slot_user[s] = -1;
        disp_q.delete();
        order_q.delete();
        res_q[0].delete();
        res_q[1].delete();
        free_q.delete();
    endfunction

    function automatic void schedule_free(input int tag);
        free_t f;
        f.tag = tag;
        f.due = $time / PERIOD + urange(1, free_delay_max);
        free_q.push_back(f);
    endfunction

    function automatic void maybe_free(input int tag);
        if (jobs_left[tag] == 0 && !h2m_wait[tag]) schedule_free(tag);
    endfunction

    // Queue a command whose outcome was worked out by hand
    task automatic issue_expect(input logic [7:0] opc, input int nlb, input int off, input int list_qword,
                                input inject_t inj, input logic [14:0] status, input int pages);
        int tag;
        issue(opc, nlb, off, list_qword, inj);
        tag = disp_q[disp_q.size() - 1];
        check(exp_status[tag] == status && (status != 0 || exp_pages[tag] == pages),
              $sformatf("model gives %h with %0d pages for case %0d, expected %h with %0d", exp_status[tag],
                        exp_pages[tag], inj, status, pages));
    endtask

    // Queue a new command on a free tag
    task automatic issue(input logic [7:0] opc, input int nlb, input int off, input int list_qword, input inject_t inj);
        int tag;
        int pick;
        while (tag_pool.size() == 0) @(negedge clk);
        pick = urange(0, tag_pool.size() - 1);
        tag = tag_pool[pick];
        tag_pool.delete(pick);
        make_cmd(tag, opc, nlb, off, list_qword, inj);
        model_cmd(tag);
        exp_live[tag] = 1'b1;
        ttw_seen[tag] = 1'b0;
        if (exp_status[tag] == 0 && exp_pages[tag] > 2) list_cmd_count++;
        disp_q.push_back(tag);
    endtask

    // Command store reads
    bit   cmd_busy;
    int   cmd_left;
    logic [7:0] cmd_addr_q;
    always @(posedge clk) begin
        int lat;
        if (rst) begin
            prp_cmd_req_ready <= 1'b0;
            prp_cmd_rsp_valid <= 1'b0;
            cmd_busy = 1'b0;
        end else begin
            prp_cmd_rsp_valid <= 1'b0;
            if (cmd_busy) begin
                if (cmd_left == 0) begin
                    prp_cmd_rsp_valid <= 1'b1;
                    prp_cmd_rsp_data  <= cmd_mem[cmd_addr_q];
                    cmd_busy = 1'b0;
                end else begin
                    cmd_left--;
                end
            end
            if (prp_cmd_req_valid && prp_cmd_req_ready) begin
                check(!cmd_busy, "command read accepted while one is outstanding");
                lat = urange(cmd_lat_min, cmd_lat_max);
                if (lat <= 1) begin
                    prp_cmd_rsp_valid <= 1'b1;
                    prp_cmd_rsp_data  <= cmd_mem[prp_cmd_req_addr];
                end else begin
                    cmd_busy = 1'b1;
                    cmd_left = lat - 2;
                    cmd_addr_q = prp_cmd_req_addr;
                end
            end
            prp_cmd_req_ready <= chance(pct_cmd);
        end
    end

    // Tag table reads
    bit   ttr_busy;
    int   ttr_left;
    int   ttr_tag_q;
    always @(posedge clk) begin
        int lat;
        if (rst) begin
            ttr_req_ready <= 1'b0;
            ttr_rsp_valid <= 1'b0;
            ttr_busy = 1'b0;
        end else begin
            ttr_rsp_valid <= 1'b0;
            if (ttr_busy) begin
                if (ttr_left == 0) begin
                    ttr_rsp_valid      <= 1'b1;
                    ttr_rsp_len        <= tt_len[ttr_tag_q];
                    ttr_rsp_slot       <= tt_slot[ttr_tag_q];
                    ttr_rsp_slot_valid <= tt_slot_valid[ttr_tag_q];
                    ttr_busy = 1'b0;
                end else begin
                    ttr_left--;
                end
            end
            if (ttr_req_valid && ttr_req_ready) begin
                check(!ttr_busy, "tag table read accepted while one is outstanding");
                lat = urange(ttr_lat_min, ttr_lat_max);
                if (lat <= 1) begin
                    ttr_rsp_valid      <= 1'b1;
                    ttr_rsp_len        <= tt_len[ttr_req_tag];
                    ttr_rsp_slot       <= tt_slot[ttr_req_tag];
                    ttr_rsp_slot_valid <= tt_slot_valid[ttr_req_tag];
                end else begin
                    ttr_busy = 1'b1;
                    ttr_left = lat - 2;
                    ttr_tag_q = ttr_req_tag;
                end
            end
            ttr_req_ready <= chance(pct_ttr);
        end
    end

    // Tag table writes
    always @(posedge clk) begin
        if (rst) begin
            ttw_ready <= 1'b0;
        end else begin
            ttw_ready <= chance(pct_ttw);
            if (ttw_valid && ttw_ready) begin
                check(exp_live[ttw_tag] && !ttw_seen[ttw_tag], "tag table write for a live command, once");
                check(exp_status[ttw_tag] == 0, $sformatf("tag table write only for a passing command (tag %0d)", ttw_tag));
                check(int'(ttw_len) == exp_len[ttw_tag],
                      $sformatf("tag %0d length %0d, expected %0d", ttw_tag, ttw_len, exp_len[ttw_tag]));
                check(ttw_slot_valid == (exp_pages[ttw_tag] > 2), $sformatf("tag %0d slot valid", ttw_tag));
                if (ttw_slot_valid) begin
                    check(slot_user[ttw_slot] == -1, $sformatf("slot %0d already held by tag %0d", ttw_slot, slot_user[ttw_slot]));
                    slot_user[ttw_slot] = ttw_tag;
                end
                tt_len[ttw_tag]        = ttw_len;
                tt_slot[ttw_tag]       = ttw_slot;
                tt_slot_valid[ttw_tag] = ttw_slot_valid;
                ttw_seen[ttw_tag]      = 1'b1;
            end
        end
    end

    // Outcomes arrive in dispatch order
    function automatic void take_outcome(input int tag, input string kind);
        if (order_q.size() == 0) begin
            check(1'b0, $sformatf("%s for tag %0d with nothing dispatched", kind, tag));
        end else begin
            check(order_q[0] == tag, $sformatf("%s for tag %0d, expected tag %0d next", kind, tag, order_q[0]));
            void'(order_q.pop_front());
        end
    endfunction

    // Rejections
    always @(posedge clk) begin
        if (rst) begin
            rej_ready <= 1'b0;
        end else begin
            rej_ready <= chance(pct_rej);
            if (rej_valid && rej_ready) begin
                take_outcome(rej_tag, "rejection");
                check(exp_live[rej_tag] && exp_status[rej_tag] != 0 && rej_status == exp_status[rej_tag],
                      $sformatf("tag %0d rejected with %h, expected %h", rej_tag, rej_status, exp_status[rej_tag]));
                rej_count++;
                schedule_free(rej_tag);
            end
        end
    end

    // Media commands
    always @(posedge clk) begin
        int t;
        int chunks;
        job_t j;
        if (rst) begin
            m_media_cmd_ready <= 1'b0;
        end else begin
            m_media_cmd_ready <= chance(pct_media);
            if (m_media_cmd_valid && m_media_cmd_ready) begin
                t = m_media_cmd_tag;
                take_outcome(t, "media command");
                check(exp_live[t] && exp_status[t] == 0, $sformatf("media command for tag %0d expected %h", t, exp_status[t]));
                check(ttw_seen[t], $sformatf("tag %0d issued before its tag table write", t));
                check(m_media_cmd_opcode == exp_opcode[t] && m_media_cmd_nsid == exp_nsid[t]
                      && m_media_cmd_slba == exp_slba[t]
                      && {m_media_cmd_cdw15, m_media_cmd_cdw14, m_media_cmd_cdw13, m_media_cmd_cdw12} == exp_cdw[t]
                      && int'(m_media_cmd_len) == exp_len[t], $sformatf("media command payload of tag %0d", t));
                media_count++;
                media_times.push_back($time / PERIOD);
                chunks = (exp_len[t] + 4095) / 4096;
                jobs_left[t] = 0;
                for (int c = 0; c <= chunks && c < 32; c++) begin
                    j.tag = t;
                    j.chunk = c;
                    res_q[$urandom % 2].push_back(j);
                    jobs_left[t]++;
                end
                h2m_wait[t] = (exp_opcode[t] == 8'h01);
            end
        end
    end

    // Write queue
    always @(posedge clk) begin
        if (rst) begin
            h2m_cmd_ready <= 1'b0;
        end else begin
            h2m_cmd_ready <= chance(pct_h2m);
            if (h2m_cmd_valid && h2m_cmd_ready) begin
                check(exp_live[h2m_cmd_tag] && h2m_wait[h2m_cmd_tag] && int'(h2m_cmd_len) == exp_len[h2m_cmd_tag],
                      $sformatf("write queue entry for tag %0d", h2m_cmd_tag));
                h2m_wait[h2m_cmd_tag] = 1'b0;
                maybe_free(h2m_cmd_tag);
            end
        end
    end

    // Dispatch
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            disp_valid <= 1'b0;
        end else begin
            if (disp_valid && disp_ready) begin
                check(!ctl_stop, "dispatch taken while stopped");
                order_q.push_back(disp_tag);
                disp_done++;
            end
            if (!disp_valid || disp_ready) begin
                if (disp_q.size() > 0 && chance(pct_disp)) begin
                    disp_valid <= 1'b1;
                    disp_tag   <= disp_q.pop_front();
                end else begin
                    disp_valid <= 1'b0;
                end
            end
        end
    end

    // Resolution clients
    logic       rq_valid [2];
    logic [6:0] rq_tag [2];
    logic [4:0] rq_chunk [2];
    bit         res_out [2];
    job_t       res_cur [2];
    longint     res_t0 [2];
    bit         res_quiet [2];

    assign h2m_res_req_valid = rq_valid[0];
    assign h2m_res_req_tag   = rq_tag[0];
    assign h2m_res_req_chunk = rq_chunk[0];
    assign m2h_res_req_valid = rq_valid[1];
    assign m2h_res_req_tag   = rq_tag[1];
    assign m2h_res_req_chunk = rq_chunk[1];

    function automatic void check_resolution(input int port, input job_t j, input logic err, input logic [63:0] addr0,
                                             input logic [12:0] len0, input logic [63:0] addr1, input logic [12:0] len1);
        int len;
        int off;
        int chunk_len;
        int e_len0;
        int e_len1;
        string where;
        len   = exp_len[j.tag];
        off   = exp_off[j.tag];
        where = $sformatf("port %0d tag %0d chunk %0d", port, j.tag, j.chunk);
        res_count++;
        if (j.chunk * 4096 >= len) begin
            check(err === 1'b1 && len0 == 0 && len1 == 0 && addr0 == 0 && addr1 == 0, {where, " should be out of range"});
            res_err_count++;
        end else begin
            chunk_len = (len - j.chunk * 4096 > 4096) ? 4096 : len - j.chunk * 4096;
            e_len0 = (chunk_len < 4096 - off) ? chunk_len : 4096 - off;
            e_len1 = chunk_len - e_len0;
            check(err === 1'b0, {where, " unexpected error"});
            check(addr0 == exp_page[j.tag][j.chunk] + 64'(off) && int'(len0) == e_len0,
                  $sformatf("%s segment 0 %h+%0d, expected %h+%0d", where, addr0, len0,
                            exp_page[j.tag][j.chunk] + 64'(off), e_len0));
            check(int'(len1) == e_len1 && addr1 == ((e_len1 == 0) ? 64'd0 : exp_page[j.tag][j.chunk+1]),
                  $sformatf("%s segment 1 %h+%0d, expected %h+%0d", where, addr1, len1,
                            (e_len1 == 0) ? 64'd0 : exp_page[j.tag][j.chunk+1], e_len1));
        end
    endfunction

    always @(posedge clk) begin
        logic       rsp_valid [2];
        logic       rsp_ready [2];
        int         lat;
        bit         started;
        rsp_valid[0] = h2m_res_rsp_valid;
        rsp_valid[1] = m2h_res_rsp_valid;
        rsp_ready[0] = h2m_res_req_ready;
        rsp_ready[1] = m2h_res_req_ready;
        if (rst || ctl_clear) begin
            for (int p = 0; p < 2; p++) begin
                rq_valid[p] <= 1'b0;
                res_out[p] = 1'b0;
            end
        end else begin
            started = 1'b0;
            for (int p = 0; p < 2; p++) begin
                if (rq_valid[p] && rsp_ready[p]) begin
                    rq_valid[p] <= 1'b0;
                    res_out[p] = 1'b1;
                    res_t0[p] = $time / PERIOD;
                    res_quiet[p] = serial_res && !res_out[1-p] && !rq_valid[1-p] && !dut_dispatch_busy();
                end
                if (rsp_valid[p]) begin
                    check(res_out[p], $sformatf("resolution response on port %0d with none outstanding", p));
                    if (p == 0) check_resolution(p, res_cur[p], h2m_res_rsp_err, h2m_res_rsp_addr0, h2m_res_rsp_len0,
                                                 h2m_res_rsp_addr1, h2m_res_rsp_len1);
                    else check_resolution(p, res_cur[p], m2h_res_rsp_err, m2h_res_rsp_addr0, m2h_res_rsp_len0,
                                          m2h_res_rsp_addr1, m2h_res_rsp_len1);
                    lat = int'($time / PERIOD - res_t0[p]);
                    if (res_quiet[p]) begin
                        res_lat_count++;
                        res_lat_hist[(lat > 15) ? 15 : lat]++;
                        if (lat > res_lat_max) res_lat_max = lat;
                    end
                    res_out[p] = 1'b0;
                    jobs_left[res_cur[p].tag]--;
                    maybe_free(res_cur[p].tag);
                end
                if (!rq_valid[p] && !res_out[p] && res_q[p].size() > 0 && chance(pct_res)
                    && !(serial_res && (res_out[1-p] || rq_valid[1-p] || started))) begin
                    started = 1'b1;
                    res_cur[p] = res_q[p].pop_front();
                    rq_valid[p] <= 1'b1;
                    rq_tag[p]   <= res_cur[p].tag[6:0];
                    rq_chunk[p] <= res_cur[p].chunk[4:0];
                end
            end
        end
    end

    function automatic bit dut_dispatch_busy();
        return disp_valid || order_q.size() > 0;
    endfunction

    // Tag release
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            tag_free_valid <= 1'b0;
        end else begin
            tag_free_valid <= 1'b0;
            if (!hold_free && free_q.size() > 0 && $time / PERIOD >= free_q[0].due) begin
                tag_free_valid <= 1'b1;
                tag_free_tag   <= free_q[0].tag[6:0];
                for (int s = 0; s < 8; s++) begin
                    if (slot_user[s] == free_q[0].tag) slot_user[s] = -1;
                end
                exp_live[free_q[0].tag] = 1'b0;
                tag_pool.push_back(free_q[0].tag);
                void'(free_q.pop_front());
            end
        end
    end

    // Host memory answering list reads
    typedef struct {
        bit [63:0] addr;
        int        len;
        longint    due;
    } ar_t;
    ar_t ar_q [$];
    int  r_beat;
    int  list_ar_count = 0;
    always @(posedge clk) begin
        ar_t a;
        bit [63:0] b;
        if (rst) begin
            list_ar_ready <= 1'b0;
            list_r_valid  <= 1'b0;
            ar_q.delete();
            r_beat = 0;
        end else begin
            list_ar_ready <= chance(pct_ar);
            if (list_ar_valid && list_ar_ready) begin
                check(list_ar_addr[4:0] == 0 && list_ar_len <= 7
                      && (list_ar_addr[11:0] + (list_ar_len + 1) * 32) <= 4096,
                      $sformatf("list read %h len %0d", list_ar_addr, list_ar_len));
                a.addr = list_ar_addr;
                a.len  = list_ar_len;
                a.due  = $time / PERIOD + urange(r_lat_min, r_lat_max);
                ar_q.push_back(a);
                list_ar_count++;
            end
            if (list_r_valid && list_r_ready) begin
                r_beat++;
                if (r_beat > ar_q[0].len) begin
                    void'(ar_q.pop_front());
                    r_beat = 0;
                end
            end
            if (!list_r_valid || list_r_ready) begin
                if (ar_q.size() > 0 && $time / PERIOD >= ar_q[0].due && chance(pct_r)) begin
                    b = ar_q[0].addr + 64'(r_beat * 32);
                    list_r_valid <= 1'b1;
                    list_r_data  <= {host_read(b + 24), host_read(b + 16), host_read(b + 8), host_read(b)};
                    list_r_resp  <= err_beat.exists(b) ? 2'b10 : 2'b00;
                    list_r_last  <= (r_beat == ar_q[0].len);
                end else begin
                    list_r_valid <= 1'b0;
                end
            end
        end
    end

    // Watchdog
    longint cycles = 0;
    always @(posedge clk) begin
        cycles <= cycles + 1;
        if (cycles > WATCHDOG_CYCLES) begin
            $fatal(1, "watchdog: no finish after %0d cycles (%0d dispatched, %0d outcomes pending)", cycles, disp_done,
                   order_q.size());
        end
    end

    // Wait until every command has its outcome and every tag is back
    task automatic drain(input string what);
        int guard;
        guard = 0;
        while (disp_q.size() > 0 || disp_valid || order_q.size() > 0 || res_q[0].size() > 0 || res_q[1].size() > 0
               || res_out[0] || res_out[1] || rq_valid[0] || rq_valid[1] || free_q.size() > 0
               || tag_pool.size() != NUM_TAGS) begin
            @(negedge clk);
            guard++;
            if (guard > 200000) $fatal(1, "%s did not drain", what);
        end
        repeat (5) @(negedge clk);
    endtask

    task automatic set_timing(input bit fast);
        if (fast) begin
            cmd_lat_min = fast_latency; cmd_lat_max = fast_latency; ttr_lat_min = fast_latency; ttr_lat_max = fast_latency;
            pct_cmd = 100; pct_ttr = 100; pct_ttw = 100; pct_rej = 100; pct_media = 100; pct_h2m = 100;
            pct_ar = 100; pct_r = 100; pct_res = 100; pct_disp = 100; r_lat_min = 2; r_lat_max = 2;
        end else begin
            cmd_lat_min = 1; cmd_lat_max = 4; ttr_lat_min = 1; ttr_lat_max = 4;
            pct_cmd = 70; pct_ttr = 70; pct_ttw = 70; pct_rej = 60; pct_media = 60; pct_h2m = 60;
            pct_ar = 60; pct_r = 70; pct_res = 50; pct_disp = 60; r_lat_min = 2; r_lat_max = 40;
        end
    endtask

    task automatic random_cmd();
        int sel;
        int kind;
        int nlb;
        int off;
        int lq;
        inject_t inj;
        logic [7:0] opc;
        sel = urange(0, 99);
        opc = (sel < 45) ? 8'h02 : (sel < 90) ? 8'h01 : 8'h00;
        kind = urange(0, 9);
        nlb = (kind < 3) ? 7 : (kind < 5) ? urange(0, 31) : (kind < 8) ? urange(0, 255) : 255;
        off = chance(40) ? 0 : urange(0, 1023) * 4;
        case (urange(0, 5))
            0: lq = 0;
            1: lq = 511;
            2: lq = 510;
            3: lq = 480;
            default: lq = urange(0, 511);
        endcase
        inj = INJ_NONE;
        if (chance(15)) inj = inject_t'(urange(1, 11));
        if (inj == INJ_MDTS) nlb = urange(256, 400);
        issue(opc, nlb, off, lq, inj);
    endtask

    // Test sequence
    initial begin
        int base_media;
        int span;
        longint t_first;
        longint t_last;
        if (!$value$plusargs("fast_latency=%d", fast_latency)) fast_latency = 2;
        ctl_clear = 1'b0;
        ctl_stop  = 1'b0;
        cfg_lbads = 4'd9;
        cfg_nn    = 32'd4;
        hold_free = 1'b0;
        reset_books();
        for (int t = 0; t < NUM_TAGS; t++) begin
            tt_len[t] = '0;
            tt_slot[t] = '0;
            tt_slot_valid[t] = 1'b0;
        end
        repeat (4) @(negedge clk);
        rst = 1'b0;

        // Directed list layouts
        $display("[prp] directed: list layouts");
        issue_expect(8'h02, 23, 0, 510, INJ_NONE, 0, 3);
        issue_expect(8'h02, 39, 0, 510, INJ_NONE, 0, 5);
        issue_expect(8'h02, 255, 512, 480, INJ_NONE, 0, 33);
        issue_expect(8'h01, 255, 0, 481, INJ_NONE, 0, 32);
        issue_expect(8'h01, 100, 2044, 511, INJ_NONE, 0, 14);
        issue_expect(8'h02, 255, 4092, 0, INJ_NONE, 0, 33);
        issue_expect(8'h01, 15, 4, 0, INJ_NONE, 0, 3);
        issue_expect(8'h02, 0, 4064, 0, INJ_NONE, 0, 2);
        issue_expect(8'h02, 7, 0, 0, INJ_NONE, 0, 1);
        drain("list layouts");
        $display("[prp]   %0d passed, %0d failed, %0d list reads", n_pass, n_fail, list_ar_count);

        // Directed checks
        $display("[prp] directed: every rejection");
        issue_expect(8'h02, 7, 0, 0, INJ_FUSE, ST_IF_DNR, 0);
        issue_expect(8'h01, 7, 0, 0, INJ_PSDT, ST_IF_DNR, 0);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_ZERO, ST_INS_DNR, 0);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_HIGH, ST_INS_DNR, 0);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_ALL, ST_INS_DNR, 0);
        issue_expect(8'h00, 7, 0, 0, INJ_NS_ALL, 0, 0);
        issue_expect(8'h00, 7, 0, 0, INJ_NS_ZERO, ST_INS_DNR, 0);
        issue_expect(8'h00, 7, 0, 0, INJ_NONE, 0, 0);
        issue_expect(8'h02, 256, 0, 0, INJ_NONE, ST_IF_DNR, 0);
        issue_expect(8'h02, 255, 0, 0, INJ_NONE, 0, 32);
        issue_expect(8'h02, 7, 0, 0, INJ_PRP1_LOW, ST_PRP_DNR, 0);
        issue_expect(8'h02, 7, 8, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0);
        issue_expect(8'h02, 23, 0, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0);
        issue_expect(8'h02, 31, 0, 3, INJ_ENTRY, ST_PRP_DNR, 0);
        issue_expect(8'h01, 63, 0, 508, INJ_POINTER, ST_PRP_DNR, 0);
        issue_expect(8'h02, 63, 0, 100, INJ_READ_ERR, ST_DTE, 0);
        issue_expect(8'h01, 255, 0, 500, INJ_READ_ERR, ST_DTE, 0);
        issue_expect(8'h02, 255, 4092, 511, INJ_ENTRY, ST_PRP_DNR, 0);
        issue_expect(8'h02, 255, 8, 506, INJ_POINTER, ST_PRP_DNR, 0);
        issue_expect(8'h02, 255, 8, 505, INJ_NONE, 0, 33);
        drain("rejections");
        $display("[prp]   %0d passed, %0d failed, %0d rejected", n_pass, n_fail, rej_count);

        // Slot exhaustion
        $display("[prp] directed: ninth list waits for a slot");
        hold_free = 1'b1;
        base_media = media_count;
        for (int i = 0; i < 10; i++) issue(8'h02, 23, 0, urange(0, 511), INJ_NONE);
        repeat (3000) @(negedge clk);
        check(media_count - base_media == 8, $sformatf("%0d list commands issued with 8 slots held", media_count - base_media));
        hold_free = 1'b0;
        drain("slot exhaustion");
        check(media_count - base_media == 10, "every waiting list command issued after slots freed");

        // Random traffic
        $display("[prp] random: 1500 commands");
        for (int i = 0; i < 1500; i++) begin
            random_cmd();
            if (i % 500 == 499) $display("[prp]   %0d queued, %0d passed, %0d failed", i + 1, n_pass, n_fail);
        end
        drain("random traffic");
        $display("[prp]   %0d media, %0d rejected, %0d resolutions (%0d out of range), %0d list commands",
                 media_count, rej_count, res_count, res_err_count, list_cmd_count);

        // Larger blocks
        $display("[prp] random: 4 KiB blocks");
        cfg_lbads = 4'd12;
        for (int i = 0; i < 200; i++) begin
            issue(chance(50) ? 8'h01 : 8'h02, urange(0, 32), chance(50) ? 0 : urange(0, 1023) * 4, urange(0, 511),
                  chance(10) ? inject_t'(urange(1, 11)) : INJ_NONE);
        end
        drain("4 KiB blocks");
        cfg_lbads = 4'd9;

        // Resolution latency with idle ports
        $display("[prp] latency: resolution with idle ports");
        set_timing(1'b1);
        serial_res = 1'b1;
        for (int batch = 0; batch < 3; batch++) begin
            pct_res = 0;
            for (int i = 0; i < 6; i++) issue(8'h02, 15 + 8 * (6 * batch + i), 4 * i, 480 + i, INJ_NONE);
            while (disp_q.size() > 0 || disp_valid || order_q.size() > 0) @(negedge clk);
            pct_res = 100;
            drain("latency");
        end
        check(res_lat_count > 50 && res_lat_max <= 10,
              $sformatf("resolution latency at most 10 cycles (max %0d over %0d)", res_lat_max, res_lat_count));
        $display("[prp]   worst resolution latency %0d cycles over %0d requests", res_lat_max, res_lat_count);
        for (int l = 0; l < 16; l++) begin
            if (res_lat_hist[l] != 0) $display("[prp]     %0d cycles: %0d requests", l, res_lat_hist[l]);
        end
        serial_res = 1'b0;

        // Dispatch rate of 4 KiB Reads
        $display("[prp] throughput: back-to-back 4 KiB Reads");
        media_times.delete();
        pct_res = 0;
        for (int i = 0; i < 40; i++) issue(8'h02, 7, 0, 0, INJ_NONE);
        while (media_times.size() < 40) @(negedge clk);
        t_first = media_times[0];
        t_last = media_times[39];
        span = int'((t_last - t_first) / 39);
        check(span < 50, $sformatf("4 KiB Reads dispatch %0d cycles apart", span));
        $display("[prp]   4 KiB Reads issued every %0d cycles", span);
        pct_res = 100;
        drain("throughput");
        set_timing(1'b0);

        // Controller reset: stop during a chained list walk, drain list reads, clear
        $display("[prp] stop and clear in mid-traffic");
        r_lat_min = 60;
        r_lat_max = 80;
        base_media = list_ar_count;
        issue(8'h02, 63, 0, 511, INJ_NONE);
        for (int i = 0; i < 30; i++) random_cmd();
        while (list_ar_count == base_media) @(negedge clk);
        repeat (5) @(negedge clk);
        ctl_stop = 1'b1;
        r_lat_min = 2;
        r_lat_max = 40;
        repeat (20) @(negedge clk);
        while (ar_q.size() > 0 || list_r_valid) @(negedge clk);
        repeat (20) @(negedge clk);
        ctl_clear = 1'b1;
        @(negedge clk);
        ctl_clear = 1'b0;
        reset_books();
        ctl_stop = 1'b0;
        hold_free = 1'b1;
        base_media = media_count;
        for (int i = 0; i < 9; i++) issue(8'h01, 31, 0, urange(0, 511), INJ_NONE);
        repeat (3000) @(negedge clk);
        check(media_count - base_media == 8, $sformatf("%0d list commands issued after clear", media_count - base_media));
        hold_free = 1'b0;
        drain("after clear");

        // Stop while a failing list read is in flight
        $display("[prp] stop with a failing list read in flight");
        r_lat_min = 60;
        r_lat_max = 80;
        base_media = list_ar_count;
        issue(8'h02, 63, 0, 100, INJ_READ_ERR);
        while (list_ar_count == base_media) @(negedge clk);
        repeat (5) @(negedge clk);
        ctl_stop = 1'b1;
        base_media = rej_count;
        while (ar_q.size() > 0 || list_r_valid) @(negedge clk);
        repeat (50) @(negedge clk);
        check(rej_count == base_media, "no rejection raised while stopped");
        r_lat_min = 2;
        r_lat_max = 40;
        ctl_clear = 1'b1;
        @(negedge clk);
        ctl_clear = 1'b0;
        reset_books();
        ctl_stop = 1'b0;

        // Stop while the tag table write is held
        $display("[prp] stop with the tag table write held");
        pct_ttw = 0;
        for (int i = 0; i < 6; i++) issue(8'h02, 7, 0, 0, INJ_NONE);
        repeat (200) @(negedge clk);
        ctl_stop = 1'b1;
        base_media = media_count;
        pct_ttw = 100;
        repeat (200) @(negedge clk);
        check(media_count == base_media, $sformatf("%0d media commands issued while stopped", media_count - base_media));
        ctl_clear = 1'b1;
        @(negedge clk);
        ctl_clear = 1'b0;
        reset_books();
        ctl_stop = 1'b0;
        pct_ttw = 70;
        for (int i = 0; i < 20; i++) random_cmd();
        drain("after second clear");

        // Clear with command and table reads still in flight
        $display("[prp] clear with reads in flight");
        for (int round = 0; round < 6; round++) begin
            cmd_lat_min = 6; cmd_lat_max = 6; ttr_lat_min = 60; ttr_lat_max = 60;
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 15), 0, 0, INJ_NONE);
            if (round % 2 == 0) while (!ttr_busy) @(negedge clk);
            else while (!cmd_busy) @(negedge clk);
            ctl_stop = 1'b1;
            @(negedge clk);
            ctl_clear = 1'b1;
            @(negedge clk);
            ctl_clear = 1'b0;
            reset_books();
            ctl_stop = 1'b0;
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 15), 0, 0, INJ_NONE);
            drain("after clear with reads in flight");
        end

        // Clear while a table read taken on its second try is in flight
        $display("[prp] clear with a retried table read in flight");
        for (int round = 0; round < 4; round++) begin
            automatic int saved_pct_ttr = pct_ttr;
            cmd_lat_min = 6; cmd_lat_max = 6; ttr_lat_min = 60; ttr_lat_max = 60;
            pct_ttr = 0;
            @(negedge clk);
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 15), 0, 0, INJ_NONE);
            while (!ttr_req_valid) @(negedge clk);
            repeat (urange(1, 4)) @(negedge clk);
            check(ttr_req_valid && !ttr_req_ready && !ttr_busy, "table read waits for ready");
            pct_ttr = 100;
            while (!ttr_busy) @(negedge clk);
            repeat (round) @(negedge clk);
            ctl_stop = 1'b1;
            @(negedge clk);
            ctl_clear = 1'b1;
            @(negedge clk);
            ctl_clear = 1'b0;
            reset_books();
            ctl_stop = 1'b0;
            pct_ttr = saved_pct_ttr;
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 15), 0, 0, INJ_NONE);
            drain("after clear with a retried table read in flight");
        end
        set_timing(1'b0);

        // Reset in mid-traffic, then a dispatch in the first cycle after it
        $display("[prp] reset in mid-traffic");
        for (int i = 0; i < 30; i++) random_cmd();
        repeat (urange(100, 400)) @(negedge clk);
        rst = 1'b1;
        repeat (3) @(negedge clk);
        reset_books();
        base_media = media_count;
        issue(8'h02, 63, 8, 505, INJ_NONE);
        pct_disp = 100;
        rst = 1'b0;
        drain("after reset");
        check(media_count - base_media == 1, "first command after reset issued");
        for (int i = 0; i < 100; i++) random_cmd();
        drain("traffic after reset");
        pct_disp = 60;

        $display("[prp] %0d media commands, %0d rejections, %0d resolutions, %0d list reads",
                 media_count, rej_count, res_count, list_ar_count);
        $display("%0d passed, %0d failed", n_pass, n_fail);
        if (n_fail != 0) $fatal(1, "PRP walker test failed");
        $finish;
    end

endmodule
