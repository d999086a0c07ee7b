// Map engine
`include "rnv_ftl_defs.vh"

module rnv_ftl_map (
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
    input  wire                                cfg_seq_load,
    input  wire [       `RNV_FTL_SEQ_W-1:0]    cfg_seq_value,
    output wire                                map_idle,
    output wire [       `RNV_FTL_SEQ_W-1:0]    map_seq,
    output wire                                map_fatal,
    output wire                                map_evt_valid,
    output wire [       `RNV_FTL_EVT_W-1:0]    map_evt_type,
    output wire [ `RNV_FTL_EVT_VALUE_W-1:0]    map_evt_value,
    input  wire                                hm_req_valid,
    output wire                                hm_req_ready,
    input  wire [       `RNV_FTL_MOP_W-1:0]    hm_req_op,
    input  wire [       `RNV_FTL_LPN_W-1:0]    hm_req_lpn,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    hm_req_new,
    input  wire [    `RNV_FTL_MOP_ID_W-1:0]    hm_req_id,
    output wire                                hm_rsp_valid,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]    hm_rsp_id,
    output wire [     `RNV_FTL_ENTRY_W-1:0]    hm_rsp_old,
    output wire [       `RNV_FTL_SEQ_W-1:0]    hm_rsp_seq,
    input  wire                                gm_req_valid,
    output wire                                gm_req_ready,
    input  wire [       `RNV_FTL_MOP_W-1:0]    gm_req_op,
    input  wire [       `RNV_FTL_LPN_W-1:0]    gm_req_lpn,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    gm_req_new,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    gm_req_cmp,
    input  wire [    `RNV_FTL_MOP_ID_W-1:0]    gm_req_id,
    output wire                                gm_rsp_valid,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]    gm_rsp_id,
    output wire [     `RNV_FTL_ENTRY_W-1:0]    gm_rsp_old,
    output wire                                gm_rsp_ok,
    output wire [       `RNV_FTL_SEQ_W-1:0]    gm_rsp_seq,
    input  wire                                am_req_valid,
    output wire                                am_req_ready,
    input  wire [       `RNV_FTL_MOP_W-1:0]    am_req_op,
    input  wire [       `RNV_FTL_LPN_W-1:0]    am_req_lpn,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    am_req_new,
    input  wire [     `RNV_FTL_ENTRY_W-1:0]    am_req_cmp,
    input  wire [    `RNV_FTL_MOP_ID_W-1:0]    am_req_id,
    output wire                                am_rsp_valid,
    output wire [    `RNV_FTL_MOP_ID_W-1:0]    am_rsp_id,
    output wire [     `RNV_FTL_ENTRY_W-1:0]    am_rsp_old,
    output wire                                am_rsp_ok,
    output wire [       `RNV_FTL_SEQ_W-1:0]    am_rsp_seq,
    output wire                                vpc_valid,
    input  wire                                vpc_ready,
    output wire                                vpc_inc,
    output wire [        `RNV_FTL_SB_W-1:0]    vpc_inc_sb,
    output wire                                vpc_dec,
    output wire [        `RNV_FTL_SB_W-1:0]    vpc_dec_sb,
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
    output wire                                miss_valid,
    input  wire                                miss_ready,
    output wire [       `RNV_FTL_SEG_W-1:0]    miss_seg,
    input  wire [                      1:0]    slock_valid,
    input  wire [   2*`RNV_FTL_SEG_W-1:0]      slock_seg,
    output wire [                      1:0]    slock_busy,
    output wire                                dirty_valid,
    output wire [     `RNV_FTL_FRAME_W-1:0]    dirty_frame,
    input  wire                                seq_take,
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
    output wire [  `RNV_FTL_MAP_DATA_W-1:0]    mcm_rsp_data,
    input  wire                                vpcm_valid,
    output wire                                vpcm_ready,
    input  wire                                vpcm_inc,
    input  wire [        `RNV_FTL_SB_W-1:0]    vpcm_inc_sb,
    input  wire                                vpcm_dec,
    input  wire [        `RNV_FTL_SB_W-1:0]    vpcm_dec_sb
);

    localparam NUM_OPS   = `RNV_FTL_MAP_OPS;
    localparam OP_W      = 4;
    localparam CNT_W     = OP_W + 1;
    localparam ST_W      = 4;
    localparam ENTRY_W   = `RNV_FTL_ENTRY_W;
    localparam DATA_W    = `RNV_FTL_MAP_DATA_W;
    localparam SEG_W     = `RNV_FTL_SEG_W;
    localparam FRAME_W   = `RNV_FTL_FRAME_W;
    localparam MOP_W     = `RNV_FTL_MOP_W;
    localparam ID_W      = `RNV_FTL_MOP_ID_W;
    localparam SEQ_W     = `RNV_FTL_SEQ_W;
    localparam SB_W      = `RNV_FTL_SB_W;
    localparam RAM_DEPTH = 128;
    localparam RAM_ADDR_W = 7;

    // RAM A holds new and expected entries, RAM B the other payload fields
    localparam B_OLD_LSB   = 0;
    localparam B_ID_LSB    = 32;
    localparam B_FRAME_LSB = 40;

    localparam [CNT_W-1:0] KEPT     = `RNV_FTL_MAP_OPS_KEPT;
    localparam [CNT_W-1:0] HM_OPS   = NUM_OPS - 2 * `RNV_FTL_MAP_OPS_KEPT;

    // Operation states
    localparam [ST_W-1:0] ST_FREE       = 4'd0;
    localparam [ST_W-1:0] ST_LOCK       = 4'd1;
    localparam [ST_W-1:0] ST_DIR        = 4'd2;
    localparam [ST_W-1:0] ST_DIR_WAIT   = 4'd3;
    localparam [ST_W-1:0] ST_PARK       = 4'd4;
    localparam [ST_W-1:0] ST_ENTRY      = 4'd5;
    localparam [ST_W-1:0] ST_ENTRY_WAIT = 4'd6;
    localparam [ST_W-1:0] ST_WRITE      = 4'd7;
    localparam [ST_W-1:0] ST_WRITE_WAIT = 4'd8;
    localparam [ST_W-1:0] ST_FINISH     = 4'd9;
    localparam [ST_W-1:0] ST_HELD       = 4'd10;
    localparam [ST_W-1:0] ST_STAGE      = 4'd11;

    // Requesting ports
    localparam [1:0] PORT_HM = 2'd0;
    localparam [1:0] PORT_GM = 2'd1;
    localparam [1:0] PORT_AM = 2'd2;

    // Users of the payload read stage
    localparam [1:0] USE_ENTRY  = 2'd0;
    localparam [1:0] USE_WRITE  = 2'd1;
    localparam [1:0] USE_FINISH = 2'd2;

    integer i;

    // Operation table
    reg [ST_W-1:0]          state_reg [0:NUM_OPS-1];
    reg [MOP_W-1:0]         kind_reg  [0:NUM_OPS-1];
    reg [1:0]               port_reg  [0:NUM_OPS-1];
    reg [`RNV_FTL_LPN_W-1:0] lpn_reg  [0:NUM_OPS-1];
    reg [NUM_OPS-1:0]       ok_reg;
    reg [NUM_OPS-1:0]       missed_reg;
    reg [NUM_OPS-1:0]       seen_reg;
    reg [CNT_W-1:0]         used_hm_reg;
    reg [CNT_W-1:0]         used_gm_reg;
    reg [CNT_W-1:0]         used_am_reg;
    reg                     open_hm_reg;
    reg                     open_gm_reg;
    reg                     open_am_reg;
    reg [OP_W-1:0]          lock_last_reg;

    // Label write stage
    reg                     label_valid_reg;
    reg [OP_W-1:0]          label_op_reg;
    reg [ID_W-1:0]          label_id_reg;

    // Payload read stage
    reg                     stage_valid_reg;
    reg [1:0]               stage_use_reg;
    reg [OP_W-1:0]          stage_op_reg;
    reg                     stage_vpc_sent_reg;

    // Outputs to neighbours
    reg [SEQ_W-1:0]         seq_reg;
    reg                     rsp_hm_reg;
    reg                     rsp_gm_reg;
    reg                     rsp_am_reg;
    reg                     rsp_ok_reg;
    reg [SEQ_W-1:0]         rsp_seq_reg;
    reg                     vpc_valid_reg;
    reg                     vpc_inc_reg;
    reg [SB_W-1:0]          vpc_inc_sb_reg;
    reg                     vpc_dec_reg;
    reg [SB_W-1:0]          vpc_dec_sb_reg;
    reg                     miss_valid_reg;
    reg [SEG_W-1:0]         miss_seg_reg;
    reg [1:0]               busy_reg;
    reg                     dirty_valid_reg;
    reg [FRAME_W-1:0]       dirty_frame_reg;

    // Per-operation views
    reg [NUM_OPS-1:0] free_vec;
    reg [NUM_OPS-1:0] lock_vec;
    reg [NUM_OPS-1:0] dir_vec;
    reg [NUM_OPS-1:0] park_vec;
    reg [NUM_OPS-1:0] entry_vec;
    reg [NUM_OPS-1:0] write_vec;
    reg [NUM_OPS-1:0] finish_vec;
    reg [NUM_OPS-1:0] held_vec;
    reg [NUM_OPS-1:0] holder_vec;
    reg [NUM_OPS-1:0] locking_vec;
    reg [NUM_OPS-1:0] flight_vec;
    reg [NUM_OPS-1:0] match0_vec;
    reg [NUM_OPS-1:0] match1_vec;
    reg [NUM_OPS-1:0] same_lpn_vec;
    reg [NUM_OPS-1:0] held_match_vec;
    reg [NUM_OPS-1:0] label_mask;

    // Memory port
    wire            fatal;
    wire            fatal_evt;
    wire            fatal_write;
    wire            port_idle;
    wire            dir_take;
    wire            entry_take;
    wire            write_take;
    wire            op_r_valid;
    wire [OP_W-1:0] op_r_op;
    wire            op_b_valid;
    wire [OP_W-1:0] op_b_op;

    wire [SEG_W-1:0] lock_seg0 = slock_seg[SEG_W-1:0];
    wire [SEG_W-1:0] lock_seg1 = slock_seg[2*SEG_W-1:SEG_W];

    function is_locking;
        input [MOP_W-1:0] kind;
        begin
            is_locking = (kind == `RNV_FTL_MOP_LOOKUP_LOCK) || (kind == `RNV_FTL_MOP_EXCHANGE)
                         || (kind == `RNV_FTL_MOP_XCHG_HELD) || (kind == `RNV_FTL_MOP_CAS);
        end
    endfunction

    function is_ppn;
        input [1:0] kind;
        begin
            is_ppn = (kind == `RNV_FTL_ENTRY_PPN);
        end
    endfunction

    // Classify every operation
    always @(*) begin
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            free_vec[i]   = (state_reg[i] == ST_FREE);
            lock_vec[i]   = (state_reg[i] == ST_LOCK);
            park_vec[i]   = (state_reg[i] == ST_PARK);
            entry_vec[i]  = (state_reg[i] == ST_ENTRY);
            write_vec[i]  = (state_reg[i] == ST_WRITE);
            finish_vec[i] = (state_reg[i] == ST_FINISH);
            held_vec[i]   = (state_reg[i] == ST_HELD);
            flight_vec[i] = (state_reg[i] == ST_DIR_WAIT) || (state_reg[i] == ST_ENTRY)
                            || (state_reg[i] == ST_ENTRY_WAIT) || (state_reg[i] == ST_WRITE)
                            || (state_reg[i] == ST_WRITE_WAIT) || (state_reg[i] == ST_FINISH)
                            || (state_reg[i] == ST_HELD) || (state_reg[i] == ST_STAGE);
            locking_vec[i] = is_locking(kind_reg[i]);
            holder_vec[i] = locking_vec[i] && (flight_vec[i] || (state_reg[i] == ST_DIR));
            match0_vec[i] = slock_valid[0] && (lpn_reg[i][`RNV_FTL_LPN_SEG] == lock_seg0);
            match1_vec[i] = slock_valid[1] && (lpn_reg[i][`RNV_FTL_LPN_SEG] == lock_seg1);
            dir_vec[i]    = (state_reg[i] == ST_DIR) && !match0_vec[i] && !match1_vec[i];
            held_match_vec[i] = held_vec[i] && (port_reg[i] == PORT_HM) && (lpn_reg[i] == hm_req_lpn);
            label_mask[i] = label_valid_reg && (label_op_reg == i[OP_W-1:0]);
        end
    end

    // ------------------------------------------------------------------
    // Intake
    // ------------------------------------------------------------------

    wire hm_held_op = (hm_req_op == `RNV_FTL_MOP_XCHG_HELD) || (hm_req_op == `RNV_FTL_MOP_UNLOCK);
    wire am_want    = am_req_valid && open_am_reg;
    wire gm_want    = gm_req_valid && open_gm_reg;
    wire intake_ok  = !label_valid_reg;

    // Reset gates only the ready outputs, which keeps it out of the intake logic
    wire am_open  = intake_ok && open_am_reg;
    wire gm_open  = intake_ok && open_gm_reg && !am_want;
    wire hm_open  = intake_ok && !am_want && !gm_want && (hm_held_op || open_hm_reg);

    assign am_req_ready = am_open && !rst;
    assign gm_req_ready = gm_open && !rst;
    assign hm_req_ready = hm_open && !rst;

    wire am_take = am_req_valid && am_open;
    wire gm_take = gm_req_valid && gm_open;
    wire hm_take = hm_req_valid && hm_open;

    wire            free_found;
    wire [OP_W-1:0] free_op;
    reg  [OP_W-1:0] held_op;

    // At most one held lock matches, so its index is a plain OR of the matches. A
    // held-lock operation that names no held lock is dropped, and the checker flags it.
    always @(*) begin
        held_op = {OP_W{1'b0}};
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            if (held_match_vec[i]) begin
                held_op = held_op | i[OP_W-1:0];
            end
        end
    end

    // The held match reaches only per-entry enables and the RAM write, which keeps the
    // path from hm_req_lpn short.
    wire held_found = |held_match_vec;
    wire held_take  = hm_take && hm_held_op;
    wire new_take   = (am_take || gm_take || (hm_take && !hm_held_op)) && free_found;
    wire reuse      = held_take && held_found;
    wire take       = new_take || reuse;
    wire any_take   = am_take || gm_take || hm_take;
    wire take_locking;

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_free_find (
        .bits  (free_vec),
        .found (free_found),
        .index (free_op)
    );

    wire [OP_W-1:0]           take_op   = held_take ? held_op : free_op;
    wire [1:0]                take_port = am_take ? PORT_AM : (gm_take ? PORT_GM : PORT_HM);
    wire [MOP_W-1:0]          take_kind = am_take ? am_req_op : (gm_take ? gm_req_op : hm_req_op);
    wire [`RNV_FTL_LPN_W-1:0] take_lpn  = am_take ? am_req_lpn : (gm_take ? gm_req_lpn : hm_req_lpn);
    wire [ENTRY_W-1:0]        take_new  = am_take ? am_req_new : (gm_take ? gm_req_new : hm_req_new);
    wire [ENTRY_W-1:0]        take_cmp  = am_take ? am_req_cmp : (gm_take ? gm_req_cmp : {ENTRY_W{1'b0}});
    wire [ID_W-1:0]           take_id   = am_take ? am_req_id : (gm_take ? gm_req_id : hm_req_id);

    assign take_locking = is_locking(take_kind);

    // ------------------------------------------------------------------
    // LPN locks, one attempt a cycle in round-robin order
    // ------------------------------------------------------------------

    wire            lock_found;
    wire [OP_W-1:0] lock_op;

    rnv_rr_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_lock_find (
        .bits  (lock_vec),
        .last  (lock_last_reg),
        .found (lock_found),
        .index (lock_op)
    );

    wire [`RNV_FTL_LPN_W-1:0] lock_lpn = lpn_reg[lock_op];

    always @(*) begin
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            same_lpn_vec[i] = holder_vec[i] && (lpn_reg[i] == lock_lpn);
        end
    end

    wire lock_grant = lock_found && !(|same_lpn_vec);

    // ------------------------------------------------------------------
    // Payload RAMs
    // ------------------------------------------------------------------

    wire                  ram_rd_en;
    wire [OP_W-1:0]       ram_rd_op;
    wire [DATA_W-1:0]     ram_a_data;
    /* verilator lint_off UNUSEDSIGNAL */
    // Payload bits above the frame field are never written.
    wire [DATA_W-1:0]     ram_b_data;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                   ram_b_wr_en;
    reg [DATA_W-1:0]      ram_b_wr_data;
    reg [DATA_W-1:0]      ram_b_wr_mask;
    reg [OP_W-1:0]        ram_b_wr_op;

    // Write whole words. A held take rewrites the compare half with the zero that every hm
    // operation was taken with, so the request valids never reach the 64 mask pins.
    rnv_ram_1r1w #(
        .DEPTH  (RAM_DEPTH),
        .WIDTH  (DATA_W),
        .ADDR_W (RAM_ADDR_W)
    ) u_ram_a (
        .clk     (clk),
        .rd_en   (ram_rd_en),
        .rd_addr ({3'd0, ram_rd_op}),
        .rd_data (ram_a_data),
        .wr_en   (take),
        .wr_addr ({3'd0, take_op}),
        .wr_data ({take_cmp, take_new}),
        .wr_mask ({DATA_W{1'b1}})
    );

    rnv_ram_1r1w #(
        .DEPTH  (RAM_DEPTH),
        .WIDTH  (DATA_W),
        .ADDR_W (RAM_ADDR_W)
    ) u_ram_b (
        .clk     (clk),
        .rd_en   (ram_rd_en),
        .rd_addr ({3'd0, ram_rd_op}),
        .rd_data (ram_b_data),
        .wr_en   (ram_b_wr_en),
        .wr_addr ({3'd0, ram_b_wr_op}),
        .wr_data (ram_b_wr_data),
        .wr_mask (ram_b_wr_mask)
    );

    // Pick the directory or entry half of a read word
    wire [ENTRY_W-1:0] r_lo       = m_map_rdata[ENTRY_W-1:0];
    wire [ENTRY_W-1:0] r_hi       = m_map_rdata[DATA_W-1:ENTRY_W];
    wire [OP_W-1:0]    r_op       = op_r_op;
    wire               r_error    = (m_map_rresp != `RNV_FTL_RESP_OKAY);
    wire               r_seg_odd  = lpn_reg[r_op][10];
    wire               r_entry_odd = lpn_reg[r_op][0];
    wire               r_to_op    = op_r_valid;
    // Decode a directory return from its tag alone and use it only under r_to_op. The late
    // read valid then meets the mask pins of RAM B through a single gate.
    wire               r_dir      = (state_reg[r_op] == ST_DIR_WAIT);
    /* verilator lint_off UNUSEDSIGNAL */
    // A directory word is only tested for a frame entry.
    wire [ENTRY_W-1:0] r_dir_word = r_seg_odd ? r_hi : r_lo;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ENTRY_W-1:0] r_ent_word = r_entry_odd ? r_hi : r_lo;
    wire               r_cached   = (r_dir_word[`RNV_FTL_DIR_KIND] == `RNV_FTL_DIR_FRAME);

    // Write returned fields, or else a label
    always @(*) begin
        // The fields do not overlap, so only the mask follows the read response
        ram_b_wr_en   = 1'b0;
        ram_b_wr_op   = label_op_reg;
        ram_b_wr_data = {DATA_W{1'b0}};
        ram_b_wr_mask = {DATA_W{1'b0}};
        ram_b_wr_data[B_FRAME_LSB+:FRAME_W] = r_dir_word[FRAME_W-1:0];
        ram_b_wr_data[B_OLD_LSB+:ENTRY_W]   = r_ent_word;
        ram_b_wr_data[B_ID_LSB+:ID_W]       = label_id_reg;
        if (r_to_op) begin
            ram_b_wr_en = 1'b1;
            ram_b_wr_op = r_op;
            if (r_dir) begin
                ram_b_wr_mask[B_FRAME_LSB+:FRAME_W] = {FRAME_W{1'b1}};
            end else begin
                ram_b_wr_mask[B_OLD_LSB+:ENTRY_W] = {ENTRY_W{1'b1}};
            end
        end else if (label_valid_reg) begin
            ram_b_wr_en                   = 1'b1;
            ram_b_wr_mask[B_ID_LSB+:ID_W] = {ID_W{1'b1}};
        end
    end

    wire label_done = label_valid_reg && !r_to_op;

    // ------------------------------------------------------------------
    // Read payloads for a finish, then a write, then an entry read
    // ------------------------------------------------------------------

    wire [NUM_OPS-1:0] finish_pick_vec = finish_vec & ~label_mask;
    wire [NUM_OPS-1:0] write_pick_vec  = fatal ? {NUM_OPS{1'b0}} : (write_vec & ~label_mask);
    wire [NUM_OPS-1:0] entry_pick_vec  = fatal ? {NUM_OPS{1'b0}} : (entry_vec & ~label_mask);

    wire            finish_found;
    wire [OP_W-1:0] finish_op;
    wire            write_found;
    wire [OP_W-1:0] write_op;
    wire            entry_found;
    wire [OP_W-1:0] entry_op;

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_finish_find (
        .bits  (finish_pick_vec),
        .found (finish_found),
        .index (finish_op)
    );

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_write_find (
        .bits  (write_pick_vec),
        .found (write_found),
        .index (write_op)
    );

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_entry_find (
        .bits  (entry_pick_vec),
        .found (entry_found),
        .index (entry_op)
    );

    // Stage contents
    wire [ENTRY_W-1:0] stage_new   = ram_a_data[ENTRY_W-1:0];
    wire [ENTRY_W-1:0] stage_cmp   = ram_a_data[DATA_W-1:ENTRY_W];
    wire [ENTRY_W-1:0] stage_old   = ram_b_data[B_OLD_LSB+:ENTRY_W];
    wire [ID_W-1:0]    stage_id    = ram_b_data[B_ID_LSB+:ID_W];
    wire [FRAME_W-1:0] stage_frame = ram_b_data[B_FRAME_LSB+:FRAME_W];
    wire [MOP_W-1:0]   stage_kind  = kind_reg[stage_op_reg];
    wire [`RNV_FTL_SEG_ENTRIES_W-1:0] stage_index = lpn_reg[stage_op_reg][`RNV_FTL_LPN_INDEX];
    wire [1:0]         stage_port  = port_reg[stage_op_reg];
    wire               stage_ok    = ok_reg[stage_op_reg];
    wire               stage_entry  = stage_valid_reg && (stage_use_reg == USE_ENTRY);
    wire               stage_write  = stage_valid_reg && (stage_use_reg == USE_WRITE);
    wire               stage_finish = stage_valid_reg && (stage_use_reg == USE_FINISH);
    wire               stage_do_write = (stage_kind != `RNV_FTL_MOP_CAS) || (stage_old == stage_cmp);
    wire               stage_old_ppn = is_ppn(stage_old[`RNV_FTL_ENTRY_KIND]);
    wire               stage_new_ppn = is_ppn(stage_new[`RNV_FTL_ENTRY_KIND]);
    wire               stage_vpc_need = stage_ok && !fatal && (stage_old_ppn || stage_new_ppn);

    // Complete the stage
    wire entry_ar_go  = stage_entry && (fatal || entry_take);
    wire write_aw_go  = stage_write && (fatal || !stage_do_write || write_take);
    wire entry_wr_go  = write_take;
    wire finish_go    = stage_finish && (!stage_vpc_need || (stage_vpc_sent_reg && !vpc_valid_reg));
    wire stage_done   = entry_ar_go || write_aw_go || finish_go;
    wire stage_open   = !stage_valid_reg || stage_done;

    // The response is driven from the payload RAM output in the cycle after a finish,
    // so the finish cycle takes no pick.
    wire pick_open   = stage_open && !finish_go;
    wire pick_finish = pick_open && finish_found;
    wire pick_write  = pick_open && !finish_found && write_found;
    wire pick_entry  = pick_open && !finish_found && !write_found && entry_found;
    wire pick        = pick_finish || pick_write || pick_entry;
    wire [OP_W-1:0] pick_op = finish_found ? finish_op : (write_found ? write_op : entry_op);

    // Read the staged operation again in every cycle without a pick. The register file
    // macro drives its output undefined in a cycle after no read, and the stage and the
    // response use the payload for as long as the stage waits.
    assign ram_rd_en = pick || stage_valid_reg;
    assign ram_rd_op = pick ? pick_op : stage_op_reg;

    // Read directories from a registered candidate, which keeps the lock compare, the
    // pick and the address add out of one cycle. A candidate that cannot go is dropped.
    reg             cand_valid_reg;
    reg [OP_W-1:0]  cand_op_reg;
    wire            dir_found;
    wire [OP_W-1:0] dir_op = cand_op_reg;
    wire [OP_W-1:0] next_dir_op;
    wire            cand_ok = cand_valid_reg && dir_vec[cand_op_reg];
    wire            dir_go  = dir_take;
    reg [NUM_OPS-1:0] dir_pick_vec;

    always @(*) begin
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            dir_pick_vec[i] = dir_vec[i] && !(dir_go && (cand_op_reg == i[OP_W-1:0]));
        end
    end

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_dir_find (
        .bits  (dir_pick_vec),
        .found (dir_found),
        .index (next_dir_op)
    );

    always @(posedge clk) begin
        if (rst) begin
            cand_valid_reg <= 1'b0;
        end else if (!cand_ok || dir_go) begin
            cand_valid_reg <= dir_found;
        end
    end

    always @(posedge clk) begin
        if (!cand_ok || dir_go) begin
            cand_op_reg <= next_dir_op;
        end
    end

    wire [`RNV_FTL_SEG_W-2:0] dir_pair = lpn_reg[dir_op][`RNV_FTL_LPN_W-1:11];

    rnv_ftl_map_port u_port (
        .clk              (clk),
        .rst              (rst),
        .m_map_awid       (m_map_awid),
        .m_map_awaddr     (m_map_awaddr),
        .m_map_awlen      (m_map_awlen),
        .m_map_awsize     (m_map_awsize),
        .m_map_awburst    (m_map_awburst),
        .m_map_awvalid    (m_map_awvalid),
        .m_map_awready    (m_map_awready),
        .m_map_wdata      (m_map_wdata),
        .m_map_wstrb      (m_map_wstrb),
        .m_map_wlast      (m_map_wlast),
        .m_map_wvalid     (m_map_wvalid),
        .m_map_wready     (m_map_wready),
        .m_map_bid        (m_map_bid),
        .m_map_bresp      (m_map_bresp),
        .m_map_bvalid     (m_map_bvalid),
        .m_map_bready     (m_map_bready),
        .m_map_arid       (m_map_arid),
        .m_map_araddr     (m_map_araddr),
        .m_map_arlen      (m_map_arlen),
        .m_map_arsize     (m_map_arsize),
        .m_map_arburst    (m_map_arburst),
        .m_map_arvalid    (m_map_arvalid),
        .m_map_arready    (m_map_arready),
        .m_map_rid        (m_map_rid),
        .m_map_rdata      (m_map_rdata),
        .m_map_rresp      (m_map_rresp),
        .m_map_rlast      (m_map_rlast),
        .m_map_rvalid     (m_map_rvalid),
        .m_map_rready     (m_map_rready),
        .cfg_dir_base     (cfg_dir_base),
        .cfg_ftab_base    (cfg_ftab_base),
        .cfg_frame_base   (cfg_frame_base),
        .fatal            (fatal),
        .fatal_evt        (fatal_evt),
        .fatal_write      (fatal_write),
        .port_idle        (port_idle),
        .dir_valid        (cand_ok),
        .dir_take         (dir_take),
        .dir_op           (dir_op),
        .dir_pair         (dir_pair),
        .entry_valid      (stage_entry),
        .entry_take       (entry_take),
        .write_valid      (stage_write && stage_do_write),
        .write_take       (write_take),
        .stage_op         (stage_op_reg),
        .stage_frame      (stage_frame),
        .stage_index      (stage_index),
        .write_word       (stage_new),
        .op_r_valid       (op_r_valid),
        .op_r_op          (op_r_op),
        .op_b_valid       (op_b_valid),
        .op_b_op          (op_b_op),
        .rmove_req_valid  (rmove_req_valid),
        .rmove_req_ready  (rmove_req_ready),
        .rmove_req_dir    (rmove_req_dir),
        .rmove_req_slot   (rmove_req_slot),
        .rmove_req_addr   (rmove_req_addr),
        .rmove_done_valid (rmove_done_valid),
        .rmove_done_err   (rmove_done_err),
        .mbuf_req_valid   (mbuf_req_valid),
        .mbuf_req_ready   (mbuf_req_ready),
        .mbuf_req_write   (mbuf_req_write),
        .mbuf_req_slot    (mbuf_req_slot),
        .mbuf_req_beat    (mbuf_req_beat),
        .mbuf_req_data    (mbuf_req_data),
        .mbuf_rsp_valid   (mbuf_rsp_valid),
        .mbuf_rsp_data    (mbuf_rsp_data),
        .mcm_req_valid    (mcm_req_valid),
        .mcm_req_ready    (mcm_req_ready),
        .mcm_req_cmd      (mcm_req_cmd),
        .mcm_req_addr     (mcm_req_addr),
        .mcm_req_data     (mcm_req_data),
        .mcm_req_slot     (mcm_req_slot),
        .mcm_rsp_valid    (mcm_rsp_valid),
        .mcm_rsp_data     (mcm_rsp_data)
    );

    // ------------------------------------------------------------------
    // Operation table updates
    // ------------------------------------------------------------------

    wire            miss_found;
    wire [OP_W-1:0] miss_op;
    reg [NUM_OPS-1:0] miss_vec;

    always @(*) begin
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            miss_vec[i] = park_vec[i] && !missed_reg[i] && !seen_reg[i] && !match0_vec[i] && !match1_vec[i];
        end
    end

    rnv_find #(
        .N     (NUM_OPS),
        .IDX_W (OP_W)
    ) u_miss_find (
        .bits  (miss_vec),
        .found (miss_found),
        .index (miss_op)
    );

    wire [SEG_W-1:0] miss_cand_seg = lpn_reg[miss_op][`RNV_FTL_LPN_SEG];
    wire miss_open  = !miss_valid_reg || miss_ready;
    wire miss_dup   = miss_valid_reg && (miss_seg_reg == miss_cand_seg);
    wire miss_mark  = miss_found && !fatal && (miss_dup || miss_open);
    wire miss_load  = miss_found && !fatal && !miss_dup && miss_open;

    always @(posedge clk) begin
        if (rst) begin
            miss_valid_reg <= 1'b0;
        end else if (miss_load) begin
            miss_valid_reg <= 1'b1;
        end else if (miss_ready) begin
            miss_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (miss_load) begin
            miss_seg_reg <= miss_cand_seg;
        end
    end

    wire rsp_go = finish_go;
    wire release_entry = finish_go && (stage_kind != `RNV_FTL_MOP_LOOKUP_LOCK);

    always @(posedge clk) begin
        if (rst) begin
            for (i = 0; i < NUM_OPS; i = i + 1) begin
                state_reg[i] <= ST_FREE;
            end
            ok_reg     <= {NUM_OPS{1'b0}};
            missed_reg <= {NUM_OPS{1'b0}};
            seen_reg   <= {NUM_OPS{1'b0}};
        end else begin
            for (i = 0; i < NUM_OPS; i = i + 1) begin
                // Answer everything that has not reached memory once fatal. Parked operations
                // go through the lock again first, so no two ever hold one LPN.
                if (fatal && ((state_reg[i] == ST_DIR) || (state_reg[i] == ST_ENTRY)
                              || (state_reg[i] == ST_WRITE))) begin
                    state_reg[i] <= ST_FINISH;
                end

                // Wake a parked operation once a lock on its segment fell
                if (park_vec[i]) begin
                    if (fatal || (seen_reg[i] && !match0_vec[i] && !match1_vec[i])) begin
                        state_reg[i]  <= locking_vec[i] ? ST_LOCK : ST_DIR;
                        seen_reg[i]   <= 1'b0;
                        missed_reg[i] <= 1'b0;
                    end else if (match0_vec[i] || match1_vec[i]) begin
                        seen_reg[i] <= 1'b1;
                    end
                end
            end

            if (miss_mark) begin
                missed_reg[miss_op] <= 1'b1;
            end

            if (lock_grant) begin
                state_reg[lock_op] <= ST_DIR;
            end

            if (dir_go) begin
                state_reg[dir_op] <= ST_DIR_WAIT;
            end

            // Returned directory and entry words
            if (r_to_op) begin
                if (r_error) begin
                    state_reg[r_op] <= ST_FINISH;
                end else if (r_dir) begin
                    state_reg[r_op] <= r_cached ? ST_ENTRY : ST_PARK;
                end else if ((kind_reg[r_op] == `RNV_FTL_MOP_LOOKUP)
                             || (kind_reg[r_op] == `RNV_FTL_MOP_LOOKUP_LOCK)) begin
                    state_reg[r_op] <= ST_FINISH;
                end else begin
                    state_reg[r_op] <= ST_WRITE;
                end
            end

            if (op_b_valid) begin
                state_reg[op_b_op] <= ST_FINISH;
            end

            // Stage completion, then the next pick
            if (entry_ar_go) begin
                state_reg[stage_op_reg] <= fatal ? ST_FINISH : ST_ENTRY_WAIT;
            end
            if (write_aw_go) begin
                state_reg[stage_op_reg] <= entry_wr_go ? ST_WRITE_WAIT : ST_FINISH;
                ok_reg[stage_op_reg]    <= entry_wr_go;
            end
            if (finish_go) begin
                state_reg[stage_op_reg] <= release_entry ? ST_FREE : ST_HELD;
            end
            if (pick) begin
                state_reg[pick_op] <= ST_STAGE;
            end

            // New operations, and held locks named again
            if (new_take) begin
                state_reg[free_op]  <= take_locking ? ST_LOCK : ST_DIR;
                ok_reg[free_op]     <= 1'b0;
                missed_reg[free_op] <= 1'b0;
                seen_reg[free_op]   <= 1'b0;
            end
            for (i = 0; i < NUM_OPS; i = i + 1) begin
                if (held_take && held_match_vec[i]) begin
                    state_reg[i] <= (hm_req_op == `RNV_FTL_MOP_UNLOCK) ? ST_FINISH : ST_ENTRY;
                    ok_reg[i]    <= 1'b0;
                end
            end
        end
    end

    // Load the first free entry in every cycle. Its fields are unused until it is taken,
    // and keeping the request valids out of these enables keeps reset off 16 wide nets.
    always @(posedge clk) begin
        if (free_found) begin
            kind_reg[free_op] <= take_kind;
            port_reg[free_op] <= take_port;
            lpn_reg[free_op]  <= take_lpn;
        end
        for (i = 0; i < NUM_OPS; i = i + 1) begin
            if (held_take && held_match_vec[i]) begin
                kind_reg[i] <= hm_req_op;
            end
        end
    end

    // Stage register
    always @(posedge clk) begin
        if (rst) begin
            stage_valid_reg    <= 1'b0;
            stage_vpc_sent_reg <= 1'b0;
        end else begin
            if (stage_open) begin
                stage_valid_reg    <= pick;
                stage_vpc_sent_reg <= 1'b0;
            end else if (stage_finish && stage_vpc_need && !vpc_valid_reg && !stage_vpc_sent_reg) begin
                stage_vpc_sent_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (pick) begin
            stage_op_reg  <= pick_op;
            stage_use_reg <= pick_finish ? USE_FINISH : (pick_write ? USE_WRITE : USE_ENTRY);
        end
    end

    // Label stage
    always @(posedge clk) begin
        if (rst) begin
            label_valid_reg <= 1'b0;
        end else if (take) begin
            label_valid_reg <= 1'b1;
        end else if (label_done) begin
            label_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (any_take) begin
            label_op_reg <= take_op;
            label_id_reg <= take_id;
        end
    end

    // Count operations per port. Each port owns its entries (hm 12, gm 2, am 2), so hm
    // takes every operation while cmd keeps fewer than 12 on it and a held-lock
    // operation is never stuck behind one that waits for room.
    wire release_hm = release_entry && (stage_port == PORT_HM);
    wire release_gm = release_entry && (stage_port == PORT_GM);
    wire release_am = release_entry && (stage_port == PORT_AM);
    wire [CNT_W-1:0] used_hm_next = used_hm_reg + {{(CNT_W - 1) {1'b0}}, new_take && hm_take}
                                    - {{(CNT_W - 1) {1'b0}}, release_hm};
    wire [CNT_W-1:0] used_gm_next = used_gm_reg + {{(CNT_W - 1) {1'b0}}, gm_take}
                                    - {{(CNT_W - 1) {1'b0}}, release_gm};
    wire [CNT_W-1:0] used_am_next = used_am_reg + {{(CNT_W - 1) {1'b0}}, am_take}
                                    - {{(CNT_W - 1) {1'b0}}, release_am};

    always @(posedge clk) begin
        if (rst) begin
            used_hm_reg <= {CNT_W{1'b0}};
            used_gm_reg <= {CNT_W{1'b0}};
            used_am_reg <= {CNT_W{1'b0}};
            open_hm_reg <= 1'b0;
            open_gm_reg <= 1'b0;
            open_am_reg <= 1'b0;
        end else begin
            used_hm_reg <= used_hm_next;
            used_gm_reg <= used_gm_next;
            used_am_reg <= used_am_next;
            open_hm_reg <= used_hm_next < HM_OPS;
            open_gm_reg <= used_gm_next < KEPT;
            open_am_reg <= used_am_next < KEPT;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            lock_last_reg <= {OP_W{1'b0}};
        end else if (lock_found) begin
            lock_last_reg <= lock_op;
        end
    end

    // ------------------------------------------------------------------
    // Responses, sequence numbers and VPC changes
    // ------------------------------------------------------------------

    // Add both steps ahead and select late, because the write decode arrives late in the cycle
    wire wrote_ppn = rsp_go && stage_ok && stage_new_ppn && !fatal;
    wire [SEQ_W-1:0] seq_plus_one = seq_reg + {{(SEQ_W - 1) {1'b0}}, 1'b1};
    wire [SEQ_W-1:0] seq_plus_two = seq_reg + {{(SEQ_W - 2) {1'b0}}, 2'd2};
    wire [SEQ_W-1:0] seq_now  = seq_take ? seq_plus_one : seq_reg;
    wire [SEQ_W-1:0] seq_after = wrote_ppn ? (seq_take ? seq_plus_two : seq_plus_one) : seq_now;

    always @(posedge clk) begin
        if (rst) begin
            seq_reg <= {SEQ_W{1'b0}};
        end else if (cfg_seq_load) begin
            seq_reg <= cfg_seq_value;
        end else begin
            seq_reg <= seq_after;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            rsp_hm_reg <= 1'b0;
            rsp_gm_reg <= 1'b0;
            rsp_am_reg <= 1'b0;
        end else begin
            rsp_hm_reg <= rsp_go && (stage_port == PORT_HM);
            rsp_gm_reg <= rsp_go && (stage_port == PORT_GM);
            rsp_am_reg <= rsp_go && (stage_port == PORT_AM);
        end
    end

    wire [ID_W-1:0]    rsp_id  = stage_id;
    wire [ENTRY_W-1:0] rsp_old = fatal ? {ENTRY_W{1'b0}} : stage_old;

    always @(posedge clk) begin
        if (rsp_go) begin
            rsp_ok_reg  <= stage_ok && !fatal;
            rsp_seq_reg <= wrote_ppn ? seq_now : {SEQ_W{1'b0}};
        end
    end

    wire vpc_from_stage = stage_finish && stage_vpc_need && !stage_vpc_sent_reg && !vpc_valid_reg;
    wire vpcm_open      = !vpc_valid_reg && !stage_finish;
    wire vpcm_take      = vpcm_valid && vpcm_open;

    assign vpcm_ready = vpcm_open && !rst;

    always @(posedge clk) begin
        if (rst) begin
            vpc_valid_reg <= 1'b0;
        end else if (vpc_from_stage || vpcm_take) begin
            vpc_valid_reg <= 1'b1;
        end else if (vpc_ready) begin
            vpc_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (vpc_from_stage) begin
            vpc_inc_reg    <= stage_new_ppn;
            vpc_inc_sb_reg <= stage_new[`RNV_FTL_PPN_SB_LSB+:SB_W];
            vpc_dec_reg    <= stage_old_ppn;
            vpc_dec_sb_reg <= stage_old[`RNV_FTL_PPN_SB_LSB+:SB_W];
        end else if (vpcm_take) begin
            vpc_inc_reg    <= vpcm_inc;
            vpc_inc_sb_reg <= vpcm_inc_sb;
            vpc_dec_reg    <= vpcm_dec;
            vpc_dec_sb_reg <= vpcm_dec_sb;
        end
    end

    // Dirty frames are marked when their write is issued
    always @(posedge clk) begin
        if (rst) begin
            dirty_valid_reg <= 1'b0;
        end else begin
            dirty_valid_reg <= entry_wr_go;
        end
    end

    always @(posedge clk) begin
        if (entry_wr_go) begin
            dirty_frame_reg <= stage_frame;
        end
    end

    // Segment locks wait for operations already in flight
    always @(posedge clk) begin
        if (rst) begin
            busy_reg <= 2'b00;
        end else begin
            busy_reg[0] <= |(flight_vec & match0_vec);
            busy_reg[1] <= |(flight_vec & match1_vec);
        end
    end

    // ------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------


    assign hm_rsp_valid = rsp_hm_reg;
    assign hm_rsp_id    = rsp_id;
    assign hm_rsp_old   = rsp_old;
    assign hm_rsp_seq   = rsp_seq_reg;
    assign gm_rsp_valid = rsp_gm_reg;
    assign gm_rsp_id    = rsp_id;
    assign gm_rsp_old   = rsp_old;
    assign gm_rsp_ok    = rsp_ok_reg;
    assign gm_rsp_seq   = rsp_seq_reg;
    assign am_rsp_valid = rsp_am_reg;
    assign am_rsp_id    = rsp_id;
    assign am_rsp_old   = rsp_old;
    assign am_rsp_ok    = rsp_ok_reg;
    assign am_rsp_seq   = rsp_seq_reg;

    assign vpc_valid  = vpc_valid_reg;
    assign vpc_inc    = vpc_inc_reg;
    assign vpc_inc_sb = vpc_inc_sb_reg;
    assign vpc_dec    = vpc_dec_reg;
    assign vpc_dec_sb = vpc_dec_sb_reg;

    assign miss_valid  = miss_valid_reg;
    assign miss_seg    = miss_seg_reg;
    assign slock_busy  = busy_reg;
    assign dirty_valid = dirty_valid_reg;
    assign dirty_frame = dirty_frame_reg;

    assign map_seq       = seq_reg;
    assign map_fatal     = fatal;
    assign map_evt_valid = fatal_evt;
    assign map_evt_type  = `RNV_FTL_EVT_MAP_ERROR;
    assign map_evt_value = {31'd0, fatal_write};

    wire ops_quiet = &(free_vec | held_vec);
    assign map_idle = ops_quiet && !stage_valid_reg && !label_valid_reg && port_idle && !vpc_valid_reg
                      && !miss_valid_reg;

endmodule
