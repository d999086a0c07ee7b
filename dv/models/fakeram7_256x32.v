// Simulation model of the fakeram7_256x32 macro
module fakeram7_256x32 (
    input  wire           clk,
    input  wire           ce_in,
    input  wire           we_in,
    input  wire [8-1:0]  addr_in,
    input  wire [32-1:0] wd_in,
    output reg  [32-1:0] rd_out
);

    reg [32-1:0] mem [0:256-1];

    // Read data is only defined after an access, as in the macro's timing model
    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in) begin
                mem[addr_in] <= wd_in;
            end
            rd_out <= mem[addr_in];
        end else begin
            rd_out <= {32{1'bx}};
        end
    end

endmodule
