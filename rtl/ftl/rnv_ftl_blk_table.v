// Superblock table, four single-port banks
`include "rnv_ftl_defs.vh"

module rnv_ftl_blk_table (
    input  wire                      clk,
    input  wire                      ce,
    input  wire                      we,
    input  wire [ `RNV_FTL_SB_W-1:0] addr,
    input  wire [`RNV_FTL_SBE_W-1:0] wdata,
    output wire [`RNV_FTL_SBE_W-1:0] rdata
);

    localparam BANKS = 4;
    localparam ROW_W = `RNV_FTL_SB_W - 2;

    wire [1:0] bank = addr[`RNV_FTL_SB_W-1:ROW_W];
    wire [`RNV_FTL_SBE_W-1:0] bank_rdata[0:BANKS-1];

    reg [1:0] bank_reg;

    // Remember the bank of the last access
    always @(posedge clk) begin
        if (ce) begin
            bank_reg <= bank;
        end
    end

    assign rdata = bank_rdata[bank_reg];

    genvar i;
    generate
        for (i = 0; i < BANKS; i = i + 1) begin : g_bank
            localparam [1:0] BANK_ID = i;

            rnv_ram_sp #(
                .DEPTH (256),
                .WIDTH (`RNV_FTL_SBE_W),
                .ADDR_W(ROW_W)
            ) u_ram (
                .clk  (clk),
                .ce   (ce && (bank == BANK_ID)),
                .we   (we),
                .addr (addr[ROW_W-1:0]),
                .wdata(wdata),
                .rdata(bank_rdata[i])
            );
        end
    endgenerate

endmodule
