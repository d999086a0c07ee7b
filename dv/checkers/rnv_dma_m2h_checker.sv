// Media-to-host data mover checker
`include "rnv_defs.vh"

module rnv_dma_m2h_checker (
    input logic                       clk,
    input logic                       rst,
    input logic                       ctl_clear,
    input logic                       ctl_stop,
    input logic                       s_axis_m2h_tvalid,
    input logic                       s_axis_m2h_tready,
    input logic [   `RNV_DATA_W-1:0]  s_axis_m2h_tdata,
    input logic [    `RNV_TAG_W-1:0]  s_axis_m2h_tid,
    input logic [  `RNV_CHUNK_W-1:0]  s_axis_m2h_tuser,
    input logic                       s_axis_m2h_tlast,
    input logic                       s_media_done_valid,
    input logic                       s_media_done_ready,
    input logic [    `RNV_TAG_W-1:0]  s_media_done_tag,
    input logic                       m2h_res_req_valid,
    input logic                       m2h_res_req_ready,
    input logic [    `RNV_TAG_W-1:0]  m2h_res_req_tag,
    input logic [  `RNV_CHUNK_W-1:0]  m2h_res_req_chunk,
    input logic                       m2h_res_rsp_valid,
    input logic                       m2h_res_rsp_err,
    input logic [   `RNV_ADDR_W-1:0]  m2h_res_rsp_addr0,
    input logic [`RNV_SEG_LEN_W-1:0]  m2h_res_rsp_len0,
    input logic [   `RNV_ADDR_W-1:0]  m2h_res_rsp_addr1,
    input logic [`RNV_SEG_LEN_W-1:0]  m2h_res_rsp_len1,
    input logic                       m2h_aw_valid,
    input logic                       m2h_aw_ready,
    input logic [   `RNV_ADDR_W-1:0]  m2h_aw_addr,
    input logic [`RNV_AXI_LEN_W-1:0]  m2h_aw_len,
    input logic [    `RNV_TAG_W-1:0]  m2h_aw_tag,
    input logic                       m2h_w_valid,
    input logic                       m2h_w_ready,
    input logic [   `RNV_DATA_W-1:0]  m2h_w_data,
    input logic [   `RNV_STRB_W-1:0]  m2h_w_strb,
    input logic                       m2h_w_last,
    input logic [ `RNV_NUM_TAGS-1:0]  h2m_open,
    input logic                       media_acc_valid,
    input logic [    `RNV_TAG_W-1:0]  media_acc_tag,
    input logic                       m2h_held_valid,
    input logic [    `RNV_TAG_W-1:0]  m2h_held_tag,
    input logic                       done_valid,
    input logic                       done_ready,
    input logic [    `RNV_TAG_W-1:0]  done_tag,
    input logic [ `RNV_STATUS_W-1:0]  done_status,
    input logic [ `RNV_WR_CNT_W-1:0]  done_fence,
    input logic                       ftl_err_valid,
    input logic [    `RNV_TAG_W-1:0]  ftl_err_tag,
    input logic                       ftl_evt_valid,
    input logic [    `RNV_TAG_W-1:0]  ftl_evt_tag,
    input logic                       m2h_idle,
    input logic [ `RNV_NUM_TAGS-1:0]  at_ftl_reg,
    input logic                       in_idle,
    input logic                       head_valid,
    input logic                       done_stray_reg
);

    logic [`RNV_ADDR_W-1:0]    seg_lo      [2];
    logic [`RNV_ADDR_W-1:0]    seg_hi      [2];
    logic                      aw_second;
    logic                      req_out;
    logic [`RNV_ADDR_W-1:0]    burst_addr  [$];
    logic [`RNV_AXI_LEN_W-1:0] burst_len   [$];
    logic [`RNV_ADDR_W-1:0]    burst_lo    [$];
    logic [`RNV_ADDR_W-1:0]    burst_hi    [$];
    logic [`RNV_AXI_LEN_W-1:0] beat_index;
    logic                      burst_known;
    logic [`RNV_STRB_W-1:0]    lanes_inside;
    logic                      aw_take;
    logic                      w_take;

    assign aw_take     = m2h_aw_valid && m2h_aw_ready;
    assign w_take      = m2h_w_valid && m2h_w_ready;
    assign burst_known = burst_len.size() != 0;

    // Lanes of the current beat that fall inside its segment
    always_comb begin
        logic [`RNV_ADDR_W-1:0] byte_addr;
        lanes_inside = '0;
        byte_addr = '0;
        if (burst_known) begin
            for (int lane = 0; lane < `RNV_STRB_W; lane++) begin
                byte_addr = burst_addr[0] + 64'({beat_index, 5'd0}) + 64'(unsigned'(lane));
                lanes_inside[lane] = byte_addr >= burst_lo[0] && byte_addr < burst_hi[0];
            end
        end
    end

    // Follow resolutions, addresses and beats
    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            req_out    <= 1'b0;
            aw_second  <= 1'b0;
            beat_index <= '0;
            burst_addr.delete();
            burst_len.delete();
            burst_lo.delete();
            burst_hi.delete();
        end else begin
            if (m2h_res_req_valid && m2h_res_req_ready) begin
                req_out <= 1'b1;
            end else if (m2h_res_rsp_valid) begin
                req_out <= 1'b0;
            end
            if (m2h_res_rsp_valid && !m2h_res_rsp_err) begin
                seg_lo[0] <= m2h_res_rsp_addr0;
                seg_hi[0] <= m2h_res_rsp_addr0 + 64'(m2h_res_rsp_len0);
                seg_lo[1] <= m2h_res_rsp_addr1;
                seg_hi[1] <= m2h_res_rsp_addr1 + 64'(m2h_res_rsp_len1);
                aw_second <= 1'b0;
            end
            if (w_take) begin
                beat_index <= m2h_w_last ? '0 : beat_index + 1'b1;
                if (m2h_w_last && burst_known) begin
                    void'(burst_addr.pop_front());
                    void'(burst_len.pop_front());
                    void'(burst_lo.pop_front());
                    void'(burst_hi.pop_front());
                end
            end
            if (aw_take) begin
                burst_addr.push_back(m2h_aw_addr);
                burst_len.push_back(m2h_aw_len);
                burst_lo.push_back(seg_lo[aw_second]);
                burst_hi.push_back(seg_hi[aw_second]);
                aw_second <= 1'b1;
            end
        end
    end

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(rst) |->
        !s_axis_m2h_tready && !s_media_done_ready && !m2h_res_req_valid && !m2h_aw_valid &&
        !m2h_w_valid && !done_valid && !ftl_err_valid && !ftl_evt_valid && !m2h_held_valid);

    // Handshakes hold until taken
    a_req_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_res_req_valid && !m2h_res_req_ready && !ctl_clear |=>
        m2h_res_req_valid && $stable(m2h_res_req_tag) && $stable(m2h_res_req_chunk));

    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_aw_valid && !m2h_aw_ready && !ctl_clear |=>
        ctl_stop || (m2h_aw_valid && $stable(m2h_aw_addr) && $stable(m2h_aw_len) &&
        $stable(m2h_aw_tag)));

    a_w_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_w_valid && !m2h_w_ready && !ctl_clear |=>
        m2h_w_valid && $stable(m2h_w_data) && $stable(m2h_w_strb) && $stable(m2h_w_last));

    a_done_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        done_valid && !done_ready && !ctl_clear |=>
        done_valid && $stable(done_tag) && $stable(done_status) && $stable(done_fence));

    // No new address during a controller reset
    a_aw_stop :
    assert property (@(posedge clk) disable iff (rst)
        ctl_stop |-> !m2h_aw_valid);

    // Bursts stay inside one page
    a_aw_page :
    assert property (@(posedge clk) disable iff (rst)
        m2h_aw_valid |-> m2h_aw_addr[4:0] == 5'd0 &&
        ({2'b00, m2h_aw_addr[11:5]} + {1'b0, m2h_aw_len} < 9'd128));

    // Beats follow their address and close it at its length
    a_w_after_aw :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_w_valid |-> burst_known);

    a_w_last :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_w_valid && burst_known |-> m2h_w_last == (beat_index == burst_len[0]));

    // Strobes only inside the segment
    a_w_strobe :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_w_valid && burst_known |-> (m2h_w_strb & ~lanes_inside) == '0);

    // Resolution responses answer a request
    a_rsp_asked :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_res_rsp_valid |-> req_out);

    // Dones of open Writes wait
    a_done_taken_closed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        s_media_done_valid && s_media_done_ready && !ctl_stop |-> !h2m_open[s_media_done_tag]);

    a_done_closed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        done_valid |-> !h2m_open[done_tag]);

    // The media stream keeps its handshake
    a_in_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        s_axis_m2h_tvalid && !s_axis_m2h_tready |=>
        s_axis_m2h_tvalid && $stable(s_axis_m2h_tdata) && $stable(s_axis_m2h_tid) &&
        $stable(s_axis_m2h_tuser) && $stable(s_axis_m2h_tlast));

    // No write of a tag after its done left, until a new packet of that tag starts
    reg [`RNV_NUM_TAGS-1:0] done_left;
    reg                     port_in_packet;
    wire                    port_take = s_axis_m2h_tvalid && s_axis_m2h_tready;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            done_left      <= {`RNV_NUM_TAGS{1'b0}};
            port_in_packet <= 1'b0;
        end else begin
            if (port_take) begin
                port_in_packet <= !s_axis_m2h_tlast;
            end
            if (port_take && !port_in_packet) begin
                done_left[s_axis_m2h_tid] <= 1'b0;
            end
            if (done_valid && done_ready) begin
                done_left[done_tag] <= 1'b1;
            end
        end
    end

    a_no_write_after_done :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_aw_valid && m2h_aw_ready |-> !done_left[m2h_aw_tag]);

    // Tags at the FTL, the packet open at the port, and the drop decision of each packet
    logic [`RNV_NUM_TAGS-1:0] ftl_model;
    logic [   `RNV_TAG_W-1:0] port_tag;
    logic                     drop_queue [$];
    logic                     cur_drop;
    logic                     cur_known;
    int                       cur_errs;
    int                       forward_owed [`RNV_NUM_TAGS];
    logic                     done_take;
    logic                     first_beat;
    logic                     same_cycle;
    logic                     drop_known;

    assign drop_known = drop_queue.size() != 0;
    assign done_take  = s_media_done_valid && s_media_done_ready;
    assign first_beat = port_take && !port_in_packet;
    assign same_cycle = done_take && s_media_done_tag == s_axis_m2h_tid;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            ftl_model <= '0;
            cur_known <= 1'b0;
            cur_drop  <= 1'b0;
            cur_errs  <= 0;
            drop_queue.delete();
        end else begin
            // A command accepted in the cycle of a done of its tag stays at the FTL
            if (done_take) begin
                ftl_model[s_media_done_tag] <= 1'b0;
            end
            if (media_acc_valid) begin
                ftl_model[media_acc_tag] <= 1'b1;
            end
            if (first_beat) begin
                port_tag <= s_axis_m2h_tid;
                drop_queue.push_back(!ftl_model[s_axis_m2h_tid] || same_cycle);
            end
            if (in_idle && head_valid) begin
                cur_known <= drop_known;
                if (drop_known) begin
                    cur_drop <= drop_queue.pop_front();
                end
                cur_errs <= 0;
            end else if (ftl_err_valid) begin
                cur_errs <= cur_errs + 1;
            end
        end
    end

    always @(posedge clk) begin
        for (int t = 0; t < `RNV_NUM_TAGS; t++) begin
            if (rst || ctl_clear) begin
                forward_owed[t] <= 0;
            end else begin
                forward_owed[t] <= forward_owed[t] +
                    int'(done_take && !ctl_stop && ftl_model[t] && int'(s_media_done_tag) == t) -
                    int'(done_valid && done_ready && int'(done_tag) == t);
            end
        end
    end

    // Expect the done held for an open Write to show from the next cycle
    logic                  held_expect;
    logic [`RNV_TAG_W-1:0] held_expect_tag;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            held_expect <= 1'b0;
        end else begin
            held_expect     <= s_media_done_valid && !done_take && !ctl_stop &&
                               h2m_open[s_media_done_tag];
            held_expect_tag <= s_media_done_tag;
        end
    end

    a_at_ftl_model :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        at_ftl_reg == ftl_model);

    // Every first beat reaches the packet state machine in order
    a_drop_known :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        in_idle && head_valid |-> drop_known);

    // No address, and so no data, for a packet dropped at the port
    a_no_aw_dropped :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_aw_valid |-> cur_known && !cur_drop);

    a_no_request_dropped :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_res_req_valid |-> cur_known && !cur_drop);

    // A done waits while a packet of its tag is open at the port
    a_done_packet_closed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        done_take |-> !(port_in_packet && port_tag == s_media_done_tag));

    // Only dones of tags at the FTL are passed on
    a_done_owed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        done_valid |-> forward_owed[done_tag] > 0);

    a_done_stray_logged :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        done_take && !ctl_stop && !ftl_model[s_media_done_tag] |=> done_stray_reg);

    // Faults: the error bit only for a packet at the FTL and once, each one logged, none
    // while stopped
    a_err_at_ftl :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        ftl_err_valid |-> cur_known && !cur_drop && cur_errs == 0);

    a_err_logged :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        ftl_err_valid |-> ftl_evt_valid && ftl_evt_tag == ftl_err_tag);

    a_quiet_stop :
    assert property (@(posedge clk) disable iff (rst)
        ctl_stop |-> !ftl_err_valid && !ftl_evt_valid);

    a_held_shown :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_held_valid == held_expect && (!held_expect || m2h_held_tag == held_expect_tag));

    // Idle only with every burst finished
    a_idle :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m2h_idle |-> !burst_known && !m2h_w_valid && !m2h_aw_valid);

endmodule

bind rnv_dma_m2h rnv_dma_m2h_checker u_checker (.*);
