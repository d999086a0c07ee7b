// Completion invariants checker
`include "rnv_defs.vh"

module rnv_cpl_invariants_checker (
    input wire                      clk,
    input wire                      rst,
    input wire                      ctl_clear,
    input wire                      qop_valid,
    input wire                      qop_ready,
    input wire [    `RNV_QOP_W-1:0] qop_code,
    input wire [    `RNV_QID_W-1:0] qop_qid,
    input wire [              15:0] qop_value,
    input wire [   `RNV_PAGE_W-1:0] qop_base,
    input wire                      qop_rsp_valid,
    input wire [   `RNV_QRES_W-1:0] qop_rsp_status,
    input wire                      fbeat_valid,
    input wire [    `RNV_QID_W-1:0] fbeat_sqid,
    input wire                      fbeat_half,
    input wire [   `RNV_DATA_W-1:0] fbeat_data,
    input wire                      fbeat_drop,
    input wire                      post_rsp_valid,
    input wire                      post_rsp_busy,
    input wire [   `RNV_ADDR_W-1:0] post_rsp_addr,
    input wire                      creq_valid,
    input wire                      creq_ready,
    input wire [    `RNV_TAG_W-1:0] creq_tag,
    input wire [    `RNV_QID_W-1:0] creq_sqid,
    input wire [    `RNV_CID_W-1:0] creq_cid,
    input wire                      cq_aw_valid,
    input wire                      cq_aw_ready,
    input wire [   `RNV_ADDR_W-1:0] cq_aw_addr,
    input wire                      cq_w_valid,
    input wire                      cq_w_ready,
    input wire [   `RNV_DATA_W-1:0] cq_w_data,
    input wire                      tag_free_valid,
    input wire [    `RNV_TAG_W-1:0] tag_free_tag
);

    localparam int NUM_Q = `RNV_NUM_Q;
    localparam int NUM_TAGS = `RNV_NUM_TAGS;
    localparam int ADDR_W = `RNV_ADDR_W;
    localparam int PTR_W = `RNV_QPTR_W;
    localparam int NO_CQ = -1;

    typedef logic [ADDR_W-1:0] addr_t;

    typedef struct {
        int      cq;
        int      slot;
        logic    phase;
        logic [`RNV_QID_W-1:0] sqid;
        logic [`RNV_CID_W-1:0] cid;
        int      tag;
    } entry_t;

    wire clear = rst || ctl_clear;

    // Ring of each CQ as the host sees it
    logic              cq_live      [NUM_Q];
    logic [ADDR_W-1:0] cq_base      [NUM_Q];
    int                cq_size      [NUM_Q];
    int                cq_post_ptr  [NUM_Q];
    logic              cq_post_phase[NUM_Q];
    int                cq_write_ptr [NUM_Q];
    logic              cq_phase     [NUM_Q];
    int                cq_head      [NUM_Q];
    int                cq_owned     [NUM_Q];
    int                cq_posted    [NUM_Q];

    // Commands fetched and not yet completed, by SQID and CID
    int                fetched      [logic [`RNV_QID_W+`RNV_CID_W-1:0]];
    logic [`RNV_CID_W-1:0] fetch_cid;
    logic              tag_written  [NUM_TAGS];

    // Entries posted and not yet written, in posting order
    // The head entry is offered on AW and W together, and either may go first.
    entry_t            posted_q     [$];
    logic              head_aw_done;
    logic              head_w_done;

    // Operation waiting for its response
    logic              qop_open;
    logic [`RNV_QOP_W-1:0] qop_open_code;
    logic [`RNV_QID_W-1:0] qop_open_qid;
    logic [15:0]       qop_open_value;
    logic [`RNV_PAGE_W-1:0] qop_open_base;

    // Find the CQ whose ring holds an address
    function automatic int ring_of(input logic [ADDR_W-1:0] addr);
        ring_of = NO_CQ;
        for (int q = 0; q < NUM_Q; q++) begin
            if (cq_live[q] && addr >= cq_base[q] && addr < cq_base[q] + addr_t'(unsigned'(cq_size[q] * 16))) begin
                ring_of = q;
            end
        end
    endfunction

    // Decode the handshakes of this cycle
    wire          aw_fire = cq_aw_valid && cq_aw_ready;
    wire          w_fire = cq_w_valid && cq_w_ready;
    wire          post_slot = post_rsp_valid && !post_rsp_busy;
    wire          head_db = qop_valid && qop_ready && qop_code == `RNV_QOP_DB_CQ_HEAD;
    int           post_cq;
    int           aw_cq;
    int           aw_slot;
    int           aw_room;
    entry_t       head;
    logic         head_known;
    logic [127:0] w_entry;
    logic         w_phase;
    logic [15:0]  w_sqid;
    logic [15:0]  w_cid;
    int           w_owed;

    always_comb begin
        post_cq    = ring_of(post_rsp_addr);
        aw_cq      = ring_of(cq_aw_addr);
        aw_slot    = (aw_cq == NO_CQ) ? 0 : int'((cq_aw_addr - cq_base[aw_cq]) >> 4);
        aw_room    = (aw_cq == NO_CQ) ? 0 : cq_size[aw_cq] - 1 - cq_owned[aw_cq];
        head_known = (posted_q.size() != 0);
        head       = head_known ? posted_q[0] : '{NO_CQ, 0, 1'b0, '0, '0, 0};
        w_entry    = head.slot[0] ? cq_w_data[255:128] : cq_w_data[127:0];
        w_phase    = w_entry[112];
        w_sqid     = w_entry[95:80];
        w_cid      = w_entry[111:96];
        w_owed     = fetched.exists({w_sqid[`RNV_QID_W-1:0], w_cid}) ?
                     fetched[{w_sqid[`RNV_QID_W-1:0], w_cid}] : 0;
    end

    // Track queues, fetched commands and entries
    // Ghost updates are blocking and run in order, so that a release, a retired
    // entry and a new post in the same cycle all count. Assertions sample the
    // values from before the edge.
    always @(posedge clk) begin
        if (clear) begin
            qop_open     = 1'b0;
            head_aw_done = 1'b0;
            head_w_done  = 1'b0;
            fetched.delete();
            posted_q.delete();
            for (int t = 0; t < NUM_TAGS; t++) tag_written[t] = 1'b0;
            for (int q = 0; q < NUM_Q; q++) begin
                cq_live[q]   = 1'b0;
                cq_owned[q]  = 0;
                cq_posted[q] = 0;
            end
        end else begin
            automatic logic retire = head_known && (head_aw_done || aw_fire) &&
                                     (head_w_done || w_fire);

            // Release written slots on a head doorbell within the written range
            if (head_db && int'(qop_qid) < NUM_Q && cq_live[qop_qid] &&
                int'(qop_value) < cq_size[qop_qid]) begin
                automatic int span = (int'(qop_value) - cq_head[qop_qid] + cq_size[qop_qid]) %
                                     cq_size[qop_qid];
                if (span <= cq_owned[qop_qid]) begin
                    cq_head[qop_qid]  = int'(qop_value);
                    cq_owned[qop_qid] = cq_owned[qop_qid] - span;
                end
            end

            // Retire the head entry once AW and W both went, then it is the host's
            if (w_fire && w_owed > 0) begin
                fetched[{w_sqid[`RNV_QID_W-1:0], w_cid}] = w_owed - 1;
            end
            if (retire) begin
                automatic entry_t done = posted_q.pop_front();
                head_aw_done       = 1'b0;
                head_w_done        = 1'b0;
                cq_owned[done.cq]  = cq_owned[done.cq] + 1;
                cq_posted[done.cq] = cq_posted[done.cq] - 1;
                if (cq_write_ptr[done.cq] == cq_size[done.cq] - 1) begin
                    cq_write_ptr[done.cq] = 0;
                    cq_phase[done.cq]     = !cq_phase[done.cq];
                end else begin
                    cq_write_ptr[done.cq] = cq_write_ptr[done.cq] + 1;
                end
                tag_written[done.tag] = 1'b1;
            end else begin
                if (aw_fire) head_aw_done = 1'b1;
                if (w_fire) head_w_done = 1'b1;
            end
            if (tag_free_valid) begin
                tag_written[tag_free_tag] = 1'b0;
            end

            // Queue each posted entry with its expected slot and phase
            if (post_slot && post_cq != NO_CQ && creq_valid && creq_ready) begin
                posted_q.push_back('{post_cq, cq_post_ptr[post_cq], cq_post_phase[post_cq],
                                     creq_sqid, creq_cid, int'(creq_tag)});
                cq_posted[post_cq] = cq_posted[post_cq] + 1;
                if (cq_post_ptr[post_cq] == cq_size[post_cq] - 1) begin
                    cq_post_ptr[post_cq]   = 0;
                    cq_post_phase[post_cq] = !cq_post_phase[post_cq];
                end else begin
                    cq_post_ptr[post_cq] = cq_post_ptr[post_cq] + 1;
                end
            end

            // Count each fetched command that was not dropped
            if (fbeat_valid && fbeat_half && !fbeat_drop) begin
                if (fetched.exists({fbeat_sqid, fetch_cid})) begin
                    fetched[{fbeat_sqid, fetch_cid}] = fetched[{fbeat_sqid, fetch_cid}] + 1;
                end else begin
                    fetched[{fbeat_sqid, fetch_cid}] = 1;
                end
            end
            if (fbeat_valid && !fbeat_half) begin
                fetch_cid = fbeat_data[`RNV_CMD_CID];
            end

            // Queue operations take effect at their OK response
            if (qop_rsp_valid && qop_open) begin
                qop_open = 1'b0;
                if (qop_rsp_status == `RNV_QRES_OK && int'(qop_open_qid) < NUM_Q) begin
                    case (qop_open_code)
                        `RNV_QOP_CREATE_CQ: begin
                            cq_live[qop_open_qid]       = 1'b1;
                            cq_base[qop_open_qid]       = {qop_open_base, 12'h000};
                            cq_size[qop_open_qid]       = int'(qop_open_value[PTR_W-1:0]) + 1;
                            cq_post_ptr[qop_open_qid]   = 0;
                            cq_post_phase[qop_open_qid] = 1'b1;
                            cq_write_ptr[qop_open_qid]  = 0;
                            cq_phase[qop_open_qid]      = 1'b1;
                            cq_head[qop_open_qid]       = 0;
                            cq_owned[qop_open_qid]      = 0;
                            cq_posted[qop_open_qid]     = 0;
                        end
                        `RNV_QOP_DELETE_CQ: begin
                            cq_live[qop_open_qid] = 1'b0;
                        end
                        default: begin
                        end
                    endcase
                end
            end
            if (qop_valid && qop_ready) begin
                qop_open       = 1'b1;
                qop_open_code  = qop_code;
                qop_open_qid   = qop_qid;
                qop_open_value = qop_value;
                qop_open_base  = qop_base;
            end
        end
    end

    // Invariant 1: no CQ write to a slot the host has not released
    a_cq_write_in_order :
    assert property (@(posedge clk) disable iff (clear)
        aw_fire |-> head_known && aw_cq == head.cq && aw_slot == head.slot &&
                    aw_slot == cq_write_ptr[aw_cq]);

    a_cq_write_released :
    assert property (@(posedge clk) disable iff (clear)
        aw_fire |-> aw_cq != NO_CQ && aw_room > 0);

    // Invariant 2: one entry per fetched command, with its SQID and CID
    a_entry_owed :
    assert property (@(posedge clk) disable iff (clear)
        w_fire |-> head_known && w_owed > 0 && w_sqid == {10'd0, head.sqid} && w_cid == head.cid);

    a_tag_free_after_entry :
    assert property (@(posedge clk) disable iff (clear)
        tag_free_valid |-> tag_written[tag_free_tag]);

    // Invariant 3: each phase tag equals the pass parity of its slot
    a_phase_parity :
    assert property (@(posedge clk) disable iff (clear)
        w_fire |-> head_known && w_phase == head.phase && w_phase == cq_phase[head.cq]);

    // Invariant 4: a post never finds the CQ full
    a_post_room :
    assert property (@(posedge clk) disable iff (clear)
        post_slot |-> post_cq != NO_CQ &&
                      cq_owned[post_cq] + cq_posted[post_cq] < cq_size[post_cq] - 1 &&
                      post_rsp_addr == cq_base[post_cq] + addr_t'(unsigned'(cq_post_ptr[post_cq] * 16)));

    // Wraps and full rings occur
    c_ring_wrap :
    cover property (@(posedge clk) disable iff (clear)
        w_fire && head_known && head.slot == 0 && !head.phase);
    c_ring_full :
    cover property (@(posedge clk) disable iff (clear)
        post_slot && post_cq != NO_CQ &&
        cq_owned[post_cq] + cq_posted[post_cq] == cq_size[post_cq] - 2);

endmodule

bind rnv_top rnv_cpl_invariants_checker u_cpl_invariants (.*);
