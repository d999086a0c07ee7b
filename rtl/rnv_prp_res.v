// PRP chunk resolution
`include "rnv_defs.vh"

module rnv_prp_res (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    input  wire                      live,
    input  wire                      h2m_res_req_valid,
    output wire                      h2m_res_req_ready,
    input  wire [    `RNV_TAG_W-1:0] h2m_res_req_tag,
    input  wire [  `RNV_CHUNK_W-1:0] h2m_res_req_chunk,
    output wire                      h2m_res_rsp_valid,
    input  wire                      m2h_res_req_valid,
    output wire                      m2h_res_req_ready,
    input  wire [    `RNV_TAG_W-1:0] m2h_res_req_tag,
    input  wire [  `RNV_CHUNK_W-1:0] m2h_res_req_chunk,
    output wire                      m2h_res_rsp_valid,
    output wire                      rsp_err,
    output wire                      rsp_last,
    output wire [   `RNV_ADDR_W-1:0] rsp_addr0,
    output wire [`RNV_SEG_LEN_W-1:0] rsp_len0,
    output wire [   `RNV_ADDR_W-1:0] rsp_addr1,
    output wire [`RNV_SEG_LEN_W-1:0] rsp_len1,
    output wire                      ttr_req_valid,
    input  wire                      ttr_req_ready,
    output wire [    `RNV_TAG_W-1:0] ttr_req_tag,
    input  wire                      ttr_rsp_valid,
    input  wire [    `RNV_LEN_W-1:0] ttr_rsp_len,
    input  wire [   `RNV_SLOT_W-1:0] ttr_rsp_slot,
    input  wire                      ttr_rsp_slot_valid,
    input  wire                      ttr_rsp_write,
    input  wire [               2:0] ttr_rsp_unit_offset,
    output wire                      cmd_req,
    output wire [      `RNV_TAG_W:0] cmd_addr,
    input  wire                      cmd_gnt,
    input  wire                      cmd_rsp_valid,
    input  wire [   `RNV_DATA_W-1:0] cmd_rsp_data,
    output wire                      pool_rd,
    output wire [   `RNV_SLOT_W+4:0] pool_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // List entries are page aligned, which the list walk checks on the way in.
    input  wire [              63:0] pool_rdata
    /* verilator lint_on UNUSEDSIGNAL */
);

    localparam PORT_H2M = 1'b0;
    localparam PORT_M2H = 1'b1;
    localparam SEG_W = `RNV_SEG_LEN_W;
    localparam END_W = `RNV_LEN_W + 1;
    localparam [SEG_W-1:0] PAGE_BYTES = 13'd4096;
    localparam [`RNV_CHUNK_W-1:0] INDEX_ONE = 1;
    localparam [`RNV_CHUNK_W-1:0] INDEX_TWO = 2;
    localparam [`RNV_CHUNK_W-1:0] INDEX_THREE = 3;
    localparam [`RNV_CHUNK_W-1:0] INDEX_FOUR = 4;

    // Requests waiting per port
    reg  [               1:0] pend_valid_reg;
    reg  [    `RNV_TAG_W-1:0] pend_tag_reg                                            [0:1];
    reg  [  `RNV_CHUNK_W-1:0] pend_chunk_reg                                          [0:1];

    // Request in service. The split replaces the chunk index by the page index of segment 0.
    reg                       busy_reg;
    reg                       port_reg;
    reg  [    `RNV_TAG_W-1:0] tag_reg;
    reg  [  `RNV_CHUNK_W-1:0] chunk_reg;
    reg                       ttr_send_reg;
    reg                       ttr_wait_reg;
    reg                       ttr_discard_reg;
    reg                       have_tt_reg;
    reg  [               2:0] unit_offset_reg;
    reg  [   `RNV_SLOT_W-1:0] slot_reg;
    reg                       slot_valid_reg;
    reg                       w0_send_reg;
    reg                       have_w0_reg;
    reg                       planned_reg;
    reg                       w1_send_reg;
    reg                       w1_pend_reg;
    reg                       e0_send_reg;
    reg                       e0_pend_reg;
    reg                       e0_read_reg;
    reg                       e1_send_reg;
    reg                       e1_pend_reg;
    reg                       e1_read_reg;

    // Response fields, filled in as the pieces arrive. len0_reg holds the whole chunk until the split.
    reg                       err_reg;
    reg                       last_reg;
    reg  [   `RNV_ADDR_W-1:0] addr0_reg;
    reg  [         SEG_W-1:0] len0_reg;
    reg  [  `RNV_ADDR_W-1:12] page1_reg;
    reg  [         SEG_W-1:0] len1_reg;

    // Pick a waiting port
    wire [               1:0] arb_grant;
    wire                      arb_idx;
    wire                      arb_any;
    wire                      load = live && !busy_reg && arb_any && !ttr_discard_reg;

    rnv_rr_arb #(
        .N    (2),
        .IDX_W(1)
    ) u_arb (
        .clk        (clk),
        .rst        (rst || clear),
        .req        (pend_valid_reg),
        .advance    (load),
        .grant      (arb_grant),
        .grant_idx  (arb_idx),
        .grant_valid(arb_any)
    );

    wire [`RNV_TAG_W-1:0] cur_tag = busy_reg ? tag_reg : pend_tag_reg[arb_idx];

    // Command word fields
    /* verilator lint_off UNUSEDSIGNAL */
    // Only PRP1, PRP2 and the short-list lanes are needed here.
    wire [`RNV_CMD_W-1:0] cmd_view = {cmd_rsp_data, cmd_rsp_data};
    wire [`RNV_ADDR_W-1:0] rsp_prp1 = cmd_view[`RNV_CMD_PRP1];
    wire [`RNV_ADDR_W-1:0] rsp_prp2 = cmd_view[`RNV_CMD_PRP2];
    /* verilator lint_on UNUSEDSIGNAL */

    // Pages 2 and 3 of a short list sit in lanes 1 and 2 of word 0
    wire [`RNV_ADDR_W-1:12] rsp_page2 = cmd_rsp_data[127:76];
    wire [`RNV_ADDR_W-1:12] rsp_page3 = cmd_rsp_data[191:140];

    wire h2m_take = h2m_res_req_valid && h2m_res_req_ready;
    wire m2h_take = m2h_res_req_valid && m2h_res_req_ready;
    wire ttr_take = ttr_req_valid && ttr_req_ready;
    wire tt_rsp = ttr_rsp_valid && !ttr_discard_reg;
    wire w0_rsp = cmd_rsp_valid && !have_w0_reg;
    wire w1_rsp = cmd_rsp_valid && have_w0_reg;

    // Size the chunk in the cycle the table answers. Counted from the start of the first
    // unit, the data runs from the unit offset to end_pos, and chunk k is its part in unit k.
    wire chunk_zero = (chunk_reg == {`RNV_CHUNK_W{1'b0}});
    wire [`RNV_CHUNK_W:0] chunk_after = {1'b0, chunk_reg} + {{`RNV_CHUNK_W{1'b0}}, 1'b1};
    wire [SEG_W-1:0] unit_bytes = {1'b0, ttr_rsp_unit_offset, 9'd0};
    wire [END_W-1:0] end_pos = {1'b0, ttr_rsp_len} + {{(END_W - SEG_W) {1'b0}}, unit_bytes};
    wire [END_W-1:0] chunk_start = {{(END_W - `RNV_CHUNK_W - 12) {1'b0}}, chunk_reg, 12'd0};
    wire [END_W-1:0] chunk_stop = {{(END_W - `RNV_CHUNK_W - 13) {1'b0}}, chunk_after, 12'd0};
    wire size_outside = chunk_zero ? (ttr_rsp_len == {`RNV_LEN_W{1'b0}}) : (chunk_start >= end_pos);
    wire size_err = size_outside || ((port_reg == PORT_M2H) && ttr_rsp_write);
    wire size_last = (chunk_stop >= end_pos);
    wire [SEG_W-1:0] tail_bytes = (end_pos[11:0] == 12'd0) ? PAGE_BYTES : {1'b0, end_pos[11:0]};
    wire [SEG_W-1:0] whole_bytes = size_last ? tail_bytes : PAGE_BYTES;
    wire [SEG_W-1:0] chunk_bytes = whole_bytes - (chunk_zero ? unit_bytes : {SEG_W{1'b0}});

    // Split at the host page boundary once the size and PRP1 are registered. Every chunk
    // after the first starts on a sector boundary of its unit, so its host offset keeps the
    // PRP1 bits below the sector and moves back one page when the sector count borrows.
    wire plan = busy_reg && !planned_reg && have_tt_reg && have_w0_reg;
    wire [2:0] prp1_sector = addr0_reg[11:9];
    wire borrow = !chunk_zero && (prp1_sector < unit_offset_reg);
    wire [2:0] seg_sector = prp1_sector - unit_offset_reg;
    wire [11:0] seg_offset = chunk_zero ? addr0_reg[11:0] : {seg_sector, addr0_reg[8:0]};
    wire [`RNV_CHUNK_W-1:0] page_index = chunk_reg - {{(`RNV_CHUNK_W - 1) {1'b0}}, borrow};
    wire [SEG_W:0] seg_end = {1'b0, len0_reg} + {2'b00, seg_offset};
    wire seg_fits = (seg_end <= {1'b0, PAGE_BYTES});
    wire [SEG_W-1:0] seg_room = PAGE_BYTES - {1'b0, seg_offset};
    wire plan_second = !err_reg && !seg_fits;
    wire [SEG_W-1:0] plan_len0 = err_reg ? {SEG_W{1'b0}} : (seg_fits ? len0_reg : seg_room);
    wire [SEG_W-1:0] plan_len1 = plan_second ? {1'b0, seg_end[11:0]} : {SEG_W{1'b0}};

    // Word 0 pages were taken by chunk index, pages 2 and 3 move by the borrow
    wire page3_from_b = (chunk_reg == INDEX_THREE) && !borrow;
    wire page2_from_a = (chunk_reg == INDEX_TWO) && borrow;

    wire page_zero = (page_index == {`RNV_CHUNK_W{1'b0}});
    wire page_one = (page_index == INDEX_ONE);
    wire need_w1 = !err_reg && !slot_valid_reg && (page_one || (page_zero && plan_second));
    wire need_e0 = !err_reg && slot_valid_reg && !page_zero;
    wire need_e1 = plan_second && slot_valid_reg;

    wire complete = busy_reg && planned_reg && !w1_pend_reg && !e0_pend_reg && !e1_pend_reg;

    // Pool entry p - 1 holds page p. An entry read for segment 1 is at most 31.
    wire [4:0] entry_index = e0_send_reg ? chunk_reg[4:0] - 5'd1 : chunk_reg[4:0];

    assign h2m_res_req_ready = live && !pend_valid_reg[PORT_H2M];
    assign m2h_res_req_ready = live && !pend_valid_reg[PORT_M2H];
    assign h2m_res_rsp_valid = complete && (port_reg == PORT_H2M);
    assign m2h_res_rsp_valid = complete && (port_reg == PORT_M2H);
    assign rsp_err           = err_reg;
    assign rsp_last          = last_reg;
    assign rsp_addr0         = addr0_reg;
    assign rsp_len0          = len0_reg;
    assign rsp_addr1         = {page1_reg, 12'd0};
    assign rsp_len1          = len1_reg;
    assign ttr_req_valid     = ttr_send_reg || load;
    assign ttr_req_tag       = cur_tag;
    assign cmd_req           = w0_send_reg || w1_send_reg || load;
    assign cmd_addr          = {cur_tag, w1_send_reg};
    assign pool_rd           = e0_send_reg || e1_send_reg;
    assign pool_rd_addr      = {slot_reg, entry_index};

    // Track the pieces of one resolution
    always @(posedge clk) begin
        if (rst || clear) begin
            pend_valid_reg <= 2'b00;
            busy_reg <= 1'b0;
            ttr_send_reg <= 1'b0;
            ttr_wait_reg <= 1'b0;
            have_tt_reg <= 1'b0;
            w0_send_reg <= 1'b0;
            have_w0_reg <= 1'b0;
            planned_reg <= 1'b0;
            w1_send_reg <= 1'b0;
            w1_pend_reg <= 1'b0;
            e0_send_reg <= 1'b0;
            e0_pend_reg <= 1'b0;
            e0_read_reg <= 1'b0;
            e1_send_reg <= 1'b0;
            e1_pend_reg <= 1'b0;
            e1_read_reg <= 1'b0;
            // A table read accepted before the clear still answers, so drop that answer.
            ttr_discard_reg <= !rst && ((ttr_wait_reg && !ttr_rsp_valid) || ttr_take || (ttr_discard_reg && !ttr_rsp_valid));
        end else begin
            // Take requests
            if (h2m_take) begin
                pend_valid_reg[PORT_H2M] <= 1'b1;
            end
            if (m2h_take) begin
                pend_valid_reg[PORT_M2H] <= 1'b1;
            end

            // Start one
            if (load) begin
                pend_valid_reg <= (pend_valid_reg | {m2h_take, h2m_take}) & ~arb_grant;
                busy_reg       <= 1'b1;
                ttr_send_reg   <= !ttr_take;
                ttr_wait_reg   <= ttr_take;
                have_tt_reg    <= 1'b0;
                w0_send_reg    <= !cmd_gnt;
                have_w0_reg    <= 1'b0;
                planned_reg    <= 1'b0;
            end else begin
                if (ttr_take) begin
                    ttr_send_reg <= 1'b0;
                    ttr_wait_reg <= 1'b1;
                end
                if (cmd_gnt) begin
                    w0_send_reg <= 1'b0;
                    w1_send_reg <= 1'b0;
                end
            end

            // Collect the tag table and command words
            if (ttr_rsp_valid) begin
                ttr_discard_reg <= 1'b0;
            end
            if (tt_rsp) begin
                ttr_wait_reg <= 1'b0;
                have_tt_reg  <= 1'b1;
            end
            if (w0_rsp) begin
                have_w0_reg <= 1'b1;
            end
            if (w1_rsp) begin
                w1_pend_reg <= 1'b0;
            end

            // Plan the remaining reads
            if (plan) begin
                planned_reg <= 1'b1;
                w1_send_reg <= need_w1;
                w1_pend_reg <= need_w1;
                e0_send_reg <= need_e0;
                e0_pend_reg <= need_e0;
                e1_send_reg <= need_e1;
                e1_pend_reg <= need_e1;
            end

            // Read the list entries
            e0_read_reg <= e0_send_reg;
            e1_read_reg <= e1_send_reg && !e0_send_reg;
            if (e0_send_reg) begin
                e0_send_reg <= 1'b0;
            end else if (e1_send_reg) begin
                e1_send_reg <= 1'b0;
            end
            if (e0_read_reg) begin
                e0_pend_reg <= 1'b0;
            end
            if (e1_read_reg) begin
                e1_pend_reg <= 1'b0;
            end

            // Answer
            if (complete) begin
                busy_reg <= 1'b0;
            end
        end
    end

    // Request and response fields
    always @(posedge clk) begin
        if (h2m_take) begin
            pend_tag_reg[PORT_H2M]   <= h2m_res_req_tag;
            pend_chunk_reg[PORT_H2M] <= h2m_res_req_chunk;
        end
        if (m2h_take) begin
            pend_tag_reg[PORT_M2H]   <= m2h_res_req_tag;
            pend_chunk_reg[PORT_M2H] <= m2h_res_req_chunk;
        end
        if (load) begin
            port_reg  <= arb_idx;
            tag_reg   <= pend_tag_reg[arb_idx];
            chunk_reg <= pend_chunk_reg[arb_idx];
        end
        if (tt_rsp) begin
            unit_offset_reg <= ttr_rsp_unit_offset;
            slot_reg        <= ttr_rsp_slot;
            slot_valid_reg  <= ttr_rsp_slot_valid;
            err_reg         <= size_err;
            last_reg        <= size_last;
            len0_reg        <= chunk_bytes;
        end

        // Take the word 0 pages that chunk k can reach: pages k - 1 to k + 1 without a slot
        if (w0_rsp) begin
            addr0_reg[11:0] <= rsp_prp1[11:0];
            case (chunk_reg)
                INDEX_TWO, INDEX_THREE: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_page2;
                    page1_reg <= rsp_page3;
                end
                INDEX_FOUR: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_page3;
                end
                default: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_prp1[`RNV_ADDR_W-1:12];
                    page1_reg <= rsp_page2;
                end
            endcase
        end
        if (plan) begin
            chunk_reg <= page_index;
            len0_reg  <= plan_len0;
            len1_reg  <= plan_len1;
            if (err_reg) begin
                addr0_reg <= {`RNV_ADDR_W{1'b0}};
            end else begin
                addr0_reg[11:0] <= seg_offset;
                if (page3_from_b) begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= page1_reg;
                end
            end
            if (!plan_second) begin
                page1_reg <= {(`RNV_ADDR_W - 12) {1'b0}};
            end else if (page2_from_a) begin
                page1_reg <= addr0_reg[`RNV_ADDR_W-1:12];
            end
        end

        // Word 1 and pool reads replace the pages that word 0 does not hold
        if (w1_rsp) begin
            if (chunk_reg == INDEX_ONE) begin
                addr0_reg[`RNV_ADDR_W-1:12] <= rsp_prp2[`RNV_ADDR_W-1:12];
            end else begin
                page1_reg <= rsp_prp2[`RNV_ADDR_W-1:12];
            end
        end
        if (e0_read_reg) begin
            addr0_reg[`RNV_ADDR_W-1:12] <= pool_rdata[`RNV_ADDR_W-1:12];
        end
        if (e1_read_reg) begin
            page1_reg <= pool_rdata[`RNV_ADDR_W-1:12];
        end
    end

endmodule
