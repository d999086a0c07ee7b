// Host-to-media data mover
`include "rnv_defs.vh"

module rnv_dma_h2m (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_clear,
    input  wire                      ctl_stop,
    input  wire                      h2m_cmd_valid,
    input  wire [    `RNV_TAG_W-1:0] h2m_cmd_tag,
    input  wire                      h2m_credit,
    input  wire                      m2h_held_valid,
    input  wire [    `RNV_TAG_W-1:0] m2h_held_tag,
    output wire                      h2m_res_req_valid,
    input  wire                      h2m_res_req_ready,
    output wire [    `RNV_TAG_W-1:0] h2m_res_req_tag,
    output wire [  `RNV_CHUNK_W-1:0] h2m_res_req_chunk,
    input  wire                      h2m_res_rsp_valid,
    input  wire                      h2m_res_rsp_err,
    input  wire                      h2m_res_rsp_last,
    input  wire [   `RNV_ADDR_W-1:0] h2m_res_rsp_addr0,
    input  wire [`RNV_SEG_LEN_W-1:0] h2m_res_rsp_len0,
    input  wire [   `RNV_ADDR_W-1:0] h2m_res_rsp_addr1,
    input  wire [`RNV_SEG_LEN_W-1:0] h2m_res_rsp_len1,
    output wire                      data_ar_valid,
    input  wire                      data_ar_ready,
    output wire [   `RNV_ADDR_W-1:0] data_ar_addr,
    output wire [`RNV_AXI_LEN_W-1:0] data_ar_len,
    input  wire                      data_r_valid,
    output wire                      data_r_ready,
    input  wire [   `RNV_DATA_W-1:0] data_r_data,
    input  wire [               1:0] data_r_resp,
    input  wire                      data_r_last,
    output wire                      m_axis_h2m_tvalid,
    input  wire                      m_axis_h2m_tready,
    output wire [   `RNV_DATA_W-1:0] m_axis_h2m_tdata,
    output wire [    `RNV_TAG_W-1:0] m_axis_h2m_tid,
    output wire [    `RNV_CHUNK_W:0] m_axis_h2m_tuser,
    output wire                      m_axis_h2m_tlast,
    output wire [ `RNV_NUM_TAGS-1:0] h2m_open,
    output wire                      h2m_err_valid,
    output wire [    `RNV_TAG_W-1:0] h2m_err_tag,
    output wire                      h2m_idle
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam CHUNK_W = `RNV_CHUNK_W;
    localparam DATA_W = `RNV_DATA_W;
    localparam AXI_LEN_W = `RNV_AXI_LEN_W;
    localparam CREDIT_W = `RNV_CREDIT_W;
    localparam BEAT_ADDR_W = `RNV_ADDR_W - 5;
    localparam SPAN_W = `RNV_SEG_LEN_W + 1;
    localparam BEATS_W = 7;
    localparam ROT_W = 3;
    localparam SECTORS_W = 3;
    localparam CHUNKS_LOG = 3;
    localparam [CHUNKS_LOG:0] ONE_CHUNK = 1;
    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};
    localparam [SECTORS_W-1:0] FILL_SECTORS = 3'd7;

    // Chunk record fields
    localparam REC_FILL = 0;
    localparam REC_TWO = 1;
    localparam REC_LAST_CMD = 2;
    localparam REC_SECTORS = 3;
    localparam REC_ROT = REC_SECTORS + SECTORS_W;
    localparam REC_TAG = REC_ROT + ROT_W;
    localparam REC_W = REC_TAG + TAG_W;

    // Output beat fields
    localparam OUT_TID = DATA_W;
    localparam OUT_CHUNK = OUT_TID + TAG_W;
    localparam OUT_FLAG = OUT_CHUNK + CHUNK_W;
    localparam OUT_LAST = OUT_FLAG + 1;
    localparam OUT_LAST_CMD = OUT_LAST + 1;
    localparam OUT_W = OUT_LAST_CMD + 1;

    reg                    live_reg;

    reg  [   NUM_TAGS-1:0] pend_reg;
    reg  [      TAG_W-1:0] last_pick_reg;
    reg                    walk_valid_reg;
    reg  [      TAG_W-1:0] walk_tag_reg;
    reg  [    CHUNK_W-1:0] walk_chunk_reg;
    reg                    req_valid_reg;
    reg                    req_wait_reg;

    reg                    plan_valid_reg;
    reg                    plan_err_reg;
    reg                    plan_two_reg;
    reg  [      TAG_W-1:0] plan_tag_reg;
    reg  [  SECTORS_W-1:0] plan_sectors_reg;
    reg                    plan_last_reg;
    reg  [      ROT_W-1:0] plan_rot_reg;
    reg  [BEAT_ADDR_W-1:0] plan_addr0_reg;
    reg  [  AXI_LEN_W-1:0] plan_len0_reg;
    reg  [BEAT_ADDR_W-1:0] plan_addr1_reg;
    reg  [  AXI_LEN_W-1:0] plan_len1_reg;
    reg                    ar_phase_reg;
    reg  [   CREDIT_W-1:0] credit_reg;

    reg  [     DATA_W-1:0] hold_reg;
    reg                    begun_reg;
    reg                    second_reg;
    reg                    fill_reg;
    reg                    fill_hold_reg;
    reg  [    BEATS_W-1:0] out_count_reg;
    reg                    chunk_err_reg;
    reg  [    CHUNK_W-1:0] chunk_reg;
    reg                    err_valid_reg;
    reg  [      TAG_W-1:0] err_tag_reg;
    reg  [   NUM_TAGS-1:0] open_reg;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Pick the next pending Write, the one whose done waits first
    wire                pend_any;
    wire [   TAG_W-1:0] pend_next;

    rnv_rr_find #(
        .N    (NUM_TAGS),
        .IDX_W(TAG_W)
    ) u_pend_find (
        .bits (pend_reg),
        .last (last_pick_reg),
        .found(pend_any),
        .index(pend_next)
    );

    wire held_pending = m2h_held_valid && pend_reg[m2h_held_tag];
    wire [TAG_W-1:0] pick = held_pending ? m2h_held_tag : pend_next;
    wire walk_load = pend_any && !walk_valid_reg && !ctl_stop;

    // Keep Writes pending until their walk starts
    // The pending bit is cleared from the walk register, a cycle after the pick, to keep
    // the decoder off the finder's path. No pulse can name a tag that is still open.
    wire [NUM_TAGS-1:0] pend_set = h2m_cmd_valid ? (TAG_ONE << h2m_cmd_tag) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] pend_clear = walk_valid_reg ? (TAG_ONE << walk_tag_reg) : {NUM_TAGS{1'b0}};

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            pend_reg <= {NUM_TAGS{1'b0}};
        end else begin
            pend_reg <= (pend_reg & ~pend_clear) | pend_set;
        end
    end

    // Walk the chunks of the current Write until the last one resolves
    wire req_start = walk_valid_reg && !req_valid_reg && !req_wait_reg && !plan_valid_reg &&
                     !ctl_stop;
    wire req_take = req_valid_reg && h2m_res_req_ready;
    wire rsp_take = h2m_res_rsp_valid && req_wait_reg;
    wire rsp_end = h2m_res_rsp_last || h2m_res_rsp_err;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            walk_valid_reg <= 1'b0;
            req_valid_reg  <= 1'b0;
            req_wait_reg   <= 1'b0;
            last_pick_reg  <= {TAG_W{1'b1}};
        end else begin
            if (walk_load) begin
                walk_valid_reg <= 1'b1;
                last_pick_reg  <= pick;
            end else if (rsp_take && rsp_end) begin
                walk_valid_reg <= 1'b0;
            end

            if (req_start) begin
                req_valid_reg <= 1'b1;
            end else if (req_take) begin
                req_valid_reg <= 1'b0;
            end

            if (req_take) begin
                req_wait_reg <= 1'b1;
            end else if (rsp_take) begin
                req_wait_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (walk_load) begin
            walk_tag_reg   <= pick;
            walk_chunk_reg <= {CHUNK_W{1'b0}};
        end else if (rsp_take) begin
            walk_chunk_reg <= walk_chunk_reg + 1'b1;
        end
    end

    // Size the reads of a resolved chunk
    // Only the beat count of each span and the sector count of the chunk are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SPAN_W-1:0] span0 = {{(SPAN_W - 5) {1'b0}}, h2m_res_rsp_addr0[4:0]} +
                              {1'b0, h2m_res_rsp_len0} - 1'b1;
    wire [SPAN_W-1:0] span1 = {{(SPAN_W - 5) {1'b0}}, h2m_res_rsp_addr1[4:0]} +
                              {1'b0, h2m_res_rsp_len1} - 1'b1;
    wire [SPAN_W-1:0] rsp_bytes = {1'b0, h2m_res_rsp_len0} + {1'b0, h2m_res_rsp_len1};
    wire [SPAN_W-1:0] rsp_end_byte = rsp_bytes - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */

    // A chunk is a whole number of 512-byte sectors. A chunk without segments goes out as
    // 4 KiB of filler.
    wire [SECTORS_W-1:0] rsp_sectors = h2m_res_rsp_err ? FILL_SECTORS : rsp_end_byte[11:9];

    // Start a chunk with its first read, or its filler, while a credit is held
    // The credit is used only when the first read is accepted, so a read withdrawn by a
    // controller reset costs none. Eight chunks of at most two reads keep at most 16 reads
    // outstanding.
    wire chunk_room;
    wire credit_held = (credit_reg != {CREDIT_W{1'b0}});
    wire start_ok = plan_valid_reg && !ar_phase_reg && credit_held && chunk_room && !ctl_stop;
    wire ar_take = data_ar_valid && data_ar_ready;
    wire fill_push = start_ok && plan_err_reg;
    wire chunk_push = fill_push || (ar_take && !ar_phase_reg);
    wire plan_done = fill_push || (ar_take && (ar_phase_reg || !plan_two_reg));

    assign data_ar_valid = plan_valid_reg && !plan_err_reg && !ctl_stop &&
                           (ar_phase_reg || start_ok);
    assign data_ar_addr  = {(ar_phase_reg ? plan_addr1_reg : plan_addr0_reg), 5'b00000};
    assign data_ar_len   = ar_phase_reg ? plan_len1_reg : plan_len0_reg;

    // Hold the resolved chunk until its reads are issued
    // A second read left waiting by a controller reset stays here until the clear.
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            plan_valid_reg <= 1'b0;
            ar_phase_reg   <= 1'b0;
        end else begin
            if (rsp_take) begin
                plan_valid_reg <= 1'b1;
            end else if (plan_done) begin
                plan_valid_reg <= 1'b0;
            end

            if (plan_done) begin
                ar_phase_reg <= 1'b0;
            end else if (ar_take) begin
                ar_phase_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (rsp_take) begin
            plan_err_reg     <= h2m_res_rsp_err;
            plan_two_reg     <= !h2m_res_rsp_err &&
                                (h2m_res_rsp_len1 != {`RNV_SEG_LEN_W{1'b0}});
            plan_tag_reg     <= walk_tag_reg;
            plan_sectors_reg <= rsp_sectors;
            plan_last_reg    <= rsp_end;
            plan_rot_reg     <= h2m_res_rsp_addr0[4:2];
            plan_addr0_reg   <= h2m_res_rsp_addr0[`RNV_ADDR_W-1:5];
            plan_len0_reg    <= span0[12:5];
            plan_addr1_reg   <= h2m_res_rsp_addr1[`RNV_ADDR_W-1:5];
            plan_len1_reg    <= span1[12:5];
        end
    end

    // Count the credits held
    // Only rst clears them, because they stand for room the FTL keeps across a controller
    // reset.
    always @(posedge clk) begin
        if (rst) begin
            credit_reg <= {CREDIT_W{1'b0}};
        end else begin
            credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, h2m_credit} -
                          {{(CREDIT_W - 1) {1'b0}}, chunk_push};
        end
    end

    // Queue the started chunks in packet order
    wire head_valid;
    wire head_pop;
    wire [REC_W-1:0] head;
    wire [REC_W-1:0] chunk_in = {
        plan_tag_reg, plan_rot_reg, plan_sectors_reg, plan_last_reg, plan_two_reg, plan_err_reg
    };
    wire [CHUNKS_LOG:0] chunk_count;

    rnv_fifo #(
        .WIDTH    (REC_W),
        .DEPTH_LOG(CHUNKS_LOG)
    ) u_chunk_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (chunk_push),
        .in_ready (chunk_room),
        .in_data  (chunk_in),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data (head),
        .count    (chunk_count)
    );

    wire                 head_fill = head[REC_FILL];
    wire                 head_two = head[REC_TWO];
    wire                 head_last_cmd = head[REC_LAST_CMD];
    wire [SECTORS_W-1:0] head_sectors = head[REC_SECTORS+:SECTORS_W];
    wire [    ROT_W-1:0] head_rot = head[REC_ROT+:ROT_W];
    wire [    TAG_W-1:0] head_tag = head[REC_TAG+:TAG_W];

    // Consume read beats of the chunk at the head
    wire out_ready;
    wire head_read = head_valid && !head_fill && !fill_reg;
    wire skip = !begun_reg && (head_rot != {ROT_W{1'b0}});
    wire r_take = data_r_valid && data_r_ready;
    wire r_error = (data_r_resp != `RNV_RESP_OKAY);
    wire r_chunk_end = data_r_last && (second_reg || !head_two);

    assign data_r_ready = live_reg && head_read && (skip || out_ready);

    // Join the previous beat with the current one
    // Filler joins the held beat with zero, so that the first filler beat of a chunk cut by
    // a controller reset still carries the host bytes already read.
    wire [DATA_W-1:0] read_aligned;
    wire [DATA_W-1:0] read_high = fill_reg ? {DATA_W{1'b0}} : data_r_data;
    wire [       3:0] read_shift = (head_rot == {ROT_W{1'b0}}) ? 4'd8 : {1'b0, head_rot};

    rnv_dma_align #(
        .WIDTH  (DATA_W),
        .SHIFT_W(4)
    ) u_align (
        .low_word (hold_reg),
        .high_word(read_high),
        .shift    (read_shift),
        .aligned  (read_aligned)
    );

    // Finish a chunk with filler
    // A chunk without data fills from its start. A chunk whose second read was withdrawn
    // by a controller reset is the newest one, and fills once its first read has drained.
    wire entry_fill = head_valid && head_fill && !fill_reg;
    wire stop_fill = ctl_stop && ar_phase_reg && second_reg && !fill_reg &&
                     (chunk_count == ONE_CHUNK);
    wire fill_last = (out_count_reg == {head_sectors, 4'b1111});

    // Pick the outgoing beat
    wire read_out_valid = data_r_valid && head_read && !skip;
    wire out_valid = fill_reg || read_out_valid;
    wire out_last = fill_reg ? fill_last : r_chunk_end;
    wire out_flag = fill_reg || chunk_err_reg || r_error;
    wire [DATA_W-1:0] out_data = (fill_reg && !fill_hold_reg) ? {DATA_W{1'b0}} : read_aligned;
    wire [OUT_W-1:0] out_beat = {head_last_cmd, out_last, out_flag, chunk_reg, head_tag, out_data};
    wire out_take = out_valid && out_ready;
    wire chunk_done = out_take && out_last;

    assign head_pop = chunk_done;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            begun_reg     <= 1'b0;
            second_reg    <= 1'b0;
            fill_reg      <= 1'b0;
            fill_hold_reg <= 1'b0;
            out_count_reg <= {BEATS_W{1'b0}};
            chunk_err_reg <= 1'b0;
            chunk_reg     <= {CHUNK_W{1'b0}};
            err_valid_reg <= 1'b0;
        end else begin
            err_valid_reg <= 1'b0;

            // Follow the reads of the chunk
            if (r_take) begin
                begun_reg     <= !r_chunk_end;
                chunk_err_reg <= (chunk_err_reg || r_error) && !r_chunk_end;
                if (data_r_last) begin
                    second_reg <= !r_chunk_end;
                end
                if (r_error && !chunk_err_reg) begin
                    err_valid_reg <= 1'b1;
                end
            end

            // Count the beats of the packet
            if (out_take) begin
                out_count_reg <= out_last ? {BEATS_W{1'b0}} : out_count_reg + 1'b1;
                fill_hold_reg <= 1'b0;
            end

            // Enter filler
            if (entry_fill) begin
                fill_reg      <= 1'b1;
                err_valid_reg <= !ctl_stop;
            end
            if (stop_fill) begin
                fill_reg      <= 1'b1;
                fill_hold_reg <= 1'b1;
            end

            // Close the chunk and number the next one
            if (chunk_done) begin
                begun_reg     <= 1'b0;
                second_reg    <= 1'b0;
                fill_reg      <= 1'b0;
                chunk_err_reg <= 1'b0;
                chunk_reg     <= head_last_cmd ? {CHUNK_W{1'b0}} : chunk_reg + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (r_take) begin
            hold_reg <= data_r_data;
        end
        if (r_take || entry_fill) begin
            err_tag_reg <= head_tag;
        end
    end

    // Send through one skid buffer
    wire [OUT_W-1:0] axis_beat;

    rnv_skid #(
        .WIDTH(OUT_W)
    ) u_out_skid (
        .clk    (clk),
        .rst    (rst),
        .clear  (ctl_clear),
        .s_valid(out_valid),
        .s_ready(out_ready),
        .s_data (out_beat),
        .m_valid(m_axis_h2m_tvalid),
        .m_ready(m_axis_h2m_tready),
        .m_data (axis_beat)
    );

    assign m_axis_h2m_tdata = axis_beat[DATA_W-1:0];
    assign m_axis_h2m_tid   = axis_beat[OUT_TID+:TAG_W];
    assign m_axis_h2m_tuser = {axis_beat[OUT_FLAG], axis_beat[OUT_CHUNK+:CHUNK_W]};
    assign m_axis_h2m_tlast = axis_beat[OUT_LAST];

    // Track open Writes
    wire open_clear = m_axis_h2m_tvalid && m_axis_h2m_tready && m_axis_h2m_tlast &&
                      axis_beat[OUT_LAST_CMD];

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            open_reg <= {NUM_TAGS{1'b0}};
        end else begin
            if (open_clear) begin
                open_reg[m_axis_h2m_tid] <= 1'b0;
            end
            if (h2m_cmd_valid) begin
                open_reg[h2m_cmd_tag] <= 1'b1;
            end
        end
    end

    // A Write is reported open in the cycle of its start pulse already, so that a done
    // offered at once is held until its data has left.
    assign h2m_open = open_reg | pend_set;
    assign h2m_err_valid = err_valid_reg;
    assign h2m_err_tag = err_tag_reg;
    assign h2m_res_req_valid = req_valid_reg;
    assign h2m_res_req_tag = walk_tag_reg;
    assign h2m_res_req_chunk = walk_chunk_reg;
    assign h2m_idle = !head_valid && !m_axis_h2m_tvalid && !req_valid_reg && !req_wait_reg;

endmodule
