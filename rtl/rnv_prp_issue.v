// PRP walker media issue
`include "rnv_defs.vh"

module rnv_prp_issue (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     clear,
    input  wire                     live,
    input  wire                     ctl_stop,
    input  wire                     tok_valid,
    output wire                     tok_ready,
    input  wire [   `RNV_TAG_W-1:0] tok_tag,
    input  wire [   `RNV_OPC_W-1:0] tok_opcode,
    input  wire [             31:0] tok_nsid,
    input  wire [   `RNV_LEN_W-1:0] tok_len,
    input  wire                     tok_reject,
    input  wire [`RNV_STATUS_W-1:0] tok_status,
    input  wire                     tok_list,
    output wire                     list_start,
    input  wire                     list_idle,
    input  wire                     list_done_valid,
    input  wire                     list_done_error,
    input  wire [`RNV_STATUS_W-1:0] list_done_status,
    input  wire [  `RNV_SLOT_W-1:0] list_done_slot,
    output wire                     cmd_req,
    output wire [     `RNV_TAG_W:0] cmd_addr,
    input  wire                     cmd_gnt,
    input  wire                     cmd_rsp_valid,
    input  wire [  `RNV_DATA_W-1:0] cmd_rsp_data,
    output wire                     ttw_valid,
    input  wire                     ttw_ready,
    output wire [   `RNV_TAG_W-1:0] ttw_tag,
    output wire [   `RNV_LEN_W-1:0] ttw_len,
    output wire [  `RNV_SLOT_W-1:0] ttw_slot,
    output wire                     ttw_slot_valid,
    output wire                     rej_valid,
    input  wire                     rej_ready,
    output wire [   `RNV_TAG_W-1:0] rej_tag,
    output wire [`RNV_STATUS_W-1:0] rej_status,
    output wire                     m_media_cmd_valid,
    input  wire                     m_media_cmd_ready,
    output wire [   `RNV_TAG_W-1:0] m_media_cmd_tag,
    output wire [   `RNV_OPC_W-1:0] m_media_cmd_opcode,
    output wire [             31:0] m_media_cmd_nsid,
    output wire [             63:0] m_media_cmd_slba,
    output wire [             31:0] m_media_cmd_cdw12,
    output wire [             31:0] m_media_cmd_cdw13,
    output wire [             31:0] m_media_cmd_cdw14,
    output wire [             31:0] m_media_cmd_cdw15,
    output wire [   `RNV_LEN_W-1:0] m_media_cmd_len,
    output wire                     h2m_cmd_valid,
    input  wire                     h2m_cmd_ready,
    output wire [   `RNV_TAG_W-1:0] h2m_cmd_tag,
    output wire [   `RNV_LEN_W-1:0] h2m_cmd_len
);

    reg busy_reg;
    reg [`RNV_TAG_W-1:0] tag_reg;
    reg [`RNV_OPC_W-1:0] opcode_reg;
    reg [31:0] nsid_reg;
    reg [`RNV_LEN_W-1:0] len_reg;
    reg fail_reg;
    reg [`RNV_STATUS_W-1:0] status_reg;
    reg list_wait_reg;
    reg [`RNV_SLOT_W-1:0] slot_reg;
    reg slot_valid_reg;
    reg req_reg;
    reg word_wait_reg;
    reg [63:0] slba_reg;
    reg [31:0] cdw12_reg;
    reg [31:0] cdw13_reg;
    reg [31:0] cdw14_reg;
    reg [31:0] cdw15_reg;
    reg ttw_valid_reg;
    reg ttw_done_reg;
    reg media_done_reg;
    reg media_valid_reg;
    reg rej_valid_reg;
    reg h2m_valid_reg;

    // Second command word seen through the 512-bit field map
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the media fields of the second word are kept.
    wire [`RNV_CMD_W-1:0] cmd_view = {cmd_rsp_data, {`RNV_DATA_W{1'b0}}};
    /* verilator lint_on UNUSEDSIGNAL */

    wire take = tok_valid && tok_ready;
    wire ttw_take = ttw_valid_reg && ttw_ready;
    wire rej_take = rej_valid_reg && rej_ready;
    wire cmd_take = media_valid_reg && m_media_cmd_ready;
    wire h2m_take = h2m_valid_reg && h2m_cmd_ready;
    wire is_write = (opcode_reg == `RNV_OPC_WRITE);

    // Raise each step once the one before it is done
    wire raise_rej   = busy_reg && fail_reg && !list_wait_reg && !word_wait_reg && !rej_valid_reg && !ctl_stop;
    wire raise_ttw = busy_reg && !fail_reg && !list_wait_reg && !ttw_valid_reg && !ttw_done_reg;
    wire raise_media = busy_reg && ttw_done_reg && !word_wait_reg && !media_valid_reg && !media_done_reg && !ctl_stop;

    assign tok_ready          = live && !busy_reg && list_idle && !ctl_stop;
    assign list_start         = take && !tok_reject && tok_list;
    assign cmd_req            = req_reg;
    assign cmd_addr           = {tag_reg, 1'b1};
    assign ttw_valid          = ttw_valid_reg;
    assign ttw_tag            = tag_reg;
    assign ttw_len            = len_reg;
    assign ttw_slot           = slot_reg;
    assign ttw_slot_valid     = slot_valid_reg;
    assign rej_valid          = rej_valid_reg;
    assign rej_tag            = tag_reg;
    assign rej_status         = status_reg;
    assign m_media_cmd_valid  = media_valid_reg;
    assign m_media_cmd_tag    = tag_reg;
    assign m_media_cmd_opcode = opcode_reg;
    assign m_media_cmd_nsid   = nsid_reg;
    assign m_media_cmd_slba   = slba_reg;
    assign m_media_cmd_cdw12  = cdw12_reg;
    assign m_media_cmd_cdw13  = cdw13_reg;
    assign m_media_cmd_cdw14  = cdw14_reg;
    assign m_media_cmd_cdw15  = cdw15_reg;
    assign m_media_cmd_len    = len_reg;
    assign h2m_cmd_valid      = h2m_valid_reg;
    assign h2m_cmd_tag        = tag_reg;
    assign h2m_cmd_len        = len_reg;

    // Sequence one command
    always @(posedge clk) begin
        if (rst || clear) begin
            busy_reg        <= 1'b0;
            fail_reg        <= 1'b0;
            list_wait_reg   <= 1'b0;
            slot_valid_reg  <= 1'b0;
            req_reg         <= 1'b0;
            word_wait_reg   <= 1'b0;
            ttw_valid_reg   <= 1'b0;
            ttw_done_reg    <= 1'b0;
            media_done_reg  <= 1'b0;
            media_valid_reg <= 1'b0;
            rej_valid_reg   <= 1'b0;
            h2m_valid_reg   <= 1'b0;
        end else begin
            // Load a checked command
            if (take) begin
                busy_reg       <= 1'b1;
                fail_reg       <= tok_reject;
                list_wait_reg  <= !tok_reject && tok_list;
                slot_valid_reg <= !tok_reject && tok_list;
                req_reg        <= !tok_reject;
                word_wait_reg  <= !tok_reject;
                ttw_done_reg   <= 1'b0;
                media_done_reg <= 1'b0;
            end

            // Read the media fields
            if (cmd_gnt) begin
                req_reg <= 1'b0;
            end
            if (cmd_rsp_valid) begin
                word_wait_reg <= 1'b0;
            end

            // Collect the list outcome
            if (list_done_valid) begin
                list_wait_reg <= 1'b0;
                if (list_done_error) begin
                    fail_reg <= 1'b1;
                end
            end

            // Reject
            if (raise_rej) begin
                rej_valid_reg <= 1'b1;
            end
            if (rej_take) begin
                rej_valid_reg <= 1'b0;
                busy_reg      <= 1'b0;
            end

            // Write the tag table
            if (raise_ttw) begin
                ttw_valid_reg <= 1'b1;
            end
            if (ttw_take) begin
                ttw_valid_reg <= 1'b0;
                ttw_done_reg  <= 1'b1;
            end

            // Issue the media command, then queue a Write for H2M
            if (raise_media) begin
                media_valid_reg <= 1'b1;
            end
            if (cmd_take) begin
                media_valid_reg <= 1'b0;
                media_done_reg  <= 1'b1;
                if (is_write) begin
                    h2m_valid_reg <= 1'b1;
                end else begin
                    busy_reg <= 1'b0;
                end
            end
            if (h2m_take) begin
                h2m_valid_reg <= 1'b0;
                busy_reg      <= 1'b0;
            end
        end
    end

    // Hold the command fields
    always @(posedge clk) begin
        if (take) begin
            tag_reg    <= tok_tag;
            opcode_reg <= tok_opcode;
            nsid_reg   <= tok_nsid;
            len_reg    <= tok_len;
            status_reg <= tok_status;
        end
        if (list_done_valid) begin
            slot_reg <= list_done_slot;
            if (list_done_error) begin
                status_reg <= list_done_status;
            end
        end
        if (cmd_rsp_valid) begin
            slba_reg  <= cmd_view[`RNV_CMD_SLBA];
            cdw12_reg <= cmd_view[`RNV_CMD_CDW12];
            cdw13_reg <= cmd_view[`RNV_CMD_CDW13];
            cdw14_reg <= cmd_view[`RNV_CMD_CDW14];
            cdw15_reg <= cmd_view[`RNV_CMD_CDW15];
        end
    end

endmodule
