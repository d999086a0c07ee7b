// Command tracker
`include "rnv_defs.vh"

module rnv_tracker (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       ctl_clear,
    input  wire                       ctl_stop,
    input  wire                       fetch_fatal,
    input  wire [                3:0] cfg_lbads,
    output wire [                2:0] rsv_avail,
    output wire [                2:0] rsv_avail_io,
    input  wire                       rsv_valid,
    input  wire [                2:0] rsv_count,
    input  wire                       unrsv_valid,
    input  wire [                2:0] unrsv_count,
    input  wire                       fbeat_valid,
    input  wire [     `RNV_QID_W-1:0] fbeat_sqid,
    input  wire                       fbeat_half,
    input  wire [    `RNV_DATA_W-1:0] fbeat_data,
    input  wire                       fbeat_drop,
    input  wire                       cons_done_valid,
    input  wire [                2:0] cons_done_count,
    output wire                       disp_valid,
    input  wire                       disp_ready,
    output wire [     `RNV_TAG_W-1:0] disp_tag,
    output wire [   `RNV_CLASS_W-1:0] disp_class,
    input  wire                       prp_slot_free,
    input  wire                       prp_write_slot_ok,
    input  wire                       prp_list_done,
    input  wire                       prp_cmd_req_valid,
    output wire                       prp_cmd_req_ready,
    input  wire [       `RNV_TAG_W:0] prp_cmd_req_addr,
    input  wire                       prp_cmd_req_write,
    input  wire [                1:0] prp_cmd_req_lane,
    input  wire [               63:0] prp_cmd_req_wdata,
    output wire                       prp_cmd_rsp_valid,
    output wire [    `RNV_DATA_W-1:0] prp_cmd_rsp_data,
    input  wire                       ttw_valid,
    output wire                       ttw_ready,
    input  wire [     `RNV_TAG_W-1:0] ttw_tag,
    input  wire [     `RNV_LEN_W-1:0] ttw_len,
    input  wire [                2:0] ttw_unit_offset,
    input  wire [    `RNV_SLOT_W-1:0] ttw_slot,
    input  wire                       ttw_slot_valid,
    input  wire                       ttw_write,
    input  wire                       ttr_req_valid,
    output wire                       ttr_req_ready,
    input  wire [     `RNV_TAG_W-1:0] ttr_req_tag,
    output wire                       ttr_rsp_valid,
    output wire [     `RNV_LEN_W-1:0] ttr_rsp_len,
    output wire [    `RNV_SLOT_W-1:0] ttr_rsp_slot,
    output wire                       ttr_rsp_slot_valid,
    output wire                       ttr_rsp_write,
    output wire [                2:0] ttr_rsp_unit_offset,
    input  wire                       rej_valid,
    output wire                       rej_ready,
    input  wire [     `RNV_TAG_W-1:0] rej_tag,
    input  wire [  `RNV_STATUS_W-1:0] rej_status,
    output wire                       mbx_valid,
    output wire [     `RNV_TAG_W-1:0] mbx_tag,
    output wire [     `RNV_QID_W-1:0] mbx_sqid,
    input  wire                       mbx_pop,
    input  wire                       fw_cmd_req_valid,
    output wire                       fw_cmd_req_ready,
    input  wire [       `RNV_TAG_W:0] fw_cmd_req_addr,
    output wire                       fw_cmd_rsp_valid,
    output wire [    `RNV_DATA_W-1:0] fw_cmd_rsp_data,
    input  wire                       fwpost_valid,
    output wire                       fwpost_ready,
    input  wire [     `RNV_TAG_W-1:0] fwpost_tag,
    input  wire [  `RNV_STATUS_W-1:0] fwpost_status,
    input  wire [               31:0] fwpost_dw0,
    input  wire                       fwpost_deferred,
    input  wire                       done_valid,
    output wire                       done_ready,
    input  wire [     `RNV_TAG_W-1:0] done_tag,
    input  wire [  `RNV_STATUS_W-1:0] done_status,
    input  wire [  `RNV_WR_CNT_W-1:0] done_fence,
    input  wire [  `RNV_WR_CNT_W-1:0] wr_ack_count,
    input  wire                       wr_err_valid,
    input  wire [     `RNV_TAG_W-1:0] wr_err_tag,
    input  wire                       h2m_err_valid,
    input  wire [     `RNV_TAG_W-1:0] h2m_err_tag,
    input  wire                       ftl_err_valid,
    input  wire [     `RNV_TAG_W-1:0] ftl_err_tag,
    output wire                       creq_valid,
    input  wire                       creq_ready,
    output wire [     `RNV_TAG_W-1:0] creq_tag,
    output wire [     `RNV_QID_W-1:0] creq_sqid,
    output wire [     `RNV_CID_W-1:0] creq_cid,
    output wire [  `RNV_STATUS_W-1:0] creq_status,
    output wire [               31:0] creq_dw0,
    output wire                       creq_deferred,
    output wire                       creq_fw,
    input  wire                       tag_free_valid,
    input  wire [     `RNV_TAG_W-1:0] tag_free_tag,
    output wire [`RNV_BUSY_CNT_W-1:0] busy_tags
);

    localparam NUM_TAGS = `RNV_NUM_TAGS;
    localparam TAG_W = `RNV_TAG_W;
    localparam QID_W = `RNV_QID_W;
    localparam CID_W = `RNV_CID_W;
    localparam OPC_W = `RNV_OPC_W;
    localparam LEN_W = `RNV_LEN_W;
    localparam SLOT_W = `RNV_SLOT_W;
    localparam DATA_W = `RNV_DATA_W;
    localparam CMD_W = `RNV_CMD_W;
    localparam CLASS_W = `RNV_CLASS_W;
    localparam STORE_ADDR_W = TAG_W + 1;
    localparam STORE_DEPTH = 2 * NUM_TAGS;

    // Store lanes written by the PRP walker
    localparam LANE_W = 64;
    localparam LANES = DATA_W / LANE_W;

    // Dispatch queue, sized to the reservation limit
    localparam DQ_DEPTH_LOG = 4;
    localparam DQ_PLACES = 1 << DQ_DEPTH_LOG;

    // Class capture: the block count, the byte size exact for any LBADS, the page span
    localparam COUNT_W = 17;
    localparam SIZE_W = COUNT_W + 15;
    localparam OFFSET_W = 12;
    localparam [SIZE_W-1:0] SIZE_MAX = `RNV_MDTS_BYTES;
    localparam [LEN_W-1:0] SPAN_TWO_PAGES = 18'd8192;
    localparam [LEN_W-1:0] SPAN_FOUR_PAGES = 18'd16384;

    // Tag table word
    localparam TT_W = 64;
    localparam TT_SQID_LSB = 0;
    localparam TT_CID_LSB = TT_SQID_LSB + QID_W;
    localparam TT_MEDIA_BIT = TT_CID_LSB + CID_W;
    localparam TT_LEN_LSB = TT_MEDIA_BIT + 1;
    localparam TT_SLOT_LSB = TT_LEN_LSB + LEN_W;
    localparam TT_SLOT_VALID_BIT = TT_SLOT_LSB + SLOT_W;
    localparam TT_WRITE_BIT = TT_SLOT_VALID_BIT + 1;
    localparam TT_UNIT_LSB = TT_WRITE_BIT + 1;
    localparam UNIT_W = 3;

    // Tag table read clients
    localparam RD_CPL = 0;
    localparam RD_TTR = 1;
    localparam RD_MBX = 2;

    reg live_reg;
    reg [TAG_W-1:0] entry_tag_reg;
    reg [QID_W-1:0] entry_sqid_reg;
    reg [CID_W-1:0] entry_cid_reg;
    reg entry_media_reg;
    reg entry_rw_reg;
    reg entry_write_reg;
    reg [OFFSET_W-1:0] entry_offset_reg;
    reg [COUNT_W-1:0] entry_count_reg;
    reg tt_fill_reg;
    reg prp_hold_valid_reg;
    reg [STORE_ADDR_W-1:0] prp_hold_addr_reg;
    reg prp_hold_write_reg;
    reg [1:0] prp_hold_lane_reg;
    reg [LANE_W-1:0] prp_hold_wdata_reg;
    reg fw_hold_valid_reg;
    reg [STORE_ADDR_W-1:0] fw_hold_addr_reg;
    reg store_rd_prp_reg;
    reg store_rd_fw_reg;
    reg lane_wb_reg;
    reg prp_rsp_valid_reg;
    reg fw_rsp_valid_reg;
    reg [DATA_W-1:0] cmd_rsp_data_reg;
    reg ttr_hold_valid_reg;
    reg [TAG_W-1:0] ttr_hold_tag_reg;
    reg [2:0] tt_owner_reg;
    reg ttr_rsp_valid_reg;
    reg [LEN_W-1:0] ttr_rsp_len_reg;
    reg [SLOT_W-1:0] ttr_rsp_slot_reg;
    reg ttr_rsp_slot_valid_reg;
    reg ttr_rsp_write_reg;
    reg [UNIT_W-1:0] ttr_rsp_unit_offset_reg;
    reg [TT_W-1:0] tt_fill_word;
    reg [TT_W-1:0] tt_ttw_word;
    reg [TT_W-1:0] tt_ttw_mask;

    wire [TAG_W-1:0] alloc_tag;
    wire [NUM_TAGS-1:0] err_vec;
    wire place_free;
    wire media_waiting;
    wire media_valid;
    wire [TAG_W-1:0] media_tag;
    wire [CLASS_W-1:0] media_class;
    wire media_write;
    wire mbx_set_valid;
    wire mbx_clear_valid;
    wire [NUM_TAGS-1:0] mbx_pend;
    wire [DATA_W-1:0] store_rdata;
    wire [DATA_W-1:0] lane_merged;
    wire [1:0] store_grant;
    wire store_grant_idx;
    wire store_any;
    wire [TT_W-1:0] tt_rd_data;
    wire [2:0] tt_grant;
    wire [1:0] tt_grant_idx;
    wire tt_any;
    wire cpl_rd_req;
    wire [TAG_W-1:0] cpl_rd_tag;
    wire mbx_rd_req;
    wire [TAG_W-1:0] mbx_rd_tag;

    // Classify fetch beats
    wire first_beat = fbeat_valid && !fbeat_half;
    wire second_beat = fbeat_valid && fbeat_half;
    wire entry_drop = second_beat && fbeat_drop;
    wire entry_keep = second_beat && !fbeat_drop;

    // Both halves seen through the 512-bit field map
    /* verilator lint_off UNUSEDSIGNAL */
    // A beat carries many fields the tracker never looks at.
    wire [CMD_W-1:0] beat_view = {fbeat_data, fbeat_data};
    wire [63:0] beat_prp1 = beat_view[`RNV_CMD_PRP1];
    /* verilator lint_on UNUSEDSIGNAL */

    wire [OPC_W-1:0] beat_opcode = beat_view[`RNV_CMD_OPC];
    wire [15:0] beat_nlb = beat_view[`RNV_CMD_NLB];
    wire beat_io = (fbeat_sqid != {QID_W{1'b0}});
    wire beat_rw = beat_io && ((beat_opcode == `RNV_OPC_WRITE) || (beat_opcode == `RNV_OPC_READ));
    wire beat_media = beat_rw || (beat_io && (beat_opcode == `RNV_OPC_FLUSH));

    // Size the entry and count its pages the cycle after the second half
    wire [SIZE_W-1:0] entry_size = {{(SIZE_W - COUNT_W) {1'b0}}, entry_count_reg} << cfg_lbads;
    wire entry_over = (entry_size > SIZE_MAX);
    wire [LEN_W-1:0] entry_span = entry_size[LEN_W-1:0] + {{(LEN_W - OFFSET_W) {1'b0}}, entry_offset_reg};
    wire entry_plain = !entry_rw_reg || entry_over || (entry_span <= SPAN_TWO_PAGES);
    wire entry_short = (entry_span <= SPAN_FOUR_PAGES);
    wire [CLASS_W-1:0] entry_list_class = entry_short ? `RNV_CLASS_SHORT : `RNV_CLASS_LONG;
    wire [CLASS_W-1:0] entry_class = entry_plain ? `RNV_CLASS_PLAIN : entry_list_class;

    // Serve the store: fetch writes first, then a lane write-back, then reads. From a
    // lane write's read until its write-back no other read is served, so the response
    // register keeps the word being merged.
    wire lane_capture = store_rd_prp_reg && prp_hold_write_reg;
    wire lane_busy = lane_capture || lane_wb_reg;
    wire lane_wb_go = lane_wb_reg && !fbeat_valid;
    wire store_read = !fbeat_valid && !lane_busy && store_any;
    wire store_ce = fbeat_valid || store_read || lane_wb_go;
    wire store_we = fbeat_valid || lane_wb_go;
    wire [STORE_ADDR_W-1:0] store_waddr = {fbeat_half ? entry_tag_reg : alloc_tag, fbeat_half};
    wire [STORE_ADDR_W-1:0] store_raddr = store_grant_idx ? fw_hold_addr_reg : prp_hold_addr_reg;
    wire [STORE_ADDR_W-1:0] store_addr = fbeat_valid ? store_waddr : (lane_wb_reg ? prp_hold_addr_reg : store_raddr);
    wire [DATA_W-1:0] store_wdata = fbeat_valid ? fbeat_data : cmd_rsp_data_reg;

    wire prp_take = prp_cmd_req_valid && prp_cmd_req_ready;
    wire fw_take = fw_cmd_req_valid && fw_cmd_req_ready;
    wire prp_read_done = store_read && store_grant[0] && !prp_hold_write_reg;

    // Write the table on the fill, else take a PRP walker write
    wire ttw_take = ttw_valid && ttw_ready;
    wire tt_wr_en = tt_fill_reg || ttw_take;
    wire [TAG_W-1:0] tt_wr_addr = tt_fill_reg ? entry_tag_reg : ttw_tag;
    wire [TT_W-1:0] tt_wr_data = tt_fill_reg ? tt_fill_word : tt_ttw_word;
    wire [TT_W-1:0] tt_wr_mask = tt_fill_reg ? {TT_W{1'b1}} : tt_ttw_mask;

    // Hold back a read of the word being written this cycle
    wire cpl_rd_hit = tt_wr_en && (tt_wr_addr == cpl_rd_tag);
    wire ttr_rd_hit = tt_wr_en && (tt_wr_addr == ttr_hold_tag_reg);
    wire mbx_rd_hit = tt_wr_en && (tt_wr_addr == mbx_rd_tag);

    wire [2:0] tt_req;
    assign tt_req[RD_CPL] = cpl_rd_req && !cpl_rd_hit;
    assign tt_req[RD_TTR] = ttr_hold_valid_reg && !ttr_rd_hit;
    assign tt_req[RD_MBX] = mbx_rd_req && !mbx_rd_hit;

    reg [TAG_W-1:0] tt_rd_addr;

    // Route the table read address
    always @(*) begin
        case (tt_grant_idx)
            RD_CPL[1:0]: tt_rd_addr = cpl_rd_tag;
            RD_TTR[1:0]: tt_rd_addr = ttr_hold_tag_reg;
            default:     tt_rd_addr = mbx_rd_tag;
        endcase
    end

    // Build the table words
    always @(*) begin
        tt_fill_word                     = {TT_W{1'b0}};
        tt_fill_word[TT_SQID_LSB+:QID_W] = entry_sqid_reg;
        tt_fill_word[TT_CID_LSB+:CID_W]  = entry_cid_reg;
        tt_fill_word[TT_MEDIA_BIT]       = entry_media_reg;
        tt_ttw_word                      = {TT_W{1'b0}};
        tt_ttw_word[TT_LEN_LSB+:LEN_W]   = ttw_len;
        tt_ttw_word[TT_SLOT_LSB+:SLOT_W] = ttw_slot;
        tt_ttw_word[TT_SLOT_VALID_BIT]   = ttw_slot_valid;
        tt_ttw_word[TT_WRITE_BIT]        = ttw_write;
        tt_ttw_word[TT_UNIT_LSB+:UNIT_W] = ttw_unit_offset;
        tt_ttw_mask                      = {TT_W{1'b0}};
        tt_ttw_mask[TT_LEN_LSB+:LEN_W]   = {LEN_W{1'b1}};
        tt_ttw_mask[TT_SLOT_LSB+:SLOT_W] = {SLOT_W{1'b1}};
        tt_ttw_mask[TT_SLOT_VALID_BIT]   = 1'b1;
        tt_ttw_mask[TT_WRITE_BIT]        = 1'b1;
        tt_ttw_mask[TT_UNIT_LSB+:UNIT_W] = {UNIT_W{1'b1}};
    end

    assign prp_cmd_req_ready   = live_reg && !prp_hold_valid_reg;
    assign fw_cmd_req_ready    = live_reg && !fw_hold_valid_reg;
    assign prp_cmd_rsp_valid   = prp_rsp_valid_reg;
    assign fw_cmd_rsp_valid    = fw_rsp_valid_reg;
    assign prp_cmd_rsp_data    = cmd_rsp_data_reg;
    assign fw_cmd_rsp_data     = cmd_rsp_data_reg;
    assign ttw_ready           = live_reg && !tt_fill_reg;
    assign ttr_req_ready       = live_reg && !ttr_hold_valid_reg;
    assign ttr_rsp_valid       = ttr_rsp_valid_reg;
    assign ttr_rsp_len         = ttr_rsp_len_reg;
    assign ttr_rsp_slot        = ttr_rsp_slot_reg;
    assign ttr_rsp_slot_valid  = ttr_rsp_slot_valid_reg;
    assign ttr_rsp_write       = ttr_rsp_write_reg;
    assign ttr_rsp_unit_offset = ttr_rsp_unit_offset_reg;

    // Tag pool and reservations
    rnv_tracker_tags #(
        .PLACES     (DQ_PLACES),
        .PLACE_CNT_W(DQ_DEPTH_LOG + 1)
    ) u_tags (
        .clk          (clk),
        .rst          (rst),
        .ctl_clear    (ctl_clear),
        .rsv_valid    (rsv_valid),
        .rsv_count    (rsv_count),
        .unrsv_valid  (unrsv_valid),
        .unrsv_count  (unrsv_count),
        .rsv_avail    (rsv_avail),
        .rsv_avail_io (rsv_avail_io),
        .media_waiting(media_waiting),
        .alloc_valid  (first_beat),
        .alloc_tag    (alloc_tag),
        .drop_valid   (entry_drop),
        .drop_tag     (entry_tag_reg),
        .place_free   (place_free),
        .free_valid   (tag_free_valid),
        .free_tag     (tag_free_tag),
        .wr_err_valid (wr_err_valid),
        .wr_err_tag   (wr_err_tag),
        .h2m_err_valid(h2m_err_valid),
        .h2m_err_tag  (h2m_err_tag),
        .ftl_err_valid(ftl_err_valid),
        .ftl_err_tag  (ftl_err_tag),
        .err_vec      (err_vec),
        .busy_count   (busy_tags)
    );

    // Capture the first half of each entry
    always @(posedge clk) begin
        if (first_beat) begin
            entry_tag_reg    <= alloc_tag;
            entry_sqid_reg   <= fbeat_sqid;
            entry_cid_reg    <= fbeat_data[`RNV_CMD_CID];
            entry_media_reg  <= beat_media;
            entry_rw_reg     <= beat_rw;
            entry_write_reg  <= beat_opcode == `RNV_OPC_WRITE;
            entry_offset_reg <= beat_prp1[OFFSET_W-1:0];
        end
    end

    // Count the blocks of the second half
    always @(posedge clk) begin
        if (second_beat) begin
            entry_count_reg <= {1'b0, beat_nlb} + {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
    end

    // Fill the tag table and queue the entry the cycle after the second half
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            tt_fill_reg <= 1'b0;
        end else begin
            tt_fill_reg <= entry_keep;
        end
    end

    // Command store
    rnv_ram_sp #(
        .DEPTH (STORE_DEPTH),
        .WIDTH (DATA_W),
        .ADDR_W(STORE_ADDR_W)
    ) u_store (
        .clk  (clk),
        .ce   (store_ce),
        .we   (store_we),
        .addr (store_addr),
        .wdata(store_wdata),
        .rdata(store_rdata)
    );

    rnv_rr_arb #(
        .N    (2),
        .IDX_W(1)
    ) u_store_arb (
        .clk        (clk),
        .rst        (rst),
        .req        ({fw_hold_valid_reg, prp_hold_valid_reg}),
        .advance    (store_read),
        .grant      (store_grant),
        .grant_idx  (store_grant_idx),
        .grant_valid(store_any)
    );

    // Hold one store request per client. A request once taken is always answered,
    // also across ctl_clear, because its client waits for the response.
    always @(posedge clk) begin
        if (rst) begin
            prp_hold_valid_reg <= 1'b0;
            fw_hold_valid_reg  <= 1'b0;
        end else begin
            if (prp_take) begin
                prp_hold_valid_reg <= 1'b1;
            end else if (prp_read_done || lane_wb_go) begin
                prp_hold_valid_reg <= 1'b0;
            end
            if (fw_take) begin
                fw_hold_valid_reg <= 1'b1;
            end else if (store_read && store_grant[1]) begin
                fw_hold_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (prp_take) begin
            prp_hold_addr_reg  <= prp_cmd_req_addr;
            prp_hold_write_reg <= prp_cmd_req_write;
            prp_hold_lane_reg  <= prp_cmd_req_lane;
            prp_hold_wdata_reg <= prp_cmd_req_wdata;
        end
        if (fw_take) begin
            fw_hold_addr_reg <= fw_cmd_req_addr;
        end
    end

    // Replace the written lane in the word read
    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            localparam [1:0] LANE_INDEX = lane;

            assign lane_merged[lane*LANE_W+:LANE_W] = (prp_hold_lane_reg == LANE_INDEX)
                                                    ? prp_hold_wdata_reg
                                                    : store_rdata[lane*LANE_W+:LANE_W];
        end
    endgenerate

    // Owe a write-back from the merge until the store is free of fetch beats. A fetch
    // beat never addresses the word, because the walker writes lanes only of a tag it
    // holds and fetch writes only free tags, so the merged word cannot go stale.
    always @(posedge clk) begin
        if (rst) begin
            lane_wb_reg <= 1'b0;
        end else if (lane_capture) begin
            lane_wb_reg <= 1'b1;
        end else if (lane_wb_go) begin
            lane_wb_reg <= 1'b0;
        end
    end

    // Register the store word and pulse its response
    always @(posedge clk) begin
        if (rst) begin
            store_rd_prp_reg  <= 1'b0;
            store_rd_fw_reg   <= 1'b0;
            prp_rsp_valid_reg <= 1'b0;
            fw_rsp_valid_reg  <= 1'b0;
        end else begin
            store_rd_prp_reg  <= store_read && store_grant[0];
            store_rd_fw_reg   <= store_read && store_grant[1];
            prp_rsp_valid_reg <= (store_rd_prp_reg && !prp_hold_write_reg) || lane_wb_go;
            fw_rsp_valid_reg  <= store_rd_fw_reg;
        end
    end

    always @(posedge clk) begin
        if (store_rd_prp_reg || store_rd_fw_reg) begin
            cmd_rsp_data_reg <= lane_capture ? lane_merged : store_rdata;
        end
    end

    // Tag table
    rnv_ram_1r1w #(
        .DEPTH (NUM_TAGS),
        .WIDTH (TT_W),
        .ADDR_W(TAG_W)
    ) u_table (
        .clk    (clk),
        .rd_en  (tt_any),
        .rd_addr(tt_rd_addr),
        .rd_data(tt_rd_data),
        .wr_en  (tt_wr_en),
        .wr_addr(tt_wr_addr),
        .wr_data(tt_wr_data),
        .wr_mask(tt_wr_mask)
    );

    rnv_rr_arb #(
        .N    (3),
        .IDX_W(2)
    ) u_table_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (tt_req),
        .advance    (tt_any),
        .grant      (tt_grant),
        .grant_idx  (tt_grant_idx),
        .grant_valid(tt_any)
    );

    // Hold one table read from the PRP walker, answered also across ctl_clear
    always @(posedge clk) begin
        if (rst) begin
            ttr_hold_valid_reg <= 1'b0;
        end else if (ttr_req_valid && ttr_req_ready) begin
            ttr_hold_valid_reg <= 1'b1;
        end else if (tt_grant[RD_TTR]) begin
            ttr_hold_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (ttr_req_valid && ttr_req_ready) begin
            ttr_hold_tag_reg <= ttr_req_tag;
        end
    end

    // Route table data to its reader
    always @(posedge clk) begin
        if (rst) begin
            tt_owner_reg      <= 3'b000;
            ttr_rsp_valid_reg <= 1'b0;
        end else begin
            tt_owner_reg      <= tt_grant;
            ttr_rsp_valid_reg <= tt_owner_reg[RD_TTR];
        end
    end

    always @(posedge clk) begin
        if (tt_owner_reg[RD_TTR]) begin
            ttr_rsp_len_reg         <= tt_rd_data[TT_LEN_LSB+:LEN_W];
            ttr_rsp_slot_reg        <= tt_rd_data[TT_SLOT_LSB+:SLOT_W];
            ttr_rsp_slot_valid_reg  <= tt_rd_data[TT_SLOT_VALID_BIT];
            ttr_rsp_write_reg       <= tt_rd_data[TT_WRITE_BIT];
            ttr_rsp_unit_offset_reg <= tt_rd_data[TT_UNIT_LSB+:UNIT_W];
        end
    end

    // Dispatch queue and mailbox
    rnv_tracker_disp #(
        .DEPTH_LOG(DQ_DEPTH_LOG)
    ) u_disp (
        .clk            (clk),
        .rst            (rst),
        .ctl_clear      (ctl_clear),
        .ctl_stop       (ctl_stop),
        .fetch_fatal    (fetch_fatal),
        .push_valid     (tt_fill_reg),
        .push_tag       (entry_tag_reg),
        .push_media     (entry_media_reg),
        .push_class     (entry_class),
        .push_write     (entry_write_reg),
        .cons_done_valid(cons_done_valid),
        .cons_done_count(cons_done_count),
        .place_free     (place_free),
        .media_valid    (media_valid),
        .media_tag      (media_tag),
        .media_class    (media_class),
        .media_write    (media_write),
        .mbx_set_valid  (mbx_set_valid),
        .mbx_clear_valid(mbx_clear_valid),
        .mbx_pend       (mbx_pend),
        .mbx_rd_req     (mbx_rd_req),
        .mbx_rd_tag     (mbx_rd_tag),
        .mbx_rd_grant   (tt_grant[RD_MBX]),
        .mbx_rd_sqid    (tt_rd_data[TT_SQID_LSB+:QID_W]),
        .mbx_valid      (mbx_valid),
        .mbx_tag        (mbx_tag),
        .mbx_sqid       (mbx_sqid),
        .mbx_pop        (mbx_pop)
    );

    // Tag wait state and media pick
    rnv_tracker_pick u_pick (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .ctl_stop         (ctl_stop),
        .set_valid        (media_valid),
        .set_tag          (media_tag),
        .set_class        (media_class),
        .set_write        (media_write),
        .mbx_set_valid    (mbx_set_valid),
        .mbx_clear_valid  (mbx_clear_valid),
        .mbx_clear_tag    (mbx_rd_tag),
        .mbx_pend         (mbx_pend),
        .prp_slot_free    (prp_slot_free),
        .prp_write_slot_ok(prp_write_slot_ok),
        .prp_list_done    (prp_list_done),
        .disp_valid       (disp_valid),
        .disp_ready       (disp_ready),
        .disp_tag         (disp_tag),
        .disp_class       (disp_class),
        .media_waiting    (media_waiting)
    );

    // Completion requests
    rnv_tracker_creq u_creq (
        .clk            (clk),
        .rst            (rst),
        .ctl_clear      (ctl_clear),
        .done_valid     (done_valid),
        .done_ready     (done_ready),
        .done_tag       (done_tag),
        .done_status    (done_status),
        .done_fence     (done_fence),
        .wr_ack_count   (wr_ack_count),
        .fwpost_valid   (fwpost_valid),
        .fwpost_ready   (fwpost_ready),
        .fwpost_tag     (fwpost_tag),
        .fwpost_status  (fwpost_status),
        .fwpost_dw0     (fwpost_dw0),
        .fwpost_deferred(fwpost_deferred),
        .rej_valid      (rej_valid),
        .rej_ready      (rej_ready),
        .rej_tag        (rej_tag),
        .rej_status     (rej_status),
        .err_vec        (err_vec),
        .rd_req         (cpl_rd_req),
        .rd_tag         (cpl_rd_tag),
        .rd_grant       (tt_grant[RD_CPL]),
        .rd_sqid        (tt_rd_data[TT_SQID_LSB+:QID_W]),
        .rd_cid         (tt_rd_data[TT_CID_LSB+:CID_W]),
        .creq_valid     (creq_valid),
        .creq_ready     (creq_ready),
        .creq_tag       (creq_tag),
        .creq_sqid      (creq_sqid),
        .creq_cid       (creq_cid),
        .creq_status    (creq_status),
        .creq_dw0       (creq_dw0),
        .creq_deferred  (creq_deferred),
        .creq_fw        (creq_fw)
    );

    always @(posedge clk) begin
        if (rst) begin
            live_reg <= 1'b0;
        end else begin
            live_reg <= 1'b1;
        end
    end

endmodule
