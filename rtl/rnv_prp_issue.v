// PRP walker media issue
`include "rnv_defs.vh"

module rnv_prp_issue (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        clear,
    input  wire                        live,
    input  wire                        ctl_stop,
    input  wire                        plain_valid,
    output wire                        plain_take,
    input  wire [      `RNV_TAG_W-1:0] plain_tag,
    input  wire [`RNV_MEDIA_OPC_W-1:0] plain_opcode,
    input  wire [                31:0] plain_nsid,
    input  wire [      `RNV_LEN_W-1:0] plain_len,
    input  wire [                 2:0] plain_unit_offset,
    input  wire                        listed_valid,
    output wire                        listed_take,
    input  wire [      `RNV_TAG_W-1:0] listed_tag,
    input  wire [      `RNV_LEN_W-1:0] listed_len,
    input  wire [                 2:0] listed_unit_offset,
    input  wire                        listed_write,
    input  wire [     `RNV_SLOT_W-1:0] listed_slot,
    input  wire                        listed_slot_valid,
    output wire                        cmd_req,
    output wire [        `RNV_TAG_W:0] cmd_addr,
    input  wire                        cmd_gnt,
    input  wire                        cmd_rsp_valid,
    input  wire [     `RNV_DATA_W-1:0] cmd_rsp_data,
    output wire                        ttw_valid,
    input  wire                        ttw_ready,
    output wire [      `RNV_TAG_W-1:0] ttw_tag,
    output wire [      `RNV_LEN_W-1:0] ttw_len,
    output wire [                 2:0] ttw_unit_offset,
    output wire [     `RNV_SLOT_W-1:0] ttw_slot,
    output wire                        ttw_slot_valid,
    output wire                        ttw_write,
    output wire                        issue_listed,
    output wire                        m_media_cmd_valid,
    input  wire                        m_media_cmd_ready,
    output wire [      `RNV_TAG_W-1:0] m_media_cmd_tag,
    output wire [      `RNV_OPC_W-1:0] m_media_cmd_opcode,
    output wire [                31:0] m_media_cmd_nsid,
    output wire [                63:0] m_media_cmd_slba,
    output wire [                31:0] m_media_cmd_cdw12,
    output wire [                31:0] m_media_cmd_cdw13,
    output wire [                31:0] m_media_cmd_cdw14,
    output wire [                31:0] m_media_cmd_cdw15,
    output wire [      `RNV_LEN_W-1:0] m_media_cmd_len
);

    localparam [`RNV_OPC_W-1:0] OPC_WRITE = `RNV_OPC_WRITE;
    localparam [`RNV_OPC_W-1:0] OPC_READ = `RNV_OPC_READ;

    reg busy_reg;
    reg listed_reg;
    reg prefer_list_reg;
    reg [`RNV_TAG_W-1:0] tag_reg;
    reg [`RNV_MEDIA_OPC_W-1:0] opcode_reg;
    reg [31:0] nsid_reg;
    reg [`RNV_LEN_W-1:0] len_reg;
    reg [2:0] unit_offset_reg;
    reg [`RNV_SLOT_W-1:0] slot_reg;
    reg slot_valid_reg;
    reg req_reg;
    reg word_reg;
    reg word_wait_reg;
    reg [63:0] slba_reg;
    reg [31:0] cdw12_reg;
    reg [31:0] cdw13_reg;
    reg [31:0] cdw14_reg;
    reg [31:0] cdw15_reg;
    reg ttw_valid_reg;
    reg ttw_done_reg;
    reg media_valid_reg;

    // Command words seen through the 512-bit field map
    /* verilator lint_off UNUSEDSIGNAL */
    // Only NSID of the first word and the media fields of the second are kept.
    wire [`RNV_CMD_W-1:0] cmd_view = {cmd_rsp_data, cmd_rsp_data};
    /* verilator lint_on UNUSEDSIGNAL */

    // Take the plain token or the finished list, round robin
    wire can_take = live && !busy_reg && !ctl_stop;
    wire pick_list = listed_valid && (!plain_valid || prefer_list_reg);
    wire take = can_take && (plain_valid || listed_valid);
    wire ttw_take = ttw_valid_reg && ttw_ready;
    wire media_take = media_valid_reg && m_media_cmd_ready;
    wire raise_media = busy_reg && ttw_done_reg && !word_wait_reg && !media_valid_reg && !ctl_stop;

    assign plain_take         = take && !pick_list;
    assign listed_take        = take && pick_list;
    assign cmd_req            = req_reg;
    assign cmd_addr           = {tag_reg, word_reg};
    assign ttw_valid          = ttw_valid_reg;
    assign ttw_tag            = tag_reg;
    assign ttw_len            = len_reg;
    assign ttw_unit_offset    = unit_offset_reg;
    assign ttw_slot           = slot_reg;
    assign ttw_slot_valid     = slot_valid_reg;
    assign ttw_write          = (m_media_cmd_opcode == OPC_WRITE);
    assign issue_listed       = listed_reg;
    assign m_media_cmd_valid  = media_valid_reg;
    assign m_media_cmd_tag    = tag_reg;
    assign m_media_cmd_opcode = {{(`RNV_OPC_W - `RNV_MEDIA_OPC_W) {1'b0}}, opcode_reg};
    assign m_media_cmd_nsid   = nsid_reg;
    assign m_media_cmd_slba   = slba_reg;
    assign m_media_cmd_cdw12  = cdw12_reg;
    assign m_media_cmd_cdw13  = cdw13_reg;
    assign m_media_cmd_cdw14  = cdw14_reg;
    assign m_media_cmd_cdw15  = cdw15_reg;
    assign m_media_cmd_len    = len_reg;

    // Sequence one command
    always @(posedge clk) begin
        if (rst || clear) begin
            busy_reg        <= 1'b0;
            prefer_list_reg <= 1'b0;
            req_reg         <= 1'b0;
            word_wait_reg   <= 1'b0;
            ttw_valid_reg   <= 1'b0;
            ttw_done_reg    <= 1'b0;
            media_valid_reg <= 1'b0;
        end else begin
            // Load a command, then write the tag table and read its words
            if (take) begin
                busy_reg        <= 1'b1;
                prefer_list_reg <= !pick_list;
                req_reg         <= 1'b1;
                word_wait_reg   <= 1'b1;
                ttw_valid_reg   <= 1'b1;
                ttw_done_reg    <= 1'b0;
            end

            // Read word 0 of a listed command for NSID, then word 1
            if (cmd_gnt) begin
                req_reg <= 1'b0;
            end
            if (cmd_rsp_valid) begin
                if (word_reg) begin
                    word_wait_reg <= 1'b0;
                end else begin
                    req_reg <= 1'b1;
                end
            end

            if (ttw_take) begin
                ttw_valid_reg <= 1'b0;
                ttw_done_reg  <= 1'b1;
            end

            // Issue the media command
            if (raise_media) begin
                media_valid_reg <= 1'b1;
            end
            if (media_take) begin
                media_valid_reg <= 1'b0;
                busy_reg        <= 1'b0;
            end
        end
    end

    // Hold the command fields
    always @(posedge clk) begin
        if (take) begin
            listed_reg <= pick_list;
            word_reg   <= !pick_list;
            if (pick_list) begin
                tag_reg <= listed_tag;
                opcode_reg     <= listed_write ? OPC_WRITE[`RNV_MEDIA_OPC_W-1:0] : OPC_READ[`RNV_MEDIA_OPC_W-1:0];
                len_reg <= listed_len;
                unit_offset_reg <= listed_unit_offset;
                slot_reg <= listed_slot;
                slot_valid_reg <= listed_slot_valid;
            end else begin
                tag_reg         <= plain_tag;
                opcode_reg      <= plain_opcode;
                nsid_reg        <= plain_nsid;
                len_reg         <= plain_len;
                unit_offset_reg <= plain_unit_offset;
                slot_reg        <= {`RNV_SLOT_W{1'b0}};
                slot_valid_reg  <= 1'b0;
            end
        end
        if (cmd_rsp_valid) begin
            if (word_reg) begin
                slba_reg  <= cmd_view[`RNV_CMD_SLBA];
                cdw12_reg <= cmd_view[`RNV_CMD_CDW12];
                cdw13_reg <= cmd_view[`RNV_CMD_CDW13];
                cdw14_reg <= cmd_view[`RNV_CMD_CDW14];
                cdw15_reg <= cmd_view[`RNV_CMD_CDW15];
            end else begin
                nsid_reg <= cmd_view[`RNV_CMD_NSID];
                word_reg <= 1'b1;
            end
        end
    end

endmodule
