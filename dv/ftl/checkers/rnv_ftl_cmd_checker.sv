// FTL command front end checker
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_checker (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   s_media_cmd_valid,
    input logic                                   s_media_cmd_ready,
    input logic [         `RNV_FTL_TAG_W-1:0]     s_media_cmd_tag,
    input logic [         `RNV_FTL_OPC_W-1:0]     s_media_cmd_opcode,
    input logic                                   m_media_done_valid,
    input logic                                   m_media_done_ready,
    input logic [         `RNV_FTL_TAG_W-1:0]     m_media_done_tag,
    input logic [      `RNV_FTL_STATUS_W-1:0]     m_media_done_status,
    input logic                                   media_abort_req,
    input logic                                   media_abort_ack,
    input logic                                   cfg_enable,
    input logic                                   cfg_pause,
    input logic                                   hm_req_valid,
    input logic                                   hm_req_ready,
    input logic [         `RNV_FTL_MOP_W-1:0]     hm_req_op,
    input logic [         `RNV_FTL_LPN_W-1:0]     hm_req_lpn,
    input logic [       `RNV_FTL_ENTRY_W-1:0]     hm_req_new,
    input logic [      `RNV_FTL_MOP_ID_W-1:0]     hm_req_id,
    input logic                                   hm_rsp_valid,
    input logic [      `RNV_FTL_MOP_ID_W-1:0]     hm_rsp_id,
    input logic                                   hp_req_valid,
    input logic                                   hp_req_ready,
    input logic [        `RNV_FTL_SLOT_W-1:0]     hp_req_slot,
    input logic                                   hp_rsp_valid,
    input logic [        `RNV_FTL_SLOT_W-1:0]     hp_rsp_slot,
    input logic                                   hp_pos_valid,
    input logic [        `RNV_FTL_SLOT_W-1:0]     hp_pos_slot,
    input logic                                   hfl_req_valid,
    input logic                                   hfl_req_ready,
    input logic                                   hfl_done_valid,
    input logic                                   opq_req_valid,
    input logic                                   opq_req_ready,
    input logic [         `RNV_FTL_PPN_W-1:0]     opq_req_ppn,
    input logic                                   hrd_req_valid,
    input logic                                   hrd_req_ready,
    input logic [       `RNV_FTL_PPAGE_W-1:0]     hrd_req_page,
    input logic [`RNV_FTL_UNITS_PER_PAGE-1:0]     hrd_req_units,
    input logic                                   chk_req_valid,
    input logic                                   chk_req_ready,
    input logic [         `RNV_FTL_TAG_W-1:0]     chk_req_tag,
    input logic                                   chk_rsp_valid,
    input logic                                   chk_rsp_keep,
    input logic                                   units_idle,
    input logic                                   rout_req_valid,
    input logic                                   rout_req_ready,
    input logic [         `RNV_FTL_TAG_W-1:0]     rout_req_tag,
    input logic [       `RNV_FTL_CHUNK_W-1:0]     rout_req_chunk,
    input logic                                   rout_done_valid,
    input logic [         `RNV_FTL_TAG_W-1:0]     rout_done_tag,
    input logic                                   merge_req_valid,
    input logic                                   merge_req_ready,
    input logic [`RNV_FTL_SECTS_PER_UNIT-1:0]     merge_req_sectors,
    input logic                                   rsl_req_valid,
    input logic                                   rsl_req_ready,
    input logic                                   gfn_req_valid,
    input logic                                   gfn_req_ready,
    input logic                                   gfn_done_valid,
    input logic                                   afn_req_valid,
    input logic                                   afn_req_ready,
    input logic                                   afn_done_valid
);

    localparam CHK_LIMIT = 8;
    localparam CHK_HOLD_LIMIT = 6;
    localparam LOCK_LIMIT = 8;
    localparam ENTRY_LIMIT = `RNV_FTL_MAP_OPS - 2 * `RNV_FTL_MAP_OPS_KEPT;

    bit       at_ftl        [0:`RNV_FTL_NUM_TAGS-1];
    bit       write_live    [0:`RNV_FTL_NUM_TAGS-1];
    bit       op_open       [0:255];
    bit [2:0] op_kind       [0:255];
    bit [`RNV_FTL_LPN_W-1:0] op_lpn [0:255];
    bit       lock_held     [0:255];
    bit       position_owed [0:`RNV_FTL_NUM_SLOTS-1];
    int       locks;
    int       entries;
    int       chk_wait;
    int       chk_held;
    bit       chk_open;
    bit       chk_live;
    bit       hfl_open;
    int       gfn_open;
    int       afn_open;
    bit [`RNV_FTL_TAG_W-1:0] rout_tags [$];

    wire cmd_take = s_media_cmd_valid && s_media_cmd_ready;
    wire done_take = m_media_done_valid && m_media_done_ready;
    wire hm_take = hm_req_valid && hm_req_ready;
    wire locking = (hm_req_op == `RNV_FTL_MOP_LOOKUP_LOCK) || (hm_req_op == `RNV_FTL_MOP_EXCHANGE);
    wire held_op = (hm_req_op == `RNV_FTL_MOP_XCHG_HELD) || (hm_req_op == `RNV_FTL_MOP_UNLOCK);

    // Follow tags, map operations, locks and positions
    always_ff @(posedge clk) begin
        if (rst) begin
            for (int t = 0; t < `RNV_FTL_NUM_TAGS; t++) begin
                at_ftl[t]     <= 1'b0;
                write_live[t] <= 1'b0;
            end
            for (int i = 0; i < 256; i++) begin
                op_open[i]   <= 1'b0;
                lock_held[i] <= 1'b0;
            end
            for (int s = 0; s < `RNV_FTL_NUM_SLOTS; s++) begin
                position_owed[s] <= 1'b0;
            end
            locks    <= 0;
            entries  <= 0;
            chk_wait <= 0;
            chk_held <= 0;
            chk_open <= 1'b0;
            chk_live <= 1'b0;
            hfl_open <= 1'b0;
            gfn_open <= 0;
            afn_open <= 0;
            rout_tags.delete();
        end else begin
            if (media_abort_req && !$past(media_abort_req)) begin
                for (int t = 0; t < `RNV_FTL_NUM_TAGS; t++) begin
                    at_ftl[t]     <= 1'b0;
                    write_live[t] <= 1'b0;
                end
            end
            if (cmd_take && !media_abort_req) begin
                at_ftl[s_media_cmd_tag]     <= 1'b1;
                write_live[s_media_cmd_tag] <= (s_media_cmd_opcode == `RNV_FTL_OPC_WRITE);
            end
            if (done_take) begin
                at_ftl[m_media_done_tag]     <= 1'b0;
                write_live[m_media_done_tag] <= 1'b0;
            end
            if (hm_take) begin
                op_open[hm_req_id] <= 1'b1;
                op_kind[hm_req_id] <= hm_req_op;
                op_lpn[hm_req_id]  <= hm_req_lpn;
                if (hm_req_op == `RNV_FTL_MOP_LOOKUP_LOCK || hm_req_op == `RNV_FTL_MOP_EXCHANGE) begin
                    lock_held[hm_req_id] <= 1'b1;
                end
            end
            if (hm_rsp_valid) begin
                op_open[hm_rsp_id] <= 1'b0;
                if (op_kind[hm_rsp_id] != `RNV_FTL_MOP_LOOKUP_LOCK) begin
                    lock_held[hm_rsp_id] <= 1'b0;
                end
            end
            locks <= locks + int'(hm_take && locking) -
                     int'(hm_rsp_valid && (op_kind[hm_rsp_id] == `RNV_FTL_MOP_EXCHANGE ||
                                           op_kind[hm_rsp_id] == `RNV_FTL_MOP_XCHG_HELD ||
                                           op_kind[hm_rsp_id] == `RNV_FTL_MOP_UNLOCK));
            entries <= entries + int'(hm_take && !held_op) -
                       int'(hm_rsp_valid && op_kind[hm_rsp_id] != `RNV_FTL_MOP_LOOKUP_LOCK);
            if (hp_rsp_valid) begin
                position_owed[hp_rsp_slot] <= 1'b1;
            end
            if (hp_pos_valid) begin
                position_owed[hp_pos_slot] <= 1'b0;
            end
            if (chk_req_valid && chk_req_ready) begin
                chk_open <= 1'b1;
                chk_live <= write_live[chk_req_tag] && !media_abort_req;
                chk_wait <= 0;
            end else if (chk_rsp_valid) begin
                chk_open <= 1'b0;
            end else if (chk_open) begin
                chk_wait <= chk_wait + 1;
            end
            chk_held <= (chk_req_valid && !chk_req_ready) ? chk_held + 1 : 0;
            if (hfl_req_valid && hfl_req_ready) begin
                hfl_open <= 1'b1;
            end else if (hfl_done_valid) begin
                hfl_open <= 1'b0;
            end
            gfn_open <= gfn_open + int'(gfn_req_valid && gfn_req_ready) - int'(gfn_done_valid);
            afn_open <= afn_open + int'(afn_req_valid && afn_req_ready) - int'(afn_done_valid);
            if (rout_req_valid && rout_req_ready) begin
                rout_tags.push_back(rout_req_tag);
            end
            if (rout_done_valid && rout_tags.size() > 0) begin
                a_rout_order : assert (rout_done_tag == rout_tags[0]);
                void'(rout_tags.pop_front());
            end
        end
    end

    // Nothing moves in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !s_media_cmd_ready && !m_media_done_valid && !media_abort_ack &&
                                           !hm_req_valid && !hp_req_valid && !hp_pos_valid && !hfl_req_valid &&
                                           !opq_req_valid && !hrd_req_valid && !chk_req_ready && !chk_rsp_valid &&
                                           !rout_req_valid && !merge_req_valid && !rsl_req_valid &&
                                           !gfn_req_ready && !afn_req_ready);

    // A valid holds with its payload until taken
    a_hm_stable :
    assert property (@(posedge clk) disable iff (rst)
        hm_req_valid && !hm_req_ready |=> hm_req_valid && $stable(hm_req_op) && $stable(hm_req_lpn) &&
                                          $stable(hm_req_new) && $stable(hm_req_id));

    a_hp_stable :
    assert property (@(posedge clk) disable iff (rst)
        hp_req_valid && !hp_req_ready |=> hp_req_valid && $stable(hp_req_slot));

    a_opq_stable :
    assert property (@(posedge clk) disable iff (rst)
        opq_req_valid && !opq_req_ready |=> opq_req_valid && $stable(opq_req_ppn));

    a_hrd_stable :
    assert property (@(posedge clk) disable iff (rst)
        hrd_req_valid && !hrd_req_ready |=> hrd_req_valid && $stable(hrd_req_page) && $stable(hrd_req_units));

    a_rout_stable :
    assert property (@(posedge clk) disable iff (rst)
        rout_req_valid && !rout_req_ready |=> rout_req_valid && $stable(rout_req_tag) && $stable(rout_req_chunk));

    a_merge_stable :
    assert property (@(posedge clk) disable iff (rst)
        merge_req_valid && !merge_req_ready |=> merge_req_valid && $stable(merge_req_sectors));

    a_done_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_media_done_valid && !m_media_done_ready |=> m_media_done_valid && $stable(m_media_done_tag) &&
                                                      $stable(m_media_done_status));

    a_rsl_stable :
    assert property (@(posedge clk) disable iff (rst) rsl_req_valid && !rsl_req_ready |=> rsl_req_valid);

    // Commands: taken only enabled and unpaused, or during an abort
    a_cmd_gate :
    assert property (@(posedge clk) disable iff (rst) cmd_take |-> media_abort_req || (cfg_enable && !cfg_pause));

    // Dones: only for tags at the FTL, and none raised during an abort
    a_done_tag :
    assert property (@(posedge clk) disable iff (rst) m_media_done_valid && !media_abort_req |-> at_ftl[m_media_done_tag]);

    // A done offered before the request was seen may rise in its first cycle
    a_done_quiet_abort :
    assert property (@(posedge clk) disable iff (rst)
        $rose(m_media_done_valid) |-> !(media_abort_req && $past(media_abort_req)));

    // A step picked just before the abort rose may still raise its packet request
    a_rout_quiet_abort :
    assert property (@(posedge clk) disable iff (rst) $rose(rout_req_valid) |-> !$past(media_abort_req, 2));

    // The acknowledge follows the request, once no command is offered
    a_ack_req :
    assert property (@(posedge clk) disable iff (rst) media_abort_ack |-> $past(media_abort_req));

    a_ack_no_cmd :
    assert property (@(posedge clk) disable iff (rst) $rose(media_abort_ack) |-> !$past(s_media_cmd_valid));

    // No unit is left once the abort is acknowledged
    a_ack_units :
    assert property (@(posedge clk) disable iff (rst) media_abort_ack && media_abort_req |-> units_idle);

    // A chunk is kept only for a Write at the FTL when its check was taken outside an abort
    a_chk_keep_live :
    assert property (@(posedge clk) disable iff (rst) chk_rsp_valid && chk_rsp_keep |-> chk_live);

    // Map operations: labels unique, locking ones limited, held ones on a held lock
    a_hm_label :
    assert property (@(posedge clk) disable iff (rst) hm_take |-> !op_open[hm_req_id]);

    a_hm_answered :
    assert property (@(posedge clk) disable iff (rst) hm_rsp_valid |-> op_open[hm_rsp_id]);

    a_lock_limit :
    assert property (@(posedge clk) disable iff (rst) locks <= LOCK_LIMIT && locks >= 0);

    a_entry_limit :
    assert property (@(posedge clk) disable iff (rst) entries <= ENTRY_LIMIT && entries >= 0);

    a_held_lock :
    assert property (@(posedge clk) disable iff (rst)
        hm_take && held_op |-> lock_held[hm_req_id] && op_lpn[hm_req_id] == hm_req_lpn);

    // Every position is decided exactly once
    a_position_once :
    assert property (@(posedge clk) disable iff (rst) hp_pos_valid |-> position_owed[hp_pos_slot]);

    a_position_new :
    assert property (@(posedge clk) disable iff (rst) hp_rsp_valid |-> !position_owed[hp_rsp_slot]);

    // Chk taken within six cycles and answered within eight, one flush and one fence flip at a time
    a_chk_hold_bound :
    assert property (@(posedge clk) disable iff (rst) chk_held <= CHK_HOLD_LIMIT);

    a_chk_bound :
    assert property (@(posedge clk) disable iff (rst) chk_wait <= CHK_LIMIT);

    a_hfl_one :
    assert property (@(posedge clk) disable iff (rst) hfl_req_valid |-> !hfl_open);

    a_fence_count :
    assert property (@(posedge clk) disable iff (rst) gfn_open >= 0 && gfn_open <= 1 && afn_open >= 0 && afn_open <= 1);

    // A fill names at least one sector
    a_merge_sectors :
    assert property (@(posedge clk) disable iff (rst) merge_req_valid |-> merge_req_sectors != 0);

