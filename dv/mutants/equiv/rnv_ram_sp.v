// Single-port RAM wrapper for equivalence proofs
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

    localparam PIN_ADDR_W = 8;
    localparam PIN_W = 256;

    wire write = ce && we;
    wire [PIN_ADDR_W-1:0] access_addr;
    wire [PIN_W-1:0] access_wdata;
    wire [PIN_W-1:0] access_rdata;

    // Stop elaboration of a RAM wider than the access pins
    generate
        if ((ADDR_W > PIN_ADDR_W) || (WIDTH > PIN_W)) begin : g_too_wide
            rnv_ram_sp_wider_than_its_access_pins u_missing ();
        end
    endgenerate

    // The RAM ignores the address outside an access and the data outside a write, so both
    // are zeroed there and a proof compares only what the RAM uses
    assign access_addr = ce ? addr : {ADDR_W{1'b0}};
    assign access_wdata = write ? wdata : {WIDTH{1'b0}};

    rnv_ram_sp_access u_access (
        .clk  (clk),
        .ce   (ce),
        .we   (write),
        .addr (access_addr),
        .wdata(access_wdata),
        .rdata(access_rdata)
    );

    assign rdata = access_rdata[WIDTH-1:0];

endmodule
