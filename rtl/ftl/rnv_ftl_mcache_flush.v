// Map cache flushes and unprogrammed map units
`include "rnv_ftl_defs.vh"

module rnv_ftl_mcache_flush (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              flush_want,
    input  wire [ `RNV_FTL_STREAMS_W-1:0]    flush_streams,
    output wire                              flush_busy,
    input  wire                              pos_add,
    output wire [                     2:0]   pos_held,
    input  wire                              list_add,
    input  wire [     `RNV_FTL_SEG_W-1:0]    list_add_seg,
    input  wire [     `RNV_FTL_SEG_W-1:0]    query_seg,
    output wire                              listed,
    output wire                              mfl_req_valid,
    input  wire                              mfl_req_ready,
    output wire [ `RNV_FTL_STREAMS_W-1:0]    mfl_req_streams,
    input  wire                              mfl_done_valid
);

    localparam SEG_W  = `RNV_FTL_SEG_W;
    localparam LIST_N = 4;
    localparam CNT_W  = 3;

    integer k;

    // Segments whose newest copy may sit in an unprogrammed map page
    reg [SEG_W-1:0]              list_seg_reg [0:LIST_N-1];
    reg [LIST_N-1:0]             list_valid_reg;
    reg [LIST_N-1:0]             list_cover_reg;
    reg                          overflow_reg;
    reg                          overflow_cover_reg;

    // Positions handed to the allocator and not yet known programmed
    reg [CNT_W-1:0]              pos_open_reg;
    reg [CNT_W-1:0]              pos_flush_reg;

    // Flush request
    reg                          mfl_valid_reg;
    reg                          mfl_wait_reg;
    reg [`RNV_FTL_STREAMS_W-1:0] mfl_streams_reg;

    wire mfl_take  = mfl_valid_reg && mfl_req_ready;
    wire mfl_done  = mfl_done_valid && mfl_wait_reg;

    reg       list_hit;
    reg       list_free_found;
    reg [1:0] list_free;

    always @(*) begin
        list_hit        = overflow_reg;
        list_free_found = 1'b0;
        list_free       = 2'd0;
        for (k = LIST_N - 1; k >= 0; k = k - 1) begin
            if (list_valid_reg[k] && (list_seg_reg[k] == query_seg)) begin
                list_hit = 1'b1;
            end
            if (!list_valid_reg[k]) begin
                list_free_found = 1'b1;
                list_free       = k[1:0];
            end
        end
    end

    // Raise one flush at a time
    always @(posedge clk) begin
        if (rst) begin
            mfl_valid_reg <= 1'b0;
            mfl_wait_reg  <= 1'b0;
        end else if (!flush_busy && flush_want) begin
            mfl_valid_reg <= 1'b1;
        end else if (mfl_take) begin
            mfl_valid_reg <= 1'b0;
            mfl_wait_reg  <= 1'b1;
        end else if (mfl_done_valid) begin
            mfl_wait_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!flush_busy && flush_want) begin
            mfl_streams_reg <= flush_streams;
        end
    end

    // Mark what a flush covers when it is taken, and forget it when it is done
    always @(posedge clk) begin
        if (rst) begin
            list_valid_reg     <= {LIST_N{1'b0}};
            list_cover_reg     <= {LIST_N{1'b0}};
            overflow_reg       <= 1'b0;
            overflow_cover_reg <= 1'b0;
            pos_open_reg       <= {CNT_W{1'b0}};
            pos_flush_reg      <= {CNT_W{1'b0}};
        end else begin
            if (mfl_take) begin
                list_cover_reg     <= list_valid_reg;
                overflow_cover_reg <= overflow_reg;
                pos_flush_reg      <= pos_open_reg;
                pos_open_reg       <= {{(CNT_W - 1) {1'b0}}, pos_add};
            end else begin
                if (mfl_done) begin
                    list_cover_reg     <= {LIST_N{1'b0}};
                    overflow_cover_reg <= 1'b0;
                    pos_flush_reg      <= {CNT_W{1'b0}};
                end
                if (pos_add) begin
                    pos_open_reg <= pos_open_reg + 1'b1;
                end
            end

            if (mfl_done) begin
                list_valid_reg <= list_valid_reg & ~list_cover_reg;
                overflow_reg   <= overflow_reg && !overflow_cover_reg;
            end
            if (list_add) begin
                if (list_free_found) begin
                    list_valid_reg[list_free] <= 1'b1;
                end else begin
                    overflow_reg <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (list_add && list_free_found) begin
            list_seg_reg[list_free] <= list_add_seg;
        end
    end

    assign flush_busy      = mfl_valid_reg || mfl_wait_reg;
    assign pos_held        = pos_open_reg + pos_flush_reg;
    assign listed          = list_hit;
    assign mfl_req_valid   = mfl_valid_reg;
    assign mfl_req_streams = mfl_streams_reg;

endmodule
