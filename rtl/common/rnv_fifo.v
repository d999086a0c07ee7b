// Synchronous FIFO
module rnv_fifo #(
    parameter WIDTH     = 8,
    parameter DEPTH_LOG = 2
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               clear,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [WIDTH-1:0]   in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [WIDTH-1:0]   out_data,
    output wire [DEPTH_LOG:0] count
);

    localparam DEPTH = 1 << DEPTH_LOG;
    localparam [DEPTH_LOG:0] FULL_COUNT = DEPTH;

    reg [WIDTH-1:0]     mem_reg [0:DEPTH-1];
    reg [DEPTH_LOG-1:0] wr_ptr_reg;
    reg [DEPTH_LOG-1:0] rd_ptr_reg;
    reg [DEPTH_LOG:0]   count_reg;
    reg                 live_reg;

    wire push = in_valid && in_ready;
    wire pop  = out_valid && out_ready;

    assign in_ready  = live_reg && (count_reg != FULL_COUNT);
    assign out_valid = live_reg && (count_reg != 0);
    assign out_data  = mem_reg[rd_ptr_reg];
    assign count     = count_reg;

    // Track pointers and fill level
    always @(posedge clk) begin
        if (rst || clear) begin
            wr_ptr_reg <= {DEPTH_LOG{1'b0}};
            rd_ptr_reg <= {DEPTH_LOG{1'b0}};
            count_reg  <= {(DEPTH_LOG + 1) {1'b0}};
            live_reg   <= !rst;
        end else begin
            live_reg <= 1'b1;
            if (push) begin
                wr_ptr_reg <= wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
            count_reg <= count_reg + {{DEPTH_LOG{1'b0}}, push} - {{DEPTH_LOG{1'b0}}, pop};
        end
    end

    // Store entries
    always @(posedge clk) begin
        if (push) begin
            mem_reg[wr_ptr_reg] <= in_data;
        end
    end

endmodule
