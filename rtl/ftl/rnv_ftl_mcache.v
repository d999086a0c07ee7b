// Map cache
`include "rnv_ftl_defs.vh"

module rnv_ftl_mcache (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                cfg_enable,
    input  wire [ `RNV_FTL_FRAME_CNT_W-1:0]    cfg_frames,
    output wire                                mcache_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    // Map memory work is answered even after a fatal error, so the cache just carries on.
    input  wire                                map_fatal,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `RNV_FTL_SEQ_W-1:0]    map_seq,
    output wire                                mcache_evt_valid,
    output wire [       `RNV_FTL_EVT_W-1:0]    mcache_evt_type,
    output wire [ `RNV_FTL_EVT_VALUE_W-1:0]    mcache_evt_value,
    input  wire                                fall_req_valid,
    output wire                                fall_req_ready,
    output wire                                fall_done_valid,
    input  wire                                gseg_req_valid,
    output wire                                gseg_req_ready,
    input  wire [      `RNV_FTL_SLOT_W-1:0]    gseg_req_slot,
    input  wire [       `RNV_FTL_SEG_W-1:0]    gseg_req_seg,
    input  wire [       `RNV_FTL_PPN_W-1:0]    gseg_req_ppn,
    input  wire                                gseg_req_lost,
    output wire                                gseg_rsp_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]    gseg_rsp_slot,
    output wire                                gseg_rsp_taken,
    input  wire                                mrp_req_valid,
    output wire                                mrp_req_ready,
    input  wire [       `RNV_FTL_SEG_W-1:0]    mrp_req_seg,
    input  wire [       `RNV_FTL_PPN_W-1:0]    mrp_req_old,
    input  wire [       `RNV_FTL_PPN_W-1:0]    mrp_req_new,
    output wire                                mrp_rsp_valid,
    output wire                                mrp_rsp_ok,
    output wire                                mp_req_valid,
    input  wire                                mp_req_ready,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mp_req_slot,
    output wire [     `RNV_FTL_ENTRY_W-1:0]    mp_req_name,
    input  wire                                mp_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // One map-stream request is outstanding at a time, so the slot is known.
    input  wire [      `RNV_FTL_SLOT_W-1:0]    mp_rsp_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `RNV_FTL_PPN_W-1:0]    mp_rsp_ppn,
    output wire                                mp_pos_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mp_pos_slot,
    output wire                                mp_pos_pad,
    output wire [       `RNV_FTL_SEQ_W-1:0]    mp_pos_seq,
    output wire                                mfl_req_valid,
    input  wire                                mfl_req_ready,
    output wire [   `RNV_FTL_STREAMS_W-1:0]    mfl_req_streams,
    input  wire                                mfl_done_valid,
    output wire                                mrd_req_valid,
    input  wire                                mrd_req_ready,
    output wire [       `RNV_FTL_PPN_W-1:0]    mrd_req_ppn,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mrd_req_slot,
    input  wire                                mrd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // One segment read is outstanding at a time, and its copy is judged by data status alone.
    input  wire [      `RNV_FTL_SLOT_W-1:0]    mrd_rsp_slot,
    input  wire [        `RNV_FTL_RST_W-1:0]   mrd_rsp_dstat,
    input  wire [        `RNV_FTL_RST_W-1:0]   mrd_rsp_mstat,
    input  wire [       `RNV_FTL_META_W-1:0]   mrd_rsp_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                msl_req_valid,
    input  wire                                msl_req_ready,
    input  wire                                msl_rsp_valid,
    input  wire [      `RNV_FTL_SLOT_W-1:0]    msl_rsp_slot,
    output wire                                mrel_valid,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mrel_slot,
    input  wire                                miss_valid,
    output wire                                miss_ready,
    input  wire [       `RNV_FTL_SEG_W-1:0]    miss_seg,
    output wire [                      1:0]    slock_valid,
    output wire [   2*`RNV_FTL_SEG_W-1:0]      slock_seg,
    input  wire [                      1:0]    slock_busy,
    input  wire                                dirty_valid,
    input  wire [     `RNV_FTL_FRAME_W-1:0]    dirty_frame,
    output wire                                seq_take,
    output wire                                mcm_req_valid,
    input  wire                                mcm_req_ready,
    output wire [       `RNV_FTL_MCM_W-1:0]    mcm_req_cmd,
    output wire [  `RNV_FTL_MAP_ADDR_W-1:0]    mcm_req_addr,
    output wire [  `RNV_FTL_MAP_DATA_W-1:0]    mcm_req_data,
    output wire [      `RNV_FTL_SLOT_W-1:0]    mcm_req_slot,
    input  wire                                mcm_rsp_valid,
    input  wire [  `RNV_FTL_MAP_DATA_W-1:0]    mcm_rsp_data,
    output wire                                vpcm_valid,
    input  wire                                vpcm_ready,
    output wire                                vpcm_inc,
    output wire [        `RNV_FTL_SB_W-1:0]    vpcm_inc_sb,
    output wire                                vpcm_dec,
    output wire [        `RNV_FTL_SB_W-1:0]    vpcm_dec_sb
);
    localparam SEG_W     = `RNV_FTL_SEG_W;
    localparam PPN_W     = `RNV_FTL_PPN_W;
    localparam FRAME_W   = `RNV_FTL_FRAME_W;
    localparam FCNT_W    = `RNV_FTL_FRAME_CNT_W;
    localparam ENTRY_W   = `RNV_FTL_ENTRY_W;
    localparam DATA_W    = `RNV_FTL_MAP_DATA_W;
    localparam SB_W      = `RNV_FTL_SB_W;
    localparam SLOT_W    = `RNV_FTL_SLOT_W;
    localparam ST_W      = 6;
    localparam CNT_W     = 3;
    localparam ROW_W     = FRAME_W - 6;
    localparam OFFSET_W  = 24;
    localparam [CNT_W-1:0] SLOTS = `RNV_FTL_MCACHE_SLOTS;

    // Regions of a map cache address in bits 63:62, offset in bits 23:0
    localparam [1:0] REGION_DIR   = 2'd0;
    localparam [1:0] REGION_FTAB  = 2'd1;
    localparam [1:0] REGION_FRAME = 2'd2;

    // Jobs
    localparam [1:0] JOB_MISS = 2'd0;
    localparam [1:0] JOB_GSEG = 2'd1;
    localparam [1:0] JOB_MRP  = 2'd2;
    localparam [1:0] JOB_FALL = 2'd3;

    // Directory values written back
    localparam [1:0] SET_CLEAN = 2'd0;
    localparam [1:0] SET_NEW   = 2'd1;
    localparam [1:0] SET_FRAME = 2'd2;
    localparam [1:0] SET_LOST  = 2'd3;

    // Shared steps first, then the states of each job
    localparam [ST_W-1:0] ST_IDLE       = 6'd0;
    localparam [ST_W-1:0] ST_MCM        = 6'd1;
    localparam [ST_W-1:0] ST_LOCK       = 6'd2;
    localparam [ST_W-1:0] ST_SLOT       = 6'd3;
    localparam [ST_W-1:0] ST_SLOT_WAIT  = 6'd4;
    localparam [ST_W-1:0] ST_FLUSH      = 6'd5;
    localparam [ST_W-1:0] ST_PPN        = 6'd6;
    localparam [ST_W-1:0] ST_PPN_WAIT   = 6'd7;
    localparam [ST_W-1:0] ST_MRD        = 6'd8;
    localparam [ST_W-1:0] ST_VPCM       = 6'd9;
    localparam [ST_W-1:0] ST_DIRTY      = 6'd10;
    localparam [ST_W-1:0] ST_DIRTY_RD   = 6'd11;
    localparam [ST_W-1:0] ST_DIRTY_GOT  = 6'd12;
    localparam [ST_W-1:0] ST_MISS_DIR   = 6'd14;
    localparam [ST_W-1:0] ST_DROP_END   = 6'd15;
    localparam [ST_W-1:0] ST_VICTIM     = 6'd16;
    localparam [ST_W-1:0] ST_VIC_FT     = 6'd17;
    localparam [ST_W-1:0] ST_WB_PREP    = 6'd18;
    localparam [ST_W-1:0] ST_WB_CHECK   = 6'd19;
    localparam [ST_W-1:0] ST_WB_CHECKED = 6'd20;
    localparam [ST_W-1:0] ST_WB_COPIED  = 6'd21;
    localparam [ST_W-1:0] ST_WB_POS     = 6'd22;
    localparam [ST_W-1:0] ST_WB_META    = 6'd23;
    localparam [ST_W-1:0] ST_WB_DONE    = 6'd24;
    localparam [ST_W-1:0] ST_LOAD_SLOT  = 6'd25;
    localparam [ST_W-1:0] ST_LOAD_FILL  = 6'd26;
    localparam [ST_W-1:0] ST_LOAD_READ  = 6'd27;
    localparam [ST_W-1:0] ST_LOAD_DIRTY = 6'd28;
    localparam [ST_W-1:0] ST_LOAD_FT    = 6'd29;
    localparam [ST_W-1:0] ST_LOAD_DIR   = 6'd30;
    localparam [ST_W-1:0] ST_LOAD_END   = 6'd31;
    localparam [ST_W-1:0] ST_G_DIR      = 6'd32;
    localparam [ST_W-1:0] ST_G_FT       = 6'd33;
    localparam [ST_W-1:0] ST_G_VALID    = 6'd34;
    localparam [ST_W-1:0] ST_G_LOCK     = 6'd35;
    localparam [ST_W-1:0] ST_G_POS      = 6'd36;
    localparam [ST_W-1:0] ST_G_META     = 6'd37;
    localparam [ST_W-1:0] ST_G_LOST     = 6'd38;
    localparam [ST_W-1:0] ST_G_LOST2    = 6'd39;
    localparam [ST_W-1:0] ST_G_LOST3    = 6'd40;
    localparam [ST_W-1:0] ST_G_LOST4    = 6'd41;
    localparam [ST_W-1:0] ST_G_END      = 6'd42;
    localparam [ST_W-1:0] ST_G_RSP      = 6'd43;
    localparam [ST_W-1:0] ST_R_RD       = 6'd44;
    localparam [ST_W-1:0] ST_R_DIR      = 6'd45;
    localparam [ST_W-1:0] ST_R_FT       = 6'd46;
    localparam [ST_W-1:0] ST_R_OK       = 6'd47;
    localparam [ST_W-1:0] ST_R_END      = 6'd48;
    localparam [ST_W-1:0] ST_F_ROW      = 6'd49;
    localparam [ST_W-1:0] ST_F_FIND     = 6'd50;
    localparam [ST_W-1:0] ST_F_FT       = 6'd51;
    localparam [ST_W-1:0] ST_F_NEXT     = 6'd52;
    localparam [ST_W-1:0] ST_F_DONE     = 6'd53;

    // Control
    reg [ST_W-1:0]   state_reg;
    reg [ST_W-1:0]   ret_reg;
    reg [1:0]        job_reg;

    // Job values
    reg [SEG_W-1:0]   seg_reg;
    reg [SEG_W-1:0]   fseg_reg;
    reg [FRAME_W-1:0] frame_reg;
    reg [ENTRY_W-1:0] dir_reg;
    reg [ENTRY_W-1:0] clean_reg;
    reg [PPN_W-1:0]   ppn_reg;
    reg [PPN_W-1:0]   new_reg;
    reg [SLOT_W-1:0]  slot_reg;
    reg               lost_reg;
    reg               cached_reg;
    reg               bad_reg;
    reg               done_ok_reg;
    reg               have_slot_reg;
    reg               have_ppn_reg;
    reg               dirty_now_reg;
    reg               dirty_bit_reg;

    // Frame FIFO and flush-all cursor
    reg [FRAME_W-1:0] next_reg;
    reg               wrapped_reg;
    reg [FCNT_W-1:0]  cursor_reg;

    // Requests to neighbours
    reg                        mcm_valid_reg;
    reg [`RNV_FTL_MCM_W-1:0]   mcm_cmd_reg;
    reg [1:0]                  mcm_region_reg;
    reg [OFFSET_W-1:0]         mcm_offset_reg;
    reg [DATA_W-1:0]           mcm_data_reg;
    reg                        mp_valid_reg;
    reg                        pos_valid_reg;
    reg [`RNV_FTL_STREAMS_W-1:0] mfl_streams_reg;
    reg                        flush_mine_reg;
    reg                        mrd_valid_reg;
    reg                        msl_valid_reg;
    reg                        mrel_valid_reg;
    reg                        vpcm_valid_reg;
    reg                        vpcm_inc_reg;
    reg [SB_W-1:0]             vpcm_inc_sb_reg;
    reg                        vpcm_dec_reg;
    reg [SB_W-1:0]             vpcm_dec_sb_reg;
    reg                        gseg_rsp_reg;
    reg                        mrp_rsp_reg;
    reg                        fall_done_reg;
    reg                        evt_valid_reg;
    reg [1:0]                  lock_valid_reg;
    reg [SEG_W-1:0]            lock_seg0_reg;
    reg [SEG_W-1:0]            lock_seg1_reg;
    reg                        lock_sel_reg;
    reg [1:0]                  lock_age_reg;

    // Dirty bits, one per frame, 64 to a row
    reg                 dirty_rd_en;
    reg [ROW_W-1:0]     dirty_rd_row;
    wire [DATA_W-1:0]   dirty_row;
    reg                 dirty_wr_en;
    reg [ROW_W-1:0]     dirty_wr_row;
    reg [DATA_W-1:0]    dirty_wr_data;
    reg [DATA_W-1:0]    dirty_wr_mask;
    wire                own_dirty_go = (state_reg == ST_DIRTY) && !dirty_valid;

    always @(*) begin
        dirty_wr_en   = dirty_valid || own_dirty_go;
        dirty_wr_row  = dirty_valid ? dirty_frame[FRAME_W-1:6] : frame_reg[FRAME_W-1:6];
        dirty_wr_mask = {{(DATA_W - 1) {1'b0}}, 1'b1} << (dirty_valid ? dirty_frame[5:0] : frame_reg[5:0]);
        dirty_wr_data = (dirty_valid || dirty_bit_reg) ? dirty_wr_mask : {DATA_W{1'b0}};
        dirty_rd_en   = (state_reg == ST_DIRTY_RD) || (state_reg == ST_F_ROW);
        dirty_rd_row  = (state_reg == ST_F_ROW) ? cursor_reg[FRAME_W-1:6] : frame_reg[FRAME_W-1:6];
    end

    rnv_ram_1r1w #(
        .DEPTH  (128),
        .WIDTH  (DATA_W),
        .ADDR_W (7)
    ) u_dirty (
        .clk     (clk),
        .rd_en   (dirty_rd_en),
        .rd_addr ({1'b0, dirty_rd_row}),
        .rd_data (dirty_row),
        .wr_en   (dirty_wr_en),
        .wr_addr ({1'b0, dirty_wr_row}),
        .wr_data (dirty_wr_data),
        .wr_mask (dirty_wr_mask)
    );

    // Find the next dirty frame below the fill limit, from the cursor on
    wire [FCNT_W-1:0] limit      = wrapped_reg ? cfg_frames : {1'b0, next_reg};
    wire [ROW_W:0]    limit_row  = limit[FCNT_W-1:6];
    wire [ROW_W:0]    cursor_row = cursor_reg[FCNT_W-1:6];
    wire [DATA_W-1:0] below_limit = (cursor_row < limit_row) ? {DATA_W{1'b1}}
                                  : ((cursor_row == limit_row) ? ~({DATA_W{1'b1}} << limit[5:0])
                                                               : {DATA_W{1'b0}});
    wire [DATA_W-1:0] from_cursor = {DATA_W{1'b1}} << cursor_reg[5:0];
    wire [DATA_W-1:0] scan_bits   = dirty_row & below_limit & from_cursor;
    wire              scan_found;
    wire [5:0]        scan_index;

    rnv_find #(
        .N     (DATA_W),
        .IDX_W (6)
    ) u_scan (
        .bits  (scan_bits),
        .found (scan_found),
        .index (scan_index)
    );

    wire dirty_bit = dirty_row[frame_reg[5:0]];

    // Decode the directory word of the segment just read
    wire [ENTRY_W-1:0] word_half  = seg_reg[0] ? mcm_data_reg[DATA_W-1:ENTRY_W] : mcm_data_reg[ENTRY_W-1:0];
    wire [ENTRY_W-1:0] rsp_half   = seg_reg[0] ? mcm_rsp_data[DATA_W-1:ENTRY_W] : mcm_rsp_data[ENTRY_W-1:0];
    wire [ENTRY_W-1:0] rsp_clean  = mcm_rsp_data[`RNV_FTL_FTAB_CLEAN];
    wire [SEG_W-1:0]   rsp_fseg   = mcm_rsp_data[SEG_W-1:0];
    wire               dir_flash  = (dir_reg[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FLASH);
    wire [ENTRY_W-1:0] ppn_entry  = {{(ENTRY_W - PPN_W) {1'b0}}, ppn_reg};
    wire [ENTRY_W-1:0] new_entry  = {{(ENTRY_W - PPN_W) {1'b0}}, new_reg};
    wire [ENTRY_W-1:0] frame_entry = {`RNV_FTL_DIR_FRAME, {(ENTRY_W - 2 - FRAME_W) {1'b0}}, frame_reg};
    wire               clean_ppn  = (clean_reg[`RNV_FTL_ENTRY_KIND] == `RNV_FTL_ENTRY_PPN);

    // Flushes and the map units they cover
    wire             mfl_busy;
    wire [CNT_W-1:0] pos_held;
    wire             listed;
    wire [CNT_W-1:0] slots_held = pos_held + {{(CNT_W - 1) {1'b0}}, have_slot_reg};
    wire             list_add   = pos_valid_reg || ((state_reg == ST_R_OK) && !vpcm_valid_reg);
    wire             slot_flush = (state_reg == ST_SLOT) && (slots_held >= SLOTS);

    rnv_ftl_mcache_flush u_flush (
        .clk             (clk),
        .rst             (rst),
        .flush_want      (((state_reg == ST_FLUSH) && !flush_mine_reg) || slot_flush),
        .flush_streams   (slot_flush ? `RNV_FTL_FLUSH_MAP : mfl_streams_reg),
        .flush_busy      (mfl_busy),
        .pos_add         (state_reg == ST_WB_POS),
        .pos_held        (pos_held),
        .list_add        (list_add),
        .list_add_seg    (((job_reg == JOB_GSEG) || (job_reg == JOB_MRP)) ? seg_reg : fseg_reg),
        .query_seg       (seg_reg),
        .listed          (listed),
        .mfl_req_valid   (mfl_req_valid),
        .mfl_req_ready   (mfl_req_ready),
        .mfl_req_streams (mfl_req_streams),
        .mfl_done_valid  (mfl_done_valid)
    );

    // Accept one job at a time, re-placement first, then relocation, miss and flush-all
    wire idle   = (state_reg == ST_IDLE) && !rst;
    wire take_r = idle && mrp_req_valid;
    wire take_g = idle && !mrp_req_valid && gseg_req_valid;
    wire take_m = idle && !mrp_req_valid && !gseg_req_valid && miss_valid;
    wire take_f = idle && !mrp_req_valid && !gseg_req_valid && !miss_valid && fall_req_valid;

    assign mrp_req_ready  = take_r;
    assign gseg_req_ready = take_g;
    assign miss_ready     = take_m;
    assign fall_req_ready = take_f;

    // Issue helpers
    task issue_mcm;
        input [`RNV_FTL_MCM_W-1:0] cmd;
        input [1:0]                region;
        input [OFFSET_W-1:0]       offset;
        input [ST_W-1:0]           ret;
        begin
            mcm_valid_reg  <= 1'b1;
            mcm_cmd_reg    <= cmd;
            mcm_region_reg <= region;
            mcm_offset_reg <= offset;
            ret_reg        <= ret;
            state_reg      <= ST_MCM;
        end
    endtask

    task take_lock;
        input            sel;
        input [SEG_W-1:0] seg;
        input [ST_W-1:0] ret;
        begin
            lock_valid_reg[sel] <= 1'b1;
            if (sel) begin
                lock_seg1_reg <= seg;
            end else begin
                lock_seg0_reg <= seg;
            end
            lock_sel_reg <= sel;
            lock_age_reg <= 2'd0;
            ret_reg      <= ret;
            state_reg    <= ST_LOCK;
        end
    endtask

    function [ENTRY_W-1:0] dir_value;
        input [1:0] set;
        begin
            dir_value = (set == SET_CLEAN) ? clean_reg
                      : ((set == SET_NEW) ? new_entry
                      : ((set == SET_FRAME) ? frame_entry : `RNV_FTL_SEG_LOST));
        end
    endfunction

    // Write one directory entry at its own byte offset, in both halves of the word. The
    // map port turns bit 2 of the offset into the 4-byte strobe, so the neighbouring
    // entry is never read or rewritten.
    task write_dir;
        input             fseg;
        input [1:0]       set;
        input [ST_W-1:0]  ret;
        begin
            mcm_data_reg <= {2{dir_value(set)}};
            issue_mcm(`RNV_FTL_MCM_WRITE, REGION_DIR, {4'd0, (fseg ? fseg_reg : seg_reg), 2'd0}, ret);
        end
    endtask

    task start_vpcm;
        input            inc;
        input [SB_W-1:0] inc_sb;
        input            dec;
        input [SB_W-1:0] dec_sb;
        input [ST_W-1:0] ret;
        begin
            vpcm_valid_reg  <= inc || dec;
            vpcm_inc_reg    <= inc;
            vpcm_inc_sb_reg <= inc_sb;
            vpcm_dec_reg    <= dec;
            vpcm_dec_sb_reg <= dec_sb;
            ret_reg         <= ret;
            state_reg       <= ST_VPCM;
        end
    endtask

    wire [OFFSET_W-1:0] ftab_offset  = {{(OFFSET_W - FRAME_W - 3) {1'b0}}, frame_reg, 3'd0};
    wire [OFFSET_W-1:0] frame_offset = {frame_reg, 12'd0};
    wire [SB_W-1:0]     new_sb       = new_reg[`RNV_FTL_PPN_SB_LSB+:SB_W];
    wire [SB_W-1:0]     old_sb       = ppn_reg[`RNV_FTL_PPN_SB_LSB+:SB_W];
    wire [SB_W-1:0]     clean_sb     = clean_reg[`RNV_FTL_PPN_SB_LSB+:SB_W];
    wire                read_bad     = (mrd_rsp_dstat == `RNV_FTL_RST_UNCORR) || (mrd_rsp_dstat == `RNV_FTL_RST_ERASED);
    wire [DATA_W-1:0]   fill_unmapped = {2{`RNV_FTL_UNMAPPED}};
    wire [DATA_W-1:0]   fill_uncorr   = {2{`RNV_FTL_UNCORRECTABLE}};

    // Job sequencer
    always @(posedge clk) begin
        if (rst) begin
            state_reg      <= ST_IDLE;
            mcm_valid_reg  <= 1'b0;
            mp_valid_reg   <= 1'b0;
            pos_valid_reg  <= 1'b0;
            mrd_valid_reg  <= 1'b0;
            msl_valid_reg  <= 1'b0;
            mrel_valid_reg <= 1'b0;
            vpcm_valid_reg <= 1'b0;
            gseg_rsp_reg   <= 1'b0;
            mrp_rsp_reg    <= 1'b0;
            fall_done_reg  <= 1'b0;
            evt_valid_reg  <= 1'b0;
            lock_valid_reg <= 2'b00;
            have_slot_reg  <= 1'b0;
            have_ppn_reg   <= 1'b0;
            flush_mine_reg <= 1'b0;
            next_reg       <= {FRAME_W{1'b0}};
            wrapped_reg    <= 1'b0;
        end else begin
            pos_valid_reg  <= 1'b0;
            mrel_valid_reg <= 1'b0;
            gseg_rsp_reg   <= 1'b0;
            mrp_rsp_reg    <= 1'b0;
            fall_done_reg  <= 1'b0;
            evt_valid_reg  <= 1'b0;
            if (mcm_valid_reg && mcm_req_ready) begin
                mcm_valid_reg <= 1'b0;
            end
            if (mp_valid_reg && mp_req_ready) begin
                mp_valid_reg <= 1'b0;
            end
            if (mrd_valid_reg && mrd_req_ready) begin
                mrd_valid_reg <= 1'b0;
            end
            if (msl_valid_reg && msl_req_ready) begin
                msl_valid_reg <= 1'b0;
            end
            if (vpcm_valid_reg && vpcm_ready) begin
                vpcm_valid_reg <= 1'b0;
            end
            if (!cfg_enable) begin
                next_reg    <= {FRAME_W{1'b0}};
                wrapped_reg <= 1'b0;
            end

            case (state_reg)
                ST_IDLE: begin
                    have_ppn_reg <= 1'b0;
                    if (take_r) begin
                        job_reg <= JOB_MRP;
                        seg_reg <= mrp_req_seg;
                        ppn_reg <= mrp_req_old;
                        new_reg <= mrp_req_new;
                        take_lock(1'b0, mrp_req_seg, ST_R_RD);
                    end else if (take_g) begin
                        job_reg  <= JOB_GSEG;
                        seg_reg  <= gseg_req_seg;
                        ppn_reg  <= gseg_req_ppn;
                        slot_reg <= gseg_req_slot;
                        lost_reg <= gseg_req_lost;
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_DIR, {4'd0, gseg_req_seg[SEG_W-1:1], 3'd0}, ST_G_DIR);
                    end else if (take_m) begin
                        job_reg <= JOB_MISS;
                        seg_reg <= miss_seg;
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_DIR, {4'd0, miss_seg[SEG_W-1:1], 3'd0}, ST_MISS_DIR);
                    end else if (take_f) begin
                        job_reg    <= JOB_FALL;
                        cursor_reg <= {FCNT_W{1'b0}};
                        state_reg  <= ST_F_ROW;
                    end
                end

                // Shared steps
                ST_MCM: begin
                    if (mcm_rsp_valid) begin
                        state_reg <= ret_reg;
                        if (mcm_cmd_reg == `RNV_FTL_MCM_READ) begin
                            mcm_data_reg <= mcm_rsp_data;
                        end
                    end
                end
                ST_LOCK: begin
                    if (lock_age_reg != 2'd2) begin
                        lock_age_reg <= lock_age_reg + 1'b1;
                    end else if (!slock_busy[lock_sel_reg]) begin
                        state_reg <= ret_reg;
                    end
                end
                ST_SLOT: begin
                    if (slots_held < SLOTS) begin
                        msl_valid_reg <= 1'b1;
                        state_reg     <= ST_SLOT_WAIT;
                    end
                end
                ST_SLOT_WAIT: begin
                    if (msl_rsp_valid) begin
                        slot_reg      <= msl_rsp_slot;
                        have_slot_reg <= 1'b1;
                        state_reg     <= ret_reg;
                    end
                end
                ST_FLUSH: begin
                    if (!mfl_busy) begin
                        if (flush_mine_reg) begin
                            flush_mine_reg <= 1'b0;
                            state_reg      <= ret_reg;
                        end else begin
                            flush_mine_reg <= 1'b1;
                        end
                    end
                end
                ST_PPN: begin
                    mp_valid_reg <= 1'b1;
                    state_reg    <= ST_PPN_WAIT;
                end
                ST_PPN_WAIT: begin
                    if (mp_rsp_valid) begin
                        new_reg      <= mp_rsp_ppn;
                        have_ppn_reg <= 1'b1;
                        state_reg    <= ret_reg;
                    end
                end
                ST_MRD: begin
                    if (mrd_rsp_valid) begin
                        bad_reg   <= read_bad;
                        state_reg <= ret_reg;
                    end
                end
                ST_VPCM: begin
                    if (!vpcm_valid_reg) begin
                        state_reg <= ret_reg;
                    end
                end
                ST_DIRTY: begin
                    if (own_dirty_go) begin
                        state_reg <= ret_reg;
                    end
                end
                ST_DIRTY_RD: begin
                    state_reg <= ST_DIRTY_GOT;
                end
                ST_DIRTY_GOT: begin
                    dirty_now_reg <= dirty_bit;
                    state_reg     <= ret_reg;
                end

                // Drop a miss on a cached segment, else take the FIFO-next frame
                ST_MISS_DIR: begin
                    dir_reg <= word_half;
                    if (word_half[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FRAME) begin
                        take_lock(1'b0, seg_reg, ST_DROP_END);
                    end else if ((word_half[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FLASH) && listed) begin
                        mfl_streams_reg <= `RNV_FTL_FLUSH_MAP;
                        ret_reg         <= ST_VICTIM;
                        state_reg       <= ST_FLUSH;
                    end else begin
                        state_reg <= ST_VICTIM;
                    end
                end
                ST_DROP_END: begin
                    lock_valid_reg[0] <= 1'b0;
                    state_reg         <= ST_IDLE;
                end
                ST_VICTIM: begin
                    frame_reg <= next_reg;
                    if (wrapped_reg) begin
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_FTAB,
                                  {{(OFFSET_W - FRAME_W - 3) {1'b0}}, next_reg, 3'd0}, ST_VIC_FT);
                    end else begin
                        state_reg <= ST_LOAD_SLOT;
                    end
                end
                ST_VIC_FT: begin
                    fseg_reg  <= rsp_fseg;
                    clean_reg <= rsp_clean;
                    ret_reg   <= ST_WB_PREP;
                    state_reg <= ST_DIRTY_RD;
                end

                // Write back with the slot and PPN taken first, then the lock
                ST_WB_PREP: begin
                    if (dirty_now_reg && !have_ppn_reg) begin
                        ret_reg   <= ST_WB_PREP;
                        state_reg <= have_slot_reg ? ST_PPN : ST_SLOT;
                    end else begin
                        take_lock(1'b1, fseg_reg, ST_WB_CHECK);
                    end
                end
                ST_WB_CHECK: begin
                    ret_reg   <= ST_WB_CHECKED;
                    state_reg <= ST_DIRTY_RD;
                end
                ST_WB_CHECKED: begin
                    if (dirty_now_reg && !have_ppn_reg) begin
                        lock_valid_reg[1] <= 1'b0;
                        state_reg         <= ST_WB_PREP;
                    end else if (dirty_now_reg) begin
                        issue_mcm(`RNV_FTL_MCM_TO_SLOT, REGION_FRAME, frame_offset, ST_WB_COPIED);
                    end else if (job_reg == JOB_FALL) begin
                        lock_valid_reg[1] <= 1'b0;
                        state_reg         <= ST_F_NEXT;
                    end else begin
                        write_dir(1'b1, SET_CLEAN, ST_WB_DONE);
                    end
                end
                ST_WB_COPIED: begin
                    dirty_bit_reg <= 1'b0;
                    ret_reg       <= ST_WB_POS;
                    state_reg     <= ST_DIRTY;
                end
                ST_WB_POS: begin
                    pos_valid_reg <= 1'b1;
                    have_slot_reg <= 1'b0;
                    have_ppn_reg  <= 1'b0;
                    start_vpcm(1'b1, new_sb, clean_ppn, clean_sb, ST_WB_META);
                end
                ST_WB_META: begin
                    if (job_reg == JOB_FALL) begin
                        mcm_data_reg <= {new_entry, {(ENTRY_W - SEG_W) {1'b0}}, fseg_reg};
                        issue_mcm(`RNV_FTL_MCM_WRITE, REGION_FTAB, ftab_offset, ST_WB_DONE);
                    end else begin
                        write_dir(1'b1, SET_NEW, ST_WB_DONE);
                    end
                end
                ST_WB_DONE: begin
                    lock_valid_reg[1] <= 1'b0;
                    state_reg         <= (job_reg == JOB_FALL) ? ST_F_NEXT : ST_LOAD_SLOT;
                end

                // Load with the slot taken first, then the lock
                ST_LOAD_SLOT: begin
                    if (dir_flash && !have_slot_reg) begin
                        ret_reg   <= ST_LOAD_SLOT;
                        state_reg <= ST_SLOT;
                    end else begin
                        take_lock(1'b0, seg_reg, ST_LOAD_FILL);
                    end
                end
                ST_LOAD_FILL: begin
                    if (dir_flash) begin
                        mrd_valid_reg <= 1'b1;
                        ret_reg       <= ST_LOAD_READ;
                        state_reg     <= ST_MRD;
                    end else if (dir_reg == `RNV_FTL_NEVER_WRITTEN) begin
                        bad_reg      <= 1'b0;
                        mcm_data_reg <= fill_unmapped;
                        issue_mcm(`RNV_FTL_MCM_FILL, REGION_FRAME, frame_offset, ST_LOAD_DIRTY);
                    end else begin
                        bad_reg      <= 1'b1;
                        mcm_data_reg <= fill_uncorr;
                        issue_mcm(`RNV_FTL_MCM_FILL, REGION_FRAME, frame_offset, ST_LOAD_DIRTY);
                    end
                end
                ST_LOAD_READ: begin
                    if (bad_reg) begin
                        mcm_data_reg <= fill_uncorr;
                        issue_mcm(`RNV_FTL_MCM_FILL, REGION_FRAME, frame_offset, ST_LOAD_DIRTY);
                    end else begin
                        issue_mcm(`RNV_FTL_MCM_TO_FRAME, REGION_FRAME, frame_offset, ST_LOAD_DIRTY);
                    end
                end
                ST_LOAD_DIRTY: begin
                    dirty_bit_reg <= bad_reg;
                    ret_reg       <= ST_LOAD_FT;
                    state_reg     <= ST_DIRTY;
                end
                ST_LOAD_FT: begin
                    mrel_valid_reg <= have_slot_reg;
                    have_slot_reg  <= 1'b0;
                    evt_valid_reg  <= bad_reg;
                    mcm_data_reg   <= {dir_reg, {(ENTRY_W - SEG_W) {1'b0}}, seg_reg};
                    issue_mcm(`RNV_FTL_MCM_WRITE, REGION_FTAB, ftab_offset, ST_LOAD_DIR);
                end
                ST_LOAD_DIR: begin
                    write_dir(1'b0, SET_FRAME, ST_LOAD_END);
                end
                ST_LOAD_END: begin
                    lock_valid_reg[0] <= 1'b0;
                    if ({1'b0, next_reg} == cfg_frames - 1'b1) begin
                        next_reg    <= {FRAME_W{1'b0}};
                        wrapped_reg <= 1'b1;
                    end else begin
                        next_reg <= next_reg + 1'b1;
                    end
                    state_reg <= ST_IDLE;
                end

                // Relocation of a map unit read from a victim
                ST_G_DIR: begin
                    done_ok_reg <= 1'b0;
                    if (rsp_half == ppn_entry) begin
                        cached_reg <= 1'b0;
                        state_reg  <= ST_G_VALID;
                    end else if (rsp_half[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FRAME) begin
                        frame_reg <= rsp_half[FRAME_W-1:0];
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_FTAB,
                                  {{(OFFSET_W - FRAME_W - 3) {1'b0}}, rsp_half[FRAME_W-1:0], 3'd0}, ST_G_FT);
                    end else begin
                        state_reg <= ST_G_RSP;
                    end
                end
                ST_G_FT: begin
                    if (rsp_clean == ppn_entry) begin
                        cached_reg <= 1'b1;
                        state_reg  <= ST_G_VALID;
                    end else begin
                        state_reg <= ST_G_RSP;
                    end
                end
                ST_G_VALID: begin
                    if (lost_reg) begin
                        take_lock(1'b0, seg_reg, ST_G_LOST);
                    end else begin
                        ret_reg   <= ST_G_LOCK;
                        state_reg <= ST_PPN;
                    end
                end
                ST_G_LOCK: begin
                    take_lock(1'b0, seg_reg, ST_G_POS);
                end
                ST_G_POS: begin
                    pos_valid_reg <= 1'b1;
                    done_ok_reg   <= 1'b1;
                    start_vpcm(1'b1, new_sb, 1'b1, old_sb, ST_G_META);
                end
                ST_G_META: begin
                    if (cached_reg) begin
                        mcm_data_reg <= {new_entry, {(ENTRY_W - SEG_W) {1'b0}}, seg_reg};
                        issue_mcm(`RNV_FTL_MCM_WRITE, REGION_FTAB, ftab_offset, ST_G_END);
                    end else begin
                        write_dir(1'b0, SET_NEW, ST_G_END);
                    end
                end
                ST_G_LOST: begin
                    start_vpcm(1'b0, new_sb, 1'b1, old_sb, ST_G_LOST2);
                end
                ST_G_LOST2: begin
                    if (cached_reg) begin
                        dirty_bit_reg <= 1'b1;
                        ret_reg       <= ST_G_LOST3;
                        state_reg     <= ST_DIRTY;
                    end else begin
                        write_dir(1'b0, SET_LOST, ST_G_LOST4);
                    end
                end
                ST_G_LOST3: begin
                    mcm_data_reg <= {`RNV_FTL_SEG_LOST, {(ENTRY_W - SEG_W) {1'b0}}, seg_reg};
                    issue_mcm(`RNV_FTL_MCM_WRITE, REGION_FTAB, ftab_offset, ST_G_LOST4);
                end
                ST_G_LOST4: begin
                    evt_valid_reg <= 1'b1;
                    state_reg     <= ST_G_END;
                end
                ST_G_END: begin
                    lock_valid_reg[0] <= 1'b0;
                    state_reg         <= ST_G_RSP;
                end
                ST_G_RSP: begin
                    gseg_rsp_reg <= 1'b1;
                    state_reg    <= ST_IDLE;
                end

                // Re-placement after a failed map-stream program, under the lock
                ST_R_RD: begin
                    issue_mcm(`RNV_FTL_MCM_READ, REGION_DIR, {4'd0, seg_reg[SEG_W-1:1], 3'd0}, ST_R_DIR);
                end
                ST_R_DIR: begin
                    done_ok_reg <= 1'b0;
                    if (rsp_half == ppn_entry) begin
                        write_dir(1'b0, SET_NEW, ST_R_OK);
                    end else if (rsp_half[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FRAME) begin
                        frame_reg <= rsp_half[FRAME_W-1:0];
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_FTAB,
                                  {{(OFFSET_W - FRAME_W - 3) {1'b0}}, rsp_half[FRAME_W-1:0], 3'd0}, ST_R_FT);
                    end else begin
                        state_reg <= ST_R_END;
                    end
                end
                ST_R_FT: begin
                    if (rsp_clean == ppn_entry) begin
                        mcm_data_reg <= {new_entry, {(ENTRY_W - SEG_W) {1'b0}}, seg_reg};
                        issue_mcm(`RNV_FTL_MCM_WRITE, REGION_FTAB, ftab_offset, ST_R_OK);
                    end else begin
                        state_reg <= ST_R_END;
                    end
                end
                ST_R_OK: begin
                    done_ok_reg <= 1'b1;
                    start_vpcm(1'b1, new_sb, 1'b1, old_sb, ST_R_END);
                end
                ST_R_END: begin
                    lock_valid_reg[0] <= 1'b0;
                    mrp_rsp_reg       <= 1'b1;
                    state_reg         <= ST_IDLE;
                end

                // Write back dirty frames in frame order, then flush every stream
                ST_F_ROW: begin
                    if (cursor_reg >= limit) begin
                        mfl_streams_reg <= `RNV_FTL_FLUSH_HOST | `RNV_FTL_FLUSH_GC | `RNV_FTL_FLUSH_MAP;
                        ret_reg         <= ST_F_DONE;
                        state_reg       <= ST_FLUSH;
                    end else begin
                        state_reg <= ST_F_FIND;
                    end
                end
                ST_F_FIND: begin
                    if (scan_found) begin
                        frame_reg <= {cursor_reg[FRAME_W-1:6], scan_index};
                        issue_mcm(`RNV_FTL_MCM_READ, REGION_FTAB,
                                  {{(OFFSET_W - FRAME_W - 3) {1'b0}}, cursor_reg[FRAME_W-1:6], scan_index, 3'd0},
                                  ST_F_FT);
                    end else begin
                        cursor_reg <= {cursor_row + 1'b1, 6'd0};
                        state_reg  <= ST_F_ROW;
                    end
                end
                ST_F_FT: begin
                    fseg_reg      <= rsp_fseg;
                    clean_reg     <= rsp_clean;
                    dirty_now_reg <= 1'b1;
                    state_reg     <= ST_WB_PREP;
                end
                ST_F_NEXT: begin
                    cursor_reg <= {1'b0, frame_reg} + 1'b1;
                    state_reg  <= ST_F_ROW;
                end
                ST_F_DONE: begin
                    fall_done_reg <= 1'b1;
                    state_reg     <= ST_IDLE;
                end

                default: begin
                    state_reg <= ST_IDLE;
                end
            endcase
        end
    end

    // Outputs
    assign mcm_req_valid = mcm_valid_reg;
    assign mcm_req_cmd   = mcm_cmd_reg;
    assign mcm_req_addr  = {mcm_region_reg, {(`RNV_FTL_MAP_ADDR_W - 2 - OFFSET_W) {1'b0}}, mcm_offset_reg};
    assign mcm_req_data  = mcm_data_reg;
    assign mcm_req_slot  = slot_reg;

    assign mp_req_valid  = mp_valid_reg;
    assign mp_req_slot   = slot_reg;
    assign mp_req_name   = {{(ENTRY_W - SEG_W) {1'b0}}, (job_reg == JOB_GSEG) ? seg_reg : fseg_reg};
    assign mp_pos_valid  = pos_valid_reg;
    assign mp_pos_slot   = slot_reg;
    assign mp_pos_pad    = 1'b0;
    assign mp_pos_seq    = map_seq;
    assign seq_take      = pos_valid_reg;


    assign mrd_req_valid = mrd_valid_reg;
    assign mrd_req_ppn   = dir_reg[PPN_W-1:0];
    assign mrd_req_slot  = slot_reg;

    assign msl_req_valid = msl_valid_reg;
    assign mrel_valid    = mrel_valid_reg;
    assign mrel_slot     = slot_reg;

    assign vpcm_valid  = vpcm_valid_reg;
    assign vpcm_inc    = vpcm_inc_reg;
    assign vpcm_inc_sb = vpcm_inc_sb_reg;
    assign vpcm_dec    = vpcm_dec_reg;
    assign vpcm_dec_sb = vpcm_dec_sb_reg;

    assign slock_valid = lock_valid_reg;
    assign slock_seg   = {lock_seg1_reg, lock_seg0_reg};

    assign gseg_rsp_valid = gseg_rsp_reg;
    assign gseg_rsp_slot  = slot_reg;
    assign gseg_rsp_taken = done_ok_reg;
    assign mrp_rsp_valid  = mrp_rsp_reg;
    assign mrp_rsp_ok     = done_ok_reg;
    assign fall_done_valid = fall_done_reg;

    assign mcache_evt_valid = evt_valid_reg;
    assign mcache_evt_type  = `RNV_FTL_EVT_SEG_UNCORR;
    assign mcache_evt_value = {{(`RNV_FTL_EVT_VALUE_W - SEG_W) {1'b0}}, seg_reg};

    assign mcache_idle = (state_reg == ST_IDLE) && !mfl_busy && !vpcm_valid_reg;

endmodule
