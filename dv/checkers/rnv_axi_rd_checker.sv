// AXI read channel checker
`include "rnv_defs.vh"

module rnv_axi_rd_checker (
    input logic                      clk,
    input logic                      rst,
    input logic                      ctl_stop,
    input logic                      bus_master_enable,
    input logic                      fetch_ar_valid,
    input logic                      fetch_ar_ready,
    input logic                      fetch_r_valid,
    input logic                      fetch_r_ready,
    input logic                      list_ar_valid,
    input logic                      list_ar_ready,
    input logic                      list_r_valid,
    input logic                      list_r_ready,
    input logic                      data_ar_valid,
    input logic                      data_ar_ready,
    input logic                      data_r_valid,
    input logic                      data_r_ready,
    input logic [ `RNV_AXI_ID_W-1:0] m_axi_arid,
    input logic [   `RNV_ADDR_W-1:0] m_axi_araddr,
    input logic [`RNV_AXI_LEN_W-1:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [ `RNV_AXI_ID_W-1:0] m_axi_rid,
    input logic                      m_axi_rlast,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic                      rd_idle,
    input logic [               5:0] reads_open_reg
);

    logic [5:0] open_per_id[3];
    logic       ar_take;
    logic       r_end;

    assign ar_take = m_axi_arvalid && m_axi_arready;
    assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;

    // Count reads per ID
    always_ff @(posedge clk) begin
        if (rst) begin
            for (int i = 0; i < 3; i++) begin
                open_per_id[i] <= 6'd0;
            end
        end else begin
            for (int i = 0; i < 3; i++) begin
                open_per_id[i] <= open_per_id[i] + 6'(ar_take && m_axi_arid == i) -
                                  6'(r_end && m_axi_rid == i);
            end
        end
    end

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !m_axi_arvalid && !m_axi_rready && !fetch_ar_ready && !list_ar_ready && !data_ar_ready &&
        !fetch_r_valid && !list_r_valid && !data_r_valid);

    // Address handshake holds until taken
    a_ar_stable :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_arvalid && !m_axi_arready |=>
        m_axi_arvalid && $stable(
        m_axi_arid
    ) && $stable(
        m_axi_araddr
    ) && $stable(
        m_axi_arlen
    ));

    a_ar_fields :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arid != 2'd3);

    // Bursts stay inside one 4 KiB page
    a_ar_page :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_arvalid |->
        {1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen} + 9'd1 <= 9'd128);

    // One client at a time, never while held
    a_client_grant :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {fetch_ar_ready, list_ar_ready, data_ar_ready}
    ));

    a_client_hold :
    assert property (@(posedge clk) disable iff (rst)
        (fetch_ar_ready || list_ar_ready || data_ar_ready) |->
        !ctl_stop && bus_master_enable && !m_axi_arvalid);

    a_client_ready_valid :
    assert property (@(posedge clk) disable iff (rst)
        (!fetch_ar_ready || fetch_ar_valid) && (!list_ar_ready || list_ar_valid) &&
        (!data_ar_ready || data_ar_valid));

    // The granted client's address goes out next
    a_ar_id_follows :
    assert property (@(posedge clk) disable iff (rst)
        fetch_ar_valid && fetch_ar_ready |=> m_axi_arvalid && m_axi_arid == `RNV_RID_FETCH);

    a_ar_id_follows_list :
    assert property (@(posedge clk) disable iff (rst)
        list_ar_valid && list_ar_ready |=> m_axi_arvalid && m_axi_arid == `RNV_RID_LIST);

    a_ar_id_follows_data :
    assert property (@(posedge clk) disable iff (rst)
        data_ar_valid && data_ar_ready |=> m_axi_arvalid && m_axi_arid == `RNV_RID_DATA);

    // Beats only for outstanding reads of a known ID
    a_r_known_id :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_rvalid |-> m_axi_rid != 2'd3 && open_per_id[m_axi_rid] != 6'd0);

    a_r_ready_routed :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_rvalid && m_axi_rid != 2'd3 |->
        m_axi_rready == (m_axi_rid == 2'd0 ? fetch_r_ready :
                         m_axi_rid == 2'd1 ? list_r_ready : data_r_ready));

    a_r_valid_routed :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {fetch_r_valid, list_r_valid, data_r_valid}
    ) && ((fetch_r_valid || list_r_valid || data_r_valid) == m_axi_rvalid));

    // Idle means nothing outstanding
    a_open_count :
    assert property (@(posedge clk) disable iff (rst)
        reads_open_reg == open_per_id[0] + open_per_id[1] + open_per_id[2] &&
        reads_open_reg < 6'd48);

    a_idle :
    assert property (@(posedge clk) disable iff (rst)
        rd_idle == (reads_open_reg == 6'd0 && !m_axi_arvalid));

endmodule

bind rnv_axi_rd rnv_axi_rd_checker u_checker (.*);
