// Host BAR0 registers, doorbells and MSI-X window
`include "rnv_defs.vh"

module rnv_bar0_regs (
    input wire clk,
    input wire rst,

    // Host MMIO (BAR0)
    input  wire [ `RNV_BAR0_ADDR_W-1:0] s_bar0_awaddr,
    input  wire                         s_bar0_awvalid,
    output wire                         s_bar0_awready,
    input  wire [  `RNV_REG_DATA_W-1:0] s_bar0_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0] s_bar0_wstrb,
    input  wire                         s_bar0_wvalid,
    output wire                         s_bar0_wready,
    output wire [                  1:0] s_bar0_bresp,
    output wire                         s_bar0_bvalid,
    input  wire                         s_bar0_bready,
    input  wire [ `RNV_BAR0_ADDR_W-1:0] s_bar0_araddr,
    input  wire                         s_bar0_arvalid,
    output wire                         s_bar0_arready,
    output wire [  `RNV_REG_DATA_W-1:0] s_bar0_rdata,
    output wire [                  1:0] s_bar0_rresp,
    output wire                         s_bar0_rvalid,
    input  wire                         s_bar0_rready,

    // Controller configuration
    output wire                   cc_en,
    output wire [            2:0] cc_css,
    output wire [            3:0] cc_mps,
    output wire [            2:0] cc_ams,
    output wire [            3:0] cc_iosqes,
    output wire [            3:0] cc_iocqes,
    output wire                   shn_req,
    output wire [           11:0] aqa_asqs,
    output wire [           11:0] aqa_acqs,
    output wire [`RNV_PAGE_W-1:0] asq_base,
    output wire [`RNV_PAGE_W-1:0] acq_base,
    input  wire                   admin_hold,

    // Controller status
    input wire       csts_rdy,
    input wire       csts_cfs,
    input wire [1:0] csts_shst,
    input wire       db_accept,

    // Doorbell queue head
    output wire                  db_valid,
    input  wire                  db_ready,
    output wire                  db_is_cq,
    output wire [`RNV_QID_W-1:0] db_qid,
    output wire [          15:0] db_value,
    output wire [           2:0] db_count,

    // MSI-X window
    output wire                         msix_req_valid,
    input  wire                         msix_req_ready,
    output wire                         msix_req_write,
    output wire [  `RNV_MSIX_IDX_W-1:0] msix_req_index,
    output wire [  `RNV_REG_DATA_W-1:0] msix_req_wdata,
    output wire [`RNV_REG_DATA_W/8-1:0] msix_req_wstrb,
    input  wire                         msix_rsp_valid,
    input  wire [  `RNV_REG_DATA_W-1:0] msix_rsp_rdata
);

    // Register offsets
    localparam [11:0] OFF_CAP_LO = 12'h000;
    localparam [11:0] OFF_CAP_HI = 12'h004;
    localparam [11:0] OFF_VS = 12'h008;
    localparam [11:0] OFF_CC = 12'h014;
    localparam [11:0] OFF_CSTS = 12'h01C;
    localparam [11:0] OFF_AQA = 12'h024;
    localparam [11:0] OFF_ASQ_LO = 12'h028;
    localparam [11:0] OFF_ASQ_HI = 12'h02C;
    localparam [11:0] OFF_ACQ_LO = 12'h030;
    localparam [11:0] OFF_ACQ_HI = 12'h034;

    // Fixed register values
    localparam [31:0] CAP_LO_VALUE = 32'h1401_03FF;
    localparam [31:0] CAP_HI_VALUE = 32'h0000_0020;
    localparam [31:0] VS_VALUE = 32'h0001_0400;

    // Address regions, BAR0 bits 13:12
    localparam [1:0] REGION_REGS = 2'b00;
    localparam [1:0] REGION_DOORBELL = 2'b01;

    localparam DB_W = 1 + `RNV_QID_W + 16;

    // MSI-X window states
    localparam [1:0] MSIX_IDLE = 2'd0;
    localparam [1:0] MSIX_REQ = 2'd1;
    localparam [1:0] MSIX_WAIT = 2'd2;

    wire                         wr_valid;
    wire [ `RNV_BAR0_ADDR_W-1:2] wr_addr;
    wire [  `RNV_REG_DATA_W-1:0] wr_data;
    wire [`RNV_REG_DATA_W/8-1:0] wr_strb;
    reg                          wr_done;
    wire                         rd_valid;
    wire [ `RNV_BAR0_ADDR_W-1:2] rd_addr;
    reg                          rd_done;
    reg  [  `RNV_REG_DATA_W-1:0] rd_data;

    reg                          cc_en_reg;
    reg  [                  2:0] cc_css_reg;
    reg  [                  3:0] cc_mps_reg;
    reg  [                  2:0] cc_ams_reg;
    reg  [                  1:0] cc_shn_reg;
    reg  [                  3:0] cc_iosqes_reg;
    reg  [                  3:0] cc_iocqes_reg;
    reg                          shn_req_reg;
    reg  [                 11:0] asqs_reg;
    reg  [                 11:0] acqs_reg;
    reg  [      `RNV_PAGE_W-1:0] asq_reg;
    reg  [      `RNV_PAGE_W-1:0] acq_reg;

    reg  [                  1:0] msix_state_reg;
    reg                          msix_write_reg;
    reg                          msix_last_write_reg;

    // AXI4-Lite front end
    rnv_axil_slave #(
        .ADDR_W(`RNV_BAR0_ADDR_W)
    ) u_slave (
        .clk      (clk),
        .rst      (rst),
        .s_awaddr (s_bar0_awaddr),
        .s_awvalid(s_bar0_awvalid),
        .s_awready(s_bar0_awready),
        .s_wdata  (s_bar0_wdata),
        .s_wstrb  (s_bar0_wstrb),
        .s_wvalid (s_bar0_wvalid),
        .s_wready (s_bar0_wready),
        .s_bresp  (s_bar0_bresp),
        .s_bvalid (s_bar0_bvalid),
        .s_bready (s_bar0_bready),
        .s_araddr (s_bar0_araddr),
        .s_arvalid(s_bar0_arvalid),
        .s_arready(s_bar0_arready),
        .s_rdata  (s_bar0_rdata),
        .s_rresp  (s_bar0_rresp),
        .s_rvalid (s_bar0_rvalid),
        .s_rready (s_bar0_rready),
        .wr_valid (wr_valid),
        .wr_addr  (wr_addr),
        .wr_data  (wr_data),
        .wr_strb  (wr_strb),
        .wr_done  (wr_done),
        .rd_valid (rd_valid),
        .rd_addr  (rd_addr),
        .rd_done  (rd_done),
        .rd_data  (rd_data)
    );

    // Decode the write
    wire [1:0] wr_region = wr_addr[13:12];
    wire [11:0] wr_offset = {wr_addr[11:2], 2'b00};
    wire wr_full = (wr_strb == 4'hF);
    wire wr_regs = wr_valid && (wr_region == REGION_REGS);
    wire wr_db = wr_valid && (wr_region == REGION_DOORBELL);
    wire wr_msix = wr_valid && wr_addr[13];
    wire wr_admin = (wr_offset == OFF_AQA) || (wr_offset >= OFF_ASQ_LO && wr_offset <= OFF_ACQ_HI);
    wire wr_reg_set = wr_regs && wr_full && !(wr_admin && admin_hold);

    // Doorbell y sits at 0x1000 + 8y for y up to 32
    wire db_mapped = (wr_addr[11:9] == 3'd0) && (wr_addr[8:3] <= 6'd32);
    wire db_queue = wr_db && wr_full && db_mapped && db_accept;
    wire db_in_ready;
    wire db_push;

    // Decode the read
    wire [1:0] rd_region = rd_addr[13:12];
    wire [11:0] rd_offset = {rd_addr[11:2], 2'b00};
    wire rd_msix = rd_valid && rd_addr[13];

    // Pick the MSI-X access, alternating when both wait
    wire msix_pick_write = wr_msix && (!rd_msix || !msix_last_write_reg);
    wire msix_done = (msix_state_reg != MSIX_IDLE) && msix_rsp_valid;

    // Complete writes
    always @(*) begin
        wr_done = 1'b0;
        if (wr_regs) begin
            wr_done = !(wr_admin && admin_hold);
        end else if (wr_db) begin
            wr_done = !db_queue || db_push;
        end else if (wr_msix) begin
            wr_done = msix_done && msix_write_reg;
        end
    end

    // Register writes
    always @(posedge clk) begin
        if (rst) begin
            cc_en_reg     <= 1'b0;
            cc_css_reg    <= 3'd0;
            cc_mps_reg    <= 4'd0;
            cc_ams_reg    <= 3'd0;
            cc_shn_reg    <= 2'd0;
            cc_iosqes_reg <= 4'd0;
            cc_iocqes_reg <= 4'd0;
            shn_req_reg   <= 1'b0;
            asqs_reg      <= 12'd0;
            acqs_reg      <= 12'd0;
            asq_reg       <= {`RNV_PAGE_W{1'b0}};
            acq_reg       <= {`RNV_PAGE_W{1'b0}};
        end else begin
            shn_req_reg <= 1'b0;
            if (wr_reg_set) begin
                case (wr_offset)
                    OFF_CC: begin
                        cc_en_reg     <= wr_data[0];
                        cc_css_reg    <= wr_data[6:4];
                        cc_mps_reg    <= wr_data[10:7];
                        cc_ams_reg    <= wr_data[13:11];
                        cc_shn_reg    <= wr_data[15:14];
                        cc_iosqes_reg <= wr_data[19:16];
                        cc_iocqes_reg <= wr_data[23:20];
                        shn_req_reg   <= (wr_data[15:14] != 2'd0);
                    end
                    OFF_AQA: begin
                        asqs_reg <= wr_data[11:0];
                        acqs_reg <= wr_data[27:16];
                    end
                    OFF_ASQ_LO: asq_reg[19:0] <= wr_data[31:12];
                    OFF_ASQ_HI: asq_reg[51:20] <= wr_data;
                    OFF_ACQ_LO: acq_reg[19:0] <= wr_data[31:12];
                    OFF_ACQ_HI: acq_reg[51:20] <= wr_data;
                    default: ;
                endcase
            end
        end
    end

    assign cc_en     = cc_en_reg;
    assign cc_css    = cc_css_reg;
    assign cc_mps    = cc_mps_reg;
    assign cc_ams    = cc_ams_reg;
    assign cc_iosqes = cc_iosqes_reg;
    assign cc_iocqes = cc_iocqes_reg;
    assign shn_req   = shn_req_reg;
    assign aqa_asqs  = asqs_reg;
    assign aqa_acqs  = acqs_reg;
    assign asq_base  = asq_reg;
    assign acq_base  = acq_reg;

    // Doorbell queue
    wire [DB_W-1:0] db_head;

    rnv_fifo #(
        .WIDTH    (DB_W),
        .DEPTH_LOG(2)
    ) u_db_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (db_queue),
        .in_ready (db_in_ready),
        .in_data  ({wr_addr[2], wr_addr[8:3], wr_data[15:0]}),
        .out_valid(db_valid),
        .out_ready(db_ready),
        .out_data (db_head),
        .count    (db_count)
    );

    assign db_push  = db_queue && db_in_ready;
    assign db_is_cq = db_head[DB_W-1];
    assign db_qid   = db_head[16+:`RNV_QID_W];
    assign db_value = db_head[15:0];

    // Read data
    always @(*) begin
        rd_done = 1'b0;
        rd_data = {`RNV_REG_DATA_W{1'b0}};
        if (rd_msix) begin
            rd_done = msix_done && !msix_write_reg;
            rd_data = msix_rsp_rdata;
        end else if (rd_valid) begin
            rd_done = 1'b1;
            if (rd_region == REGION_REGS) begin
                case (rd_offset)
                    OFF_CAP_LO: rd_data = CAP_LO_VALUE;
                    OFF_CAP_HI: rd_data = CAP_HI_VALUE;
                    OFF_VS:     rd_data = VS_VALUE;
                    OFF_CC: begin
                        rd_data = {
                            8'd0,
                            cc_iocqes_reg,
                            cc_iosqes_reg,
                            cc_shn_reg,
                            cc_ams_reg,
                            cc_mps_reg,
                            cc_css_reg,
                            3'd0,
                            cc_en_reg
                        };
                    end
                    OFF_CSTS:   rd_data = {28'd0, csts_shst, csts_cfs, csts_rdy};
                    OFF_AQA:    rd_data = {4'd0, acqs_reg, 4'd0, asqs_reg};
                    OFF_ASQ_LO: rd_data = {asq_reg[19:0], 12'd0};
                    OFF_ASQ_HI: rd_data = asq_reg[51:20];
                    OFF_ACQ_LO: rd_data = {acq_reg[19:0], 12'd0};
                    OFF_ACQ_HI: rd_data = acq_reg[51:20];
                    default:    rd_data = {`RNV_REG_DATA_W{1'b0}};
                endcase
            end
        end
    end

    // Forward MSI-X accesses, one at a time
    always @(posedge clk) begin
        if (rst) begin
            msix_state_reg      <= MSIX_IDLE;
            msix_write_reg      <= 1'b0;
            msix_last_write_reg <= 1'b0;
        end else begin
            case (msix_state_reg)
                MSIX_IDLE: begin
                    if (wr_msix || rd_msix) begin
                        msix_state_reg      <= MSIX_REQ;
                        msix_write_reg      <= msix_pick_write;
                        msix_last_write_reg <= msix_pick_write;
                    end
                end
                MSIX_REQ: begin
                    if (msix_rsp_valid) begin
                        msix_state_reg <= MSIX_IDLE;
                    end else if (msix_req_ready) begin
                        msix_state_reg <= MSIX_WAIT;
                    end
                end
                default: begin
                    if (msix_rsp_valid) begin
                        msix_state_reg <= MSIX_IDLE;
                    end
                end
            endcase
        end
    end

    assign msix_req_valid = (msix_state_reg == MSIX_REQ);
    assign msix_req_write = msix_write_reg;
    assign msix_req_index = msix_write_reg ? wr_addr[12:2] : rd_addr[12:2];
    assign msix_req_wdata = msix_write_reg ? wr_data : {`RNV_REG_DATA_W{1'b0}};
    assign msix_req_wstrb = msix_write_reg ? wr_strb : 4'h0;

endmodule