endmodule

// Tag context and flush queue
module rnv_ftl_cmd_tags_checker (
    input logic clk,
    input logic rst,
    input logic new_valid,
    input logic new_ready,
    input logic room_claim,
    input logic flush_room,
    input logic flush_push,
    input logic flush_in_ready
);

    // A command in the checks waits one cycle at most for the context
    a_new_prompt :
    assert property (@(posedge clk) disable iff (rst) new_valid && !new_ready |=> !new_valid || new_ready);

    // A Flush or FUA Write always finds room, and the queue never overflows
    a_room_claim :
    assert property (@(posedge clk) disable iff (rst) room_claim |-> flush_room);

    a_flush_push_room :
    assert property (@(posedge clk) disable iff (rst) flush_push |-> flush_in_ready);

endmodule

// Unit scheduler queues
module rnv_ftl_cmd_units_checker (
    input logic                             clk,
    input logic                             rst,
    input logic                             opq_rsp_valid,
    input logic                             opq_rsp_hit,
    input logic                             hit_room,
    input logic                             pick_unit,
    input logic                             pick_hit,
    input logic [`RNV_FTL_SLOT_W-1:0]       picked,
    input logic                             rsl_rsp_valid,
    input logic [`RNV_FTL_SLOT_W-1:0]       rsl_rsp_slot,
    input logic                             hin_create,
    input logic [`RNV_FTL_SLOT_W-1:0]       hin_slot,
    input logic                             hm_rsp_valid,
    input logic [`RNV_FTL_SLOT_W-1:0]       rsp_slot,
    input logic                             hp_rsp_valid,
    input logic [`RNV_FTL_SLOT_W-1:0]       hp_rsp_slot,
    input logic [`RNV_FTL_SLOT_W-1:0]       opq_out_slot,
    input logic                             hrd_rsp_valid,
    input logic [`RNV_FTL_SLOT_W-1:0]       hrd_rsp_slot,
    input logic                             merge_done_valid,
    input logic [`RNV_FTL_SLOT_W-1:0]       merge_done_slot,
    input logic                             flag_event,
    input logic                             flag_valid_reg,
    input logic                             flag_pop,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    grant,
    input logic                             free_hm_reg,
    input logic                             hm_busy,
    input logic                             s1_hm_reg,
    input logic                             s1_valid_reg,
    input logic [`RNV_FTL_TAG_W-1:0]        s1_tag,
    input logic [`RNV_FTL_TAG_W-1:0]        ctx_rd_tag
);

    wire pick = pick_unit || pick_hit;

    // Every hit finds room in the hit queue
    a_hit_room :
    assert property (@(posedge clk) disable iff (rst) opq_rsp_valid && opq_rsp_hit |-> hit_room);

    // A picked unit gets no other state update in the same cycle
    a_pick_alone :
    assert property (@(posedge clk) disable iff (rst)
        pick |-> !(rsl_rsp_valid && rsl_rsp_slot == picked) && !(hin_create && hin_slot == picked) &&
                 !(hm_rsp_valid && rsp_slot == picked) && !(hp_rsp_valid && hp_rsp_slot == picked) &&
                 !(opq_rsp_valid && opq_out_slot == picked) && !(hrd_rsp_valid && hrd_rsp_slot == picked) &&
                 !(merge_done_valid && merge_done_slot == picked));

    // The round robin grants one unit at most
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(grant));

    // The registered hm gate matches the port and stage 1
    a_free_hm :
    assert property (@(posedge clk) disable iff (rst) free_hm_reg == (!hm_busy && !s1_hm_reg));

    // Stage 1 reads the same unit entry that the pick read
    a_s1_entry :
    assert property (@(posedge clk) disable iff (rst) s1_valid_reg |-> s1_tag == $past(ctx_rd_tag));

    // A flagged chunk's finish is sent before the next one
    a_flag_taken :
    assert property (@(posedge clk) disable iff (rst) flag_event |-> !flag_valid_reg || flag_pop);

endmodule

bind rnv_ftl_cmd rnv_ftl_cmd_checker u_checker (.*);
bind rnv_ftl_cmd_tags rnv_ftl_cmd_tags_checker u_checker (.*);
bind rnv_ftl_cmd_units rnv_ftl_cmd_units_checker u_checker (.*);
