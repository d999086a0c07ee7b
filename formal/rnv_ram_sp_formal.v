// Single-port RAM model for proofs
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

    // Keep only the words of the queues under proof
    // The reduced model stays small enough for an unbounded proof. An access
    // outside the kept words fails the proof, so the cut hides no behaviour.
`ifdef RNV_FORMAL_RAM_FIRST
    localparam FIRST = `RNV_FORMAL_RAM_FIRST;
    localparam WORDS = `RNV_FORMAL_RAM_WORDS;
`else
    localparam FIRST = 0;
    localparam WORDS = DEPTH;
`endif

    reg  [WIDTH-1:0]  mem_reg     [0:WORDS-1];
    reg  [WIDTH-1:0]  rdata_reg;
    reg               rd_live_reg;
    reg               started_reg = 1'b0;

    wire [ADDR_W-1:0] index = addr - FIRST;
    wire              kept = (addr >= FIRST) && (index < WORDS);

    // Read data is unknown after a cycle without a read, as on the macro
    wire [WIDTH-1:0]  rdata_unknown;

    assign rdata = rd_live_reg ? rdata_reg : rdata_unknown;

    // Read or write one word
    always @(posedge clk) begin
        rd_live_reg <= ce && !we && kept;
        if (ce && kept) begin
            if (we) begin
                mem_reg[index] <= wdata;
            end
            rdata_reg <= mem_reg[index];
        end
    end

    // Check that no access leaves the kept words
    // The first cycle is the reset cycle of the harness, in which the store may
    // still drive an access from its unknown power-up state.
    always @(posedge clk) begin
        started_reg <= 1'b1;
        if (started_reg && ce) begin
            a_ram_in_range : assert (kept);
        end
    end

endmodule
