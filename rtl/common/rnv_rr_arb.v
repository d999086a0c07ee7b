// Round-robin arbiter
module rnv_rr_arb #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [N-1:0]     req,
    input  wire             advance,
    output reg  [N-1:0]     grant,
    output reg  [IDX_W-1:0] grant_idx,
    output wire             grant_valid
);

    reg  [N-1:0] mask_reg;
    wire [N-1:0] req_masked = req & mask_reg;
    wire [N-1:0] pick_from  = (|req_masked) ? req_masked : req;

    integer i;

    assign grant_valid = |req;

    // Pick the lowest request at or above the pointer
    always @(*) begin
        grant     = {N{1'b0}};
        grant_idx = {IDX_W{1'b0}};
        for (i = N - 1; i >= 0; i = i - 1) begin
            if (pick_from[i]) begin
                grant     = {N{1'b0}};
                grant[i]  = 1'b1;
                grant_idx = i[IDX_W-1:0];
            end
        end
    end

    // Move the pointer past the winner
    always @(posedge clk) begin
        if (rst) begin
            mask_reg <= {N{1'b1}};
        end else if (advance && grant_valid) begin
            mask_reg <= ~((grant << 1) - {{(N - 1) {1'b0}}, 1'b1}) & ~grant;
        end
    end

endmodule
