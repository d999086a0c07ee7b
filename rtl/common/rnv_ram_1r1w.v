// Register-file wrapper, one read and one masked write port
module rnv_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire [WIDTH-1:0]  wr_mask
);

`ifdef RNV_MACROS
    generate
        if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk       (clk),
                .wclk       (clk),
                .ren_in     (rd_en),
                .raddr_in   (rd_addr),
                .rdata_out  (rd_data),
                .wen_in     (wr_en),
                .waddr_in   (wr_addr),
                .wdata_in   (wr_data),
                .wmask_in   (wr_mask)
            );
        end else begin : g_unsupported
            rnv_ram_1r1w_has_no_macro_of_this_size u_missing ();
        end
    endgenerate
`else
    reg [WIDTH-1:0] mem_reg [0:DEPTH-1];
    reg [WIDTH-1:0] rd_data_reg;

    assign rd_data = rd_data_reg;

    // Write the masked bits
    always @(posedge clk) begin
        if (wr_en) begin
            mem_reg[wr_addr] <= (mem_reg[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
    end

    // Read one word
    always @(posedge clk) begin
        if (rd_en) begin
            rd_data_reg <= mem_reg[rd_addr];
        end
    end
`endif

endmodule
