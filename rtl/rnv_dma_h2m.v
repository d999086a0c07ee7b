// Host-to-media data mover
`include "rnv_defs.vh"

module rnv_dma_h2m (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_clear,
    input  wire                      ctl_stop,
    input  wire                      h2m_cmd_valid,
    input  wire [    `RNV_TAG_W-1:0] h2m_cmd_tag,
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
    localparam BEAT_ADDR_W = `RNV_ADDR_W - 5;
    localparam SPAN_W = `RNV_SEG_LEN_W + 1;
    localparam BEATS_W = 8;
    localparam ROT_W = 3;
    localparam READS_LOG = 1;
    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};
    localparam [BEATS_W-1:0] FILL_BEATS = 8'd128;

    // Read information fields
    localparam INFO_FILL = 0;
    localparam INFO_LAST_CMD = 1;
    localparam INFO_LAST_READ = 2;
    localparam INFO_FIRST = 3;
    localparam INFO_ROT = 4;
    localparam INFO_BEATS = INFO_ROT + ROT_W;
    localparam INFO_CHUNK = INFO_BEATS + BEATS_W;
    localparam INFO_TAG = INFO_CHUNK + CHUNK_W;
    localparam INFO_W = INFO_TAG + TAG_W;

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
    reg                    plan_started_reg;
    reg                    plan_err_reg;
    reg                    plan_has1_reg;
    reg  [      TAG_W-1:0] plan_tag_reg;
    reg  [    CHUNK_W-1:0] plan_chunk_reg;
    reg  [    BEATS_W-1:0] plan_beats_reg;
    reg                    plan_last_reg;
    reg  [      ROT_W-1:0] plan_rot_reg;
    reg  [BEAT_ADDR_W-1:0] plan_addr0_reg;
    reg  [  AXI_LEN_W-1:0] plan_len0_reg;
    reg  [BEAT_ADDR_W-1:0] plan_addr1_reg;
    reg  [  AXI_LEN_W-1:0] plan_len1_reg;
    reg                    ar_phase_reg;

    reg  [     DATA_W-1:0] hold_reg;
    reg                    ar_started_reg;
    reg                    pkt_open_reg;
    reg                    fill_reg;
    reg  [    BEATS_W-1:0] out_count_reg;
    reg                    chunk_err_reg;
    reg  [      TAG_W-1:0] pkt_tag_reg;
    reg  [    CHUNK_W-1:0] pkt_chunk_reg;
    reg  [    BEATS_W-1:0] pkt_beats_reg;
    reg                    pkt_last_cmd_reg;
    reg                    err_valid_reg;
    reg  [      TAG_W-1:0] err_tag_reg;
    reg  [   NUM_TAGS-1:0] open_reg;

    wire                   info_valid;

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
    // Only the beat count of each span is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SPAN_W-1:0] span0 = {{(SPAN_W - 5) {1'b0}}, h2m_res_rsp_addr0[4:0]} +
                              {1'b0, h2m_res_rsp_len0} - 1'b1;
    wire [SPAN_W-1:0] span1 = {{(SPAN_W - 5) {1'b0}}, h2m_res_rsp_addr1[4:0]} +
                              {1'b0, h2m_res_rsp_len1} - 1'b1;
    wire [SPAN_W-1:0] rsp_bytes = {1'b0, h2m_res_rsp_len0} + {1'b0, h2m_res_rsp_len1};
    /* verilator lint_on UNUSEDSIGNAL */

    // A chunk without segments goes out as a full chunk of filler.
    wire [BEATS_W-1:0] rsp_beats = h2m_res_rsp_err ? FILL_BEATS : rsp_bytes[12:5];

    // Start a chunk only with none of ours unsent and room seen on the stream
    // The start is decided in a cycle where the media buffer shows tready with tvalid low,
    // and takes effect one cycle later, so that no path runs from tready to the read port.
    // One chunk at a time keeps at most two reads outstanding.
    wire read_room;
    wire chunk_clear = !plan_started_reg && !info_valid && !pkt_open_reg && !fill_reg;
    wire start_go = plan_valid_reg && chunk_clear && !ctl_stop && m_axis_h2m_tready &&
                    !m_axis_h2m_tvalid;

    // Hold the resolved chunk until its reads are issued
    wire plan_go = plan_valid_reg && plan_started_reg && !ctl_stop && read_room;
    wire ar_take = data_ar_valid && data_ar_ready;
    wire fill_push = plan_go && plan_err_reg;
    wire info_push = ar_take || fill_push;
    wire plan_done = fill_push || (ar_take && (ar_phase_reg || !plan_has1_reg));

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            plan_valid_reg   <= 1'b0;
            plan_started_reg <= 1'b0;
            ar_phase_reg     <= 1'b0;
        end else begin
            if (rsp_take) begin
                plan_valid_reg <= 1'b1;
            end else if (plan_done) begin
                plan_valid_reg <= 1'b0;
            end

            if (start_go) begin
                plan_started_reg <= 1'b1;
            end else if (plan_done) begin
                plan_started_reg <= 1'b0;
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
            plan_err_reg   <= h2m_res_rsp_err;
            plan_has1_reg  <= (h2m_res_rsp_len1 != {`RNV_SEG_LEN_W{1'b0}});
            plan_tag_reg   <= walk_tag_reg;
            plan_chunk_reg <= walk_chunk_reg;
            plan_beats_reg <= rsp_beats;
            plan_last_reg  <= rsp_end;
            plan_rot_reg   <= h2m_res_rsp_addr0[4:2];
            plan_addr0_reg <= h2m_res_rsp_addr0[`RNV_ADDR_W-1:5];
            plan_len0_reg  <= span0[12:5];
            plan_addr1_reg <= h2m_res_rsp_addr1[`RNV_ADDR_W-1:5];
            plan_len1_reg  <= span1[12:5];
        end
    end

    assign data_ar_valid = plan_go && !plan_err_reg;
    assign data_ar_addr  = {(ar_phase_reg ? plan_addr1_reg : plan_addr0_reg), 5'b00000};
    assign data_ar_len   = ar_phase_reg ? plan_len1_reg : plan_len0_reg;

    // Remember each read to realign its data
    wire info_pop;
    wire [INFO_W-1:0] info;
    wire [INFO_W-1:0] info_in = {
        plan_tag_reg,
        plan_chunk_reg,
        plan_beats_reg,
        plan_rot_reg,
        !ar_phase_reg,
        ar_phase_reg || !plan_has1_reg,
        plan_last_reg,
        plan_err_reg
    };
    // Seen only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [READS_LOG:0] reads_count;
    /* verilator lint_on UNUSEDSIGNAL */

    rnv_fifo #(
        .WIDTH    (INFO_W),
        .DEPTH_LOG(READS_LOG)
    ) u_read_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (info_push),
        .in_ready (read_room),
        .in_data  (info_in),
        .out_valid(info_valid),
        .out_ready(info_pop),
        .out_data (info),
        .count    (reads_count)
    );

    wire               head_fill = info[INFO_FILL];
    wire               head_last_cmd = info[INFO_LAST_CMD];
    wire               head_last_read = info[INFO_LAST_READ];
    wire               head_first = info[INFO_FIRST];
    wire [  ROT_W-1:0] head_rot = info[INFO_ROT+:ROT_W];
    wire [BEATS_W-1:0] head_beats = info[INFO_BEATS+:BEATS_W];
    wire [CHUNK_W-1:0] head_chunk = info[INFO_CHUNK+:CHUNK_W];
    wire [  TAG_W-1:0] head_tag = info[INFO_TAG+:TAG_W];

    // Consume read beats
    wire               out_ready;
    wire               head_read = info_valid && !head_fill && !fill_reg;
    wire               sink = ctl_stop && !pkt_open_reg;
    wire               skip = !ar_started_reg && head_first && (head_rot != {ROT_W{1'b0}});
    wire               pass_beat = !sink && !skip;
    wire               r_take = data_r_valid && data_r_ready;
    wire               r_error = (data_r_resp != `RNV_RESP_OKAY);
    wire               r_chunk_end = data_r_last && head_last_read;

    assign data_r_ready = live_reg && head_read && (!pass_beat || out_ready);

    // Join the previous beat with the current one
    wire [DATA_W-1:0] read_aligned;
    wire [       3:0] read_shift = (head_rot == {ROT_W{1'b0}}) ? 4'd8 : {1'b0, head_rot};

    rnv_dma_align #(
        .WIDTH  (DATA_W),
        .SHIFT_W(4)
    ) u_align (
        .low_word (hold_reg),
        .high_word(data_r_data),
        .shift    (read_shift),
        .aligned  (read_aligned)
    );

    // Start filler for a chunk without data
    wire entry_fill = info_valid && head_fill && !fill_reg && !pkt_open_reg;
    wire stop_fill = ctl_stop && pkt_open_reg && !fill_reg && !info_valid;
    wire fill_last = (out_count_reg + 1'b1 == pkt_beats_reg);

    assign info_pop = (r_take && data_r_last) || entry_fill;

    // Pick the outgoing beat
    wire read_out_valid = data_r_valid && head_read && pass_beat;
    wire out_valid = fill_reg || read_out_valid;
    wire out_last = fill_reg ? fill_last : r_chunk_end;
    wire [OUT_W-1:0] out_beat = fill_reg ?
        {pkt_last_cmd_reg, fill_last, 1'b1, pkt_chunk_reg, pkt_tag_reg, {DATA_W{1'b0}}} :
        {head_last_cmd, r_chunk_end, chunk_err_reg || r_error, head_chunk, head_tag, read_aligned};
    wire out_take = out_valid && out_ready;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            ar_started_reg <= 1'b0;
            pkt_open_reg   <= 1'b0;
            fill_reg       <= 1'b0;
            out_count_reg  <= {BEATS_W{1'b0}};
            chunk_err_reg  <= 1'b0;
            err_valid_reg  <= 1'b0;
        end else begin
            err_valid_reg <= 1'b0;

            // Follow the read being received
            if (r_take) begin
                ar_started_reg <= !data_r_last;
                chunk_err_reg  <= (chunk_err_reg || r_error) && !r_chunk_end;
                if (r_error && !chunk_err_reg) begin
                    err_valid_reg <= 1'b1;
                end
            end

            // Count the beats of the open packet
            if (out_take) begin
                pkt_open_reg  <= !out_last;
                out_count_reg <= out_last ? {BEATS_W{1'b0}} : out_count_reg + 1'b1;
                if (out_last) begin
                    fill_reg      <= 1'b0;
                    chunk_err_reg <= 1'b0;
                end
            end

            // Enter filler
            if (entry_fill && !ctl_stop) begin
                fill_reg      <= 1'b1;
                pkt_open_reg  <= 1'b1;
                err_valid_reg <= 1'b1;
            end
            if (stop_fill) begin
                fill_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (r_take) begin
            hold_reg <= data_r_data;
        end
        if (r_take || entry_fill) begin
            pkt_tag_reg      <= head_tag;
            pkt_chunk_reg    <= head_chunk;
            pkt_beats_reg    <= head_beats;
            pkt_last_cmd_reg <= head_last_cmd;
            err_tag_reg      <= head_tag;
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
    assign h2m_idle = !info_valid && !pkt_open_reg && !fill_reg && !m_axis_h2m_tvalid &&
                      !req_valid_reg && !req_wait_reg;

endmodule
