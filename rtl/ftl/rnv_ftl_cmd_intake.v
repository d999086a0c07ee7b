// FTL media command intake and checks
`include "rnv_ftl_defs.vh"

module rnv_ftl_cmd_intake (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            s_media_cmd_valid,
    output wire                            s_media_cmd_ready,
    input  wire [    `RNV_FTL_TAG_W-1:0]   s_media_cmd_tag,
    input  wire [    `RNV_FTL_OPC_W-1:0]   s_media_cmd_opcode,
    input  wire [                  31:0]   s_media_cmd_nsid,
    input  wire [                  63:0]   s_media_cmd_slba,
    input  wire [                  31:0]   s_media_cmd_cdw12,
    input  wire [    `RNV_FTL_LEN_W-1:0]   s_media_cmd_len,
    input  wire                            cfg_enable,
    input  wire                            cfg_pause,
    input  wire [  `RNV_FTL_LBADS_W-1:0]   cfg_lbads,
    input  wire [    `RNV_FTL_LPN_W:0]     cfg_capacity,
    input  wire                            map_fatal,
    input  wire                            read_only,
    input  wire                            aborting,
    input  wire                            flush_queue_room,
    output wire                            new_valid,
    input  wire                            new_ready,
    output wire [    `RNV_FTL_TAG_W-1:0]   new_tag,
    output wire [                   1:0]   new_kind,
    output wire [    `RNV_FTL_LPN_W-1:0]   new_lpn,
    output wire [   `RNV_FTL_SECT_W-1:0]   new_first,
    output wire [   `RNV_FTL_SECT_W-1:0]   new_last,
    output wire [  `RNV_FTL_CHUNK_W-1:0]   new_last_chunk,
    output wire                            new_fua,
    output wire [                   2:0]   new_status,
    output wire                            new_done,
    output wire                            new_flush,
    output wire                            new_read,
    output wire                            intake_idle,
    output wire                            intake_write,
    output wire [    `RNV_FTL_TAG_W-1:0]   intake_tag
);

    localparam TAG_W = `RNV_FTL_TAG_W;
    localparam LEN_W = `RNV_FTL_LEN_W;
    localparam LPN_W = `RNV_FTL_LPN_W;
    localparam SECT_W = `RNV_FTL_SECT_W;
    localparam CHUNK_W = `RNV_FTL_CHUNK_W;
    localparam SPAN_W = LEN_W + 1;

    localparam [1:0] KIND_NONE = 2'd0;
    localparam [1:0] KIND_READ = 2'd1;
    localparam [1:0] KIND_WRITE = 2'd2;

    localparam [2:0] CODE_OK = 3'd0;
    localparam [2:0] CODE_WRITE_FAULT = 3'd2;
    localparam [2:0] CODE_INTERNAL = 3'd3;
    localparam [2:0] CODE_INVALID_OPC = 3'd4;
    localparam [2:0] CODE_INVALID_NS = 3'd5;
    localparam [2:0] CODE_LBA_RANGE = 3'd6;

    localparam FUA_BIT = 30;

    reg                 live_reg;
    reg [          3:0] stage_reg;
    reg [    TAG_W-1:0] tag_reg;
    reg [          1:0] op_reg;
    reg                 opc_ok_reg;
    reg                 nsid_one_reg;
    reg                 nsid_all_reg;
    reg                 slba_high_reg;
    reg [         31:0] slba_reg;
    reg                 fua_reg;
    reg [          2:0] code_reg;
    reg [    LEN_W-1:0] nlb_reg;
    reg [         32:0] sum_reg;
    reg [          1:0] shift_reg;
    reg [          1:0] scale_reg;
    reg [    LPN_W-1:0] lpn_reg;
    reg [   SECT_W-1:0] first_reg;
    reg [   SECT_W-1:0] last_reg;
    reg [  CHUNK_W-1:0] last_chunk_reg;

    // One command in the checks at a time; each one takes five cycles, far below the
    // command rate the targets need.
    wire open = live_reg && !rst;
    wire cmd_take = s_media_cmd_valid && s_media_cmd_ready;
    wire busy = (stage_reg != 4'd0);

    // Open the port once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Decode the offered command
    wire op_read = (s_media_cmd_opcode == `RNV_FTL_OPC_READ);
    wire op_write = (s_media_cmd_opcode == `RNV_FTL_OPC_WRITE);
    wire op_flush = (s_media_cmd_opcode == `RNV_FTL_OPC_FLUSH);
    wire needs_flush_room = op_flush || (op_write && s_media_cmd_cdw12[FUA_BIT]);

    // Take every command while an abort is pending, so an offered one is dropped.
    // A Flush or FUA Write without room in the flush queue waits on the port rather than in
    // the checks, where it would hold back the chunk checks of its tag and with them H2M.
    assign s_media_cmd_ready = open && (aborting ? !busy :
                                        (cfg_enable && !cfg_pause && !busy && (flush_queue_room || !needs_flush_room)));

    // Capture the command

    always @(posedge clk) begin
        if (cmd_take) begin
            tag_reg    <= s_media_cmd_tag;
            op_reg     <= op_read ? KIND_READ : (op_write ? KIND_WRITE : KIND_NONE);
            opc_ok_reg <= op_read || op_write || op_flush;
            nsid_one_reg  <= (s_media_cmd_nsid == `RNV_FTL_NSID);
            nsid_all_reg  <= (s_media_cmd_nsid == `RNV_FTL_NSID_ALL);
            slba_high_reg <= (s_media_cmd_slba[63:32] != 32'd0);
            slba_reg      <= s_media_cmd_slba[31:0];
            nlb_reg    <= (s_media_cmd_len >> cfg_lbads) - 1'b1;
            fua_reg    <= s_media_cmd_cdw12[FUA_BIT];
        end
    end

    // Step the checks
    wire last_stage = (stage_reg == 4'd4);
    wire new_take = new_valid && new_ready;

    always @(posedge clk) begin
        if (rst) begin
            stage_reg <= 4'd0;
        end else if (cmd_take) begin
            stage_reg <= aborting ? 4'd0 : 4'd1;
        end else if (aborting) begin
            stage_reg <= 4'd0;
        end else if (busy && !last_stage) begin
            stage_reg <= stage_reg + 4'd1;
        end else if (new_take) begin
            stage_reg <= 4'd0;
        end
    end

    // Stage 1: block count, opcode and namespace
    wire [1:0] lbads = cfg_lbads[1:0];
    wire ns_ok = nsid_one_reg || ((op_reg == KIND_NONE) && nsid_all_reg);

    always @(posedge clk) begin
        if (stage_reg == 4'd1) begin
            shift_reg <= 2'd3 - (lbads - 2'd1);
            scale_reg <= lbads - 2'd1;
        end
    end

    // Stage 2: last LBA, low word and carry
    always @(posedge clk) begin
        if (stage_reg == 4'd2) begin
            sum_reg <= {1'b0, slba_reg[31:0]} + {{(33 - LEN_W) {1'b0}}, nlb_reg};
        end
    end

    // Stage 3: range, first unit and sectors
    wire [2:0] offset_mask = 3'b111 >> (2'd3 - shift_reg);
    wire [2:0] first_offset = slba_reg[2:0] & offset_mask;
    wire [2:0] last_offset = sum_reg[2:0] & offset_mask;
    wire [SPAN_W-1:0] span = {{(SPAN_W - 3) {1'b0}}, first_offset} + {1'b0, nlb_reg};
    // Only the low bits of the unit span and of the first unit are kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SPAN_W-1:0] span_units = span >> shift_reg;
    wire [LPN_W+2:0] first_unit = slba_reg[LPN_W+2:0] >> shift_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [2:0] scale_fill = 3'b111 >> (2'd3 - scale_reg);
    wire [31:0] capacity_lbas = {3'b000, cfg_capacity} << shift_reg;
    wire range_ok = !slba_high_reg && !sum_reg[32] && (sum_reg[31:0] < capacity_lbas);
    wire is_data = (op_reg != KIND_NONE);

    always @(posedge clk) begin
        if (stage_reg == 4'd1) begin
            code_reg <= !opc_ok_reg ? CODE_INVALID_OPC : (!ns_ok ? CODE_INVALID_NS : CODE_OK);
        end
        if (stage_reg == 4'd3) begin
            lpn_reg        <= first_unit[LPN_W-1:0];
            first_reg      <= first_offset << scale_reg;
            last_reg       <= (last_offset << scale_reg) | scale_fill;
            last_chunk_reg <= span_units[CHUNK_W-1:0];
            if (code_reg == CODE_OK) begin
                if (is_data && !range_ok) begin
                    code_reg <= CODE_LBA_RANGE;
                end else if (map_fatal) begin
                    code_reg <= CODE_INTERNAL;
                end else if ((op_reg == KIND_WRITE) && read_only) begin
                    code_reg <= CODE_WRITE_FAULT;
                end
            end
        end
    end

    // Stage 4: hand the command on
    wire failed = (code_reg != CODE_OK);

    assign new_valid = last_stage && !aborting;
    assign new_tag = tag_reg;
    assign new_kind = (op_reg == KIND_READ) ? KIND_READ : ((op_reg == KIND_WRITE && !failed) ? KIND_WRITE : KIND_NONE);
    assign new_lpn = lpn_reg;
    assign new_first = first_reg;
    assign new_last = last_reg;
    assign new_last_chunk = last_chunk_reg;
    assign new_fua = fua_reg && (op_reg == KIND_WRITE);
    assign new_status = code_reg;
    assign new_done = (op_reg != KIND_READ) && failed;
    assign new_flush = (op_reg == KIND_NONE) && opc_ok_reg && !failed;
    assign new_read = (op_reg == KIND_READ);

    assign intake_idle = !busy;
    assign intake_write = (op_reg == KIND_WRITE);
    assign intake_tag = tag_reg;

endmodule
