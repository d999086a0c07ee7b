// PRP walker unit testbench
`include "rnv_defs.vh"

module tb_prp;

    localparam int NUM_TAGS = `RNV_NUM_TAGS;
    localparam int MAX_PAGES = 33;
    localparam int PERIOD = 3;
    localparam longint WATCHDOG_CYCLES = 900000;

    localparam logic [14:0] ST_IF_DNR  = `RNV_ST_INVALID_FIELD | 15'h4000;
    localparam logic [14:0] ST_INS_DNR = `RNV_ST_INVALID_NS | 15'h4000;
    localparam logic [14:0] ST_PRP_DNR = `RNV_ST_PRP_OFFSET | 15'h4000;
    localparam logic [14:0] ST_DTE     = `RNV_ST_DATA_XFER_ERR;

    localparam int CLASS_KEEP = -1;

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
    logic [`RNV_CLASS_W-1:0]     disp_class;
    logic                        prp_list_done;
    logic                        prp_slot_free;
    logic                        prp_write_slot_ok;
    logic                        prp_cmd_req_valid;
    logic                        prp_cmd_req_ready;
    logic [`RNV_TAG_W:0]         prp_cmd_req_addr;
    logic                        prp_cmd_req_write;
    logic [`RNV_LANE_W-1:0]      prp_cmd_req_lane;
    logic [63:0]                 prp_cmd_req_wdata;
    logic                        prp_cmd_rsp_valid;
    logic [`RNV_DATA_W-1:0]      prp_cmd_rsp_data;
    logic                        ttw_valid;
    logic                        ttw_ready;
    logic [`RNV_TAG_W-1:0]       ttw_tag;
    logic [`RNV_LEN_W-1:0]       ttw_len;
    logic [2:0]                  ttw_unit_offset;
    logic [`RNV_SLOT_W-1:0]      ttw_slot;
    logic                        ttw_slot_valid;
    logic                        ttw_write;
    logic                        ttr_req_valid;
    logic                        ttr_req_ready;
    logic [`RNV_TAG_W-1:0]       ttr_req_tag;
    logic                        ttr_rsp_valid;
    logic [`RNV_LEN_W-1:0]       ttr_rsp_len;
    logic [`RNV_SLOT_W-1:0]      ttr_rsp_slot;
    logic                        ttr_rsp_slot_valid;
    logic                        ttr_rsp_write;
    logic [2:0]                  ttr_rsp_unit_offset;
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
    logic [`RNV_TAG_W-1:0]       h2m_cmd_tag;
    logic                        media_acc_valid;
    logic [`RNV_TAG_W-1:0]       media_acc_tag;
    logic                        h2m_res_req_valid;
    logic                        h2m_res_req_ready;
    logic [`RNV_TAG_W-1:0]       h2m_res_req_tag;
    logic [`RNV_CHUNK_W-1:0]     h2m_res_req_chunk;
    logic                        h2m_res_rsp_valid;
    logic                        h2m_res_rsp_err;
    logic                        h2m_res_rsp_last;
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
    logic                        m2h_res_rsp_last;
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

    function automatic longint now();
        return $time / PERIOD;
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
    int pct_ar = 60;
    int pct_r = 70;
    int pct_res = 50;
    int pct_disp = 60;
    int pct_misclass = 0;
    int free_delay_max = 30;
    int fast_latency = 2;
    bit hold_free = 1'b0;
    int slba_sector = -1;
    bit serial_res = 1'b0;

    // Command store, tag table and host memory models
    logic [255:0] cmd_mem [0:255];
    logic [`RNV_LEN_W-1:0]  tt_len [NUM_TAGS];
    logic [`RNV_SLOT_W-1:0] tt_slot [NUM_TAGS];
    logic                   tt_slot_valid [NUM_TAGS];
    logic                   tt_write [NUM_TAGS];
    logic [2:0]             tt_unit_offset [NUM_TAGS];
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

    // Class by the tracker's rule, from the opcode, PRP1 offset, NLB and LBADS
    function automatic int tracker_class(input logic [7:0] opc, input int nlb, input int off, input int lbads);
        longint size;
        longint pages;
        if (opc != 8'h01 && opc != 8'h02) return 0;
        size = (longint'(nlb) + 1) << lbads;
        if (size > 131072) return 0;
        pages = (longint'(off) + size + 4095) / 4096;
        if (pages <= 2) return 0;
        return (pages <= 4) ? 1 : 2;
    endfunction

    // Expected outcome per tag, from the reference model
    bit                  exp_live [NUM_TAGS];
    logic [14:0]         exp_status [NUM_TAGS];
    int                  exp_len [NUM_TAGS];
    int                  exp_off [NUM_TAGS];
    int                  exp_unit_bytes [NUM_TAGS];
    int                  exp_chunks [NUM_TAGS];
    int                  exp_pages [NUM_TAGS];
    int                  exp_class [NUM_TAGS];
    int                  disp_class_of [NUM_TAGS];
    bit [63:0]           exp_page [NUM_TAGS][MAX_PAGES + 1];
    logic [7:0]          exp_opcode [NUM_TAGS];
    logic [31:0]         exp_nsid [NUM_TAGS];
    logic [63:0]         exp_slba [NUM_TAGS];
    int                  exp_nlb [NUM_TAGS];
    int                  exp_lbads [NUM_TAGS];
    logic [127:0]        exp_cdw [NUM_TAGS];
    logic [255:0]        exp_word [NUM_TAGS][2];
    bit                  ttw_seen [NUM_TAGS];
    bit                  in_walker [NUM_TAGS];
    bit                  issued [NUM_TAGS];
    bit                  rejected [NUM_TAGS];
    bit [2:0]            lanes_seen [NUM_TAGS];
    int                  jobs_left [NUM_TAGS];
    int                  slot_user [8];

    // Reference model of the checks, the class check and the list walk
    function automatic void model_cmd(input int tag, input int dclass);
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
        int           own;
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
        own      = tracker_class(opc, int'(nlb), int'(prp1[11:0]), int'(cfg_lbads));
        disp_class_of[tag] = dclass;
        exp_class[tag]  = own;
        exp_opcode[tag] = opc;
        exp_nsid[tag]   = nsid;
        exp_slba[tag]   = c[383:320];
        exp_nlb[tag]    = int'(nlb);
        exp_lbads[tag]  = int'(cfg_lbads);
        exp_cdw[tag]    = c[511:384];
        exp_word[tag][0] = c[255:0];
        exp_word[tag][1] = c[511:256];
        if (is_data) blen = (longint'(nlb) + 1) << cfg_lbads;
        if (c[9:8] != 0 || c[15:14] != 0) begin
            status = ST_IF_DNR;
        end else if (!((nsid >= 1 && nsid <= cfg_nn) || (is_flush && nsid == 32'hFFFF_FFFF))) begin
            status = ST_INS_DNR;
        end else if (is_data && blen > 131072) begin
            status = ST_IF_DNR;
        end else if (is_data && prp1[1:0] != 0) begin
            status = ST_PRP_DNR;
        end else begin
            if (is_data) begin
                off   = int'(prp1[11:0]);
                pages = int'((off + blen + 4095) / 4096);
                exp_page[tag][0] = prp1 & ~64'hFFF;
            end
            if (pages == 2 && prp2[11:0] != 0) begin
                status = ST_PRP_DNR;
            end else if (pages > 2 && prp2[2:0] != 0) begin
                status = ST_PRP_DNR;
            end else if (own != dclass) begin
                status = ST_IF_DNR;
            end else if (pages == 2) begin
                exp_page[tag][1] = prp2;
            end else if (pages > 2) begin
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
        exp_status[tag] = status;
        exp_len[tag]    = is_data ? int'(blen) : 0;
        exp_off[tag]    = off;
        exp_pages[tag]  = pages;

        // Chunks are the command's 4 KiB units, counted by LBA with the LBADS that checks it
        exp_unit_bytes[tag] = 0;
        exp_chunks[tag]     = 0;
        if (is_data && status == 0) begin
            bit [64:0] first_lba;
            bit [64:0] last_lba;
            bit [64:0] per_unit;
            first_lba = {1'b0, exp_slba[tag]};
            last_lba  = first_lba + 65'(nlb);
            per_unit  = 65'd1 << (12 - cfg_lbads);
            exp_chunks[tag]     = int'(last_lba / per_unit - first_lba / per_unit) + 1;
            exp_unit_bytes[tag] = int'((first_lba % per_unit) << cfg_lbads);
        end

        // A short list ends up in the command store lanes
        if (status == 0 && pages >= 3 && pages <= 4) begin
            exp_word[tag][1][63:0] = exp_page[tag][1];
            exp_word[tag][0][127:64] = exp_page[tag][2];
            if (pages == 4) exp_word[tag][0][191:128] = exp_page[tag][3];
        end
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
        if (slba_sector >= 0) c[322:320] = 3'(slba_sector);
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

    // Free tags, the tracker's waiting commands and counters
    int tag_pool [$];
    int trk_q [$];
    int walker_count = 0;
    int media_count = 0;
    int rej_count = 0;
    int res_count = 0;
    int res_err_count = 0;
    int res_past_end = 0;
    int res_mid_unit = 0;
    int res_chunk32 = 0;
    int res_two_seg = 0;
    int list_cmd_count = 0;
    int short_cmd_count = 0;
    int lane_write_count = 0;
    int list_done_count = 0;
    int misclass_count = 0;
    longint media_times [$];
    int res_lat_max = 0;
    int res_lat_count = 0;
    int res_lat_hist [16];
    longint disp_done = 0;
    bit credit = 1'b1;
    int done_owed = 0;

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
            exp_live[t]   = 1'b0;
            ttw_seen[t]   = 1'b0;
            in_walker[t]  = 1'b0;
            issued[t]     = 1'b0;
            rejected[t]   = 1'b0;
            lanes_seen[t] = 3'b000;
            jobs_left[t]  = 0;
        end
        for (int s = 0; s < 8; s++) slot_user[s] = -1;
        trk_q.delete();
        res_q[0].delete();
        res_q[1].delete();
        free_q.delete();
        walker_count = 0;
        credit = 1'b1;
        done_owed = 0;
    endfunction

    function automatic void schedule_free(input int tag);
        free_t f;
        f.tag = tag;
        f.due = now() + urange(1, free_delay_max);
        free_q.push_back(f);
    endfunction

    function automatic void maybe_free(input int tag);
        if (jobs_left[tag] == 0) schedule_free(tag);
    endfunction

    // Queue a new command on a free tag, classed as the tracker would or as forced
    task automatic issue_class(input logic [7:0] opc, input int nlb, input int off, input int list_qword,
                               input inject_t inj, input int force_class);
        int tag;
        int pick;
        int dclass;
        while (tag_pool.size() == 0) @(negedge clk);
        pick = urange(0, tag_pool.size() - 1);
        tag = tag_pool[pick];
        tag_pool.delete(pick);
        make_cmd(tag, opc, nlb, off, list_qword, inj);
        dclass = tracker_class(opc, nlb, int'(cmd_mem[{tag[6:0], 1'b0}][203:192]), int'(cfg_lbads));
        if (force_class != CLASS_KEEP) dclass = force_class;
        model_cmd(tag, dclass);
        exp_live[tag] = 1'b1;
        ttw_seen[tag] = 1'b0;
        issued[tag] = 1'b0;
        rejected[tag] = 1'b0;
        lanes_seen[tag] = 3'b000;
        if (exp_status[tag] == 0 && exp_pages[tag] > 2) list_cmd_count++;
        if (exp_status[tag] == 0 && exp_pages[tag] > 2 && exp_pages[tag] <= 4) short_cmd_count++;
        if (dclass != exp_class[tag]) misclass_count++;
        trk_q.push_back(tag);
    endtask

    task automatic issue(input logic [7:0] opc, input int nlb, input int off, input int list_qword, input inject_t inj);
        issue_class(opc, nlb, off, list_qword, inj, chance(pct_misclass) ? urange(0, 2) : CLASS_KEEP);
    endtask

    // Queue a command whose outcome was worked out by hand
    task automatic issue_expect(input logic [7:0] opc, input int nlb, input int off, input int list_qword,
                                input inject_t inj, input logic [14:0] status, input int pages, input int force_class);
        int tag;
        issue_class(opc, nlb, off, list_qword, inj, force_class);
        tag = trk_q[trk_q.size() - 1];
        check(exp_status[tag] == status && (status != 0 || exp_pages[tag] == pages),
              $sformatf("model gives %h with %0d pages for case %0d, expected %h with %0d", exp_status[tag],
                        exp_pages[tag], inj, status, pages));
    endtask

    // Command store reads and lane writes
    bit   cmd_busy;
    bit   cmd_is_write;
    int   cmd_left;
    logic [7:0] cmd_addr_q;
    logic [1:0] cmd_lane_q;
    logic [63:0] cmd_wdata_q;

    function automatic void check_lane_write(input logic [7:0] addr, input logic [1:0] lane, input logic [63:0] data);
        int tag;
        tag = addr[7:1];
        check(in_walker[tag] && exp_live[tag] && disp_class_of[tag] == 1 && exp_class[tag] == 1 && exp_status[tag] == 0,
              $sformatf("lane write for tag %0d, which has no short list", tag));
        check((addr[0] && lane == 0) || (!addr[0] && (lane == 1 || lane == 2)),
              $sformatf("lane write to word %0d lane %0d of tag %0d", addr[0], lane, tag));
        check(lane < exp_pages[tag] - 1, $sformatf("lane %0d written for tag %0d with %0d pages", lane, tag, exp_pages[tag]));
        check(data == exp_page[tag][lane + 1],
              $sformatf("tag %0d entry %0d written as %h, expected %h", tag, lane, data, exp_page[tag][lane + 1]));
        check(!lanes_seen[tag][lane], $sformatf("tag %0d lane %0d written twice", tag, lane));
        lanes_seen[tag][lane] = 1'b1;
        lane_write_count++;
    endfunction

    function automatic void apply_request(input logic [7:0] addr, input bit is_write, input logic [1:0] lane,
                                          input logic [63:0] data);
        prp_cmd_rsp_valid <= 1'b1;
        if (is_write) begin
            cmd_mem[addr][64*lane+:64] = data;
            prp_cmd_rsp_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        end else begin
            prp_cmd_rsp_data <= cmd_mem[addr];
        end
    endfunction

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
                    apply_request(cmd_addr_q, cmd_is_write, cmd_lane_q, cmd_wdata_q);
                    cmd_busy = 1'b0;
                end else begin
                    cmd_left--;
                end
            end
            if (prp_cmd_req_valid && prp_cmd_req_ready) begin
                check(!cmd_busy, "command store request accepted while one is outstanding");
                if (prp_cmd_req_write) check_lane_write(prp_cmd_req_addr, prp_cmd_req_lane, prp_cmd_req_wdata);
                lat = urange(cmd_lat_min, cmd_lat_max);
                if (lat <= 1) begin
                    apply_request(prp_cmd_req_addr, prp_cmd_req_write, prp_cmd_req_lane, prp_cmd_req_wdata);
                end else begin
                    cmd_busy = 1'b1;
                    cmd_left = lat - 2;
                    cmd_addr_q = prp_cmd_req_addr;
                    cmd_is_write = prp_cmd_req_write;
                    cmd_lane_q = prp_cmd_req_lane;
                    cmd_wdata_q = prp_cmd_req_wdata;
                end
            end
            prp_cmd_req_ready <= chance(pct_cmd);
        end
    end

    // Tag table reads
    bit   ttr_busy;
    int   ttr_left;
    int   ttr_tag_q;
    function automatic void answer_ttr(input int tag);
        ttr_rsp_valid      <= 1'b1;
        ttr_rsp_len        <= tt_len[tag];
        ttr_rsp_slot       <= tt_slot[tag];
        ttr_rsp_slot_valid <= tt_slot_valid[tag];
        ttr_rsp_write      <= tt_write[tag];
        ttr_rsp_unit_offset <= tt_unit_offset[tag];
    endfunction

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
                    answer_ttr(ttr_tag_q);
                    ttr_busy = 1'b0;
                end else begin
                    ttr_left--;
                end
            end
            if (ttr_req_valid && ttr_req_ready) begin
                check(!ttr_busy, "tag table read accepted while one is outstanding");
                lat = urange(ttr_lat_min, ttr_lat_max);
                if (lat <= 1) begin
                    answer_ttr(ttr_req_tag);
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
                check(in_walker[ttw_tag] && !ttw_seen[ttw_tag], "tag table write for a command in the walker, once");
                check(exp_status[ttw_tag] == 0, $sformatf("tag table write only for a passing command (tag %0d)", ttw_tag));
                check(int'(ttw_len) == exp_len[ttw_tag],
                      $sformatf("tag %0d length %0d, expected %0d", ttw_tag, ttw_len, exp_len[ttw_tag]));
                check(ttw_slot_valid == (exp_pages[ttw_tag] > 4), $sformatf("tag %0d slot valid", ttw_tag));
                check(ttw_write == (exp_opcode[ttw_tag] == 8'h01), $sformatf("tag %0d Write flag", ttw_tag));
                check(int'(ttw_unit_offset) * 512 == exp_unit_bytes[ttw_tag],
                      $sformatf("tag %0d unit offset %0d sectors, expected %0d bytes", ttw_tag, ttw_unit_offset,
                                exp_unit_bytes[ttw_tag]));
                if (ttw_slot_valid) begin
                    check(slot_user[ttw_slot] == -1, $sformatf("slot %0d already held by tag %0d", ttw_slot, slot_user[ttw_slot]));
                    slot_user[ttw_slot] = ttw_tag;
                end
                tt_len[ttw_tag]        = ttw_len;
                tt_slot[ttw_tag]       = ttw_slot;
                tt_slot_valid[ttw_tag] = ttw_slot_valid;
                tt_write[ttw_tag]      = ttw_write;
                tt_unit_offset[ttw_tag] = ttw_unit_offset;
                ttw_seen[ttw_tag]      = 1'b1;
            end
        end
    end

    // Every outcome belongs to a command in the walker, once
    function automatic void take_outcome(input int tag, input string kind);
        check(in_walker[tag], $sformatf("%s for tag %0d, which is not in the walker", kind, tag));
        if (in_walker[tag]) begin
            in_walker[tag] = 1'b0;
            walker_count--;
            if (disp_class_of[tag] != 0) done_owed++;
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
                rejected[rej_tag] = 1'b1;
                schedule_free(rej_tag);
            end
        end
    end

    // Media commands, Write starts and media accepts
    always @(posedge clk) begin
        int t;
        int chunks;
        bit take;
        job_t j;
        if (rst) begin
            m_media_cmd_ready <= 1'b0;
        end else begin
            take = m_media_cmd_valid && m_media_cmd_ready;
            check(media_acc_valid == take && (!take || media_acc_tag == m_media_cmd_tag), "media accept pulse");
            check(h2m_cmd_valid == (take && m_media_cmd_opcode == 8'h01) && (!h2m_cmd_valid || h2m_cmd_tag == m_media_cmd_tag),
                  "Write start pulse");
            m_media_cmd_ready <= chance(pct_media);
            if (take) begin
                t = m_media_cmd_tag;
                take_outcome(t, "media command");
                check(exp_live[t] && exp_status[t] == 0, $sformatf("media command for tag %0d expected %h", t, exp_status[t]));
                check(ttw_seen[t], $sformatf("tag %0d issued before its tag table write", t));
                check(m_media_cmd_opcode == exp_opcode[t] && m_media_cmd_nsid == exp_nsid[t]
                      && m_media_cmd_slba == exp_slba[t]
                      && {m_media_cmd_cdw15, m_media_cmd_cdw14, m_media_cmd_cdw13, m_media_cmd_cdw12} == exp_cdw[t]
                      && int'(m_media_cmd_len) == exp_len[t], $sformatf("media command payload of tag %0d", t));
                check(cmd_mem[{t[6:0], 1'b0}] == exp_word[t][0] && cmd_mem[{t[6:0], 1'b1}] == exp_word[t][1],
                      $sformatf("command store words of tag %0d after its list", t));
                check(lanes_seen[t] == ((exp_pages[t] == 3) ? 3'b011 : (exp_pages[t] == 4) ? 3'b111 : 3'b000),
                      $sformatf("tag %0d lane writes %b for %0d pages", t, lanes_seen[t], exp_pages[t]));
                issued[t] = 1'b1;
                media_count++;
                media_times.push_back(now());
                // Ask for every chunk, the one past the end, and now and then one far past it
                chunks = exp_chunks[t];
                jobs_left[t] = 0;
                for (int c = 0; c <= chunks + 1; c++) begin
                    j.tag = t;
                    j.chunk = (c <= chunks) ? c : urange(chunks + 1, 63);
                    if (c <= chunks || chance(25)) begin
                        res_q[$urandom % 2].push_back(j);
                        jobs_left[t]++;
                    end
                end
                if (jobs_left[t] == 0) schedule_free(t);
            end
        end
    end

    // Tracker: dispatch in fetch order, listed commands only with the credit, long Writes only
    // while Writes hold fewer than their share of the slots
    function automatic int pick_waiting();
        for (int i = 0; i < trk_q.size(); i++) begin
            int c;
            bit slot_ok;
            c = disp_class_of[trk_q[i]];
            slot_ok = prp_slot_free && (exp_opcode[trk_q[i]] != 8'h01 || prp_write_slot_ok);
            if (c == 0 || (credit && (c == 1 || slot_ok))) return i;
        end
        return -1;
    endfunction

    always @(posedge clk) begin
        int idx;
        if (rst || ctl_clear) begin
            disp_valid <= 1'b0;
        end else begin
            if (prp_list_done) begin
                check(done_owed > 0 && !credit, "list credit returned for a listed command that left");
                if (done_owed > 0) done_owed--;
                credit = 1'b1;
                list_done_count++;
            end
            if (disp_valid && disp_ready) begin
                check(!ctl_stop, "dispatch taken while stopped");
                in_walker[disp_tag] = 1'b1;
                walker_count++;
                disp_done++;
            end
            if (!disp_valid || disp_ready) begin
                idx = ctl_stop ? -1 : pick_waiting();
                if (idx >= 0 && chance(pct_disp)) begin
                    disp_valid <= 1'b1;
                    disp_tag   <= trk_q[idx][6:0];
                    disp_class <= disp_class_of[trk_q[idx]][1:0];
                    if (disp_class_of[trk_q[idx]] != 0) credit = 1'b0;
                    trk_q.delete(idx);
                end else begin
                    disp_valid <= 1'b0;
                end
            end
        end
    end

    // Resolution clients
    logic       rq_valid [2];
    logic [6:0] rq_tag [2];
    logic [`RNV_CHUNK_W-1:0] rq_chunk [2];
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

    function automatic void check_resolution(input int port, input job_t j, input logic err, input logic last,
                                             input logic [63:0] addr0, input logic [12:0] len0,
                                             input logic [63:0] addr1, input logic [12:0] len1);
        int        len;
        int        off;
        int        chunks;
        int        lbads;
        int        b0;
        int        b1;
        int        page;
        int        page_off;
        int        e_len0;
        int        e_len1;
        bit [64:0] first_lba;
        bit [64:0] last_lba;
        bit [64:0] per_unit;
        bit [64:0] unit;
        bit [64:0] lba_lo;
        bit [64:0] lba_hi;
        string     where;
        len    = exp_len[j.tag];
        off    = exp_off[j.tag];
        chunks = exp_chunks[j.tag];
        where  = $sformatf("port %0d tag %0d chunk %0d", port, j.tag, j.chunk);
        res_count++;
        check(last === (j.chunk >= chunks - 1),
              $sformatf("%s last flag %b with %0d chunks", where, last, chunks));
        if (j.chunk >= chunks || (port == 1 && exp_opcode[j.tag] == 8'h01)) begin
            check(err === 1'b1 && len0 == 0 && len1 == 0 && addr0 == 0 && addr1 == 0, {where, " should be an error"});
            res_err_count++;
            if (j.chunk >= chunks && chunks > 0) res_past_end++;
        end else begin
            // The chunk's LBAs are those of its unit inside the command
            lbads     = exp_lbads[j.tag];
            first_lba = {1'b0, exp_slba[j.tag]};
            last_lba  = first_lba + 65'(exp_nlb[j.tag]);
            per_unit  = 65'd1 << (12 - lbads);
            unit      = first_lba / per_unit + 65'(j.chunk);
            lba_lo    = (unit * per_unit > first_lba) ? unit * per_unit : first_lba;
            lba_hi    = ((unit + 1) * per_unit - 1 < last_lba) ? (unit + 1) * per_unit - 1 : last_lba;
            b0        = int'((lba_lo - first_lba) << lbads);
            b1        = int'((lba_hi + 1 - first_lba) << lbads);

            // Command byte b sits at host page (off + b) / 4096
            page     = (off + b0) / 4096;
            page_off = (off + b0) % 4096;
            e_len0   = (b1 - b0 < 4096 - page_off) ? b1 - b0 : 4096 - page_off;
            e_len1   = b1 - b0 - e_len0;
            if (j.chunk == 0 && exp_unit_bytes[j.tag] != 0) res_mid_unit++;
            if (j.chunk == 32) res_chunk32++;
            if (e_len1 != 0) res_two_seg++;
            check(err === 1'b0, {where, " unexpected error"});
            check(addr0 == exp_page[j.tag][page] + 64'(page_off) && int'(len0) == e_len0,
                  $sformatf("%s segment 0 %h+%0d, expected %h+%0d", where, addr0, len0,
                            exp_page[j.tag][page] + 64'(page_off), e_len0));
            check(int'(len1) == e_len1 && addr1 == ((e_len1 == 0) ? 64'd0 : exp_page[j.tag][page+1]),
                  $sformatf("%s segment 1 %h+%0d, expected %h+%0d", where, addr1, len1,
                            (e_len1 == 0) ? 64'd0 : exp_page[j.tag][page+1], e_len1));
        end
    endfunction

    function automatic bit dut_dispatch_busy();
        return disp_valid || walker_count > 0;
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
                    res_t0[p] = now();
                    res_quiet[p] = serial_res && !res_out[1-p] && !rq_valid[1-p] && !dut_dispatch_busy();
                end
                if (rsp_valid[p]) begin
                    check(res_out[p], $sformatf("resolution response on port %0d with none outstanding", p));
                    if (p == 0) check_resolution(p, res_cur[p], h2m_res_rsp_err, h2m_res_rsp_last, h2m_res_rsp_addr0,
                                                 h2m_res_rsp_len0, h2m_res_rsp_addr1, h2m_res_rsp_len1);
                    else check_resolution(p, res_cur[p], m2h_res_rsp_err, m2h_res_rsp_last, m2h_res_rsp_addr0,
                                          m2h_res_rsp_len0, m2h_res_rsp_addr1, m2h_res_rsp_len1);
                    lat = int'(now() - res_t0[p]);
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
                    rq_chunk[p] <= res_cur[p].chunk[`RNV_CHUNK_W-1:0];
                end
            end
        end
    end

    // Tag release
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            tag_free_valid <= 1'b0;
        end else begin
            tag_free_valid <= 1'b0;
            if (!hold_free && free_q.size() > 0 && now() >= free_q[0].due) begin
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
                a.due  = now() + urange(r_lat_min, r_lat_max);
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
                if (ar_q.size() > 0 && now() >= ar_q[0].due && chance(pct_r)) begin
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
            $fatal(1, "watchdog: no finish after %0d cycles (%0d dispatched, %0d in the walker)", cycles, disp_done,
                   walker_count);
        end
    end

    // Wait until every command has its outcome and every tag is back
    task automatic drain(input string what);
        int guard;
        guard = 0;
        while (trk_q.size() > 0 || disp_valid || walker_count > 0 || done_owed > 0 || res_q[0].size() > 0
               || res_q[1].size() > 0 || res_out[0] || res_out[1] || rq_valid[0] || rq_valid[1] || free_q.size() > 0
               || tag_pool.size() != NUM_TAGS) begin
            @(negedge clk);
            guard++;
            if (guard > 200000) $fatal(1, "%s did not drain", what);
        end
        repeat (5) @(negedge clk);
        check(credit && done_owed == 0, $sformatf("list credit home after %s", what));
    endtask

    // Clear a stopped walker once its list reads are back, as the controller reset does, then wait out
    // a store request owed so that it cannot land on a new command
    task automatic clear_walker();
        while (ar_q.size() > 0 || list_r_valid) @(negedge clk);
        ctl_clear = 1'b1;
        @(negedge clk);
        ctl_clear = 1'b0;
        reset_books();
        while (cmd_busy) @(negedge clk);
        ctl_stop = 1'b0;
    endtask

    task automatic wait_cycles_for(input string what, ref int counter, input int target, input int limit);
        int guard;
        guard = 0;
        while (counter < target) begin
            @(negedge clk);
            guard++;
            if (guard > limit) begin
                check(1'b0, $sformatf("%s: %0d of %0d after %0d cycles", what, counter, target, limit));
                return;
            end
        end
    endtask

    task automatic set_timing(input bit fast);
        if (fast) begin
            cmd_lat_min = fast_latency; cmd_lat_max = fast_latency; ttr_lat_min = fast_latency; ttr_lat_max = fast_latency;
            pct_cmd = 100; pct_ttr = 100; pct_ttw = 100; pct_rej = 100; pct_media = 100;
            pct_ar = 100; pct_r = 100; pct_res = 100; pct_disp = 100; r_lat_min = 2; r_lat_max = 2;
        end else begin
            cmd_lat_min = 1; cmd_lat_max = 4; ttr_lat_min = 1; ttr_lat_max = 4;
            pct_cmd = 70; pct_ttr = 70; pct_ttw = 70; pct_rej = 60; pct_media = 60;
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
        kind = urange(0, 11);
        nlb = (kind < 3) ? 7 : (kind < 5) ? urange(0, 31) : (kind < 7) ? urange(8, 31) : (kind < 10) ? urange(0, 255) : 255;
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

    // Last tag queued
    function automatic int last_tag();
        return trk_q[trk_q.size() - 1];
    endfunction

    // Test sequence
    initial begin
        int base_media;
        int base_lane;
        int base_rej;
        int span;
        int long_tag;
        int list_tag;
        int plain_tag;
        int others [$];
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
            tt_write[t] = 1'b0;
            tt_unit_offset[t] = '0;
        end
        repeat (4) @(negedge clk);
        rst = 1'b0;

        // Directed list layouts, long lists
        $display("[prp] directed: long list layouts");
        issue_expect(8'h02, 39, 0, 510, INJ_NONE, 0, 5, CLASS_KEEP);
        issue_expect(8'h02, 255, 512, 480, INJ_NONE, 0, 33, CLASS_KEEP);
        issue_expect(8'h01, 255, 0, 481, INJ_NONE, 0, 32, CLASS_KEEP);
        issue_expect(8'h01, 100, 2044, 511, INJ_NONE, 0, 14, CLASS_KEEP);
        issue_expect(8'h02, 255, 4092, 0, INJ_NONE, 0, 33, CLASS_KEEP);
        issue_expect(8'h02, 255, 8, 505, INJ_NONE, 0, 33, CLASS_KEEP);
        issue_expect(8'h01, 31, 4092, 511, INJ_NONE, 0, 5, CLASS_KEEP);
        issue_expect(8'h02, 0, 4064, 0, INJ_NONE, 0, 2, CLASS_KEEP);
        issue_expect(8'h02, 7, 0, 0, INJ_NONE, 0, 1, CLASS_KEEP);
        drain("long list layouts");
        $display("[prp]   %0d passed, %0d failed, %0d list reads", n_pass, n_fail, list_ar_count);

        // Short lists of two and three entries, in one beat, across beats and across a list page
        $display("[prp] directed: short list layouts");
        base_lane = lane_write_count;
        issue_expect(8'h02, 23, 0, 510, INJ_NONE, 0, 3, CLASS_KEEP);
        issue_expect(8'h02, 23, 0, 511, INJ_NONE, 0, 3, CLASS_KEEP);
        issue_expect(8'h01, 31, 0, 510, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h01, 31, 0, 511, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h02, 31, 0, 0, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h02, 15, 4, 3, INJ_NONE, 0, 3, CLASS_KEEP);
        issue_expect(8'h02, 23, 2048, 2, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h01, 23, 2048, 3, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h02, 24, 3584, 509, INJ_NONE, 0, 4, CLASS_KEEP);
        issue_expect(8'h01, 15, 4064, 509, INJ_NONE, 0, 3, CLASS_KEEP);
        drain("short list layouts");
        check(lane_write_count - base_lane == 2 + 2 + 3 + 3 + 3 + 2 + 3 + 3 + 3 + 2,
              $sformatf("%0d lane writes for the short lists", lane_write_count - base_lane));
        $display("[prp]   %0d passed, %0d failed, %0d lane writes", n_pass, n_fail, lane_write_count);

        // Directed checks
        $display("[prp] directed: every rejection");
        issue_expect(8'h02, 7, 0, 0, INJ_FUSE, ST_IF_DNR, 0, CLASS_KEEP);
        issue_expect(8'h01, 7, 0, 0, INJ_PSDT, ST_IF_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_ZERO, ST_INS_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_HIGH, ST_INS_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_ALL, ST_INS_DNR, 0, CLASS_KEEP);
        issue_expect(8'h00, 7, 0, 0, INJ_NS_ALL, 0, 0, CLASS_KEEP);
        issue_expect(8'h00, 7, 0, 0, INJ_NS_ZERO, ST_INS_DNR, 0, CLASS_KEEP);
        issue_expect(8'h00, 7, 0, 0, INJ_NONE, 0, 0, CLASS_KEEP);
        issue_expect(8'h02, 256, 0, 0, INJ_NONE, ST_IF_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 255, 0, 0, INJ_NONE, 0, 32, CLASS_KEEP);
        issue_expect(8'h02, 7, 0, 0, INJ_PRP1_LOW, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 7, 8, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 23, 0, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 63, 0, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0, CLASS_KEEP);
        drain("rejections");
        $display("[prp]   %0d passed, %0d failed, %0d rejected", n_pass, n_fail, rej_count);

        // List errors, short and long
        $display("[prp] directed: list errors in short and long lists");
        issue_expect(8'h02, 23, 0, 3, INJ_ENTRY, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h01, 31, 0, 510, INJ_ENTRY, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 23, 0, 511, INJ_POINTER, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h01, 31, 0, 510, INJ_POINTER, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 31, 0, 3, INJ_READ_ERR, ST_DTE, 0, CLASS_KEEP);
        issue_expect(8'h02, 23, 0, 511, INJ_READ_ERR, ST_DTE, 0, CLASS_KEEP);
        issue_expect(8'h02, 39, 0, 3, INJ_ENTRY, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h01, 63, 0, 508, INJ_POINTER, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 63, 0, 100, INJ_READ_ERR, ST_DTE, 0, CLASS_KEEP);
        issue_expect(8'h01, 255, 0, 500, INJ_READ_ERR, ST_DTE, 0, CLASS_KEEP);
        issue_expect(8'h02, 255, 4092, 511, INJ_ENTRY, ST_PRP_DNR, 0, CLASS_KEEP);
        issue_expect(8'h02, 255, 8, 506, INJ_POINTER, ST_PRP_DNR, 0, CLASS_KEEP);
        drain("list errors");
        $display("[prp]   %0d passed, %0d failed, %0d rejected", n_pass, n_fail, rej_count);

        // Class differs from the tracker's
        $display("[prp] directed: class mismatch");
        base_rej = rej_count;
        base_media = list_done_count;
        issue_expect(8'h02, 23, 0, 100, INJ_NONE, ST_IF_DNR, 0, 0);
        issue_expect(8'h02, 7, 0, 0, INJ_NONE, ST_IF_DNR, 0, 1);
        issue_expect(8'h01, 39, 0, 0, INJ_NONE, ST_IF_DNR, 0, 1);
        issue_expect(8'h02, 23, 0, 0, INJ_NONE, ST_IF_DNR, 0, 2);
        issue_expect(8'h00, 7, 0, 0, INJ_NONE, ST_IF_DNR, 0, 2);
        issue_expect(8'h01, 39, 0, 0, INJ_NONE, ST_IF_DNR, 0, 0);
        issue_expect(8'h02, 7, 0, 0, INJ_NS_ZERO, ST_INS_DNR, 0, 1);
        issue_expect(8'h02, 23, 0, 0, INJ_PRP2_OFF, ST_PRP_DNR, 0, 0);
        issue_expect(8'h02, 256, 0, 0, INJ_NONE, ST_IF_DNR, 0, 2);
        drain("class mismatch");
        check(rej_count - base_rej == 9, $sformatf("%0d of 9 mismatched commands rejected", rej_count - base_rej));
        check(list_done_count - base_media == 6, $sformatf("%0d list credits returned for 6 listed", list_done_count - base_media));

        // LBADS changed while commands wait in the tracker
        $display("[prp] directed: LBADS change between capture and check");
        pct_disp = 0;
        base_rej = rej_count;
        for (int i = 0; i < 12; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 40), chance(50) ? 0 : urange(0, 1023) * 4, urange(0, 511), INJ_NONE);
        cfg_lbads = 4'd12;
        foreach (trk_q[i]) model_cmd(trk_q[i], disp_class_of[trk_q[i]]);
        pct_disp = 60;
        drain("LBADS change");
        cfg_lbads = 4'd9;
        check(rej_count > base_rej, $sformatf("%0d commands failed after the LBADS change", rej_count - base_rej));

        // A plain Read passes a list being read with long host latency
        $display("[prp] directed: plain Read passes a slow list read");
        for (int round = 0; round < 4; round++) begin
            r_lat_min = 1500;
            r_lat_max = 1500;
            base_media = list_ar_count;
            issue(chance(50) ? 8'h02 : 8'h01, (round % 2 == 0) ? 23 : 63, 0, urange(0, 511), INJ_NONE);
            list_tag = last_tag();
            while (list_ar_count == base_media) @(negedge clk);
            r_lat_min = 2;
            r_lat_max = 40;
            issue(8'h02, 7, 0, 0, INJ_NONE);
            plain_tag = last_tag();
            issue(8'h01, 7, 0, 0, INJ_NONE);
            while (!issued[plain_tag] && ar_q.size() > 0) @(negedge clk);
            check(issued[plain_tag] && !issued[list_tag],
                  $sformatf("plain Read of tag %0d issued while the list of tag %0d is read", plain_tag, list_tag));
            drain("plain passes list");
        end

        // A finished list waits behind at most one plain command when media commands are slow
        $display("[prp] directed: finished list against a stream of plain commands");
        for (int round = 0; round < 3; round++) begin
            int plain_before;
            pct_media = 4;
            others.delete();
            issue(8'h02, (round == 1) ? 39 : 23, 0, urange(0, 511), INJ_NONE);
            list_tag = last_tag();
            for (int i = 0; i < 12; i++) begin
                issue(8'h02, 7, 0, 0, INJ_NONE);
                others.push_back(last_tag());
            end
            while (!issued[list_tag]) @(negedge clk);
            plain_before = 0;
            foreach (others[i]) if (issued[others[i]]) plain_before++;
            check(plain_before < 8, $sformatf("list issued after %0d of 12 plain commands", plain_before));
            pct_media = 60;
            drain("list against plain stream");
        end

        // A failed list waits behind at most one rejection from the check stage
        $display("[prp] directed: failed list against a stream of rejections");
        for (int round = 0; round < 3; round++) begin
            pct_rej = 4;
            issue(8'h01, (round == 1) ? 39 : 31, 0, urange(0, 511), INJ_ENTRY);
            list_tag = last_tag();
            others.delete();
            for (int i = 0; i < 12; i++) begin
                issue(8'h02, 7, 0, 0, INJ_FUSE);
                others.push_back(last_tag());
            end
            while (!rejected[list_tag]) @(negedge clk);
            plain_tag = 0;
            foreach (others[i]) if (rejected[others[i]]) plain_tag++;
            check(plain_tag < 8, $sformatf("failed list rejected after %0d of 12 other rejections", plain_tag));
            pct_rej = 60;
            drain("failed list against rejections");
        end

        // A long list waits for a slot while short lists and plain commands pass
        $display("[prp] directed: long list waits for a slot");
        hold_free = 1'b1;
        base_media = media_count;
        for (int i = 0; i < 8; i++) issue(8'h02, 39, 0, urange(0, 511), INJ_NONE);
        wait_cycles_for("long lists holding every slot", media_count, base_media + 8, 20000);
        repeat (5) @(negedge clk);
        check(!prp_slot_free, "no slot free with eight long lists held");
        issue(8'h01, 47, 0, urange(0, 511), INJ_NONE);
        long_tag = last_tag();
        others.delete();
        for (int i = 0; i < 3; i++) begin
            issue(8'h02, 23, urange(0, 1023) * 4, urange(0, 511), INJ_NONE);
            others.push_back(last_tag());
            issue(8'h01, 7, 0, 0, INJ_NONE);
            others.push_back(last_tag());
        end
        repeat (3000) @(negedge clk);
        foreach (others[i]) check(issued[others[i]], $sformatf("tag %0d passed the waiting long list", others[i]));
        check(!issued[long_tag] && !in_walker[long_tag], "long list held by the tracker while no slot is free");
        hold_free = 1'b0;
        drain("slot wait");
        check(issued[long_tag] || media_count - base_media == 15, "long list issued once slots freed");

        // Writes hold at most four slots: a long Read passes a long Write that waits for the Writes' share
        $display("[prp] directed: Write share of the list slots");
        hold_free = 1'b1;
        base_media = media_count;
        for (int i = 0; i < 4; i++) issue(8'h01, 39 + 8 * i, 4 * i, urange(0, 511), INJ_NONE);
        wait_cycles_for("long Writes taking their share", media_count, base_media + 4, 20000);
        repeat (5) @(negedge clk);
        check(prp_slot_free && !prp_write_slot_ok, "four long Writes fill the Writes' share, slots remain");
        issue(8'h01, 63, 0, urange(0, 511), INJ_NONE);
        long_tag = last_tag();
        others.delete();
        for (int i = 0; i < 3; i++) begin
            issue(8'h02, 47 + 16 * i, urange(0, 1023) * 4, urange(0, 511), INJ_NONE);
            others.push_back(last_tag());
        end
        repeat (3000) @(negedge clk);
        foreach (others[i]) check(issued[others[i]], $sformatf("long Read of tag %0d passed the waiting long Write", others[i]));
        check(!issued[long_tag] && !in_walker[long_tag], "long Write held by the tracker while Writes hold four slots");
        hold_free = 1'b0;
        drain("Write share");
        check(issued[long_tag], "long Write issued once Writes released their slots");

        // A long Write whose list fails gives its slot back to the Writes' share
        $display("[prp] directed: failed long Writes return their share");
        hold_free = 1'b1;
        base_rej = rej_count;
        for (int i = 0; i < 6; i++) issue(8'h01, 39 + 8 * i, 0, urange(0, 511), (i % 2 == 0) ? INJ_ENTRY : INJ_READ_ERR);
        base_media = media_count;
        for (int i = 0; i < 4; i++) issue(8'h01, 47, 8 * i, urange(0, 511), INJ_NONE);
        wait_cycles_for("long Writes after failed ones", media_count, base_media + 4, 20000);
        check(rej_count - base_rej == 6, $sformatf("%0d of 6 failing long Writes rejected", rej_count - base_rej));
        repeat (5) @(negedge clk);
        check(!prp_write_slot_ok, "four issued long Writes fill the Writes' share");
        hold_free = 1'b0;
        drain("failed long Writes");

        // 512-byte LBAs at every sector of a unit, one sector to 128 KiB, PRP1 offsets and list pages
        $display("[prp] directed: every sector offset in a unit with 512-byte LBAs");
        cfg_lbads = 4'd9;
        base_media = media_count;
        for (int sector = 0; sector < 8; sector++) begin
            int lengths [12] = '{0, 1, 6, 7, 8, 15, 22, 23, 63, 64, 199, 255};
            int offsets [6] = '{0, 4, 508, 512, 3072, 4092};
            slba_sector = sector;
            foreach (lengths[l]) begin
                foreach (offsets[o]) begin
                    int lq;
                    case (urange(0, 3))
                        0: lq = 511;
                        1: lq = 510;
                        2: lq = 505 - urange(0, 20);
                        default: lq = urange(0, 511);
                    endcase
                    issue(chance(50) ? 8'h02 : 8'h01, lengths[l], offsets[o], lq, INJ_NONE);
                end
            end
            drain($sformatf("sector offset %0d", sector));
        end
        slba_sector = -1;
        $display("[prp]   %0d commands, %0d resolutions: %0d first chunks inside a unit, %0d split, %0d of chunk 32, %0d past the end",
                 media_count - base_media, res_count, res_mid_unit, res_two_seg, res_chunk32, res_past_end);
        check(res_mid_unit > 0 && res_two_seg > 0 && res_chunk32 > 0 && res_past_end > 0,
              "sector sweep reaches short first chunks, split chunks, chunk 32 and indexes past the end");

        // 33-chunk commands in both directions, the list crossing a list page
        $display("[prp] directed: 33-chunk Reads and Writes");
        base_lane = res_chunk32;
        for (int i = 0; i < 8; i++) begin
            slba_sector = 1 + (i % 7);
            issue((i % 2 == 0) ? 8'h02 : 8'h01, 255, (i < 4) ? 0 : urange(1, 1023) * 4, 490 + i, INJ_NONE);
        end
        slba_sector = -1;
        drain("33-chunk commands");
        check(res_chunk32 - base_lane >= 4, $sformatf("%0d resolutions of chunk 32 for eight 33-chunk commands",
                                                      res_chunk32 - base_lane));

        // LBADS changed while commands wait at the FTL for their data: each keeps its own layout
        $display("[prp] directed: LBADS change with commands at the FTL");
        for (int round = 0; round < 4; round++) begin
            cfg_lbads = (round % 2 == 0) ? 4'd9 : 4'd12;
            pct_res = 0;
            base_media = media_count;
            // Eight commands with at most three Writes, so that none waits for a slot while the tags are held
            for (int i = 0; i < 8; i++) begin
                slba_sector = urange(0, 7);
                issue((i % 3 == 0) ? 8'h01 : 8'h02, (cfg_lbads == 4'd9) ? urange(0, 255) : urange(0, 31),
                      chance(50) ? 0 : urange(0, 1023) * 4, urange(0, 511), INJ_NONE);
            end
            wait_cycles_for("commands at the FTL", media_count, base_media + 8, 40000);
            cfg_lbads = (round % 2 == 0) ? 4'd12 : 4'd9;
            for (int i = 0; i < 6; i++) begin
                slba_sector = urange(0, 7);
                issue(chance(50) ? 8'h02 : 8'h01, (cfg_lbads == 4'd9) ? urange(0, 255) : urange(0, 31),
                      chance(50) ? 0 : urange(0, 1023) * 4, urange(0, 511), INJ_NONE);
            end
            pct_res = 50;
            drain("LBADS change at the FTL");
        end
        slba_sector = -1;
        cfg_lbads = 4'd9;

        // Random traffic
        $display("[prp] random: 1500 commands");
        pct_misclass = 2;
        for (int i = 0; i < 1500; i++) begin
            random_cmd();
            if (i % 500 == 499) $display("[prp]   %0d queued, %0d passed, %0d failed", i + 1, n_pass, n_fail);
        end
        drain("random traffic");
        pct_misclass = 0;
        $display("[prp]   %0d media, %0d rejected, %0d resolutions (%0d errors), %0d list commands (%0d short), %0d misclassed",
                 media_count, rej_count, res_count, res_err_count, list_cmd_count, short_cmd_count, misclass_count);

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
            while (trk_q.size() > 0 || disp_valid || walker_count > 0) @(negedge clk);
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

        // Dispatch rate of 12 KiB Reads with a short list
        $display("[prp] throughput: back-to-back 12 KiB Reads with short lists");
        media_times.delete();
        pct_res = 0;
        for (int i = 0; i < 20; i++) issue(8'h02, 23, 0, urange(0, 511), INJ_NONE);
        while (media_times.size() < 20) @(negedge clk);
        span = int'((media_times[19] - media_times[0]) / 19);
        $display("[prp]   12 KiB Reads issued every %0d cycles", span);
        pct_res = 100;
        drain("short list throughput");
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
        clear_walker();
        hold_free = 1'b1;
        base_media = media_count;
        for (int i = 0; i < 9; i++) issue((i % 2 == 0 && i < 8) ? 8'h01 : 8'h02, 39, 0, urange(0, 511), INJ_NONE);
        repeat (3000) @(negedge clk);
        check(media_count - base_media == 8, $sformatf("%0d long lists issued after clear", media_count - base_media));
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
        clear_walker();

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
        clear_walker();
        pct_ttw = 70;
        for (int i = 0; i < 20; i++) random_cmd();
        drain("after second clear");

        // Stop and clear around lane writes: one accepted and owed, one refused by the store, one not yet raised
        $display("[prp] stop and clear during lane writes");
        for (int round = 0; round < 6; round++) begin
            int pct_saved;
            pct_saved = pct_cmd;
            cmd_lat_min = 12; cmd_lat_max = 12;
            base_lane = lane_write_count;
            issue(chance(50) ? 8'h01 : 8'h02, 31, 0, urange(0, 511), INJ_NONE);
            for (int i = 0; i < 4; i++) issue(8'h02, 7, 0, 0, INJ_NONE);
            case (round % 3)
                0: begin
                    while (!(cmd_busy && cmd_is_write)) @(negedge clk);
                end
                1: begin
                    pct_cmd = 100;
                    while (!(prp_cmd_req_valid && prp_cmd_req_write && lane_write_count == base_lane + 1)) @(negedge clk);
                    pct_cmd = 0;
                    prp_cmd_req_ready = 1'b0;
                    repeat (3) @(negedge clk);
                end
                default: begin
                    while (lane_write_count == base_lane) @(negedge clk);
                    while (cmd_busy) @(negedge clk);
                end
            endcase
            $display("[prp]   round %0d: stop with lane write %s", round,
                     (prp_cmd_req_valid && prp_cmd_req_write) ? "presented" : (cmd_busy && cmd_is_write) ? "owed" : "not raised");
            ctl_stop = 1'b1;
            base_lane = lane_write_count;
            pct_cmd = 100;
            repeat (60) @(negedge clk);
            check(lane_write_count == base_lane || (round % 3 == 1 && lane_write_count == base_lane + 1),
                  $sformatf("%0d lane writes accepted while stopped", lane_write_count - base_lane));
            pct_cmd = pct_saved;
            set_timing(1'b0);
            clear_walker();
            for (int i = 0; i < 12; i++) random_cmd();
            drain("after clear around lane writes");
        end

        // Clear with command and table reads still in flight
        $display("[prp] clear with reads in flight");
        for (int round = 0; round < 6; round++) begin
            cmd_lat_min = 6; cmd_lat_max = 6; ttr_lat_min = 60; ttr_lat_max = 60;
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 31), 0, urange(0, 511), INJ_NONE);
            if (round % 2 == 0) while (!ttr_busy) @(negedge clk);
            else while (!cmd_busy) @(negedge clk);
            ctl_stop = 1'b1;
            @(negedge clk);
            clear_walker();
            for (int i = 0; i < 8; i++) issue(chance(50) ? 8'h01 : 8'h02, urange(0, 31), 0, urange(0, 511), INJ_NONE);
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
            clear_walker();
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

        $display("[prp] %0d media commands, %0d rejections, %0d resolutions, %0d list reads, %0d lane writes, %0d list credits",
                 media_count, rej_count, res_count, list_ar_count, lane_write_count, list_done_count);
        $display("%0d passed, %0d failed", n_pass, n_fail);
        if (n_fail != 0) $fatal(1, "PRP walker test failed");
        $finish;
    end

endmodule
