// SQ fetch checker
`include "rnv_defs.vh"

module rnv_sq_fetch_checker (
    input logic                      clk,
    input logic                      rst,
    input logic                      ctl_clear,
    input logic                      fetch_en_admin,
    input logic                      fetch_en_io,
    input logic [    `RNV_NUM_Q-1:0] sq_ready,
    input logic [               2:0] rsv_avail,
    input logic [               2:0] rsv_avail_io,
    input logic                      rsv_valid,
    input logic [               2:0] rsv_count,
    input logic                      unrsv_valid,
    input logic [               2:0] unrsv_count,
    input logic                      claim_valid,
    input logic                      claim_ready,
    input logic [    `RNV_QID_W-1:0] claim_sqid,
    input logic [               2:0] claim_count,
    input logic                      claim_rsp_valid,
    input logic [               2:0] claim_rsp_count,
    input logic                      consume_valid,
    input logic                      consume_ready,
    input logic [    `RNV_QID_W-1:0] consume_sqid,
    input logic [               2:0] consume_count,
    input logic                      consume_rsp_valid,
    input logic                      fetch_ar_valid,
    input logic                      fetch_ar_ready,
    input logic [   `RNV_ADDR_W-1:0] fetch_ar_addr,
    input logic [`RNV_AXI_LEN_W-1:0] fetch_ar_len,
    input logic                      fetch_r_valid,
    input logic                      fetch_r_ready,
    input logic                      fetch_r_last,
    input logic                      fbeat_valid,
    input logic                      fbeat_half,
    input logic                      fbeat_drop,
    input logic                      cons_done_valid,
    input logic [               2:0] cons_done_count,
    input logic                      fetch_fatal,
    input logic                      io_ar_pending,
    input logic                      io_fetch_open,
    input logic                      claim_wait_reg,
    input logic                      consume_wait_reg,
    input logic [               2:0] reads_open_reg,
    input logic [               2:0] read_fifo_count,
    input logic [               2:0] consume_fifo_count,
    input logic                      read_head_valid,
    input logic [               2:0] head_count,
    input logic                      claim_granted,
    input logic                      consume_push
);

    logic                  fatal_reported;
    logic [           3:0] beats_seen;
    logic                  expect_second_half;
    logic [`RNV_NUM_Q-1:0] eligible_prev;
    logic                  io_claim_taken;
    logic [           2:0] io_reads;
    logic [           3:0] read_is_io;
    logic [           2:0] read_count;

    // Track fatal reports, read beats and entry halves
    always_ff @(posedge clk) begin
        eligible_prev <= sq_ready & {{(`RNV_NUM_Q - 1) {fetch_en_io && (rsv_avail_io != 3'd0)}}, fetch_en_admin};
        if (rst || ctl_clear) begin
            fatal_reported     <= 1'b0;
            beats_seen         <= 4'd0;
            expect_second_half <= 1'b0;
        end else begin
            if (fetch_fatal) begin
                fatal_reported <= 1'b1;
            end
            if (fetch_r_valid && fetch_r_ready) begin
                beats_seen <= fetch_r_last ? 4'd0 : beats_seen + 4'd1;
            end
            if (fbeat_valid) begin
                expect_second_half <= !fbeat_half;
            end
        end
    end

    // Follow I/O claims to their reads, oldest read in bit 0
    wire fetch_ar_take = fetch_ar_valid && fetch_ar_ready;
    wire read_done = fetch_r_valid && fetch_r_ready && fetch_r_last;
    wire io_claim_open = io_claim_taken || (claim_valid && claim_sqid != '0);

    always_ff @(posedge clk) begin
        if (rst || ctl_clear) begin
            io_claim_taken <= 1'b0;
            io_reads       <= 3'd0;
            read_is_io     <= 4'd0;
            read_count     <= 3'd0;
        end else begin
            if (claim_valid && claim_ready) begin
                io_claim_taken <= (claim_sqid != '0);
            end else if (fetch_ar_take || (claim_rsp_valid && claim_rsp_count == 3'd0)) begin
                io_claim_taken <= 1'b0;
            end
            io_reads <= io_reads + 3'(fetch_ar_take && io_claim_taken) - 3'(read_done && read_is_io[0]);
            read_count <= read_count + 3'(fetch_ar_take) - 3'(read_done);
            if (read_done) begin
                read_is_io <= (read_is_io >> 1) | (4'(fetch_ar_take && io_claim_taken) << (read_count - 3'd1));
            end else if (fetch_ar_take) begin
                read_is_io <= read_is_io | (4'(io_claim_taken) << read_count);
            end
        end
    end

    // Shutdown relies on these flags to know when I/O fetch has stopped
    a_io_ar_pending :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) io_ar_pending == io_claim_open);

    a_io_fetch_open :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        io_fetch_open == (io_claim_open || io_reads != 3'd0));

    a_io_quiet_stays :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        !fetch_en_io && !io_ar_pending |=> !io_ar_pending);

    // Outputs quiet in reset
    a_reset_quiet :
    assert property (@(posedge clk) rst && $past(
        rst
    ) |-> !claim_valid && !rsv_valid && !unrsv_valid && !consume_valid && !fetch_ar_valid &&
        !fetch_r_ready && !fbeat_valid && !cons_done_valid && !fetch_fatal);

    // Handshakes hold until taken
    a_claim_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_valid && !claim_ready && !ctl_clear |=> claim_valid && $stable(
        claim_sqid
    ) && $stable(
        claim_count
    ));

    a_consume_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        consume_valid && !consume_ready && !ctl_clear |=>
        consume_valid && $stable(
        consume_sqid
    ) && $stable(
        consume_count
    ));

    a_ar_stable :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fetch_ar_valid && !fetch_ar_ready && !ctl_clear |=>
        fetch_ar_valid && $stable(
        fetch_ar_addr
    ) && $stable(
        fetch_ar_len
    ));

    // One request at a time on each store port
    a_claim_single :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) claim_valid |-> !claim_wait_reg);

    a_claim_rsp_expected :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_rsp_valid |-> claim_wait_reg && claim_rsp_count <= claim_count);

    a_consume_single :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        consume_valid |-> !consume_wait_reg);

    a_consume_rsp_expected :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        consume_rsp_valid |-> consume_wait_reg);

    // Claims stay within reservations, enables and readiness
    a_claim_count_range :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_valid |-> claim_count >= 3'd1 && claim_count <= 3'd4);

    a_rsv_with_claim :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) rsv_valid |-> $rose(
        claim_valid
    ) && rsv_count == claim_count && rsv_count <= $past(
        rsv_avail
    ));

    // I/O SQs reserve only from their own count, which keeps tags for the admin SQ
    a_rsv_io :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        rsv_valid && claim_sqid != '0 |-> rsv_count <= $past(
        rsv_avail_io
    ));

    a_rsv_io_within :
    assert property (@(posedge clk) disable iff (rst) rsv_avail_io <= rsv_avail);

    a_claim_has_rsv :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) $rose(
        claim_valid
    ) |-> rsv_valid);

    a_claim_eligible :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) $rose(
        claim_valid
    ) |-> eligible_prev[claim_sqid]);

    a_claim_queue_range :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_valid |-> claim_sqid < `RNV_NUM_Q);

    a_unrsv_amount :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_rsp_valid && claim_wait_reg |=>
        (unrsv_valid == (claim_count != $past(
        claim_rsp_count
    ))) && (!unrsv_valid || unrsv_count == claim_count - $past(
        claim_rsp_count
    )));

    a_unrsv_only_after_rsp :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) unrsv_valid |-> $past(
        claim_rsp_valid
    ));

    // Reads are whole entries, at most four outstanding
    a_ar_len :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fetch_ar_valid |-> fetch_ar_len[0] && fetch_ar_len <= 8'd7);

    a_ar_entries :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fetch_ar_valid |->
        fetch_ar_addr[5:0] == 6'd0 &&
        {1'b0, fetch_ar_addr[11:5]} + {1'b0, fetch_ar_len} + 9'd1 <= 9'd128);

    a_reads_limit :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        reads_open_reg <= 3'd4 && read_fifo_count + consume_fifo_count <= reads_open_reg);

    a_read_fifo_room :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        claim_granted |-> read_fifo_count < 3'd4);

    a_consume_fifo_room :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        consume_push |-> consume_fifo_count < 3'd4);

    a_beat_has_read :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fetch_r_valid && fetch_r_ready |-> read_head_valid);

    a_beat_count :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fetch_r_valid && fetch_r_ready && read_head_valid |->
        fetch_r_last == (beats_seen == {head_count, 1'b0} - 4'd1));

    // Entries arrive as half pairs
    a_half_order :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fbeat_valid |-> fbeat_half == expect_second_half);

    a_drop_second_half :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        fbeat_drop && fbeat_valid |-> fbeat_half);

    // Completions of consumes and fatal reports
    a_cons_done_count :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        cons_done_valid |-> cons_done_count >= 3'd1 && cons_done_count <= 3'd4);

    a_cons_done_after_rsp :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) cons_done_valid |-> $past(
        consume_rsp_valid
    ));

    a_fatal_once :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) fetch_fatal |-> !fatal_reported);

    a_no_claim_after_fatal :
    assert property (@(posedge clk) disable iff (rst || ctl_clear) fatal_reported |-> !$rose(
        claim_valid
    ));

endmodule

bind rnv_sq_fetch rnv_sq_fetch_checker u_checker (.*);
