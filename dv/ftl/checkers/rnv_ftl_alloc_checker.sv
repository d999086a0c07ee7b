// FTL write allocator checker
`include "rnv_ftl_defs.vh"

module rnv_ftl_alloc_checker (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 alloc_idle,
    input logic                                 alloc_evt_valid,
    input logic                                 cnt_gc_unit,
    input logic                                 cnt_map_unit,
    input logic                                 am_req_valid,
    input logic                                 afn_req_valid,
    input logic                                 mrp_req_valid,
    input logic                                 hp_req_valid,
    input logic                                 hp_req_ready,
    input logic                                 hp_rsp_valid,
    input logic                                 gp_req_valid,
    input logic                                 gp_req_ready,
    input logic                                 gp_rsp_valid,
    input logic                                 mp_req_valid,
    input logic                                 mp_req_ready,
    input logic                                 mp_rsp_valid,
    input logic                                 hfl_req_valid,
    input logic                                 hfl_req_ready,
    input logic                                 hfl_done_valid,
    input logic                                 gfl_req_valid,
    input logic                                 gfl_req_ready,
    input logic                                 gfl_done_valid,
    input logic                                 mfl_req_valid,
    input logic                                 mfl_req_ready,
    input logic                                 mfl_done_valid,
    input logic                                 opq_req_valid,
    input logic                                 opq_req_ready,
    input logic                                 opq_rsp_valid,
    input logic                                 opq_rsp_hit,
    input logic [       `RNV_FTL_SLOT_W-1:0]    opq_rsp_slot,
    input logic                                 pin_valid,
    input logic [       `RNV_FTL_SLOT_W-1:0]    pin_slot,
    input logic                                 arel_valid,
    input logic                                 sbq_req_valid,
    input logic                                 sbq_req_ready,
    input logic [     `RNV_FTL_STREAM_W-1:0]    sbq_req_stream,
    input logic                                 sbq_rsp_valid,
    input logic                                 sbc_valid,
    input logic                                 pfail_valid,
    input logic                                 pg_req_valid,
    input logic                                 pg_req_ready,
    input logic [      `RNV_FTL_PPAGE_W-1:0]    pg_req_page,
    input logic [                      19:0]    pg_req_slots,
    input logic [`RNV_FTL_UNITS_PER_PAGE-1:0]   pg_req_pads,
    input logic [     `RNV_FTL_STREAM_W-1:0]    pg_req_stream,
    input logic [        `RNV_FTL_VPC_W-1:0]    gc_stream_room,
    input logic [                       2:0]    grant,
    input logic                                 grant_any,
    input logic [                       2:0]    page_first,
    input logic [                       2:0]    pad_now,
    input logic [                       2:0]    order_in_ready,
    input logic                                 pg_load,
    input logic [                       2:0]    pg_entry,
    input logic [                       7:0]    ent_valid_reg,
    input logic [                       7:0]    ent_sent_reg,
    input logic [                       7:0]    ent_done_reg,
    input logic [                       7:0]    ent_releasing_reg,
    input logic [                       3:0]    ent_decided_reg[0:7],
    input logic [                       3:0]    ent_filled_reg[0:7],
    input logic [                       3:0]    ent_pad_reg[0:7],
    input logic [                       2:0]    pos_valid_reg,
    input logic [                       3:0]    decide_bits[0:7],
    input logic                                 rel_start,
    input logic [                       2:0]    rel_pick,
    input logic                                 pace_on_reg,
    input logic [       `RNV_FTL_PACE_W-1:0]    pace_acc_reg,
    input logic [       `RNV_FTL_PACE_W-1:0]    pace_valid_reg,
    input logic                                 sbq_wait_reg,
    input logic [                       2:0]    fl_active
);

    // Nothing is taken or offered in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !hp_req_ready && !gp_req_ready && !mp_req_ready && !hp_rsp_valid
        && !gp_rsp_valid && !mp_rsp_valid && !hfl_req_ready && !gfl_req_ready && !mfl_req_ready
        && !hfl_done_valid && !gfl_done_valid && !mfl_done_valid && !opq_req_ready && !opq_rsp_valid
        && !pin_valid && !arel_valid && !sbq_req_valid && !sbc_valid && !pfail_valid && !pg_req_valid
        && !alloc_evt_valid && !cnt_gc_unit && !cnt_map_unit && !am_req_valid && !afn_req_valid
        && !mrp_req_valid);

    // Requests hold with their payload until taken
    a_pg_hold :
    assert property (@(posedge clk) disable iff (rst) pg_req_valid && !pg_req_ready |=>
        pg_req_valid && $stable({pg_req_page, pg_req_slots, pg_req_pads, pg_req_stream}));

    a_sbq_hold :
    assert property (@(posedge clk) disable iff (rst) sbq_req_valid && !sbq_req_ready |=>
        sbq_req_valid && $stable(sbq_req_stream));

    // One grant a cycle, each answered the next cycle
    a_one_grant :
    assert property (@(posedge clk) disable iff (rst) $onehot0(grant));

    a_grant_valid :
    assert property (@(posedge clk) disable iff (rst)
        (grant & ~{mp_req_valid, gp_req_valid, hp_req_valid}) == 3'b000);

    a_rsp_follows :
    assert property (@(posedge clk) disable iff (rst)
        grant_any |=> {mp_rsp_valid, gp_rsp_valid, hp_rsp_valid} == $past(grant));

    a_rsp_only :
    assert property (@(posedge clk) disable iff (rst)
        {mp_rsp_valid, gp_rsp_valid, hp_rsp_valid} != 3'b000 |-> $past(grant_any));

    a_no_pad_grant :
    assert property (@(posedge clk) disable iff (rst) (grant & pad_now) == 3'b000);

    a_order_room :
    assert property (@(posedge clk) disable iff (rst) ((grant & page_first) & ~order_in_ready) == 3'b000);

    a_gc_room :
    assert property (@(posedge clk) disable iff (rst) grant[1] |-> gc_stream_room != '0);

    // Host grants under pacing need the accumulated credit
    a_pace :
    assert property (@(posedge clk) disable iff (rst) grant[0] && pace_on_reg |-> pace_acc_reg >= pace_valid_reg);

    // Pages go out complete and once, and are released once
    a_send_decided :
    assert property (@(posedge clk) disable iff (rst)
        pg_load |-> ent_valid_reg[pg_entry] && !ent_sent_reg[pg_entry] && ent_decided_reg[pg_entry] == 4'hF);

    a_done_sent :
    assert property (@(posedge clk) disable iff (rst) ((ent_done_reg & ent_valid_reg) & ~ent_sent_reg) == '0);

    a_release_once :
    assert property (@(posedge clk) disable iff (rst)
        rel_start |-> ent_valid_reg[rel_pick] && ent_done_reg[rel_pick] && !ent_releasing_reg[rel_pick]);

    // A decided position was granted or padded by the allocator
    logic stray_decision;

    always_comb begin
        stray_decision = 1'b0;
        for (int e = 0; e < 8; e++) begin
            if (ent_valid_reg[e] && (ent_decided_reg[e] & ~ent_filled_reg[e] & ~ent_pad_reg[e]) != 4'h0) begin
                stray_decision = 1'b1;
            end
        end
    end

    a_decided_filled :
    assert property (@(posedge clk) disable iff (rst) !stray_decision);

    // Every decision names a position waiting in the table
    a_pos_found :
    assert property (@(posedge clk) disable iff (rst) pos_valid_reg != 3'b000 |->
        (decide_bits[0] | decide_bits[1] | decide_bits[2] | decide_bits[3] | decide_bits[4] | decide_bits[5]
         | decide_bits[6] | decide_bits[7]) != 4'h0);

    // A hit pins its slot with the answer
    a_pin_hit :
    assert property (@(posedge clk) disable iff (rst)
        pin_valid == (opq_rsp_valid && opq_rsp_hit) && (!pin_valid || pin_slot == opq_rsp_slot));

    a_opq_latency :
    assert property (@(posedge clk) disable iff (rst) opq_req_valid && opq_req_ready |-> ##2 opq_rsp_valid);

    // One superblock request outstanding
    a_sbq_one :
    assert property (@(posedge clk) disable iff (rst) sbq_req_valid |-> !sbq_wait_reg);

    a_sbq_rsp :
    assert property (@(posedge clk) disable iff (rst) sbq_rsp_valid |-> sbq_wait_reg);

    // Flush done only for a flush in progress
    a_flush_done :
    assert property (@(posedge clk) disable iff (rst)
        ({mfl_done_valid, gfl_done_valid, hfl_done_valid} & ~fl_active) == 3'b000);

    a_idle :
    assert property (@(posedge clk) disable iff (rst) alloc_idle |-> !pg_req_valid);

endmodule

bind rnv_ftl_alloc rnv_ftl_alloc_checker u_checker (.*);
