// AXI write channel
`include "rnv_defs.vh"

module rnv_axi_wr (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_stop,
    input  wire                      bus_master_enable,
    input  wire                      m2h_aw_valid,
    output wire                      m2h_aw_ready,
    input  wire [   `RNV_ADDR_W-1:0] m2h_aw_addr,
    input  wire [`RNV_AXI_LEN_W-1:0] m2h_aw_len,
    input  wire [    `RNV_TAG_W-1:0] m2h_aw_tag,
    input  wire                      m2h_w_valid,
    output wire                      m2h_w_ready,
    input  wire [   `RNV_DATA_W-1:0] m2h_w_data,
    input  wire [   `RNV_STRB_W-1:0] m2h_w_strb,
    input  wire                      m2h_w_last,
    input  wire                      cq_aw_valid,
    output wire                      cq_aw_ready,
    input  wire [   `RNV_ADDR_W-1:0] cq_aw_addr,
    input  wire                      cq_w_valid,
    output wire                      cq_w_ready,
    input  wire [   `RNV_DATA_W-1:0] cq_w_data,
    input  wire [   `RNV_STRB_W-1:0] cq_w_strb,
    input  wire                      msg_aw_valid,
    output wire                      msg_aw_ready,
    input  wire [   `RNV_ADDR_W-1:0] msg_aw_addr,
    input  wire                      msg_w_valid,
    output wire                      msg_w_ready,
    input  wire [   `RNV_DATA_W-1:0] msg_w_data,
    input  wire [   `RNV_STRB_W-1:0] msg_w_strb,
    output wire [ `RNV_AXI_ID_W-1:0] m_axi_awid,
    output wire [   `RNV_ADDR_W-1:0] m_axi_awaddr,
    output wire [`RNV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [   `RNV_DATA_W-1:0] m_axi_wdata,
    output wire [   `RNV_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    // Every write uses one ID, so the response ID is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `RNV_AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [ `RNV_WR_CNT_W-1:0] wr_issue_count,
    output wire [ `RNV_WR_CNT_W-1:0] wr_ack_count,
    output wire                      wr_err_valid,
    output wire [    `RNV_TAG_W-1:0] wr_err_tag,
    output wire                      wr_fatal_valid,
    output wire                      wr_fatal_msix,
    output wire                      wr_idle
);

    localparam SOURCES = 3;
    localparam SOURCE_W = 2;
    localparam SOURCE_M2H = 2'd0;
    localparam SOURCE_CQ = 2'd1;
    localparam SOURCE_MSG = 2'd2;
    localparam WRITES_LOG = 4;
    localparam WRITE_INFO_W = SOURCE_W + `RNV_TAG_W;
    localparam BEAT_W = `RNV_DATA_W + `RNV_STRB_W + 1;
    localparam SIZE_32B = 3'd5;
    localparam BURST_INCR = 2'b01;

    reg live_reg;
    reg aw_valid_reg;
    reg [`RNV_ADDR_W-1:0] aw_addr_reg;
    reg [`RNV_AXI_LEN_W-1:0] aw_len_reg;
    reg [`RNV_WR_CNT_W-1:0] issue_count_reg;
    reg [`RNV_WR_CNT_W-1:0] ack_count_reg;
    reg err_valid_reg;
    reg [`RNV_TAG_W-1:0] err_tag_reg;
    reg fatal_valid_reg;
    reg fatal_msix_reg;

    wire order_in_ready;
    wire order_out_valid;
    wire [SOURCE_W-1:0] order_out_data;
    wire [WRITES_LOG:0] order_count;
    wire pending_in_ready;
    // Seen only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire pending_out_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [WRITE_INFO_W-1:0] pending_out_data;
    wire [WRITES_LOG:0] pending_count;

    // Accept a whole write from one source
    wire [SOURCES-1:0] aw_request = {msg_aw_valid, cq_aw_valid, m2h_aw_valid};
    wire [SOURCES-1:0] aw_grant;
    wire [SOURCE_W-1:0] aw_grant_idx;
    wire aw_grant_valid;
    wire aw_open = live_reg && !aw_valid_reg && !ctl_stop && bus_master_enable &&
                   order_in_ready && pending_in_ready;
    wire aw_load = aw_open && aw_grant_valid;

    rnv_rr_arb #(
        .N    (SOURCES),
        .IDX_W(SOURCE_W)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (aw_request),
        .advance    (aw_load),
        .grant      (aw_grant),
        .grant_idx  (aw_grant_idx),
        .grant_valid(aw_grant_valid)
    );

    // Select the granted address
    reg [`RNV_ADDR_W-1:0] aw_addr_pick;
    always @(*) begin
        case (aw_grant_idx)
            SOURCE_CQ:  aw_addr_pick = cq_aw_addr;
            SOURCE_MSG: aw_addr_pick = msg_aw_addr;
            default:    aw_addr_pick = m2h_aw_addr;
        endcase
    end

    wire [`RNV_AXI_LEN_W-1:0] aw_len_pick = (aw_grant_idx == SOURCE_M2H) ? m2h_aw_len :
                                            {`RNV_AXI_LEN_W{1'b0}};
    wire [    `RNV_TAG_W-1:0] aw_tag_pick = (aw_grant_idx == SOURCE_M2H) ? m2h_aw_tag :
                                            {`RNV_TAG_W{1'b0}};

    // Hold the address for the bus
    always @(posedge clk) begin
        if (rst) begin
            live_reg        <= 1'b0;
            aw_valid_reg    <= 1'b0;
            issue_count_reg <= {`RNV_WR_CNT_W{1'b0}};
        end else begin
            live_reg <= 1'b1;
            if (aw_load) begin
                aw_valid_reg    <= 1'b1;
                issue_count_reg <= issue_count_reg + 1'b1;
            end else if (m_axi_awready) begin
                aw_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (aw_load) begin
            aw_addr_reg <= aw_addr_pick;
            aw_len_reg  <= aw_len_pick;
        end
    end

    // Order data beats by source
    wire w_take;
    wire w_last_pick;

    rnv_fifo #(
        .WIDTH    (SOURCE_W),
        .DEPTH_LOG(WRITES_LOG)
    ) u_order_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (aw_load),
        .in_ready (order_in_ready),
        .in_data  (aw_grant_idx),
        .out_valid(order_out_valid),
        .out_ready(w_take && w_last_pick),
        .out_data (order_out_data),
        .count    (order_count)
    );

    // Select the beat of the oldest open write
    reg              w_valid_pick;
    reg [BEAT_W-1:0] w_beat_pick;
    always @(*) begin
        case (order_out_data)
            SOURCE_CQ: begin
                w_valid_pick = cq_w_valid;
                w_beat_pick  = {cq_w_data, cq_w_strb, 1'b1};
            end
            SOURCE_MSG: begin
                w_valid_pick = msg_w_valid;
                w_beat_pick  = {msg_w_data, msg_w_strb, 1'b1};
            end
            default: begin
                w_valid_pick = m2h_w_valid;
                w_beat_pick  = {m2h_w_data, m2h_w_strb, m2h_w_last};
            end
        endcase
    end

    wire              w_in_valid = order_out_valid && w_valid_pick;
    wire              w_in_ready;
    wire              w_out_valid;
    wire [BEAT_W-1:0] w_out_beat;

    assign w_last_pick = w_beat_pick[0];
    assign w_take      = w_in_valid && w_in_ready;

    // Break the ready path from the bus to the sources
    rnv_skid #(
        .WIDTH(BEAT_W)
    ) u_w_skid (
        .clk    (clk),
        .rst    (rst),
        .clear  (1'b0),
        .s_valid(w_in_valid),
        .s_ready(w_in_ready),
        .s_data (w_beat_pick),
        .m_valid(w_out_valid),
        .m_ready(m_axi_wready),
        .m_data (w_out_beat)
    );

    // Remember each write until its response
    wire b_take = m_axi_bvalid && m_axi_bready;

    rnv_fifo #(
        .WIDTH    (WRITE_INFO_W),
        .DEPTH_LOG(WRITES_LOG)
    ) u_pending_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (aw_load),
        .in_ready (pending_in_ready),
        .in_data  ({aw_grant_idx, aw_tag_pick}),
        .out_valid(pending_out_valid),
        .out_ready(b_take),
        .out_data (pending_out_data),
        .count    (pending_count)
    );

    wire [SOURCE_W-1:0] b_source = pending_out_data[WRITE_INFO_W-1:`RNV_TAG_W];
    wire [`RNV_TAG_W-1:0] b_tag = pending_out_data[`RNV_TAG_W-1:0];
    wire b_error = (m_axi_bresp != `RNV_RESP_OKAY);

    // Count responses and route errors
    always @(posedge clk) begin
        if (rst) begin
            ack_count_reg   <= {`RNV_WR_CNT_W{1'b0}};
            err_valid_reg   <= 1'b0;
            fatal_valid_reg <= 1'b0;
        end else begin
            err_valid_reg   <= b_take && b_error && (b_source == SOURCE_M2H);
            fatal_valid_reg <= b_take && b_error && (b_source != SOURCE_M2H);
            if (b_take) begin
                ack_count_reg <= ack_count_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (b_take) begin
            err_tag_reg    <= b_tag;
            fatal_msix_reg <= (b_source == SOURCE_MSG);
        end
    end

    // Drive outputs
    assign m2h_aw_ready = aw_open && aw_grant[0];
    assign cq_aw_ready = aw_open && aw_grant[1];
    assign msg_aw_ready = aw_open && aw_grant[2];
    assign m2h_w_ready = w_in_ready && order_out_valid && (order_out_data == SOURCE_M2H);
    assign cq_w_ready = w_in_ready && order_out_valid && (order_out_data == SOURCE_CQ);
    assign msg_w_ready = w_in_ready && order_out_valid && (order_out_data == SOURCE_MSG);

    assign m_axi_awid = `RNV_WID;
    assign m_axi_awaddr = aw_addr_reg;
    assign m_axi_awlen = aw_len_reg;
    assign m_axi_awsize = SIZE_32B;
    assign m_axi_awburst = BURST_INCR;
    assign m_axi_awvalid = aw_valid_reg;
    assign m_axi_wdata = w_out_beat[BEAT_W-1:`RNV_STRB_W+1];
    assign m_axi_wstrb = w_out_beat[`RNV_STRB_W:1];
    assign m_axi_wlast = w_out_beat[0];
    assign m_axi_wvalid = w_out_valid;
    assign m_axi_bready = live_reg;

    assign wr_issue_count = issue_count_reg;
    assign wr_ack_count = ack_count_reg;
    assign wr_err_valid = err_valid_reg;
    assign wr_err_tag = err_tag_reg;
    assign wr_fatal_valid = fatal_valid_reg;
    assign wr_fatal_msix = fatal_msix_reg;
    assign wr_idle        = (pending_count == {(WRITES_LOG + 1) {1'b0}}) &&
                            (order_count == {(WRITES_LOG + 1) {1'b0}}) && !aw_valid_reg;

endmodule
