// FTL flash scheduler
`include "rnv_ftl_defs.vh"

module rnv_ftl_fsched (
    input wire clk,
    input wire rst,

    // Flash commands
    output wire                               m_flash_cmd_valid,
    input  wire                               m_flash_cmd_ready,
    output wire [       `RNV_FTL_OP_ID_W-1:0] m_flash_cmd_id,
    output wire [         `RNV_FTL_FOP_W-1:0] m_flash_cmd_op,
    output wire [         `RNV_FTL_DIE_W-1:0] m_flash_cmd_die,
    output wire [          `RNV_FTL_SB_W-1:0] m_flash_cmd_block,
    output wire [        `RNV_FTL_PAGE_W-1:0] m_flash_cmd_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] m_flash_cmd_units,

    // Program data
    output wire                             m_axis_fprog_tvalid,
    input  wire                             m_axis_fprog_tready,
    output wire [      `RNV_FTL_DATA_W-1:0] m_axis_fprog_tdata,
    output wire [     `RNV_FTL_OP_ID_W-1:0] m_axis_fprog_tid,
    output wire [      `RNV_FTL_UNIT_W-1:0] m_axis_fprog_tdest,
    output wire [`RNV_FTL_FPROG_USER_W-1:0] m_axis_fprog_tuser,
    output wire                             m_axis_fprog_tlast,

    // Read data
    input  wire                             s_axis_fread_tvalid,
    output wire                             s_axis_fread_tready,
    input  wire [      `RNV_FTL_DATA_W-1:0] s_axis_fread_tdata,
    input  wire [     `RNV_FTL_OP_ID_W-1:0] s_axis_fread_tid,
    input  wire [      `RNV_FTL_UNIT_W-1:0] s_axis_fread_tdest,
    input  wire [`RNV_FTL_FREAD_USER_W-1:0] s_axis_fread_tuser,
    input  wire                             s_axis_fread_tlast,

    // Flash done
    input  wire                        s_flash_done_valid,
    output wire                        s_flash_done_ready,
    input  wire [`RNV_FTL_OP_ID_W-1:0] s_flash_done_id,
    input  wire [  `RNV_FTL_FST_W-1:0] s_flash_done_status,

    output wire fsched_idle,

    // Pacing, as sent to the allocator
    input wire pace_valid,
    input wire pace_on,

    // Host reads
    input  wire                                               hrd_req_valid,
    output wire                                               hrd_req_ready,
    input  wire [                       `RNV_FTL_PPAGE_W-1:0] hrd_req_page,
    input  wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] hrd_req_units,
    input  wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] hrd_req_slots,
    input  wire [                `RNV_FTL_SECTS_PER_UNIT-1:0] hrd_req_sectors,
    output wire                                               hrd_rsp_valid,
    output wire [                        `RNV_FTL_SLOT_W-1:0] hrd_rsp_slot,
    output wire [                         `RNV_FTL_RST_W-1:0] hrd_rsp_dstat,

    // Segment loads
    input  wire                       mrd_req_valid,
    output wire                       mrd_req_ready,
    input  wire [ `RNV_FTL_PPN_W-1:0] mrd_req_ppn,
    input  wire [`RNV_FTL_SLOT_W-1:0] mrd_req_slot,
    output wire                       mrd_rsp_valid,
    output wire [`RNV_FTL_SLOT_W-1:0] mrd_rsp_slot,
    output wire [ `RNV_FTL_RST_W-1:0] mrd_rsp_dstat,
    output wire [ `RNV_FTL_RST_W-1:0] mrd_rsp_mstat,
    output wire [`RNV_FTL_META_W-1:0] mrd_rsp_meta,

    // Collector operations
    input  wire                                               gop_req_valid,
    output wire                                               gop_req_ready,
    input  wire [                         `RNV_FTL_FOP_W-1:0] gop_req_op,
    input  wire                                               gop_req_raw,
    input  wire [                       `RNV_FTL_PPAGE_W-1:0] gop_req_page,
    input  wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] gop_req_units,
    input  wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] gop_req_slots,
    input  wire [                                       31:0] gop_req_name,
    output wire                                               gop_rsp_valid,
    output wire [                        `RNV_FTL_SLOT_W-1:0] gop_rsp_slot,
    output wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_dstat,
    output wire [                         `RNV_FTL_RST_W-1:0] gop_rsp_mstat,
    output wire [                        `RNV_FTL_META_W-1:0] gop_rsp_meta,
    output wire                                               gop_done_valid,
    output wire [                         `RNV_FTL_DIE_W-1:0] gop_done_die,
    output wire [                         `RNV_FTL_FST_W-1:0] gop_done_status,

    // Buffer ports
    output wire                       fbw_valid,
    input  wire                       fbw_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] fbw_slot,
    output wire [`RNV_FTL_BEAT_W-1:0] fbw_beat,
    output wire [`RNV_FTL_DATA_W-1:0] fbw_data,
    output wire                       fbr_req_valid,
    input  wire                       fbr_req_ready,
    output wire [`RNV_FTL_SLOT_W-1:0] fbr_req_slot,
    output wire [`RNV_FTL_BEAT_W-1:0] fbr_req_beat,
    input  wire                       fbr_rsp_valid,
    input  wire [`RNV_FTL_DATA_W-1:0] fbr_rsp_data,

    // Pages from the allocator
    input  wire                                               pg_req_valid,
    output wire                                               pg_req_ready,
    input  wire [                       `RNV_FTL_PPAGE_W-1:0] pg_req_page,
    input  wire [`RNV_FTL_UNITS_PER_PAGE*`RNV_FTL_SLOT_W-1:0] pg_req_slots,
    input  wire [                `RNV_FTL_UNITS_PER_PAGE-1:0] pg_req_pads,
    input  wire [                      `RNV_FTL_STREAM_W-1:0] pg_req_stream,
    output wire                                               pg_done_valid,
    output wire [                       `RNV_FTL_PPAGE_W-1:0] pg_done_page,
    output wire [                         `RNV_FTL_FST_W-1:0] pg_done_status,
    output wire                                               meta_rd_valid,
    output wire [                        `RNV_FTL_SLOT_W-1:0] meta_rd_slot,
    input  wire [                        `RNV_FTL_META_W-1:0] meta_rd_data
);

    localparam ID_W = `RNV_FTL_OP_ID_W;
    localparam NUM_OPS = `RNV_FTL_NUM_OPS;
    localparam DIE_W = `RNV_FTL_DIE_W;
    localparam NUM_DIES = `RNV_FTL_NUM_DIES;
    localparam PPAGE_W = `RNV_FTL_PPAGE_W;
    localparam UNITS = `RNV_FTL_UNITS_PER_PAGE;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam SLOTS_W = UNITS * SLOT_W;
    localparam SECTS = `RNV_FTL_SECTS_PER_UNIT;
    localparam SB_W = `RNV_FTL_SB_W;
    localparam PAGE_W = `RNV_FTL_PAGE_W;
    localparam FOP_W = `RNV_FTL_FOP_W;

    // Operation kinds
    localparam KIND_W = 3;
    localparam [KIND_W-1:0] KIND_HREAD = 3'd0;
    localparam [KIND_W-1:0] KIND_MREAD = 3'd1;
    localparam [KIND_W-1:0] KIND_GREAD = 3'd2;
    localparam [KIND_W-1:0] KIND_RREAD = 3'd3;
    localparam [KIND_W-1:0] KIND_RPROG = 3'd4;
    localparam [KIND_W-1:0] KIND_ERASE = 3'd5;
    localparam [KIND_W-1:0] KIND_PHOST = 3'd6;
    localparam [KIND_W-1:0] KIND_PGC = 3'd7;

    // Request ports, also the ordering chains of a die
    localparam NUM_PORTS = 4;
    localparam PORT_W = 2;
    localparam [PORT_W-1:0] PORT_HRD = 2'd0;
    localparam [PORT_W-1:0] PORT_MRD = 2'd1;
    localparam [PORT_W-1:0] PORT_PG = 2'd2;
    localparam [PORT_W-1:0] PORT_GOP = 2'd3;

    // Operation payload row {sectors, units, slots, page}
    localparam ROW_W = 64;
    localparam ROW_PAGE_LSB = 0;
    localparam ROW_SLOTS_LSB = PPAGE_W;
    localparam ROW_UNITS_LSB = ROW_SLOTS_LSB + SLOTS_W;
    localparam ROW_SECTS_LSB = ROW_UNITS_LSB + UNITS;
    localparam ROW_USED = ROW_SECTS_LSB + SECTS;
    localparam RAM_DEPTH = 128;
    localparam RAM_ADDR_W = 7;

    // Command queue entry {raw, id, op, die, block, page, units}
    localparam CMD_W = 1 + ID_W + FOP_W + DIE_W + SB_W + PAGE_W + UNITS;

    // Programs waiting for their data
    localparam PROG_LOG = 3;
    localparam PROG_MAX = 1 << PROG_LOG;

    // Gate outputs with the reset itself, because the registers clear a cycle later.
    // Internal steps use live_reg alone, so rst reaches the table only as its synchronous reset.
    reg  live_reg;
    wire live = live_reg && !rst;

    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Operation table
    reg [NUM_OPS-1:0] op_valid_reg;
    reg [NUM_OPS-1:0] op_issued_reg;
    reg [NUM_OPS-1:0] op_wait_reg;
    reg [NUM_OPS-1:0] op_tail_reg;
    reg [ID_W-1:0] op_wait_on_reg[0:NUM_OPS-1];
    reg [DIE_W-1:0] op_die_reg[0:NUM_OPS-1];
    reg [KIND_W-1:0] op_kind_reg[0:NUM_OPS-1];

    reg [1:0] die_count_reg[0:NUM_DIES-1];
    reg paced_reg;
    reg raw_busy_reg;
    reg [31:0] raw_name_reg;
    reg [PROG_LOG:0] prog_wait_reg;
    reg [ID_W-1:0] last_pick_reg;

    function automatic [PORT_W-1:0] port_of;
        input [KIND_W-1:0] kind;
        begin
            case (kind)
                KIND_HREAD: port_of = PORT_HRD;
                KIND_MREAD: port_of = PORT_MRD;
                KIND_PHOST, KIND_PGC: port_of = PORT_PG;
                default: port_of = PORT_GOP;
            endcase
        end
    endfunction

    function automatic is_program;
        input [KIND_W-1:0] kind;
        begin
            is_program = (kind == KIND_RPROG) || (kind == KIND_PHOST) || (kind == KIND_PGC);
        end
    endfunction

    // Read port of the payload RAM, shared in priority order
    wire ram_rd_done;
    wire ram_rd_read;
    wire ram_rd_issue;
    wire ram_rd_prog;
    wire [ID_W-1:0] ram_rd_id;
    // The top bits of a payload row are spare
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROW_W-1:0] ram_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    wire read_look_req;
    wire [ID_W-1:0] read_look_id;
    wire prog_look_req;
    wire [ID_W-1:0] prog_look_id;

    // Accept one request a cycle
    wire [NUM_PORTS-1:0] port_valid;
    wire [NUM_PORTS-1:0] port_grant;
    wire [PORT_W-1:0] port_grant_index;
    wire port_grant_any;
    wire free_found;
    wire [ID_W-1:0] free_id;
    wire gop_is_raw_prog = (gop_req_op == `RNV_FTL_FOP_PROGRAM);

    assign port_valid[PORT_HRD] = hrd_req_valid;
    assign port_valid[PORT_MRD] = mrd_req_valid;
    assign port_valid[PORT_PG]  = pg_req_valid;
    assign port_valid[PORT_GOP] = gop_req_valid && !(gop_is_raw_prog && raw_busy_reg);

    rnv_find #(
        .N    (NUM_OPS),
        .IDX_W(ID_W)
    ) u_free (
        .bits (~op_valid_reg),
        .found(free_found),
        .index(free_id)
    );

    wire accept_open = live_reg && free_found;

    rnv_rr_arb #(
        .N    (NUM_PORTS),
        .IDX_W(PORT_W)
    ) u_accept_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (port_valid & {NUM_PORTS{accept_open}}),
        .advance    (1'b1),
        .grant      (port_grant),
        .grant_idx  (port_grant_index),
        .grant_valid(port_grant_any)
    );

    assign hrd_req_ready = port_grant[PORT_HRD] && live;
    assign mrd_req_ready = port_grant[PORT_MRD] && live;
    assign pg_req_ready  = port_grant[PORT_PG] && live;
    assign gop_req_ready = port_grant[PORT_GOP] && live;

    wire accept = port_grant_any;

    // Shape the accepted request
    reg [KIND_W-1:0] acc_kind;
    reg [PPAGE_W-1:0] acc_page;
    reg [UNITS-1:0] acc_units;
    reg [SLOTS_W-1:0] acc_slots;
    reg [SECTS-1:0] acc_sectors;

    always @(*) begin
        acc_kind = KIND_HREAD;
        acc_page = hrd_req_page;
        acc_units = hrd_req_units;
        acc_slots = hrd_req_slots;
        acc_sectors = hrd_req_sectors;
        case (port_grant_index)
            PORT_MRD: begin
                acc_kind = KIND_MREAD;
                acc_page = mrd_req_ppn[`RNV_FTL_PPN_W-1:`RNV_FTL_UNIT_W];
                acc_units = {{(UNITS - 1) {1'b0}}, 1'b1} << mrd_req_ppn[`RNV_FTL_UNIT_W-1:0];
                acc_slots = {UNITS{mrd_req_slot}};
                acc_sectors = {SECTS{1'b1}};
            end
            PORT_PG: begin
                acc_kind = (pg_req_stream == `RNV_FTL_STREAM_HOST) ? KIND_PHOST : KIND_PGC;
                acc_page = pg_req_page;
                acc_units = ~pg_req_pads;
                acc_slots = pg_req_slots;
                acc_sectors = {SECTS{1'b1}};
            end
            PORT_GOP: begin
                if (gop_req_op == `RNV_FTL_FOP_READ) begin
                    acc_kind = gop_req_raw ? KIND_RREAD : KIND_GREAD;
                end else if (gop_is_raw_prog) begin
                    acc_kind = KIND_RPROG;
                end else begin
                    acc_kind = KIND_ERASE;
                end
                acc_page = gop_req_page;
                acc_units = gop_req_units;
                acc_slots = gop_req_slots;
                acc_sectors = {SECTS{1'b1}};
            end
            default: begin
            end
        endcase
    end

    wire [DIE_W-1:0] acc_die = acc_page[DIE_W-1:0];

    // Find the newest waiting operation of the same die, for every port at once, so the
    // arbitration result only selects an answer at the end of the path
    wire [DIE_W-1:0] port_die[0:NUM_PORTS-1];
    wire [NUM_PORTS-1:0] port_chain_found;
    wire [ID_W-1:0] port_chain_id[0:NUM_PORTS-1];

    assign port_die[PORT_HRD] = hrd_req_page[DIE_W-1:0];
    assign port_die[PORT_MRD] = mrd_req_ppn[`RNV_FTL_UNIT_W+:DIE_W];
    assign port_die[PORT_PG]  = pg_req_page[DIE_W-1:0];
    assign port_die[PORT_GOP] = gop_req_page[DIE_W-1:0];

    genvar g;
    genvar q;
    generate
        for (q = 0; q < NUM_PORTS; q = q + 1) begin : g_port_chain
            localparam [PORT_W-1:0] PORT_ID = q;
            wire [NUM_OPS-1:0] match;

            for (g = 0; g < NUM_OPS; g = g + 1) begin : g_chain
                assign match[g] = op_valid_reg[g] && !op_issued_reg[g] && op_tail_reg[g]
                               && (op_die_reg[g] == port_die[q]) && (port_of(op_kind_reg[g]) == PORT_ID);
            end

            rnv_find #(
                .N    (NUM_OPS),
                .IDX_W(ID_W)
            ) u_chain (
                .bits (match),
                .found(port_chain_found[q]),
                .index(port_chain_id[q])
            );
        end
    endgenerate

    wire chain_found = port_chain_found[port_grant_index];
    wire [ID_W-1:0] chain_id = port_chain_id[port_grant_index];

    // Dies with room, and dies draining for an erase
    reg [NUM_DIES-1:0] die_room;
    reg [NUM_DIES-1:0] die_empty;
    reg [NUM_DIES-1:0] erase_head;
    integer d;
    integer k;

    always @(*) begin
        for (d = 0; d < NUM_DIES; d = d + 1) begin
            die_room[d]  = (die_count_reg[d] != 2'd2);
            die_empty[d] = (die_count_reg[d] == 2'd0);
        end
        erase_head = {NUM_DIES{1'b0}};
        for (k = 0; k < NUM_OPS; k = k + 1) begin
            if (op_valid_reg[k] && !op_issued_reg[k] && !op_wait_reg[k]
                    && (op_kind_reg[k] == KIND_ERASE)) begin
                erase_head[op_die_reg[k]] = 1'b1;
            end
        end
    end

    // Operations that may issue, by priority level
    wire prog_room = (prog_wait_reg != PROG_MAX[PROG_LOG:0]);
    reg [NUM_OPS-1:0] eligible;
    reg [NUM_OPS-1:0] level_read;
    reg [NUM_OPS-1:0] level_paced;
    reg [NUM_OPS-1:0] level_prog;
    reg [NUM_OPS-1:0] level_gc;
    reg [NUM_OPS-1:0] level_last;

    always @(*) begin
        for (k = 0; k < NUM_OPS; k = k + 1) begin
            eligible[k] = op_valid_reg[k] && !op_issued_reg[k] && !op_wait_reg[k];
            if (op_kind_reg[k] == KIND_ERASE) begin
                eligible[k] = eligible[k] && die_empty[op_die_reg[k]];
            end else begin
                eligible[k] = eligible[k] && die_room[op_die_reg[k]] && !erase_head[op_die_reg[k]];
            end
            if (is_program(op_kind_reg[k])) begin
                eligible[k] = eligible[k] && prog_room;
            end
            level_read[k] = eligible[k]
                         && ((op_kind_reg[k] == KIND_HREAD) || (op_kind_reg[k] == KIND_MREAD));
            level_paced[k] = eligible[k] && paced_reg
                          && ((op_kind_reg[k] == KIND_GREAD) || (op_kind_reg[k] == KIND_PGC));
            level_prog[k] = eligible[k]
                         && ((op_kind_reg[k] == KIND_PHOST) || (op_kind_reg[k] == KIND_PGC));
            level_gc[k] = eligible[k] && (op_kind_reg[k] == KIND_GREAD);
            level_last[k] = eligible[k];
        end
    end

    wire [NUM_OPS-1:0] level_set = (|level_read) ? level_read
                                 : (|level_paced) ? level_paced
                                 : (|level_prog) ? level_prog
                                 : (|level_gc) ? level_gc
                                 : level_last;

    // Register the candidates and skip the cycle after a pick, so every pick
    // sees the die counts and links of the one before it
    reg [NUM_OPS-1:0] pick_set_reg;
    reg pick_hold_reg;

    wire pick_found;
    wire [ID_W-1:0] pick_id;

    rnv_rr_find #(
        .N    (NUM_OPS),
        .IDX_W(ID_W)
    ) u_pick (
        .bits (pick_set_reg),
        .last (last_pick_reg),
        .found(pick_found),
        .index(pick_id)
    );

    // Command queue, with room counted for the pick in flight
    reg pick_pending_reg;
    reg [ID_W-1:0] pick_id_reg;
    reg [KIND_W-1:0] pick_kind_reg;
    reg [DIE_W-1:0] pick_die_reg;
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire cmdq_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire cmdq_out_valid;
    wire [CMD_W-1:0] cmdq_out;
    wire [1:0] cmdq_count;
    wire cmd_room = ({1'b0, cmdq_count} + {2'b00, pick_pending_reg}) < 3'd2;

    wire done_fire = s_flash_done_valid && live_reg;
    wire [KIND_W-1:0] done_kind = op_kind_reg[s_flash_done_id];
    wire done_pg = (done_kind == KIND_PHOST) || (done_kind == KIND_PGC);

    assign ram_rd_done = done_fire && done_pg;
    assign ram_rd_read = !ram_rd_done && read_look_req;
    wire pick_fire = live_reg && pick_found && !pick_hold_reg && cmd_room && !ram_rd_done && !read_look_req;
    assign ram_rd_issue = pick_fire;
    assign ram_rd_prog = !ram_rd_done && !read_look_req && !pick_fire && prog_look_req;
    assign ram_rd_id = ram_rd_done ? s_flash_done_id
                     : ram_rd_read ? read_look_id
                     : ram_rd_issue ? pick_id
                     : prog_look_id;

    wire ram_rd_en = ram_rd_done || ram_rd_read || ram_rd_issue || ram_rd_prog;

    rnv_ram_1r1w #(
        .DEPTH (RAM_DEPTH),
        .WIDTH (ROW_W),
        .ADDR_W(RAM_ADDR_W)
    ) u_payload (
        .clk    (clk),
        .rd_en  (ram_rd_en),
        .rd_addr({{(RAM_ADDR_W - ID_W) {1'b0}}, ram_rd_id}),
        .rd_data(ram_rd_data),
        .wr_en  (accept),
        .wr_addr({{(RAM_ADDR_W - ID_W) {1'b0}}, free_id}),
        .wr_data({{(ROW_W - ROW_USED) {1'b0}}, acc_sectors, acc_units, acc_slots, acc_page}),
        .wr_mask({ROW_W{1'b1}})
    );

    // Update the operation table
    wire chain_wait = chain_found && !(pick_fire && (pick_id == chain_id));
    wire pick_program = is_program(op_kind_reg[pick_id]);
    wire prog_pop;

    always @(posedge clk) begin
        if (rst) begin
            op_valid_reg <= {NUM_OPS{1'b0}};
            op_issued_reg <= {NUM_OPS{1'b0}};
            op_wait_reg <= {NUM_OPS{1'b0}};
            op_tail_reg <= {NUM_OPS{1'b0}};
            last_pick_reg <= {ID_W{1'b0}};
            prog_wait_reg <= {(PROG_LOG + 1) {1'b0}};
            raw_busy_reg <= 1'b0;
            paced_reg <= 1'b0;
        end else begin
            if (pick_fire) begin
                op_issued_reg[pick_id] <= 1'b1;
                last_pick_reg <= pick_id;
                for (k = 0; k < NUM_OPS; k = k + 1) begin
                    if (op_wait_reg[k] && (op_wait_on_reg[k] == pick_id)) begin
                        op_wait_reg[k] <= 1'b0;
                    end
                end
            end

            if (accept) begin
                op_valid_reg[free_id]  <= 1'b1;
                op_issued_reg[free_id] <= 1'b0;
                op_tail_reg[free_id]   <= 1'b1;
                op_wait_reg[free_id]   <= chain_wait;
                if (chain_found) begin
                    op_tail_reg[chain_id] <= 1'b0;
                end
            end

            if (done_fire) begin
                op_valid_reg[s_flash_done_id]  <= 1'b0;
                op_issued_reg[s_flash_done_id] <= 1'b0;
            end

            prog_wait_reg <= prog_wait_reg + {{PROG_LOG{1'b0}}, pick_fire && pick_program}
                           - {{PROG_LOG{1'b0}}, prog_pop};

            if (accept && (acc_kind == KIND_RPROG)) begin
                raw_busy_reg <= 1'b1;
            end else if (done_fire && (done_kind == KIND_RPROG)) begin
                raw_busy_reg <= 1'b0;
            end

            if (pace_valid) begin
                paced_reg <= pace_on;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            op_wait_on_reg[free_id] <= chain_id;
            op_die_reg[free_id] <= acc_die;
            op_kind_reg[free_id] <= acc_kind;
        end
        if (accept && (acc_kind == KIND_RPROG)) begin
            raw_name_reg <= gop_req_name;
        end
    end

    // Count the operations of each die from pick to done
    wire [DIE_W-1:0] done_die = op_die_reg[s_flash_done_id];
    wire [DIE_W-1:0] pick_die = op_die_reg[pick_id];

    always @(posedge clk) begin
        for (d = 0; d < NUM_DIES; d = d + 1) begin
            if (rst) begin
                die_count_reg[d] <= 2'd0;
            end else begin
                die_count_reg[d] <= die_count_reg[d]
                                  + {1'b0, pick_fire && (pick_die == d[DIE_W-1:0])}
                                  - {1'b0, done_fire && (done_die == d[DIE_W-1:0])};
            end
        end
    end

    // Load the command queue from the payload row
    always @(posedge clk) begin
        if (rst) begin
            pick_pending_reg <= 1'b0;
            pick_hold_reg <= 1'b0;
            pick_set_reg <= {NUM_OPS{1'b0}};
        end else begin
            pick_pending_reg <= pick_fire;
            pick_hold_reg <= pick_fire;
            pick_set_reg <= level_set;
        end
        if (pick_fire) begin
            pick_id_reg   <= pick_id;
            pick_kind_reg <= op_kind_reg[pick_id];
            pick_die_reg  <= pick_die;
        end
    end

    wire [PPAGE_W-1:0] row_page = ram_rd_data[ROW_PAGE_LSB+:PPAGE_W];
    wire [UNITS-1:0] row_units = ram_rd_data[ROW_UNITS_LSB+:UNITS];
    wire pick_erase = (pick_kind_reg == KIND_ERASE);
    wire pick_prog = is_program(pick_kind_reg);
    wire [FOP_W-1:0] cmd_op = pick_erase ?
    `RNV_FTL_FOP_ERASE
    : pick_prog ?
    `RNV_FTL_FOP_PROGRAM
    : `RNV_FTL_FOP_READ;
    wire [PAGE_W-1:0] cmd_page = pick_erase ? {PAGE_W{1'b0}}
                               : row_page[`RNV_FTL_PPN_PAGE_LSB-`RNV_FTL_UNIT_W+:PAGE_W];
    wire [UNITS-1:0] cmd_units = pick_erase ? {UNITS{1'b0}} : pick_prog ? {UNITS{1'b1}} : row_units;
    wire [SB_W-1:0] cmd_block = row_page[`RNV_FTL_PPN_SB_LSB-`RNV_FTL_UNIT_W+:SB_W];

    rnv_fifo #(
        .WIDTH    (CMD_W),
        .DEPTH_LOG(1)
    ) u_cmdq (
        .clk(clk),
        .rst(rst),
        .clear(1'b0),
        .in_valid(pick_pending_reg),
        .in_ready(cmdq_in_ready),
        .in_data({
            pick_kind_reg == KIND_RPROG,
            pick_id_reg,
            cmd_op,
            pick_die_reg,
            cmd_block,
            cmd_page,
            cmd_units
        }),
        .out_valid(cmdq_out_valid),
        .out_ready(m_flash_cmd_ready && live),
        .out_data(cmdq_out),
        .count(cmdq_count)
    );

    wire cmd_raw;

    assign m_flash_cmd_valid = cmdq_out_valid && live;
    assign {cmd_raw, m_flash_cmd_id, m_flash_cmd_op, m_flash_cmd_die, m_flash_cmd_block,
            m_flash_cmd_page, m_flash_cmd_units} = cmdq_out;

    wire cmd_fire = m_flash_cmd_valid && m_flash_cmd_ready;
    wire prog_push = cmd_fire && (m_flash_cmd_op == `RNV_FTL_FOP_PROGRAM);

    // End operations
    reg done_valid_reg;
    reg [KIND_W-1:0] done_kind_reg;
    reg [DIE_W-1:0] done_die_reg;
    reg [`RNV_FTL_FST_W-1:0] done_status_reg;

    assign s_flash_done_ready = live;

    always @(posedge clk) begin
        if (rst) begin
            done_valid_reg <= 1'b0;
        end else begin
            done_valid_reg <= done_fire;
        end
        if (done_fire) begin
            done_kind_reg <= done_kind;
            done_die_reg <= done_die;
            done_status_reg <= s_flash_done_status;
        end
    end

    assign pg_done_valid = live && done_valid_reg && ((done_kind_reg == KIND_PHOST) || (done_kind_reg == KIND_PGC));
    assign pg_done_page = row_page;
    assign pg_done_status = done_status_reg;
    assign gop_done_valid = live && done_valid_reg && ((done_kind_reg == KIND_RPROG) || (done_kind_reg == KIND_ERASE));
    assign gop_done_die = done_die_reg;
    assign gop_done_status = done_status_reg;

    assign fsched_idle = !(|op_valid_reg);

    // Hand read lookups the kind of their operation
    reg read_grant_reg;
    reg prog_grant_reg;
    reg [KIND_W-1:0] read_kind_reg;

    always @(posedge clk) begin
        if (rst) begin
            read_grant_reg <= 1'b0;
            prog_grant_reg <= 1'b0;
        end else begin
            read_grant_reg <= ram_rd_read;
            prog_grant_reg <= ram_rd_prog;
        end
        if (ram_rd_read) begin
            read_kind_reg <= op_kind_reg[read_look_id];
        end
    end

    wire [1:0] read_port = (read_kind_reg == KIND_HREAD) ? 2'd0
                         : (read_kind_reg == KIND_MREAD) ? 2'd1
                         : 2'd2;

    // Read data into slots
    rnv_ftl_fsched_read u_read (
        .clk                (clk),
        .rst                (rst),
        .s_axis_fread_tvalid(s_axis_fread_tvalid),
        .s_axis_fread_tready(s_axis_fread_tready),
        .s_axis_fread_tdata (s_axis_fread_tdata),
        .s_axis_fread_tid   (s_axis_fread_tid),
        .s_axis_fread_tdest (s_axis_fread_tdest),
        .s_axis_fread_tuser (s_axis_fread_tuser),
        .s_axis_fread_tlast (s_axis_fread_tlast),
        .look_req           (read_look_req),
        .look_id            (read_look_id),
        .look_grant         (ram_rd_read),
        .look_valid         (read_grant_reg),
        .look_slots         (ram_rd_data[ROW_SLOTS_LSB+:SLOTS_W]),
        .look_sectors       (ram_rd_data[ROW_SECTS_LSB+:SECTS]),
        .look_port          (read_port),
        .fbw_valid          (fbw_valid),
        .fbw_ready          (fbw_ready),
        .fbw_slot           (fbw_slot),
        .fbw_beat           (fbw_beat),
        .fbw_data           (fbw_data),
        .hrd_rsp_valid      (hrd_rsp_valid),
        .hrd_rsp_slot       (hrd_rsp_slot),
        .hrd_rsp_dstat      (hrd_rsp_dstat),
        .mrd_rsp_valid      (mrd_rsp_valid),
        .mrd_rsp_slot       (mrd_rsp_slot),
        .mrd_rsp_dstat      (mrd_rsp_dstat),
        .mrd_rsp_mstat      (mrd_rsp_mstat),
        .mrd_rsp_meta       (mrd_rsp_meta),
        .gop_rsp_valid      (gop_rsp_valid),
        .gop_rsp_slot       (gop_rsp_slot),
        .gop_rsp_dstat      (gop_rsp_dstat),
        .gop_rsp_mstat      (gop_rsp_mstat),
        .gop_rsp_meta       (gop_rsp_meta)
    );

    // Program data out of slots
    rnv_ftl_fsched_prog u_prog (
        .clk                (clk),
        .rst                (rst),
        .prog_push          (prog_push),
        .prog_push_id       (m_flash_cmd_id),
        .prog_push_raw      (cmd_raw),
        .prog_pop           (prog_pop),
        .raw_name           (raw_name_reg),
        .look_req           (prog_look_req),
        .look_id            (prog_look_id),
        .look_grant         (ram_rd_prog),
        .look_valid         (prog_grant_reg),
        .look_slots         (ram_rd_data[ROW_SLOTS_LSB+:SLOTS_W]),
        .look_units         (ram_rd_data[ROW_UNITS_LSB+:UNITS]),
        .fbr_req_valid      (fbr_req_valid),
        .fbr_req_ready      (fbr_req_ready),
        .fbr_req_slot       (fbr_req_slot),
        .fbr_req_beat       (fbr_req_beat),
        .fbr_rsp_valid      (fbr_rsp_valid),
        .fbr_rsp_data       (fbr_rsp_data),
        .meta_rd_valid      (meta_rd_valid),
        .meta_rd_slot       (meta_rd_slot),
        .meta_rd_data       (meta_rd_data),
        .m_axis_fprog_tvalid(m_axis_fprog_tvalid),
        .m_axis_fprog_tready(m_axis_fprog_tready),
        .m_axis_fprog_tdata (m_axis_fprog_tdata),
        .m_axis_fprog_tid   (m_axis_fprog_tid),
        .m_axis_fprog_tdest (m_axis_fprog_tdest),
        .m_axis_fprog_tuser (m_axis_fprog_tuser),
        .m_axis_fprog_tlast (m_axis_fprog_tlast)
    );

endmodule
