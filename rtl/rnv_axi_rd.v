// AXI read channel
`include "rnv_defs.vh"

module rnv_axi_rd (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_stop,
    input  wire                      bus_master_enable,
    input  wire                      fetch_ar_valid,
    output wire                      fetch_ar_ready,
    input  wire [   `RNV_ADDR_W-1:0] fetch_ar_addr,
    input  wire [`RNV_AXI_LEN_W-1:0] fetch_ar_len,
    output wire                      fetch_r_valid,
    input  wire                      fetch_r_ready,
    output wire [   `RNV_DATA_W-1:0] fetch_r_data,
    output wire [               1:0] fetch_r_resp,
    output wire                      fetch_r_last,
    input  wire                      list_ar_valid,
    output wire                      list_ar_ready,
    input  wire [   `RNV_ADDR_W-1:0] list_ar_addr,
    input  wire [`RNV_AXI_LEN_W-1:0] list_ar_len,
    output wire                      list_r_valid,
    input  wire                      list_r_ready,
    output wire [   `RNV_DATA_W-1:0] list_r_data,
    output wire [               1:0] list_r_resp,
    output wire                      list_r_last,
    input  wire                      data_ar_valid,
    output wire                      data_ar_ready,
    input  wire [   `RNV_ADDR_W-1:0] data_ar_addr,
    input  wire [`RNV_AXI_LEN_W-1:0] data_ar_len,
    output wire                      data_r_valid,
    input  wire                      data_r_ready,
    output wire [   `RNV_DATA_W-1:0] data_r_data,
    output wire [               1:0] data_r_resp,
    output wire                      data_r_last,
    output wire [ `RNV_AXI_ID_W-1:0] m_axi_arid,
    output wire [   `RNV_ADDR_W-1:0] m_axi_araddr,
    output wire [`RNV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [ `RNV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [   `RNV_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    output wire                      rd_idle
);

    localparam CLIENTS = 3;
    localparam CLIENT_W = 2;
    localparam OPEN_W = 6;
    localparam SIZE_32B = 3'd5;
    localparam BURST_INCR = 2'b01;

    reg                       live_reg;
    reg                       ar_valid_reg;
    reg  [ `RNV_AXI_ID_W-1:0] ar_id_reg;
    reg  [   `RNV_ADDR_W-1:0] ar_addr_reg;
    reg  [`RNV_AXI_LEN_W-1:0] ar_len_reg;
    reg  [        OPEN_W-1:0] reads_open_reg;

    // Pick a client when the address register is free
    wire [       CLIENTS-1:0] ar_request = {data_ar_valid, list_ar_valid, fetch_ar_valid};
    wire [       CLIENTS-1:0] ar_grant;
    wire [      CLIENT_W-1:0] ar_grant_idx;
    wire                      ar_grant_valid;
    wire                      ar_open = live_reg && !ar_valid_reg && !ctl_stop && bus_master_enable;
    wire                      ar_load = ar_open && ar_grant_valid;

    rnv_rr_arb #(
        .N    (CLIENTS),
        .IDX_W(CLIENT_W)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (ar_request),
        .advance    (ar_load),
        .grant      (ar_grant),
        .grant_idx  (ar_grant_idx),
        .grant_valid(ar_grant_valid)
    );

    // Select the granted address
    reg [   `RNV_ADDR_W-1:0] ar_addr_pick;
    reg [`RNV_AXI_LEN_W-1:0] ar_len_pick;
    always @(*) begin
        case (ar_grant_idx)
            2'd1: begin
                ar_addr_pick = list_ar_addr;
                ar_len_pick  = list_ar_len;
            end
            2'd2: begin
                ar_addr_pick = data_ar_addr;
                ar_len_pick  = data_ar_len;
            end
            default: begin
                ar_addr_pick = fetch_ar_addr;
                ar_len_pick  = fetch_ar_len;
            end
        endcase
    end

    // Count reads between address and last beat
    wire ar_take = m_axi_arvalid && m_axi_arready;
    wire r_known_id = (m_axi_rid != 2'd3);
    wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast && r_known_id;

    always @(posedge clk) begin
        if (rst) begin
            live_reg       <= 1'b0;
            ar_valid_reg   <= 1'b0;
            reads_open_reg <= {OPEN_W{1'b0}};
        end else begin
            live_reg <= 1'b1;
            reads_open_reg <= reads_open_reg + {{(OPEN_W - 1) {1'b0}}, ar_take} -
                              {{(OPEN_W - 1) {1'b0}}, r_end};
            if (ar_load) begin
                ar_valid_reg <= 1'b1;
            end else if (m_axi_arready) begin
                ar_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (ar_load) begin
            ar_id_reg   <= ar_grant_idx;
            ar_addr_reg <= ar_addr_pick;
            ar_len_reg  <= ar_len_pick;
        end
    end

    // Route read beats by ID
    reg r_ready_pick;
    always @(*) begin
        case (m_axi_rid)
            `RNV_RID_FETCH: r_ready_pick = fetch_r_ready;
            `RNV_RID_LIST:  r_ready_pick = list_r_ready;
            `RNV_RID_DATA:  r_ready_pick = data_r_ready;
            // Sink beats of an unknown ID so that a faulty bridge cannot stall the other IDs.
            default:        r_ready_pick = 1'b1;
        endcase
    end

    // Drive outputs
    assign fetch_ar_ready = ar_open && ar_grant[0];
    assign list_ar_ready  = ar_open && ar_grant[1];
    assign data_ar_ready  = ar_open && ar_grant[2];

    assign m_axi_arid     = ar_id_reg;
    assign m_axi_araddr   = ar_addr_reg;
    assign m_axi_arlen    = ar_len_reg;
    assign m_axi_arsize   = SIZE_32B;
    assign m_axi_arburst  = BURST_INCR;
    assign m_axi_arvalid  = ar_valid_reg;
    assign m_axi_rready   = live_reg && r_ready_pick;

    assign fetch_r_valid  = live_reg && m_axi_rvalid && (m_axi_rid == `RNV_RID_FETCH);
    assign fetch_r_data   = m_axi_rdata;
    assign fetch_r_resp   = m_axi_rresp;
    assign fetch_r_last   = m_axi_rlast;
    assign list_r_valid   = live_reg && m_axi_rvalid && (m_axi_rid == `RNV_RID_LIST);
    assign list_r_data    = m_axi_rdata;
    assign list_r_resp    = m_axi_rresp;
    assign list_r_last    = m_axi_rlast;
    assign data_r_valid   = live_reg && m_axi_rvalid && (m_axi_rid == `RNV_RID_DATA);
    assign data_r_data    = m_axi_rdata;
    assign data_r_resp    = m_axi_rresp;
    assign data_r_last    = m_axi_rlast;

    assign rd_idle        = (reads_open_reg == {OPEN_W{1'b0}}) && !ar_valid_reg;

endmodule
