// FTL data buffer checker
`include "rnv_ftl_defs.vh"

module rnv_ftl_buf_checker (
    input logic                             clk,
    input logic                             rst,
    input logic                             gsl_req_ready,
    input logic                             gsl_rsp_valid,
    input logic                             msl_req_ready,
    input logic                             msl_rsp_valid,
    input logic                             fbw_valid,
    input logic                             fbw_ready,
    input logic [    `RNV_FTL_SLOT_W-1:0]   fbw_slot,
    input logic [    `RNV_FTL_BEAT_W-1:0]   fbw_beat,
    input logic [    `RNV_FTL_DATA_W-1:0]   fbw_data,
    input logic                             fbr_req_valid,
    input logic                             fbr_req_ready,
    input logic [    `RNV_FTL_SLOT_W-1:0]   fbr_req_slot,
    input logic [    `RNV_FTL_BEAT_W-1:0]   fbr_req_beat,
    input logic                             fbr_rsp_valid,
    input logic [    `RNV_FTL_DATA_W-1:0]   fbr_rsp_data,
    input logic                             mbuf_req_valid,
    input logic                             mbuf_req_ready,
    input logic                             mbuf_req_write,
    input logic [    `RNV_FTL_SLOT_W-1:0]   mbuf_req_slot,
    input logic [    `RNV_FTL_BEAT_W-1:0]   mbuf_req_beat,
    input logic [    `RNV_FTL_DATA_W-1:0]   mbuf_req_data,
    input logic                             mbuf_rsp_valid,
    input logic [    `RNV_FTL_DATA_W-1:0]   mbuf_rsp_data,
    input logic                             credit_avail,
    input logic                             hsl_valid,
    input logic                             rsl_req_ready,
    input logic                             rsl_rsp_valid,
    input logic                             hbw_valid,
    input logic                             hbw_ready,
    input logic [    `RNV_FTL_SLOT_W-1:0]   hbw_slot,
    input logic [    `RNV_FTL_BEAT_W-1:0]   hbw_beat,
    input logic [    `RNV_FTL_DATA_W-1:0]   hbw_data,
    input logic                             hbr_req_valid,
    input logic                             hbr_req_ready,
    input logic [    `RNV_FTL_SLOT_W-1:0]   hbr_req_slot,
    input logic [    `RNV_FTL_BEAT_W-1:0]   hbr_req_beat,
    input logic                             hbr_rsp_valid,
    input logic [    `RNV_FTL_DATA_W-1:0]   hbr_rsp_data
);

    // Shadow of every beat written, and the reads owed
    logic [`RNV_FTL_DATA_W-1:0] shadow [bit [11:0]];
    logic [`RNV_FTL_DATA_W-1:0] fbr_want [$];
    logic [`RNV_FTL_DATA_W-1:0] hbr_want [$];
    logic [`RNV_FTL_DATA_W-1:0] mbuf_want [$];
    bit fbr_known [$];
    bit hbr_known [$];
    bit mbuf_known [$];

    wire fbw_take = fbw_valid && fbw_ready;
    wire hbw_take = hbw_valid && hbw_ready;
    wire mbuf_take = mbuf_req_valid && mbuf_req_ready;
    wire fbr_take = fbr_req_valid && fbr_req_ready;
    wire hbr_take = hbr_req_valid && hbr_req_ready;

    function automatic bit [11:0] key(input logic [`RNV_FTL_SLOT_W-1:0] slot, input logic [`RNV_FTL_BEAT_W-1:0] beat);
        return {slot, beat};
    endfunction

    // Follow writes and reads in transfer order
    always_ff @(posedge clk) begin
        if (rst) begin
            fbr_want.delete();
            hbr_want.delete();
            mbuf_want.delete();
            fbr_known.delete();
            hbr_known.delete();
            mbuf_known.delete();
        end else begin
            if (fbr_rsp_valid && fbr_want.size() > 0) begin
                if (fbr_known[0]) begin
                    a_fbr_data : assert (fbr_rsp_data === fbr_want[0]);
                end
                void'(fbr_want.pop_front());
                void'(fbr_known.pop_front());
            end
            if (hbr_rsp_valid && hbr_want.size() > 0) begin
                if (hbr_known[0]) begin
                    a_hbr_data : assert (hbr_rsp_data === hbr_want[0]);
                end
                void'(hbr_want.pop_front());
                void'(hbr_known.pop_front());
            end
            if (mbuf_rsp_valid && mbuf_want.size() > 0) begin
                if (mbuf_known[0]) begin
                    a_mbuf_data : assert (mbuf_rsp_data === mbuf_want[0]);
                end
                void'(mbuf_want.pop_front());
                void'(mbuf_known.pop_front());
            end
            if (fbw_take) begin
                shadow[key(fbw_slot, fbw_beat)] = fbw_data;
            end
            if (hbw_take) begin
                shadow[key(hbw_slot, hbw_beat)] = hbw_data;
            end
            if (mbuf_take && mbuf_req_write) begin
                shadow[key(mbuf_req_slot, mbuf_req_beat)] = mbuf_req_data;
            end
            if (fbr_take) begin
                fbr_known.push_back(shadow.exists(key(fbr_req_slot, fbr_req_beat)));
                fbr_want.push_back(shadow.exists(key(fbr_req_slot, fbr_req_beat)) ?
                                   shadow[key(fbr_req_slot, fbr_req_beat)] : '0);
            end
            if (hbr_take) begin
                hbr_known.push_back(shadow.exists(key(hbr_req_slot, hbr_req_beat)));
                hbr_want.push_back(shadow.exists(key(hbr_req_slot, hbr_req_beat)) ?
                                   shadow[key(hbr_req_slot, hbr_req_beat)] : '0);
            end
            if (mbuf_take && !mbuf_req_write) begin
                mbuf_known.push_back(shadow.exists(key(mbuf_req_slot, mbuf_req_beat)));
                mbuf_want.push_back(shadow.exists(key(mbuf_req_slot, mbuf_req_beat)) ?
                                    shadow[key(mbuf_req_slot, mbuf_req_beat)] : '0);
            end
        end
    end

    // Nothing moves in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !gsl_req_ready && !msl_req_ready && !rsl_req_ready && !fbw_ready &&
                                           !fbr_req_ready && !mbuf_req_ready && !hbw_ready && !hbr_req_ready &&
                                           !gsl_rsp_valid && !msl_rsp_valid && !rsl_rsp_valid && !credit_avail &&
                                           !hsl_valid && !fbr_rsp_valid && !hbr_rsp_valid && !mbuf_rsp_valid);

    // Reads answer exactly two cycles after their transfer
    a_fbr_latency :
    assert property (@(posedge clk) disable iff (rst) fbr_take |-> ##2 fbr_rsp_valid);

    a_hbr_latency :
    assert property (@(posedge clk) disable iff (rst) hbr_take |-> ##2 hbr_rsp_valid);

    a_mbuf_latency :
    assert property (@(posedge clk) disable iff (rst) mbuf_take && !mbuf_req_write |-> ##2 mbuf_rsp_valid);

    a_fbr_only :
    assert property (@(posedge clk) disable iff (rst) fbr_rsp_valid |-> $past(fbr_take, 2));

    a_hbr_only :
    assert property (@(posedge clk) disable iff (rst) hbr_rsp_valid |-> $past(hbr_take, 2));

    a_mbuf_only :
    assert property (@(posedge clk) disable iff (rst) mbuf_rsp_valid |-> $past(mbuf_take && !mbuf_req_write, 2));

    // Two ports on one bank never pass in the same cycle
    a_bank_fbw_hbw :
    assert property (@(posedge clk) disable iff (rst)
        !(fbw_take && hbw_take && fbw_slot[3:0] == hbw_slot[3:0]));

    a_bank_fbr_hbr :
    assert property (@(posedge clk) disable iff (rst)
        !(fbr_take && hbr_take && fbr_req_slot[3:0] == hbr_req_slot[3:0]));

    a_bank_hbw_hbr :
    assert property (@(posedge clk) disable iff (rst)
        !(hbw_take && hbr_take && hbw_slot[3:0] == hbr_req_slot[3:0]));

    a_bank_mbuf_fbw :
    assert property (@(posedge clk) disable iff (rst)
        !(mbuf_take && fbw_take && mbuf_req_slot[3:0] == fbw_slot[3:0]));

    // A port waits only while another port uses its bank
    a_fbr_waits_for_bank :
    assert property (@(posedge clk) disable iff (rst)
        fbr_req_valid && !fbr_req_ready |->
            (fbw_take && fbw_slot[3:0] == fbr_req_slot[3:0]) || (hbw_take && hbw_slot[3:0] == fbr_req_slot[3:0]) ||
            (hbr_take && hbr_req_slot[3:0] == fbr_req_slot[3:0]) ||
            (mbuf_take && mbuf_req_slot[3:0] == fbr_req_slot[3:0]));

    a_hbr_waits_for_bank :
    assert property (@(posedge clk) disable iff (rst)
        hbr_req_valid && !hbr_req_ready |->
            (fbw_take && fbw_slot[3:0] == hbr_req_slot[3:0]) || (hbw_take && hbw_slot[3:0] == hbr_req_slot[3:0]) ||
            (fbr_take && fbr_req_slot[3:0] == hbr_req_slot[3:0]) ||
            (mbuf_take && mbuf_req_slot[3:0] == hbr_req_slot[3:0]));

endmodule

module rnv_ftl_buf_slots_checker (
    input logic                             clk,
    input logic                             rst,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    busy_reg,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    released_reg,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    release_bits,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    take_bits,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    pin_bits,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    unpin_bits,
    input logic [`RNV_FTL_NUM_SLOTS-1:0]    free_bits,
    input logic [`RNV_FTL_SLOT_W:0]         count_hwrite,
    input logic [`RNV_FTL_SLOT_W:0]         count_hread,
    input logic [`RNV_FTL_SLOT_W:0]         count_gc,
    input logic [`RNV_FTL_SLOT_W:0]         count_raw,
    input logic [`RNV_FTL_SLOT_W:0]         reserved_reg,
    input logic                             armed_reg,
    input logic                             offer_valid_reg,
    input logic [`RNV_FTL_SLOT_W-1:0]       offer_slot_reg,
    input logic                             credit_drop,
    input logic                             hsl_take
);

    int busy_count;

    always_comb begin
        busy_count = 0;
        for (int s = 0; s < `RNV_FTL_NUM_SLOTS; s++) begin
            busy_count += int'(busy_reg[s]);
        end
    end

    // A slot is allocated only when free, released and freed only while allocated
    a_take_free :
    assert property (@(posedge clk) disable iff (rst) (take_bits & busy_reg) == '0);

    a_release_busy :
    assert property (@(posedge clk) disable iff (rst) (release_bits & ~busy_reg) == '0);

    a_release_once :
    assert property (@(posedge clk) disable iff (rst) (release_bits & released_reg) == '0);

    a_free_released :
    assert property (@(posedge clk) disable iff (rst) (free_bits & ~(busy_reg & released_reg)) == '0);

    a_pin_busy :
    assert property (@(posedge clk) disable iff (rst) ((pin_bits | unpin_bits) & ~busy_reg) == '0);

    // Class counts cover every allocated slot and never pass the pool
    a_counts :
    assert property (@(posedge clk) disable iff (rst)
        int'(count_hwrite) - int'(reserved_reg) - int'(armed_reg) + int'(count_hread) + int'(count_gc) +
        int'(count_raw) == busy_count);

    a_room :
    assert property (@(posedge clk) disable iff (rst)
        int'(count_hwrite) + int'(count_hread) + int'(count_gc) + int'(count_raw) <= `RNV_FTL_NUM_SLOTS);

    // Reservations ahead of their packets stay within 8
    a_reserved_limit :
    assert property (@(posedge clk) disable iff (rst) int'(reserved_reg) + int'(armed_reg) <= 8);

    // A returned reservation is always held, bare or as the offered slot
    a_drop_held :
    assert property (@(posedge clk) disable iff (rst) credit_drop |-> reserved_reg != 0 || offer_valid_reg);

    a_offer_busy :
    assert property (@(posedge clk) disable iff (rst) offer_valid_reg |-> busy_reg[offer_slot_reg]);

    a_take_offer :
    assert property (@(posedge clk) disable iff (rst) hsl_take |-> offer_valid_reg);

endmodule

bind rnv_ftl_buf rnv_ftl_buf_checker u_checker (.*);
bind rnv_ftl_buf_slots rnv_ftl_buf_slots_checker u_checker (.*);
