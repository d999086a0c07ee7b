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
    localparam [`RNV_SEG_LEN_W-1:0] PAGE_BYTES = 13'd4096;

    // Requests waiting per port
    reg  [               1:0] pend_valid_reg;
    reg  [    `RNV_TAG_W-1:0] pend_tag_reg                                            [0:1];
    reg  [  `RNV_CHUNK_W-1:0] pend_chunk_reg                                          [0:1];

    // Request in service
    reg                       busy_reg;
    reg                       port_reg;
    reg  [    `RNV_TAG_W-1:0] tag_reg;
    reg  [  `RNV_CHUNK_W-1:0] chunk_reg;
    reg                       ttr_send_reg;
    reg                       ttr_wait_reg;
    reg                       ttr_discard_reg;
    reg                       have_tt_reg;
    reg  [    `RNV_LEN_W-1:0] len_reg;
    reg  [   `RNV_SLOT_W-1:0] slot_reg;
    reg                       slot_valid_reg;
    reg                       write_reg;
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

    // Response fields, filled in as the pieces arrive
    reg                       err_reg;
    reg                       last_reg;
    reg  [   `RNV_ADDR_W-1:0] addr0_reg;
    reg  [`RNV_SEG_LEN_W-1:0] len0_reg;
    reg  [  `RNV_ADDR_W-1:12] page1_reg;
    reg  [`RNV_SEG_LEN_W-1:0] len1_reg;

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

    // Plan as soon as the length and PRP1 are known
    wire tt_now = have_tt_reg || tt_rsp;
    wire [`RNV_LEN_W-1:0] len_now = have_tt_reg ? len_reg : ttr_rsp_len;
    wire slot_valid_now = have_tt_reg ? slot_valid_reg : ttr_rsp_slot_valid;
    wire write_now = have_tt_reg ? write_reg : ttr_rsp_write;
    wire [11:0] offset_now = have_w0_reg ? addr0_reg[11:0] : rsp_prp1[11:0];
    wire plan = busy_reg && !planned_reg && tt_now && (have_w0_reg || w0_rsp);

    // Chunk lengths from the command length and PRP1 offset
    wire plan_err = ({1'b0, chunk_reg, 12'd0} >= len_now) || ((port_reg == PORT_M2H) && write_now);
    wire plan_last = ({1'b0, chunk_reg, 12'd0} + 18'd4096 >= len_now);
    wire [5:0] rem_pages = len_now[`RNV_LEN_W-1:12] - {1'b0, chunk_reg};
    wire chunk_full = (rem_pages != 6'd0);
    wire [`RNV_SEG_LEN_W-1:0] first_len = PAGE_BYTES - {1'b0, offset_now};
    wire [`RNV_SEG_LEN_W-1:0] tail_end = {1'b0, offset_now} + {1'b0, len_now[11:0]};
    wire tail_spill = (tail_end > PAGE_BYTES);
    reg [`RNV_SEG_LEN_W-1:0] plan_len0;
    reg [`RNV_SEG_LEN_W-1:0] plan_len1;
    always @(*) begin
        if (plan_err) begin
            plan_len0 = {`RNV_SEG_LEN_W{1'b0}};
            plan_len1 = {`RNV_SEG_LEN_W{1'b0}};
        end else if (chunk_full) begin
            plan_len0 = first_len;
            plan_len1 = {1'b0, offset_now};
        end else if (tail_spill) begin
            plan_len0 = first_len;
            plan_len1 = {1'b0, tail_end[11:0]};
        end else begin
            plan_len0 = {1'b0, len_now[11:0]};
            plan_len1 = {`RNV_SEG_LEN_W{1'b0}};
        end
    end

    wire plan_second = (plan_len1 != {`RNV_SEG_LEN_W{1'b0}});
    wire chunk_zero = (chunk_reg == 5'd0);
    wire chunk_one = (chunk_reg == 5'd1);
    wire need_w1 = !plan_err && !slot_valid_now && (chunk_one || (chunk_zero && plan_second));
    wire need_e0 = !plan_err && slot_valid_now && (chunk_reg != {`RNV_CHUNK_W{1'b0}});
    wire need_e1 = !plan_err && slot_valid_now && plan_second;

    wire complete = busy_reg && planned_reg && !w1_pend_reg && !e0_pend_reg && !e1_pend_reg;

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
    assign pool_rd_addr      = {slot_reg, e0_send_reg ? chunk_reg - 5'd1 : chunk_reg};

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
            len_reg        <= ttr_rsp_len;
            slot_reg       <= ttr_rsp_slot;
            slot_valid_reg <= ttr_rsp_slot_valid;
            write_reg      <= ttr_rsp_write;
        end

        // Take the pages word 0 holds. Word 1 and pool reads replace the others later.
        if (w0_rsp) begin
            addr0_reg[11:0] <= rsp_prp1[11:0];
            case (chunk_reg)
                5'd2: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_page2;
                    page1_reg <= rsp_page3;
                end
                5'd3: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_page3;
                end
                default: begin
                    addr0_reg[`RNV_ADDR_W-1:12] <= rsp_prp1[`RNV_ADDR_W-1:12];
                    page1_reg <= rsp_page2;
                end
            endcase
        end
        if (w1_rsp) begin
            if (chunk_one) begin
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
        if (plan) begin
            err_reg  <= plan_err;
            last_reg <= plan_last;
            len0_reg <= plan_len0;
            len1_reg <= plan_len1;
            if (!plan_second) begin
                page1_reg <= {(`RNV_ADDR_W - 12) {1'b0}};
            end
            if (plan_err) begin
                addr0_reg <= {`RNV_ADDR_W{1'b0}};
            end
        end
    end

endmodule
