// Shutdown and I/O SQ fetch checker
`include "rnv_defs.vh"

module rnv_shutdown_checker (
    input wire                  clk,
    input wire                  rst,
    input wire                  ctl_clear,
    input wire                  claim_valid,
    input wire                  claim_ready,
    input wire [`RNV_QID_W-1:0] claim_sqid,
    input wire                  claim_rsp_valid,
    input wire [           2:0] claim_rsp_count,
    input wire                  fetch_ar_valid,
    input wire                  fetch_ar_ready,
    input wire                  fetch_r_valid,
    input wire                  fetch_r_ready,
    input wire                  fetch_r_last,
    input wire [           1:0] csts_shst,
    input wire                  seq_evt_valid,
    input wire [`RNV_EVT_W-1:0] seq_evt_type
);

    // Follow I/O SQ claims to their reads, which return in order on the fetch ID
    bit io_claim_taken;
    bit io_reads[$];
    bit shutdown_logged;

    wire fetch_ar_take = fetch_ar_valid && fetch_ar_ready;
    wire io_ar_take = fetch_ar_take && io_claim_taken;
    wire io_claim_open = io_claim_taken || (claim_valid && claim_sqid != '0);
    wire shutdown_event = seq_evt_valid && seq_evt_type == `RNV_EVT_SHUTDOWN;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            io_claim_taken  = 0;
            shutdown_logged = 0;
            io_reads.delete();
        end else begin
            if (fetch_ar_take) io_reads.push_back(io_claim_taken);
            if (fetch_r_valid && fetch_r_ready && fetch_r_last && io_reads.size() > 0) begin
                void'(io_reads.pop_front());
            end
            if (claim_valid && claim_ready) begin
                io_claim_taken = (claim_sqid != '0);
            end else if (fetch_ar_take || (claim_rsp_valid && claim_rsp_count == 3'd0)) begin
                io_claim_taken = 0;
            end
            if (shutdown_event) shutdown_logged = 1;
        end
    end

    function automatic bit io_read_open();
        foreach (io_reads[i]) if (io_reads[i]) return 1;
        return 0;
    endfunction

    // No I/O SQ read starts once SHST has left 00 or the shutdown is logged. The port
    // AR rises the cycle after the fetch request is taken, so SHST is checked then.
    a_io_fetch_shutdown :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        io_ar_take |=> csts_shst == 2'b00 && !shutdown_logged)
    else $error("I/O SQ fetch read issued after CSTS.SHST left 00 or after the SHUTDOWN event");

    // Every I/O entry fetched before the shutdown event has reached the tracker
    a_shutdown_counted :
    assert property (@(posedge clk) disable iff (rst || ctl_clear)
        shutdown_event |-> !io_claim_open && !io_read_open())
    else $error("SHUTDOWN event logged with an I/O SQ claim or fetch read in flight");

endmodule

bind rnv_top rnv_shutdown_checker u_shutdown_checker (
    .*,
    .csts_shst    (u_regs.csts_shst),
    .seq_evt_valid(u_regs.seq_evt_valid),
    .seq_evt_type (u_regs.seq_evt_type)
);
