// Raw flash operations for firmware
`include "rnv_ftl_defs.vh"

module rnv_ftl_gc_raw (
    input wire clk,
    input wire rst,

    // Operation, held by the registers until it is acknowledged
    input  wire                               start,
    input  wire [        `RNV_FTL_GCOP_W-1:0] cmd,
    input  wire [`RNV_FTL_UNITS_PER_PAGE-1:0] unit_mask,
    input  wire [    `RNV_FTL_MAP_PAGE_W-1:0] addr,
    output wire                               busy,
    output wire                               finish,
    input  wire                               ack,
    output wire [         `RNV_FTL_FST_W-1:0] result,
    output wire [         `RNV_FTL_RST_W-1:0] result_dstat,
    output wire [         `RNV_FTL_RST_W-1:0] result_mstat,
    output wire [        `RNV_FTL_META_W-1:0] result_meta,

    // Raw slots
    output wire                       slot_req,
    input  wire                       slot_grant,
    input  wire                       slot_rsp_valid,
    input  wire [`RNV_FTL_SLOT_W-1:0] slot_rsp_slot,
    output wire                       rel_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] rel_slot,

    // Flash operation
    output wire                                               op_req,
    input  wire                                               op_fire,
    output wire [                         `RNV_FTL_FOP_W-1:0] op,
    output wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] op_slots,
    input  wire                                               rsp_valid,
    input  wire [                        `RNV_FTL_SLOT_W-1:0] rsp_slot,
    input  wire [                         `RNV_FTL_RST_W-1:0] rsp_dstat,
    input  wire [                         `RNV_FTL_RST_W-1:0] rsp_mstat,
    input  wire [                        `RNV_FTL_META_W-1:0] rsp_meta,
    input  wire                                               done_valid,
    input  wire [                         `RNV_FTL_FST_W-1:0] done_status,

    // Data moves between the raw buffer and the slots
    output wire                           rmove_req_valid,
    input  wire                           rmove_req_ready,
    output wire [    `RNV_FTL_MOVE_W-1:0] rmove_req_dir,
    output wire [    `RNV_FTL_SLOT_W-1:0] rmove_req_slot,
    output wire [`RNV_FTL_MAP_PAGE_W-1:0] rmove_req_addr,
    input  wire                           rmove_done_valid
);

    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam IDX_W = `RNV_FTL_UNIT_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;

    localparam [3:0] R_IDLE = 4'd0;
    localparam [3:0] R_SLOT = 4'd1;
    localparam [3:0] R_SLOT_W = 4'd2;
    localparam [3:0] R_FILL = 4'd3;
    localparam [3:0] R_FILL_W = 4'd4;
    localparam [3:0] R_OP = 4'd5;
    localparam [3:0] R_WAIT = 4'd6;
    localparam [3:0] R_SAVE = 4'd7;
    localparam [3:0] R_SAVE_W = 4'd8;
    localparam [3:0] R_REL = 4'd9;
    localparam [3:0] R_FINISH = 4'd10;

    wire live = !rst;

    reg [3:0] state_reg;
    reg [UNITS-1:0] left_reg;
    reg [UNITS*SLOT_W-1:0] slots_reg;
    reg slot_req_reg;
    reg op_req_reg;
    reg move_req_reg;
    reg [`RNV_FTL_MAP_PAGE_W-1:0] move_addr_reg;
    reg [SLOT_W-1:0] move_slot_reg;
    reg rel_valid_reg;
    reg [SLOT_W-1:0] rel_slot_reg;
    reg [`RNV_FTL_FST_W-1:0] result_reg;
    reg [`RNV_FTL_RST_W-1:0] dstat_reg;
    reg [`RNV_FTL_RST_W-1:0] mstat_reg;
    reg [`RNV_FTL_META_W-1:0] meta_reg;

    wire is_read = (cmd == `RNV_FTL_GCOP_RAW_READ);
    wire is_prog = (cmd == `RNV_FTL_GCOP_RAW_PROG);

    // Next unit of the mask still to handle
    wire unit_found;
    wire [IDX_W-1:0] unit_index;

    rnv_find #(
        .N    (UNITS),
        .IDX_W(IDX_W)
    ) u_find_unit (
        .bits (left_reg),
        .found(unit_found),
        .index(unit_index)
    );

    reg [SLOT_W-1:0] unit_slot;
    integer i;

    always @(*) begin
        unit_slot = {SLOT_W{1'b0}};
        for (i = 0; i < UNITS; i = i + 1) begin
            if (unit_index == i[IDX_W-1:0]) begin
                unit_slot = slots_reg[i*SLOT_W+:SLOT_W];
            end
        end
    end

    // Run the steps: slots, fill for a program, the operation, save for a read, release
    integer k;
    always @(posedge clk) begin
        if (rst) begin
            state_reg     <= R_IDLE;
            left_reg      <= {UNITS{1'b0}};
            slots_reg     <= {(UNITS * SLOT_W) {1'b0}};
            slot_req_reg  <= 1'b0;
            op_req_reg    <= 1'b0;
            move_req_reg  <= 1'b0;
            rel_valid_reg <= 1'b0;
            result_reg    <= `RNV_FTL_FST_DONE;
            dstat_reg     <= `RNV_FTL_RST_CLEAN;
            mstat_reg     <= `RNV_FTL_RST_CLEAN;
            meta_reg      <= {`RNV_FTL_META_W{1'b0}};
        end else begin
            rel_valid_reg <= 1'b0;
            case (state_reg)
                R_IDLE: begin
                    if (start) begin
                        left_reg   <= (is_read || is_prog) ? unit_mask : {UNITS{1'b0}};
                        slots_reg  <= {(UNITS * SLOT_W) {1'b0}};
                        result_reg <= `RNV_FTL_FST_DONE;
                        state_reg  <= R_SLOT;
                    end
                end

                R_SLOT: begin
                    if (unit_found) begin
                        slot_req_reg <= 1'b1;
                        state_reg    <= R_SLOT_W;
                    end else begin
                        left_reg  <= unit_mask;
                        state_reg <= is_prog ? R_FILL : R_OP;
                    end
                end

                R_SLOT_W: begin
                    if (slot_grant) begin
                        slot_req_reg <= 1'b0;
                    end
                    if (slot_rsp_valid) begin
                        for (k = 0; k < UNITS; k = k + 1) begin
                            if (unit_index == k[IDX_W-1:0]) begin
                                slots_reg[k*SLOT_W+:SLOT_W] <= slot_rsp_slot;
                            end
                        end
                        left_reg[unit_index] <= 1'b0;
                        state_reg <= R_SLOT;
                    end
                end

                R_FILL: begin
                    if (unit_found) begin
                        move_req_reg  <= 1'b1;
                        move_addr_reg <= addr + {{(`RNV_FTL_MAP_PAGE_W - IDX_W) {1'b0}}, unit_index};
                        move_slot_reg <= unit_slot;
                        state_reg     <= R_FILL_W;
                    end else begin
                        state_reg <= R_OP;
                    end
                end

                R_FILL_W: begin
                    if (move_req_reg && rmove_req_ready) begin
                        move_req_reg <= 1'b0;
                    end
                    if (rmove_done_valid) begin
                        left_reg[unit_index] <= 1'b0;
                        state_reg <= R_FILL;
                    end
                end

                R_OP: begin
                    op_req_reg <= 1'b1;
                    state_reg  <= R_WAIT;
                end

                R_WAIT: begin
                    if (op_fire) begin
                        op_req_reg <= 1'b0;
                    end
                    if (is_read && rsp_valid && (rsp_slot == unit_slot)) begin
                        dstat_reg <= rsp_dstat;
                        mstat_reg <= rsp_mstat;
                        meta_reg  <= rsp_meta;
                        left_reg  <= unit_mask;
                        state_reg <= R_SAVE;
                    end else if (!is_read && done_valid) begin
                        result_reg <= done_status;
                        left_reg   <= unit_mask;
                        state_reg  <= R_REL;
                    end
                end

                R_SAVE: begin
                    move_req_reg  <= 1'b1;
                    move_addr_reg <= addr;
                    move_slot_reg <= unit_slot;
                    state_reg     <= R_SAVE_W;
                end

                R_SAVE_W: begin
                    if (move_req_reg && rmove_req_ready) begin
                        move_req_reg <= 1'b0;
                    end
                    if (rmove_done_valid) begin
                        state_reg <= R_REL;
                    end
                end

                R_REL: begin
                    if (unit_found && (is_read || is_prog)) begin
                        rel_valid_reg <= 1'b1;
                        rel_slot_reg <= unit_slot;
                        left_reg[unit_index] <= 1'b0;
                    end else begin
                        state_reg <= R_FINISH;
                    end
                end

                R_FINISH: begin
                    if (ack) begin
                        state_reg <= R_IDLE;
                    end
                end

                default: begin
                    state_reg <= R_IDLE;
                end
            endcase
        end
    end

    // A program names every unit of the page; the ones outside the mask go as pads.
    wire [`RNV_FTL_FOP_W-1:0] flash_op = is_read ? `RNV_FTL_FOP_READ :
        (is_prog ? `RNV_FTL_FOP_PROGRAM : `RNV_FTL_FOP_ERASE);

    assign busy = (state_reg != R_IDLE);
    assign finish = (state_reg == R_FINISH);
    assign result = result_reg;
    assign result_dstat = dstat_reg;
    assign result_mstat = mstat_reg;
    assign result_meta = meta_reg;

    assign slot_req = live && slot_req_reg;
    assign rel_valid = live && rel_valid_reg;
    assign rel_slot = rel_slot_reg;

    assign op_req = live && op_req_reg;
    assign op = flash_op;
    assign op_slots = slots_reg;

    assign rmove_req_valid = live && move_req_reg;
    assign rmove_req_dir = is_read ? `RNV_FTL_MOVE_TO_MEM : `RNV_FTL_MOVE_TO_SLOT;
    assign rmove_req_slot = move_slot_reg;
    assign rmove_req_addr = move_addr_reg;

endmodule
