// Single-port RAM wrapper
module rnv_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output wire [WIDTH-1:0]  rdata
);

`ifdef RNV_MACROS
    generate
        if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk     (clk),
                .ce_in   (ce),
                .we_in   (we),
                .addr_in (addr),
                .wd_in   (wdata),
                .rd_out  (rdata)
            );
        end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk     (clk),
                .ce_in   (ce),
                .we_in   (we),
                .addr_in (addr),
                .wd_in   (wdata),
                .rd_out  (rdata)
            );
        end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk     (clk),
                .ce_in   (ce),
                .we_in   (we),
                .addr_in (addr),
                .wd_in   (wdata),
                .rd_out  (rdata)
            );
        end else begin : g_unsupported
            rnv_ram_sp_has_no_macro_of_this_size u_missing ();
        end
    endgenerate
`else
    reg [WIDTH-1:0] mem_reg [0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    assign rdata = rdata_reg;

    // Read or write one word
    always @(posedge clk) begin
        if (ce) begin
            if (we) begin
                mem_reg[addr] <= wdata;
            end
            rdata_reg <= mem_reg[addr];
        end
    end
`endif

endmodule
