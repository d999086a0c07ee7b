// Firmware event log
`include "rnv_ftl_defs.vh"

module rnv_ftl_regs_log #(
    parameter SOURCES = 5
) (
    input wire clk,
    input wire rst,

    // Event pulses, source n in field n
    input wire [                     SOURCES-1:0] evt_valid,
    input wire [      SOURCES*`RNV_FTL_EVT_W-1:0] evt_type,
    input wire [SOURCES*`RNV_FTL_EVT_VALUE_W-1:0] evt_value,

    // Log head
    input  wire                            pop,
    output wire                            head_valid,
    output wire [      `RNV_FTL_EVT_W-1:0] head_type,
    output wire [`RNV_FTL_EVT_VALUE_W-1:0] head_value,
    output wire                            overflow
);

    localparam TYPE_W = `RNV_FTL_EVT_W;
    localparam VALUE_W = `RNV_FTL_EVT_VALUE_W;
    localparam EVT_W = TYPE_W + VALUE_W;
    localparam DEPTH = 8;
    localparam PTR_W = 3;
    localparam CNT_W = PTR_W + 1;
    localparam [CNT_W-1:0] DEPTH_COUNT = DEPTH;

    reg [EVT_W-1:0] log_reg[0:DEPTH-1];
    reg [PTR_W-1:0] head_reg;
    reg [CNT_W-1:0] count_reg;
    reg overflow_reg;

    // Append every event of the cycle in source order while there is room.
    // The log takes all sources at once, so no event waits in front of it and
    // an event is lost only when the log is full.
    reg [CNT_W-1:0] rank;
    reg [CNT_W-1:0] taken;
    reg [SOURCES-1:0] keep;
    reg [PTR_W-1:0] place[0:SOURCES-1];
    wire [CNT_W-1:0] room = DEPTH_COUNT - count_reg;
    wire [PTR_W-1:0] tail = head_reg + count_reg[PTR_W-1:0];
    integer i;

    always @(*) begin
        rank = {CNT_W{1'b0}};
        for (i = 0; i < SOURCES; i = i + 1) begin
            keep[i]  = evt_valid[i] && (rank < room);
            place[i] = tail + rank[PTR_W-1:0];
            rank     = rank + {{(CNT_W - 1) {1'b0}}, evt_valid[i]};
        end
        taken = (rank < room) ? rank : room;
    end

    wire lost = (rank > room);

    always @(posedge clk) begin
        if (rst) begin
            head_reg     <= {PTR_W{1'b0}};
            count_reg    <= {CNT_W{1'b0}};
            overflow_reg <= 1'b0;
        end else begin
            if (pop) begin
                head_reg <= head_reg + 1'b1;
            end
            count_reg <= count_reg + taken - {{(CNT_W - 1) {1'b0}}, pop};
            if (pop) begin
                overflow_reg <= 1'b0;
            end else if (lost) begin
                overflow_reg <= 1'b1;
            end
        end
    end

    // Store the kept events
    integer j;
    always @(posedge clk) begin
        for (j = 0; j < SOURCES; j = j + 1) begin
            if (keep[j]) begin
                log_reg[place[j]] <= {evt_type[j*TYPE_W+:TYPE_W], evt_value[j*VALUE_W+:VALUE_W]};
            end
        end
    end

    assign head_valid = (count_reg != {CNT_W{1'b0}});
    assign head_type  = log_reg[head_reg][EVT_W-1:VALUE_W];
    assign head_value = log_reg[head_reg][VALUE_W-1:0];
    assign overflow   = overflow_reg;

endmodule
