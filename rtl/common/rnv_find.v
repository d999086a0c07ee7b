// Lowest set bit of a vector
module rnv_find #(
    parameter N     = 128,
    parameter IDX_W = 7
) (
    input  wire [    N-1:0] bits,
    output wire             found,
    output wire [IDX_W-1:0] index
);

    // Node k has children 2k and 2k+1, leaves sit at N to 2N-1
    wire [          2*N-1:1] node_any;
    wire [2*N*IDX_W-1:IDX_W] node_index;

    genvar k;

    // Load the leaves
    generate
        for (k = 0; k < N; k = k + 1) begin : g_leaf
            localparam [IDX_W-1:0] LEAF_INDEX = k;

            assign node_any[N+k]                  = bits[k];
            assign node_index[(N+k)*IDX_W+:IDX_W] = LEAF_INDEX;
        end
    endgenerate

    // Prefer the lower half at every node
    generate
        for (k = 1; k < N; k = k + 1) begin : g_node
            assign node_any[k] = node_any[2*k] | node_any[2*k+1];
            assign node_index[k*IDX_W+:IDX_W]  = node_any[2*k]
                                               ? node_index[2*k*IDX_W+:IDX_W]
                                               : node_index[(2*k+1)*IDX_W+:IDX_W];
        end
    endgenerate

    assign found = node_any[1];
    assign index = node_index[IDX_W+:IDX_W];

endmodule
