// Registers and doorbells checker
`include "rnv_defs.vh"

module rnv_regs_checker (
    input wire clk,
    input wire rst,

    // Host MMIO (BAR0)
    input wire                       s_bar0_awvalid,
    input wire                       s_bar0_awready,
    input wire                       s_bar0_wvalid,
    input wire                       s_bar0_wready,
    input wire [                1:0] s_bar0_bresp,
    input wire                       s_bar0_bvalid,
    input wire                       s_bar0_bready,
    input wire                       s_bar0_arvalid,
    input wire                       s_bar0_arready,
    input wire [`RNV_REG_DATA_W-1:0] s_bar0_rdata,
    input wire [                1:0] s_bar0_rresp,
    input wire                       s_bar0_rvalid,
    input wire                       s_bar0_rready,

    // Firmware registers
    input wire                       s_fw_awvalid,
    input wire                       s_fw_awready,
    input wire                       s_fw_wvalid,
    input wire                       s_fw_wready,
    input wire [                1:0] s_fw_bresp,
    input wire                       s_fw_bvalid,
    input wire                       s_fw_bready,
    input wire                       s_fw_arvalid,
    input wire                       s_fw_arready,
    input wire [`RNV_REG_DATA_W-1:0] s_fw_rdata,
    input wire [                1:0] s_fw_rresp,
    input wire                       s_fw_rvalid,
    input wire                       s_fw_rready,

    // Queue operations
    input wire                   qop_valid,
    input wire                   qop_ready,
    input wire [ `RNV_QOP_W-1:0] qop_code,
    input wire [ `RNV_QID_W-1:0] qop_qid,
    input wire [           15:0] qop_value,
    input wire [`RNV_PAGE_W-1:0] qop_base,
    input wire [ `RNV_QID_W-1:0] qop_cqid,
    input wire [ `RNV_VEC_W-1:0] qop_vector,
    input wire                   qop_ien,
    input wire                   qop_rsp_valid,

    // Fetch control
    input wire fetch_en_admin,
    input wire fetch_en_io,

    // MSI-X window
    input wire                         msix_req_valid,
    input wire                         msix_req_ready,
    input wire                         msix_req_write,
    input wire [  `RNV_MSIX_IDX_W-1:0] msix_req_index,
    input wire [  `RNV_REG_DATA_W-1:0] msix_req_wdata,
    input wire [`RNV_REG_DATA_W/8-1:0] msix_req_wstrb,
    input wire                         msix_rsp_valid,

    // Mailbox and command store read
    input wire                mbx_valid,
    input wire                mbx_pop,
    input wire                fw_cmd_req_valid,
    input wire                fw_cmd_req_ready,
    input wire [`RNV_TAG_W:0] fw_cmd_req_addr,
    input wire                fw_cmd_rsp_valid,

    // Firmware post
    input wire                     fwpost_valid,
    input wire                     fwpost_ready,
    input wire [   `RNV_TAG_W-1:0] fwpost_tag,
    input wire [`RNV_STATUS_W-1:0] fwpost_status,
    input wire [             31:0] fwpost_dw0,
    input wire                     fwpost_deferred,

    // Controller reset
    input wire ctl_stop,
    input wire ctl_clear,
    input wire rd_idle,
    input wire wr_idle,
    input wire h2m_idle,
    input wire m2h_idle,
    input wire media_abort_req,
    input wire media_abort_ack,

    // Internals
    input wire [1:0] state,
    input wire       csts_rdy,
    input wire       csts_cfs,
    input wire       db_push,
    input wire [2:0] db_count,
    input wire       evt_lost,
    input wire [3:0] evt_count,
    input wire       evt_overflow
);

    localparam [1:0] ST_READY = 2'd2;
    localparam [1:0] ST_RESET = 2'd3;

    // Count requests waiting for their response
    reg       qop_out_reg;
    reg       msix_out_reg;
    reg       cmd_out_reg;
    reg [1:0] bar0_aw_reg;
    reg [1:0] bar0_w_reg;
    reg [1:0] bar0_ar_reg;
    reg [1:0] fw_aw_reg;
    reg [1:0] fw_w_reg;
    reg [1:0] fw_ar_reg;

    always @(posedge clk) begin
        if (rst) begin
            qop_out_reg  <= 1'b0;
            msix_out_reg <= 1'b0;
            cmd_out_reg  <= 1'b0;
            bar0_aw_reg  <= 2'd0;
            bar0_w_reg   <= 2'd0;
            bar0_ar_reg  <= 2'd0;
            fw_aw_reg    <= 2'd0;
            fw_w_reg     <= 2'd0;
            fw_ar_reg    <= 2'd0;
        end else begin
            if (qop_valid && qop_ready) begin
                qop_out_reg <= 1'b1;
            end else if (qop_rsp_valid) begin
                qop_out_reg <= 1'b0;
            end
            if (msix_req_valid && msix_req_ready) begin
                msix_out_reg <= 1'b1;
            end else if (msix_rsp_valid) begin
                msix_out_reg <= 1'b0;
            end
            if (fw_cmd_req_valid && fw_cmd_req_ready) begin
                cmd_out_reg <= 1'b1;
            end else if (fw_cmd_rsp_valid) begin
                cmd_out_reg <= 1'b0;
            end
            bar0_aw_reg <= bar0_aw_reg + (s_bar0_awvalid && s_bar0_awready) - (s_bar0_bvalid && s_bar0_bready);
            bar0_w_reg  <= bar0_w_reg + (s_bar0_wvalid && s_bar0_wready) - (s_bar0_bvalid && s_bar0_bready);
            bar0_ar_reg <= bar0_ar_reg + (s_bar0_arvalid && s_bar0_arready) - (s_bar0_rvalid && s_bar0_rready);
            fw_aw_reg <= fw_aw_reg + (s_fw_awvalid && s_fw_awready) - (s_fw_bvalid && s_fw_bready);
            fw_w_reg <= fw_w_reg + (s_fw_wvalid && s_fw_wready) - (s_fw_bvalid && s_fw_bready);
            fw_ar_reg <= fw_ar_reg + (s_fw_arvalid && s_fw_arready) - (s_fw_rvalid && s_fw_rready);
        end
    end

    // Ready and valid outputs are low from the first clock edge in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !s_bar0_awready && !s_bar0_wready && !s_bar0_arready && !s_bar0_bvalid &&
        !s_bar0_rvalid && !s_fw_awready && !s_fw_wready && !s_fw_arready && !s_fw_bvalid &&
        !s_fw_rvalid && !qop_valid && !msix_req_valid && !fw_cmd_req_valid && !fwpost_valid &&
        !mbx_pop && !ctl_clear);

    // BAR0 slave responses
    a_bar0_b_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_bar0_bvalid && !s_bar0_bready |=> s_bar0_bvalid);
    a_bar0_r_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_bar0_rvalid && !s_bar0_rready |=> s_bar0_rvalid && $stable(
        s_bar0_rdata
    ));
    a_bar0_okay :
    assert property (@(posedge clk) disable iff (rst)
        (s_bar0_bvalid |-> s_bar0_bresp == `RNV_RESP_OKAY) and (s_bar0_rvalid |-> s_bar0_rresp == `RNV_RESP_OKAY));
    a_bar0_b_owed :
    assert property (@(posedge clk) disable iff (rst)
        s_bar0_bvalid |-> bar0_aw_reg != 2'd0 && bar0_w_reg != 2'd0);
    a_bar0_r_owed :
    assert property (@(posedge clk) disable iff (rst) s_bar0_rvalid |-> bar0_ar_reg != 2'd0);
    a_bar0_one_write :
    assert property (@(posedge clk) disable iff (rst)
        bar0_aw_reg <= 2'd2 && bar0_w_reg <= 2'd2 && bar0_ar_reg <= 2'd2);

    // Firmware slave responses
    a_fw_b_hold :
    assert property (@(posedge clk) disable iff (rst) s_fw_bvalid && !s_fw_bready |=> s_fw_bvalid);
    a_fw_r_hold :
    assert property (@(posedge clk) disable iff (rst)
        s_fw_rvalid && !s_fw_rready |=> s_fw_rvalid && $stable(
        s_fw_rdata
    ));
    a_fw_okay :
    assert property (@(posedge clk) disable iff (rst)
        (s_fw_bvalid |-> s_fw_bresp == `RNV_RESP_OKAY) and (s_fw_rvalid |-> s_fw_rresp == `RNV_RESP_OKAY));
    a_fw_b_owed :
    assert property (@(posedge clk) disable iff (rst)
        s_fw_bvalid |-> fw_aw_reg != 2'd0 && fw_w_reg != 2'd0);
    a_fw_r_owed :
    assert property (@(posedge clk) disable iff (rst) s_fw_rvalid |-> fw_ar_reg != 2'd0);
    a_fw_one_write :
    assert property (@(posedge clk) disable iff (rst)
        fw_aw_reg <= 2'd2 && fw_w_reg <= 2'd2 && fw_ar_reg <= 2'd2);

    // Queue operations: stable until taken, one outstanding
    a_qop_hold :
    assert property (@(posedge clk) disable iff (rst)
        qop_valid && !qop_ready && !ctl_clear |=> qop_valid && $stable(
        {qop_code, qop_qid, qop_value, qop_base, qop_cqid, qop_vector, qop_ien}
    ));
    a_qop_one :
    assert property (@(posedge clk) disable iff (rst) qop_valid |-> !qop_out_reg);
    a_qop_rsp_owed :
    assert property (@(posedge clk) disable iff (rst) qop_rsp_valid |-> qop_out_reg);

    // MSI-X window: stable until taken, one outstanding
    a_msix_hold :
    assert property (@(posedge clk) disable iff (rst)
        msix_req_valid && !msix_req_ready && !ctl_clear |=> msix_req_valid &&
            $stable(
        {msix_req_write, msix_req_index, msix_req_wdata, msix_req_wstrb}
    ));
    a_msix_one :
    assert property (@(posedge clk) disable iff (rst) msix_req_valid |-> !msix_out_reg);

    // Command store reads: stable until taken, one outstanding
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (rst)
        fw_cmd_req_valid && !fw_cmd_req_ready && !ctl_clear |=> fw_cmd_req_valid && $stable(
        fw_cmd_req_addr
    ));
    a_cmd_one :
    assert property (@(posedge clk) disable iff (rst) fw_cmd_req_valid |-> !cmd_out_reg);

    // Firmware posts are stable until taken, except when a controller reset drops them
    a_post_hold :
    assert property (@(posedge clk) disable iff (rst)
        fwpost_valid && !fwpost_ready && !ctl_clear |=> fwpost_valid &&
            $stable(
        {fwpost_tag, fwpost_status, fwpost_dw0, fwpost_deferred}
    ));

    // Mailbox pops only a valid entry
    a_mbx_pop :
    assert property (@(posedge clk) disable iff (rst) mbx_pop |-> mbx_valid);

    // Fetch enables follow the controller state
    a_fetch_admin :
    assert property (@(posedge clk) disable iff (rst)
        fetch_en_admin == (state == ST_READY && !csts_cfs));
    a_fetch_io :
    assert property (@(posedge clk) disable iff (rst) fetch_en_io |-> fetch_en_admin);
    a_stop_state :
    assert property (@(posedge clk) disable iff (rst) ctl_stop == (state != ST_READY));
    a_rdy_state :
    assert property (@(posedge clk) disable iff (rst)
        csts_rdy |-> state == ST_READY || state == ST_RESET);

    // Controller reset clears only when everything has drained
    a_clear_drained :
    assert property (@(posedge clk) disable iff (rst)
        ctl_clear |-> ctl_stop && rd_idle && wr_idle && h2m_idle && m2h_idle && media_abort_ack &&
                      db_count == 3'd0 && !qop_out_reg);
    a_clear_pulse :
    assert property (@(posedge clk) disable iff (rst) ctl_clear |=> !ctl_clear);
    a_clear_from_reset :
    assert property (@(posedge clk) disable iff (rst) ctl_clear |-> $past(state) == ST_RESET);

    // Media abort handshake
    a_abort_rise :
    assert property (@(posedge clk) disable iff (rst) $rose(
        media_abort_req
    ) |-> !$past(
        media_abort_ack
    ));
    a_abort_fall :
    assert property (@(posedge clk) disable iff (rst) $fell(
        media_abort_req
    ) |-> $past(
        media_abort_ack
    ) && ctl_clear);
    a_abort_stop :
    assert property (@(posedge clk) disable iff (rst)
        media_abort_req |-> ctl_stop && state == ST_RESET);

    // Doorbell queue never overflows and fills only when ready
    a_db_bound :
    assert property (@(posedge clk) disable iff (rst) db_count <= 3'd4);
    a_db_push_ready :
    assert property (@(posedge clk) disable iff (rst)
        db_push |-> state == ST_READY && db_count != 3'd4);

    // Event log never loses an event silently
    a_evt_bound :
    assert property (@(posedge clk) disable iff (rst) evt_count <= 4'd8);
    a_evt_lost :
    assert property (@(posedge clk) disable iff (rst) evt_lost |=> evt_overflow);

endmodule

bind rnv_regs rnv_regs_checker u_checker (
    .*,
    .db_push     (u_bar0.db_push),
    .evt_lost    (u_fw.evt_lost),
    .evt_count   (u_fw.evt_count),
    .evt_overflow(u_fw.overflow_reg)
);
