// FTL allocator flushes
`include "rnv_ftl_defs.vh"

module rnv_ftl_alloc_flush #(
    parameter NUM_ENTRIES = 8
) (
    input wire clk,
    input wire rst,
    input wire live,

    // Requests of the three ports, host, GC and map
    input  wire [                     2:0] req_valid,
    output wire [                     2:0] req_ready,
    input  wire [3*`RNV_FTL_STREAMS_W-1:0] req_streams,
    output wire [                     2:0] done_valid,

    // Page-table entries not yet programmed, and the stream of each
    input wire [                  NUM_ENTRIES-1:0] ent_open,
    input wire [NUM_ENTRIES*`RNV_FTL_STREAM_W-1:0] ent_streams,

    // Pads for the open pages of the flushed streams
    input  wire [2:0] filling,
    input  wire [2:0] pad_now,
    output wire [2:0] pad_want,
    output wire [2:0] active
);

    localparam NUM_PORTS = 3;
    localparam STREAMS_W = `RNV_FTL_STREAMS_W;
    localparam STREAM_W = `RNV_FTL_STREAM_W;

    reg [NUM_PORTS-1:0] taken_reg;
    reg [NUM_PORTS-1:0] active_reg;
    reg [NUM_PORTS-1:0] done_reg;
    reg [NUM_PORTS-1:0] pad_want_reg;
    reg [STREAMS_W-1:0] streams_reg[0:NUM_PORTS-1];
    reg [NUM_ENTRIES-1:0] mask_reg[0:NUM_PORTS-1];

    assign req_ready = ~taken_reg & ~active_reg & {NUM_PORTS{live}};

    function automatic names_stream;
        input [STREAMS_W-1:0] streams;
        input [STREAM_W-1:0] stream;
        begin
            case (stream)
                `RNV_FTL_STREAM_HOST: names_stream = streams[0];
                `RNV_FTL_STREAM_GC: names_stream = streams[1];
                `RNV_FTL_STREAM_MAP: names_stream = streams[2];
                default: names_stream = 1'b0;
            endcase
        end
    endfunction

    // Snapshot the open pages of the named streams
    reg [NUM_ENTRIES-1:0] snap[0:NUM_PORTS-1];
    reg [NUM_PORTS-1:0] pad_request;
    integer n;
    integer e;

    always @(*) begin
        pad_request = {NUM_PORTS{1'b0}};
        for (n = 0; n < NUM_PORTS; n = n + 1) begin
            for (e = 0; e < NUM_ENTRIES; e = e + 1) begin
                snap[n][e] = ent_open[e] && names_stream(streams_reg[n], ent_streams[e*STREAM_W+:STREAM_W]);
            end
            if (taken_reg[n]) begin
                pad_request = pad_request | streams_reg[n];
            end
        end
    end

    // Finish when every page of the snapshot is programmed
    always @(posedge clk) begin
        if (rst) begin
            taken_reg <= {NUM_PORTS{1'b0}};
            active_reg <= {NUM_PORTS{1'b0}};
            done_reg <= {NUM_PORTS{1'b0}};
            pad_want_reg <= {NUM_PORTS{1'b0}};
        end else begin
            taken_reg <= req_valid & req_ready;
            for (n = 0; n < NUM_PORTS; n = n + 1) begin
                done_reg[n] <= active_reg[n] && ((mask_reg[n] & ent_open) == {NUM_ENTRIES{1'b0}});
                if (taken_reg[n]) begin
                    active_reg[n] <= 1'b1;
                end else if (done_reg[n]) begin
                    active_reg[n] <= 1'b0;
                end
            end
            pad_want_reg <= (pad_want_reg & filling & ~pad_now) | pad_request;
        end
        for (n = 0; n < NUM_PORTS; n = n + 1) begin
            if (req_valid[n] && req_ready[n]) begin
                streams_reg[n] <= req_streams[n*STREAMS_W+:STREAMS_W];
            end
            if (taken_reg[n]) begin
                mask_reg[n] <= snap[n];
            end else begin
                mask_reg[n] <= mask_reg[n] & ent_open;
            end
        end
    end

    // A done is a pulse, so the active flag falls with it
    assign done_valid = done_reg & active_reg & {NUM_PORTS{live}};
    assign pad_want = pad_want_reg;
    assign active = active_reg;

endmodule
