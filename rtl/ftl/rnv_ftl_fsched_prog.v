// FTL flash scheduler program data
`include "rnv_ftl_defs.vh"

module rnv_ftl_fsched_prog (
    input wire clk,
    input wire rst,

    // Programs in command order
    input  wire                        prog_push,
    input  wire [`RNV_FTL_OP_ID_W-1:0] prog_push_id,
    input  wire                        prog_push_raw,
    output wire                        prog_pop,
    input  wire [                31:0] raw_name,

    // Payload lookup
    output wire                                               look_req,
    output wire [                       `RNV_FTL_OP_ID_W-1:0] look_id,
    input  wire                                               look_grant,
    input  wire                                               look_valid,
    input  wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] look_slots,
    input  wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] look_units,

    // Slot reads and metadata
    output wire                       fbr_req_valid,
    input  wire                       fbr_req_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] fbr_req_slot,
    output wire [`RNV_FTL_BEAT_W-1:0] fbr_req_beat,
    // Response timing is fixed, so only the bound checker reads the valid
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       fbr_rsp_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`RNV_FTL_DATA_W-1:0] fbr_rsp_data,
    output wire                       meta_rd_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] meta_rd_slot,
    input  wire [`RNV_FTL_META_W-1:0] meta_rd_data,

    // Program data out
    output wire                             m_axis_fprog_tvalid,
    input  wire                             m_axis_fprog_tready,
    output wire [      `RNV_FTL_DATA_W-1:0] m_axis_fprog_tdata,
    output wire [     `RNV_FTL_OP_ID_W-1:0] m_axis_fprog_tid,
    output wire [      `RNV_FTL_UNIT_W-1:0] m_axis_fprog_tdest,
    output wire [`RNV_FTL_FPROG_USER_W-1:0] m_axis_fprog_tuser,
    output wire                             m_axis_fprog_tlast
);

    localparam ID_W = `RNV_FTL_OP_ID_W;
    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam UNIT_W = `RNV_FTL_UNIT_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam SLOTS_W = UNITS * SLOT_W;
    localparam BEAT_W = `RNV_FTL_BEAT_W;
    localparam DATA_W = `RNV_FTL_DATA_W;
    localparam META_W = `RNV_FTL_META_W;
    localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
    localparam [UNIT_W-1:0] LAST_UNIT = {UNIT_W{1'b1}};
    localparam PROG_LOG = 3;
    localparam QUEUE_LOG = 2;
    localparam [QUEUE_LOG:0] QUEUE_DEPTH = 1 << QUEUE_LOG;
    localparam ENTRY_W = DATA_W + ID_W + UNIT_W + 1;

    localparam [META_W-1:0] PAD_META = {`RNV_FTL_KIND_PAD, {`RNV_FTL_SEQ_W{1'b0}}, 32'h0};

    // Programs whose command transferred
    wire order_valid;
    wire [ID_W:0] order_head;

    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire order_in_ready;
    wire [PROG_LOG:0] order_count;
    wire queue_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    reg active_reg;
    reg look_wait_reg;
    reg [ID_W-1:0] id_reg;
    reg raw_reg;
    reg [SLOTS_W-1:0] slots_reg;
    reg [UNITS-1:0] real_reg;
    reg [UNIT_W-1:0] unit_reg;
    reg [BEAT_W-1:0] beat_reg;

    assign look_req = order_valid && !active_reg && !look_wait_reg;
    assign look_id  = order_head[ID_W-1:0];
    assign prog_pop = look_grant;

    rnv_fifo #(
        .WIDTH    (ID_W + 1),
        .DEPTH_LOG(PROG_LOG)
    ) u_order (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (prog_push),
        .in_ready (order_in_ready),
        .in_data  ({prog_push_raw, prog_push_id}),
        .out_valid(order_valid),
        .out_ready(look_grant),
        .out_data (order_head),
        .count    (order_count)
    );

    // Beats in flight to the queue: two buffer read stages
    reg s1_valid_reg;
    reg s1_zero_reg;
    reg s1_last_reg;
    reg [UNIT_W-1:0] s1_unit_reg;
    reg [ID_W-1:0] s1_id_reg;
    reg s2_valid_reg;
    reg s2_zero_reg;
    reg s2_last_reg;
    reg [UNIT_W-1:0] s2_unit_reg;
    reg [ID_W-1:0] s2_id_reg;

    wire queue_out_valid;
    wire [ENTRY_W-1:0] queue_out;
    wire [QUEUE_LOG:0] queue_count;

    wire [QUEUE_LOG+1:0] queue_held = {1'b0, queue_count} + {{(QUEUE_LOG + 1) {1'b0}}, s1_valid_reg}
                                    + {{(QUEUE_LOG + 1) {1'b0}}, s2_valid_reg};
    wire credit = queue_held < {1'b0, QUEUE_DEPTH};

    wire unit_real = real_reg[unit_reg];
    reg [SLOT_W-1:0] unit_slot;

    always @(*) begin
        case (unit_reg)
            2'd0: unit_slot = slots_reg[0*SLOT_W+:SLOT_W];
            2'd1: unit_slot = slots_reg[1*SLOT_W+:SLOT_W];
            2'd2: unit_slot = slots_reg[2*SLOT_W+:SLOT_W];
            default: unit_slot = slots_reg[3*SLOT_W+:SLOT_W];
        endcase
    end
    wire beat_last = (beat_reg == LAST_BEAT);

    assign fbr_req_valid = active_reg && unit_real && credit && !rst;
    assign fbr_req_slot  = unit_slot;
    assign fbr_req_beat  = beat_reg;

    wire issue = active_reg && credit && !rst && (unit_real ? fbr_req_ready : 1'b1);

    // Walk the units and beats of the program
    always @(posedge clk) begin
        if (rst) begin
            active_reg <= 1'b0;
            look_wait_reg <= 1'b0;
        end else begin
            look_wait_reg <= look_grant;
            if (look_valid) begin
                active_reg <= 1'b1;
            end else if (issue && beat_last && (unit_reg == LAST_UNIT)) begin
                active_reg <= 1'b0;
            end
        end
        if (look_grant) begin
            id_reg  <= order_head[ID_W-1:0];
            raw_reg <= order_head[ID_W];
        end
        if (look_valid) begin
            slots_reg <= look_slots;
            real_reg  <= look_units;
            unit_reg  <= {UNIT_W{1'b0}};
            beat_reg  <= {BEAT_W{1'b0}};
        end else if (issue) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_last) begin
                unit_reg <= unit_reg + 1'b1;
            end
        end
    end

    // Ask for the metadata as the last beat of a real unit goes out
    reg meta_rd_valid_reg;
    reg [SLOT_W-1:0] meta_rd_slot_reg;

    always @(posedge clk) begin
        if (rst) begin
            meta_rd_valid_reg <= 1'b0;
        end else begin
            meta_rd_valid_reg <= issue && beat_last && unit_real && !raw_reg;
        end
        if (issue && beat_last) begin
            meta_rd_slot_reg <= unit_slot;
        end
    end

    assign meta_rd_valid = meta_rd_valid_reg && !rst;
    assign meta_rd_slot  = meta_rd_slot_reg;

    // Follow each beat through the buffer latency
    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg <= 1'b0;
            s2_valid_reg <= 1'b0;
        end else begin
            s1_valid_reg <= issue;
            s2_valid_reg <= s1_valid_reg;
        end
        s1_zero_reg <= !unit_real;
        s1_last_reg <= beat_last;
        s1_unit_reg <= unit_reg;
        s1_id_reg   <= id_reg;
        s2_zero_reg <= s1_zero_reg;
        s2_last_reg <= s1_last_reg;
        s2_unit_reg <= s1_unit_reg;
        s2_id_reg   <= s1_id_reg;
    end

    // Latch the metadata with the last beat of each unit
    reg [META_W-1:0] meta_reg;
    reg s2_raw_reg;
    reg s1_raw_reg;

    always @(posedge clk) begin
        s1_raw_reg <= raw_reg;
        s2_raw_reg <= s1_raw_reg;
        if (s2_valid_reg && s2_last_reg) begin
            if (s2_zero_reg) begin
                meta_reg <= PAD_META;
            end else if (s2_raw_reg) begin
                meta_reg <= {`RNV_FTL_KIND_RAW, {`RNV_FTL_SEQ_W{1'b0}}, raw_name};
            end else begin
                meta_reg <= meta_rd_data;
            end
        end
    end

    wire [DATA_W-1:0] s2_data = s2_zero_reg ? {DATA_W{1'b0}} : fbr_rsp_data;

    rnv_fifo #(
        .WIDTH    (ENTRY_W),
        .DEPTH_LOG(QUEUE_LOG)
    ) u_queue (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (s2_valid_reg),
        .in_ready (queue_in_ready),
        .in_data  ({s2_last_reg, s2_id_reg, s2_unit_reg, s2_data}),
        .out_valid(queue_out_valid),
        .out_ready(m_axis_fprog_tready && !rst),
        .out_data (queue_out),
        .count    (queue_count)
    );

    assign m_axis_fprog_tvalid = queue_out_valid && !rst;
    assign {m_axis_fprog_tlast, m_axis_fprog_tid, m_axis_fprog_tdest, m_axis_fprog_tdata} = queue_out;

    // Metadata only on the last beat, so a stalled beat never sees it change
    assign m_axis_fprog_tuser = m_axis_fprog_tlast ? meta_reg : {META_W{1'b0}};

endmodule
