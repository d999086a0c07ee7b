// Round-robin pick over a vector
module rnv_rr_find #(
    parameter N     = 128,
    parameter IDX_W = 7
) (
    input  wire [    N-1:0] bits,
    input  wire [IDX_W-1:0] last,
    output wire             found,
    output wire [IDX_W-1:0] index
);

    wire [N-1:0] above_mask;
    wire [IDX_W-1:0] first_index;
    wire above_found;
    wire [IDX_W-1:0] above_index;

    // Mask the bits at or below the last pick
    genvar i;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_above
            localparam [IDX_W-1:0] BIT_INDEX = i;

            if (i == 0) begin : g_bottom
                assign above_mask[i] = 1'b0;
            end else begin : g_compare
                assign above_mask[i] = (BIT_INDEX > last);
            end
        end
    endgenerate

    // Take the lowest set bit above the last pick, else the lowest
    rnv_find #(
        .N    (N),
        .IDX_W(IDX_W)
    ) u_first (
        .bits (bits),
        .found(found),
        .index(first_index)
    );

    rnv_find #(
        .N    (N),
        .IDX_W(IDX_W)
    ) u_above (
        .bits (bits & above_mask),
        .found(above_found),
        .index(above_index)
    );

    assign index = above_found ? above_index : first_index;

endmodule
