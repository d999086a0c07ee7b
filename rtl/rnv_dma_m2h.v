// Media-to-host data mover
`include "rnv_defs.vh"

module rnv_dma_m2h (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      ctl_clear,
    input  wire                      ctl_stop,
    input  wire                      s_axis_m2h_tvalid,
    output wire                      s_axis_m2h_tready,
    input  wire [   `RNV_DATA_W-1:0] s_axis_m2h_tdata,
    input  wire [    `RNV_TAG_W-1:0] s_axis_m2h_tid,
    input  wire [  `RNV_CHUNK_W-1:0] s_axis_m2h_tuser,
    input  wire                      s_axis_m2h_tlast,
    input  wire                      s_media_done_valid,
    output wire                      s_media_done_ready,
    input  wire [    `RNV_TAG_W-1:0] s_media_done_tag,
    input  wire [ `RNV_STATUS_W-1:0] s_media_done_status,
    output wire                      m2h_res_req_valid,
    input  wire                      m2h_res_req_ready,
    output wire [    `RNV_TAG_W-1:0] m2h_res_req_tag,
    output wire [  `RNV_CHUNK_W-1:0] m2h_res_req_chunk,
    input  wire                      m2h_res_rsp_valid,
    input  wire                      m2h_res_rsp_err,
    input  wire [   `RNV_ADDR_W-1:0] m2h_res_rsp_addr0,
    input  wire [`RNV_SEG_LEN_W-1:0] m2h_res_rsp_len0,
    input  wire [   `RNV_ADDR_W-1:0] m2h_res_rsp_addr1,
    input  wire [`RNV_SEG_LEN_W-1:0] m2h_res_rsp_len1,
    output wire                      m2h_aw_valid,
    input  wire                      m2h_aw_ready,
    output wire [   `RNV_ADDR_W-1:0] m2h_aw_addr,
    output wire [`RNV_AXI_LEN_W-1:0] m2h_aw_len,
    output wire [    `RNV_TAG_W-1:0] m2h_aw_tag,
    output wire                      m2h_w_valid,
    input  wire                      m2h_w_ready,
    output wire [   `RNV_DATA_W-1:0] m2h_w_data,
    output wire [   `RNV_STRB_W-1:0] m2h_w_strb,
    output wire                      m2h_w_last,
    input  wire [ `RNV_WR_CNT_W-1:0] wr_issue_count,
    input  wire [ `RNV_NUM_TAGS-1:0] h2m_open,
    input  wire                      media_acc_valid,
    input  wire [    `RNV_TAG_W-1:0] media_acc_tag,
    output wire                      m2h_held_valid,
    output wire [    `RNV_TAG_W-1:0] m2h_held_tag,
    output wire                      done_valid,
    input  wire                      done_ready,
    output wire [    `RNV_TAG_W-1:0] done_tag,
    output wire [ `RNV_STATUS_W-1:0] done_status,
    output wire [ `RNV_WR_CNT_W-1:0] done_fence,
    output wire                      ftl_err_valid,
    output wire [    `RNV_TAG_W-1:0] ftl_err_tag,
    output wire                      ftl_evt_valid,
    output wire [    `RNV_TAG_W-1:0] ftl_evt_tag,
    output wire                      m2h_idle
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam CHUNK_W = `RNV_CHUNK_W;
    localparam DATA_W = `RNV_DATA_W;
    localparam STRB_W = `RNV_STRB_W;
    localparam STATUS_W = `RNV_STATUS_W;
    localparam CNT_W = `RNV_WR_CNT_W;
    localparam AXI_LEN_W = `RNV_AXI_LEN_W;
    localparam BEAT_ADDR_W = `RNV_ADDR_W - 5;
    localparam SPAN_W = `RNV_SEG_LEN_W + 1;
    localparam BEATS_W = 8;
    localparam ROT_W = 3;
    localparam MARK_W = 4;
    localparam IN_W = DATA_W + TAG_W + CHUNK_W + 2;
    localparam [NUM_TAGS-1:0] TAG_ONE = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};

    // Packet states
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_RESOLVE = 2'd1;
    localparam [1:0] ST_STREAM = 2'd2;
    localparam [1:0] ST_DROP = 2'd3;

    reg                   live_reg;
    reg [            1:0] state_reg;
    reg                   req_sent_reg;
    reg [      TAG_W-1:0] cur_tag_reg;
    reg [      ROT_W-1:0] rot_reg;
    reg [BEAT_ADDR_W-1:0] aw0_addr_reg;
    reg [  AXI_LEN_W-1:0] aw0_len_reg;
    reg [BEAT_ADDR_W-1:0] aw1_addr_reg;
    reg [  AXI_LEN_W-1:0] aw1_len_reg;
    reg                   has1_reg;
    reg [    BEATS_W-1:0] limit_reg;
    reg                   aw0_done_reg;
    reg                   aw1_done_reg;
    reg                   burst_reg;
    reg                   w_done_reg;
    reg                   in_ended_reg;
    reg                   prev_took_reg;
    reg                   err_sent_reg;
    reg [    BEATS_W-1:0] beat_reg;
    reg [     DATA_W-1:0] hold_reg;

    reg                   w_valid_reg;
    reg [     DATA_W-1:0] w_data_reg;
    reg [     STRB_W-1:0] w_strb_reg;
    reg                   w_last_reg;
    reg                   err_valid_reg;
    reg                   stray_valid_reg;

    reg [   NUM_TAGS-1:0] at_ftl_reg;
    reg                   port_open_reg;
    reg [      TAG_W-1:0] port_tag_reg;
    reg [     MARK_W-1:0] in_count_reg;
    reg [     MARK_W-1:0] covered_reg;
    reg                   pass_reg;
    reg                   held_valid_reg;
    reg [      TAG_W-1:0] held_tag_reg;
    reg [   STATUS_W-1:0] held_status_reg;
    reg [     MARK_W-1:0] held_mark_reg;
    reg                   held_covered_reg;
    reg                   done_valid_reg;
    reg [      TAG_W-1:0] done_tag_reg;
    reg [   STATUS_W-1:0] done_status_reg;
    reg [      CNT_W-1:0] done_fence_reg;
    reg                   done_stray_reg;
    reg [      TAG_W-1:0] done_stray_tag_reg;
    reg                   wait_open_reg;
    reg [      TAG_W-1:0] wait_tag_reg;

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Check the tag of a first beat at the port
    // A done of the same tag taken in that cycle wins, and the packet counts as arriving
    // after it.
    wire port_take = s_axis_m2h_tvalid && s_axis_m2h_tready;
    wire port_first = port_take && !port_open_reg;
    wire done_take = s_media_done_valid && s_media_done_ready;
    wire port_drop = !at_ftl_reg[s_axis_m2h_tid] ||
                     (done_take && (s_media_done_tag == s_axis_m2h_tid));

    // Take packets through one skid buffer
    wire head_valid;
    wire head_ready;
    wire [IN_W-1:0] head;

    rnv_skid #(
        .WIDTH(IN_W)
    ) u_in_skid (
        .clk    (clk),
        .rst    (rst),
        .clear  (ctl_clear),
        .s_valid(s_axis_m2h_tvalid),
        .s_ready(s_axis_m2h_tready),
        .s_data ({port_drop, s_axis_m2h_tlast, s_axis_m2h_tuser, s_axis_m2h_tid, s_axis_m2h_tdata}),
        .m_valid(head_valid),
        .m_ready(head_ready),
        .m_data (head)
    );

    wire [DATA_W-1:0] head_data = head[DATA_W-1:0];
    wire [TAG_W-1:0] head_tid = head[DATA_W+:TAG_W];
    wire [CHUNK_W-1:0] head_chunk = head[DATA_W+TAG_W+:CHUNK_W];
    wire head_last = head[IN_W-2];
    wire head_drop = head[IN_W-1];
    wire head_take = head_valid && head_ready;

    // Size the bursts of a resolved chunk
    // Only the beat counts of the spans and the sum are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SPAN_W-1:0] span0 = {{(SPAN_W - 5) {1'b0}}, m2h_res_rsp_addr0[4:0]} +
                              {1'b0, m2h_res_rsp_len0} - 1'b1;
    wire [SPAN_W-1:0] span1 = {{(SPAN_W - 5) {1'b0}}, m2h_res_rsp_addr1[4:0]} +
                              {1'b0, m2h_res_rsp_len1} - 1'b1;
    wire [SPAN_W-1:0] chunk_bytes = {1'b0, m2h_res_rsp_len0} + {1'b0, m2h_res_rsp_len1};
    /* verilator lint_on UNUSEDSIGNAL */

    // Step through one packet
    wire in_idle = (state_reg == ST_IDLE);
    wire in_resolve = (state_reg == ST_RESOLVE);
    wire in_stream = (state_reg == ST_STREAM);
    wire in_drop = (state_reg == ST_DROP);
    wire req_take = m2h_res_req_valid && m2h_res_req_ready;
    wire rsp_take = in_resolve && req_sent_reg && m2h_res_rsp_valid;
    wire aw_take = m2h_aw_valid && m2h_aw_ready;

    wire [BEATS_W-1:0] last_beat = has1_reg ? aw0_len_reg + aw1_len_reg + 1'b1 : aw0_len_reg;
    wire burst_ok = burst_reg ? aw1_done_reg : aw0_done_reg;
    wire more_in = (beat_reg < limit_reg);
    wire need_in = !in_ended_reg && more_in;
    wire w_open = !w_valid_reg || m2h_w_ready;
    wire emit = in_stream && !w_done_reg && burst_ok && w_open && (!need_in || head_valid);
    wire take_in = emit && need_in;
    wire excess = in_stream && head_valid && !in_ended_reg && !more_in;
    wire burst_end = burst_reg ? (beat_reg == last_beat) : (beat_reg == aw0_len_reg);
    wire early_end = take_in && head_last && (beat_reg + 1'b1 != limit_reg);
    wire cancel = in_stream && ctl_stop && aw0_done_reg && has1_reg && !aw1_done_reg;

    assign head_ready = take_in || excess || (in_drop && head_valid);

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            state_reg       <= ST_IDLE;
            req_sent_reg    <= 1'b0;
            aw0_done_reg    <= 1'b0;
            aw1_done_reg    <= 1'b0;
            has1_reg        <= 1'b0;
            burst_reg       <= 1'b0;
            w_done_reg      <= 1'b0;
            in_ended_reg    <= 1'b0;
            prev_took_reg   <= 1'b0;
            err_sent_reg    <= 1'b0;
            beat_reg        <= {BEATS_W{1'b0}};
            err_valid_reg   <= 1'b0;
            stray_valid_reg <= 1'b0;
        end else begin
            err_valid_reg   <= 1'b0;
            stray_valid_reg <= 1'b0;

            case (state_reg)
                ST_IDLE: begin
                    if (head_valid) begin
                        state_reg       <= (ctl_stop || head_drop) ? ST_DROP : ST_RESOLVE;
                        stray_valid_reg <= head_drop && !ctl_stop;
                        err_sent_reg    <= 1'b0;
                    end
                end

                ST_RESOLVE: begin
                    if (req_take) begin
                        req_sent_reg <= 1'b1;
                    end
                    if (rsp_take) begin
                        req_sent_reg <= 1'b0;
                        if (m2h_res_rsp_err || ctl_stop) begin
                            state_reg     <= ST_DROP;
                            err_valid_reg <= m2h_res_rsp_err && !ctl_stop;
                        end else begin
                            state_reg     <= ST_STREAM;
                            has1_reg      <= (m2h_res_rsp_len1 != {`RNV_SEG_LEN_W{1'b0}});
                            aw0_done_reg  <= 1'b0;
                            aw1_done_reg  <= 1'b0;
                            burst_reg     <= 1'b0;
                            w_done_reg    <= 1'b0;
                            in_ended_reg  <= 1'b0;
                            prev_took_reg <= 1'b0;
                            beat_reg      <= {BEATS_W{1'b0}};
                        end
                    end
                end

                ST_STREAM: begin
                    // Issue the addresses
                    if (aw_take) begin
                        if (aw0_done_reg) begin
                            aw1_done_reg <= 1'b1;
                        end else begin
                            aw0_done_reg <= 1'b1;
                        end
                    end

                    // Emit write beats
                    if (emit) begin
                        beat_reg      <= beat_reg + 1'b1;
                        prev_took_reg <= take_in;
                        if (burst_end) begin
                            if (!burst_reg && has1_reg) begin
                                burst_reg <= 1'b1;
                            end else begin
                                w_done_reg <= 1'b1;
                            end
                        end
                    end

                    // Follow the incoming packet
                    if ((take_in || excess) && head_last) begin
                        in_ended_reg <= 1'b1;
                    end
                    if ((early_end || excess) && !err_sent_reg && !ctl_stop) begin
                        err_valid_reg <= 1'b1;
                        err_sent_reg  <= 1'b1;
                    end

                    // Give up the second burst when stopped before its address
                    if (cancel) begin
                        has1_reg <= 1'b0;
                        if (burst_reg || (emit && burst_end)) begin
                            w_done_reg <= 1'b1;
                        end
                    end

                    // Leave when both sides are done
                    if (ctl_stop && !aw0_done_reg) begin
                        state_reg <= ST_DROP;
                    end else if (w_done_reg && in_ended_reg) begin
                        state_reg <= ST_IDLE;
                    end
                end

                default: begin
                    if (head_valid && head_last) begin
                        state_reg <= ST_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (in_idle && head_valid) begin
            cur_tag_reg <= head_tid;
        end
        if (rsp_take) begin
            rot_reg      <= m2h_res_rsp_addr0[4:2];
            aw0_addr_reg <= m2h_res_rsp_addr0[`RNV_ADDR_W-1:5];
            aw0_len_reg  <= span0[12:5];
            aw1_addr_reg <= m2h_res_rsp_addr1[`RNV_ADDR_W-1:5];
            aw1_len_reg  <= span1[12:5];
            limit_reg    <= chunk_bytes[12:5];
        end else if (cancel) begin
            limit_reg <= aw0_len_reg + 1'b1;
        end
        if (take_in) begin
            hold_reg <= head_data;
        end
    end

    // Shift the packet bytes to the host offset
    wire [DATA_W-1:0] w_aligned;
    wire [3:0] w_shift = 4'd8 - {1'b0, rot_reg};
    wire [STRB_W-1:0] low_lanes = ~({STRB_W{1'b1}} << {rot_reg, 2'b00});
    wire [STRB_W-1:0] w_strb_next = (low_lanes & {STRB_W{prev_took_reg}}) |
                                    (~low_lanes & {STRB_W{take_in}});

    rnv_dma_align #(
        .WIDTH  (DATA_W),
        .SHIFT_W(4)
    ) u_align (
        .low_word (hold_reg),
        .high_word(head_data),
        .shift    (w_shift),
        .aligned  (w_aligned)
    );

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            w_valid_reg <= 1'b0;
        end else if (emit) begin
            w_valid_reg <= 1'b1;
        end else if (m2h_w_ready) begin
            w_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (emit) begin
            w_data_reg <= w_aligned;
            w_strb_reg <= w_strb_next;
            w_last_reg <= burst_end;
        end
    end

    // Count beats taken at the port and beats already behind an issued address
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            port_open_reg <= 1'b0;
            in_count_reg  <= {MARK_W{1'b0}};
            covered_reg   <= {MARK_W{1'b0}};
        end else begin
            if (port_take) begin
                port_open_reg <= !s_axis_m2h_tlast;
            end
            in_count_reg <= in_count_reg + {{(MARK_W - 1) {1'b0}}, port_take};
            covered_reg  <= covered_reg + {{(MARK_W - 1) {1'b0}}, head_take};
        end
    end

    always @(posedge clk) begin
        if (port_first) begin
            port_tag_reg <= s_axis_m2h_tid;
        end
    end

    // Follow the tags at the FTL
    // A command accepted in the cycle of a done of its tag stays at the FTL.
    wire [NUM_TAGS-1:0] acc_set = media_acc_valid ? (TAG_ONE << media_acc_tag) : {NUM_TAGS{1'b0}};
    wire [NUM_TAGS-1:0] done_clear = done_take ? (TAG_ONE << s_media_done_tag) : {NUM_TAGS{1'b0}};

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            at_ftl_reg <= {NUM_TAGS{1'b0}};
        end else begin
            at_ftl_reg <= (at_ftl_reg & ~done_clear) | acc_set;
        end
    end

    // Check the open Writes and the packet open at the port a cycle ahead, so that no path
    // runs from the done port back to its ready.
    wire port_open_next = port_take ? !s_axis_m2h_tlast : port_open_reg;
    wire [TAG_W-1:0] port_tag_next = port_first ? s_axis_m2h_tid : port_tag_reg;
    wire port_hit_next = port_open_next && (port_tag_next == s_media_done_tag);
    wire done_wait = s_media_done_valid && !done_take;

    wire [MARK_W-1:0] mark_now = in_count_reg + {{(MARK_W - 1) {1'b0}}, port_take};
    wire out_free = !done_valid_reg || done_ready;
    wire held_covered = held_covered_reg || (covered_reg == held_mark_reg);
    wire done_kept = done_take && !ctl_stop && at_ftl_reg[s_media_done_tag];
    wire done_stray = done_take && !ctl_stop && !at_ftl_reg[s_media_done_tag];

    // Keep every done back while the second burst lacks its address. The last stream beat
    // leaves the skid in the first burst, yet its upper bytes (or, after an early tlast, the
    // zero-strobe rest) still go out in the second, so the beat count alone is not enough.
    wire aw_owed = in_stream && aw0_done_reg && has1_reg && !aw1_done_reg;
    wire held_go = held_valid_reg && held_covered && !h2m_open[held_tag_reg] && out_free &&
                   !ctl_stop && !aw_owed;
    wire bypass_go = done_kept && (covered_reg == mark_now) && out_free && !aw_owed;
    wire hold_new = done_kept && !bypass_go;

    assign s_media_done_ready = live_reg && !held_valid_reg &&
                                (ctl_stop || (pass_reg && !done_stray_reg));

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            pass_reg       <= 1'b0;
            wait_open_reg  <= 1'b0;
            held_valid_reg <= 1'b0;
            done_valid_reg <= 1'b0;
        end else begin
            pass_reg      <= done_wait && !h2m_open[s_media_done_tag] && !port_hit_next;
            wait_open_reg <= done_wait && h2m_open[s_media_done_tag] && !ctl_stop;

            if (hold_new) begin
                held_valid_reg <= 1'b1;
            end else if (held_go || ctl_stop) begin
                held_valid_reg <= 1'b0;
            end

            if (held_go || bypass_go) begin
                done_valid_reg <= 1'b1;
            end else if (done_ready) begin
                done_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (s_media_done_valid) begin
            wait_tag_reg <= s_media_done_tag;
        end

        if (hold_new) begin
            held_tag_reg     <= s_media_done_tag;
            held_status_reg  <= s_media_done_status;
            held_mark_reg    <= mark_now;
            held_covered_reg <= 1'b0;
        end else if (covered_reg == held_mark_reg) begin
            held_covered_reg <= 1'b1;
        end

        if (held_go) begin
            done_tag_reg    <= held_tag_reg;
            done_status_reg <= held_status_reg;
            done_fence_reg  <= wr_issue_count;
        end else if (bypass_go) begin
            done_tag_reg    <= s_media_done_tag;
            done_status_reg <= s_media_done_status;
            done_fence_reg  <= wr_issue_count;
        end
    end

    // Report FTL faults
    // A done for a tag not at the FTL is logged from its own register, in the first cycle
    // without a packet fault, and the done port stays closed until then.
    wire pkt_evt = err_valid_reg || stray_valid_reg;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            done_stray_reg <= 1'b0;
        end else if (done_stray) begin
            done_stray_reg <= 1'b1;
        end else if (!pkt_evt && !ctl_stop) begin
            done_stray_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (done_stray) begin
            done_stray_tag_reg <= s_media_done_tag;
        end
    end

    // Drive outputs
    assign m2h_res_req_valid = in_resolve && !req_sent_reg;
    assign m2h_res_req_tag = head_tid;
    assign m2h_res_req_chunk = head_chunk;
    assign m2h_aw_valid = in_stream && !ctl_stop && (!aw0_done_reg || (has1_reg && !aw1_done_reg));
    assign m2h_aw_addr = {(aw0_done_reg ? aw1_addr_reg : aw0_addr_reg), 5'b00000};
    assign m2h_aw_len = aw0_done_reg ? aw1_len_reg : aw0_len_reg;
    assign m2h_aw_tag = cur_tag_reg;
    assign m2h_w_valid = w_valid_reg;
    assign m2h_w_data = w_data_reg;
    assign m2h_w_strb = w_strb_reg;
    assign m2h_w_last = w_last_reg;
    assign done_valid = done_valid_reg;
    assign done_tag = done_tag_reg;
    assign done_status = done_status_reg;
    assign done_fence = done_fence_reg;
    assign m2h_held_valid = wait_open_reg;
    assign m2h_held_tag = wait_tag_reg;
    assign ftl_err_valid = err_valid_reg && !ctl_stop;
    assign ftl_err_tag = cur_tag_reg;
    assign ftl_evt_valid = (pkt_evt || done_stray_reg) && !ctl_stop;
    assign ftl_evt_tag = pkt_evt ? cur_tag_reg : done_stray_tag_reg;
    assign m2h_idle = in_idle && !head_valid && !port_open_reg && !w_valid_reg;

endmodule
