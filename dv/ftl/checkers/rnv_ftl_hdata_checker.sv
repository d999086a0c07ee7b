// FTL host data checker
`include "rnv_ftl_defs.vh"

module rnv_ftl_hdata_checker (
    input logic                               clk,
    input logic                               rst,
    input logic                               s_axis_h2m_tvalid,
    input logic                               s_axis_h2m_tready,
    input logic                               s_axis_h2m_tlast,
    input logic                               h2m_credit,
    input logic                               m_axis_m2h_tvalid,
    input logic                               m_axis_m2h_tready,
    input logic [      `RNV_FTL_DATA_W-1:0]   m_axis_m2h_tdata,
    input logic [       `RNV_FTL_TAG_W-1:0]   m_axis_m2h_tid,
    input logic [     `RNV_FTL_CHUNK_W-1:0]   m_axis_m2h_tuser,
    input logic                               m_axis_m2h_tlast,
    input logic                               cfg_enable,
    input logic                               chk_req_valid,
    input logic                               chk_req_ready,
    input logic [       `RNV_FTL_TAG_W-1:0]   chk_req_tag,
    input logic [     `RNV_FTL_CHUNK_W-1:0]   chk_req_chunk,
    input logic                               chk_rsp_valid,
    input logic                               hin_valid,
    input logic                               rout_req_valid,
    input logic                               rout_req_ready,
    input logic                               rout_done_valid,
    input logic                               merge_req_valid,
    input logic                               merge_req_ready,
    input logic [`RNV_FTL_SECTS_PER_UNIT-1:0] merge_req_sectors,
    input logic                               merge_done_valid,
    input logic                               credit_avail,
    input logic                               credit_take,
    input logic                               hsl_valid,
    input logic                               hsl_take,
    input logic                               hbw_valid,
    input logic                               hbw_ready,
    input logic [      `RNV_FTL_SLOT_W-1:0]   hbw_slot,
    input logic [      `RNV_FTL_BEAT_W-1:0]   hbw_beat,
    input logic [      `RNV_FTL_DATA_W-1:0]   hbw_data,
    input logic                               hbr_req_valid,
    input logic                               hbr_req_ready,
    input logic [      `RNV_FTL_SLOT_W-1:0]   hbr_req_slot,
    input logic [      `RNV_FTL_BEAT_W-1:0]   hbr_req_beat,
    input logic                               hbr_rsp_valid
);

    localparam GAP_LIMIT = 16;

    int h2m_stall;
    int m2h_gap;
    bit m2h_open;
    int credits;
    int chk_open;
    int hbr_out;
    int routs_open;
    int merges_open;

    wire h2m_take = s_axis_h2m_tvalid && s_axis_h2m_tready;
    wire m2h_take = m_axis_m2h_tvalid && m_axis_m2h_tready;
    bit h2m_open;

    // Follow credits, packets and requests
    always_ff @(posedge clk) begin
        if (rst) begin
            h2m_stall   <= 0;
            m2h_gap     <= 0;
            m2h_open    <= 1'b0;
            h2m_open    <= 1'b0;
            credits     <= 0;
            chk_open    <= 0;
            hbr_out     <= 0;
            routs_open  <= 0;
            merges_open <= 0;
        end else begin
            h2m_stall <= (s_axis_h2m_tvalid && !s_axis_h2m_tready) ? h2m_stall + 1 : 0;
            if (m2h_take) begin
                m2h_open <= !m_axis_m2h_tlast;
            end
            m2h_gap <= (m2h_open && !m_axis_m2h_tvalid) ? m2h_gap + 1 : 0;
            if (h2m_take) begin
                h2m_open <= !s_axis_h2m_tlast;
            end
            credits <= credits + int'(h2m_credit) - int'(h2m_take && !h2m_open);
            chk_open <= chk_open + int'(chk_req_valid && chk_req_ready) - int'(chk_rsp_valid);
            hbr_out <= hbr_out + int'(hbr_req_valid && hbr_req_ready) - int'(hbr_rsp_valid);
            routs_open <= routs_open + int'(rout_req_valid && rout_req_ready) - int'(rout_done_valid);
            merges_open <= merges_open + int'(merge_req_valid && merge_req_ready) - int'(merge_done_valid);
        end
    end

    // Nothing moves in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !s_axis_h2m_tready && !m_axis_m2h_tvalid && !h2m_credit &&
                                           !chk_req_valid && !hbw_valid && !hbr_req_valid && !rout_req_ready &&
                                           !merge_req_ready && !credit_take && !hsl_take);

    // A valid holds with its payload until taken
    a_chk_stable :
    assert property (@(posedge clk) disable iff (rst)
        chk_req_valid && !chk_req_ready |=> chk_req_valid && $stable(chk_req_tag) && $stable(chk_req_chunk));

    a_hbw_stable :
    assert property (@(posedge clk) disable iff (rst)
        hbw_valid && !hbw_ready |=> hbw_valid && $stable(hbw_slot) && $stable(hbw_beat) && $stable(hbw_data));

    a_hbr_stable :
    assert property (@(posedge clk) disable iff (rst)
        hbr_req_valid && !hbr_req_ready |=> hbr_req_valid && $stable(hbr_req_slot) && $stable(hbr_req_beat));

    a_m2h_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_m2h_tvalid && !m_axis_m2h_tready |=> m_axis_m2h_tvalid && $stable(m_axis_m2h_tdata) &&
                                                   $stable(m_axis_m2h_tid) && $stable(m_axis_m2h_tuser) &&
                                                   $stable(m_axis_m2h_tlast));

    // The media interface's 16-cycle rules
    a_h2m_stall :
    assert property (@(posedge clk) disable iff (rst) h2m_stall <= GAP_LIMIT);

    a_m2h_gap :
    assert property (@(posedge clk) disable iff (rst) m2h_gap <= GAP_LIMIT);

    // Credits: only against an armed reservation, while enabled, at most 32 out
    a_credit_take :
    assert property (@(posedge clk) disable iff (rst) credit_take |-> credit_avail && cfg_enable);

    a_credit_limit :
    assert property (@(posedge clk) disable iff (rst) credits <= `RNV_FTL_MAX_CREDITS && credits >= 0);

    a_credit_pulse :
    assert property (@(posedge clk) disable iff (rst) credit_take |=> h2m_credit);

    // One chk at a time, answered; every read answered; packets and fills end once
    a_chk_one :
    assert property (@(posedge clk) disable iff (rst) chk_open >= 0 && chk_open <= 1);

    a_hin_after_chk :
    assert property (@(posedge clk) disable iff (rst) hin_valid |-> chk_open == 0);

    a_hbr_latency :
    assert property (@(posedge clk) disable iff (rst) hbr_req_valid && hbr_req_ready |-> ##2 hbr_rsp_valid);

    a_hbr_count :
    assert property (@(posedge clk) disable iff (rst) hbr_out >= 0 && hbr_out <= 2);

    a_rout_count :
    assert property (@(posedge clk) disable iff (rst) routs_open >= 0);

    a_merge_count :
    assert property (@(posedge clk) disable iff (rst) merges_open >= 0);

    // A fill names at least one sector
    a_merge_sectors :
    assert property (@(posedge clk) disable iff (rst) merge_req_valid |-> merge_req_sectors != 0);

    // A slot is taken only when offered
    a_hsl_offer :
    assert property (@(posedge clk) disable iff (rst) hsl_take |-> hsl_valid);

endmodule

bind rnv_ftl_hdata rnv_ftl_hdata_checker u_checker (.*);
