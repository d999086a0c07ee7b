// PRP walker
`include "rnv_defs.vh"

module rnv_prp (
    input wire        clk,
    input wire        rst,
    input wire        ctl_clear,
    input wire        ctl_stop,
    input wire [ 3:0] cfg_lbads,
    input wire [31:0] cfg_nn,

    // Dispatch
    input  wire                    disp_valid,
    output wire                    disp_ready,
    input  wire [  `RNV_TAG_W-1:0] disp_tag,
    input  wire [`RNV_CLASS_W-1:0] disp_class,

    // List path state
    output wire prp_list_done,
    output wire prp_slot_free,
    output wire prp_write_slot_ok,

    // Command store access
    output wire                   prp_cmd_req_valid,
    input  wire                   prp_cmd_req_ready,
    output wire [   `RNV_TAG_W:0] prp_cmd_req_addr,
    output wire                   prp_cmd_req_write,
    output wire [`RNV_LANE_W-1:0] prp_cmd_req_lane,
    output wire [           63:0] prp_cmd_req_wdata,
    input  wire                   prp_cmd_rsp_valid,
    input  wire [`RNV_DATA_W-1:0] prp_cmd_rsp_data,

    // Tag table
    output wire                   ttw_valid,
    input  wire                   ttw_ready,
    output wire [ `RNV_TAG_W-1:0] ttw_tag,
    output wire [ `RNV_LEN_W-1:0] ttw_len,
    output wire [            2:0] ttw_unit_offset,
    output wire [`RNV_SLOT_W-1:0] ttw_slot,
    output wire                   ttw_slot_valid,
    output wire                   ttw_write,
    output wire                   ttr_req_valid,
    input  wire                   ttr_req_ready,
    output wire [ `RNV_TAG_W-1:0] ttr_req_tag,
    input  wire                   ttr_rsp_valid,
    input  wire [ `RNV_LEN_W-1:0] ttr_rsp_len,
    input  wire [`RNV_SLOT_W-1:0] ttr_rsp_slot,
    input  wire                   ttr_rsp_slot_valid,
    input  wire                   ttr_rsp_write,
    input  wire [            2:0] ttr_rsp_unit_offset,

    // Rejection
    output wire                     rej_valid,
    input  wire                     rej_ready,
    output wire [   `RNV_TAG_W-1:0] rej_tag,
    output wire [`RNV_STATUS_W-1:0] rej_status,

    // List reads
    output wire                      list_ar_valid,
    input  wire                      list_ar_ready,
    output wire [   `RNV_ADDR_W-1:0] list_ar_addr,
    output wire [`RNV_AXI_LEN_W-1:0] list_ar_len,
    input  wire                      list_r_valid,
    output wire                      list_r_ready,
    input  wire [   `RNV_DATA_W-1:0] list_r_data,
    input  wire [               1:0] list_r_resp,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beats are counted per burst, so RLAST is only checked by the assertions.
    input  wire                      list_r_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // Media command
    output wire                  m_media_cmd_valid,
    input  wire                  m_media_cmd_ready,
    output wire [`RNV_TAG_W-1:0] m_media_cmd_tag,
    output wire [`RNV_OPC_W-1:0] m_media_cmd_opcode,
    output wire [          31:0] m_media_cmd_nsid,
    output wire [          63:0] m_media_cmd_slba,
    output wire [          31:0] m_media_cmd_cdw12,
    output wire [          31:0] m_media_cmd_cdw13,
    output wire [          31:0] m_media_cmd_cdw14,
    output wire [          31:0] m_media_cmd_cdw15,
    output wire [`RNV_LEN_W-1:0] m_media_cmd_len,

    // Write start and media accept
    output wire                  h2m_cmd_valid,
    output wire [`RNV_TAG_W-1:0] h2m_cmd_tag,
    output wire                  media_acc_valid,
    output wire [`RNV_TAG_W-1:0] media_acc_tag,

    // Chunk resolution
    input  wire                      h2m_res_req_valid,
    output wire                      h2m_res_req_ready,
    input  wire [    `RNV_TAG_W-1:0] h2m_res_req_tag,
    input  wire [  `RNV_CHUNK_W-1:0] h2m_res_req_chunk,
    output wire                      h2m_res_rsp_valid,
    output wire                      h2m_res_rsp_err,
    output wire                      h2m_res_rsp_last,
    output wire [   `RNV_ADDR_W-1:0] h2m_res_rsp_addr0,
    output wire [`RNV_SEG_LEN_W-1:0] h2m_res_rsp_len0,
    output wire [   `RNV_ADDR_W-1:0] h2m_res_rsp_addr1,
    output wire [`RNV_SEG_LEN_W-1:0] h2m_res_rsp_len1,
    input  wire                      m2h_res_req_valid,
    output wire                      m2h_res_req_ready,
    input  wire [    `RNV_TAG_W-1:0] m2h_res_req_tag,
    input  wire [  `RNV_CHUNK_W-1:0] m2h_res_req_chunk,
    output wire                      m2h_res_rsp_valid,
    output wire                      m2h_res_rsp_err,
    output wire                      m2h_res_rsp_last,
    output wire [   `RNV_ADDR_W-1:0] m2h_res_rsp_addr0,
    output wire [`RNV_SEG_LEN_W-1:0] m2h_res_rsp_len0,
    output wire [   `RNV_ADDR_W-1:0] m2h_res_rsp_addr1,
    output wire [`RNV_SEG_LEN_W-1:0] m2h_res_rsp_len1,

    // Tag release
    input wire                  tag_free_valid,
    input wire [`RNV_TAG_W-1:0] tag_free_tag
);

    localparam [1:0] CLIENT_RES = 2'd0;
    localparam [1:0] CLIENT_ISSUE = 2'd1;
    localparam [1:0] CLIENT_LIST = 2'd2;
    localparam [1:0] CLIENT_CHECK = 2'd3;

    localparam [`RNV_OPC_W-1:0] OPC_WRITE = `RNV_OPC_WRITE;

    localparam SRC_CHECK = 1'b0;
    localparam SRC_LIST = 1'b1;

    localparam POOL_ADDR_W = `RNV_SLOT_W + 5;
    localparam POOL_DEPTH = `RNV_NUM_SLOTS * `RNV_LIST_ENTRIES;

    reg live_reg;

    // Keep every ready low until the cycle after reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Check stage token
    wire                                 tok_valid;
    wire                                 tok_take;
    wire [               `RNV_TAG_W-1:0] tok_tag;
    wire [         `RNV_MEDIA_OPC_W-1:0] tok_opcode;
    wire [                         31:0] tok_nsid;
    wire [               `RNV_LEN_W-1:0] tok_len;
    wire                                 tok_reject;
    wire [            `RNV_STATUS_W-1:0] tok_status;
    wire                                 tok_listed;
    wire                                 tok_list;
    wire                                 tok_short;
    wire [                          5:0] tok_entries;
    wire [              `RNV_ADDR_W-4:0] tok_list_qword;
    wire [                          2:0] tok_unit_offset;

    // List holder
    wire                                 list_idle;
    wire                                 list_ready_valid;
    wire                                 list_ready_take;
    wire                                 list_fail_valid;
    wire                                 list_fail_take;
    wire [               `RNV_TAG_W-1:0] list_tag;
    wire [               `RNV_LEN_W-1:0] list_len;
    wire [                          2:0] list_unit_offset;
    wire                                 list_write;
    wire [              `RNV_SLOT_W-1:0] list_slot;
    wire                                 list_slot_valid;
    wire [            `RNV_STATUS_W-1:0] list_status;

    // Issue stage
    wire                                 plain_take;
    wire                                 issue_listed;

    // Slot state
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the bound checker.
    wire [           `RNV_NUM_SLOTS-1:0] slot_busy;
    wire [           `RNV_NUM_SLOTS-1:0] slot_write;
    wire [`RNV_NUM_SLOTS*`RNV_TAG_W-1:0] slot_owner_flat;
    wire                                 slot_alloc;
    wire [              `RNV_SLOT_W-1:0] slot_alloc_idx;
    wire [                          4:0] list_beats_out;
    wire                                 list_stage_busy;
    /* verilator lint_on UNUSEDSIGNAL */

    // Command store clients
    wire                                 res_cmd_req;
    wire [                 `RNV_TAG_W:0] res_cmd_addr;
    wire                                 issue_cmd_req;
    wire [                 `RNV_TAG_W:0] issue_cmd_addr;
    wire                                 list_cmd_req;
    wire [                 `RNV_TAG_W:0] list_cmd_addr;
    wire                                 check_cmd_req;
    wire [                 `RNV_TAG_W:0] check_cmd_addr;

    // Pool clients
    wire                                 res_pool_rd;
    wire [              POOL_ADDR_W-1:0] res_pool_addr;
    wire                                 list_pool_wr;
    wire [              POOL_ADDR_W-1:0] list_pool_addr;
    wire [                         63:0] list_pool_data;
    wire [                         63:0] pool_rdata;

    // Shared resolution response
    wire                                 res_rsp_err;
    wire                                 res_rsp_last;
    wire [              `RNV_ADDR_W-1:0] res_rsp_addr0;
    wire [           `RNV_SEG_LEN_W-1:0] res_rsp_len0;
    wire [              `RNV_ADDR_W-1:0] res_rsp_addr1;
    wire [           `RNV_SEG_LEN_W-1:0] res_rsp_len1;

    // Arbitrate the command store port, one request in flight
    reg                                  cmd_busy_reg;
    reg  [                          1:0] cmd_owner_reg;
    reg                                  cmd_lock_reg;
    reg  [                          1:0] cmd_lock_client_reg;
    reg                                  cmd_discard_reg;
    reg  [                          1:0] cmd_pick;
    reg  [                 `RNV_TAG_W:0] cmd_pick_addr;

    // Hold back a lane write not yet shown at the port while stopped
    wire                                 list_cmd_ask = list_cmd_req && !ctl_stop;

    always @(*) begin
        if (cmd_lock_reg) begin
            cmd_pick = cmd_lock_client_reg;
        end else if (res_cmd_req) begin
            cmd_pick = CLIENT_RES;
        end else if (issue_cmd_req) begin
            cmd_pick = CLIENT_ISSUE;
        end else if (list_cmd_ask) begin
            cmd_pick = CLIENT_LIST;
        end else begin
            cmd_pick = CLIENT_CHECK;
        end
        case (cmd_pick)
            CLIENT_RES:   cmd_pick_addr = res_cmd_addr;
            CLIENT_ISSUE: cmd_pick_addr = issue_cmd_addr;
            CLIENT_LIST:  cmd_pick_addr = list_cmd_addr;
            default:      cmd_pick_addr = check_cmd_addr;
        endcase
    end

    wire cmd_any = cmd_lock_reg || res_cmd_req || issue_cmd_req || list_cmd_ask || check_cmd_req;
    wire cmd_take = prp_cmd_req_valid && prp_cmd_req_ready;
    wire cmd_rsp = prp_cmd_rsp_valid && cmd_busy_reg && !cmd_discard_reg;

    assign prp_cmd_req_valid = live_reg && !cmd_busy_reg && !cmd_discard_reg && cmd_any;
    assign prp_cmd_req_addr  = cmd_pick_addr;
    assign prp_cmd_req_write = (cmd_pick == CLIENT_LIST);

    wire res_cmd_gnt = cmd_take && (cmd_pick == CLIENT_RES);
    wire issue_cmd_gnt = cmd_take && (cmd_pick == CLIENT_ISSUE);
    wire list_cmd_gnt = cmd_take && (cmd_pick == CLIENT_LIST);
    wire check_cmd_gnt = cmd_take && (cmd_pick == CLIENT_CHECK);
    wire res_cmd_rsp = cmd_rsp && (cmd_owner_reg == CLIENT_RES);
    wire issue_cmd_rsp = cmd_rsp && (cmd_owner_reg == CLIENT_ISSUE);
    wire list_cmd_rsp = cmd_rsp && (cmd_owner_reg == CLIENT_LIST);
    wire check_cmd_rsp = cmd_rsp && (cmd_owner_reg == CLIENT_CHECK);

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            cmd_busy_reg <= 1'b0;
            cmd_lock_reg <= 1'b0;
            // A request accepted before the clear still answers, so drop that answer.
            cmd_discard_reg <= !rst && (((cmd_busy_reg || cmd_discard_reg) && !prp_cmd_rsp_valid) || cmd_take);
        end else begin
            if (cmd_take) begin
                cmd_busy_reg  <= 1'b1;
                cmd_owner_reg <= cmd_pick;
                cmd_lock_reg  <= 1'b0;
            end else if (prp_cmd_req_valid) begin
                cmd_lock_reg        <= 1'b1;
                cmd_lock_client_reg <= cmd_pick;
            end
            if (prp_cmd_rsp_valid) begin
                cmd_busy_reg    <= 1'b0;
                cmd_discard_reg <= 1'b0;
            end
        end
    end

    // Route the check stage token
    wire list_start = live_reg && !ctl_stop && tok_valid && !tok_reject && tok_list && list_idle;
    wire plain_valid = tok_valid && !tok_reject && !tok_list;

    // Rejection register, check stage or list holder
    // The list holder is preferred. Each source keeps its one rejection until the
    // tracker takes it, so neither waits behind more than one of the other.
    reg  rej_valid_reg;
    reg  rej_src_reg;
    wire check_rej = tok_valid && tok_reject;
    wire rej_load = live_reg && !ctl_stop && !rej_valid_reg && (check_rej || list_fail_valid);
    wire rej_take = rej_valid_reg && rej_ready;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            rej_valid_reg <= 1'b0;
        end else begin
            if (rej_load) begin
                rej_valid_reg <= 1'b1;
            end
            if (rej_take) begin
                rej_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (rej_load) begin
            rej_src_reg <= list_fail_valid;
        end
    end

    assign rej_valid      = rej_valid_reg;
    assign rej_tag        = (rej_src_reg == SRC_LIST) ? list_tag : tok_tag;
    assign rej_status     = (rej_src_reg == SRC_LIST) ? list_status : tok_status;
    assign tok_take       = list_start || plain_take || (rej_take && (rej_src_reg == SRC_CHECK));
    assign list_fail_take = rej_take && (rej_src_reg == SRC_LIST);

    // Media accept, Write start and the list credit
    wire media_take = m_media_cmd_valid && m_media_cmd_ready;
    reg  list_done_reg;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            list_done_reg <= 1'b0;
        end else begin
            list_done_reg <= (media_take && issue_listed)
                || (rej_take && ((rej_src_reg == SRC_LIST) || tok_listed));
        end
    end

    assign prp_list_done   = list_done_reg;
    assign media_acc_valid = media_take;
    assign media_acc_tag   = m_media_cmd_tag;
    assign h2m_cmd_valid   = media_take && (m_media_cmd_opcode == OPC_WRITE);
    assign h2m_cmd_tag     = m_media_cmd_tag;

    // List pool, resolution reads first
    wire list_pool_gnt = !res_pool_rd;
    wire pool_ce = res_pool_rd || list_pool_wr;
    wire pool_we = list_pool_wr && list_pool_gnt;

    rnv_ram_sp #(
        .DEPTH (POOL_DEPTH),
        .WIDTH (64),
        .ADDR_W(POOL_ADDR_W)
    ) u_pool (
        .clk  (clk),
        .ce   (pool_ce),
        .we   (pool_we),
        .addr (res_pool_rd ? res_pool_addr : list_pool_addr),
        .wdata(list_pool_data),
        .rdata(pool_rdata)
    );

    // Command check
    rnv_prp_check u_check (
        .clk            (clk),
        .rst            (rst),
        .clear          (ctl_clear),
        .live           (live_reg),
        .ctl_stop       (ctl_stop),
        .cfg_lbads      (cfg_lbads),
        .cfg_nn         (cfg_nn),
        .disp_valid     (disp_valid),
        .disp_ready     (disp_ready),
        .disp_tag       (disp_tag),
        .disp_class     (disp_class),
        .cmd_req        (check_cmd_req),
        .cmd_addr       (check_cmd_addr),
        .cmd_gnt        (check_cmd_gnt),
        .cmd_rsp_valid  (check_cmd_rsp),
        .cmd_rsp_data   (prp_cmd_rsp_data),
        .tok_valid      (tok_valid),
        .tok_take       (tok_take),
        .tok_tag        (tok_tag),
        .tok_opcode     (tok_opcode),
        .tok_nsid       (tok_nsid),
        .tok_len        (tok_len),
        .tok_reject     (tok_reject),
        .tok_status     (tok_status),
        .tok_listed     (tok_listed),
        .tok_list       (tok_list),
        .tok_short      (tok_short),
        .tok_entries    (tok_entries),
        .tok_list_qword (tok_list_qword),
        .tok_unit_offset(tok_unit_offset)
    );

    // List holder, fetch and slots
    rnv_prp_list u_list (
        .clk              (clk),
        .rst              (rst),
        .clear            (ctl_clear),
        .live             (live_reg),
        .ctl_stop         (ctl_stop),
        .start_valid      (list_start),
        .start_tag        (tok_tag),
        .start_len        (tok_len),
        .start_write      (tok_opcode == OPC_WRITE[`RNV_MEDIA_OPC_W-1:0]),
        .start_short      (tok_short),
        .start_entries    (tok_entries),
        .start_qword      (tok_list_qword),
        .start_unit_offset(tok_unit_offset),
        .idle             (list_idle),
        .ready_valid      (list_ready_valid),
        .ready_take       (list_ready_take),
        .fail_valid       (list_fail_valid),
        .fail_take        (list_fail_take),
        .hold_tag         (list_tag),
        .hold_len         (list_len),
        .hold_unit_offset (list_unit_offset),
        .hold_write       (list_write),
        .hold_slot        (list_slot),
        .hold_slot_valid  (list_slot_valid),
        .hold_status      (list_status),
        .list_ar_valid    (list_ar_valid),
        .list_ar_ready    (list_ar_ready),
        .list_ar_addr     (list_ar_addr),
        .list_ar_len      (list_ar_len),
        .list_r_valid     (list_r_valid),
        .list_r_ready     (list_r_ready),
        .list_r_data      (list_r_data),
        .list_r_resp      (list_r_resp),
        .pool_wr_req      (list_pool_wr),
        .pool_wr_gnt      (list_pool_gnt),
        .pool_wr_addr     (list_pool_addr),
        .pool_wr_data     (list_pool_data),
        .lane_req         (list_cmd_req),
        .lane_addr        (list_cmd_addr),
        .lane_idx         (prp_cmd_req_lane),
        .lane_data        (prp_cmd_req_wdata),
        .lane_gnt         (list_cmd_gnt),
        .lane_rsp         (list_cmd_rsp),
        .tag_free_valid   (tag_free_valid),
        .tag_free_tag     (tag_free_tag),
        .slot_free        (prp_slot_free),
        .write_slot_ok    (prp_write_slot_ok),
        .slot_busy        (slot_busy),
        .slot_write       (slot_write),
        .slot_owner_flat  (slot_owner_flat),
        .slot_alloc       (slot_alloc),
        .slot_alloc_idx   (slot_alloc_idx),
        .beats_out        (list_beats_out),
        .stage_busy       (list_stage_busy)
    );

    // Media issue
    rnv_prp_issue u_issue (
        .clk               (clk),
        .rst               (rst),
        .clear             (ctl_clear),
        .live              (live_reg),
        .ctl_stop          (ctl_stop),
        .plain_valid       (plain_valid),
        .plain_take        (plain_take),
        .plain_tag         (tok_tag),
        .plain_opcode      (tok_opcode),
        .plain_nsid        (tok_nsid),
        .plain_len         (tok_len),
        .plain_unit_offset (tok_unit_offset),
        .listed_valid      (list_ready_valid),
        .listed_take       (list_ready_take),
        .listed_tag        (list_tag),
        .listed_len        (list_len),
        .listed_unit_offset(list_unit_offset),
        .listed_write      (list_write),
        .listed_slot       (list_slot),
        .listed_slot_valid (list_slot_valid),
        .cmd_req           (issue_cmd_req),
        .cmd_addr          (issue_cmd_addr),
        .cmd_gnt           (issue_cmd_gnt),
        .cmd_rsp_valid     (issue_cmd_rsp),
        .cmd_rsp_data      (prp_cmd_rsp_data),
        .ttw_valid         (ttw_valid),
        .ttw_ready         (ttw_ready),
        .ttw_tag           (ttw_tag),
        .ttw_len           (ttw_len),
        .ttw_unit_offset   (ttw_unit_offset),
        .ttw_slot          (ttw_slot),
        .ttw_slot_valid    (ttw_slot_valid),
        .ttw_write         (ttw_write),
        .issue_listed      (issue_listed),
        .m_media_cmd_valid (m_media_cmd_valid),
        .m_media_cmd_ready (m_media_cmd_ready),
        .m_media_cmd_tag   (m_media_cmd_tag),
        .m_media_cmd_opcode(m_media_cmd_opcode),
        .m_media_cmd_nsid  (m_media_cmd_nsid),
        .m_media_cmd_slba  (m_media_cmd_slba),
        .m_media_cmd_cdw12 (m_media_cmd_cdw12),
        .m_media_cmd_cdw13 (m_media_cmd_cdw13),
        .m_media_cmd_cdw14 (m_media_cmd_cdw14),
        .m_media_cmd_cdw15 (m_media_cmd_cdw15),
        .m_media_cmd_len   (m_media_cmd_len)
    );

    // Chunk resolution
    rnv_prp_res u_res (
        .clk                (clk),
        .rst                (rst),
        .clear              (ctl_clear),
        .live               (live_reg),
        .h2m_res_req_valid  (h2m_res_req_valid),
        .h2m_res_req_ready  (h2m_res_req_ready),
        .h2m_res_req_tag    (h2m_res_req_tag),
        .h2m_res_req_chunk  (h2m_res_req_chunk),
        .h2m_res_rsp_valid  (h2m_res_rsp_valid),
        .m2h_res_req_valid  (m2h_res_req_valid),
        .m2h_res_req_ready  (m2h_res_req_ready),
        .m2h_res_req_tag    (m2h_res_req_tag),
        .m2h_res_req_chunk  (m2h_res_req_chunk),
        .m2h_res_rsp_valid  (m2h_res_rsp_valid),
        .rsp_err            (res_rsp_err),
        .rsp_last           (res_rsp_last),
        .rsp_addr0          (res_rsp_addr0),
        .rsp_len0           (res_rsp_len0),
        .rsp_addr1          (res_rsp_addr1),
        .rsp_len1           (res_rsp_len1),
        .ttr_req_valid      (ttr_req_valid),
        .ttr_req_ready      (ttr_req_ready),
        .ttr_req_tag        (ttr_req_tag),
        .ttr_rsp_valid      (ttr_rsp_valid),
        .ttr_rsp_len        (ttr_rsp_len),
        .ttr_rsp_slot       (ttr_rsp_slot),
        .ttr_rsp_slot_valid (ttr_rsp_slot_valid),
        .ttr_rsp_write      (ttr_rsp_write),
        .ttr_rsp_unit_offset(ttr_rsp_unit_offset),
        .cmd_req            (res_cmd_req),
        .cmd_addr           (res_cmd_addr),
        .cmd_gnt            (res_cmd_gnt),
        .cmd_rsp_valid      (res_cmd_rsp),
        .cmd_rsp_data       (prp_cmd_rsp_data),
        .pool_rd            (res_pool_rd),
        .pool_rd_addr       (res_pool_addr),
        .pool_rdata         (pool_rdata)
    );

    assign h2m_res_rsp_err   = res_rsp_err;
    assign h2m_res_rsp_last  = res_rsp_last;
    assign h2m_res_rsp_addr0 = res_rsp_addr0;
    assign h2m_res_rsp_len0  = res_rsp_len0;
    assign h2m_res_rsp_addr1 = res_rsp_addr1;
    assign h2m_res_rsp_len1  = res_rsp_len1;
    assign m2h_res_rsp_err   = res_rsp_err;
    assign m2h_res_rsp_last  = res_rsp_last;
    assign m2h_res_rsp_addr0 = res_rsp_addr0;
    assign m2h_res_rsp_len0  = res_rsp_len0;
    assign m2h_res_rsp_addr1 = res_rsp_addr1;
    assign m2h_res_rsp_len1  = res_rsp_len1;

endmodule
