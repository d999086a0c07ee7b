// Host-to-media data mover checker
`include "rnv_defs.vh"

module rnv_dma_h2m_checker (
    input logic                       clk,
    input logic                       rst,
    input logic                       ctl_clear,
    input logic                       ctl_stop,
    input logic                       h2m_cmd_valid,
    input logic                       h2m_cmd_ready,
    input logic [    `RNV_TAG_W-1:0]  h2m_cmd_tag,
    input logic [    `RNV_LEN_W-1:0]  h2m_cmd_len,
    input logic                       h2m_res_req_valid,
    input logic                       h2m_res_req_ready,
    input logic [    `RNV_TAG_W-1:0]  h2m_res_req_tag,
    input logic [  `RNV_CHUNK_W-1:0]  h2m_res_req_chunk,
    input logic                       h2m_res_rsp_valid,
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
    input logic [ `RNV_NUM_TAGS-1:0]  open_reg,
    input logic                       h2m_err_valid,
    input logic                       h2m_idle,
    input logic [                4:0] reads_count,
    input logic                       info_push,
    input logic                       read_room,
    input logic                       r_take,
    input logic                       entry_fill,
    input logic                       out_take,
    input logic                       pkt_open_reg
);

    localparam logic [17:0] CHUNK_BYTES = 18'd4096;

    logic [                 5:0] reads_out;
    logic                        req_out;
    logic [  `RNV_LEN_W-1:0]     cmd_len     [`RNV_NUM_TAGS];
    logic [`RNV_CHUNK_W-1:0]     next_chunk  [`RNV_NUM_TAGS];
    logic [                 8:0] beat_index;
    logic [                 8:0] packet_beats;
    logic [                17:0] chunk_rest;
    logic                        ar_take;
    logic                        r_end;
    logic                        axis_take;
    logic                        last_chunk;

    assign ar_take      = data_ar_valid && data_ar_ready;
    assign r_end        = data_r_valid && data_r_ready && data_r_last;
    assign axis_take    = m_axis_h2m_tvalid && m_axis_h2m_tready;
    assign chunk_rest   = cmd_len[m_axis_h2m_tid] - {1'b0, m_axis_h2m_tuser[4:0], 12'h000};
    assign packet_beats = (chunk_rest >= CHUNK_BYTES) ? 9'd128 : 9'(chunk_rest >> 5);
    assign last_chunk   = chunk_rest <= CHUNK_BYTES;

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

    // Record each Write and follow its chunks
    always_ff @(posedge clk) begin
        if (!rst && h2m_cmd_valid && h2m_cmd_ready) begin
            cmd_len[h2m_cmd_tag]    <= h2m_cmd_len;
            next_chunk[h2m_cmd_tag] <= '0;
        end
        if (!rst && axis_take && m_axis_h2m_tlast) begin
            next_chunk[m_axis_h2m_tid] <= next_chunk[m_axis_h2m_tid] + 1'b1;
        end
    end

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(rst) |->
        !h2m_cmd_ready && !h2m_res_req_valid && !data_ar_valid && !data_r_ready &&
        !m_axis_h2m_tvalid && !h2m_err_valid);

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
        ctl_stop |-> !data_ar_valid);

    // Reads stay inside one page and at most 16 are outstanding
    a_ar_page :
    assert property (@(posedge clk) disable iff (rst)
        data_ar_valid |-> data_ar_addr[4:0] == 5'd0 &&
        ({2'b00, data_ar_addr[11:5]} + {1'b0, data_ar_len} < 9'd128));

    a_reads_limit :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        reads_out <= 6'd16 && (!ar_take || reads_out < 6'd16));

    a_r_expected :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        data_r_valid && data_r_ready |-> reads_out != 6'd0);

    // Read information queue neither overflows nor underflows
    a_info_push :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        info_push |-> read_room);

    a_info_pop :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        r_take |-> reads_count != 5'd0);

    // Resolution responses answer a request
    a_rsp_asked :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_res_rsp_valid |-> req_out);

    // Open Writes: set once, every beat from an open Write, cleared at the last chunk
    a_open_set :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_cmd_valid && h2m_cmd_ready |-> !open_reg[h2m_cmd_tag]);

    a_open_beat :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> open_reg[m_axis_h2m_tid]);

    a_open_clear :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        axis_take && m_axis_h2m_tlast |=> open_reg[$past(m_axis_h2m_tid)] != $past(last_chunk));

    // Chunks in order, each with its own length
    a_chunk_order :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> m_axis_h2m_tuser[4:0] == next_chunk[m_axis_h2m_tid]);

    a_packet_length :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        m_axis_h2m_tvalid |-> m_axis_h2m_tlast == (beat_index + 1'b1 == packet_beats));

    // No packet starts during a controller reset
    a_stop_no_start :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        out_take && !pkt_open_reg |-> !ctl_stop);

    // Errors come from a read error or a chunk without data
    a_err_cause :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_err_valid |->
        $past(r_take && data_r_resp != `RNV_RESP_OKAY) || $past(entry_fill && !ctl_stop));

    // Idle only with nothing in flight
    a_idle :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        h2m_idle |-> reads_out == 6'd0 && !m_axis_h2m_tvalid && !pkt_open_reg);

endmodule

bind rnv_dma_h2m rnv_dma_h2m_checker u_checker (.*);
