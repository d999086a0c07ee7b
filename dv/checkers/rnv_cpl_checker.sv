// Completion engine checker
`include "rnv_defs.vh"

module rnv_cpl_checker (
    input wire                     clk,
    input wire                     rst,
    input wire                     ctl_clear,
    input wire                     creq_valid,
    input wire                     creq_ready,
    input wire [   `RNV_TAG_W-1:0] creq_tag,
    input wire [   `RNV_QID_W-1:0] creq_sqid,
    input wire [   `RNV_CID_W-1:0] creq_cid,
    input wire [`RNV_STATUS_W-1:0] creq_status,
    input wire [             31:0] creq_dw0,
    input wire                     creq_deferred,
    input wire                     creq_fw,
    input wire                     post_valid,
    input wire                     post_ready,
    input wire [   `RNV_QID_W-1:0] post_sqid,
    input wire                     post_deferred,
    input wire                     post_rsp_valid,
    input wire                     post_rsp_busy,
    input wire [  `RNV_ADDR_W-1:0] post_rsp_addr,
    input wire                     post_rsp_phase,
    input wire [   `RNV_VEC_W-1:0] post_rsp_vector,
    input wire                     post_rsp_ien,
    input wire                     cq_aw_valid,
    input wire                     cq_aw_ready,
    input wire [  `RNV_ADDR_W-1:0] cq_aw_addr,
    input wire                     cq_w_valid,
    input wire                     cq_w_ready,
    input wire [  `RNV_DATA_W-1:0] cq_w_data,
    input wire [  `RNV_STRB_W-1:0] cq_w_strb,
    input wire                     irq_evt_valid,
    input wire [   `RNV_VEC_W-1:0] irq_evt_vector,
    input wire                     tag_free_valid,
    input wire [   `RNV_TAG_W-1:0] tag_free_tag,
    input wire                     fwpost_rsp_valid,
    input wire                     fwpost_rsp_busy,
    input wire                     post_wait_reg,
    input wire [              1:0] entry_count
);

    localparam DEPTH = 4;
    localparam PTR_W = 2;

    // Shadow of every posted entry, in posting order
    reg  [`RNV_ADDR_W-1:0] exp_addr                                                 [0:DEPTH-1];
    reg                    exp_phase                                                [0:DEPTH-1];
    reg                    exp_ien                                                  [0:DEPTH-1];
    reg  [ `RNV_VEC_W-1:0] exp_vector                                               [0:DEPTH-1];
    reg  [ `RNV_TAG_W-1:0] exp_tag                                                  [0:DEPTH-1];
    reg  [        PTR_W:0] post_ptr;
    reg  [        PTR_W:0] aw_ptr;
    reg  [        PTR_W:0] w_ptr;
    reg  [        PTR_W:0] free_ptr;

    // Interrupt events owed, in AW order
    reg  [ `RNV_VEC_W-1:0] irq_vector                                               [0:DEPTH-1];
    reg  [        PTR_W:0] irq_push_ptr;
    reg  [        PTR_W:0] irq_pop_ptr;

    // Firmware results owed
    reg  [            2:0] fw_owed;

    wire                   rsp_take = post_rsp_valid && post_wait_reg;
    wire                   entry_add = rsp_take && !post_rsp_busy;
    wire                   aw_fire = cq_aw_valid && cq_aw_ready;
    wire                   w_fire = cq_w_valid && cq_w_ready;
    wire [        PTR_W:0] in_flight = post_ptr - free_ptr;
    wire [      PTR_W-1:0] aw_slot = aw_ptr[PTR_W-1:0];
    wire [      PTR_W-1:0] w_slot = w_ptr[PTR_W-1:0];
    wire [      PTR_W-1:0] free_slot = free_ptr[PTR_W-1:0];
    wire [      PTR_W-1:0] irq_slot = irq_pop_ptr[PTR_W-1:0];
    wire                   w_lane = exp_addr[w_slot][4];
    wire [          127:0] w_entry = w_lane ? cq_w_data[255:128] : cq_w_data[127:0];

    // Track the shadow queues
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            post_ptr     <= '0;
            aw_ptr       <= '0;
            w_ptr        <= '0;
            free_ptr     <= '0;
            irq_push_ptr <= '0;
            irq_pop_ptr  <= '0;
            fw_owed      <= '0;
        end else begin
            if (entry_add) begin
                exp_addr[post_ptr[PTR_W-1:0]]   <= post_rsp_addr;
                exp_phase[post_ptr[PTR_W-1:0]]  <= post_rsp_phase;
                exp_ien[post_ptr[PTR_W-1:0]]    <= post_rsp_ien;
                exp_vector[post_ptr[PTR_W-1:0]] <= post_rsp_vector;
                exp_tag[post_ptr[PTR_W-1:0]]    <= creq_tag;
                post_ptr <= post_ptr + 1'b1;
            end
            if (aw_fire) begin
                aw_ptr <= aw_ptr + 1'b1;
                if (exp_ien[aw_slot]) begin
                    irq_vector[irq_push_ptr[PTR_W-1:0]] <= exp_vector[aw_slot];
                    irq_push_ptr <= irq_push_ptr + 1'b1;
                end
            end
            if (w_fire) begin
                w_ptr <= w_ptr + 1'b1;
            end
            if (tag_free_valid) begin
                free_ptr <= free_ptr + 1'b1;
            end
            if (irq_evt_valid) begin
                irq_pop_ptr <= irq_pop_ptr + 1'b1;
            end
            fw_owed <= fw_owed + (rsp_take && creq_fw) - fwpost_rsp_valid;
        end
    end

    // Request side handshakes (assumptions on the tracker)
    a_creq_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        creq_valid && !creq_ready && !ctl_clear |=> creq_valid &&
        $stable(
        {creq_tag, creq_sqid, creq_cid, creq_status, creq_dw0, creq_deferred, creq_fw}
    ));
    a_deferred_from_fw :
    assert property (@(posedge clk) disable iff (rst) creq_valid && creq_deferred |-> creq_fw);

    // Post handshake and one post outstanding
    a_post_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        post_valid && !post_ready && !ctl_clear |=> post_valid && $stable(
        {post_sqid, post_deferred}
    ));
    a_post_one :
    assert property (@(posedge clk) disable iff (rst) post_valid |-> !post_wait_reg);
    a_post_sqid :
    assert property (@(posedge clk) disable iff (rst)
        post_valid |-> creq_valid && post_sqid == creq_sqid && post_deferred == creq_deferred);
    a_rsp_expected :
    assert property (@(posedge clk) disable iff (rst) post_rsp_valid |-> post_wait_reg);
    a_busy_deferred :
    assert property (@(posedge clk) disable iff (rst) rsp_take && post_rsp_busy |-> creq_deferred);
    a_slot_aligned :
    assert property (@(posedge clk) disable iff (rst) entry_add |-> post_rsp_addr[3:0] == 4'h0);
    a_creq_on_rsp :
    assert property (@(posedge clk) disable iff (rst) creq_ready == rsp_take);

    // Entry queue never overflows
    a_entry_room :
    assert property (@(posedge clk) disable iff (rst) rsp_take |-> entry_count < 2);
    a_entry_bound :
    assert property (@(posedge clk) disable iff (rst) entry_count <= 2 && in_flight <= 2);

    // Write channel handshakes
    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cq_aw_valid && !cq_aw_ready && !ctl_clear |=> cq_aw_valid && $stable(
        cq_aw_addr
    ));
    a_w_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cq_w_valid && !cq_w_ready && !ctl_clear |=> cq_w_valid && $stable(
        {cq_w_data, cq_w_strb}
    ));

    // Address and phase straight from the post response
    a_aw_addr :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cq_aw_valid |-> aw_ptr != post_ptr && cq_aw_addr == exp_addr[aw_slot]);
    a_w_phase :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cq_w_valid |-> w_ptr != post_ptr && w_entry[112] == exp_phase[w_slot]);
    a_w_strb :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cq_w_valid |-> cq_w_strb == (w_lane ? {16'hFFFF, 16'h0} : {16'h0, 16'hFFFF}) &&
                       (w_lane ? cq_w_data[127:0] : cq_w_data[255:128]) == 128'h0 &&
                       w_entry[63:32] == 32'h0);

    // Write follows the response within one cycle when nothing is queued
    a_aw_latency :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        entry_add && entry_count == 0 |=> cq_aw_valid || ctl_clear);

    // Interrupt event only after the AW, tag release only after the W beat
    a_irq_after_aw :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        irq_evt_valid |-> irq_pop_ptr != irq_push_ptr && irq_evt_vector == irq_vector[irq_slot]);
    a_free_after_w :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        tag_free_valid |-> free_ptr != w_ptr && free_ptr != aw_ptr && tag_free_tag == exp_tag[free_slot]);
    a_fw_owed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fwpost_rsp_valid |-> fw_owed != 0);

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !post_valid && !creq_ready && !cq_aw_valid && !cq_w_valid && !irq_evt_valid &&
        !tag_free_valid && !fwpost_rsp_valid);

endmodule

bind rnv_cpl rnv_cpl_checker u_checker (.*);
