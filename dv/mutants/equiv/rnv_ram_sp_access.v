// Single-port RAM access pins
module rnv_ram_sp_access (
    input  wire         clk,
    input  wire         ce,
    input  wire         we,
    input  wire [  7:0] addr,
    input  wire [255:0] wdata,
    output wire [255:0] rdata
);

endmodule
