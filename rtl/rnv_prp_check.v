// PRP walker command check
`include "rnv_defs.vh"

module rnv_prp_check (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        clear,
    input  wire                        live,
    input  wire                        ctl_stop,
    input  wire [                 3:0] cfg_lbads,
    input  wire [                31:0] cfg_nn,
    input  wire                        disp_valid,
    output wire                        disp_ready,
    input  wire [      `RNV_TAG_W-1:0] disp_tag,
    input  wire [    `RNV_CLASS_W-1:0] disp_class,
    output wire                        cmd_req,
    output wire [        `RNV_TAG_W:0] cmd_addr,
    input  wire                        cmd_gnt,
    input  wire                        cmd_rsp_valid,
    input  wire [     `RNV_DATA_W-1:0] cmd_rsp_data,
    output wire                        tok_valid,
    input  wire                        tok_take,
    output wire [      `RNV_TAG_W-1:0] tok_tag,
    output wire [`RNV_MEDIA_OPC_W-1:0] tok_opcode,
    output wire [                31:0] tok_nsid,
    output wire [      `RNV_LEN_W-1:0] tok_len,
    output wire                        tok_reject,
    output wire [   `RNV_STATUS_W-1:0] tok_status,
    output wire                        tok_listed,
    output wire                        tok_list,
    output wire                        tok_short,
    output wire [                 5:0] tok_entries,
    output wire [     `RNV_ADDR_W-4:0] tok_list_qword,
    output wire [                 2:0] tok_unit_offset
);

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_WORD0 = 3'd1;
    localparam [2:0] ST_WORD1 = 3'd2;
    localparam [2:0] ST_SIZE = 3'd3;
    localparam [2:0] ST_CHECK = 3'd4;
    localparam [2:0] ST_HOLD = 3'd5;

    localparam SIZE_W = 33;
    localparam PAGE_COUNT_W = 7;

    reg  [              2:0] state_reg;
    reg                      req_reg;
    reg  [   `RNV_TAG_W-1:0] tag_reg;
    reg  [ `RNV_CLASS_W-1:0] class_reg;
    reg  [   `RNV_OPC_W-1:0] opcode_reg;
    reg  [             31:0] nsid_reg;
    reg                      field_bad_reg;
    reg                      ns_bad_reg;
    reg  [             11:0] offset_reg;
    reg  [             15:0] nlb_reg;
    reg  [  `RNV_ADDR_W-1:0] prp2_reg;
    reg                      over_mdts_reg;
    reg  [   `RNV_LEN_W-1:0] len_reg;
    reg                      reject_reg;
    reg  [`RNV_STATUS_W-1:0] status_reg;
    reg                      list_reg;
    reg                      short_reg;
    reg  [              5:0] entries_reg;
    reg  [              2:0] unit_offset_reg;

    // Both command words seen through the 512-bit field map
    /* verilator lint_off UNUSEDSIGNAL */
    // Each word carries fields the walker never looks at.
    wire [   `RNV_CMD_W-1:0] cmd_view = {cmd_rsp_data, cmd_rsp_data};
    wire [  `RNV_ADDR_W-1:0] rsp_prp1 = cmd_view[`RNV_CMD_PRP1];
    wire [             63:0] rsp_slba = cmd_view[`RNV_CMD_SLBA];
    /* verilator lint_on UNUSEDSIGNAL */

    wire [   `RNV_OPC_W-1:0] rsp_opcode = cmd_view[`RNV_CMD_OPC];
    wire [             31:0] rsp_nsid = cmd_view[`RNV_CMD_NSID];
    wire                     rsp_is_flush = (rsp_opcode == `RNV_OPC_FLUSH);
    wire                     rsp_ns_in_range = (rsp_nsid != 32'd0) && (rsp_nsid <= cfg_nn);
    wire                     rsp_ns_broadcast = rsp_is_flush && (rsp_nsid == 32'hFFFF_FFFF);

    wire                     take = disp_valid && disp_ready;

    assign disp_ready      = live && !ctl_stop && (state_reg == ST_IDLE);
    assign cmd_req         = req_reg;
    assign cmd_addr        = {tag_reg, state_reg == ST_WORD1};
    assign tok_valid       = (state_reg == ST_HOLD);
    assign tok_tag         = tag_reg;
    assign tok_opcode      = opcode_reg[`RNV_MEDIA_OPC_W-1:0];
    assign tok_nsid        = nsid_reg;
    assign tok_len         = len_reg;
    assign tok_reject      = reject_reg;
    assign tok_status      = status_reg;
    assign tok_listed      = (class_reg != `RNV_CLASS_PLAIN);
    assign tok_list        = list_reg;
    assign tok_short       = short_reg;
    assign tok_entries     = entries_reg;
    assign tok_list_qword  = prp2_reg[`RNV_ADDR_W-1:3];
    assign tok_unit_offset = unit_offset_reg;

    // Size from the full NLB, then span and page count
    wire is_data = (opcode_reg == `RNV_OPC_READ) || (opcode_reg == `RNV_OPC_WRITE);
    wire [SIZE_W-1:0] size = {{(SIZE_W - 17) {1'b0}}, {1'b0, nlb_reg} + 17'd1} << cfg_lbads;
    wire over_mdts = is_data && over_mdts_reg;
    wire [`RNV_LEN_W-1:0] span = len_reg + {{(`RNV_LEN_W - 12) {1'b0}}, offset_reg};
    wire [PAGE_COUNT_W-1:0]   pages = {1'b0, span[`RNV_LEN_W-1:12]} + {{(PAGE_COUNT_W - 1) {1'b0}}, |span[11:0]};
    wire two_pages = (pages == 7'd2);
    wire list_pages = (pages > 7'd2);
    wire short_pages = (pages < 7'd5);

    // Count the sectors of the first 4 KiB unit before SLBA, with the LBADS that sizes the
    // command. unit_offset_reg holds SLBA bits 2:0 until the size stage.
    reg [2:0] unit_offset;
    always @(*) begin
        case (cfg_lbads)
            4'd9:    unit_offset = unit_offset_reg;
            4'd10:   unit_offset = {unit_offset_reg[1:0], 1'b0};
            4'd11:   unit_offset = {unit_offset_reg[0], 2'b00};
            default: unit_offset = 3'd0;
        endcase
    end

    // Class by the tracker's rule, from the full size
    reg [`RNV_CLASS_W-1:0] own_class;
    always @(*) begin
        if (!is_data || over_mdts || !list_pages) begin
            own_class = `RNV_CLASS_PLAIN;
        end else if (short_pages) begin
            own_class = `RNV_CLASS_SHORT;
        end else begin
            own_class = `RNV_CLASS_LONG;
        end
    end

    // Pick the first failing check
    reg check_reject;
    reg [`RNV_STATUS_W-1:0] check_status;
    always @(*) begin
        check_reject = 1'b1;
        check_status = `RNV_ST_SUCCESS;
        if (field_bad_reg) begin
            check_status = `RNV_ST_INVALID_FIELD;
        end else if (ns_bad_reg) begin
            check_status = `RNV_ST_INVALID_NS;
        end else if (over_mdts) begin
            check_status = `RNV_ST_INVALID_FIELD;
        end else if (is_data && (offset_reg[1:0] != 2'd0)) begin
            check_status = `RNV_ST_PRP_OFFSET;
        end else if (is_data && two_pages && (prp2_reg[11:0] != 12'd0)) begin
            check_status = `RNV_ST_PRP_OFFSET;
        end else if (is_data && list_pages && (prp2_reg[2:0] != 3'd0)) begin
            check_status = `RNV_ST_PRP_OFFSET;
        end else if (own_class != class_reg) begin
            check_status = `RNV_ST_INVALID_FIELD;
        end else begin
            check_reject = 1'b0;
        end
        check_status[`RNV_ST_DNR_BIT] = check_reject;
    end

    // Step through both command words
    always @(posedge clk) begin
        if (rst || clear) begin
            state_reg <= ST_IDLE;
            req_reg   <= 1'b0;
        end else begin
            case (state_reg)
                ST_IDLE: begin
                    if (take) begin
                        req_reg   <= 1'b1;
                        state_reg <= ST_WORD0;
                    end
                end
                ST_WORD0: begin
                    if (cmd_gnt) begin
                        req_reg <= 1'b0;
                    end
                    if (cmd_rsp_valid) begin
                        req_reg   <= 1'b1;
                        state_reg <= ST_WORD1;
                    end
                end
                ST_WORD1: begin
                    if (cmd_gnt) begin
                        req_reg <= 1'b0;
                    end
                    if (cmd_rsp_valid) begin
                        state_reg <= ST_SIZE;
                    end
                end
                ST_SIZE: begin
                    state_reg <= ST_CHECK;
                end
                ST_CHECK: begin
                    state_reg <= ST_HOLD;
                end
                ST_HOLD: begin
                    if (tok_take) begin
                        state_reg <= ST_IDLE;
                    end
                end
                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Capture fields and results
    always @(posedge clk) begin
        if (take) begin
            tag_reg   <= disp_tag;
            class_reg <= disp_class;
        end
        if (state_reg == ST_WORD0 && cmd_rsp_valid) begin
            opcode_reg <= rsp_opcode;
            nsid_reg <= rsp_nsid;
            field_bad_reg <= (cmd_view[`RNV_CMD_FUSE] != 2'd0) || (cmd_view[`RNV_CMD_PSDT] != 2'd0);
            ns_bad_reg <= !rsp_ns_in_range && !rsp_ns_broadcast;
            offset_reg <= rsp_prp1[11:0];
        end
        if (state_reg == ST_WORD1 && cmd_rsp_valid) begin
            nlb_reg         <= cmd_view[`RNV_CMD_NLB];
            prp2_reg        <= cmd_view[`RNV_CMD_PRP2];
            unit_offset_reg <= rsp_slba[2:0];
        end
        if (state_reg == ST_SIZE) begin
            over_mdts_reg   <= (size > `RNV_MDTS_BYTES);
            len_reg         <= is_data ? size[`RNV_LEN_W-1:0] : {`RNV_LEN_W{1'b0}};
            unit_offset_reg <= is_data ? unit_offset : 3'd0;
        end
        if (state_reg == ST_CHECK) begin
            reject_reg  <= check_reject;
            status_reg  <= check_status;
            list_reg    <= (own_class != `RNV_CLASS_PLAIN) && !check_reject;
            short_reg   <= (own_class == `RNV_CLASS_SHORT);
            entries_reg <= pages[5:0] - 6'd1;
        end
    end

endmodule
