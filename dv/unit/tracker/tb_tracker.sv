// Command tracker unit testbench
`include "rnv_defs.vh"

class tracker_entry;
    int          seq;
    bit [5:0]    sqid;
    bit [15:0]   cid;
    bit [511:0]  data;
    bit          media;
    int          cls;
    int          pages;
    bit          drop;
    bit          err;
    int          pulses_due;
    bit          source_set;
    bit          from_done;
    bit          exp_fw;
    bit [14:0]   src_status;
    bit [31:0]   exp_dw0;
    bit          exp_deferred;
    bit          completed;
    longint      fence_target;
    longint      fence_total;
    longint      accept_edge;
    longint      fence_edge;
    longint      release_edge;
    int          waited;
    bit [17:0]   tt_len;
    bit [2:0]    tt_slot;
    bit          tt_slot_valid;
    bit          tt_write;
    bit [2:0]    tt_unit_offset;
endclass

// One dispatch seen on the port, waiting for the walker model
class dispatch_item;
    int     tag;
    int     cls;
    int     released;
    longint taken;
    bit     write_ok;
endclass

// A length and offset corner for the classification
class corner_item;
    bit [7:0]  opcode;
    bit [15:0] nlb;
    bit [11:0] offset;
endclass

module tb_tracker;

    localparam NUM_TAGS   = `RNV_NUM_TAGS;
    localparam TAG_W      = `RNV_TAG_W;
    localparam MAX_EDGES  = 900000;
    localparam XFER_ERR   = `RNV_ST_DATA_XFER_ERR;
    localparam PLAIN      = 0;
    localparam SHORT      = 1;
    localparam LONG       = 2;

    // Clock and reset
    reg clk = 1'b0;
    reg rst;
    always #1 clk = ~clk;

    // Unit inputs
    reg                         ctl_clear;
    reg                         ctl_stop;
    reg  [3:0]                  cfg_lbads;
    reg                         rsv_valid;
    reg  [2:0]                  rsv_count;
    reg                         unrsv_valid;
    reg  [2:0]                  unrsv_count;
    reg                         fbeat_valid;
    reg  [`RNV_QID_W-1:0]       fbeat_sqid;
    reg                         fbeat_half;
    reg  [`RNV_DATA_W-1:0]      fbeat_data;
    reg                         fbeat_drop;
    reg                         cons_done_valid;
    reg  [2:0]                  cons_done_count;
    reg                         disp_ready;
    reg                         prp_slot_free;
    reg                         prp_write_slot_ok;
    reg                         prp_list_done;
    reg                         prp_cmd_req_valid;
    reg  [TAG_W:0]              prp_cmd_req_addr;
    reg                         prp_cmd_req_write;
    reg  [1:0]                  prp_cmd_req_lane;
    reg  [63:0]                 prp_cmd_req_wdata;
    reg                         ttw_valid;
    reg  [TAG_W-1:0]            ttw_tag;
    reg  [`RNV_LEN_W-1:0]       ttw_len;
    reg  [2:0]                  ttw_unit_offset;
    reg  [`RNV_SLOT_W-1:0]      ttw_slot;
    reg                         ttw_slot_valid;
    reg                         ttw_write;
    reg                         ttr_req_valid;
    reg  [TAG_W-1:0]            ttr_req_tag;
    reg                         rej_valid;
    reg  [TAG_W-1:0]            rej_tag;
    reg  [`RNV_STATUS_W-1:0]    rej_status;
    reg                         mbx_pop;
    reg                         fw_cmd_req_valid;
    reg  [TAG_W:0]              fw_cmd_req_addr;
    reg                         fwpost_valid;
    reg  [TAG_W-1:0]            fwpost_tag;
    reg  [`RNV_STATUS_W-1:0]    fwpost_status;
    reg  [31:0]                 fwpost_dw0;
    reg                         fwpost_deferred;
    reg                         done_valid;
    reg  [TAG_W-1:0]            done_tag;
    reg  [`RNV_STATUS_W-1:0]    done_status;
    reg  [`RNV_WR_CNT_W-1:0]    done_fence;
    reg  [`RNV_WR_CNT_W-1:0]    wr_ack_count;
    reg                         wr_err_valid;
    reg  [TAG_W-1:0]            wr_err_tag;
    reg                         h2m_err_valid;
    reg  [TAG_W-1:0]            h2m_err_tag;
    reg                         ftl_err_valid;
    reg  [TAG_W-1:0]            ftl_err_tag;
    reg                         creq_ready;
    reg                         tag_free_valid;
    reg  [TAG_W-1:0]            tag_free_tag;

    // Unit outputs
    wire [2:0]                  rsv_avail;
    wire [2:0]                  rsv_avail_io;
    wire                        disp_valid;
    wire [TAG_W-1:0]            disp_tag;
    wire [`RNV_CLASS_W-1:0]     disp_class;
    wire                        prp_cmd_req_ready;
    wire                        prp_cmd_rsp_valid;
    wire [`RNV_DATA_W-1:0]      prp_cmd_rsp_data;
    wire                        ttw_ready;
    wire                        ttr_req_ready;
    wire                        ttr_rsp_valid;
    wire [`RNV_LEN_W-1:0]       ttr_rsp_len;
    wire [`RNV_SLOT_W-1:0]      ttr_rsp_slot;
    wire                        ttr_rsp_slot_valid;
    wire                        ttr_rsp_write;
    wire [2:0]                  ttr_rsp_unit_offset;
    wire                        rej_ready;
    wire                        mbx_valid;
    wire [TAG_W-1:0]            mbx_tag;
    wire [`RNV_QID_W-1:0]       mbx_sqid;
    wire                        fw_cmd_req_ready;
    wire                        fw_cmd_rsp_valid;
    wire [`RNV_DATA_W-1:0]      fw_cmd_rsp_data;
    wire                        fwpost_ready;
    wire                        done_ready;
    wire                        creq_valid;
    wire [TAG_W-1:0]            creq_tag;
    wire [`RNV_QID_W-1:0]       creq_sqid;
    wire [`RNV_CID_W-1:0]       creq_cid;
    wire [`RNV_STATUS_W-1:0]    creq_status;
    wire [31:0]                 creq_dw0;
    wire                        creq_deferred;
    wire                        creq_fw;
    wire [`RNV_BUSY_CNT_W-1:0]  busy_tags;

    rnv_tracker dut (
        .clk                (clk),
        .rst                (rst),
        .ctl_clear          (ctl_clear),
        .ctl_stop           (ctl_stop),
        .fetch_fatal        (1'b0),
        .cfg_lbads          (cfg_lbads),
        .rsv_avail          (rsv_avail),
        .rsv_avail_io       (rsv_avail_io),
        .rsv_valid          (rsv_valid),
        .rsv_count          (rsv_count),
        .unrsv_valid        (unrsv_valid),
        .unrsv_count        (unrsv_count),
        .fbeat_valid        (fbeat_valid),
        .fbeat_sqid         (fbeat_sqid),
        .fbeat_half         (fbeat_half),
        .fbeat_data         (fbeat_data),
        .fbeat_drop         (fbeat_drop),
        .cons_done_valid    (cons_done_valid),
        .cons_done_count    (cons_done_count),
        .disp_valid         (disp_valid),
        .disp_ready         (disp_ready),
        .disp_tag           (disp_tag),
        .disp_class         (disp_class),
        .prp_slot_free      (prp_slot_free),
        .prp_write_slot_ok  (prp_write_slot_ok),
        .prp_list_done      (prp_list_done),
        .prp_cmd_req_valid  (prp_cmd_req_valid),
        .prp_cmd_req_ready  (prp_cmd_req_ready),
        .prp_cmd_req_addr   (prp_cmd_req_addr),
        .prp_cmd_req_write  (prp_cmd_req_write),
        .prp_cmd_req_lane   (prp_cmd_req_lane),
        .prp_cmd_req_wdata  (prp_cmd_req_wdata),
        .prp_cmd_rsp_valid  (prp_cmd_rsp_valid),
        .prp_cmd_rsp_data   (prp_cmd_rsp_data),
        .ttw_valid          (ttw_valid),
        .ttw_ready          (ttw_ready),
        .ttw_tag            (ttw_tag),
        .ttw_len            (ttw_len),
        .ttw_unit_offset    (ttw_unit_offset),
        .ttw_slot           (ttw_slot),
        .ttw_slot_valid     (ttw_slot_valid),
        .ttw_write          (ttw_write),
        .ttr_req_valid      (ttr_req_valid),
        .ttr_req_ready      (ttr_req_ready),
        .ttr_req_tag        (ttr_req_tag),
        .ttr_rsp_valid      (ttr_rsp_valid),
        .ttr_rsp_len        (ttr_rsp_len),
        .ttr_rsp_slot       (ttr_rsp_slot),
        .ttr_rsp_slot_valid (ttr_rsp_slot_valid),
        .ttr_rsp_write      (ttr_rsp_write),
        .ttr_rsp_unit_offset(ttr_rsp_unit_offset),
        .rej_valid          (rej_valid),
        .rej_ready          (rej_ready),
        .rej_tag            (rej_tag),
        .rej_status         (rej_status),
        .mbx_valid          (mbx_valid),
        .mbx_tag            (mbx_tag),
        .mbx_sqid           (mbx_sqid),
        .mbx_pop            (mbx_pop),
        .fw_cmd_req_valid   (fw_cmd_req_valid),
        .fw_cmd_req_ready   (fw_cmd_req_ready),
        .fw_cmd_req_addr    (fw_cmd_req_addr),
        .fw_cmd_rsp_valid   (fw_cmd_rsp_valid),
        .fw_cmd_rsp_data    (fw_cmd_rsp_data),
        .fwpost_valid       (fwpost_valid),
        .fwpost_ready       (fwpost_ready),
        .fwpost_tag         (fwpost_tag),
        .fwpost_status      (fwpost_status),
        .fwpost_dw0         (fwpost_dw0),
        .fwpost_deferred    (fwpost_deferred),
        .done_valid         (done_valid),
        .done_ready         (done_ready),
        .done_tag           (done_tag),
        .done_status        (done_status),
        .done_fence         (done_fence),
        .wr_ack_count       (wr_ack_count),
        .wr_err_valid       (wr_err_valid),
        .wr_err_tag         (wr_err_tag),
        .h2m_err_valid      (h2m_err_valid),
        .h2m_err_tag        (h2m_err_tag),
        .ftl_err_valid      (ftl_err_valid),
        .ftl_err_tag        (ftl_err_tag),
        .creq_valid         (creq_valid),
        .creq_ready         (creq_ready),
        .creq_tag           (creq_tag),
        .creq_sqid          (creq_sqid),
        .creq_cid           (creq_cid),
        .creq_status        (creq_status),
        .creq_dw0           (creq_dw0),
        .creq_deferred      (creq_deferred),
        .creq_fw            (creq_fw),
        .tag_free_valid     (tag_free_valid),
        .tag_free_tag       (tag_free_tag),
        .busy_tags          (busy_tags)
    );

    // Scoreboard state
    tracker_entry tag_map [NUM_TAGS];
    tracker_entry media_wait [$];
    tracker_entry mbx_wait [$];
    tracker_entry media_work [$];
    tracker_entry done_wait [$];
    tracker_entry post_wait [$];
    dispatch_item plain_q [$];
    dispatch_item list_q [$];
    corner_item   corner_q [$];
    int           post_due [$];
    int           read_count [$];
    int           read_sqid [$];
    int           cons_count [$];
    longint       cons_due [$];
    int           free_tag_q [$];
    longint       free_due [$];
    int           write_tag_q [$];
    bit           write_err_q [$];
    int           ack_tag_q [$];
    bit           ack_err_q [$];
    longint       ack_due_q [$];
    int           h2m_pulse_q [$];
    int           ftl_pulse_q [$];

    // Walker pool model: eight slots, each held by one long list until its tag is freed
    int           slot_owner [8];
    bit           slot_is_write [8];

    longint edge_count;
    int     passed;
    int     failed;
    int     seq_next;
    int     released_seq;
    int     cid_next;
    int     reads_open;
    int     model_busy;
    int     model_held;
    int     completed_total;
    int     expected_total;
    int     mbx_shown;
    longint issued_total;
    longint acked_total;
    int     worst_latency;
    int     last_latency;
    int     fw_budget;
    int     peak_busy;
    int     fence_full_cycles;
    int     dq_stall_cycles;
    int     last_served;
    int     served_log [$];
    int     list_out;
    int     class_seen [3];
    int     lane_writes;
    int     hammer_reads;
    int     io_checks;
    int     waiting_run;
    int     empty_run;
    int     peak_waiting;
    int     listed_in_hold;
    int     long_in_slot_low;
    int     plain_in_hold;
    int     mbx_done_total;
    int     handshake_pending;
    int     listed_taken;
    int     long_taken;
    int     long_write_taken;
    int     reads_past_writes;
    int     write_share_peak;
    int     disp_budget;
    int     disp_log [$];
    int     reread_total;
    int     reread_waits;

    // Process activity, for quiescing
    bit reserve_busy;
    bit plain_busy;
    bit list_busy;
    bit done_busy;
    bit fw_busy;
    bit post_busy;
    bit toggle_run;
    bit toggle_busy;
    bit reread_busy;

    // Port owners among the model processes
    bit store_lock;
    bit table_lock;
    bit rej_lock;
    bit fw_lock;

    // Traffic knobs
    bit fetch_run;
    bit prp_run;
    bit fw_run;
    bit hammer_run;
    int entries_left;
    int drop_pct;
    int reject_pct;
    int media_pct;
    int admin_pct;
    int error_pct;
    int ready_pct;
    int ack_latency_max;
    int writes_max;
    int background_pct;
    int slot_mode;
    bit long_sizes;
    bit list_hold;
    int lane_extra_pct;
    bit admin_fill;
    bit plain_sizes;
    int reread_pct;
    int media_pick_pct;

    // Count one check
    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("check failed at edge %0d: %s", edge_count, what);
        end
    endtask

    function automatic bit chance(input int pct);
        return ($urandom_range(0, 99) < pct);
    endfunction

    // Reference classification: size, then pages spanned from the PRP1 offset
    function automatic int model_pages(input bit [511:0] data, input int lbads);
        longint size;
        longint offset;
        size   = (longint'(data[399:384]) + 1) << lbads;
        offset = longint'(data[203:192]);
        return int'((offset + size + 4095) / 4096);
    endfunction

    function automatic int model_class(input bit [5:0] sqid, input bit [511:0] data, input int lbads);
        longint size;
        int pages;
        if (sqid == 0 || !(data[7:0] == 8'h01 || data[7:0] == 8'h02)) begin
            return PLAIN;
        end
        size = (longint'(data[399:384]) + 1) << lbads;
        if (size > 131072) begin
            return PLAIN;
        end
        pages = model_pages(data, lbads);
        if (pages <= 2) begin
            return PLAIN;
        end
        return (pages <= 4) ? SHORT : LONG;
    endfunction

    // Pick a block count that lands in each class often
    function automatic int pick_blocks(input int lbads);
        int span;
        if (long_sizes) begin
            return $urandom_range(20480 >> lbads, 131072 >> lbads);
        end
        case (plain_sizes ? 0 : $urandom_range(0, 9))
            0, 1, 2, 3: span = 8192;
            4, 5, 6:    span = 20480;
            7, 8:       span = 131072;
            default:    return $urandom_range(1, 65536);
        endcase
        span = span >> lbads;
        return $urandom_range(1, (span < 1) ? 1 : span);
    endfunction

    // Make a new command with a unique CID
    function automatic tracker_entry make_entry(input bit [5:0] sqid);
        tracker_entry en = new();
        corner_item corner;
        bit [7:0] opcode;
        for (int w = 0; w < 16; w++) begin
            en.data[w*32+:32] = $urandom();
        end
        if (corner_q.size() != 0) begin
            corner = corner_q.pop_front();
            opcode = corner.opcode;
            en.data[399:384] = corner.nlb;
            en.data[203:192] = corner.offset;
        end else begin
            if (sqid != 0 && chance(media_pct)) begin
                opcode = $urandom_range(0, 2);
            end else begin
                opcode = 8'h03 + $urandom_range(0, 8'hfb);
                if (chance(30)) begin
                    opcode = $urandom_range(0, 2);
                end
            end
            if (opcode == 8'h01 || opcode == 8'h02) begin
                en.data[399:384] = 16'(pick_blocks(cfg_lbads) - 1);
                en.data[203:192] = plain_sizes ? 12'd0 : chance(75) ? {10'($urandom()), 2'b00} : 12'($urandom());
            end
        end
        en.sqid         = sqid;
        en.cid          = cid_next[15:0];
        cid_next++;
        en.data[7:0]    = opcode;
        en.data[31:16]  = en.cid;
        en.media        = (sqid != 0) && (opcode <= 8'h02);
        en.cls          = model_class(sqid, en.data, cfg_lbads);
        en.pages        = model_pages(en.data, cfg_lbads);
        en.drop         = chance(drop_pct);
        en.seq          = -1;
        en.fence_edge   = -1;
        en.release_edge = -1;
        return en;
    endfunction

    // Clear every model queue
    task automatic clear_model();
        for (int t = 0; t < NUM_TAGS; t++) begin
            tag_map[t] = null;
        end
        for (int s = 0; s < 8; s++) begin
            slot_owner[s] = -1;
        end
        media_wait.delete();
        mbx_wait.delete();
        media_work.delete();
        done_wait.delete();
        post_wait.delete();
        post_due.delete();
        plain_q.delete();
        list_q.delete();
        read_count.delete();
        read_sqid.delete();
        cons_count.delete();
        cons_due.delete();
        free_tag_q.delete();
        free_due.delete();
        h2m_pulse_q.delete();
        ftl_pulse_q.delete();
        seq_next     = 0;
        released_seq = 0;
        reads_open   = 0;
        model_busy   = 0;
        model_held   = 0;
        list_out     = 0;
        handshake_pending = 0;
        store_lock   = 1'b0;
        table_lock   = 1'b0;
        rej_lock     = 1'b0;
        fw_lock      = 1'b0;
    endtask

    task automatic idle_inputs();
        ctl_clear         <= 1'b0;
        ctl_stop          <= 1'b0;
        rsv_valid         <= 1'b0;
        rsv_count         <= 3'd0;
        unrsv_valid       <= 1'b0;
        unrsv_count       <= 3'd0;
        fbeat_valid       <= 1'b0;
        fbeat_sqid        <= '0;
        fbeat_half        <= 1'b0;
        fbeat_data        <= '0;
        fbeat_drop        <= 1'b0;
        cons_done_valid   <= 1'b0;
        cons_done_count   <= 3'd0;
        disp_ready        <= 1'b0;
        prp_slot_free     <= 1'b1;
        prp_write_slot_ok <= 1'b1;
        prp_list_done     <= 1'b0;
        prp_cmd_req_valid <= 1'b0;
        prp_cmd_req_addr  <= '0;
        prp_cmd_req_write <= 1'b0;
        prp_cmd_req_lane  <= '0;
        prp_cmd_req_wdata <= '0;
        ttw_valid         <= 1'b0;
        ttw_tag           <= '0;
        ttw_len           <= '0;
        ttw_unit_offset   <= '0;
        ttw_slot          <= '0;
        ttw_slot_valid    <= 1'b0;
        ttw_write         <= 1'b0;
        ttr_req_valid     <= 1'b0;
        ttr_req_tag       <= '0;
        rej_valid         <= 1'b0;
        rej_tag           <= '0;
        rej_status        <= '0;
        mbx_pop           <= 1'b0;
        fw_cmd_req_valid  <= 1'b0;
        fw_cmd_req_addr   <= '0;
        fwpost_valid      <= 1'b0;
        fwpost_tag        <= '0;
        fwpost_status     <= '0;
        fwpost_dw0        <= '0;
        fwpost_deferred   <= 1'b0;
        done_valid        <= 1'b0;
        done_tag          <= '0;
        done_status       <= '0;
        done_fence        <= '0;
        wr_err_valid      <= 1'b0;
        wr_err_tag        <= '0;
        h2m_err_valid     <= 1'b0;
        h2m_err_tag       <= '0;
        ftl_err_valid     <= 1'b0;
        ftl_err_tag       <= '0;
        creq_ready        <= 1'b0;
        tag_free_valid    <= 1'b0;
        tag_free_tag      <= '0;
    endtask

    // Fetch: reserve, claim, return unused reservations. I/O SQs use their own count.
    task automatic reserve_loop();
        int n;
        int r;
        int g;
        int avail;
        bit [5:0] sqid;
        forever begin
            @(posedge clk);
            if (fetch_run && entries_left > 0 && reads_open < 4 && rsv_avail != 0
                && (rsv_avail_io != 0 || admin_fill)) begin
                n = $urandom_range(1, 4);
                if (n > entries_left) begin
                    n = entries_left;
                end
                sqid = (chance(admin_pct) || rsv_avail_io == 0) ? 6'd0 : 6'($urandom_range(1, 8));
                avail = (sqid == 0) ? rsv_avail : rsv_avail_io;
                r = (n < avail) ? n : avail;
                reserve_busy = 1'b1;
                rsv_valid <= 1'b1;
                rsv_count <= 3'(r);
                @(posedge clk);
                rsv_valid <= 1'b0;
                repeat ($urandom_range(0, 3)) @(posedge clk);
                g = chance(20) ? $urandom_range(0, r) : r;
                if (g < r) begin
                    unrsv_valid <= 1'b1;
                    unrsv_count <= 3'(r - g);
                    @(posedge clk);
                    unrsv_valid <= 1'b0;
                end
                if (g > 0) begin
                    entries_left -= g;
                    reads_open++;
                    read_count.push_back(g);
                    read_sqid.push_back(sqid);
                end
                reserve_busy = 1'b0;
            end
        end
    endtask

    // Fetch: deliver beats in order, then schedule the consume
    task automatic beat_loop();
        tracker_entry en;
        int count;
        int kept;
        bit gap;
        bit [5:0] sqid;
        forever begin
            @(posedge clk);
            if (read_count.size() != 0) begin
                count = read_count.pop_front();
                sqid  = read_sqid.pop_front();
                kept  = 0;
                repeat ($urandom_range(0, 4)) @(posedge clk);
                for (int e = 0; e < count; e++) begin
                    en = make_entry(sqid);
                    fbeat_valid <= 1'b1;
                    fbeat_half  <= 1'b0;
                    fbeat_sqid  <= sqid;
                    fbeat_data  <= en.data[255:0];
                    fbeat_drop  <= 1'b0;
                    @(posedge clk);
                    if (chance(25)) begin
                        fbeat_valid <= 1'b0;
                        repeat ($urandom_range(1, 2)) @(posedge clk);
                    end
                    fbeat_valid <= 1'b1;
                    fbeat_half  <= 1'b1;
                    fbeat_data  <= en.data[511:256];
                    fbeat_drop  <= en.drop;
                    @(posedge clk);
                    gap = chance(25);
                    if (gap || e == count - 1) begin
                        fbeat_valid <= 1'b0;
                    end
                    if (!en.drop) begin
                        en.seq = seq_next++;
                        kept++;
                        expected_total++;
                        if (en.media) begin
                            media_wait.push_back(en);
                        end else begin
                            mbx_wait.push_back(en);
                        end
                    end
                    if (gap) begin
                        @(posedge clk);
                    end
                end
                cons_count.push_back(kept);
                cons_due.push_back(edge_count + $urandom_range(2, 12));
                reads_open--;
            end
        end
    endtask

    // Fetch: consume done pulses in read order
    task automatic cons_loop();
        forever begin
            @(posedge clk);
            if (cons_due.size() != 0 && cons_due[0] <= edge_count) begin
                void'(cons_due.pop_front());
                cons_done_valid <= 1'b1;
                cons_done_count <= 3'(cons_count[0]);
                for (int k = 0; k < cons_count[0]; k++) begin
                    foreach (media_wait[i]) begin
                        if (media_wait[i].seq == released_seq + k) begin
                            media_wait[i].release_edge = edge_count;
                        end
                    end
                end
                released_seq += cons_count.pop_front();
            end else begin
                cons_done_valid <= 1'b0;
            end
        end
    endtask

    // Take a model port, one process at a time
    task automatic take_store();
        while (store_lock) @(posedge clk);
        store_lock = 1'b1;
    endtask

    task automatic take_table();
        while (table_lock) @(posedge clk);
        table_lock = 1'b1;
    endtask

    task automatic take_rej();
        while (rej_lock) @(posedge clk);
        rej_lock = 1'b1;
    endtask

    task automatic take_fw();
        while (fw_lock) @(posedge clk);
        fw_lock = 1'b1;
    endtask

    // Read or write one command store word for the PRP walker
    task automatic prp_store_access(input int tag, input bit half, input bit write, input int lane,
                                    input bit [63:0] wdata, output bit [255:0] word);
        int guard;
        take_store();
        prp_cmd_req_valid <= 1'b1;
        prp_cmd_req_addr  <= {7'(tag), half};
        prp_cmd_req_write <= write;
        prp_cmd_req_lane  <= 2'(lane);
        prp_cmd_req_wdata <= wdata;
        @(posedge clk);
        while (!prp_cmd_req_ready) @(posedge clk);
        prp_cmd_req_valid <= 1'b0;
        prp_cmd_req_write <= 1'b0;
        guard = 0;
        @(posedge clk);
        while (!prp_cmd_rsp_valid && guard < 80) begin
            guard++;
            @(posedge clk);
        end
        check(prp_cmd_rsp_valid, write ? "PRP lane write answered" : "PRP store read answered");
        word = prp_cmd_rsp_data;
        store_lock = 1'b0;
    endtask

    task automatic prp_store_read(input int tag, input bit half, output bit [255:0] word);
        prp_store_access(tag, half, 1'b0, 0, 64'd0, word);
    endtask

    // Write one lane and keep the model word in step
    task automatic lane_write(input int tag, input tracker_entry en, input bit half, input int lane,
                              input bit [63:0] value);
        bit [255:0] unused;
        prp_store_access(tag, half, 1'b1, lane, value, unused);
        en.data[half*256+lane*64+:64] = value;
        lane_writes++;
    endtask

    // Walker: read the dispatched command and find it by CID
    task automatic walker_identify(input dispatch_item item, output tracker_entry en);
        bit [255:0] word;
        int found;
        prp_store_read(item.tag, 1'b0, word);
        found = -1;
        foreach (media_wait[i]) begin
            if (media_wait[i].cid == word[31:16]) begin
                found = i;
            end
        end
        check(found >= 0, $sformatf("dispatched tag %0d holds a media command waiting", item.tag));
        en = null;
        handshake_pending--;
        if (found >= 0) begin
            en = media_wait[found];
            media_wait.delete(found);
            check(word == en.data[255:0], "dispatched command, first half");
            check(en.seq < item.released, "dispatch after its consume");
            check(item.cls == en.cls, $sformatf("dispatch class %0d, model %0d (pages %0d, LBADS %0d)",
                                                item.cls, en.cls, en.pages, cfg_lbads));
            check(tag_map[item.tag] == null, "dispatched tag not already in use");
            tag_map[item.tag] = en;
            if (item.cls <= LONG) begin
                class_seen[item.cls]++;
            end
        end
    endtask

    // Walker: read both words back against the model
    task automatic walker_readback(input int tag, input tracker_entry en);
        bit [255:0] word;
        prp_store_read(tag, 1'b0, word);
        check(word == en.data[255:0], "first half after lane writes");
        prp_store_read(tag, 1'b1, word);
        check(word == en.data[511:256], "second half after lane writes");
    endtask

    // Walker: write and read back the table, then reject or issue
    task automatic walker_finish(input int tag, input tracker_entry en);
        bit [17:0] len;
        bit [2:0] unit_offset;
        bit [2:0] slot;
        bit slot_valid;
        bit write_flag;
        bit together;
        bit ttw_due;
        bit ttr_due;
        int guard;
        len         = $urandom();
        unit_offset = $urandom();
        slot        = $urandom();
        slot_valid  = $urandom();
        write_flag  = $urandom();
        together    = chance(40);
        take_table();
        ttw_valid       <= 1'b1;
        ttw_tag         <= 7'(tag);
        ttw_len         <= len;
        ttw_unit_offset <= unit_offset;
        ttw_slot        <= slot;
        ttw_slot_valid  <= slot_valid;
        ttw_write       <= write_flag;
        if (together) begin
            ttr_req_valid <= 1'b1;
            ttr_req_tag   <= 7'(tag);
        end
        ttw_due = 1'b1;
        ttr_due = together;
        @(posedge clk);
        while (ttw_due || ttr_due) begin
            if (ttw_due && ttw_ready) begin
                ttw_valid <= 1'b0;
                ttw_due = 1'b0;
            end
            if (ttr_due && ttr_req_ready) begin
                ttr_req_valid <= 1'b0;
                ttr_due = 1'b0;
            end
            if (ttw_due || ttr_due) begin
                @(posedge clk);
            end
        end
        if (!together) begin
            ttr_req_valid <= 1'b1;
            ttr_req_tag   <= 7'(tag);
            @(posedge clk);
            while (!ttr_req_ready) @(posedge clk);
            ttr_req_valid <= 1'b0;
        end
        guard = 0;
        @(posedge clk);
        while (!ttr_rsp_valid && guard < 50) begin
            guard++;
            @(posedge clk);
        end
        check(ttr_rsp_valid, "table read answered");
        check(ttr_rsp_len == len && ttr_rsp_slot == slot && ttr_rsp_slot_valid == slot_valid,
              "table read returns the PRP fields");
        check(ttr_rsp_write == write_flag, "table read returns the Write flag");
        check(ttr_rsp_unit_offset == unit_offset, "table read returns the unit offset");
        en.tt_len         = len;
        en.tt_unit_offset = unit_offset;
        en.tt_slot        = slot;
        en.tt_slot_valid  = slot_valid;
        en.tt_write       = write_flag;
        table_lock = 1'b0;
        if (chance(reject_pct)) begin
            if (chance(error_pct)) begin
                en.err = 1'b1;
                en.pulses_due++;
                h2m_pulse_q.push_back(tag);
                while (en.pulses_due != 0) @(posedge clk);
            end
            en.src_status = 15'($urandom_range(1, 16'h7fff));
            take_rej();
            rej_valid  <= 1'b1;
            rej_tag    <= 7'(tag);
            rej_status <= en.src_status;
            @(posedge clk);
            while (!rej_ready) @(posedge clk);
            rej_valid     <= 1'b0;
            rej_lock      = 1'b0;
            en.exp_fw     = 1'b0;
            en.exp_dw0    = 32'd0;
            en.source_set = 1'b1;
            // A late table write meets the completion read of the same tag
            if (chance(30)) begin
                repeat ($urandom_range(0, 2)) @(posedge clk);
                take_table();
                ttw_valid       <= 1'b1;
                ttw_tag         <= 7'(tag);
                ttw_len         <= $urandom();
                ttw_unit_offset <= $urandom();
                ttw_slot        <= $urandom();
                ttw_slot_valid  <= $urandom();
                ttw_write       <= $urandom();
                @(posedge clk);
                while (!ttw_ready) @(posedge clk);
                ttw_valid  <= 1'b0;
                table_lock = 1'b0;
            end
        end else begin
            media_work.push_back(en);
        end
    endtask

    // Walker: commands without a list
    task automatic plain_loop();
        dispatch_item item;
        tracker_entry en;
        bit [255:0] word;
        forever begin
            @(posedge clk);
            if (plain_q.size() != 0) begin
                item = plain_q.pop_front();
                plain_busy = 1'b1;
                walker_identify(item, en);
                if (en != null) begin
                    if (chance(lane_extra_pct)) begin
                        lane_write(item.tag, en, 1'($urandom()), $urandom_range(0, 3), {$urandom(), $urandom()});
                        walker_readback(item.tag, en);
                    end else begin
                        prp_store_read(item.tag, 1'b1, word);
                        check(word == en.data[511:256], "dispatched command, second half");
                    end
                    walker_finish(item.tag, en);
                end
                plain_busy = 1'b0;
            end
        end
    endtask

    // Walker: one listed command at a time, short lists written into the store
    task automatic list_loop();
        dispatch_item item;
        tracker_entry en;
        forever begin
            @(posedge clk);
            if (list_q.size() != 0) begin
                item = list_q.pop_front();
                list_busy = 1'b1;
                walker_identify(item, en);
                if (en != null && item.cls == LONG) begin
                    check(en.data[7:0] != 8'h01 || item.write_ok,
                          "a long Write is loaded only while the Writes' share of slots has room");
                    if (en.data[7:0] == 8'h01) begin
                        long_write_taken++;
                    end else if (!item.write_ok && long_write_waits(item.taken)) begin
                        reads_past_writes++;
                    end
                    if (slot_mode == 3) begin
                        slot_take(item.tag, en.data[7:0] == 8'h01);
                    end
                end
                if (en != null) begin
                    // Read the list, or hold it as long as the phase asks
                    repeat ($urandom_range(2, 40)) @(posedge clk);
                    while (list_hold) @(posedge clk);
                    if (item.cls == SHORT) begin
                        lane_write(item.tag, en, 1'b1, 0, {$urandom(), $urandom()});
                        lane_write(item.tag, en, 1'b0, 1, {$urandom(), $urandom()});
                        if (en.pages == 4) begin
                            lane_write(item.tag, en, 1'b0, 2, {$urandom(), $urandom()});
                        end
                    end
                    if (chance(lane_extra_pct)) begin
                        lane_write(item.tag, en, 1'($urandom()), $urandom_range(0, 3), {$urandom(), $urandom()});
                    end
                    walker_readback(item.tag, en);
                    walker_finish(item.tag, en);
                end
                prp_list_done <= 1'b1;
                list_out--;
                @(posedge clk);
                prp_list_done <= 1'b0;
                list_busy = 1'b0;
            end
        end
    endtask

    // Name one command at the media whose done has not been presented
    function automatic tracker_entry at_media(input int index);
        return (index < media_work.size()) ? media_work[index] : done_wait[index - media_work.size()];
    endfunction

    // Pick a command at the media, another than the last one where there is a choice
    function automatic tracker_entry pick_at_media(input tracker_entry last);
        int total;
        int start;
        total = media_work.size() + done_wait.size();
        if (total == 0) begin
            return null;
        end
        start = $urandom_range(0, total - 1);
        for (int k = 0; k < total; k++) begin
            if (at_media((start + k) % total) != last) begin
                return at_media((start + k) % total);
            end
        end
        return at_media(start);
    endfunction

    // Walker: reread the table of commands at the media, as chunk resolution does. Each
    // read is presented in the cycle after the previous one is taken, so it waits at
    // the port while the completion path and the mailbox share the read port.
    task automatic reread_loop();
        tracker_entry sent [$];
        tracker_entry asked;
        tracker_entry answered;
        tracker_entry last;
        bit sending;
        int count;
        int tag;
        longint last_taken;
        forever begin
            @(posedge clk);
            if (prp_run && reread_pct != 0 && !table_lock && media_work.size() + done_wait.size() != 0
                && chance(reread_pct)) begin
                reread_busy = 1'b1;
                take_table();
                count      = $urandom_range(2, 6);
                sending    = 1'b1;
                last_taken = -1;
                last       = null;
                sent.delete();
                fork
                    begin
                        for (int i = 0; i < count; i++) begin
                            asked = pick_at_media(last);
                            if (asked == null) begin
                                break;
                            end
                            tag = tag_of(asked);
                            ttr_req_valid <= 1'b1;
                            ttr_req_tag   <= 7'(tag);
                            @(posedge clk);
                            while (!ttr_req_ready) @(posedge clk);
                            sent.push_back(asked);
                            reread_total++;
                            if (last_taken >= 0 && edge_count - last_taken > 2 && asked != last) begin
                                reread_waits++;
                            end
                            last_taken = edge_count;
                            last       = asked;
                        end
                        ttr_req_valid <= 1'b0;
                        sending = 1'b0;
                    end
                    begin
                        int guard;
                        guard = 0;
                        while ((sending || sent.size() != 0) && guard < 200) begin
                            @(posedge clk);
                            guard++;
                            if (ttr_rsp_valid) begin
                                check(sent.size() != 0, "table reread answered once");
                                if (sent.size() != 0) begin
                                    answered = sent.pop_front();
                                    check(ttr_rsp_len == answered.tt_len
                                          && ttr_rsp_slot == answered.tt_slot
                                          && ttr_rsp_slot_valid == answered.tt_slot_valid
                                          && ttr_rsp_write == answered.tt_write
                                          && ttr_rsp_unit_offset == answered.tt_unit_offset,
                                          "back-to-back table reread returns the fields of its own tag");
                                end
                            end
                        end
                        check(sent.size() == 0, "every table reread answered");
                    end
                join
                table_lock  = 1'b0;
                reread_busy = 1'b0;
            end
        end
    endtask

    // Count the model's busy slots, or only those held by Writes
    function automatic int slots_held(input bit writes_only);
        int n;
        n = 0;
        for (int s = 0; s < 8; s++) begin
            if (slot_owner[s] >= 0 && (!writes_only || slot_is_write[s])) begin
                n++;
            end
        end
        return n;
    endfunction

    // A long Write released well before the given cycle still waits for dispatch
    function automatic bit long_write_waits(input longint by_edge);
        foreach (media_wait[i]) begin
            if (media_wait[i].cls == LONG && media_wait[i].data[7:0] == 8'h01
                && media_wait[i].release_edge >= 0 && media_wait[i].release_edge + 4 < by_edge) begin
                return 1'b1;
            end
        end
        return 1'b0;
    endfunction

    // Take a slot for a long list the walker was given, as the walker does at the start of its walk
    task automatic slot_take(input int tag, input bit write);
        int free;
        free = -1;
        for (int s = 7; s >= 0; s--) begin
            if (slot_owner[s] < 0) begin
                free = s;
            end
        end
        check(free >= 0, "a long list is given only while a slot is free");
        if (write) begin
            check(slots_held(1'b1) < `RNV_WRITE_SLOTS, "a long Write is given only while Writes hold fewer than four slots");
        end
        if (free >= 0) begin
            slot_owner[free]    = tag;
            slot_is_write[free] = write;
        end
        if (slots_held(1'b1) > write_share_peak) begin
            write_share_peak = slots_held(1'b1);
        end
    endtask

    // Free the slot of a tag as its tag is freed
    function automatic void slot_release(input int tag);
        for (int s = 0; s < 8; s++) begin
            if (slot_owner[s] == tag) begin
                slot_owner[s] = -1;
            end
        end
    endfunction

    // Walker: a pool slot comes and goes, or follows the pool model
    task automatic slot_loop();
        bit write_room;
        write_room = 1'b1;
        forever begin
            @(posedge clk);
            case (slot_mode)
                0: begin
                    prp_slot_free     <= 1'b1;
                    prp_write_slot_ok <= 1'b1;
                end
                1: begin
                    if (chance(4)) begin
                        prp_slot_free <= !prp_slot_free;
                    end
                    if (chance(4)) begin
                        write_room = !write_room;
                    end
                    prp_write_slot_ok <= write_room && prp_slot_free;
                end
                3: begin
                    prp_slot_free     <= slots_held(1'b0) < 8;
                    prp_write_slot_ok <= slots_held(1'b0) < 8 && slots_held(1'b1) < `RNV_WRITE_SLOTS;
                end
                default: begin
                    prp_slot_free     <= 1'b0;
                    prp_write_slot_ok <= 1'b0;
                end
            endcase
        end
    endtask

    // Write unit: issue writes in order, acknowledge after a delay
    task automatic write_loop();
        bit err_now;
        forever begin
            @(posedge clk);
            err_now = 1'b0;
            if (prp_run && chance(background_pct)) begin
                write_tag_q.push_back(-1);
                write_err_q.push_back(1'b0);
            end
            if (write_tag_q.size() != 0 && (issued_total - acked_total) < 16 && chance(60)) begin
                ack_tag_q.push_back(write_tag_q.pop_front());
                ack_err_q.push_back(write_err_q.pop_front());
                ack_due_q.push_back(edge_count + $urandom_range(1, ack_latency_max));
                issued_total++;
            end
            if (ack_due_q.size() != 0 && ack_due_q[0] <= edge_count) begin
                void'(ack_due_q.pop_front());
                acked_total  <= acked_total + 1;
                wr_ack_count <= 8'(acked_total + 1);
                if (ack_err_q.pop_front() && ack_tag_q[0] >= 0) begin
                    err_now    = 1'b1;
                    wr_err_tag <= 7'(ack_tag_q[0]);
                end
                void'(ack_tag_q.pop_front());
            end
            wr_err_valid <= err_now;
        end
    endtask

    // Media side: data writes, stream errors, then a fenced done
    task automatic media_loop();
        tracker_entry en;
        int pick;
        int writes;
        bit werr;
        forever begin
            @(posedge clk);
            if (media_work.size() != 0 && chance(media_pick_pct)) begin
                pick = $urandom_range(0, media_work.size() - 1);
                en   = media_work[pick];
                media_work.delete(pick);
                writes = $urandom_range(0, writes_max);
                for (int w = 0; w < writes; w++) begin
                    werr = chance(error_pct / 2);
                    write_tag_q.push_back(tag_of(en));
                    write_err_q.push_back(werr);
                    if (werr) begin
                        en.err = 1'b1;
                    end
                end
                if (chance(error_pct / 2)) begin
                    en.err = 1'b1;
                    en.pulses_due++;
                    h2m_pulse_q.push_back(tag_of(en));
                end
                if (chance(error_pct / 2)) begin
                    en.err = 1'b1;
                    en.pulses_due++;
                    ftl_pulse_q.push_back(tag_of(en));
                end
                en.fence_target = issued_total + write_tag_q.size();
                en.src_status   = chance(80) ? 15'd0 : 15'($urandom_range(1, 16'h7fff));
                done_wait.push_back(en);
            end
        end
    endtask

    // Find the tag bound to an entry
    function automatic int tag_of(input tracker_entry en);
        for (int t = 0; t < NUM_TAGS; t++) begin
            if (tag_map[t] == en) begin
                return t;
            end
        end
        return -1;
    endfunction

    // Error pulses, one per port and cycle
    task automatic pulse_loop();
        tracker_entry en;
        forever begin
            @(posedge clk);
            h2m_err_valid <= (h2m_pulse_q.size() != 0);
            ftl_err_valid <= (ftl_pulse_q.size() != 0);
            if (h2m_pulse_q.size() != 0) begin
                h2m_err_tag   <= 7'(h2m_pulse_q[0]);
                en = tag_map[h2m_pulse_q.pop_front()];
                en.pulses_due--;
            end
            if (ftl_pulse_q.size() != 0) begin
                ftl_err_tag   <= 7'(ftl_pulse_q[0]);
                en = tag_map[ftl_pulse_q.pop_front()];
                en.pulses_due--;
            end
        end
    endtask

    // M2H done: present once the command's writes are issued
    task automatic done_loop();
        tracker_entry en;
        forever begin
            @(posedge clk);
            if (done_wait.size() != 0 && issued_total >= done_wait[0].fence_target
                && done_wait[0].pulses_due == 0) begin
                en = done_wait.pop_front();
                done_busy = 1'b1;
                en.fence_total = issued_total;
                done_valid  <= 1'b1;
                done_tag    <= 7'(tag_of(en));
                done_status <= en.src_status;
                done_fence  <= 8'(issued_total);
                @(posedge clk);
                while (!done_ready) @(posedge clk);
                done_valid     <= 1'b0;
                en.accept_edge = edge_count;
                en.from_done   = 1'b1;
                en.exp_fw      = 1'b0;
                en.exp_dw0     = 32'd0;
                en.source_set  = 1'b1;
                done_busy      = 1'b0;
            end
        end
    endtask

    // Read one command store word for firmware
    task automatic fw_store_read(input int tag, input bit half, output bit [255:0] word);
        int guard;
        take_fw();
        fw_cmd_req_valid <= 1'b1;
        fw_cmd_req_addr  <= {7'(tag), half};
        @(posedge clk);
        while (!fw_cmd_req_ready) @(posedge clk);
        fw_cmd_req_valid <= 1'b0;
        guard = 0;
        @(posedge clk);
        while (!fw_cmd_rsp_valid && guard < 80) begin
            guard++;
            @(posedge clk);
        end
        check(fw_cmd_rsp_valid, "firmware store read answered");
        word = fw_cmd_rsp_data;
        fw_lock = 1'b0;
    endtask

    // Firmware: take the mailbox, read the command, pop
    task automatic fw_loop();
        int tag;
        int sqid;
        int found;
        bit [255:0] low;
        bit [255:0] high;
        tracker_entry en;
        forever begin
            @(posedge clk);
            if (fw_run && fw_budget != 0 && mbx_valid && chance(50)) begin
                if (fw_budget > 0) begin
                    fw_budget--;
                end
                tag  = mbx_tag;
                served_log.push_back(tag);
                last_served = tag;
                sqid = mbx_sqid;
                fw_busy = 1'b1;
                fw_store_read(tag, 1'b0, low);
                fw_store_read(tag, 1'b1, high);
                found = -1;
                for (int i = 0; i < mbx_wait.size(); i++) begin
                    if (mbx_wait[i].cid == low[31:16]) begin
                        found = i;
                    end
                end
                check(found >= 0, "mailbox names an expected firmware command");
                if (found >= 0) begin
                    en = mbx_wait[found];
                    mbx_wait.delete(found);
                    check({high, low} == en.data, "mailbox command words");
                    check(sqid == en.sqid, "mailbox SQID");
                    check(en.seq < released_seq, "mailbox command was consumed first");
                    check(tag_map[tag] == null, "mailbox tag not already in use");
                    tag_map[tag] = en;
                    post_wait.push_back(en);
                    post_due.push_back(int'(edge_count) + $urandom_range(1, 60));
                    // Each presentation ages every command still waiting
                    for (int i = 0; i < mbx_wait.size(); i++) begin
                        if (mbx_wait[i].seq < released_seq) begin
                            mbx_wait[i].waited++;
                            check(mbx_wait[i].waited <= 2 * NUM_TAGS, "mailbox command not starved");
                        end
                    end
                end
                mbx_shown++;
                mbx_pop <= 1'b1;
                @(posedge clk);
                mbx_pop <= 1'b0;
                @(posedge clk);
                fw_busy = 1'b0;
            end
        end
    endtask

    // Firmware: reread commands it holds, to meet lane writes on the store
    task automatic hammer_loop();
        tracker_entry en;
        int pick;
        int tag;
        bit half;
        bit [255:0] word;
        forever begin
            @(posedge clk);
            if (hammer_run && post_wait.size() != 0 && !fw_busy) begin
                pick = $urandom_range(0, post_wait.size() - 1);
                en   = post_wait[pick];
                tag  = tag_of(en);
                half = $urandom();
                if (tag >= 0) begin
                    fw_store_read(tag, half, word);
                    if (tag_map[tag] == en) begin
                        check(word == en.data[half*256+:256], "firmware reread beside lane writes");
                        hammer_reads++;
                    end
                end
            end
        end
    endtask

    // Firmware: post completions in random order
    task automatic post_loop();
        tracker_entry en;
        int pick;
        forever begin
            @(posedge clk);
            if (fw_run && post_wait.size() != 0) begin
                pick = $urandom_range(0, post_wait.size() - 1);
                if (post_due[pick] <= edge_count) begin
                    en = post_wait[pick];
                    post_busy = 1'b1;
                    post_wait.delete(pick);
                    post_due.delete(pick);
                    en.src_status   = chance(70) ? 15'd0 : 15'($urandom_range(1, 16'h7fff));
                    en.exp_dw0      = $urandom();
                    en.exp_deferred = chance(20);
                    fwpost_valid    <= 1'b1;
                    fwpost_tag      <= 7'(tag_of(en));
                    fwpost_status   <= en.src_status;
                    fwpost_dw0      <= en.exp_dw0;
                    fwpost_deferred <= en.exp_deferred;
                    @(posedge clk);
                    while (!fwpost_ready) @(posedge clk);
                    fwpost_valid  <= 1'b0;
                    en.exp_fw     = 1'b1;
                    en.source_set = 1'b1;
                    post_busy     = 1'b0;
                end
            end
        end
    endtask

    // Completion engine and walker input: random ready, free the tag later
    task automatic free_loop();
        forever begin
            @(posedge clk);
            creq_ready <= chance(ready_pct);
            disp_ready <= prp_run && disp_budget != 0 && chance(ready_pct) && plain_q.size() < 3;
            if (free_due.size() != 0 && free_due[0] <= edge_count) begin
                void'(free_due.pop_front());
                tag_free_valid <= 1'b1;
                tag_free_tag   <= 7'(free_tag_q[0]);
                slot_release(free_tag_q[0]);
                tag_map[free_tag_q.pop_front()] = null;
            end else begin
                tag_free_valid <= 1'b0;
            end
        end
    endtask

    // Monitor every cycle
    bit creq_shown;
    bit disp_shown;
    bit stop_last;
    bit slot_last;
    bit write_ok_last;
    bit disp_write_ok;
    bit disp_ready_seen;

    always @(posedge clk) begin
        tracker_entry en;
        dispatch_item item;
        int limit;
        int free;
        int waiting;
        int expect_io;
        edge_count <= edge_count + 1;
        if (edge_count > MAX_EDGES) begin
            $fatal(1, "watchdog: no finish after %0d cycles", MAX_EDGES);
        end
        if (!rst && !ctl_clear) begin
            // Count corner cases reached
            if (busy_tags > peak_busy) begin
                peak_busy <= busy_tags;
            end
            if (done_valid && !done_ready) begin
                fence_full_cycles <= fence_full_cycles + 1;
            end
            if (fetch_run && entries_left != 0 && rsv_avail == 3'd0) begin
                dq_stall_cycles <= dq_stall_cycles + 1;
            end
            if (disp_ready) begin
                disp_ready_seen <= 1'b1;
            end

            // Busy count and reservations against the model
            check(busy_tags == 8'(model_busy), "busy tag count");
            free  = NUM_TAGS - model_busy - model_held;
            limit = (free > 4) ? 4 : free;
            check(rsv_avail <= limit, "reservations within free tags");
            check(rsv_avail_io <= rsv_avail, "I/O reservations within all reservations");
            model_busy <= model_busy + (fbeat_valid && !fbeat_half)
                        - (fbeat_valid && fbeat_half && fbeat_drop) - tag_free_valid;
            model_held <= model_held + (rsv_valid ? rsv_count : 0)
                        - (unrsv_valid ? unrsv_count : 0) - (fbeat_valid && !fbeat_half);

            // Admin tag reserve once the released media commands settle in their state
            waiting = 0;
            foreach (media_wait[i]) begin
                if (media_wait[i].seq < released_seq) begin
                    waiting++;
                end
            end
            waiting -= handshake_pending;
            if (waiting > peak_waiting) begin
                peak_waiting <= waiting;
            end
            waiting_run <= (waiting >= 2 && !ctl_stop) ? waiting_run + 1 : 0;
            empty_run   <= (waiting == 0 && !ctl_stop) ? empty_run + 1 : 0;
            if (waiting_run >= 24) begin
                expect_io = (free - 4 < int'(rsv_avail)) ? ((free > 4) ? free - 4 : 0) : int'(rsv_avail);
                check(int'(rsv_avail_io) == expect_io, $sformatf(
                      "I/O reservations %0d with media waiting, expected %0d", rsv_avail_io, expect_io));
                io_checks++;
            end
            if (empty_run >= 24) begin
                check(rsv_avail_io == rsv_avail, "I/O reservations equal all reservations with none waiting");
                io_checks++;
            end

            // Dispatch only after a consume, never while stopped, lists within their credit
            if (disp_valid && !disp_shown) begin
                check(!stop_last, "no dispatch starts while stopped");
                check(disp_class <= 2'd2, "dispatch class in range");
                if (disp_class == 2'(LONG)) begin
                    check(slot_last, "a long list is loaded only while a pool slot is free");
                end
                disp_write_ok = write_ok_last;
            end
            disp_shown <= disp_valid && !disp_ready;
            if (disp_valid && disp_ready) begin
                item = new();
                item.tag      = disp_tag;
                item.cls      = disp_class;
                item.released = released_seq;
                item.taken    = edge_count;
                item.write_ok = disp_write_ok;
                handshake_pending++;
                disp_log.push_back(disp_tag);
                if (disp_budget > 0) begin
                    disp_budget--;
                end
                if (disp_class == 2'(LONG)) begin
                    long_taken++;
                end
                if (disp_class == 2'(PLAIN)) begin
                    plain_q.push_back(item);
                end else begin
                    check(list_out == 0, "at most one listed command in the walker");
                    list_out++;
                    listed_taken++;
                    list_q.push_back(item);
                end
            end

            // Fence reached for media dones
            foreach (tag_map[t]) begin
                if (tag_map[t] != null && tag_map[t].from_done && tag_map[t].fence_edge < 0
                    && acked_total >= tag_map[t].fence_total) begin
                    tag_map[t].fence_edge = (edge_count > tag_map[t].accept_edge)
                                          ? edge_count : tag_map[t].accept_edge + 1;
                end
            end

            // Completion request payload
            if (creq_valid && !creq_shown) begin
                en = tag_map[creq_tag];
                if (en != null && en.from_done) begin
                    check(acked_total >= en.fence_total, "media completion waits for its fence");
                    last_latency = int'(edge_count - en.fence_edge);
                    if (last_latency > worst_latency) begin
                        worst_latency = last_latency;
                    end
                end
            end
            creq_shown <= creq_valid && !creq_ready;
            if (creq_valid && creq_ready) begin
                en = tag_map[creq_tag];
                check(en != null, "completion names a tag in use");
                if (en != null) begin
                    check(en.source_set && !en.completed, "one completion per command");
                    check(creq_sqid == en.sqid, "completion SQID");
                    check(creq_cid == en.cid, "completion CID");
                    check(creq_status == (en.err ? XFER_ERR : en.src_status), "completion status");
                    check(creq_fw == en.exp_fw, "completion source flag");
                    check(creq_dw0 == en.exp_dw0, "completion DW0");
                    check(creq_deferred == (en.exp_fw && en.exp_deferred), "completion deferred flag");
                    en.completed = 1'b1;
                    completed_total++;
                    if (en.exp_fw) begin
                        mbx_done_total++;
                    end
                    free_tag_q.push_back(creq_tag);
                    free_due.push_back(edge_count + $urandom_range(1, 12));
                end
            end
        end else begin
            disp_shown  <= 1'b0;
            creq_shown  <= 1'b0;
            waiting_run <= 0;
            empty_run   <= 0;
        end
        stop_last <= ctl_stop;
        slot_last <= prp_slot_free;
        write_ok_last <= prp_write_slot_ok;
    end

    // Start every model process
    task automatic start_traffic();
        fork
            reserve_loop();
            beat_loop();
            cons_loop();
            plain_loop();
            list_loop();
            slot_loop();
            write_loop();
            media_loop();
            pulse_loop();
            done_loop();
            fw_loop();
            hammer_loop();
            post_loop();
            free_loop();
            reread_loop();
        join_none
    endtask

    function automatic bit walker_idle();
        return !plain_busy && !list_busy && plain_q.size() == 0 && list_q.size() == 0 && list_out == 0;
    endfunction

    // Wait until every fetched command has completed and its tag is free
    task automatic drain(input string phase);
        int guard;
        guard = 0;
        while ((entries_left != 0 || reads_open != 0 || read_count.size() != 0
                || completed_total != expected_total || free_due.size() != 0
                || cons_due.size() != 0) && guard < 150000) begin
            @(posedge clk);
            guard++;
        end
        repeat (20) @(posedge clk);
        check(completed_total == expected_total, {phase, ": every command completed once"});
        check(busy_tags == 0, {phase, ": every tag free"});
        check(rsv_avail == 3'd4 && rsv_avail_io == 3'd4, {phase, ": reservations back to four"});
        check(!disp_valid && !creq_valid && !mbx_valid, {phase, ": outputs idle"});
        check(walker_idle(), {phase, ": walker idle, list credit back"});
        $display("[%0d] %s: %0d commands completed, %0d checks passed so far", edge_count, phase,
                 completed_total, passed);
    endtask

    // Wait until fetch has delivered and released everything asked of it
    task automatic wait_fetch_idle();
        while (entries_left != 0 || reserve_busy || reads_open != 0 || read_count.size() != 0
               || cons_due.size() != 0) @(posedge clk);
        repeat (50) @(posedge clk);
    endtask

    task automatic random_knobs();
        drop_pct        = 5;
        reject_pct      = 15;
        media_pct       = 70;
        admin_pct       = 15;
        error_pct       = 20;
        ready_pct       = 70;
        ack_latency_max = 40;
        writes_max      = 3;
        background_pct  = 5;
        slot_mode       = 1;
        list_hold       = 1'b0;
        lane_extra_pct  = 20;
        hammer_run      = 1'b1;
        admin_fill      = 1'b1;
        plain_sizes     = 1'b0;
        long_sizes      = 1'b0;
        reread_pct      = 10;
        media_pick_pct  = 40;
    endtask

    task automatic reset_counts();
        issued_total    = 0;
        acked_total     = 0;
        write_tag_q.delete();
        write_err_q.delete();
        ack_tag_q.delete();
        ack_err_q.delete();
        ack_due_q.delete();
        completed_total = 0;
        expected_total  = 0;
        wr_ack_count    <= 8'd0;
    endtask

    // Released media commands of one class that still wait after a grace time
    function automatic int stale_waiting(input int cls, input int grace);
        int n;
        n = 0;
        foreach (media_wait[i]) begin
            if (media_wait[i].cls == cls && media_wait[i].release_edge >= 0
                && media_wait[i].release_edge + grace < edge_count) begin
                n++;
            end
        end
        return n;
    endfunction

    // Requests accepted a few cycles before a clear, or with it, are answered once
    task automatic clear_with_requests(input int delay);
        bit [255:0] word_old;
        bit [255:0] word_new;
        bit [63:0] value;
        bit prp_seen;
        bit fw_seen;
        bit ttr_seen;
        int extra;
        int lane;
        lane  = $urandom_range(0, 3);
        value = {$urandom(), $urandom()};
        prp_store_read(9, 1'b0, word_old);
        prp_cmd_req_valid <= 1'b1;
        prp_cmd_req_addr  <= {7'd9, 1'b0};
        prp_cmd_req_write <= 1'b1;
        prp_cmd_req_lane  <= 2'(lane);
        prp_cmd_req_wdata <= value;
        fw_cmd_req_valid  <= 1'b1;
        fw_cmd_req_addr   <= {7'd9, 1'b1};
        ttr_req_valid     <= 1'b1;
        ttr_req_tag       <= 7'd9;
        ctl_clear         <= (delay == 0);
        @(posedge clk);
        check(prp_cmd_req_ready && fw_cmd_req_ready && ttr_req_ready, "requests taken around the clear");
        prp_cmd_req_valid <= 1'b0;
        prp_cmd_req_write <= 1'b0;
        fw_cmd_req_valid  <= 1'b0;
        ttr_req_valid     <= 1'b0;
        ctl_clear         <= 1'b0;
        prp_seen = 1'b0;
        fw_seen  = 1'b0;
        ttr_seen = 1'b0;
        extra    = 0;
        fork
            begin
                if (delay > 0) begin
                    repeat (delay - 1) @(posedge clk);
                    ctl_clear <= 1'b1;
                    @(posedge clk);
                    ctl_clear <= 1'b0;
                end
                clear_model();
                completed_total = 0;
                expected_total  = 0;
            end
            begin
                repeat (40) begin
                    @(posedge clk);
                    extra += (prp_cmd_rsp_valid && prp_seen) + (fw_cmd_rsp_valid && fw_seen)
                           + (ttr_rsp_valid && ttr_seen);
                    prp_seen |= prp_cmd_rsp_valid;
                    fw_seen  |= fw_cmd_rsp_valid;
                    ttr_seen |= ttr_rsp_valid;
                end
            end
        join
        check(prp_seen && fw_seen && ttr_seen && extra == 0, $sformatf(
              "lane write, firmware read and table read answered once, clear %0d cycles after them", delay));
        prp_store_read(9, 1'b0, word_new);
        word_old[lane*64+:64] = value;
        check(word_new == word_old, $sformatf("a lane write %0d cycles before a clear is in the store", delay));
    endtask

    // Quiesce, then clear the unit
    task automatic controller_clear();
        int guard;
        fetch_run  = 1'b0;
        toggle_run = 1'b0;
        while (reserve_busy || toggle_busy || reads_open != 0 || read_count.size() != 0
               || cons_due.size() != 0) @(posedge clk);
        ctl_stop <= 1'b1;
        prp_run    = 1'b0;
        fw_run     = 1'b0;
        hammer_run = 1'b0;
        guard      = 0;
        while ((!walker_idle() || done_busy || fw_busy || post_busy || reread_busy || media_work.size() != 0
                || done_wait.size() != 0 || write_tag_q.size() != 0
                || ack_due_q.size() != 0 || free_due.size() != 0 || creq_valid
                || fwpost_valid || rej_valid || ttw_valid || ttr_req_valid) && guard < 5000) begin
            @(posedge clk);
            guard++;
        end
        repeat (40) @(posedge clk);
        while (free_due.size() != 0) @(posedge clk);
        $display("[%0d] clear with %0d tags busy, requests in flight", edge_count, busy_tags);
        check(busy_tags != 0, "clear happens with commands in flight");
        for (int delay = 0; delay <= 5; delay++) begin
            clear_with_requests(delay);
        end
        @(posedge clk);
        check(busy_tags == 0 && rsv_avail == 3'd4 && rsv_avail_io == 3'd4, "clear frees tags and reservations");
        check(!disp_valid && !creq_valid && !mbx_valid, "clear drops every request");
        ctl_stop <= 1'b0;
    endtask

    // Length and offset corners around every class boundary, for each LBADS
    task automatic classify_corners(input int lbads);
        int offsets [8] = '{0, 4, 512, 2044, 2048, 3584, 4092, 4095};
        int bounds [7] = '{4096, 8192, 12288, 16384, 20480, 131072, 135168};
        bit [7:0] opcodes [4] = '{8'h02, 8'h01, 8'h00, 8'h05};
        corner_item c;
        longint blocks;
        longint base;
        cfg_lbads <= 4'(lbads);
        @(posedge clk);
        foreach (offsets[o]) begin
            foreach (bounds[b]) begin
                base = (longint'(bounds[b]) - offsets[o]) >> lbads;
                for (longint d = -1; d <= 1; d++) begin
                    blocks = base + d;
                    if (blocks >= 1 && blocks <= 65536) begin
                        c = new();
                        c.opcode = opcodes[$urandom_range(0, 1)];
                        c.nlb    = 16'(blocks - 1);
                        c.offset = 12'(offsets[o]);
                        corner_q.push_back(c);
                    end
                end
            end
            // The largest count, and a Flush or other opcode with a list-sized length
            c = new();
            c.opcode = opcodes[$urandom_range(0, 3)];
            c.nlb    = 16'hffff;
            c.offset = 12'(offsets[o]);
            corner_q.push_back(c);
            c = new();
            c.opcode = opcodes[$urandom_range(2, 3)];
            c.nlb    = 16'((16384 >> lbads) + 1);
            c.offset = 12'(offsets[o]);
            corner_q.push_back(c);
        end
    endtask

    // Main sequence
    initial begin
        edge_count        = 0;
        passed            = 0;
        failed            = 0;
        cid_next          = 1;
        mbx_shown         = 0;
        worst_latency     = 0;
        fw_budget         = -1;
        peak_busy         = 0;
        fence_full_cycles = 0;
        dq_stall_cycles   = 0;
        last_served       = 0;
        lane_writes       = 0;
        hammer_reads      = 0;
        io_checks         = 0;
        waiting_run       = 0;
        empty_run         = 0;
        peak_waiting      = 0;
        mbx_done_total    = 0;
        listed_taken      = 0;
        long_taken        = 0;
        disp_budget       = -1;
        class_seen        = '{0, 0, 0};
        fetch_run         = 1'b0;
        prp_run           = 1'b0;
        fw_run            = 1'b0;
        entries_left      = 0;
        reserve_busy      = 1'b0;
        plain_busy        = 1'b0;
        list_busy         = 1'b0;
        done_busy         = 1'b0;
        fw_busy           = 1'b0;
        post_busy         = 1'b0;
        toggle_run        = 1'b0;
        toggle_busy       = 1'b0;
        reread_busy       = 1'b0;
        reread_total      = 0;
        reread_waits      = 0;
        disp_ready_seen   = 1'b0;
        rst               = 1'b1;
        cfg_lbads         = 4'd9;
        idle_inputs();
        clear_model();
        reset_counts();
        random_knobs();
        repeat (5) @(posedge clk);
        rst <= 1'b0;

        // Single Read on an idle unit: completion latency after the fence
        $display("[%0d] directed: one Read, latency from fence", edge_count);
        start_traffic();
        drop_pct        = 0;
        reject_pct      = 0;
        media_pct       = 100;
        admin_pct       = 0;
        error_pct       = 0;
        ready_pct       = 100;
        ack_latency_max = 12;
        writes_max      = 1;
        background_pct  = 0;
        slot_mode       = 0;
        lane_extra_pct  = 0;
        hammer_run      = 1'b0;
        plain_sizes     = 1'b1;
        reread_pct      = 0;
        prp_run         = 1'b1;
        fw_run          = 1'b1;
        entries_left    = 1;
        fetch_run       = 1'b1;
        drain("directed read");
        check(last_latency <= 4, $sformatf("fence to request latency %0d within 4 cycles", last_latency));
        $display("[%0d] fence to request latency %0d cycles", edge_count, last_latency);

        // Every length and offset corner, classified against the model
        random_knobs();
        drop_pct   = 0;
        admin_pct  = 10;
        reject_pct = 50;
        for (int lbads = 0; lbads < 16; lbads++) begin
            if (lbads >= 9 && lbads <= 12 || lbads == 0 || lbads == 15) begin
                class_seen = '{0, 0, 0};
                classify_corners(lbads);
                entries_left = corner_q.size();
                $display("[%0d] classification corners, LBADS %0d, %0d commands", edge_count, lbads,
                         entries_left);
                drain($sformatf("corners at LBADS %0d", lbads));
                check(corner_q.size() == 0, "every corner fetched");
                $display("[%0d] LBADS %0d dispatched plain %0d, short %0d, long %0d", edge_count, lbads,
                         class_seen[0], class_seen[1], class_seen[2]);
                if (lbads >= 9 && lbads <= 12) begin
                    check(class_seen[SHORT] != 0 && class_seen[LONG] != 0, "corners reach every class");
                end
            end
        end
        cfg_lbads <= 4'(9 + $urandom_range(0, 3));
        @(posedge clk);

        // Random traffic with stops
        random_knobs();
        class_seen   = '{0, 0, 0};
        entries_left = 6000;
        $display("[%0d] random traffic, %0d commands, LBADS %0d", edge_count, entries_left, cfg_lbads);
        toggle_run = 1'b1;
        fork
            begin
                while (toggle_run) begin
                    repeat ($urandom_range(300, 900)) @(posedge clk);
                    if (toggle_run) begin
                        toggle_busy = 1'b1;
                        ctl_stop <= 1'b1;
                        repeat ($urandom_range(10, 80)) @(posedge clk);
                        ctl_stop <= 1'b0;
                        toggle_busy = 1'b0;
                    end
                end
            end
        join_none
        drain("random traffic");
        $display("[%0d] dispatched plain %0d, short %0d, long %0d; %0d lane writes, %0d firmware rereads",
                 edge_count, class_seen[0], class_seen[1], class_seen[2], lane_writes, hammer_reads);
        check(class_seen[PLAIN] != 0 && class_seen[SHORT] != 0 && class_seen[LONG] != 0,
              "random traffic reaches every class");
        $display("[%0d] worst fence to request latency under load %0d cycles", edge_count, worst_latency);

        // Slow completion engine: fence FIFO and dispatch queue fill
        ready_pct       = 15;
        lane_extra_pct  = 0;
        hammer_run      = 1'b0;
        ack_latency_max = 120;
        entries_left    = 1500;
        $display("[%0d] backpressure, %0d commands", edge_count, entries_left);
        drain("backpressure");

        // Commands stay long at the media while the walker rereads their table entries
        random_knobs();
        media_pick_pct = 3;
        reread_pct     = 40;
        entries_left   = 1500;
        reread_total   = 0;
        reread_waits   = 0;
        $display("[%0d] table rereads beside completions, %0d commands", edge_count, entries_left);
        drain("table rereads");
        $display("[%0d] %0d table rereads, %0d of another tag waited while the read before them was held",
                 edge_count, reread_total, reread_waits);
        check(reread_waits != 0, "a table reread of another tag waits while a held read meets a busy port");

        // Mailbox commands leave while the walker takes nothing for a long time
        begin : mailbox_bypass
            int guard;
            int mbx_before;
            random_knobs();
            drop_pct        = 0;
            reject_pct      = 0;
            media_pct       = 90;
            admin_pct       = 0;
            admin_fill      = 1'b0;
            error_pct       = 0;
            ready_pct       = 100;
            prp_run         = 1'b0;
            repeat (2) @(posedge clk);
            disp_ready_seen = 1'b0;
            entries_left    = 3000;
            $display("[%0d] mailbox past media commands, walker stalled", edge_count);

            // Fill the tags from I/O SQs until they are held off
            guard = 0;
            while ((media_wait.size() < NUM_TAGS - 4 || mbx_wait.size() != 0 || post_wait.size() != 0
                    || free_due.size() != 0) && guard < 30000) begin
                @(posedge clk);
                guard++;
            end
            fetch_run = 1'b0;
            while (reserve_busy) @(posedge clk);
            entries_left = 0;
            fetch_run    = 1'b1;
            wait_fetch_idle();
            check(media_wait.size() == NUM_TAGS - 4, $sformatf(
                  "I/O SQs fill all but four tags with waiting media commands, %0d", media_wait.size()));
            check(busy_tags == 8'(media_wait.size()), "only media commands hold tags");
            check(rsv_avail_io == 3'd0 && rsv_avail == 3'd4,
                  "I/O SQs are held off while four tags remain for the admin SQ");

            // Admin commands then pass through the mailbox
            admin_fill   = 1'b1;
            mbx_before   = mbx_done_total;
            entries_left = 60;
            wait_fetch_idle();
            guard = 0;
            while ((mbx_wait.size() != 0 || post_wait.size() != 0 || fw_busy || post_busy
                    || free_due.size() != 0) && guard < 60000) begin
                @(posedge clk);
                guard++;
            end
            repeat (20) @(posedge clk);
            check(!disp_ready_seen, "the walker held disp_ready low the whole time");
            check(mbx_done_total == mbx_before + 60, $sformatf(
                  "admin commands find the kept tags, %0d of 60 completed", mbx_done_total - mbx_before));
            check(mbx_wait.size() == 0 && post_wait.size() == 0,
                  "every mailbox command completed while media commands wait");
            check(media_wait.size() == NUM_TAGS - 4 && busy_tags == 8'(NUM_TAGS - 4),
                  "the media commands still wait");
            $display("[%0d] %0d admin commands completed past %0d waiting media commands, %0d tags busy",
                     edge_count, mbx_done_total - mbx_before, media_wait.size(), busy_tags);
            prp_run = 1'b1;
            drain("mailbox past media");
        end

        // A listed command held in the walker: plain commands pass, lists wait for the credit
        begin : list_credit
            int guard;
            random_knobs();
            reject_pct     = 0;
            drop_pct       = 0;
            admin_pct      = 5;
            media_pct      = 95;
            slot_mode      = 0;
            list_hold      = 1'b1;
            entries_left   = 300;
            plain_in_hold  = class_seen[PLAIN];
            $display("[%0d] list credit: one listed command held, %0d commands", edge_count, entries_left);
            guard = 0;
            while (list_out == 0 && guard < 5000) begin
                @(posedge clk);
                guard++;
            end
            check(list_out == 1, "a listed command is held in the walker");
            listed_in_hold = listed_taken;
            wait_fetch_idle();
            guard = 0;
            while (stale_waiting(PLAIN, 0) != 0 && guard < 30000) begin
                @(posedge clk);
                guard++;
            end
            repeat (100) @(posedge clk);
            check(list_out == 1 && list_busy, "the listed command is still held");
            check(stale_waiting(PLAIN, 0) == 0, "plain commands pass the held list");
            check(stale_waiting(SHORT, 0) + stale_waiting(LONG, 0) != 0, "lists wait for the credit");
            check(listed_taken == listed_in_hold, "no list taken without the credit");
            $display("[%0d] %0d plain commands passed, %0d lists wait for the credit", edge_count,
                     class_seen[PLAIN] - plain_in_hold, stale_waiting(SHORT, 0) + stale_waiting(LONG, 0));
            list_hold = 1'b0;
            drain("list credit");
        end

        // No pool slot: long lists wait, short lists and plain commands pass
        begin : slot_wait
            int guard;
            random_knobs();
            reject_pct   = 0;
            drop_pct     = 0;
            admin_pct    = 5;
            media_pct    = 95;
            slot_mode    = 2;
            entries_left = 300;
            $display("[%0d] no pool slot, %0d commands", edge_count, entries_left);
            long_in_slot_low = long_taken;
            wait_fetch_idle();
            guard = 0;
            while ((stale_waiting(PLAIN, 0) != 0 || stale_waiting(SHORT, 0) != 0) && guard < 30000) begin
                @(posedge clk);
                guard++;
            end
            repeat (100) @(posedge clk);
            check(long_taken == long_in_slot_low, "no long list while no slot is free");
            check(stale_waiting(PLAIN, 0) == 0 && stale_waiting(SHORT, 0) == 0,
                  "plain commands and short lists pass the long lists");
            check(stale_waiting(LONG, 0) != 0, "long lists wait for a slot");
            $display("[%0d] %0d long lists wait for a slot", edge_count, stale_waiting(LONG, 0));
            slot_mode = 1;
            drain("no pool slot");
        end

        // Writes hold at most four slots, and long Reads pass long Writes that wait for that share
        begin : write_share
            random_knobs();
            reject_pct        = 0;
            drop_pct          = 0;
            admin_pct         = 5;
            media_pct         = 95;
            error_pct         = 0;
            slot_mode         = 3;
            long_sizes        = 1'b1;
            media_pick_pct    = 2;
            entries_left      = 1000;
            long_write_taken  = 0;
            reads_past_writes = 0;
            write_share_peak  = 0;
            $display("[%0d] Write share of the pool slots, %0d commands", edge_count, entries_left);
            drain("Write share");
            $display("[%0d] %0d long Writes, %0d long Reads loaded past a waiting long Write, at most %0d slots held by Writes",
                     edge_count, long_write_taken, reads_past_writes, write_share_peak);
            check(write_share_peak == `RNV_WRITE_SLOTS, "Writes fill their share of the slots");
            check(reads_past_writes != 0, "long Reads pass long Writes that wait for the Writes' share");
            slot_mode = 1;
        end

        // Dispatch round robin by tag: take part of a batch, refill the low tags, then check the order
        begin : pick_rr
            int guard;
            int order [$];
            int want;
            bit in_order;
            random_knobs();
            drop_pct       = 0;
            reject_pct     = 0;
            admin_pct      = 0;
            media_pct      = 100;
            error_pct      = 0;
            plain_sizes    = 1'b1;
            disp_budget    = 0;
            entries_left   = 40;
            $display("[%0d] dispatch round robin", edge_count);
            wait_fetch_idle();
            disp_budget = 20;
            guard = 0;
            while ((disp_budget != 0 || completed_total != expected_total - 20 || free_due.size() != 0)
                   && guard < 20000) begin
                @(posedge clk);
                guard++;
            end
            repeat (20) @(posedge clk);
            check(busy_tags == 8'd20, $sformatf("part of the batch dispatched, %0d tags busy", busy_tags));
            entries_left = 15;
            wait_fetch_idle();
            disp_log.delete();
            disp_budget = -1;
            drain("dispatch round robin");
            order = disp_log;
            in_order = (order.size() == 35);
            for (int i = 0; i + 1 < order.size(); i++) begin
                want = -1;
                for (int j = i + 1; j < order.size(); j++) begin
                    if (order[j] > order[i] && (want < 0 || order[j] < want)) want = order[j];
                end
                if (want < 0) begin
                    for (int j = i + 1; j < order.size(); j++) begin
                        if (want < 0 || order[j] < want) want = order[j];
                    end
                end
                in_order &= (order[i + 1] == want);
            end
            check(in_order, "media commands dispatched round robin from the last pick");
            $display("[%0d] dispatch order: %p", edge_count, order);
        end

        // Round robin by tag: serve part of a batch, refill the low tags, then check the order
        $display("[%0d] mailbox round robin", edge_count);
        random_knobs();
        admin_pct    = 100;
        drop_pct     = 0;
        fw_budget    = 0;
        hammer_run   = 1'b0;
        entries_left = 40;
        wait_fetch_idle();
        fw_budget = 20;
        while (fw_budget != 0 || fw_busy || post_busy || post_wait.size() != 0
               || free_due.size() != 0) @(posedge clk);
        begin : half_served
            int guard;
            guard = 0;
            while (busy_tags != 8'd20 && guard < 200) begin
                guard++;
                @(posedge clk);
            end
        end
        check(busy_tags == 8'd20, $sformatf("half of the batch served, %0d tags busy", busy_tags));
        entries_left = 15;
        wait_fetch_idle();
        begin : rr_check
            int pivot;
            int expected [$];
            int order [$];
            pivot = last_served;
            served_log.delete();
            fw_budget = -1;
            drain("round robin");
            order = served_log;
            for (int t = pivot + 1; t < NUM_TAGS; t++) begin
                foreach (order[i]) if (order[i] == t) expected.push_back(t);
            end
            for (int t = 0; t <= pivot; t++) begin
                foreach (order[i]) if (order[i] == t) expected.push_back(t);
            end
            check(order.size() == 35, $sformatf("round robin batch size %0d", order.size()));
            check(order == expected, "mailbox serves pending tags round robin from the last one");
            $display("[%0d] round robin from tag %0d: %p", edge_count, pivot, order);
        end

        // Controller clear with commands in flight
        random_knobs();
        entries_left = 200;
        fork
            begin
                repeat (600) @(posedge clk);
                $display("[%0d] controller clear under traffic", edge_count);
                controller_clear();
                prp_run      = 1'b1;
                fw_run       = 1'b1;
                hammer_run   = 1'b1;
                entries_left = 200;
                fetch_run    = 1'b1;
            end
        join
        drain("after clear");

        // Reset input under traffic, then use the unit at once
        entries_left = 300;
        repeat (700) @(posedge clk);
        $display("[%0d] reset under traffic with %0d tags busy", edge_count, busy_tags);
        disable fork;
        rst <= 1'b1;
        idle_inputs();
        reserve_busy = 1'b0;
        plain_busy   = 1'b0;
        list_busy    = 1'b0;
        done_busy    = 1'b0;
        fw_busy      = 1'b0;
        post_busy    = 1'b0;
        toggle_busy  = 1'b0;
        reread_busy  = 1'b0;
        repeat (4) @(posedge clk);
        clear_model();
        reset_counts();
        rst <= 1'b0;
        ttr_req_valid     <= 1'b1;
        ttr_req_tag       <= 7'd5;
        prp_cmd_req_valid <= 1'b1;
        prp_cmd_req_addr  <= 8'd9;
        prp_cmd_req_write <= 1'b1;
        prp_cmd_req_lane  <= 2'd3;
        fw_cmd_req_valid  <= 1'b1;
        fw_cmd_req_addr   <= 8'd10;
        @(posedge clk);
        begin : first_cycle
            int guard;
            bit ttr_done;
            bit prp_done;
            bit fw_done;
            guard    = 0;
            ttr_done = 1'b0;
            prp_done = 1'b0;
            fw_done  = 1'b0;
            while (!(ttr_done && prp_done && fw_done) && guard < 40) begin
                if (ttr_req_ready) ttr_req_valid <= 1'b0;
                if (prp_cmd_req_ready) begin
                    prp_cmd_req_valid <= 1'b0;
                    prp_cmd_req_write <= 1'b0;
                end
                if (fw_cmd_req_ready) fw_cmd_req_valid <= 1'b0;
                ttr_done |= ttr_rsp_valid;
                prp_done |= prp_cmd_rsp_valid;
                fw_done  |= fw_cmd_rsp_valid;
                guard++;
                @(posedge clk);
            end
            check(ttr_done && prp_done && fw_done, "requests made in the first cycle after reset are served");
        end
        random_knobs();
        prp_run      = 1'b1;
        fw_run       = 1'b1;
        fetch_run    = 1'b1;
        entries_left = 400;
        start_traffic();
        drain("after reset");

        $display("mailbox presentations %0d, peak busy tags %0d, cycles with the fence FIFO full %0d, cycles without reservations %0d",
                 mbx_shown, peak_busy, fence_full_cycles, dq_stall_cycles);
        $display("lane writes %0d, firmware rereads %0d, admin reserve checks %0d, peak media waiting %0d",
                 lane_writes, hammer_reads, io_checks, peak_waiting);
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) begin
            $error("tracker unit test failed");
        end
        $finish;
    end

endmodule
