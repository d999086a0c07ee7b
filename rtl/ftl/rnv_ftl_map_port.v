// Map engine memory port
`include "rnv_ftl_defs.vh"

module rnv_ftl_map_port (
    input  wire                                clk,
    input  wire                                rst,
    output wire [    `RNV_FTL_MAP_ID_W-1:0]    m_map_awid,
    output wire [  `RNV_FTL_MAP_ADDR_W-1:0]    m_map_awaddr,
    output wire [   `RNV_FTL_MAP_LEN_W-1:0]    m_map_awlen,
    output wire [                      2:0]    m_map_awsize,
    output wire [                      1:0]    m_map_awburst,
    output wire                                m_map_awvalid,
    input  wire                                m_map_awready,
    output wire [  `RNV_FTL_MAP_DATA_W-1:0]    m_map_wdata,
    output wire [  `RNV_FTL_MAP_STRB_W-1:0]    m_map_wstrb,
    output wire                                m_map_wlast,
    output wire                                m_map_wvalid,
    input  wire                                m_map_wready,
    input  wire [    `RNV_FTL_MAP_ID_W-1:0]    m_map_bid,
    input  wire [                      1:0]    m_map_bresp,
    input  wire                                m_map_bvalid,
    output wire                                m_map_bready,
    output wire [    `RNV_FTL_MAP_ID_W-1:0]    m_map_arid,
    output wire [  `RNV_FTL_MAP_ADDR_W-1:0]    m_map_araddr,
    output wire [   `RNV_FTL_MAP_LEN_W-1:0]    m_map_arlen,
    output wire [                      2:0]    m_map_arsize,
    output wire [                      1:0]    m_map_arburst,
    output wire                                m_map_arvalid,
    input  wire                                m_map_arready,
    input  wire [    `RNV_FTL_MAP_ID_W-1:0]    m_map_rid,
    input  wire [  `RNV_FTL_MAP_DATA_W-1:0]    m_map_rdata,
    input  wire [                      1:0]    m_map_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bursts are counted by beats, so the last flag is not needed.
    input  wire                                m_map_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                m_map_rvalid,
    output wire                                m_map_rready,
    input  wire [  `RNV_FTL_MAP_PAGE_W-1:0]    cfg_dir_base,
    input  wire [  `RNV_FTL_MAP_PAGE_W-1:0]    cfg_ftab_base,
    input  wire [  `RNV_FTL_MAP_PAGE_W-1:0]    cfg_frame_base,
    output wire                                fatal,
    output wire                                fatal_evt,
    output wire                                fatal_write,
    output wire                                port_idle,
    input  wire                                dir_valid,
    output wire                                dir_take,
    input  wire [                      3:0]    dir_op,
    input  wire [   `RNV_FTL_SEG_W-2:0]        dir_pair,
    input  wire                                entry_valid,
    output wire                                entry_take,
    input  wire                                write_valid,
    output wire                                write_take,
    input  wire [                      3:0]    stage_op,
    input  wire [     `RNV_FTL_FRAME_W-1:0]    stage_frame,
    input  wire [`RNV_FTL_SEG_ENTRIES_W-1:0]   stage_index,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    write_word,
    output wire                                op_r_valid,
    output wire [                      3:0]    op_r_op,
    output wire                                op_b_valid,
    output wire [                      3:0]    op_b_op,
    input  wire                                rmove_req_valid,
    output wire                                rmove_req_ready,
    input  wire [      `RNV_FTL_MOVE_W-1:0]    rmove_req_dir,
    input  wire [      `RNV_FTL_SLOT_W-1:0]    rmove_req_slot,
    input  wire [  `RNV_FTL_MAP_PAGE_W-1:0]    rmove_req_addr,
    output wire                                rmove_done_valid,
    output wire                                rmove_done_err,
    output wire                                mbuf_req_valid,
    input  wire                                mbuf_req_ready,
    output wire                                mbuf_req_write,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mbuf_req_slot,
    output wire [      `RNV_FTL_BEAT_W-1:0]    mbuf_req_beat,
    output wire [      `RNV_FTL_DATA_W-1:0]    mbuf_req_data,
    input  wire                                mbuf_rsp_valid,
    input  wire [      `RNV_FTL_DATA_W-1:0]    mbuf_rsp_data,
    input  wire                                mcm_req_valid,
    output wire                                mcm_req_ready,
    input  wire [       `RNV_FTL_MCM_W-1:0]    mcm_req_cmd,
    /* verilator lint_off UNUSEDSIGNAL */
    // Map cache addresses carry a region and a 4-byte aligned offset of at most 16 MiB.
    input  wire [  `RNV_FTL_MAP_ADDR_W-1:0]    mcm_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `RNV_FTL_MAP_DATA_W-1:0]    mcm_req_data,
    input  wire [      `RNV_FTL_SLOT_W-1:0]    mcm_req_slot,
    output wire                                mcm_rsp_valid,
    output wire [  `RNV_FTL_MAP_DATA_W-1:0]    mcm_rsp_data
);

    localparam OP_W     = 4;
    localparam TAG_W    = OP_W + 1;
    localparam TAG_LOG  = 3;
    localparam DATA_W   = `RNV_FTL_MAP_DATA_W;
    localparam PAGE_W   = `RNV_FTL_MAP_PAGE_W;
    localparam FRAME_W  = `RNV_FTL_FRAME_W;
    localparam OFFSET_W = 24;
    localparam LOW_W    = OFFSET_W - 12;

    // Regions of a map cache address in bits 63:62, offset in bits 23:0
    localparam [1:0] REGION_DIR  = 2'd0;
    localparam [1:0] REGION_FTAB = 2'd1;

    localparam [`RNV_FTL_MAP_LEN_W-1:0] LEN_ONE   = 8'd0;
    localparam [`RNV_FTL_MAP_LEN_W-1:0] LEN_BURST = `RNV_FTL_MAP_BURST_BEATS - 1;

    // Map memory channels
    reg                           ar_valid_reg;
    reg [`RNV_FTL_MAP_ID_W-1:0]   ar_id_reg;
    reg [`RNV_FTL_MAP_ADDR_W-1:0] ar_addr_reg;
    reg [`RNV_FTL_MAP_LEN_W-1:0]  ar_len_reg;
    reg                           aw_valid_reg;
    reg [`RNV_FTL_MAP_ID_W-1:0]   aw_id_reg;
    reg [`RNV_FTL_MAP_ADDR_W-1:0] aw_addr_reg;
    reg [`RNV_FTL_MAP_LEN_W-1:0]  aw_len_reg;
    reg                           w_valid_reg;
    reg [DATA_W-1:0]              w_data_reg;
    reg [`RNV_FTL_MAP_STRB_W-1:0] w_strb_reg;
    reg                           w_last_reg;
    reg                           bready_reg;

    // Map cache work, raw moves and fatal state
    reg                           mcm_busy_reg;
    reg                           mcm_held_reg;
    reg [LOW_W-1:0]               mcm_low_reg;
    reg                           mcm_carry_reg;
    reg [1:0]                     held_region_reg;
    reg                           mcm_rsp_valid_reg;
    reg [DATA_W-1:0]              mcm_rsp_data_reg;
    reg                           bulk_mcm_reg;
    reg                           rmove_done_reg;
    reg                           fatal_reg;
    reg                           evt_valid_reg;
    reg                           evt_write_reg;

    // Read tags: ID 0 answers in order, so a FIFO names each reader
    wire             rtag_in_ready;
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the bound checker
    wire             rtag_out_valid;
    wire             btag_out_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [TAG_W-1:0] rtag_out;
    wire [TAG_LOG:0] rtag_count;
    wire             btag_in_ready;
    wire [TAG_W-1:0] btag_out;
    wire [TAG_LOG:0] btag_count;

    wire bulk_r_room;

    // A beat is counted with the ready before its reset gate, which keeps reset out of the
    // return path; every register it reaches is reset anyway.
    wire r_beat  = m_map_rvalid && bulk_r_room;
    wire r_entry = r_beat && (m_map_rid == `RNV_FTL_MAP_ID_ENTRY);
    wire r_bulk  = r_beat && (m_map_rid == `RNV_FTL_MAP_ID_BULK);
    wire r_error = r_beat && (m_map_rresp != `RNV_FTL_RESP_OKAY);
    wire b_beat  = m_map_bvalid && m_map_bready;
    wire b_entry = b_beat && (m_map_bid == `RNV_FTL_MAP_ID_ENTRY);
    wire b_bulk  = b_beat && (m_map_bid == `RNV_FTL_MAP_ID_BULK);
    wire b_error = b_beat && (m_map_bresp != `RNV_FTL_RESP_OKAY);

    wire r_for_mcm = rtag_out[OP_W];
    wire b_for_mcm = btag_out[OP_W];

    assign op_r_valid = r_entry && !r_for_mcm;
    assign op_r_op    = rtag_out[OP_W-1:0];
    assign op_b_valid = b_entry && !b_for_mcm;
    assign op_b_op    = btag_out[OP_W-1:0];

    wire mcm_read  = (mcm_req_cmd == `RNV_FTL_MCM_READ);
    wire mcm_write = (mcm_req_cmd == `RNV_FTL_MCM_WRITE);
    wire mcm_move  = !mcm_read && !mcm_write;
    wire mcm_free  = mcm_req_valid && mcm_held_reg && !mcm_busy_reg;

    wire bulk_start_ready;
    wire bulk_done;
    wire bulk_busy;
    wire bulk_ar_valid;
    wire [`RNV_FTL_MAP_ADDR_W-1:0] bulk_ar_addr;
    wire bulk_aw_valid;
    wire [`RNV_FTL_MAP_ADDR_W-1:0] bulk_aw_addr;
    wire bulk_w_valid;
    wire [DATA_W-1:0] bulk_w_data;
    wire bulk_w_last;
    wire bulk_w_owed;

    // AR and AW slots
    wire ar_open    = !ar_valid_reg || m_map_arready;
    wire write_open = !aw_valid_reg && !w_valid_reg && !bulk_w_owed && btag_in_ready;
    wire read_open  = ar_open && rtag_in_ready;

    wire bulk_ar_take = bulk_ar_valid && ar_open;
    wire mcm_rd_go    = mcm_free && mcm_read && (fatal_reg || (read_open && !bulk_ar_valid));
    wire mcm_wr_go    = mcm_free && mcm_write && (fatal_reg || write_open);
    wire mcm_mv_go    = mcm_free && mcm_move && (fatal_reg || bulk_start_ready);
    wire mcm_go       = mcm_rd_go || mcm_wr_go || mcm_mv_go;
    wire rmove_go     = rmove_req_valid && bulk_start_ready && !(mcm_free && mcm_move)
                        && !rmove_done_reg;

    // Reset gates only the ready outputs, which keeps it out of the issue logic
    assign mcm_req_ready   = mcm_go && !rst;
    assign rmove_req_ready = rmove_go && !rst;

    // Serve bulk, then map cache, then entry, then directory reads
    assign entry_take = entry_valid && !fatal_reg && read_open && !bulk_ar_valid && !mcm_rd_go;
    assign dir_take   = dir_valid && !fatal_reg && read_open && !bulk_ar_valid && !mcm_rd_go && !entry_valid;
    assign write_take = write_valid && !fatal_reg && write_open && !mcm_wr_go;

    // Address the directory word of a segment and the entry word of an LPN. The directory
    // page adds the pair to the low byte of the base only. Its carry then flips the upper
    // base bits that an increment would flip, found from the base alone, because a full
    // add or a rippled increment behind the candidate's LPN mux does not fit the cycle.
    wire [8:0]        dir_low_sum   = {1'b0, cfg_dir_base[7:0]} + {1'b0, dir_pair[16:9]};
    wire [PAGE_W-9:0] dir_high      = cfg_dir_base[PAGE_W-1:8];
    wire [PAGE_W-9:0] dir_high_flip = dir_high ^ (dir_high + {{(PAGE_W - 9) {1'b0}}, 1'b1});
    wire [PAGE_W-1:0] dir_page   = {dir_high ^ (dir_high_flip & {(PAGE_W - 8) {dir_low_sum[8]}}),
                                    dir_low_sum[7:0]};
    wire [`RNV_FTL_MAP_ADDR_W-1:0] dir_addr = {dir_page, dir_pair[8:0], 3'd0};
    wire [PAGE_W-1:0] entry_page = cfg_frame_base + {{(PAGE_W - FRAME_W) {1'b0}}, stage_frame};
    wire [`RNV_FTL_MAP_ADDR_W-1:0] entry_addr = {entry_page, stage_index[9:1], 3'd0};
    wire [1:0]        mcm_region = mcm_req_addr[`RNV_FTL_MAP_ADDR_W-1:`RNV_FTL_MAP_ADDR_W-2];

    // Add the low page bits a cycle ahead and the carry into the upper bits after it, because
    // a 52-bit add behind the region decode does not fit one cycle. A request is served once
    // its payload has been held for a cycle.

    wire [LOW_W-1:0] mcm_base_low = (mcm_region == REGION_DIR) ? cfg_dir_base[LOW_W-1:0]
                                  : ((mcm_region == REGION_FTAB) ? cfg_ftab_base[LOW_W-1:0]
                                                                 : cfg_frame_base[LOW_W-1:0]);
    wire [LOW_W:0] mcm_low_sum = {1'b0, mcm_base_low} + {1'b0, mcm_req_addr[OFFSET_W-1:12]};

    always @(posedge clk) begin
        if (rst) begin
            mcm_held_reg <= 1'b0;
        end else begin
            mcm_held_reg <= mcm_req_valid && !mcm_req_ready;
        end
        mcm_low_reg     <= mcm_low_sum[LOW_W-1:0];
        mcm_carry_reg   <= mcm_low_sum[LOW_W];
        held_region_reg <= mcm_region;
    end

    wire [PAGE_W-LOW_W-1:0] held_base = (held_region_reg == REGION_DIR) ? cfg_dir_base[PAGE_W-1:LOW_W]
                                      : ((held_region_reg == REGION_FTAB) ? cfg_ftab_base[PAGE_W-1:LOW_W]
                                                                          : cfg_frame_base[PAGE_W-1:LOW_W]);
    wire [PAGE_W-LOW_W-1:0] held_high = held_base + {{(PAGE_W - LOW_W - 1) {1'b0}}, mcm_carry_reg};
    wire [PAGE_W-1:0] mcm_page   = {held_high, mcm_low_reg};
    wire [`RNV_FTL_MAP_ADDR_W-1:0] mcm_addr = {mcm_page, mcm_req_addr[11:3], 3'd0};

    // Write a directory entry into its own four bytes, a frame-table entry whole
    wire [`RNV_FTL_MAP_STRB_W-1:0] mcm_strb = (held_region_reg != REGION_DIR) ? 8'hFF
                                            : (mcm_req_addr[2] ? 8'hF0 : 8'h0F);

    // Load the AR channel
    always @(posedge clk) begin
        if (rst) begin
            ar_valid_reg <= 1'b0;
        end else if (ar_open) begin
            ar_valid_reg <= bulk_ar_take || (mcm_rd_go && !fatal_reg) || entry_take || dir_take;
        end
    end

    always @(posedge clk) begin
        if (ar_open) begin
            if (bulk_ar_valid) begin
                ar_id_reg   <= `RNV_FTL_MAP_ID_BULK;
                ar_addr_reg <= bulk_ar_addr;
                ar_len_reg  <= LEN_BURST;
            end else begin
                ar_id_reg   <= `RNV_FTL_MAP_ID_ENTRY;
                ar_len_reg  <= LEN_ONE;
                if (mcm_rd_go) begin
                    ar_addr_reg <= mcm_addr;
                end else if (entry_valid) begin
                    ar_addr_reg <= entry_addr;
                end else begin
                    ar_addr_reg <= dir_addr;
                end
            end
        end
    end

    wire             rtag_push = (mcm_rd_go && !fatal_reg) || entry_take || dir_take;
    wire [TAG_W-1:0] rtag_in   = mcm_rd_go ? {1'b1, {OP_W{1'b0}}}
                               : (entry_take ? {1'b0, stage_op} : {1'b0, dir_op});

    rnv_fifo #(
        .WIDTH     (TAG_W),
        .DEPTH_LOG (TAG_LOG)
    ) u_rtag (
        .clk       (clk),
        .rst       (rst),
        .clear     (1'b0),
        .in_valid  (rtag_push),
        .in_ready  (rtag_in_ready),
        .in_data   (rtag_in),
        .out_valid (rtag_out_valid),
        .out_ready (r_entry),
        .out_data  (rtag_out),
        .count     (rtag_count)
    );

    // Load the AW and W channels
    wire one_wr_go   = (mcm_wr_go && !fatal_reg) || write_take;
    wire bulk_aw_take = bulk_aw_valid && !aw_valid_reg && !one_wr_go;
    wire w_open       = !w_valid_reg || m_map_wready;
    wire bulk_w_take  = bulk_w_valid && w_open && !one_wr_go;

    always @(posedge clk) begin
        if (rst) begin
            aw_valid_reg <= 1'b0;
            w_valid_reg  <= 1'b0;
        end else begin
            if (one_wr_go || bulk_aw_take) begin
                aw_valid_reg <= 1'b1;
            end else if (m_map_awready) begin
                aw_valid_reg <= 1'b0;
            end
            if (one_wr_go || bulk_w_take) begin
                w_valid_reg <= 1'b1;
            end else if (m_map_wready) begin
                w_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (one_wr_go) begin
            aw_id_reg  <= `RNV_FTL_MAP_ID_ENTRY;
            aw_len_reg <= LEN_ONE;
            w_last_reg <= 1'b1;
            if (mcm_wr_go) begin
                aw_addr_reg <= mcm_addr;
                w_data_reg  <= mcm_req_data;
                w_strb_reg  <= mcm_strb;
            end else begin
                aw_addr_reg <= entry_addr;
                w_data_reg  <= {write_word, write_word};
                w_strb_reg  <= stage_index[0] ? 8'hF0 : 8'h0F;
            end
        end else begin
            if (bulk_aw_take) begin
                aw_id_reg   <= `RNV_FTL_MAP_ID_BULK;
                aw_len_reg  <= LEN_BURST;
                aw_addr_reg <= bulk_aw_addr;
            end
            if (bulk_w_take) begin
                w_data_reg <= bulk_w_data;
                w_strb_reg <= {`RNV_FTL_MAP_STRB_W{1'b1}};
                w_last_reg <= bulk_w_last;
            end
        end
    end

    wire             btag_push = one_wr_go;
    wire [TAG_W-1:0] btag_in   = mcm_wr_go ? {1'b1, {OP_W{1'b0}}} : {1'b0, stage_op};

    rnv_fifo #(
        .WIDTH     (TAG_W),
        .DEPTH_LOG (TAG_LOG)
    ) u_btag (
        .clk       (clk),
        .rst       (rst),
        .clear     (1'b0),
        .in_valid  (btag_push),
        .in_ready  (btag_in_ready),
        .in_data   (btag_in),
        .out_valid (btag_out_valid),
        .out_ready (b_entry),
        .out_data  (btag_out),
        .count     (btag_count)
    );

    // Bulk mover
    wire bulk_start = (mcm_mv_go || rmove_go) && !fatal_reg;
    wire bulk_to_mem = mcm_mv_go ? (mcm_req_cmd == `RNV_FTL_MCM_TO_FRAME)
                                 : (rmove_req_dir == `RNV_FTL_MOVE_TO_MEM);
    wire bulk_fill   = mcm_mv_go && (mcm_req_cmd == `RNV_FTL_MCM_FILL);
    wire [PAGE_W-1:0] bulk_page = mcm_mv_go ? mcm_page : rmove_req_addr;
    wire [`RNV_FTL_SLOT_W-1:0] bulk_slot = mcm_mv_go ? mcm_req_slot : rmove_req_slot;

    rnv_ftl_map_bulk u_bulk (
        .clk            (clk),
        .rst            (rst),
        .fatal          (fatal_reg),
        .start_valid    (bulk_start),
        .start_ready    (bulk_start_ready),
        .start_to_mem   (bulk_to_mem),
        .start_fill     (bulk_fill),
        .start_page     (bulk_page),
        .start_slot     (bulk_slot),
        .start_data     (mcm_req_data),
        .done_valid     (bulk_done),
        .busy           (bulk_busy),
        .ar_valid       (bulk_ar_valid),
        .ar_take        (bulk_ar_take),
        .ar_addr        (bulk_ar_addr),
        .r_beat         (r_bulk),
        .r_data         (m_map_rdata),
        .r_room         (bulk_r_room),
        .aw_valid       (bulk_aw_valid),
        .aw_take        (bulk_aw_take),
        .aw_addr        (bulk_aw_addr),
        .w_valid        (bulk_w_valid),
        .w_take         (bulk_w_take),
        .w_data         (bulk_w_data),
        .w_last         (bulk_w_last),
        .w_owed         (bulk_w_owed),
        .b_beat         (b_bulk),
        .mbuf_req_valid (mbuf_req_valid),
        .mbuf_req_ready (mbuf_req_ready),
        .mbuf_req_write (mbuf_req_write),
        .mbuf_req_slot  (mbuf_req_slot),
        .mbuf_req_beat  (mbuf_req_beat),
        .mbuf_req_data  (mbuf_req_data),
        .mbuf_rsp_valid (mbuf_rsp_valid),
        .mbuf_rsp_data  (mbuf_rsp_data)
    );

    // Answer map cache work in order, and raw moves
    always @(posedge clk) begin
        if (rst) begin
            mcm_busy_reg      <= 1'b0;
            mcm_rsp_valid_reg <= 1'b0;
            bulk_mcm_reg      <= 1'b0;
            rmove_done_reg    <= 1'b0;
        end else begin
            mcm_rsp_valid_reg <= 1'b0;
            rmove_done_reg    <= 1'b0;
            if (mcm_go) begin
                mcm_busy_reg      <= !fatal_reg;
                mcm_rsp_valid_reg <= fatal_reg;
            end else if ((r_entry && r_for_mcm) || (b_entry && b_for_mcm) || (bulk_done && bulk_mcm_reg)) begin
                mcm_busy_reg      <= 1'b0;
                mcm_rsp_valid_reg <= 1'b1;
            end
            if (bulk_start) begin
                bulk_mcm_reg <= mcm_mv_go;
            end
            if ((rmove_go && fatal_reg) || (bulk_done && !bulk_mcm_reg)) begin
                rmove_done_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (mcm_go) begin
            mcm_rsp_data_reg <= {DATA_W{1'b0}};
        end else if (r_entry && r_for_mcm) begin
            mcm_rsp_data_reg <= m_map_rdata;
        end
    end

    assign mcm_rsp_valid    = mcm_rsp_valid_reg;
    assign mcm_rsp_data     = mcm_rsp_data_reg;
    assign rmove_done_valid = rmove_done_reg;
    assign rmove_done_err   = fatal_reg;

    always @(posedge clk) begin
        if (rst) begin
            fatal_reg     <= 1'b0;
            evt_valid_reg <= 1'b0;
            evt_write_reg <= 1'b0;
            bready_reg    <= 1'b0;
        end else begin
            bready_reg    <= 1'b1;
            evt_valid_reg <= 1'b0;
            if (!fatal_reg && (r_error || b_error)) begin
                fatal_reg     <= 1'b1;
                evt_valid_reg <= 1'b1;
                evt_write_reg <= !r_error;
            end
        end
    end

    assign fatal       = fatal_reg;
    assign fatal_evt   = evt_valid_reg;
    assign fatal_write = evt_write_reg;

    assign m_map_arid    = ar_id_reg;
    assign m_map_araddr  = ar_addr_reg;
    assign m_map_arlen   = ar_len_reg;
    assign m_map_arsize  = 3'd3;
    assign m_map_arburst = 2'b01;
    assign m_map_arvalid = ar_valid_reg;
    assign m_map_rready  = bulk_r_room && !rst;
    assign m_map_awid    = aw_id_reg;
    assign m_map_awaddr  = aw_addr_reg;
    assign m_map_awlen   = aw_len_reg;
    assign m_map_awsize  = 3'd3;
    assign m_map_awburst = 2'b01;
    assign m_map_awvalid = aw_valid_reg;
    assign m_map_wdata   = w_data_reg;
    assign m_map_wstrb   = w_strb_reg;
    assign m_map_wlast   = w_last_reg;
    assign m_map_wvalid  = w_valid_reg;
    assign m_map_bready  = bready_reg;

    assign port_idle = !mcm_busy_reg && !bulk_busy && (rtag_count == 0) && (btag_count == 0) && !ar_valid_reg
                       && !aw_valid_reg && !w_valid_reg;

endmodule
