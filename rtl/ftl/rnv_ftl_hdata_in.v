// FTL host data intake
`include "rnv_ftl_defs.vh"

module rnv_ftl_hdata_in (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            s_axis_h2m_tvalid,
    output wire                            s_axis_h2m_tready,
    input  wire [   `RNV_FTL_DATA_W-1:0]   s_axis_h2m_tdata,
    input  wire [    `RNV_FTL_TAG_W-1:0]   s_axis_h2m_tid,
    input  wire [`RNV_FTL_H2M_USER_W-1:0]  s_axis_h2m_tuser,
    input  wire                            s_axis_h2m_tlast,
    output wire                            h2m_credit,
    input  wire                            cfg_enable,
    output wire                            chk_req_valid,
    input  wire                            chk_req_ready,
    output wire [    `RNV_FTL_TAG_W-1:0]   chk_req_tag,
    output wire [  `RNV_FTL_CHUNK_W-1:0]   chk_req_chunk,
    input  wire                            chk_rsp_valid,
    input  wire                            chk_rsp_keep,
    input  wire [   `RNV_FTL_SECT_W-1:0]   chk_rsp_first,
    input  wire [`RNV_FTL_SECT_CNT_W-1:0]  chk_rsp_count,
    output wire                            hin_valid,
    output wire [   `RNV_FTL_SLOT_W-1:0]   hin_slot,
    output wire                            hin_flag,
    input  wire                            credit_avail,
    output wire                            credit_take,
    output wire                            credit_drop,
    input  wire                            hsl_valid,
    input  wire [   `RNV_FTL_SLOT_W-1:0]   hsl_slot,
    output wire                            hsl_take,
    output wire                            rel_valid,
    output wire [   `RNV_FTL_SLOT_W-1:0]   rel_slot,
    input  wire                            rel_taken,
    output wire                            write_valid,
    input  wire                            write_ready,
    output wire [   `RNV_FTL_SLOT_W-1:0]   write_slot,
    output wire [   `RNV_FTL_BEAT_W-1:0]   write_beat,
    output wire [   `RNV_FTL_DATA_W-1:0]   write_data,
    output wire                            in_busy
);

    localparam DATA_W = `RNV_FTL_DATA_W;
    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam USER_W = `RNV_FTL_H2M_USER_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam BEAT_W = `RNV_FTL_BEAT_W;
    localparam SECT_W = `RNV_FTL_SECT_W;
    localparam CREDIT_W = `RNV_FTL_CREDIT_CNT_W;
    localparam IN_W = DATA_W + TAG_W + USER_W + 1;
    localparam COUNT_W = BEAT_W + 1;
    localparam [CREDIT_W-1:0] MAX_CREDITS = `RNV_FTL_MAX_CREDITS;
    localparam [CREDIT_W-1:0] CREDIT_ONE = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
    localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

    // Packet states
    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_CHECK = 3'd1;
    localparam [2:0] ST_SLOT = 3'd2;
    localparam [2:0] ST_STORE = 3'd3;
    localparam [2:0] ST_SINK = 3'd4;
    localparam [2:0] ST_END = 3'd5;

    reg                  live_reg;
    reg                  port_packet_reg;
    reg [  CREDIT_W-1:0] credits_reg;
    reg                  credit_pulse_reg;
    reg [           2:0] state_reg;
    reg [    SECT_W-1:0] first_reg;
    reg [   COUNT_W-1:0] expect_reg;
    reg [   COUNT_W-1:0] beats_reg;
    reg [    SLOT_W-1:0] slot_reg;
    reg                  drop_reg;
    reg                  hin_valid_reg;
    reg                  hin_flag_reg;
    reg                  rel_valid_reg;

    wire open = live_reg && !rst;

    // Open the port once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Take beats through one skid buffer
    wire skid_ready;
    wire head_valid;
    wire head_ready;
    wire [IN_W-1:0] head;

    rnv_skid #(
        .WIDTH(IN_W)
    ) u_skid (
        .clk    (clk),
        .rst    (rst),
        .clear  (1'b0),
        .s_valid(s_axis_h2m_tvalid),
        .s_ready(skid_ready),
        .s_data ({s_axis_h2m_tlast, s_axis_h2m_tuser, s_axis_h2m_tid, s_axis_h2m_tdata}),
        .m_valid(head_valid),
        .m_ready(head_ready),
        .m_data (head)
    );

    assign s_axis_h2m_tready = skid_ready && !rst;

    wire [DATA_W-1:0] head_data = head[DATA_W-1:0];
    wire [TAG_W-1:0] head_tid = head[DATA_W+:TAG_W];
    wire [USER_W-1:0] head_user = head[DATA_W+TAG_W+:USER_W];
    wire head_last = head[IN_W-1];
    wire head_flag = head_user[`RNV_FTL_H2M_FLAG];
    wire [CHUNK_W-1:0] head_chunk = head_user[CHUNK_W-1:0];

    // Grant credits while enabled and under the limit
    wire port_take = s_axis_h2m_tvalid && s_axis_h2m_tready;
    wire port_first = port_take && !port_packet_reg;

    assign credit_take = open && cfg_enable && credit_avail && (credits_reg != MAX_CREDITS);

    always @(posedge clk) begin
        if (rst) begin
            port_packet_reg  <= 1'b0;
            credits_reg      <= {CREDIT_W{1'b0}};
            credit_pulse_reg <= 1'b0;
        end else begin
            if (port_take) begin
                port_packet_reg <= !s_axis_h2m_tlast;
            end
            credits_reg      <= credits_reg + (credit_take ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
                                (port_first ? CREDIT_ONE : {CREDIT_W{1'b0}});
            credit_pulse_reg <= credit_take;
        end
    end

    assign h2m_credit = credit_pulse_reg && !rst;

    // Step through one packet at the head
    wire in_idle = (state_reg == ST_IDLE);
    wire in_check = (state_reg == ST_CHECK);
    wire in_slot = (state_reg == ST_SLOT);
    wire in_store = (state_reg == ST_STORE);
    wire in_sink = (state_reg == ST_SINK);

    wire chk_take = chk_req_valid && chk_req_ready;
    wire rsp_take = in_check && chk_rsp_valid;
    wire slot_take = hsl_valid && ((rsp_take && chk_rsp_keep) || in_slot);
    wire room = (beats_reg < expect_reg);
    wire write_now = in_store && head_valid && room;
    wire write_take = write_now && write_ready;
    wire excess = in_store && head_valid && !room;
    wire sink_take = in_sink && head_valid;
    wire pop = write_take || excess || sink_take;
    wire pop_last = pop && head_last;
    wire [COUNT_W-1:0] beats_next = beats_reg + COUNT_ONE;
    wire cut = head_flag || excess || (beats_next != expect_reg);

    assign head_ready = pop;

    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= ST_IDLE;
            drop_reg      <= 1'b0;
            hin_valid_reg <= 1'b0;
            hin_flag_reg  <= 1'b0;
            beats_reg     <= {COUNT_W{1'b0}};
        end else begin
            drop_reg      <= 1'b0;
            hin_valid_reg <= 1'b0;
            case (state_reg)
                ST_IDLE: begin
                    if (chk_take) begin
                        state_reg <= ST_CHECK;
                    end
                end
                ST_CHECK: begin
                    if (rsp_take) begin
                        beats_reg <= {COUNT_W{1'b0}};
                        if (!chk_rsp_keep) begin
                            drop_reg  <= 1'b1;
                            state_reg <= ST_SINK;
                        end else if (hsl_valid) begin
                            state_reg <= ST_STORE;
                        end else begin
                            state_reg <= ST_SLOT;
                        end
                    end
                end
                ST_SLOT: begin
                    if (hsl_valid) begin
                        state_reg <= ST_STORE;
                    end
                end
                ST_STORE, ST_SINK: begin
                    if (pop) begin
                        beats_reg <= beats_next;
                    end
                    if (pop_last) begin
                        hin_valid_reg <= 1'b1;
                        hin_flag_reg  <= cut;
                        state_reg     <= (in_store && cut) ? ST_END : ST_IDLE;
                    end
                end
                default: begin
                    if (!rel_valid_reg) begin
                        state_reg <= ST_IDLE;
                    end
                end
            endcase
        end
    end

    // Keep the answer and the slot of the packet
    always @(posedge clk) begin
        if (rsp_take) begin
            first_reg  <= chk_rsp_first;
            expect_reg <= {chk_rsp_count, 4'b0000};
        end
        if (slot_take) begin
            slot_reg <= hsl_slot;
        end
    end

    // Ask about a packet as soon as its first beat reaches the head
    assign chk_req_valid = in_idle && head_valid && !rst;
    assign chk_req_tag = head_tid;
    assign chk_req_chunk = head_chunk;
    assign hsl_take = slot_take && !rst;
    assign credit_drop = drop_reg && !rst;
    assign hin_valid = hin_valid_reg && !rst;
    assign hin_slot = slot_reg;
    assign hin_flag = hin_flag_reg;

    // Release a kept slot whose chunk was flagged or cut
    always @(posedge clk) begin
        if (rst) begin
            rel_valid_reg <= 1'b0;
        end else if (in_store && pop_last) begin
            rel_valid_reg <= cut;
        end else if (rel_taken) begin
            rel_valid_reg <= 1'b0;
        end
    end

    assign rel_valid = rel_valid_reg && !rst;
    assign rel_slot = slot_reg;

    // Write a beat at the chunk's sector offset
    assign write_valid = write_now && !rst;
    assign write_slot = slot_reg;
    assign write_beat = {first_reg, 4'b0000} + beats_reg[BEAT_W-1:0];
    assign write_data = head_data;

    assign in_busy = port_packet_reg || head_valid || !in_idle;

endmodule
