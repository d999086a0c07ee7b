// Host-to-media data mover checker
`include "rnv_defs.vh"

module rnv_dma_h2m_checker (
    input logic                       clk,
    input logic                       rst,
    input logic                       ctl_clear,
    input logic                       ctl_stop,
    input logic                       h2m_cmd_valid,
    input logic [    `RNV_TAG_W-1:0]  h2m_cmd_tag,
    input logic                       h2m_credit,
    input logic                       m2h_held_valid,
    input logic [    `RNV_TAG_W-1:0]  m2h_held_tag,
    input logic                       h2m_res_req_valid,
    input logic                       h2m_res_req_ready,
    input logic [    `RNV_TAG_W-1:0]  h2m_res_req_tag,
    input logic [  `RNV_CHUNK_W-1:0]  h2m_res_req_chunk,
    input logic                       h2m_res_rsp_valid,
    input logic                       h2m_res_rsp_err,
    input logic                       h2m_res_rsp_last,
    input logic [`RNV_SEG_LEN_W-1:0]  h2m_res_rsp_len0,
    input logic [`RNV_SEG_LEN_W-1:0]  h2m_res_rsp_len1,
    input logic                       data_ar_valid,
    input logic                       data_ar_ready,
    input logic [   `RNV_ADDR_W-1:0]  data_ar_addr,
    input logic [`RNV_AXI_LEN_W-1:0]  data_ar_len,
    input logic                       data_r_valid,
    input logic                       data_r_ready,
    input logic [                1:0] data_r_resp,
    input logic                       data_r_last,
    input logic                       m_axis_h2m_tvalid,
    input logic                       m_axis_h2m_tready,
    input logic [   `RNV_DATA_W-1:0]  m_axis_h2m_tdata,
    input logic [    `RNV_TAG_W-1:0]  m_axis_h2m_tid,
    input logic [    `RNV_CHUNK_W:0]  m_axis_h2m_tuser,
    input logic                       m_axis_h2m_tlast,
    input logic [ `RNV_NUM_TAGS-1:0]  h2m_open,
    input logic [ `RNV_NUM_TAGS-1:0]  open_reg,
    input logic [ `RNV_NUM_TAGS-1:0]  pend_reg,
    input logic                       walk_load,
    input logic [    `RNV_TAG_W-1:0]  pick,
    input logic                       fill_push,
    input logic [   `RNV_CREDIT_W-1:0] credit_reg,
    input logic                       h2m_err_valid,
    input logic                       h2m_idle,
    input logic [                3:0] chunk_count,
    input logic                       chunk_push,
    input logic                       chunk_room,
    input logic                       head_pop,
    input logic                       r_take,
    input logic                       entry_fill
);

    localparam CREDITS = `RNV_H2M_CREDITS;
    localparam logic [5:0] READS = `RNV_H2M_READS;

    logic [                 5:0] reads_out;
    logic                        req_out;
    logic [ `RNV_NUM_TAGS-1:0]   started;
    logic                        walk_open;
    logic [    `RNV_TAG_W-1:0]   walk_tag;
    logic [  `RNV_CHUNK_W-1:0]   walk_chunk;
    logic [                 8:0] beat_index;
    logic [    `RNV_TAG_W-1:0]   chunk_tag   [$];
    logic [  `RNV_CHUNK_W-1:0]   chunk_index [$];
    logic [                 8:0] chunk_beats [$];
    logic                        chunk_last  [$];
    logic [                 1:0] issue_reads [$];
    logic                        second_read;
    logic                        chunk_known;
    logic                        ar_take;
    logic                        r_end;
    logic                        axis_take;
    logic                        chunk_start;
    logic [                13:0] rsp_bytes;
    int                          credits;
    int                          unsent;
    int                          unopened;
    logic                        head_last;
    logic                        issue_known;
    logic [                 1:0] issue_head;

    assign ar_take     = data_ar_valid && data_ar_ready;
    assign r_end       = data_r_valid && data_r_ready && data_r_last;
    assign axis_take   = m_axis_h2m_tvalid && m_axis_h2m_tready;
    assign chunk_known = chunk_tag.size() != 0;
    assign rsp_bytes   = 14'(h2m_res_rsp_len0) + 14'(h2m_res_rsp_len1);

    // A chunk starts with its first read accepted, or with its filler for a failed
    // resolution
    assign chunk_start = (ar_take && !second_read) || fill_push;

    // Count reads, requests and packet beats
    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            reads_out  <= '0;
            req_out    <= 1'b0;
            beat_index <= '0;
        end else begin
            reads_out <= reads_out + 6'(ar_take) - 6'(r_end);
            if (h2m_res_req_valid && h2m_res_req_ready) begin
                req_out <= 1'b1;
            end else if (h2m_res_rsp_valid) begin
                req_out <= 1'b0;
            end
            if (axis_take) begin
                beat_index <= m_axis_h2m_tlast ? '0 : beat_index + 1'b1;
            end
        end
    end

    // Count credits held by the unit, started chunks not yet sent and those whose first
    // beat is not yet taken. Only rst clears the credits.
    always_ff @(posedge clk) begin
        if (rst) begin
            credits <= 0;
        end else begin
            credits <= credits + int'(h2m_credit) - int'(chunk_start);
        end
        if (rst || ctl_clear) begin
            unsent   <= 0;
            unopened <= 0;
        end else begin
            unsent   <= unsent + int'(chunk_start) - int'(axis_take && m_axis_h2m_tlast);
            unopened <= unopened + int'(chunk_start) - int'(axis_take && beat_index == '0);
        end
    end

    // Follow starts, the walk of the started Write and the chunks it resolved
    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            started     <= '0;
            walk_open   <= 1'b0;
            second_read <= 1'b0;
            chunk_tag.delete();
            chunk_index.delete();
            chunk_beats.delete();
            chunk_last.delete();
            issue_reads.delete();
        end else begin
            // Reads are issued chunk by chunk in resolution order
            if (ar_take && issue_known) begin
                if (second_read || issue_reads[0] == 2'd1) begin
                    second_read <= 1'b0;
                    void'(issue_reads.pop_front());
                end else begin
                    second_read <= 1'b1;
                end
            end else if (fill_push && issue_known) begin
                void'(issue_reads.pop_front());
            end

            if (h2m_cmd_valid) begin
                started[h2m_cmd_tag] <= 1'b0;
            end
            if (walk_load) begin
                started[pick] <= 1'b1;
                walk_open     <= 1'b1;
                walk_tag      <= pick;
                walk_chunk    <= '0;
            end
            if (h2m_res_rsp_valid && req_out) begin
                walk_chunk <= walk_chunk + 1'b1;
                if (h2m_res_rsp_last || h2m_res_rsp_err) begin
                    walk_open <= 1'b0;
                end
                chunk_tag.push_back(walk_tag);
                chunk_index.push_back(walk_chunk);
                chunk_beats.push_back(h2m_res_rsp_err ? 9'd128 : 9'(rsp_bytes >> 5));
                chunk_last.push_back(h2m_res_rsp_last || h2m_res_rsp_err);
                issue_reads.push_back(h2m_res_rsp_err ? 2'd0 :
                                      (h2m_res_rsp_len1 != '0) ? 2'd2 : 2'd1);
            end

            if (axis_take && m_axis_h2m_tlast && chunk_known) begin
                void'(chunk_tag.pop_front());
                void'(chunk_index.pop_front());
                void'(chunk_beats.pop_front());
                void'(chunk_last.pop_front());
            end
        end
    end

    // Sample queue elements into plain signals, because Verilator cannot take the past
    // value of a queue element
    always_comb begin
        head_last   = chunk_known && chunk_last[0];
        issue_known = issue_reads.size() != 0;
        issue_head  = issue_known ? issue_reads[0] : 2'd0;
    end

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(rst) |->
        !h2m_res_req_valid && !data_ar_valid && !data_r_ready && !m_axis_h2m_tvalid &&
        !h2m_err_valid);

    // Handshakes hold until taken
    a_axis_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid && !m_axis_h2m_tready |=>
        m_axis_h2m_tvalid && $stable(m_axis_h2m_tdata) && $stable(m_axis_h2m_tid) &&
        $stable(m_axis_h2m_tuser) && $stable(m_axis_h2m_tlast));

    a_req_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_res_req_valid && !h2m_res_req_ready && !ctl_clear |=>
        h2m_res_req_valid && $stable(h2m_res_req_tag) && $stable(h2m_res_req_chunk));

    // A read may be withdrawn only by a controller reset
    a_ar_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        data_ar_valid && !data_ar_ready && !ctl_clear |=>
        ctl_stop || (data_ar_valid && $stable(data_ar_addr) && $stable(data_ar_len)));

    a_ar_stop :
    assert property (@(posedge clk) disable iff (rst)
        ctl_stop |-> !data_ar_valid && !fill_push);

    // Reads stay inside one page, and at most 16 are outstanding
    a_ar_page :
    assert property (@(posedge clk) disable iff (rst)
        data_ar_valid |-> data_ar_addr[4:0] == 5'd0 &&
        ({2'b00, data_ar_addr[11:5]} + {1'b0, data_ar_len} < 9'd128));

    a_reads_limit :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        reads_out <= READS && (!ar_take || reads_out < READS));

    a_r_expected :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        data_r_valid && data_r_ready |-> reads_out != 6'd0);

    // Each read belongs to a resolved chunk, in order, and only a chunk's first read
    // starts it
    a_ar_resolved :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        ar_take |-> issue_known && issue_head != 2'd0);

    a_fill_resolved :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fill_push |-> issue_known && issue_head == 2'd0 && !second_read);

    // Chunk queue neither overflows nor underflows
    a_chunk_push :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        chunk_push |-> chunk_room);

    a_chunk_pop :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        head_pop |-> chunk_count != 4'd0);

    a_chunk_push_start :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        chunk_push == chunk_start);

    // A start uses a credit held before its cycle, and the FTL has at most 32 outstanding
    a_credit_held :
    assert property (@(posedge clk) disable iff (rst)
        chunk_start |-> credits > 0);

    a_credit_count :
    assert property (@(posedge clk) disable iff (rst)
        int'(credit_reg) == credits);

    a_credit_limit :
    assert property (@(posedge clk) disable iff (rst)
        credits + unopened <= CREDITS);

    // Every started chunk becomes one packet, and only a started chunk
    a_packet_started :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> unsent > 0);

    a_clear_sent :
    assert property (@(posedge clk) disable iff (rst)
        ctl_clear |-> unsent == 0);

    // Resolutions answer a request and give whole sectors of at most 4 KiB
    a_rsp_asked :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_res_rsp_valid |-> req_out);

    a_rsp_sectors :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_res_rsp_valid && !h2m_res_rsp_err |->
        rsp_bytes != 14'd0 && rsp_bytes[8:0] == 9'd0 && rsp_bytes <= 14'd4096);

    // Pending Writes are open, a pulse names a closed tag, and each pulse starts once
    a_pend_open :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        (pend_reg & ~open_reg) == '0);

    a_open_set :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_cmd_valid |-> !open_reg[h2m_cmd_tag]);

    a_open_now :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_cmd_valid |-> h2m_open[h2m_cmd_tag] && !pend_reg[h2m_cmd_tag]);

    a_start_pending :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        walk_load |-> pend_reg[pick] && !started[pick] && !walk_open && !ctl_stop);

    a_start_held :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        walk_load && m2h_held_valid && pend_reg[m2h_held_tag] |-> pick == m2h_held_tag);

    // Requests follow the chunks of the started Write in order
    a_req_walk :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_res_req_valid |-> walk_open && h2m_res_req_tag == walk_tag &&
        h2m_res_req_chunk == walk_chunk);

    // Every beat from an open Write, packets in start order as resolved, the Write
    // closed at its last chunk
    a_open_beat :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> open_reg[m_axis_h2m_tid]);

    a_packet_known :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> chunk_known && m_axis_h2m_tid == chunk_tag[0] &&
        m_axis_h2m_tuser[`RNV_CHUNK_W-1:0] == chunk_index[0]);

    a_packet_length :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid && chunk_known |->
        m_axis_h2m_tlast == (beat_index + 1'b1 == chunk_beats[0]));

    a_open_clear :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        axis_take && m_axis_h2m_tlast && chunk_known |=>
        open_reg[$past(m_axis_h2m_tid)] != $past(head_last));

    // Errors come from a read error or a chunk without data
    a_err_cause :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_err_valid |->
        $past(r_take && data_r_resp != `RNV_RESP_OKAY) || $past(entry_fill && !ctl_stop));

    // Idle only with nothing in flight or unsent
    a_idle :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_idle |-> reads_out == 6'd0 && !m_axis_h2m_tvalid && unsent == 0);

endmodule

bind rnv_dma_h2m rnv_dma_h2m_checker u_checker (.*);
