// FTL tag context, unit counts and dones
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_tags (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            abort_start,
    input  wire                            aborting,
    input  wire                            new_valid,
    output wire                            new_ready,
    input  wire [    `RNV_FTL_TAG_W-1:0]   new_tag,
    input  wire [                   1:0]   new_kind,
    input  wire [    `RNV_FTL_LPN_W-1:0]   new_lpn,
    input  wire [   `RNV_FTL_SECT_W-1:0]   new_first,
    input  wire [   `RNV_FTL_SECT_W-1:0]   new_last,
    input  wire [  `RNV_FTL_CHUNK_W-1:0]   new_last_chunk,
    input  wire                            new_fua,
    input  wire [                   2:0]   new_status,
    input  wire                            new_done,
    input  wire                            new_flush,
    input  wire                            chk_hold,
    input  wire                            chk_sink,
    input  wire                            drop_valid,
    input  wire [    `RNV_FTL_TAG_W-1:0]   drop_tag,
    input  wire                            chk_req_valid,
    output wire                            chk_req_ready,
    input  wire [    `RNV_FTL_TAG_W-1:0]   chk_req_tag,
    input  wire [  `RNV_FTL_CHUNK_W-1:0]   chk_req_chunk,
    output wire                            chk_rsp_valid,
    output wire                            chk_rsp_keep,
    output wire [   `RNV_FTL_SECT_W-1:0]   chk_rsp_first,
    output wire [`RNV_FTL_SECT_CNT_W-1:0]  chk_rsp_count,
    output wire [    `RNV_FTL_TAG_W-1:0]   chk_tag,
    output wire [  `RNV_FTL_CHUNK_W-1:0]   chk_chunk,
    output wire                            chk_partial,
    output wire                            ctx_busy,
    input  wire                            ctx_rd_valid,
    input  wire [    `RNV_FTL_TAG_W-1:0]   ctx_rd_tag,
    output wire [    `RNV_FTL_LPN_W-1:0]   ctx_rd_lpn,
    output wire [   `RNV_FTL_SECT_W-1:0]   ctx_rd_first,
    output wire [   `RNV_FTL_SECT_W-1:0]   ctx_rd_last,
    output wire [  `RNV_FTL_CHUNK_W-1:0]   ctx_rd_last_chunk,
    input  wire                            fin_valid,
    output wire                            fin_ready,
    input  wire [    `RNV_FTL_TAG_W-1:0]   fin_tag,
    input  wire [                   1:0]   fin_status,
    output wire                            m_media_done_valid,
    input  wire                            m_media_done_ready,
    output wire [    `RNV_FTL_TAG_W-1:0]   m_media_done_tag,
    output wire [  `RNV_FTL_STATUS_W-1:0]  m_media_done_status,
    output wire                            hfl_req_valid,
    input  wire                            hfl_req_ready,
    output wire [ `RNV_FTL_STREAMS_W-1:0]  hfl_req_streams,
    input  wire                            hfl_done_valid,
    output wire                            flush_queue_room,
    output wire                            tags_idle
);

    localparam NUM_TAGS = `RNV_FTL_NUM_TAGS;
    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam LPN_W = `RNV_FTL_LPN_W;
    localparam SECT_W = `RNV_FTL_SECT_W;
    localparam SECT_CNT_W = `RNV_FTL_SECT_CNT_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam STATUS_W = `RNV_FTL_STATUS_W;
    localparam WORD_W = 64;
    localparam ADDR_W = 7;
    localparam FLUSH_LOG = 3;
    localparam [FLUSH_LOG+1:0] FLUSH_DEPTH = 1 << FLUSH_LOG;
    localparam COUNT_W = TAG_W + 1;

    // Command kinds in the context
    localparam [1:0] KIND_WRITE = 2'd2;

    // Status codes, the done status comes from the code
    localparam [2:0] CODE_OK = 3'd0;
    localparam [2:0] CODE_UNRECOVERED = 3'd1;
    localparam [2:0] CODE_WRITE_FAULT = 3'd2;
    localparam [2:0] CODE_INTERNAL = 3'd3;
    localparam [2:0] CODE_INVALID_OPC = 3'd4;
    localparam [2:0] CODE_INVALID_NS = 3'd5;
    localparam [2:0] CODE_LBA_RANGE = 3'd6;

    // Static context word: kind, epoch, LPN, first and last sector, last chunk
    localparam A_KIND = 0;
    localparam A_EPOCH = 2;
    localparam A_LPN = 3;
    localparam A_FIRST = A_LPN + LPN_W;
    localparam A_LAST = A_FIRST + SECT_W;
    localparam A_LAST_CHUNK = A_LAST + SECT_W;

    // Count word: units left, status code, FUA
    localparam B_LEFT = 0;
    localparam B_CODE = CHUNK_W;
    localparam B_FUA = CHUNK_W + 3;

    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};
    localparam [CHUNK_W-1:0] CHUNK_ONE = {{(CHUNK_W - 1) {1'b0}}, 1'b1};
    localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

    reg                  live_reg;
    reg                  epoch_reg;

    wire open = live_reg && !rst;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Drop every tag at an abort by moving to the next epoch
    always @(posedge clk) begin
        if (rst) begin
            epoch_reg <= 1'b0;
        end else if (abort_start) begin
            epoch_reg <= !epoch_reg;
        end
    end

    // Static context, read by chk first and by the unit scheduler
    reg              chk_busy_reg;
    reg              chk_read_reg;
    reg              chk_sink_reg;
    reg [ TAG_W-1:0] chk_tag_reg;
    reg [CHUNK_W-1:0] chk_chunk_reg;

    wire chk_take = chk_req_valid && chk_req_ready;
    wire [WORD_W-1:0] a_rd_data;
    wire [WORD_W-1:0] a_wr_data;
    wire new_take = new_valid && new_ready;

    // A chunk can arrive while its Write is still in the checks; its chk waits for them.
    // A chunk of any other command in the checks is sunk, because its row still holds the
    // tag's previous command.
    assign chk_req_ready = open && !chk_busy_reg && !chk_hold;
    assign ctx_busy = chk_take;

    assign a_wr_data = {{(WORD_W - A_LAST_CHUNK - CHUNK_W) {1'b0}}, new_last_chunk, new_last, new_first,
                        new_lpn, epoch_reg, new_kind};

    // Clear the kind of the tag in the checks through an abort. A Write dropped there never
    // wrote its row, and a packet of it that ends after the request falls would otherwise be
    // kept against the tag's previous command. Only the kind is written, so live units keep
    // their fields for the abort steps.
    localparam [WORD_W-1:0] KIND_MASK = {{(WORD_W - 2) {1'b0}}, 2'b11} << A_KIND;

    rnv_ram_1r1w #(
        .DEPTH (NUM_TAGS),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
    ) u_static (
        .clk    (clk),
        .rd_en  (chk_take || ctx_rd_valid),
        .rd_addr(chk_take ? chk_req_tag : ctx_rd_tag),
        .rd_data(a_rd_data),
        .wr_en  (new_take || drop_valid),
        .wr_addr(drop_valid ? drop_tag : new_tag),
        .wr_data(drop_valid ? {WORD_W{1'b0}} : a_wr_data),
        .wr_mask(drop_valid ? KIND_MASK : {WORD_W{1'b1}})
    );

    wire [1:0] a_kind = a_rd_data[A_KIND+:2];
    wire a_epoch = a_rd_data[A_EPOCH];
    wire [SECT_W-1:0] a_first = a_rd_data[A_FIRST+:SECT_W];
    wire [SECT_W-1:0] a_last = a_rd_data[A_LAST+:SECT_W];
    wire [CHUNK_W-1:0] a_last_chunk = a_rd_data[A_LAST_CHUNK+:CHUNK_W];

    assign ctx_rd_lpn = a_rd_data[A_LPN+:LPN_W];
    assign ctx_rd_first = a_first;
    assign ctx_rd_last = a_last;
    assign ctx_rd_last_chunk = a_last_chunk;

    // Answer chk the cycle after the context read
    reg                  chk_rsp_valid_reg;
    reg                  chk_keep_reg;
    reg [    SECT_W-1:0] chk_first_reg;
    reg [SECT_CNT_W-1:0] chk_count_reg;

    wire [SECT_W-1:0] chunk_first = (chk_chunk_reg == {CHUNK_W{1'b0}}) ? a_first : {SECT_W{1'b0}};
    wire [SECT_W-1:0] chunk_last = (chk_chunk_reg == a_last_chunk) ? a_last : {SECT_W{1'b1}};
    wire [SECT_CNT_W-1:0] chunk_count = {1'b0, chunk_last} - {1'b0, chunk_first} + 1'b1;
    wire chunk_keep = (a_kind == KIND_WRITE) && (a_epoch == epoch_reg) && (chk_chunk_reg <= a_last_chunk);

    always @(posedge clk) begin
        if (rst) begin
            chk_busy_reg      <= 1'b0;
            chk_read_reg      <= 1'b0;
            chk_rsp_valid_reg <= 1'b0;
        end else begin
            chk_read_reg      <= chk_take;
            chk_rsp_valid_reg <= chk_read_reg;
            if (chk_take) begin
                chk_busy_reg <= 1'b1;
            end else if (chk_rsp_valid_reg) begin
                chk_busy_reg <= 1'b0;
            end
        end
        if (chk_take) begin
            chk_tag_reg   <= chk_req_tag;
            chk_chunk_reg <= chk_req_chunk;
            chk_sink_reg  <= chk_sink;
        end
        if (chk_read_reg) begin
            chk_keep_reg  <= chunk_keep && !chk_sink_reg;
            chk_first_reg <= chunk_first;
            chk_count_reg <= chunk_count;
        end
    end

    assign chk_rsp_valid = chk_rsp_valid_reg && !rst;
    assign chk_rsp_keep = chk_keep_reg;
    assign chk_rsp_first = chk_first_reg;
    assign chk_rsp_count = chk_count_reg;
    assign chk_tag = chk_tag_reg;
    assign chk_chunk = chk_chunk_reg;
    assign chk_partial = (chk_first_reg != {SECT_W{1'b0}}) || (chk_count_reg != 4'd8);

    // Flush waits, in arrival order
    reg                 hfl_valid_reg;
    reg                 hfl_busy_reg;
    reg [FLUSH_LOG:0]   batch_reg;
    reg                 draining_reg;

    wire flush_push;
    wire [TAG_W-1:0] flush_push_tag;
    // The FUA count keeps the queue from filling
    /* verilator lint_off UNUSEDSIGNAL */
    wire flush_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire flush_out_valid;
    wire [TAG_W-1:0] flush_out_tag;
    wire [FLUSH_LOG:0] flush_count;
    wire flush_pop = draining_reg && flush_out_valid;

    rnv_fifo #(
        .WIDTH    (TAG_W),
        .DEPTH_LOG(FLUSH_LOG)
    ) u_flush (
        .clk      (clk),
        .rst      (rst),
        .clear    (abort_start),
        .in_valid (flush_push),
        .in_ready (flush_in_ready),
        .in_data  (flush_push_tag),
        .out_valid(flush_out_valid),
        .out_ready(flush_pop),
        .out_data (flush_out_tag),
        .count    (flush_count)
    );

    wire hfl_take = hfl_valid_reg && hfl_req_ready;
    wire [FLUSH_LOG:0] batch_next = batch_reg - {{FLUSH_LOG{1'b0}}, 1'b1};

    always @(posedge clk) begin
        if (rst) begin
            hfl_valid_reg <= 1'b0;
            hfl_busy_reg  <= 1'b0;
            batch_reg     <= {(FLUSH_LOG + 1) {1'b0}};
            draining_reg  <= 1'b0;
        end else begin
            if (!hfl_busy_reg && !draining_reg && (flush_count != 0) && !aborting) begin
                hfl_valid_reg <= 1'b1;
                hfl_busy_reg  <= 1'b1;
            end else if (hfl_take) begin
                hfl_valid_reg <= 1'b0;
                batch_reg     <= flush_count;
            end
            if (hfl_done_valid) begin
                hfl_busy_reg <= 1'b0;
                draining_reg <= (batch_reg != 0) && !aborting;
            end else if (flush_pop) begin
                batch_reg    <= batch_next;
                draining_reg <= (batch_next != 0);
            end
            if (abort_start) begin
                batch_reg    <= {(FLUSH_LOG + 1) {1'b0}};
                draining_reg <= 1'b0;
            end
        end
    end

    assign hfl_req_valid = hfl_valid_reg && !rst;
    assign hfl_req_streams = `RNV_FTL_FLUSH_HOST;

    // Count units as they finish
    // The count word is read and written back a cycle later, so a second event on the same
    // tag takes the value just written.
    reg              rmw_valid_reg;
    reg [ TAG_W-1:0] rmw_tag_reg;
    reg [      1:0]  rmw_status_reg;
    reg              last_valid_reg;
    reg [ TAG_W-1:0] last_tag_reg;
    reg [B_FUA:0]    last_word_reg;

    // The count word uses its low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WORD_W-1:0] b_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [B_FUA:0] b_word = (last_valid_reg && last_tag_reg == rmw_tag_reg) ? last_word_reg : b_rd_data[B_FUA:0];
    wire [CHUNK_W-1:0] b_left = b_word[B_LEFT+:CHUNK_W];
    wire [2:0] b_code = b_word[B_CODE+:3];
    wire b_fua = b_word[B_FUA];
    wire [CHUNK_W-1:0] left_next = b_left - CHUNK_ONE;
    wire [2:0] event_code = {1'b0, rmw_status_reg};
    wire [2:0] code_next = (event_code == CODE_INTERNAL || b_code == CODE_OK) ? event_code : b_code;
    wire rmw_write = rmw_valid_reg && !aborting;
    wire rmw_complete = rmw_write && (left_next == {CHUNK_W{1'b0}});
    wire [B_FUA:0] rmw_word = {b_fua, code_next, left_next};

    wire fin_take = fin_valid && fin_ready;
    wire done_pick;
    wire [TAG_W-1:0] done_pick_tag;

    // Flushes and FUA Writes in flight never outnumber the flush queue, so a finished FUA
    // Write always finds room and the unit counter never waits.
    reg [FLUSH_LOG:0] fua_reg;
    reg               room_reg;

    wire new_fua_write = (new_kind == KIND_WRITE) && new_fua;
    wire flush_room = ({1'b0, fua_reg} + {1'b0, flush_count}) < FLUSH_DEPTH;
    wire flush_last = ({1'b0, fua_reg} + {1'b0, flush_count}) == (FLUSH_DEPTH - 1'b1);
    wire room_claim = new_take && (new_flush || new_fua_write);

    // Register the room for the command port, counting a claim in this cycle. The port lets
    // a Flush or FUA Write in only with room, so the checks never hold one.
    always @(posedge clk) begin
        if (rst) begin
            room_reg <= 1'b0;
        end else begin
            room_reg <= flush_room && !(room_claim && flush_last);
        end
    end

    assign flush_queue_room = room_reg;

    // Give the checks the count memory ahead of finished units, so a command waits one cycle at most
    assign fin_ready = open && !new_valid;
    assign new_ready = open && !rmw_valid_reg && !aborting;

    rnv_ram_1r1w #(
        .DEPTH (NUM_TAGS),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
    ) u_count (
        .clk    (clk),
        .rd_en  (fin_take || done_pick),
        .rd_addr(fin_take ? fin_tag : done_pick_tag),
        .rd_data(b_rd_data),
        .wr_en  (rmw_write || new_take),
        .wr_addr(rmw_write ? rmw_tag_reg : new_tag),
        .wr_data(rmw_write ? {{(WORD_W - B_FUA - 1) {1'b0}}, rmw_word} :
                 {{(WORD_W - B_FUA - 1) {1'b0}}, new_fua, new_status, new_last_chunk + CHUNK_ONE}),
        .wr_mask({WORD_W{1'b1}})
    );

    always @(posedge clk) begin
        if (rst) begin
            rmw_valid_reg  <= 1'b0;
            last_valid_reg <= 1'b0;
        end else begin
            rmw_valid_reg  <= fin_take;
            last_valid_reg <= rmw_write;
        end
        if (fin_take) begin
            rmw_tag_reg    <= fin_tag;
            rmw_status_reg <= fin_status;
        end
        last_tag_reg  <= rmw_tag_reg;
        last_word_reg <= rmw_word;
    end

    // Count FUA Writes between their intake and their finish
    always @(posedge clk) begin
        if (rst || abort_start) begin
            fua_reg <= {(FLUSH_LOG + 1) {1'b0}};
        end else begin
            fua_reg <= fua_reg + {{FLUSH_LOG{1'b0}}, new_take && new_fua_write} -
                       {{FLUSH_LOG{1'b0}}, rmw_complete && b_fua};
        end
    end

    // Queue a finished FUA Write or a Flush behind the next host-stream flush
    assign flush_push = (rmw_complete && b_fua) || (new_take && new_flush);
    assign flush_push_tag = rmw_complete ? rmw_tag_reg : new_tag;

    // Mark tags whose done can be sent
    reg [NUM_TAGS-1:0] complete_reg;

    wire [NUM_TAGS-1:0] complete_set = ({NUM_TAGS{rmw_complete && !b_fua}} & (TAG_ONE << rmw_tag_reg)) |
                                       ({NUM_TAGS{new_take && new_done}} & (TAG_ONE << new_tag)) |
                                       ({NUM_TAGS{flush_pop}} & (TAG_ONE << flush_out_tag));

    // Send dones, round robin over the marked tags
    reg             send_valid_reg;
    reg [TAG_W-1:0] send_tag_reg;
    reg             done_valid_reg;
    reg [TAG_W-1:0] done_tag_reg;
    reg [      2:0] done_code_reg;
    reg [TAG_W-1:0] last_pick_reg;

    wire pick_found;
    wire done_take = done_valid_reg && m_media_done_ready;

    rnv_rr_find #(
        .N    (NUM_TAGS),
        .IDX_W(TAG_W)
    ) u_pick (
        .bits (complete_reg),
        .last (last_pick_reg),
        .found(pick_found),
        .index(done_pick_tag)
    );

    assign done_pick = open && pick_found && !fin_take && !send_valid_reg && !done_valid_reg;

    wire [NUM_TAGS-1:0] complete_clear = {NUM_TAGS{done_pick}} & (TAG_ONE << done_pick_tag);

    always @(posedge clk) begin
        if (rst || abort_start) begin
            complete_reg <= {NUM_TAGS{1'b0}};
        end else if (!aborting) begin
            complete_reg <= (complete_reg | complete_set) & ~complete_clear;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            send_valid_reg <= 1'b0;
            done_valid_reg <= 1'b0;
            last_pick_reg  <= {TAG_W{1'b0}};
        end else begin
            send_valid_reg <= done_pick;
            if (done_pick) begin
                last_pick_reg <= done_pick_tag;
            end
            if (send_valid_reg && !aborting) begin
                done_valid_reg <= 1'b1;
            end else if (done_take) begin
                done_valid_reg <= 1'b0;
            end
        end
        if (done_pick) begin
            send_tag_reg <= done_pick_tag;
        end
        if (send_valid_reg) begin
            done_tag_reg  <= send_tag_reg;
            done_code_reg <= b_rd_data[B_CODE+:3];
        end
    end

    // Turn the code into the status field
    reg [STATUS_W-1:0] done_status;

    always @(*) begin
        case (done_code_reg)
            CODE_UNRECOVERED: done_status = `RNV_FTL_ST_UNRECOVERED;
            CODE_WRITE_FAULT: done_status = `RNV_FTL_ST_WRITE_FAULT;
            CODE_INTERNAL: done_status = `RNV_FTL_ST_INTERNAL;
            CODE_INVALID_OPC: done_status = `RNV_FTL_ST_INVALID_OPC;
            CODE_INVALID_NS: done_status = `RNV_FTL_ST_INVALID_NS;
            CODE_LBA_RANGE: done_status = `RNV_FTL_ST_LBA_RANGE;
            default: done_status = `RNV_FTL_ST_SUCCESS;
        endcase
    end

    assign m_media_done_valid = done_valid_reg && !rst;
    assign m_media_done_tag = done_tag_reg;
    assign m_media_done_status = done_status;

    // Count commands between their intake and their done
    reg [COUNT_W-1:0] active_reg;

    always @(posedge clk) begin
        if (rst) begin
            active_reg <= {COUNT_W{1'b0}};
        end else if (abort_start) begin
            active_reg <= {{(COUNT_W - 1) {1'b0}}, done_valid_reg && !done_take};
        end else begin
            active_reg <= active_reg + (new_take ? COUNT_ONE : {COUNT_W{1'b0}}) -
                          (done_take ? COUNT_ONE : {COUNT_W{1'b0}});
        end
    end

    assign tags_idle = (active_reg == {COUNT_W{1'b0}}) && !hfl_busy_reg && !hfl_valid_reg && !draining_reg &&
                       !rmw_valid_reg && !send_valid_reg && !done_valid_reg;

endmodule
