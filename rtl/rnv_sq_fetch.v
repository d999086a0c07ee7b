// SQ arbiter and fetch
`include "rnv_defs.vh"

module rnv_sq_fetch (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_clear,
    input  wire                      fetch_en_admin,
    input  wire                      fetch_en_io,
    input  wire [               2:0] cfg_arb_burst,
    input  wire [    `RNV_NUM_Q-1:0] sq_ready,
    input  wire [               2:0] rsv_avail,
    input  wire [               2:0] rsv_avail_io,
    output wire                      rsv_valid,
    output wire [               2:0] rsv_count,
    output wire                      unrsv_valid,
    output wire [               2:0] unrsv_count,
    output wire                      claim_valid,
    input  wire                      claim_ready,
    output wire [    `RNV_QID_W-1:0] claim_sqid,
    output wire [               2:0] claim_count,
    input  wire                      claim_rsp_valid,
    input  wire [               2:0] claim_rsp_count,
    input  wire [   `RNV_ADDR_W-1:0] claim_rsp_addr,
    output wire                      consume_valid,
    input  wire                      consume_ready,
    output wire [    `RNV_QID_W-1:0] consume_sqid,
    output wire [               2:0] consume_count,
    input  wire                      consume_rsp_valid,
    output wire                      fetch_ar_valid,
    input  wire                      fetch_ar_ready,
    output wire [   `RNV_ADDR_W-1:0] fetch_ar_addr,
    output wire [`RNV_AXI_LEN_W-1:0] fetch_ar_len,
    input  wire                      fetch_r_valid,
    output wire                      fetch_r_ready,
    input  wire [   `RNV_DATA_W-1:0] fetch_r_data,
    input  wire [               1:0] fetch_r_resp,
    input  wire                      fetch_r_last,
    output wire                      fbeat_valid,
    output wire [    `RNV_QID_W-1:0] fbeat_sqid,
    output wire                      fbeat_half,
    output wire [   `RNV_DATA_W-1:0] fbeat_data,
    output wire                      fbeat_drop,
    output wire                      cons_done_valid,
    output wire [               2:0] cons_done_count,
    output wire                      fetch_fatal,
    output wire                      io_ar_pending,
    output wire                      io_fetch_open
);

    localparam COUNT_W = 3;
    localparam ENTRIES_PER_READ = 3'd4;
    localparam READS_MAX = 3'd4;
    localparam READ_FIFO_LOG = 2;
    localparam READ_INFO_W = `RNV_QID_W + COUNT_W;
    localparam BURST_W = 7;
    localparam BURST_UNLIMITED = 3'd7;

    // Arbitration and burst state
    reg burst_open_reg;
    reg burst_unlimited_reg;
    reg [BURST_W-1:0] burst_left_reg;
    reg [`RNV_QID_W-1:0] current_sq_reg;

    // Claim state
    reg claim_valid_reg;
    reg claim_wait_reg;
    reg settle_reg;
    reg [`RNV_QID_W-1:0] claim_sqid_reg;
    reg [COUNT_W-1:0] claim_count_reg;
    reg rsv_valid_reg;
    reg [COUNT_W-1:0] rsv_count_reg;
    reg unrsv_valid_reg;
    reg [COUNT_W-1:0] unrsv_count_reg;

    // Read request state
    reg ar_valid_reg;
    reg [`RNV_ADDR_W-1:0] ar_addr_reg;
    reg [`RNV_AXI_LEN_W-1:0] ar_len_reg;
    reg [COUNT_W-1:0] reads_open_reg;

    // Beat state
    reg live_reg;
    reg half_reg;
    reg read_error_reg;
    reg fatal_seen_reg;
    reg fatal_valid_reg;
    reg fbeat_valid_reg;
    reg [`RNV_QID_W-1:0] fbeat_sqid_reg;
    reg fbeat_half_reg;
    reg fbeat_drop_reg;
    reg [`RNV_DATA_W-1:0] fbeat_data_reg;

    // Consume state
    reg consume_wait_reg;
    reg [COUNT_W-1:0] consume_pending_reg;
    reg cons_done_valid_reg;
    reg [COUNT_W-1:0] cons_done_count_reg;

    // I/O reads between address and last beat
    reg [COUNT_W-1:0] io_reads_reg;

    wire clear = rst || ctl_clear;

    // Status nets for the bound checker, which lint cannot see (of the grant, the
    // logic reads only the admin bit)
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`RNV_NUM_Q-1:0] arb_grant;
    wire read_fifo_in_ready;
    wire read_head_valid;
    wire [READ_FIFO_LOG:0] read_fifo_count;
    wire consume_fifo_in_ready;
    wire [READ_FIFO_LOG:0] consume_fifo_count;
    wire [COUNT_W-1:0] head_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Eligible queues, I/O SQs only while tags are left for them
    wire io_tags = (rsv_avail_io != 3'd0);
    wire [`RNV_NUM_Q-1:0] enable_mask = {
        {(`RNV_NUM_Q - 1) {fetch_en_io && io_tags}}, fetch_en_admin
    };
    wire [`RNV_NUM_Q-1:0] eligible = sq_ready & enable_mask;
    wire [(1 << `RNV_QID_W)-1:0] eligible_padded = {
        {((1 << `RNV_QID_W) - `RNV_NUM_Q) {1'b0}}, eligible
    };
    wire current_eligible = eligible_padded[current_sq_reg];

    wire [`RNV_QID_W-1:0] arb_grant_idx;
    wire arb_grant_valid;
    wire arb_advance;

    rnv_rr_arb #(
        .N    (`RNV_NUM_Q),
        .IDX_W(`RNV_QID_W)
    ) u_arb (
        .clk        (clk),
        .rst        (clear),
        .req        (eligible),
        .advance    (arb_advance),
        .grant      (arb_grant),
        .grant_idx  (arb_grant_idx),
        .grant_valid(arb_grant_valid)
    );

    // Keep the current queue while its burst lasts
    wire burst_has_room = burst_unlimited_reg || (burst_left_reg != {BURST_W{1'b0}});
    wire hold_burst = burst_open_reg && current_eligible && burst_has_room;

    // Limit the claim by the burst
    reg [COUNT_W-1:0] burst_room;
    always @(*) begin
        if (hold_burst) begin
            if (burst_unlimited_reg || (burst_left_reg >= {{(BURST_W - COUNT_W) {1'b0}}, ENTRIES_PER_READ})) begin
                burst_room = ENTRIES_PER_READ;
            end else begin
                burst_room = burst_left_reg[COUNT_W-1:0];
            end
        end else begin
            case (cfg_arb_burst)
                3'd0:    burst_room = 3'd1;
                3'd1:    burst_room = 3'd2;
                default: burst_room = ENTRIES_PER_READ;
            endcase
        end
    end

    // Limit the claim by free reservations of the picked queue's kind
    wire pick_admin = hold_burst ? (current_sq_reg == {`RNV_QID_W{1'b0}}) : arb_grant[0];
    wire [COUNT_W-1:0] pick_avail = pick_admin ? rsv_avail : rsv_avail_io;
    wire [COUNT_W-1:0] rsv_room = (pick_avail > ENTRIES_PER_READ) ? ENTRIES_PER_READ : pick_avail;
    wire [COUNT_W-1:0] claim_amount = (rsv_room < burst_room) ? rsv_room : burst_room;

    // Decide the next claim
    wire claim_busy = claim_valid_reg || claim_wait_reg || settle_reg;
    wire claim_start = live_reg && !claim_busy && !fatal_seen_reg && !ar_valid_reg &&
                       (reads_open_reg < READS_MAX) && (pick_avail != 3'd0) &&
                       (hold_burst || arb_grant_valid);
    wire [`RNV_QID_W-1:0] pick_sq = hold_burst ? current_sq_reg : arb_grant_idx;

    assign arb_advance = claim_start && !hold_burst;

    // Take the claim response
    wire claim_done = claim_wait_reg && claim_rsp_valid;
    wire claim_granted = claim_done && (claim_rsp_count != 3'd0);
    wire [COUNT_W-1:0] unrsv_amount = claim_count_reg - claim_rsp_count;
    wire [7:0] ar_beats = {4'd0, claim_rsp_count, 1'b0} - 8'd1;

    // Retire reads
    wire consume_fifo_valid;
    wire consume_take = consume_valid && consume_ready;
    wire beat_take = fetch_r_valid && fetch_r_ready;
    wire beat_error = (fetch_r_resp != `RNV_RESP_OKAY);
    wire read_error = read_error_reg || beat_error;
    wire read_end = beat_take && fetch_r_last;
    wire read_fail = read_end && read_error;
    wire [COUNT_W-1:0] reads_after = reads_open_reg + {2'd0, claim_granted} -
                                     {2'd0, consume_take} - {2'd0, read_fail};

    // Step the claim sequence
    always @(posedge clk) begin
        if (clear) begin
            claim_valid_reg     <= 1'b0;
            claim_wait_reg      <= 1'b0;
            settle_reg          <= 1'b0;
            rsv_valid_reg       <= 1'b0;
            unrsv_valid_reg     <= 1'b0;
            ar_valid_reg        <= 1'b0;
            reads_open_reg      <= {COUNT_W{1'b0}};
            burst_open_reg      <= 1'b0;
            burst_unlimited_reg <= 1'b0;
            burst_left_reg      <= {BURST_W{1'b0}};
            current_sq_reg      <= {`RNV_QID_W{1'b0}};
        end else begin
            rsv_valid_reg   <= claim_start;
            unrsv_valid_reg <= claim_done && (unrsv_amount != 3'd0);
            settle_reg      <= claim_done;
            reads_open_reg  <= reads_after;

            if (claim_start) begin
                claim_valid_reg <= 1'b1;
            end else if (claim_ready) begin
                claim_valid_reg <= 1'b0;
            end

            if (claim_valid_reg && claim_ready) begin
                claim_wait_reg <= 1'b1;
            end else if (claim_rsp_valid) begin
                claim_wait_reg <= 1'b0;
            end

            if (claim_granted) begin
                ar_valid_reg <= 1'b1;
            end else if (fetch_ar_ready) begin
                ar_valid_reg <= 1'b0;
            end

            // Open a burst on a new queue
            if (arb_advance) begin
                current_sq_reg      <= arb_grant_idx;
                burst_open_reg      <= 1'b1;
                burst_unlimited_reg <= (cfg_arb_burst == BURST_UNLIMITED);
                burst_left_reg      <= {{(BURST_W - 1) {1'b0}}, 1'b1} << cfg_arb_burst;
            end else if (claim_done) begin
                burst_left_reg <= burst_left_reg - {{(BURST_W - COUNT_W) {1'b0}}, claim_rsp_count};
                if (claim_rsp_count == 3'd0) begin
                    burst_open_reg <= 1'b0;
                end
            end
        end
    end

    // Register claim and read payloads
    always @(posedge clk) begin
        if (claim_start) begin
            claim_sqid_reg  <= pick_sq;
            claim_count_reg <= claim_amount;
            rsv_count_reg   <= claim_amount;
        end
        if (claim_done) begin
            unrsv_count_reg <= unrsv_amount;
        end
        if (claim_granted) begin
            ar_addr_reg <= claim_rsp_addr;
            ar_len_reg  <= ar_beats;
        end
    end

    // Track reads in flight
    wire [READ_INFO_W-1:0] read_head;

    rnv_fifo #(
        .WIDTH    (READ_INFO_W),
        .DEPTH_LOG(READ_FIFO_LOG)
    ) u_read_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (claim_granted),
        .in_ready (read_fifo_in_ready),
        .in_data  ({claim_sqid_reg, claim_rsp_count}),
        .out_valid(read_head_valid),
        .out_ready(read_end),
        .out_data (read_head),
        .count    (read_fifo_count)
    );

    wire [`RNV_QID_W-1:0] head_sqid = read_head[READ_INFO_W-1:COUNT_W];

    assign head_count = read_head[COUNT_W-1:0];

    // Count I/O reads in flight
    wire claim_io = (claim_sqid_reg != {`RNV_QID_W{1'b0}});
    wire head_io = (head_sqid != {`RNV_QID_W{1'b0}});

    always @(posedge clk) begin
        if (clear) begin
            io_reads_reg <= {COUNT_W{1'b0}};
        end else begin
            io_reads_reg <= io_reads_reg + {2'd0, claim_granted && claim_io} - {2'd0, read_end && head_io};
        end
    end

    // Forward beats and mark dropped entries
    always @(posedge clk) begin
        if (clear) begin
            live_reg        <= !rst;
            half_reg        <= 1'b0;
            read_error_reg  <= 1'b0;
            fatal_seen_reg  <= 1'b0;
            fatal_valid_reg <= 1'b0;
            fbeat_valid_reg <= 1'b0;
        end else begin
            live_reg        <= 1'b1;
            fbeat_valid_reg <= beat_take;
            fatal_valid_reg <= beat_take && beat_error && !fatal_seen_reg;
            if (beat_take) begin
                half_reg       <= !half_reg && !fetch_r_last;
                read_error_reg <= read_error && !fetch_r_last;
                if (beat_error) begin
                    fatal_seen_reg <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (beat_take) begin
            fbeat_sqid_reg <= head_sqid;
            fbeat_half_reg <= half_reg;
            fbeat_drop_reg <= half_reg && read_error;
            fbeat_data_reg <= fetch_r_data;
        end
    end

    // Queue consumes of clean reads
    wire [READ_INFO_W-1:0] consume_head;
    wire                   consume_push = read_end && !read_error;

    rnv_fifo #(
        .WIDTH    (READ_INFO_W),
        .DEPTH_LOG(READ_FIFO_LOG)
    ) u_consume_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (consume_push),
        .in_ready (consume_fifo_in_ready),
        .in_data  (read_head),
        .out_valid(consume_fifo_valid),
        .out_ready(consume_take),
        .out_data (consume_head),
        .count    (consume_fifo_count)
    );

    // Issue one consume at a time
    always @(posedge clk) begin
        if (clear) begin
            consume_wait_reg    <= 1'b0;
            cons_done_valid_reg <= 1'b0;
        end else begin
            cons_done_valid_reg <= consume_wait_reg && consume_rsp_valid;
            if (consume_take) begin
                consume_wait_reg <= 1'b1;
            end else if (consume_rsp_valid) begin
                consume_wait_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (consume_take) begin
            consume_pending_reg <= consume_head[COUNT_W-1:0];
        end
        if (consume_rsp_valid) begin
            cons_done_count_reg <= consume_pending_reg;
        end
    end

    // Drive outputs
    assign rsv_valid       = rsv_valid_reg;
    assign rsv_count       = rsv_count_reg;
    assign unrsv_valid     = unrsv_valid_reg;
    assign unrsv_count     = unrsv_count_reg;
    assign claim_valid     = claim_valid_reg;
    assign claim_sqid      = claim_sqid_reg;
    assign claim_count     = claim_count_reg;
    assign consume_valid   = consume_fifo_valid && !consume_wait_reg;
    assign consume_sqid    = consume_head[READ_INFO_W-1:COUNT_W];
    assign consume_count   = consume_head[COUNT_W-1:0];
    assign fetch_ar_valid  = ar_valid_reg;
    assign fetch_ar_addr   = ar_addr_reg;
    assign fetch_ar_len    = ar_len_reg;
    assign fetch_r_ready   = live_reg && !ctl_clear;
    assign fbeat_valid     = fbeat_valid_reg;
    assign fbeat_sqid      = fbeat_sqid_reg;
    assign fbeat_half      = fbeat_half_reg;
    assign fbeat_data      = fbeat_data_reg;
    assign fbeat_drop      = fbeat_drop_reg;
    assign cons_done_valid = cons_done_valid_reg;
    assign cons_done_count = cons_done_count_reg;
    assign fetch_fatal     = fatal_valid_reg;

    // Report I/O claims that have not yet issued their read, and I/O reads in flight
    assign io_ar_pending   = claim_io && (claim_valid_reg || claim_wait_reg || ar_valid_reg);
    assign io_fetch_open   = io_ar_pending || (io_reads_reg != {COUNT_W{1'b0}});

endmodule
