// Firmware registers
`include "rnv_ftl_defs.vh"

module rnv_ftl_regs (
    input wire clk,
    input wire rst,

    // Firmware slave, whose address bits 1:0 are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `RNV_FTL_FW_ADDR_W-1:0] s_fw_awaddr,
    input  wire                             s_fw_awvalid,
    output wire                             s_fw_awready,
    input  wire [  `RNV_FTL_REG_DATA_W-1:0] s_fw_wdata,
    input  wire [`RNV_FTL_REG_DATA_W/8-1:0] s_fw_wstrb,
    input  wire                             s_fw_wvalid,
    output wire                             s_fw_wready,
    output wire [                      1:0] s_fw_bresp,
    output wire                             s_fw_bvalid,
    input  wire                             s_fw_bready,
    input  wire [   `RNV_FTL_FW_ADDR_W-1:0] s_fw_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             s_fw_arvalid,
    output wire                             s_fw_arready,
    output wire [  `RNV_FTL_REG_DATA_W-1:0] s_fw_rdata,
    output wire [                      1:0] s_fw_rresp,
    output wire                             s_fw_rvalid,
    input  wire                             s_fw_rready,
    output wire                             fw_irq,

    // Configuration
    output wire                            cfg_enable,
    output wire                            cfg_pause,
    output wire [    `RNV_FTL_LBADS_W-1:0] cfg_lbads,
    output wire [        `RNV_FTL_LPN_W:0] cfg_capacity,
    output wire [     `RNV_FTL_PAGE_W-1:0] cfg_last_page,
    output wire [   `RNV_FTL_NUM_DIES-1:0] cfg_die_mask,
    output wire [         `RNV_FTL_SB_W:0] cfg_wm_start,
    output wire [         `RNV_FTL_SB_W:0] cfg_wm_stop,
    output wire [         `RNV_FTL_SB_W:0] cfg_wm_urgent,
    output wire [         `RNV_FTL_SB_W:0] cfg_wm_reserve,
    output wire [   `RNV_FTL_BSHIFT_W-1:0] cfg_bucket_shift,
    output wire [     `RNV_FTL_IDLE_W-1:0] cfg_idle_time,
    output wire [ `RNV_FTL_MAP_PAGE_W-1:0] cfg_dir_base,
    output wire [ `RNV_FTL_MAP_PAGE_W-1:0] cfg_ftab_base,
    output wire [ `RNV_FTL_MAP_PAGE_W-1:0] cfg_frame_base,
    output wire [`RNV_FTL_FRAME_CNT_W-1:0] cfg_frames,
    output wire                            cfg_seq_load,
    output wire [      `RNV_FTL_SEQ_W-1:0] cfg_seq_value,

    // Unit status
    input wire                      cmd_idle,
    input wire                      map_idle,
    input wire                      mcache_idle,
    input wire                      alloc_idle,
    input wire                      fsched_idle,
    input wire [`RNV_FTL_SEQ_W-1:0] map_seq,
    input wire                      map_fatal,
    input wire                      read_only,

    // Events and counters
    input wire                            cmd_evt_valid,
    input wire [      `RNV_FTL_EVT_W-1:0] cmd_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0] cmd_evt_value,
    input wire                            map_evt_valid,
    input wire [      `RNV_FTL_EVT_W-1:0] map_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0] map_evt_value,
    input wire                            mcache_evt_valid,
    input wire [      `RNV_FTL_EVT_W-1:0] mcache_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0] mcache_evt_value,
    input wire                            alloc_evt_valid,
    input wire [      `RNV_FTL_EVT_W-1:0] alloc_evt_type,
    input wire [`RNV_FTL_EVT_VALUE_W-1:0] alloc_evt_value,
    input wire                            cnt_host_read,
    input wire                            cnt_host_write,
    input wire                            cnt_gc_unit,
    input wire                            cnt_map_unit,

    // Range operations
    output wire                       rop_req_valid,
    input  wire                       rop_req_ready,
    output wire [`RNV_FTL_FOPR_W-1:0] rop_req_op,
    output wire [ `RNV_FTL_LPN_W-1:0] rop_req_lpn,
    output wire [   `RNV_FTL_LPN_W:0] rop_req_count,
    input  wire                       rop_done_valid,
    input  wire                       rop_done_err,

    // Flush-all
    output wire fall_req_valid,
    input  wire fall_req_ready,
    input  wire fall_done_valid,

    // Superblock table and free list
    output wire                      tbl_req_valid,
    input  wire                      tbl_req_ready,
    output wire                      tbl_req_write,
    output wire [ `RNV_FTL_SB_W-1:0] tbl_req_sb,
    output wire [`RNV_FTL_SBE_W-1:0] tbl_req_entry,
    input  wire                      tbl_rsp_valid,
    input  wire [`RNV_FTL_SBE_W-1:0] tbl_rsp_entry,
    output wire                      free_push_valid,
    input  wire                      free_push_ready,
    output wire [ `RNV_FTL_SB_W-1:0] free_push_sb,
    input  wire [   `RNV_FTL_SB_W:0] free_count,

    // GC and raw operations
    output wire                               gcop_req_valid,
    input  wire                               gcop_req_ready,
    output wire [        `RNV_FTL_GCOP_W-1:0] gcop_req_cmd,
    output wire [       `RNV_FTL_PPAGE_W-1:0] gcop_req_page,
    output wire [`RNV_FTL_UNITS_PER_PAGE-1:0] gcop_req_units,
    output wire [    `RNV_FTL_MAP_PAGE_W-1:0] gcop_req_addr,
    output wire [                       31:0] gcop_req_name,
    input  wire                               gcop_done_valid,
    input  wire [         `RNV_FTL_FST_W-1:0] gcop_done_status,
    input  wire [         `RNV_FTL_RST_W-1:0] gcop_raw_dstat,
    input  wire [         `RNV_FTL_RST_W-1:0] gcop_raw_mstat,
    input  wire [        `RNV_FTL_META_W-1:0] gcop_raw_meta,
    input  wire                               gc_evt_valid,
    input  wire [         `RNV_FTL_EVT_W-1:0] gc_evt_type,
    input  wire [   `RNV_FTL_EVT_VALUE_W-1:0] gc_evt_value,
    input  wire                               cnt_erase,
    input  wire                               gc_active
);

    localparam DW = `RNV_FTL_REG_DATA_W;
    localparam WORD_W = `RNV_FTL_FW_ADDR_W - 2;
    localparam SB_W = `RNV_FTL_SB_W;
    localparam SEQ_W = `RNV_FTL_SEQ_W;
    localparam UCNT_W = `RNV_FTL_UNIT_CNT_W;
    localparam FCNT_W = `RNV_FTL_FAIL_CNT_W;
    localparam PAGE_W = `RNV_FTL_MAP_PAGE_W;
    localparam WM_W = `RNV_FTL_SB_W + 1;
    localparam SOURCES = 5;

    // Register word addresses
    localparam [WORD_W-1:0] A_CTRL = 10'h000;
    localparam [WORD_W-1:0] A_STATUS = 10'h001;
    localparam [WORD_W-1:0] A_IRQ_STATUS = 10'h002;
    localparam [WORD_W-1:0] A_IRQ_ENABLE = 10'h003;
    localparam [WORD_W-1:0] A_NS_CFG = 10'h004;
    localparam [WORD_W-1:0] A_CAPACITY = 10'h005;
    localparam [WORD_W-1:0] A_GEOMETRY = 10'h006;
    localparam [WORD_W-1:0] A_GC_WM0 = 10'h007;
    localparam [WORD_W-1:0] A_GC_WM1 = 10'h008;
    localparam [WORD_W-1:0] A_GC_CFG = 10'h009;
    localparam [WORD_W-1:0] A_IDLE_TIME = 10'h00A;
    localparam [WORD_W-1:0] A_DIR_LO = 10'h00C;
    localparam [WORD_W-1:0] A_DIR_HI = 10'h00D;
    localparam [WORD_W-1:0] A_FTAB_LO = 10'h00E;
    localparam [WORD_W-1:0] A_FTAB_HI = 10'h00F;
    localparam [WORD_W-1:0] A_FRAME_LO = 10'h010;
    localparam [WORD_W-1:0] A_FRAME_HI = 10'h011;
    localparam [WORD_W-1:0] A_FRAMES = 10'h012;
    localparam [WORD_W-1:0] A_SEQ_LO = 10'h014;
    localparam [WORD_W-1:0] A_SEQ_HI = 10'h015;
    localparam [WORD_W-1:0] A_SB_SEL = 10'h018;
    localparam [WORD_W-1:0] A_SB_LO = 10'h019;
    localparam [WORD_W-1:0] A_SB_HI = 10'h01A;
    localparam [WORD_W-1:0] A_FREE_PUSH = 10'h01B;
    localparam [WORD_W-1:0] A_FREE_COUNT = 10'h01C;
    localparam [WORD_W-1:0] A_ROP_LPN = 10'h020;
    localparam [WORD_W-1:0] A_ROP_COUNT = 10'h021;
    localparam [WORD_W-1:0] A_ROP_CMD = 10'h022;
    localparam [WORD_W-1:0] A_ROP_STATUS = 10'h023;
    localparam [WORD_W-1:0] A_ROP_SEQ_LO = 10'h024;
    localparam [WORD_W-1:0] A_ROP_SEQ_HI = 10'h025;
    localparam [WORD_W-1:0] A_GCOP_ADDR_LO = 10'h028;
    localparam [WORD_W-1:0] A_GCOP_ADDR_HI = 10'h029;
    localparam [WORD_W-1:0] A_GCOP_TARGET = 10'h02A;
    localparam [WORD_W-1:0] A_GCOP_UNITS = 10'h02B;
    localparam [WORD_W-1:0] A_GCOP_NAME = 10'h02C;
    localparam [WORD_W-1:0] A_GCOP_CMD = 10'h02D;
    localparam [WORD_W-1:0] A_GCOP_STATUS = 10'h02E;
    localparam [WORD_W-1:0] A_GCOP_META0 = 10'h02F;
    localparam [WORD_W-1:0] A_GCOP_META1 = 10'h030;
    localparam [WORD_W-1:0] A_GCOP_META2 = 10'h031;
    localparam [WORD_W-1:0] A_FLUSH_ALL = 10'h032;
    localparam [WORD_W-1:0] A_CNT_READ_LO = 10'h040;
    localparam [WORD_W-1:0] A_CNT_READ_HI = 10'h041;
    localparam [WORD_W-1:0] A_CNT_WRITE_LO = 10'h042;
    localparam [WORD_W-1:0] A_CNT_WRITE_HI = 10'h043;
    localparam [WORD_W-1:0] A_CNT_GC_LO = 10'h044;
    localparam [WORD_W-1:0] A_CNT_GC_HI = 10'h045;
    localparam [WORD_W-1:0] A_CNT_MAP_LO = 10'h046;
    localparam [WORD_W-1:0] A_CNT_MAP_HI = 10'h047;
    localparam [WORD_W-1:0] A_CNT_ERASES = 10'h048;
    localparam [WORD_W-1:0] A_CNT_PROG_FAILS = 10'h049;
    localparam [WORD_W-1:0] A_CNT_ERASE_FAILS = 10'h04A;
    localparam [WORD_W-1:0] A_CNT_UNCORR = 10'h04B;
    localparam [WORD_W-1:0] A_EVT_HEAD = 10'h060;
    localparam [WORD_W-1:0] A_EVT_VALUE = 10'h061;
    localparam [WORD_W-1:0] A_EVT_POP = 10'h062;

    // Side operations that hold the write response
    localparam [2:0] W_NONE = 3'd0;
    localparam [2:0] W_PUSH = 3'd1;
    localparam [2:0] W_TBL = 3'd2;
    localparam [2:0] W_CHECK = 3'd3;

    localparam [3:0] LBADS_MIN = 4'd9;
    localparam [3:0] LBADS_MAX = 4'd12;
    localparam [`RNV_FTL_FRAME_CNT_W-1:0] FRAMES_MAX = 13'd4096;
    localparam [SEQ_W-1:0] SEQ_ONE = 1;

    wire live = !rst;

    // Slave handshake state
    reg bvalid_reg;
    reg rvalid_reg;
    reg [DW-1:0] rdata_reg;
    reg [2:0] wait_reg;

    // Control and configuration
    reg ctrl_enable_reg;
    reg ctrl_pause_reg;
    reg enabled_reg;
    reg [4:0] irq_enable_reg;
    reg irq_rop_reg;
    reg irq_gcop_reg;
    reg irq_flush_reg;
    reg fw_irq_reg;
    reg [`RNV_FTL_LBADS_W-1:0] lbads_reg;
    reg [`RNV_FTL_LPN_W:0] capacity_reg;
    reg [`RNV_FTL_PAGE_W-1:0] last_page_reg;
    reg [`RNV_FTL_NUM_DIES-1:0] die_mask_reg;
    reg [WM_W-1:0] wm_start_reg;
    reg [WM_W-1:0] wm_stop_reg;
    reg [WM_W-1:0] wm_urgent_reg;
    reg [WM_W-1:0] wm_reserve_reg;
    reg [`RNV_FTL_BSHIFT_W-1:0] bucket_shift_reg;
    reg [`RNV_FTL_IDLE_W-1:0] idle_time_reg;
    reg [PAGE_W-1:0] dir_base_reg;
    reg [PAGE_W-1:0] ftab_base_reg;
    reg [PAGE_W-1:0] frame_base_reg;
    reg [`RNV_FTL_FRAME_CNT_W-1:0] frames_reg;
    reg [DW-1:0] seq_lo_reg;
    reg [SEQ_W-DW-1:0] seq_hi_reg;
    reg seq_load_reg;

    // Table access
    reg [SB_W-1:0] sb_sel_reg;
    reg [`RNV_FTL_SBE_W-1:0] sb_entry_reg;
    reg tbl_valid_reg;
    reg tbl_write_reg;
    reg tbl_check_reg;
    reg push_valid_reg;
    reg [SB_W-1:0] push_sb_reg;

    // Range operation
    reg [`RNV_FTL_LPN_W-1:0] rop_lpn_reg;
    reg [`RNV_FTL_LPN_W:0] rop_count_reg;
    reg [`RNV_FTL_FOPR_W-1:0] rop_op_reg;
    reg rop_valid_reg;
    reg rop_busy_reg;
    reg rop_refused_reg;
    reg rop_failed_reg;
    reg [SEQ_W-1:0] rop_seq_reg;

    // GC and raw operation
    reg [PAGE_W-1:0] gcop_addr_reg;
    reg [`RNV_FTL_PPN_W-1:0] gcop_target_reg;
    reg [`RNV_FTL_UNITS_PER_PAGE-1:0] gcop_units_reg;
    reg [31:0] gcop_name_reg;
    reg [`RNV_FTL_GCOP_W-1:0] gcop_cmd_reg;
    reg gcop_valid_reg;
    reg gcop_busy_reg;
    reg [`RNV_FTL_FST_W-1:0] gcop_result_reg;

    // Flush-all
    reg fall_valid_reg;
    reg flush_busy_reg;

    // Counters and the high-dword latch
    reg [UCNT_W-1:0] cnt_read_reg;
    reg [UCNT_W-1:0] cnt_write_reg;
    reg [UCNT_W-1:0] cnt_gc_reg;
    reg [UCNT_W-1:0] cnt_map_reg;
    reg [FCNT_W-1:0] cnt_erases_reg;
    reg [FCNT_W-1:0] cnt_prog_fails_reg;
    reg [FCNT_W-1:0] cnt_erase_fails_reg;
    reg [FCNT_W-1:0] cnt_uncorr_reg;
    reg [SEQ_W-DW-1:0] latch_reg;

    // Event log
    wire evt_head_valid;
    wire [`RNV_FTL_EVT_W-1:0] evt_head_type;
    wire [`RNV_FTL_EVT_VALUE_W-1:0] evt_head_value;
    wire evt_overflow;

    wire [SOURCES-1:0] evt_valid = {gc_evt_valid, alloc_evt_valid, mcache_evt_valid, map_evt_valid, cmd_evt_valid};
    wire [SOURCES*`RNV_FTL_EVT_W-1:0] evt_type = {
        gc_evt_type, alloc_evt_type, mcache_evt_type, map_evt_type, cmd_evt_type
    };

    // Write and read fire; a write to the payload of a pending request waits for its transfer
    wire [WORD_W-1:0] wr_word = s_fw_awaddr[`RNV_FTL_FW_ADDR_W-1:2];
    wire rop_hold = rop_valid_reg && ((wr_word == A_ROP_LPN) || (wr_word == A_ROP_COUNT));
    wire gcop_hold = (tbl_check_reg || gcop_valid_reg) && ((wr_word == A_GCOP_ADDR_LO) ||
        (wr_word == A_GCOP_ADDR_HI) || (wr_word == A_GCOP_TARGET) || (wr_word == A_GCOP_UNITS) ||
        (wr_word == A_GCOP_NAME));
    wire wr_fire = live && s_fw_awvalid && s_fw_wvalid && !bvalid_reg && (wait_reg == W_NONE) &&
        !rop_hold && !gcop_hold;
    wire wr_full = (s_fw_wstrb == {(DW / 8) {1'b1}});
    wire [DW-1:0] wdata = s_fw_wdata;
    wire wr_en = wr_fire && wr_full;
    wire rd_fire = live && s_fw_arvalid && !rvalid_reg;
    wire [WORD_W-1:0] rd_word = s_fw_araddr[`RNV_FTL_FW_ADDR_W-1:2];

    // Idle and pause status
    wire units_idle = cmd_idle && map_idle && mcache_idle && alloc_idle && fsched_idle && !gc_active;
    // A relocation waiting for its turn is not work in flight, so it does not hold PAUSED low.
    wire all_idle = units_idle && !rop_busy_reg && !flush_busy_reg;
    wire paused = ctrl_pause_reg && all_idle;
    wire cfg_open = !enabled_reg;

    // Range check: count 0, or first LPN + count past the capacity
    wire [`RNV_FTL_LPN_W+1:0] rop_end = {2'b00, rop_lpn_reg} + {1'b0, rop_count_reg};
    wire rop_bad = (rop_count_reg == {(`RNV_FTL_LPN_W + 1) {1'b0}}) || (rop_end > {1'b0, capacity_reg});
    wire [`RNV_FTL_FOPR_W-1:0] rop_cmd_op = wdata[`RNV_FTL_FOPR_W-1:0];
    wire rop_cmd_ok = (rop_cmd_op == `RNV_FTL_FOPR_UNMAP) || (rop_cmd_op == `RNV_FTL_FOPR_UNCORR);

    // GC operation codes and the state their target must be in
    wire [`RNV_FTL_GCOP_W-1:0] gcop_cmd_op = wdata[`RNV_FTL_GCOP_W-1:0];
    wire gcop_cmd_ok = (gcop_cmd_op >= `RNV_FTL_GCOP_RELOCATE) && (gcop_cmd_op <= `RNV_FTL_GCOP_RAW_ERASE);
    wire [`RNV_FTL_SBST_W-1:0] check_state = tbl_rsp_entry[`RNV_FTL_SBE_STATE];
    reg check_pass;

    always @(*) begin
        case (gcop_cmd_reg)
            `RNV_FTL_GCOP_RELOCATE: check_pass = (check_state == `RNV_FTL_SBST_CLOSED);
            `RNV_FTL_GCOP_RELEASE: check_pass = (check_state == `RNV_FTL_SBST_PARKED);
            `RNV_FTL_GCOP_RAW_PROG: check_pass = (check_state == `RNV_FTL_SBST_FIRMWARE);
            default: check_pass = !enabled_reg || (check_state == `RNV_FTL_SBST_FIRMWARE);
        endcase
    end

    // Write the registers
    always @(posedge clk) begin
        if (rst) begin
            bvalid_reg       <= 1'b0;
            wait_reg         <= W_NONE;
            ctrl_enable_reg  <= 1'b0;
            ctrl_pause_reg   <= 1'b0;
            enabled_reg      <= 1'b0;
            irq_enable_reg   <= 5'b0;
            irq_rop_reg      <= 1'b0;
            irq_gcop_reg     <= 1'b0;
            irq_flush_reg    <= 1'b0;
            lbads_reg        <= LBADS_MIN;
            capacity_reg     <= {(`RNV_FTL_LPN_W + 1) {1'b0}};
            last_page_reg    <= {`RNV_FTL_PAGE_W{1'b0}};
            die_mask_reg     <= {`RNV_FTL_NUM_DIES{1'b0}};
            wm_start_reg     <= {WM_W{1'b0}};
            wm_stop_reg      <= {WM_W{1'b0}};
            wm_urgent_reg    <= {WM_W{1'b0}};
            wm_reserve_reg   <= {WM_W{1'b0}};
            bucket_shift_reg <= {`RNV_FTL_BSHIFT_W{1'b0}};
            idle_time_reg    <= {`RNV_FTL_IDLE_W{1'b0}};
            dir_base_reg     <= {PAGE_W{1'b0}};
            ftab_base_reg    <= {PAGE_W{1'b0}};
            frame_base_reg   <= {PAGE_W{1'b0}};
            frames_reg       <= {{(`RNV_FTL_FRAME_CNT_W - 1) {1'b0}}, 1'b1};
            seq_lo_reg       <= {DW{1'b0}};
            seq_hi_reg       <= {(SEQ_W - DW) {1'b0}};
            seq_load_reg     <= 1'b0;
            sb_sel_reg       <= {SB_W{1'b0}};
            sb_entry_reg     <= {`RNV_FTL_SBE_W{1'b0}};
            tbl_valid_reg    <= 1'b0;
            tbl_write_reg    <= 1'b0;
            tbl_check_reg    <= 1'b0;
            push_valid_reg   <= 1'b0;
            push_sb_reg      <= {SB_W{1'b0}};
            rop_lpn_reg      <= {`RNV_FTL_LPN_W{1'b0}};
            rop_count_reg    <= {(`RNV_FTL_LPN_W + 1) {1'b0}};
            rop_op_reg       <= {`RNV_FTL_FOPR_W{1'b0}};
            rop_valid_reg    <= 1'b0;
            rop_busy_reg     <= 1'b0;
            rop_refused_reg  <= 1'b0;
            rop_failed_reg   <= 1'b0;
            rop_seq_reg      <= {SEQ_W{1'b0}};
            gcop_addr_reg    <= {PAGE_W{1'b0}};
            gcop_target_reg  <= {`RNV_FTL_PPN_W{1'b0}};
            gcop_units_reg   <= {`RNV_FTL_UNITS_PER_PAGE{1'b0}};
            gcop_name_reg    <= 32'b0;
            gcop_cmd_reg     <= {`RNV_FTL_GCOP_W{1'b0}};
            gcop_valid_reg   <= 1'b0;
            gcop_busy_reg    <= 1'b0;
            gcop_result_reg  <= {`RNV_FTL_FST_W{1'b0}};
            fall_valid_reg   <= 1'b0;
            flush_busy_reg   <= 1'b0;
        end else begin
            seq_load_reg <= 1'b0;

            // Enabled falls once the units are idle
            if (ctrl_enable_reg) begin
                enabled_reg <= 1'b1;
            end else if (units_idle) begin
                enabled_reg <= 1'b0;
            end

            // Finish the write response
            if (bvalid_reg && s_fw_bready) begin
                bvalid_reg <= 1'b0;
            end

            case (wait_reg)
                W_PUSH: begin
                    if (free_push_ready) begin
                        bvalid_reg <= 1'b1;
                        wait_reg   <= W_NONE;
                    end
                end
                W_TBL: begin
                    if ((tbl_write_reg && tbl_req_ready) || (!tbl_write_reg && tbl_rsp_valid)) begin
                        bvalid_reg <= 1'b1;
                        wait_reg   <= W_NONE;
                    end
                end
                W_CHECK: begin
                    if (tbl_rsp_valid) begin
                        bvalid_reg <= 1'b1;
                        wait_reg   <= W_NONE;
                    end
                end
                default: begin
                    wait_reg <= W_NONE;
                end
            endcase

            // Side handshakes
            if (push_valid_reg && free_push_ready) begin
                push_valid_reg <= 1'b0;
            end
            if (tbl_valid_reg && tbl_req_ready) begin
                tbl_valid_reg <= 1'b0;
            end
            if (tbl_rsp_valid) begin
                if (tbl_check_reg) begin
                    tbl_check_reg <= 1'b0;
                    if (check_pass) begin
                        gcop_valid_reg <= 1'b1;
                    end else begin
                        gcop_busy_reg   <= 1'b0;
                        gcop_result_reg <= `RNV_FTL_GCOP_REFUSED;
                        irq_gcop_reg    <= 1'b1;
                    end
                end else begin
                    sb_entry_reg <= tbl_rsp_entry;
                end
            end
            if (rop_valid_reg && rop_req_ready) begin
                rop_valid_reg <= 1'b0;
            end
            if (rop_done_valid && rop_busy_reg) begin
                rop_busy_reg   <= 1'b0;
                rop_failed_reg <= rop_done_err;
                rop_seq_reg    <= map_seq - SEQ_ONE;
                irq_rop_reg    <= 1'b1;
            end
            if (gcop_valid_reg && gcop_req_ready) begin
                gcop_valid_reg <= 1'b0;
            end
            if (gcop_done_valid && gcop_busy_reg) begin
                gcop_busy_reg   <= 1'b0;
                gcop_result_reg <= gcop_done_status;
                irq_gcop_reg    <= 1'b1;
            end
            if (fall_valid_reg && fall_req_ready) begin
                fall_valid_reg <= 1'b0;
            end
            if (fall_done_valid && flush_busy_reg) begin
                flush_busy_reg <= 1'b0;
                irq_flush_reg  <= 1'b1;
            end

            // Firmware writes
            if (wr_fire) begin
                bvalid_reg <= 1'b1;
            end
            if (wr_en) begin
                case (wr_word)
                    A_CTRL: begin
                        ctrl_enable_reg <= wdata[0];
                        ctrl_pause_reg  <= wdata[1];
                    end
                    A_IRQ_STATUS: begin
                        if (wdata[1]) irq_rop_reg <= 1'b0;
                        if (wdata[2]) irq_gcop_reg <= 1'b0;
                        if (wdata[3]) irq_flush_reg <= 1'b0;
                    end
                    A_IRQ_ENABLE: begin
                        irq_enable_reg <= wdata[4:0];
                    end
                    A_NS_CFG: begin
                        if (cfg_open && (wdata[3:0] >= LBADS_MIN) && (wdata[3:0] <= LBADS_MAX)) begin
                            lbads_reg <= wdata[3:0];
                        end
                    end
                    A_CAPACITY: begin
                        if (cfg_open) capacity_reg <= wdata[`RNV_FTL_LPN_W:0];
                    end
                    A_GEOMETRY: begin
                        if (cfg_open) begin
                            last_page_reg <= wdata[`RNV_FTL_PAGE_W-1:0];
                            die_mask_reg  <= wdata[31:16];
                        end
                    end
                    A_GC_WM0: begin
                        wm_start_reg <= wdata[WM_W-1:0];
                        wm_stop_reg  <= wdata[16+WM_W-1:16];
                    end
                    A_GC_WM1: begin
                        wm_urgent_reg  <= wdata[WM_W-1:0];
                        wm_reserve_reg <= wdata[16+WM_W-1:16];
                    end
                    A_GC_CFG: begin
                        if (cfg_open) bucket_shift_reg <= wdata[`RNV_FTL_BSHIFT_W-1:0];
                    end
                    A_IDLE_TIME: begin
                        idle_time_reg <= wdata[`RNV_FTL_IDLE_W-1:0];
                    end
                    A_DIR_LO: begin
                        if (cfg_open) dir_base_reg[19:0] <= wdata[31:12];
                    end
                    A_DIR_HI: begin
                        if (cfg_open) dir_base_reg[PAGE_W-1:20] <= wdata;
                    end
                    A_FTAB_LO: begin
                        if (cfg_open) ftab_base_reg[19:0] <= wdata[31:12];
                    end
                    A_FTAB_HI: begin
                        if (cfg_open) ftab_base_reg[PAGE_W-1:20] <= wdata;
                    end
                    A_FRAME_LO: begin
                        if (cfg_open) frame_base_reg[19:0] <= wdata[31:12];
                    end
                    A_FRAME_HI: begin
                        if (cfg_open) frame_base_reg[PAGE_W-1:20] <= wdata;
                    end
                    A_FRAMES: begin
                        if (cfg_open && (wdata[`RNV_FTL_FRAME_CNT_W-1:0] != {`RNV_FTL_FRAME_CNT_W{1'b0}}) &&
                            (wdata[`RNV_FTL_FRAME_CNT_W-1:0] <= FRAMES_MAX)) begin
                            frames_reg <= wdata[`RNV_FTL_FRAME_CNT_W-1:0];
                        end
                    end
                    A_SEQ_LO: begin
                        if (cfg_open) seq_lo_reg <= wdata;
                    end
                    A_SEQ_HI: begin
                        if (cfg_open) begin
                            seq_hi_reg   <= wdata[SEQ_W-DW-1:0];
                            seq_load_reg <= 1'b1;
                        end
                    end
                    A_SB_SEL: begin
                        sb_sel_reg    <= wdata[SB_W-1:0];
                        tbl_valid_reg <= 1'b1;
                        tbl_write_reg <= 1'b0;
                        bvalid_reg    <= 1'b0;
                        wait_reg      <= W_TBL;
                    end
                    A_SB_LO: begin
                        if (cfg_open) begin
                            sb_entry_reg[`RNV_FTL_SBE_VPC]   <= wdata[`RNV_FTL_SBE_VPC];
                            sb_entry_reg[`RNV_FTL_SBE_STATE] <= wdata[`RNV_FTL_SBE_STATE];
                            sb_entry_reg[`RNV_FTL_SBE_MAP]   <= wdata[`RNV_FTL_SBE_MAP];
                        end
                    end
                    A_SB_HI: begin
                        if (cfg_open) begin
                            sb_entry_reg[63:32] <= wdata;
                            tbl_valid_reg       <= 1'b1;
                            tbl_write_reg       <= 1'b1;
                            bvalid_reg          <= 1'b0;
                            wait_reg            <= W_TBL;
                        end
                    end
                    A_FREE_PUSH: begin
                        if (cfg_open) begin
                            push_valid_reg <= 1'b1;
                            push_sb_reg    <= wdata[SB_W-1:0];
                            bvalid_reg     <= 1'b0;
                            wait_reg       <= W_PUSH;
                        end
                    end
                    A_ROP_LPN: begin
                        rop_lpn_reg <= wdata[`RNV_FTL_LPN_W-1:0];
                    end
                    A_ROP_COUNT: begin
                        rop_count_reg <= wdata[`RNV_FTL_LPN_W:0];
                    end
                    A_ROP_CMD: begin
                        if (!rop_busy_reg && rop_cmd_ok) begin
                            rop_op_reg      <= rop_cmd_op;
                            rop_refused_reg <= rop_bad;
                            rop_failed_reg  <= 1'b0;
                            if (rop_bad) begin
                                irq_rop_reg <= 1'b1;
                            end else begin
                                rop_valid_reg <= 1'b1;
                                rop_busy_reg  <= 1'b1;
                            end
                        end
                    end
                    A_GCOP_ADDR_LO: begin
                        gcop_addr_reg[19:0] <= wdata[31:12];
                    end
                    A_GCOP_ADDR_HI: begin
                        gcop_addr_reg[PAGE_W-1:20] <= wdata;
                    end
                    A_GCOP_TARGET: begin
                        gcop_target_reg <= wdata[`RNV_FTL_PPN_W-1:0];
                    end
                    A_GCOP_UNITS: begin
                        gcop_units_reg <= wdata[`RNV_FTL_UNITS_PER_PAGE-1:0];
                    end
                    A_GCOP_NAME: begin
                        gcop_name_reg <= wdata;
                    end
                    A_GCOP_CMD: begin
                        if (!gcop_busy_reg && gcop_cmd_ok) begin
                            gcop_cmd_reg  <= gcop_cmd_op;
                            gcop_busy_reg <= 1'b1;
                            tbl_valid_reg <= 1'b1;
                            tbl_write_reg <= 1'b0;
                            tbl_check_reg <= 1'b1;
                            bvalid_reg    <= 1'b0;
                            wait_reg      <= W_CHECK;
                        end
                    end
                    A_FLUSH_ALL: begin
                        if (wdata[0] && !flush_busy_reg) begin
                            fall_valid_reg <= 1'b1;
                            flush_busy_reg <= 1'b1;
                        end
                    end
                    default: begin
                    end
                endcase
            end
        end
    end

    // Count units, erases and failures
    reg [2:0] evt_prog_fails;
    reg [2:0] evt_erase_fails;
    reg [2:0] evt_uncorr;
    integer i;

    always @(*) begin
        evt_prog_fails  = 3'd0;
        evt_erase_fails = 3'd0;
        evt_uncorr      = 3'd0;
        for (i = 0; i < SOURCES; i = i + 1) begin
            if (evt_valid[i]) begin
                if (evt_type[i*`RNV_FTL_EVT_W+:`RNV_FTL_EVT_W] == `RNV_FTL_EVT_PROG_FAIL) begin
                    evt_prog_fails = evt_prog_fails + 3'd1;
                end
                if (evt_type[i*`RNV_FTL_EVT_W+:`RNV_FTL_EVT_W] == `RNV_FTL_EVT_ERASE_FAIL) begin
                    evt_erase_fails = evt_erase_fails + 3'd1;
                end
                if ((evt_type[i*`RNV_FTL_EVT_W+:`RNV_FTL_EVT_W] >= `RNV_FTL_EVT_HOST_UNCORR) &&
                    (evt_type[i*`RNV_FTL_EVT_W+:`RNV_FTL_EVT_W] <= `RNV_FTL_EVT_META_LOST)) begin
                    evt_uncorr = evt_uncorr + 3'd1;
                end
            end
        end
    end

    // Register the unit pulses first, because their senders gate them with rst,
    // which would otherwise run down the 48-bit carry chains
    reg [3:0] unit_pulse_reg;

    always @(posedge clk) begin
        if (rst) begin
            unit_pulse_reg <= 4'd0;
        end else begin
            unit_pulse_reg <= {cnt_map_unit, cnt_gc_unit, cnt_host_write, cnt_host_read};
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            cnt_read_reg        <= {UCNT_W{1'b0}};
            cnt_write_reg       <= {UCNT_W{1'b0}};
            cnt_gc_reg          <= {UCNT_W{1'b0}};
            cnt_map_reg         <= {UCNT_W{1'b0}};
            cnt_erases_reg      <= {FCNT_W{1'b0}};
            cnt_prog_fails_reg  <= {FCNT_W{1'b0}};
            cnt_erase_fails_reg <= {FCNT_W{1'b0}};
            cnt_uncorr_reg      <= {FCNT_W{1'b0}};
        end else begin
            cnt_read_reg        <= cnt_read_reg + {{(UCNT_W - 1) {1'b0}}, unit_pulse_reg[0]};
            cnt_write_reg       <= cnt_write_reg + {{(UCNT_W - 1) {1'b0}}, unit_pulse_reg[1]};
            cnt_gc_reg          <= cnt_gc_reg + {{(UCNT_W - 1) {1'b0}}, unit_pulse_reg[2]};
            cnt_map_reg         <= cnt_map_reg + {{(UCNT_W - 1) {1'b0}}, unit_pulse_reg[3]};
            cnt_erases_reg      <= cnt_erases_reg + {{(FCNT_W - 1) {1'b0}}, cnt_erase};
            cnt_prog_fails_reg  <= cnt_prog_fails_reg + {{(FCNT_W - 3) {1'b0}}, evt_prog_fails};
            cnt_erase_fails_reg <= cnt_erase_fails_reg + {{(FCNT_W - 3) {1'b0}}, evt_erase_fails};
            cnt_uncorr_reg      <= cnt_uncorr_reg + {{(FCNT_W - 3) {1'b0}}, evt_uncorr};
        end
    end

    rnv_ftl_regs_log #(
        .SOURCES(SOURCES)
    ) u_log (
        .clk       (clk),
        .rst       (rst),
        .evt_valid (evt_valid),
        .evt_type  (evt_type),
        .evt_value ({gc_evt_value, alloc_evt_value, mcache_evt_value, map_evt_value, cmd_evt_value}),
        .pop       (wr_en && (wr_word == A_EVT_POP) && evt_head_valid),
        .head_valid(evt_head_valid),
        .head_type (evt_head_type),
        .head_value(evt_head_value),
        .overflow  (evt_overflow)
    );

    // A raw read names one unit by the target's unit field
    wire [`RNV_FTL_UNITS_PER_PAGE-1:0] raw_read_unit = {{(`RNV_FTL_UNITS_PER_PAGE - 1) {1'b0}}, 1'b1} <<
        gcop_target_reg[`RNV_FTL_UNIT_W-1:0];

    // Interrupt status
    wire [4:0] irq_status = {map_fatal, irq_flush_reg, irq_gcop_reg, irq_rop_reg, evt_head_valid};

    always @(posedge clk) begin
        if (rst) begin
            fw_irq_reg <= 1'b0;
        end else begin
            fw_irq_reg <= ((irq_status & irq_enable_reg) != 5'b0);
        end
    end

    // Read mux
    reg [DW-1:0] rd_value;
    reg rd_latch;

    always @(*) begin
        rd_value = {DW{1'b0}};
        rd_latch = 1'b0;
        case (rd_word)
            A_CTRL: rd_value = {30'b0, ctrl_pause_reg, ctrl_enable_reg};
            A_STATUS: begin
                rd_value = {25'b0, flush_busy_reg, gc_active, read_only, map_fatal, all_idle, paused, enabled_reg};
            end
            A_IRQ_STATUS: rd_value = {27'b0, irq_status};
            A_IRQ_ENABLE: rd_value = {27'b0, irq_enable_reg};
            A_NS_CFG: rd_value = {28'b0, lbads_reg};
            A_CAPACITY: rd_value = {3'b0, capacity_reg};
            A_GEOMETRY: rd_value = {die_mask_reg, 4'b0, last_page_reg};
            A_GC_WM0: rd_value = {5'b0, wm_stop_reg, 5'b0, wm_start_reg};
            A_GC_WM1: rd_value = {5'b0, wm_reserve_reg, 5'b0, wm_urgent_reg};
            A_GC_CFG: rd_value = {27'b0, bucket_shift_reg};
            A_IDLE_TIME: rd_value = {16'b0, idle_time_reg};
            A_DIR_LO: rd_value = {dir_base_reg[19:0], 12'b0};
            A_DIR_HI: rd_value = dir_base_reg[PAGE_W-1:20];
            A_FTAB_LO: rd_value = {ftab_base_reg[19:0], 12'b0};
            A_FTAB_HI: rd_value = ftab_base_reg[PAGE_W-1:20];
            A_FRAME_LO: rd_value = {frame_base_reg[19:0], 12'b0};
            A_FRAME_HI: rd_value = frame_base_reg[PAGE_W-1:20];
            A_FRAMES: rd_value = {19'b0, frames_reg};
            A_SEQ_LO: begin
                rd_value = map_seq[DW-1:0];
                rd_latch = 1'b1;
            end
            A_SEQ_HI: rd_value = {16'b0, latch_reg};
            A_SB_SEL: rd_value = {22'b0, sb_sel_reg};
            A_SB_LO: rd_value = sb_entry_reg[31:0];
            A_SB_HI: rd_value = sb_entry_reg[63:32];
            A_FREE_COUNT: rd_value = {21'b0, free_count};
            A_ROP_LPN: rd_value = {4'b0, rop_lpn_reg};
            A_ROP_COUNT: rd_value = {3'b0, rop_count_reg};
            A_ROP_STATUS: rd_value = {29'b0, rop_failed_reg, rop_refused_reg, rop_busy_reg};
            A_ROP_SEQ_LO: begin
                rd_value = rop_seq_reg[DW-1:0];
                rd_latch = 1'b1;
            end
            A_ROP_SEQ_HI: rd_value = {16'b0, latch_reg};
            A_GCOP_ADDR_LO: rd_value = {gcop_addr_reg[19:0], 12'b0};
            A_GCOP_ADDR_HI: rd_value = gcop_addr_reg[PAGE_W-1:20];
            A_GCOP_TARGET: rd_value = {4'b0, gcop_target_reg};
            A_GCOP_UNITS: rd_value = {28'b0, gcop_units_reg};
            A_GCOP_NAME: rd_value = gcop_name_reg;
            A_GCOP_STATUS: rd_value = {24'b0, gcop_raw_mstat, gcop_raw_dstat, 1'b0, gcop_result_reg, gcop_busy_reg};
            A_GCOP_META0: rd_value = gcop_raw_meta[31:0];
            A_GCOP_META1: rd_value = gcop_raw_meta[63:32];
            A_GCOP_META2: rd_value = gcop_raw_meta[95:64];
            A_CNT_READ_LO: begin
                rd_value = cnt_read_reg[DW-1:0];
                rd_latch = 1'b1;
            end
            A_CNT_READ_HI: rd_value = {16'b0, latch_reg};
            A_CNT_WRITE_LO: begin
                rd_value = cnt_write_reg[DW-1:0];
                rd_latch = 1'b1;
            end
            A_CNT_WRITE_HI: rd_value = {16'b0, latch_reg};
            A_CNT_GC_LO: begin
                rd_value = cnt_gc_reg[DW-1:0];
                rd_latch = 1'b1;
            end
            A_CNT_GC_HI: rd_value = {16'b0, latch_reg};
            A_CNT_MAP_LO: begin
                rd_value = cnt_map_reg[DW-1:0];
                rd_latch = 1'b1;
            end
            A_CNT_MAP_HI: rd_value = {16'b0, latch_reg};
            A_CNT_ERASES: rd_value = cnt_erases_reg;
            A_CNT_PROG_FAILS: rd_value = cnt_prog_fails_reg;
            A_CNT_ERASE_FAILS: rd_value = cnt_erase_fails_reg;
            A_CNT_UNCORR: rd_value = cnt_uncorr_reg;
            A_EVT_HEAD: rd_value = {evt_head_valid, evt_overflow, 26'b0, evt_head_valid ? evt_head_type : 4'b0};
            A_EVT_VALUE: rd_value = evt_head_valid ? evt_head_value : {DW{1'b0}};
            default: rd_value = {DW{1'b0}};
        endcase
    end

    // High dword of the live 48-bit registers
    reg [SEQ_W-DW-1:0] latch_value;

    always @(*) begin
        case (rd_word)
            A_SEQ_LO: latch_value = map_seq[SEQ_W-1:DW];
            A_ROP_SEQ_LO: latch_value = rop_seq_reg[SEQ_W-1:DW];
            A_CNT_READ_LO: latch_value = cnt_read_reg[SEQ_W-1:DW];
            A_CNT_WRITE_LO: latch_value = cnt_write_reg[SEQ_W-1:DW];
            A_CNT_GC_LO: latch_value = cnt_gc_reg[SEQ_W-1:DW];
            default: latch_value = cnt_map_reg[SEQ_W-1:DW];
        endcase
    end

    // Answer reads
    always @(posedge clk) begin
        if (rst) begin
            rvalid_reg <= 1'b0;
            rdata_reg  <= {DW{1'b0}};
            latch_reg  <= {(SEQ_W - DW) {1'b0}};
        end else begin
            if (rvalid_reg && s_fw_rready) begin
                rvalid_reg <= 1'b0;
            end
            if (rd_fire) begin
                rvalid_reg <= 1'b1;
                rdata_reg  <= rd_value;
                if (rd_latch) begin
                    latch_reg <= latch_value;
                end
            end
        end
    end

    assign s_fw_awready     = wr_fire;
    assign s_fw_wready      = wr_fire;
    assign s_fw_bresp       = 2'b00;
    assign s_fw_bvalid      = live && bvalid_reg;
    assign s_fw_arready     = rd_fire;
    assign s_fw_rdata       = rdata_reg;
    assign s_fw_rresp       = 2'b00;
    assign s_fw_rvalid      = live && rvalid_reg;
    assign fw_irq           = fw_irq_reg;

    assign cfg_enable       = ctrl_enable_reg;
    assign cfg_pause        = ctrl_pause_reg;
    assign cfg_lbads        = lbads_reg;
    assign cfg_capacity     = capacity_reg;
    assign cfg_last_page    = last_page_reg;
    assign cfg_die_mask     = die_mask_reg;
    assign cfg_wm_start     = wm_start_reg;
    assign cfg_wm_stop      = wm_stop_reg;
    assign cfg_wm_urgent    = wm_urgent_reg;
    assign cfg_wm_reserve   = wm_reserve_reg;
    assign cfg_bucket_shift = bucket_shift_reg;
    assign cfg_idle_time    = idle_time_reg;
    assign cfg_dir_base     = dir_base_reg;
    assign cfg_ftab_base    = ftab_base_reg;
    assign cfg_frame_base   = frame_base_reg;
    assign cfg_frames       = frames_reg;
    assign cfg_seq_load     = live && seq_load_reg;
    assign cfg_seq_value    = {seq_hi_reg, seq_lo_reg};

    assign rop_req_valid    = live && rop_valid_reg;
    assign rop_req_op       = rop_op_reg;
    assign rop_req_lpn      = rop_lpn_reg;
    assign rop_req_count    = rop_count_reg;

    assign fall_req_valid   = live && fall_valid_reg;

    assign tbl_req_valid    = live && tbl_valid_reg;
    assign tbl_req_write    = tbl_write_reg;
    assign tbl_req_sb       = tbl_check_reg ? gcop_target_reg[`RNV_FTL_PPN_SB_LSB+:SB_W] : sb_sel_reg;
    assign tbl_req_entry    = sb_entry_reg;
    assign free_push_valid  = live && push_valid_reg;
    assign free_push_sb     = push_sb_reg;

    assign gcop_req_valid   = live && gcop_valid_reg;
    assign gcop_req_cmd     = gcop_cmd_reg;
    assign gcop_req_page    = gcop_target_reg[`RNV_FTL_PPN_W-1:`RNV_FTL_UNIT_W];
    assign gcop_req_units   = (gcop_cmd_reg == `RNV_FTL_GCOP_RAW_READ) ? raw_read_unit : gcop_units_reg;
    assign gcop_req_addr    = gcop_addr_reg;
    assign gcop_req_name    = gcop_name_reg;

endmodule
