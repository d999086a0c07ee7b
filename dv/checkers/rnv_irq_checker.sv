// Interrupt unit checker
`include "rnv_defs.vh"

module rnv_irq_checker (
    input wire                       clk,
    input wire                       rst,
    input wire                       ctl_clear,
    input wire                       msix_enable,
    input wire                       msix_function_mask,
    input wire                       irq_evt_valid,
    input wire [     `RNV_VEC_W-1:0] irq_evt_vector,
    input wire                       msix_req_valid,
    input wire                       msix_req_ready,
    input wire                       msix_req_write,
    input wire [`RNV_MSIX_IDX_W-1:0] msix_req_index,
    input wire [               31:0] msix_req_wdata,
    input wire [                3:0] msix_req_wstrb,
    input wire                       msix_rsp_valid,
    input wire                       msg_aw_valid,
    input wire                       msg_aw_ready,
    input wire [    `RNV_ADDR_W-1:0] msg_aw_addr,
    input wire                       msg_w_valid,
    input wire                       msg_w_ready,
    input wire [    `RNV_DATA_W-1:0] msg_w_data,
    input wire [    `RNV_STRB_W-1:0] msg_w_strb,
    input wire [   `RNV_NUM_VEC-1:0] pending_reg,
    input wire [   `RNV_NUM_VEC-1:0] mask_reg,
    input wire [     `RNV_VEC_W-1:0] msg_vector_reg,
    input wire [ `RNV_NUM_VEC*8-9:0] count_reg,
    input wire [ `RNV_NUM_VEC*8-9:0] age_reg,
    input wire                       msg_port,
    input wire                       host_port
);

    localparam RSP_BOUND = 12;

    // Vector named by the engine may be sent now
    wire send_allowed = pending_reg[msg_vector_reg] && !mask_reg[msg_vector_reg] &&
                        msix_enable && !msix_function_mask;

    // Track the one outstanding window access
    reg req_open;
    reg [4:0] req_age;

    always @(posedge clk) begin
        if (rst) begin
            req_open <= 1'b0;
            req_age  <= '0;
        end else begin
            if (msix_req_valid && msix_req_ready) begin
                req_open <= 1'b1;
                req_age  <= '0;
            end else if (msix_rsp_valid) begin
                req_open <= 1'b0;
            end else if (req_open) begin
                req_age <= req_age + 1'b1;
            end
        end
    end

    // Window handshake and one access outstanding
    a_req_stable :
    assert property (@(posedge clk) disable iff (rst)
        msix_req_valid && !msix_req_ready && !ctl_clear |=> msix_req_valid &&
        $stable(
        {msix_req_write, msix_req_index, msix_req_wdata, msix_req_wstrb}
    ));
    a_req_one :
    assert property (@(posedge clk) disable iff (rst)
        req_open && !msix_rsp_valid |-> !msix_req_ready);
    a_rsp_expected :
    assert property (@(posedge clk) disable iff (rst) msix_rsp_valid |-> req_open);
    a_rsp_bound :
    assert property (@(posedge clk) disable iff (rst) req_open |-> req_age < RSP_BOUND);

    // Message handshakes
    a_aw_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        msg_aw_valid && !msg_aw_ready && !ctl_clear |=> msg_aw_valid && $stable(
        msg_aw_addr
    ));
    a_w_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        msg_w_valid && !msg_w_ready && !ctl_clear |=> msg_w_valid && $stable(
        {msg_w_data, msg_w_strb}
    ));

    // Message only for a pending, unmasked vector with MSI-X on
    a_msg_allowed :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) $rose(
        msg_aw_valid
    ) |-> msg_vector_reg < `RNV_NUM_VEC && $past(
        send_allowed
    ));
    a_msg_pending :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        msg_aw_valid |-> pending_reg[msg_vector_reg]);
    a_msg_clears :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        msg_aw_valid && msg_aw_ready |=> !pending_reg[$past(
        msg_vector_reg
    )]);
    a_msg_lane :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        msg_w_valid |-> msg_w_strb == (32'hF << (msg_aw_addr[4:2] * 4)) &&
                        (msg_w_data & ~({224'h0, 32'hFFFF_FFFF} << (msg_aw_addr[4:2] * 32))) == '0 &&
                        msg_aw_addr[1:0] == 2'b00);

    // Events name a real vector
    a_evt_vector :
    assert property (@(posedge clk) disable iff (rst)
        irq_evt_valid |-> irq_evt_vector < `RNV_NUM_VEC);

    // Age runs only with a completion counted
    genvar v;
    generate
        for (v = 0; v < `RNV_NUM_VEC - 1; v = v + 1) begin : g_vec
            a_age_needs_count :
            assert property (@(posedge clk) disable iff (rst)
                age_reg[v*8 +: 8] != 8'd0 |-> count_reg[v*8 +: 8] != 8'd0);
        end
    endgenerate

    // Table port has one user a cycle
    a_port_single :
    assert property (@(posedge clk) disable iff (rst) !(msg_port && host_port));

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !msix_req_ready && !msix_rsp_valid && !msg_aw_valid && !msg_w_valid);

endmodule

bind rnv_irq rnv_irq_checker u_checker (.*);
