// Command tracker checker
`include "rnv_defs.vh"

// Every port of the unit is taken, whether or not a property reads it
/* verilator lint_off UNUSEDSIGNAL */
module rnv_tracker_checker (
    input wire                       clk,
    input wire                       rst,
    input wire                       ctl_clear,
    input wire                       ctl_stop,
    input wire [3:0]                 cfg_lbads,
    input wire [2:0]                 rsv_avail,
    input wire [2:0]                 rsv_avail_io,
    input wire                       rsv_valid,
    input wire [2:0]                 rsv_count,
    input wire                       unrsv_valid,
    input wire [2:0]                 unrsv_count,
    input wire                       fbeat_valid,
    input wire [`RNV_QID_W-1:0]      fbeat_sqid,
    input wire                       fbeat_half,
    input wire [`RNV_DATA_W-1:0]     fbeat_data,
    input wire                       fbeat_drop,
    input wire                       cons_done_valid,
    input wire [2:0]                 cons_done_count,
    input wire                       disp_valid,
    input wire                       disp_ready,
    input wire [`RNV_TAG_W-1:0]      disp_tag,
    input wire [`RNV_CLASS_W-1:0]    disp_class,
    input wire                       prp_slot_free,
    input wire                       prp_write_slot_ok,
    input wire                       prp_list_done,
    input wire                       prp_cmd_req_valid,
    input wire                       prp_cmd_req_ready,
    input wire [`RNV_TAG_W:0]        prp_cmd_req_addr,
    input wire                       prp_cmd_req_write,
    input wire [1:0]                 prp_cmd_req_lane,
    input wire [63:0]                prp_cmd_req_wdata,
    input wire                       prp_cmd_rsp_valid,
    input wire [`RNV_DATA_W-1:0]     prp_cmd_rsp_data,
    input wire                       ttw_valid,
    input wire                       ttw_ready,
    input wire [`RNV_TAG_W-1:0]      ttw_tag,
    input wire [`RNV_LEN_W-1:0]      ttw_len,
    input wire [2:0]                 ttw_unit_offset,
    input wire [`RNV_SLOT_W-1:0]     ttw_slot,
    input wire                       ttw_slot_valid,
    input wire                       ttw_write,
    input wire                       ttr_req_valid,
    input wire                       ttr_req_ready,
    input wire [`RNV_TAG_W-1:0]      ttr_req_tag,
    input wire                       ttr_rsp_valid,
    input wire                       ttr_rsp_write,
    input wire                       rej_valid,
    input wire                       rej_ready,
    input wire [`RNV_TAG_W-1:0]      rej_tag,
    input wire [`RNV_STATUS_W-1:0]   rej_status,
    input wire                       mbx_valid,
    input wire [`RNV_TAG_W-1:0]      mbx_tag,
    input wire [`RNV_QID_W-1:0]      mbx_sqid,
    input wire                       mbx_pop,
    input wire                       fw_cmd_req_valid,
    input wire                       fw_cmd_req_ready,
    input wire [`RNV_TAG_W:0]        fw_cmd_req_addr,
    input wire                       fw_cmd_rsp_valid,
    input wire                       fwpost_valid,
    input wire                       fwpost_ready,
    input wire [`RNV_TAG_W-1:0]      fwpost_tag,
    input wire [`RNV_STATUS_W-1:0]   fwpost_status,
    input wire [31:0]                fwpost_dw0,
    input wire                       fwpost_deferred,
    input wire                       done_valid,
    input wire                       done_ready,
    input wire [`RNV_TAG_W-1:0]      done_tag,
    input wire [`RNV_STATUS_W-1:0]   done_status,
    input wire [`RNV_WR_CNT_W-1:0]   done_fence,
    input wire [`RNV_WR_CNT_W-1:0]   wr_ack_count,
    input wire                       wr_err_valid,
    input wire [`RNV_TAG_W-1:0]      wr_err_tag,
    input wire                       h2m_err_valid,
    input wire [`RNV_TAG_W-1:0]      h2m_err_tag,
    input wire                       ftl_err_valid,
    input wire [`RNV_TAG_W-1:0]      ftl_err_tag,
    input wire                       creq_valid,
    input wire                       creq_ready,
    input wire [`RNV_TAG_W-1:0]      creq_tag,
    input wire [`RNV_QID_W-1:0]      creq_sqid,
    input wire [`RNV_CID_W-1:0]      creq_cid,
    input wire [`RNV_STATUS_W-1:0]   creq_status,
    input wire [31:0]                creq_dw0,
    input wire                       creq_deferred,
    input wire                       creq_fw,
    input wire                       tag_free_valid,
    input wire [`RNV_TAG_W-1:0]      tag_free_tag,
    input wire [`RNV_BUSY_CNT_W-1:0] busy_tags,
    input wire [`RNV_NUM_TAGS-1:0]   busy_vec,
    input wire [`RNV_NUM_TAGS-1:0]   pend_vec,
    input wire [`RNV_TAG_W-1:0]      alloc_tag,
    input wire                       alloc_current,
    input wire [`RNV_TAG_W-1:0]      entry_tag,
    input wire                       dq_push,
    input wire                       dq_in_ready,
    input wire                       dq_pop,
    input wire                       dq_out_valid,
    input wire [4:0]                 dq_count,
    input wire [4:0]                 dq_release_count,
    input wire                       fence_pop,
    input wire                       fence_out_valid,
    input wire [3:0]                 fence_count,
    input wire                       win_data,
    input wire                       tt_rd_en,
    input wire [`RNV_TAG_W-1:0]      tt_rd_addr,
    input wire                       tt_wr_en,
    input wire [`RNV_TAG_W-1:0]      tt_wr_addr,
    input wire [`RNV_NUM_TAGS-1:0]   state_low,
    input wire [`RNV_NUM_TAGS-1:0]   state_high,
    input wire [`RNV_NUM_TAGS-1:0]   state_aux,
    input wire                       pick_load,
    input wire [`RNV_TAG_W-1:0]      pick_tag,
    input wire [`RNV_CLASS_W-1:0]    pick_class,
    input wire                       pick_write,
    input wire                       list_credit,
    input wire                       state_set,
    input wire [`RNV_TAG_W-1:0]      state_set_tag,
    input wire                       store_ce,
    input wire                       store_we,
    input wire [`RNV_TAG_W:0]        store_addr,
    input wire                       store_read,
    input wire                       lane_busy,
    input wire                       lane_wb,
    input wire                       prp_hold_write,
    input wire [`RNV_TAG_W:0]        prp_hold_addr
);
/* verilator lint_on UNUSEDSIGNAL */

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam CNT_W    = `RNV_WR_CNT_W;

    wire first_beat  = fbeat_valid && !fbeat_half;
    wire second_beat = fbeat_valid && fbeat_half;

    // Reservations held by fetch, entry halves and outstanding reads
    integer         held_rsv;
    reg             second_due;
    integer         prp_rsp_due;
    integer         fw_rsp_due;
    integer         ttr_rsp_due;
    reg             prp_write_due;
    reg             wb_seen;
    reg             fence_seen;
    reg [CNT_W-1:0] last_fence;
    integer         busy_pop;
    integer         i;

    always @(*) begin
        busy_pop = 0;
        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            busy_pop = busy_pop + busy_vec[i];
        end
    end

    // Track what the neighbours owe
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            held_rsv    <= 0;
            second_due  <= 1'b0;
            fence_seen  <= 1'b0;
        end else begin
            held_rsv <= held_rsv + (rsv_valid ? int'(rsv_count) : 0) - (unrsv_valid ? int'(unrsv_count) : 0)
                      - (first_beat ? 1 : 0);
            if (fbeat_valid) begin
                second_due <= !fbeat_half;
            end
            if (done_valid && done_ready) begin
                fence_seen <= 1'b1;
                last_fence <= done_fence;
            end
        end
    end

    // Responses are owed across ctl_clear, so only reset ends them
    always @(posedge clk) begin
        if (rst) begin
            prp_rsp_due   <= 0;
            prp_write_due <= 1'b0;
            fw_rsp_due    <= 0;
            ttr_rsp_due   <= 0;
            wb_seen       <= 1'b0;
        end else begin
            prp_rsp_due <= prp_rsp_due + ((prp_cmd_req_valid && prp_cmd_req_ready) ? 1 : 0)
                         - (prp_cmd_rsp_valid ? 1 : 0);
            fw_rsp_due  <= fw_rsp_due + ((fw_cmd_req_valid && fw_cmd_req_ready) ? 1 : 0)
                         - (fw_cmd_rsp_valid ? 1 : 0);
            ttr_rsp_due <= ttr_rsp_due + ((ttr_req_valid && ttr_req_ready) ? 1 : 0)
                         - (ttr_rsp_valid ? 1 : 0);
            if (prp_cmd_req_valid && prp_cmd_req_ready) begin
                prp_write_due <= prp_cmd_req_write;
                wb_seen       <= 1'b0;
            end else if (prp_cmd_rsp_valid) begin
                prp_write_due <= 1'b0;
            end else if (store_we && !fbeat_valid) begin
                wb_seen <= 1'b1;
            end
        end
    end

    // Outputs idle in reset
    a_reset_quiet: assert property (@(posedge clk) rst && $past(rst) |->
        !disp_valid && !creq_valid && !mbx_valid && !prp_cmd_rsp_valid && !fw_cmd_rsp_valid
        && !ttr_rsp_valid && !prp_cmd_req_ready && !fw_cmd_req_ready && !ttw_ready
        && !ttr_req_ready && !rej_ready && !fwpost_ready && !done_ready && (rsv_avail == 3'd0)
        && (rsv_avail_io == 3'd0));

    // Outgoing handshakes hold until taken. A clear ends every handshake, so it sits
    // in the antecedent; as a disable condition it would race the clear's own edge.
    a_disp_stable: assert property (@(posedge clk) disable iff (rst)
        disp_valid && !disp_ready && !ctl_clear |=> disp_valid && $stable({disp_tag, disp_class}));
    a_creq_stable: assert property (@(posedge clk) disable iff (rst)
        creq_valid && !creq_ready && !ctl_clear |=> creq_valid && $stable({creq_tag, creq_sqid, creq_cid,
        creq_status, creq_dw0, creq_deferred, creq_fw}));
    a_mbx_stable: assert property (@(posedge clk) disable iff (rst)
        mbx_valid && !mbx_pop && !ctl_clear |=> mbx_valid && $stable({mbx_tag, mbx_sqid}));
    a_creq_out_free: assert property (@(posedge clk) disable iff (rst)
        win_data |-> !creq_valid);

    // Incoming handshakes hold until taken
    a_done_stable: assert property (@(posedge clk) disable iff (rst)
        done_valid && !done_ready && !ctl_clear |=> done_valid && $stable({done_tag, done_status, done_fence}));
    a_fwpost_stable: assert property (@(posedge clk) disable iff (rst)
        fwpost_valid && !fwpost_ready && !ctl_clear |=> fwpost_valid
        && $stable({fwpost_tag, fwpost_status, fwpost_dw0, fwpost_deferred}));
    a_rej_stable: assert property (@(posedge clk) disable iff (rst)
        rej_valid && !rej_ready && !ctl_clear |=> rej_valid && $stable({rej_tag, rej_status}));
    a_ttw_stable: assert property (@(posedge clk) disable iff (rst)
        ttw_valid && !ttw_ready && !ctl_clear |=> ttw_valid
        && $stable({ttw_tag, ttw_len, ttw_unit_offset, ttw_slot, ttw_slot_valid, ttw_write}));
    a_ttr_stable: assert property (@(posedge clk) disable iff (rst)
        ttr_req_valid && !ttr_req_ready && !ctl_clear |=> ttr_req_valid && $stable(ttr_req_tag));
    a_prp_cmd_stable: assert property (@(posedge clk) disable iff (rst)
        prp_cmd_req_valid && !prp_cmd_req_ready && !ctl_clear |=> prp_cmd_req_valid
        && $stable({prp_cmd_req_addr, prp_cmd_req_write, prp_cmd_req_lane, prp_cmd_req_wdata}));
    a_fw_cmd_stable: assert property (@(posedge clk) disable iff (rst)
        fw_cmd_req_valid && !fw_cmd_req_ready && !ctl_clear |=> fw_cmd_req_valid && $stable(fw_cmd_req_addr));

    // Responses answer an outstanding request. A client sends its next request only
    // after the answer, except that one answer may still be owed across a clear.
    a_prp_rsp_due: assert property (@(posedge clk) disable iff (rst)
        prp_cmd_rsp_valid |-> prp_rsp_due > 0);
    a_fw_rsp_due: assert property (@(posedge clk) disable iff (rst)
        fw_cmd_rsp_valid |-> fw_rsp_due > 0);
    a_ttr_rsp_due: assert property (@(posedge clk) disable iff (rst)
        ttr_rsp_valid |-> ttr_rsp_due > 0);
    a_rsp_owed_bound: assert property (@(posedge clk) disable iff (rst)
        prp_rsp_due <= 2 && fw_rsp_due <= 2 && ttr_rsp_due <= 2);

    // Reservations cover every entry
    a_rsv_limit: assert property (@(posedge clk) disable iff (rst)
        rsv_valid |-> rsv_count <= rsv_avail);
    a_unrsv_held: assert property (@(posedge clk) disable iff (rst)
        unrsv_valid |-> int'(unrsv_count) <= held_rsv);
    a_entry_reserved: assert property (@(posedge clk) disable iff (rst)
        first_beat |-> held_rsv > 0);
    a_halves_alternate: assert property (@(posedge clk) disable iff (rst)
        fbeat_valid |-> fbeat_half == second_due);

    // Tags are taken free and freed busy
    a_alloc_free: assert property (@(posedge clk) disable iff (rst)
        first_beat |-> alloc_current && !busy_vec[alloc_tag]);
    a_drop_busy: assert property (@(posedge clk) disable iff (rst)
        second_beat && fbeat_drop |-> busy_vec[entry_tag]);
    a_free_busy: assert property (@(posedge clk) disable iff (rst)
        tag_free_valid |-> busy_vec[tag_free_tag]);
    a_free_not_pending: assert property (@(posedge clk) disable iff (rst)
        tag_free_valid |-> !pend_vec[tag_free_tag] && !(mbx_valid && mbx_tag == tag_free_tag));
    a_free_twice: assert property (@(posedge clk) disable iff (rst)
        tag_free_valid && second_beat && fbeat_drop |-> tag_free_tag != entry_tag);
    a_busy_count: assert property (@(posedge clk) disable iff (rst)
        busy_tags == busy_pop[`RNV_BUSY_CNT_W-1:0]);
    a_err_busy: assert property (@(posedge clk) disable iff (rst)
        (wr_err_valid |-> busy_vec[wr_err_tag]) and (h2m_err_valid |-> busy_vec[h2m_err_tag])
        and (ftl_err_valid |-> busy_vec[ftl_err_tag]));
    a_done_busy: assert property (@(posedge clk) disable iff (rst)
        done_valid |-> busy_vec[done_tag]);
    a_fwpost_busy: assert property (@(posedge clk) disable iff (rst)
        fwpost_valid |-> busy_vec[fwpost_tag]);
    a_rej_busy: assert property (@(posedge clk) disable iff (rst)
        rej_valid |-> busy_vec[rej_tag]);
    a_disp_busy: assert property (@(posedge clk) disable iff (rst)
        disp_valid |-> busy_vec[disp_tag]);
    a_mbx_busy: assert property (@(posedge clk) disable iff (rst)
        mbx_valid |-> busy_vec[mbx_tag] && !pend_vec[mbx_tag]);
    a_pend_busy: assert property (@(posedge clk) disable iff (rst)
        (pend_vec & ~busy_vec) == {NUM_TAGS{1'b0}});
    a_creq_busy: assert property (@(posedge clk) disable iff (rst)
        creq_valid |-> busy_vec[creq_tag]);

    // Dispatch queue bounds
    a_dq_overflow: assert property (@(posedge clk) disable iff (rst)
        dq_push |-> dq_in_ready);
    a_dq_underflow: assert property (@(posedge clk) disable iff (rst)
        dq_pop |-> dq_out_valid);
    a_dq_released: assert property (@(posedge clk) disable iff (rst)
        dq_release_count <= dq_count);
    a_dq_stopped: assert property (@(posedge clk) disable iff (rst)
        ctl_stop |-> !dq_pop);

    // Fence FIFO order and bounds
    // Fences are compared modulo 256, so order is checked only between fences that
    // share the FIFO, and a new fence may lead the acknowledge count by at most the
    // write unit's outstanding limit, which keeps the release compare in range.
    wire [CNT_W-1:0] fence_step = done_fence - last_fence;
    wire [CNT_W-1:0] fence_lead = done_fence - wr_ack_count;

    a_fence_monotonic: assert property (@(posedge clk) disable iff (rst)
        done_valid && done_ready && fence_seen && fence_count != 4'd0 |-> !fence_step[CNT_W-1]);
    a_fence_lead: assert property (@(posedge clk) disable iff (rst)
        done_valid && done_ready |-> fence_lead <= 8'd16 || fence_lead[CNT_W-1]);
    a_fence_underflow: assert property (@(posedge clk) disable iff (rst)
        fence_pop |-> fence_out_valid);
    a_fence_bound: assert property (@(posedge clk) disable iff (rst)
        fence_count <= 4'd8);

    // No read of a table word in its write cycle
    a_table_collide: assert property (@(posedge clk) disable iff (rst)
        tt_rd_en && tt_wr_en |-> tt_rd_addr != tt_wr_addr);

    // Entries covered by a consume, in fetch order
    int unsigned    kept_q [$];
    reg [NUM_TAGS-1:0] covered;
    integer         listed_out;
    integer         free_tags;

    wire [NUM_TAGS-1:0] state_any = state_low | state_high;
    wire                waiting_any = |state_any;
    wire                disp_take = disp_valid && disp_ready;
    wire                disp_listed = disp_class != `RNV_CLASS_PLAIN;

    always @(*) begin
        free_tags = NUM_TAGS - busy_pop - held_rsv;
    end

    always @(posedge clk) begin
        reg [NUM_TAGS-1:0] covered_next;
        if (rst || ctl_clear) begin
            kept_q.delete();
            covered    <= {NUM_TAGS{1'b0}};
            listed_out <= 0;
        end else begin
            covered_next = covered;
            if (cons_done_valid) begin
                for (int k = 0; k < int'(cons_done_count); k++) begin
                    if (kept_q.size() != 0) begin
                        covered_next[kept_q.pop_front()] = 1'b1;
                    end
                end
            end
            if (second_beat && !fbeat_drop) begin
                kept_q.push_back(entry_tag);
            end
            if (tag_free_valid) begin
                covered_next[tag_free_tag] = 1'b0;
            end
            covered    <= covered_next;
            listed_out <= listed_out + ((disp_take && disp_listed) ? 1 : 0) - (prp_list_done ? 1 : 0);
        end
    end

    // A consume covers only entries already kept
    a_consume_covers: assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cons_done_valid |-> int'(cons_done_count) <= kept_q.size());

    // Nothing is dispatched or offered to firmware before its consume
    a_state_covered: assert property (@(posedge clk) disable iff (rst)
        (state_any & ~covered) == {NUM_TAGS{1'b0}});
    a_pend_covered: assert property (@(posedge clk) disable iff (rst)
        (pend_vec & ~covered) == {NUM_TAGS{1'b0}});
    a_disp_covered: assert property (@(posedge clk) disable iff (rst)
        disp_valid |-> covered[disp_tag]);
    a_mbx_covered: assert property (@(posedge clk) disable iff (rst)
        mbx_valid |-> covered[mbx_tag]);

    // One place per tag: dispatch state, disp register, mailbox
    a_state_busy: assert property (@(posedge clk) disable iff (rst)
        (state_any & ~busy_vec) == {NUM_TAGS{1'b0}});
    a_state_not_pending: assert property (@(posedge clk) disable iff (rst)
        (state_any & pend_vec) == {NUM_TAGS{1'b0}});
    a_state_set_fresh: assert property (@(posedge clk) disable iff (rst)
        state_set |-> !state_any[state_set_tag] && !pend_vec[state_set_tag]
        && !(disp_valid && disp_tag == state_set_tag) && !(mbx_valid && mbx_tag == state_set_tag));
    a_disp_not_waiting: assert property (@(posedge clk) disable iff (rst)
        disp_valid |-> !state_any[disp_tag] && !pend_vec[disp_tag]);
    a_mbx_not_waiting: assert property (@(posedge clk) disable iff (rst)
        mbx_valid |-> !state_any[mbx_tag]);
    a_free_not_waiting: assert property (@(posedge clk) disable iff (rst)
        tag_free_valid |-> !state_any[tag_free_tag] && !(disp_valid && disp_tag == tag_free_tag));

    // The pick loads an empty register, never while stopped, within the list resources
    a_class_range: assert property (@(posedge clk) disable iff (rst)
        disp_valid |-> disp_class != 2'd3);
    a_pick_empty: assert property (@(posedge clk) disable iff (rst)
        pick_load |-> !disp_valid && !ctl_stop && state_any[pick_tag]);
    a_pick_credit: assert property (@(posedge clk) disable iff (rst)
        pick_load && pick_class != `RNV_CLASS_PLAIN |-> list_credit && listed_out == 0);
    a_pick_slot: assert property (@(posedge clk) disable iff (rst)
        pick_load && pick_class == `RNV_CLASS_LONG |-> prp_slot_free);
    a_pick_write_share: assert property (@(posedge clk) disable iff (rst)
        pick_load && pick_class == `RNV_CLASS_LONG && pick_write |-> prp_write_slot_ok);

    // The aux bit marks only a mailbox tag or a long Write
    a_aux_codes: assert property (@(posedge clk) disable iff (rst)
        (state_aux & (state_low ^ state_high)) == {NUM_TAGS{1'b0}});
    a_disp_new_long: assert property (@(posedge clk) disable iff (rst)
        disp_valid && !$past(disp_valid) && !$past(rst) && disp_class == `RNV_CLASS_LONG
        |-> $past(prp_slot_free) && !$past(ctl_stop));

    // At most one listed command out, by the credit
    a_listed_one: assert property (@(posedge clk) disable iff (rst || ctl_clear)
        disp_take && disp_listed |-> listed_out == 0);
    a_list_done_owed: assert property (@(posedge clk) disable iff (rst || ctl_clear)
        prp_list_done |-> listed_out == 1);
    a_credit_matches: assert property (@(posedge clk) disable iff (rst)
        list_credit == (listed_out == 0 && !(disp_valid && disp_listed)));

    // I/O SQs get four tags fewer while media commands wait
    a_io_within: assert property (@(posedge clk) disable iff (rst)
        rsv_avail_io <= rsv_avail);
    a_io_open: assert property (@(posedge clk) disable iff (rst)
        !$past(rst) && !$past(waiting_any) |-> rsv_avail_io == rsv_avail);
    a_io_reserve: assert property (@(posedge clk) disable iff (rst)
        !$past(rst) && $past(waiting_any) |->
        int'(rsv_avail_io) == ((free_tags - 4 < int'(rsv_avail)) ? ((free_tags > 4) ? free_tags - 4 : 0)
                                                                 : int'(rsv_avail)));

    // A lane write reads, merges and writes back with no other read between
    a_lane_no_read: assert property (@(posedge clk) disable iff (rst)
        lane_busy |-> !store_read);
    a_lane_next_access: assert property (@(posedge clk) disable iff (rst)
        lane_busy && store_ce && !fbeat_valid |-> lane_wb && store_we && store_addr == prp_hold_addr);
    a_lane_fetch_apart: assert property (@(posedge clk) disable iff (rst)
        fbeat_valid && lane_busy |-> store_addr != prp_hold_addr);
    a_lane_wb_owned: assert property (@(posedge clk) disable iff (rst)
        store_we && !fbeat_valid |-> lane_wb && prp_hold_write && !wb_seen);
    a_lane_rsp_after_wb: assert property (@(posedge clk) disable iff (rst)
        prp_cmd_rsp_valid && prp_write_due |-> wb_seen);
    a_lane_wb_answered: assert property (@(posedge clk) disable iff (rst)
        store_we && !fbeat_valid |=> prp_cmd_rsp_valid);

    // Clear comes only while stopped
    a_clear_stopped: assert property (@(posedge clk) disable iff (rst)
        ctl_clear |-> ctl_stop);

endmodule

bind rnv_tracker rnv_tracker_checker u_checker (
    .*,
    .busy_vec         (u_tags.busy_reg),
    .pend_vec         (mbx_pend),
    .alloc_current    (u_tags.next_free_valid_reg),
    .entry_tag        (entry_tag_reg),
    .dq_push          (u_disp.push_valid),
    .dq_in_ready      (u_disp.queue_in_ready),
    .dq_pop           (u_disp.head_pop),
    .dq_out_valid     (u_disp.queue_out_valid),
    .dq_count         (u_disp.queue_count),
    .dq_release_count (u_disp.release_count_reg),
    .fence_pop        (u_creq.done_take),
    .fence_out_valid  (u_creq.fence_out_valid),
    .fence_count      (u_creq.fence_count),
    .win_data         (u_creq.win_data_reg),
    .tt_rd_en         (tt_any),
    .tt_rd_addr       (tt_rd_addr),
    .tt_wr_en         (tt_wr_en),
    .tt_wr_addr       (tt_wr_addr),
    .state_low        (u_pick.state_low_reg),
    .state_high       (u_pick.state_high_reg),
    .state_aux        (u_pick.state_aux_reg),
    .pick_load        (u_pick.load),
    .pick_tag         (u_pick.cand_tag_reg),
    .pick_class       (u_pick.cand_class),
    .pick_write       (u_pick.cand_write),
    .list_credit      (u_pick.list_credit_reg),
    .state_set        (u_pick.set_valid),
    .state_set_tag    (u_pick.set_tag),
    .store_ce         (store_ce),
    .store_we         (store_we),
    .store_addr       (store_addr),
    .store_read       (store_read),
    .lane_busy        (lane_busy),
    .lane_wb          (lane_wb_reg),
    .prp_hold_write   (prp_hold_write_reg),
    .prp_hold_addr    (prp_hold_addr_reg)
);
