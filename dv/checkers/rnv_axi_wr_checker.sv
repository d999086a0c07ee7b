// AXI write channel checker
`include "rnv_defs.vh"

module rnv_axi_wr_checker (
    input logic                      clk,
    input logic                      rst,
    input logic                      ctl_stop,
    input logic                      bus_master_enable,
    input logic                      m2h_aw_valid,
    input logic                      m2h_aw_ready,
    input logic [   `RNV_ADDR_W-1:0] m2h_aw_addr,
    input logic [`RNV_AXI_LEN_W-1:0] m2h_aw_len,
    input logic                      m2h_w_ready,
    input logic                      cq_aw_valid,
    input logic                      cq_aw_ready,
    input logic [   `RNV_ADDR_W-1:0] cq_aw_addr,
    input logic                      cq_w_ready,
    input logic                      msg_aw_valid,
    input logic                      msg_aw_ready,
    input logic [   `RNV_ADDR_W-1:0] msg_aw_addr,
    input logic                      msg_w_ready,
    input logic [ `RNV_AXI_ID_W-1:0] m_axi_awid,
    input logic [   `RNV_ADDR_W-1:0] m_axi_awaddr,
    input logic [`RNV_AXI_LEN_W-1:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [   `RNV_DATA_W-1:0] m_axi_wdata,
    input logic [   `RNV_STRB_W-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [ `RNV_AXI_ID_W-1:0] m_axi_bid,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [ `RNV_WR_CNT_W-1:0] wr_issue_count,
    input logic [ `RNV_WR_CNT_W-1:0] wr_ack_count,
    input logic                      wr_err_valid,
    input logic                      wr_fatal_valid,
    input logic                      wr_idle,
    input logic                      aw_load,
    input logic [`RNV_AXI_LEN_W-1:0] aw_len_pick,
    input logic [               4:0] order_count,
    input logic [               4:0] pending_count
);

    logic [`RNV_AXI_LEN_W-1:0] burst_lengths[$];
    logic [`RNV_AXI_LEN_W-1:0] beat_index;
    logic                      expect_last;
    logic                      burst_known;

    // Compare with the oldest open burst
    always_comb begin
        burst_known = burst_lengths.size() != 0;
        expect_last = burst_known && beat_index == burst_lengths[0];
    end

    // Follow burst lengths in acceptance order
    always_ff @(posedge clk) begin
        if (rst) begin
            burst_lengths.delete();
            beat_index <= '0;
        end else begin
            if (m_axi_wvalid && m_axi_wready) begin
                beat_index <= m_axi_wlast ? '0 : beat_index + 1'b1;
                if (m_axi_wlast && burst_known) begin
                    void'(burst_lengths.pop_front());
                end
            end
            if (aw_load) begin
                burst_lengths.push_back(aw_len_pick);
            end
        end
    end

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m2h_aw_ready && !cq_aw_ready &&
        !msg_aw_ready && !m2h_w_ready && !cq_w_ready && !msg_w_ready && !wr_err_valid &&
        !wr_fatal_valid);

    // Bus handshakes hold until taken
    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_awvalid && !m_axi_awready |=>
        m_axi_awvalid && $stable(
        m_axi_awaddr
    ) && $stable(
        m_axi_awlen
    ));

    a_w_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_wvalid && !m_axi_wready |=>
        m_axi_wvalid && $stable(
        m_axi_wdata
    ) && $stable(
        m_axi_wstrb
    ) && $stable(
        m_axi_wlast
    ));

    a_aw_fields :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_awvalid |-> m_axi_awid == `RNV_WID && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01);

    a_bid_zero :
    assert property (@(posedge clk) disable iff (rst) m_axi_bvalid |-> m_axi_bid == `RNV_WID);

    // Bursts stay inside one 4 KiB page
    a_aw_page :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_awvalid |->
        {1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen} + 9'd1 <= 9'd128);

    // Beats close each burst at its length
    a_w_last :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_wvalid |-> burst_known && m_axi_wlast == expect_last);

    // Sources: one at a time, never while held
    a_aw_grant :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {m2h_aw_ready, cq_aw_ready, msg_aw_ready}
    ));

    a_aw_hold :
    assert property (@(posedge clk) disable iff (rst)
        (m2h_aw_ready || cq_aw_ready || msg_aw_ready) |-> !ctl_stop && bus_master_enable);

    a_w_grant :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {m2h_w_ready, cq_w_ready, msg_w_ready}
    ));

    a_aw_m2h :
    assert property (@(posedge clk) disable iff (rst)
        m2h_aw_valid && m2h_aw_ready |=>
        m_axi_awvalid && m_axi_awaddr == $past(
        m2h_aw_addr
    ) && m_axi_awlen == $past(
        m2h_aw_len
    ));

    a_aw_cq :
    assert property (@(posedge clk) disable iff (rst)
        cq_aw_valid && cq_aw_ready |=>
        m_axi_awvalid && m_axi_awaddr == $past(
        cq_aw_addr
    ) && m_axi_awlen == 8'd0);

    a_aw_msg :
    assert property (@(posedge clk) disable iff (rst)
        msg_aw_valid && msg_aw_ready |=>
        m_axi_awvalid && m_axi_awaddr == $past(
        msg_aw_addr
    ) && m_axi_awlen == 8'd0);

    // Outstanding writes stay within the FIFOs
    a_fifo_room :
    assert property (@(posedge clk) disable iff (rst)
        aw_load |-> order_count < 5'd16 && pending_count < 5'd16);

    a_b_expected :
    assert property (@(posedge clk) disable iff (rst) m_axi_bvalid |-> pending_count != 5'd0);

    a_count_gap :
    assert property (@(posedge clk) disable iff (rst)
        (wr_issue_count - wr_ack_count) <= 8'd16 &&
        (wr_issue_count - wr_ack_count) == {3'd0, pending_count});

    // Errors arrive with their acknowledgement
    a_err_with_ack :
    assert property (@(posedge clk) disable iff (rst)
        (wr_err_valid || wr_fatal_valid) |->
        wr_ack_count == $past(
        wr_ack_count
    ) + 8'd1 && !(wr_err_valid && wr_fatal_valid));

    a_idle :
    assert property (@(posedge clk) disable iff (rst)
        wr_idle |-> pending_count == 5'd0 && order_count == 5'd0 && !m_axi_awvalid);

endmodule

bind rnv_axi_wr rnv_axi_wr_checker u_checker (.*);
