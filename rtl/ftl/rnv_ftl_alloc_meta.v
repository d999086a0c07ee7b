// FTL allocator slot metadata
`include "rnv_ftl_defs.vh"

module rnv_ftl_alloc_meta (
    input wire clk,

    // Name and stream, written at the grant
    input wire                         grant,
    input wire [  `RNV_FTL_SLOT_W-1:0] grant_slot,
    input wire [`RNV_FTL_STREAM_W-1:0] grant_stream,
    input wire [                 31:0] grant_name,

    // Sequence numbers, written at each stream's decision
    input wire [                  2:0] pos_valid,
    input wire [3*`RNV_FTL_SLOT_W-1:0] pos_slots,
    input wire [ 3*`RNV_FTL_SEQ_W-1:0] pos_seqs,

    // Metadata read for the flash scheduler, the cycle after
    input  wire                       meta_rd_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] meta_rd_slot,
    output wire [`RNV_FTL_META_W-1:0] meta_rd_data
);

    localparam NUM_STREAMS = 3;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam SEQ_W = `RNV_FTL_SEQ_W;
    localparam STREAM_W = `RNV_FTL_STREAM_W;
    localparam RAM_DEPTH = 128;
    localparam RAM_ADDR_W = 7;
    localparam RAM_W = 64;
    localparam [STREAM_W-1:0] S_GC = `RNV_FTL_STREAM_GC;
    localparam [STREAM_W-1:0] S_MAP = `RNV_FTL_STREAM_MAP;

    wire [RAM_ADDR_W-1:0] rd_addr = {{(RAM_ADDR_W - SLOT_W) {1'b0}}, meta_rd_slot};

    // Keep the name and stream of each slot, leaving the top bits of a row spare
    /* verilator lint_off UNUSEDSIGNAL */
    wire [RAM_W-1:0] name_row;
    wire [RAM_W-1:0] seq_row[0:NUM_STREAMS-1];
    /* verilator lint_on UNUSEDSIGNAL */

    rnv_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH (RAM_W),
        .ADDR_W(RAM_ADDR_W)
    ) u_name (
        .clk    (clk),
        .rd_en  (meta_rd_valid),
        .rd_addr(rd_addr),
        .rd_data(name_row),
        .wr_en  (grant),
        .wr_addr({{(RAM_ADDR_W - SLOT_W) {1'b0}}, grant_slot}),
        .wr_data({{(RAM_W - 32 - STREAM_W) {1'b0}}, grant_stream, grant_name}),
        .wr_mask({RAM_W{1'b1}})
    );

    // One sequence memory per stream, since all three may decide in one cycle
    genvar s;
    generate
        for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_seq
            rnv_ram_1r1w #(
                .DEPTH (RAM_DEPTH),
                .WIDTH (RAM_W),
                .ADDR_W(RAM_ADDR_W)
            ) u_seq (
                .clk    (clk),
                .rd_en  (meta_rd_valid),
                .rd_addr(rd_addr),
                .rd_data(seq_row[s]),
                .wr_en  (pos_valid[s]),
                .wr_addr({{(RAM_ADDR_W - SLOT_W) {1'b0}}, pos_slots[s*SLOT_W+:SLOT_W]}),
                .wr_data({{(RAM_W - SEQ_W) {1'b0}}, pos_seqs[s*SEQ_W+:SEQ_W]}),
                .wr_mask({RAM_W{1'b1}})
            );
        end
    endgenerate

    // Assemble the metadata of the slot's stream
    wire [STREAM_W-1:0] stream = name_row[32+:STREAM_W];
    wire [SEQ_W-1:0] seq = (stream == S_MAP) ? seq_row[2][SEQ_W-1:0]
                         : (stream == S_GC) ? seq_row[1][SEQ_W-1:0]
                         : seq_row[0][SEQ_W-1:0];
    wire [`RNV_FTL_KIND_W-1:0] kind = (stream == S_MAP) ? `RNV_FTL_KIND_MAP : `RNV_FTL_KIND_DATA;

    assign meta_rd_data = {kind, seq, name_row[31:0]};

endmodule
