// AXI4-Lite register slave front end
`include "rnv_defs.vh"

module rnv_axil_slave #(
    parameter ADDR_W = 12
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    // Address bits 1:0 are not decoded, because wstrb selects the byte lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           ADDR_W-1:0] s_awaddr,
    input  wire                         s_awvalid,
    output wire                         s_awready,
    input  wire [  `RNV_REG_DATA_W-1:0] s_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0] s_wstrb,
    input  wire                         s_wvalid,
    output wire                         s_wready,
    output wire [                  1:0] s_bresp,
    output wire                         s_bvalid,
    input  wire                         s_bready,
    input  wire [           ADDR_W-1:0] s_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         s_arvalid,
    output wire                         s_arready,
    output wire [  `RNV_REG_DATA_W-1:0] s_rdata,
    output wire [                  1:0] s_rresp,
    output wire                         s_rvalid,
    input  wire                         s_rready,

    // Write access to the register block
    output wire                         wr_valid,
    output wire [           ADDR_W-1:2] wr_addr,
    output wire [  `RNV_REG_DATA_W-1:0] wr_data,
    output wire [`RNV_REG_DATA_W/8-1:0] wr_strb,
    input  wire                         wr_done,

    // Read access to the register block
    output wire                       rd_valid,
    output wire [         ADDR_W-1:2] rd_addr,
    input  wire                       rd_done,
    input  wire [`RNV_REG_DATA_W-1:0] rd_data
);

    reg                          live_reg;
    reg                          aw_full_reg;
    reg  [           ADDR_W-1:2] awaddr_reg;
    reg                          w_full_reg;
    reg  [  `RNV_REG_DATA_W-1:0] wdata_reg;
    reg  [`RNV_REG_DATA_W/8-1:0] wstrb_reg;
    reg                          bvalid_reg;
    reg                          ar_full_reg;
    reg  [           ADDR_W-1:2] araddr_reg;
    reg                          rvalid_reg;
    reg  [  `RNV_REG_DATA_W-1:0] rdata_reg;

    wire                         aw_take = s_awvalid && s_awready;
    wire                         w_take = s_wvalid && s_wready;
    wire                         ar_take = s_arvalid && s_arready;

    assign s_awready = live_reg && !aw_full_reg;
    assign s_wready  = live_reg && !w_full_reg;
    assign s_bresp   = `RNV_RESP_OKAY;
    assign s_bvalid  = bvalid_reg;
    assign s_arready = live_reg && !ar_full_reg;
    assign s_rdata   = rdata_reg;
    assign s_rresp   = `RNV_RESP_OKAY;
    assign s_rvalid  = rvalid_reg;

    assign wr_valid  = aw_full_reg && w_full_reg && !bvalid_reg;
    assign wr_addr   = awaddr_reg;
    assign wr_data   = wdata_reg;
    assign wr_strb   = wstrb_reg;
    assign rd_valid  = ar_full_reg && !rvalid_reg;
    assign rd_addr   = araddr_reg;

    // Collect address and data, answer once the block is done
    always @(posedge clk) begin
        if (rst) begin
            live_reg    <= 1'b0;
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            bvalid_reg  <= 1'b0;
        end else begin
            live_reg <= 1'b1;
            if (aw_take) begin
                aw_full_reg <= 1'b1;
            end else if (wr_valid && wr_done) begin
                aw_full_reg <= 1'b0;
            end
            if (w_take) begin
                w_full_reg <= 1'b1;
            end else if (wr_valid && wr_done) begin
                w_full_reg <= 1'b0;
            end
            if (wr_valid && wr_done) begin
                bvalid_reg <= 1'b1;
            end else if (s_bready) begin
                bvalid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (aw_take) begin
            awaddr_reg <= s_awaddr[ADDR_W-1:2];
        end
        if (w_take) begin
            wdata_reg <= s_wdata;
            wstrb_reg <= s_wstrb;
        end
    end

    // Hold the read address until the data is ready
    always @(posedge clk) begin
        if (rst) begin
            ar_full_reg <= 1'b0;
            rvalid_reg  <= 1'b0;
        end else begin
            if (ar_take) begin
                ar_full_reg <= 1'b1;
            end else if (rd_valid && rd_done) begin
                ar_full_reg <= 1'b0;
            end
            if (rd_valid && rd_done) begin
                rvalid_reg <= 1'b1;
            end else if (s_rready) begin
                rvalid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (ar_take) begin
            araddr_reg <= s_araddr[ADDR_W-1:2];
        end
        if (rd_valid && rd_done) begin
            rdata_reg <= rd_data;
        end
    end

endmodule
