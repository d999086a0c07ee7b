// Firmware registers, mailbox, posts and event log
`include "rnv_defs.vh"

module rnv_fw_regs (
    input wire clk,
    input wire rst,

    // Firmware registers
    input  wire [   `RNV_FW_ADDR_W-1:0] s_fw_awaddr,
    input  wire                         s_fw_awvalid,
    output wire                         s_fw_awready,
    input  wire [  `RNV_REG_DATA_W-1:0] s_fw_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0] s_fw_wstrb,
    input  wire                         s_fw_wvalid,
    output wire                         s_fw_wready,
    output wire [                  1:0] s_fw_bresp,
    output wire                         s_fw_bvalid,
    input  wire                         s_fw_bready,
    input  wire [   `RNV_FW_ADDR_W-1:0] s_fw_araddr,
    input  wire                         s_fw_arvalid,
    output wire                         s_fw_arready,
    output wire [  `RNV_REG_DATA_W-1:0] s_fw_rdata,
    output wire [                  1:0] s_fw_rresp,
    output wire                         s_fw_rvalid,
    input  wire                         s_fw_rready,
    output wire                         fw_irq,

    // Controller status
    input  wire       cc_en,
    input  wire       csts_rdy,
    input  wire       csts_cfs,
    input  wire [1:0] csts_shst,
    input  wire [1:0] state,
    input  wire       ctl_clear,
    output wire       fw_enable_ack,
    output wire       fw_shutdown_done,
    output wire       fw_reset_ack,

    // Configuration
    output wire [                2:0] cfg_arb_burst,
    output wire [                3:0] cfg_lbads,
    output wire [               31:0] cfg_nn,
    output wire [                7:0] cfg_coal_thr,
    output wire [                7:0] cfg_coal_time,
    output wire [               15:0] cfg_tick_div,
    output wire [   `RNV_NUM_VEC-1:0] cfg_coal_disable,
    input  wire [`RNV_BUSY_CNT_W-1:0] busy_tags,

    // Mailbox
    input  wire                  mbx_valid,
    input  wire [`RNV_TAG_W-1:0] mbx_tag,
    input  wire [`RNV_QID_W-1:0] mbx_sqid,
    output wire                  mbx_pop,

    // Command store read
    output wire                   fw_cmd_req_valid,
    input  wire                   fw_cmd_req_ready,
    output wire [   `RNV_TAG_W:0] fw_cmd_req_addr,
    input  wire                   fw_cmd_rsp_valid,
    input  wire [`RNV_DATA_W-1:0] fw_cmd_rsp_data,

    // Firmware post
    output wire                     fwpost_valid,
    input  wire                     fwpost_ready,
    output wire [   `RNV_TAG_W-1:0] fwpost_tag,
    output wire [`RNV_STATUS_W-1:0] fwpost_status,
    output wire [             31:0] fwpost_dw0,
    output wire                     fwpost_deferred,
    input  wire                     fwpost_rsp_valid,
    input  wire                     fwpost_rsp_busy,

    // Firmware queue operation
    output wire                   fwq_valid,
    output wire [ `RNV_QOP_W-1:0] fwq_code,
    output wire [ `RNV_QID_W-1:0] fwq_qid,
    output wire [           15:0] fwq_value,
    output wire [`RNV_PAGE_W-1:0] fwq_base,
    output wire [ `RNV_QID_W-1:0] fwq_cqid,
    output wire [ `RNV_VEC_W-1:0] fwq_vector,
    output wire                   fwq_ien,
    input  wire                   fwq_done,
    input  wire [`RNV_QRES_W-1:0] fwq_status,

    // Event sources
    input wire                  seq_evt_valid,
    input wire [`RNV_EVT_W-1:0] seq_evt_type,
    input wire                  db_evt_valid,
    input wire                  db_evt_cq,
    input wire [`RNV_QID_W-1:0] db_evt_qid,
    input wire [           1:0] db_evt_reason,
    input wire [          15:0] db_evt_value,
    input wire                  fetch_fatal,
    input wire                  wr_fatal_valid,
    input wire                  wr_fatal_msix,
    input wire                  ftl_err_valid,
    input wire [`RNV_TAG_W-1:0] ftl_err_tag,
    input wire                  sq_del_done_valid,
    input wire [`RNV_QID_W-1:0] sq_del_done_qid
);

    // Register offsets
    localparam [11:0] OFF_FW_CTRL = 12'h000;
    localparam [11:0] OFF_FW_STATUS = 12'h004;
    localparam [11:0] OFF_FW_IRQ_STATUS = 12'h008;
    localparam [11:0] OFF_FW_IRQ_ENABLE = 12'h00C;
    localparam [11:0] OFF_NS_CFG = 12'h010;
    localparam [11:0] OFF_NN = 12'h014;
    localparam [11:0] OFF_ARB_CFG = 12'h018;
    localparam [11:0] OFF_COAL_CFG = 12'h01C;
    localparam [11:0] OFF_TICK_DIV = 12'h020;
    localparam [11:0] OFF_COAL_DIS0 = 12'h024;
    localparam [11:0] OFF_COAL_DIS1 = 12'h028;
    localparam [11:0] OFF_BUSY_TAGS = 12'h02C;
    localparam [11:0] OFF_MBX_HEAD = 12'h040;
    localparam [11:0] OFF_MBX_POP = 12'h044;
    localparam [11:0] OFF_CMD_SEL = 12'h048;
    localparam [11:0] OFF_POST_TAG = 12'h100;
    localparam [11:0] OFF_POST_STATUS = 12'h104;
    localparam [11:0] OFF_POST_DW0 = 12'h108;
    localparam [11:0] OFF_POST_GO = 12'h10C;
    localparam [11:0] OFF_POST_RESULT = 12'h110;
    localparam [11:0] OFF_QOP_BASE_LO = 12'h140;
    localparam [11:0] OFF_QOP_BASE_HI = 12'h144;
    localparam [11:0] OFF_QOP_ARG = 12'h148;
    localparam [11:0] OFF_QOP_CMD = 12'h14C;
    localparam [11:0] OFF_QOP_RESULT = 12'h150;
    localparam [11:0] OFF_EVT_HEAD = 12'h180;
    localparam [11:0] OFF_EVT_POP = 12'h184;

    // CMD_DW0..15 sit at 0x080..0x0BC
    localparam [5:0] CMD_DW_BLOCK = 6'h02;

    // Reset values
    localparam [3:0] LBADS_RESET = 4'd9;
    localparam [3:0] LBADS_MAX = 4'd12;
    localparam [31:0] NN_RESET = 32'd1;
    localparam [15:0] TICK_DIV_RESET = 16'd33299;

    // Firmware queue opcodes in QOP_CMD
    localparam [2:0] FWQ_CREATE_SQ = 3'd1;
    localparam [2:0] FWQ_DEFER = 3'd5;

    // Command read states
    localparam [1:0] CMD_IDLE = 2'd0;
    localparam [1:0] CMD_REQ = 2'd1;
    localparam [1:0] CMD_WAIT = 2'd2;

    // Fatal causes in the event value
    localparam [15:0] FATAL_FETCH = `RNV_FATAL_FETCH_RD;
    localparam [15:0] FATAL_CQ = `RNV_FATAL_CQ_WR;
    localparam [15:0] FATAL_MSIX = `RNV_FATAL_MSIX_WR;
    localparam [15:0] FATAL_CC = `RNV_FATAL_CC_CHECK;

    // Event entry {CQ, type, reason, QID, value}, as EVT_HEAD bits 28:0
    localparam EVT_ENTRY_W = 1 + `RNV_EVT_W + 2 + `RNV_QID_W + 16;

    wire                         wr_valid;
    wire [   `RNV_FW_ADDR_W-1:2] wr_addr;
    wire [  `RNV_REG_DATA_W-1:0] wr_data;
    wire [`RNV_REG_DATA_W/8-1:0] wr_strb;
    wire                         wr_done;
    wire                         rd_valid;
    wire [   `RNV_FW_ADDR_W-1:2] rd_addr;
    reg                          rd_done;
    reg  [  `RNV_REG_DATA_W-1:0] rd_data;

    reg  [                  1:0] irq_enable_reg;
    reg                          fw_irq_reg;
    reg  [                  3:0] lbads_reg;
    reg  [                 31:0] nn_reg;
    reg  [                  2:0] arb_burst_reg;
    reg  [                  7:0] coal_thr_reg;
    reg  [                  7:0] coal_time_reg;
    reg  [                 15:0] tick_div_reg;
    reg  [     `RNV_NUM_VEC-1:0] coal_disable_reg;
    reg  [       `RNV_TAG_W-1:0] cmd_sel_reg;

    reg  [       `RNV_TAG_W-1:0] post_tag_reg;
    reg                          post_deferred_reg;
    reg  [    `RNV_STATUS_W-1:0] post_status_reg;
    reg  [                 31:0] post_dw0_reg;
    reg                          post_busy_reg;
    reg                          post_cq_full_reg;
    reg                          fwpost_valid_reg;

    reg  [                 19:0] qop_base_lo_reg;
    reg  [                 31:0] qop_base_hi_reg;
    reg  [                 15:0] qop_size_reg;
    reg  [       `RNV_QID_W-1:0] qop_id_reg;
    reg                          qop_ien_reg;
    reg  [       `RNV_QOP_W-1:0] qop_code_reg;
    reg  [       `RNV_QID_W-1:0] qop_qid_reg;
    reg                          qop_busy_reg;
    reg  [      `RNV_QRES_W-1:0] qop_result_reg;

    reg  [                  1:0] cmd_state_reg;
    reg  [         `RNV_TAG_W:0] cmd_addr_reg;

    // AXI4-Lite front end
    rnv_axil_slave #(
        .ADDR_W(`RNV_FW_ADDR_W)
    ) u_slave (
        .clk      (clk),
        .rst      (rst),
        .s_awaddr (s_fw_awaddr),
        .s_awvalid(s_fw_awvalid),
        .s_awready(s_fw_awready),
        .s_wdata  (s_fw_wdata),
        .s_wstrb  (s_fw_wstrb),
        .s_wvalid (s_fw_wvalid),
        .s_wready (s_fw_wready),
        .s_bresp  (s_fw_bresp),
        .s_bvalid (s_fw_bvalid),
        .s_bready (s_fw_bready),
        .s_araddr (s_fw_araddr),
        .s_arvalid(s_fw_arvalid),
        .s_arready(s_fw_arready),
        .s_rdata  (s_fw_rdata),
        .s_rresp  (s_fw_rresp),
        .s_rvalid (s_fw_rvalid),
        .s_rready (s_fw_rready),
        .wr_valid (wr_valid),
        .wr_addr  (wr_addr),
        .wr_data  (wr_data),
        .wr_strb  (wr_strb),
        .wr_done  (wr_done),
        .rd_valid (rd_valid),
        .rd_addr  (rd_addr),
        .rd_done  (rd_done),
        .rd_data  (rd_data)
    );

    // Decode the write
    wire [11:0] wr_offset = {wr_addr[11:2], 2'b00};
    wire wr_full = wr_valid && (wr_strb == 4'hF);

    // Post and queue operation arguments wait while their request is still held
    wire wr_post_args = (wr_offset == OFF_POST_TAG) || (wr_offset == OFF_POST_STATUS) ||
                        (wr_offset == OFF_POST_DW0);
    wire wr_qop_args  = (wr_offset == OFF_QOP_BASE_LO) || (wr_offset == OFF_QOP_BASE_HI) ||
                        (wr_offset == OFF_QOP_ARG);
    wire wr_stall = (wr_post_args && fwpost_valid_reg) || (wr_qop_args && qop_busy_reg);
    wire wr_set = wr_full && !wr_stall;

    assign wr_done = !wr_stall;

    // Trigger registers
    wire fw_ctrl_write = wr_set && (wr_offset == OFF_FW_CTRL);
    wire post_go = wr_set && (wr_offset == OFF_POST_GO) && !post_busy_reg;
    wire qop_cmd_write = wr_set && (wr_offset == OFF_QOP_CMD) && !qop_busy_reg;
    wire evt_pop = wr_set && (wr_offset == OFF_EVT_POP);

    assign fw_enable_ack    = fw_ctrl_write && wr_data[0];
    assign fw_shutdown_done = fw_ctrl_write && wr_data[1];
    assign fw_reset_ack     = fw_ctrl_write && wr_data[2];
    assign mbx_pop          = wr_set && (wr_offset == OFF_MBX_POP) && mbx_valid;

    // Queue operation opcode 1 to 5 maps onto the store's create SQ to defer
    wire [2:0] qop_opcode = wr_data[2:0];
    wire       qop_opcode_ok = (qop_opcode >= FWQ_CREATE_SQ) && (qop_opcode <= FWQ_DEFER);
    wire       qop_admin = (wr_data[13:8] == 6'd0) && (qop_opcode != FWQ_DEFER);

    // Configuration writes
    always @(posedge clk) begin
        if (rst) begin
            irq_enable_reg   <= 2'd0;
            lbads_reg        <= LBADS_RESET;
            nn_reg           <= NN_RESET;
            arb_burst_reg    <= 3'd0;
            coal_thr_reg     <= 8'd0;
            coal_time_reg    <= 8'd0;
            tick_div_reg     <= TICK_DIV_RESET;
            coal_disable_reg <= {`RNV_NUM_VEC{1'b0}};
            cmd_sel_reg      <= {`RNV_TAG_W{1'b0}};
        end else if (wr_set) begin
            case (wr_offset)
                OFF_FW_IRQ_ENABLE: irq_enable_reg <= wr_data[1:0];
                OFF_NS_CFG: begin
                    if (wr_data[3:0] >= LBADS_RESET && wr_data[3:0] <= LBADS_MAX) begin
                        lbads_reg <= wr_data[3:0];
                    end
                end
                OFF_NN:            nn_reg <= wr_data;
                OFF_ARB_CFG:       arb_burst_reg <= wr_data[2:0];
                OFF_COAL_CFG: begin
                    coal_thr_reg  <= wr_data[7:0];
                    coal_time_reg <= wr_data[15:8];
                end
                OFF_TICK_DIV:      tick_div_reg <= wr_data[15:0];
                OFF_COAL_DIS0:     coal_disable_reg[31:0] <= wr_data;
                OFF_COAL_DIS1:     coal_disable_reg[32] <= wr_data[0];
                OFF_CMD_SEL:       cmd_sel_reg <= wr_data[`RNV_TAG_W-1:0];
                default:           ;
            endcase
        end
    end

    assign cfg_arb_burst    = arb_burst_reg;
    assign cfg_lbads        = lbads_reg;
    assign cfg_nn           = nn_reg;
    assign cfg_coal_thr     = coal_thr_reg;
    assign cfg_coal_time    = coal_time_reg;
    assign cfg_tick_div     = tick_div_reg;
    assign cfg_coal_disable = coal_disable_reg;

    // Post a completion
    always @(posedge clk) begin
        if (rst) begin
            post_tag_reg      <= {`RNV_TAG_W{1'b0}};
            post_deferred_reg <= 1'b0;
            post_status_reg   <= {`RNV_STATUS_W{1'b0}};
            post_dw0_reg      <= 32'd0;
            post_busy_reg     <= 1'b0;
            post_cq_full_reg  <= 1'b0;
            fwpost_valid_reg  <= 1'b0;
        end else begin
            if (wr_set) begin
                case (wr_offset)
                    OFF_POST_TAG: begin
                        post_tag_reg      <= wr_data[`RNV_TAG_W-1:0];
                        post_deferred_reg <= wr_data[8];
                    end
                    OFF_POST_STATUS: post_status_reg <= wr_data[`RNV_STATUS_W-1:0];
                    OFF_POST_DW0:    post_dw0_reg <= wr_data;
                    default: ;
                endcase
            end

            // A controller reset drops the post, since the tracker forgets it
            if (ctl_clear) begin
                post_busy_reg    <= 1'b0;
                fwpost_valid_reg <= 1'b0;
            end else if (post_go) begin
                post_busy_reg    <= 1'b1;
                fwpost_valid_reg <= 1'b1;
            end else begin
                if (fwpost_valid_reg && fwpost_ready) begin
                    fwpost_valid_reg <= 1'b0;
                end
                if (post_busy_reg && fwpost_rsp_valid) begin
                    post_busy_reg    <= 1'b0;
                    post_cq_full_reg <= fwpost_rsp_busy;
                end
            end
        end
    end

    assign fwpost_valid    = fwpost_valid_reg;
    assign fwpost_tag      = post_tag_reg;
    assign fwpost_status   = post_status_reg;
    assign fwpost_dw0      = post_dw0_reg;
    assign fwpost_deferred = post_deferred_reg;

    // Run a queue operation
    always @(posedge clk) begin
        if (rst) begin
            qop_base_lo_reg <= 20'd0;
            qop_base_hi_reg <= 32'd0;
            qop_size_reg    <= 16'd0;
            qop_id_reg      <= {`RNV_QID_W{1'b0}};
            qop_ien_reg     <= 1'b0;
            qop_code_reg    <= `RNV_QOP_CREATE_SQ;
            qop_qid_reg     <= {`RNV_QID_W{1'b0}};
            qop_busy_reg    <= 1'b0;
            qop_result_reg  <= `RNV_QRES_OK;
        end else begin
            if (wr_set) begin
                case (wr_offset)
                    OFF_QOP_BASE_LO: qop_base_lo_reg <= wr_data[31:12];
                    OFF_QOP_BASE_HI: qop_base_hi_reg <= wr_data;
                    OFF_QOP_ARG: begin
                        qop_size_reg <= wr_data[15:0];
                        qop_id_reg   <= wr_data[16+:`RNV_QID_W];
                        qop_ien_reg  <= wr_data[24];
                    end
                    default: ;
                endcase
            end

            // Refuse admin queue operations here, start the rest
            if (qop_cmd_write && qop_opcode_ok) begin
                if (qop_admin) begin
                    qop_result_reg <= `RNV_QRES_BAD_QID;
                end else begin
                    qop_busy_reg <= 1'b1;
                    qop_code_reg <= {1'b0, qop_opcode} + 4'd2;
                    qop_qid_reg  <= wr_data[13:8];
                end
            end else if (qop_busy_reg && fwq_done) begin
                qop_busy_reg   <= 1'b0;
                qop_result_reg <= fwq_status;
            end
        end
    end

    assign fwq_valid  = qop_busy_reg;
    assign fwq_code   = qop_code_reg;
    assign fwq_qid    = qop_qid_reg;
    assign fwq_value  = qop_size_reg;
    assign fwq_base   = {qop_base_hi_reg, qop_base_lo_reg};
    assign fwq_cqid   = qop_id_reg;
    assign fwq_vector = qop_id_reg;
    assign fwq_ien    = qop_ien_reg;

    // Event holding registers, one per source
    reg hold_seq_reg;
    reg [`RNV_EVT_W-1:0] hold_seq_type_reg;
    reg hold_fetch_reg;
    reg hold_wr_reg;
    reg hold_wr_msix_reg;
    reg hold_db_reg;
    reg hold_db_cq_reg;
    reg [1:0] hold_db_reason_reg;
    reg [`RNV_QID_W-1:0] hold_db_qid_reg;
    reg [15:0] hold_db_value_reg;
    reg hold_del_reg;
    reg [`RNV_QID_W-1:0] hold_del_qid_reg;
    reg hold_ftl_reg;
    reg [`RNV_TAG_W-1:0] hold_ftl_tag_reg;
    reg overflow_reg;

    reg [EVT_ENTRY_W-1:0] evt_entry;
    reg [5:0] evt_take;

    wire                   evt_any = hold_seq_reg || hold_fetch_reg || hold_wr_reg || hold_db_reg ||
                                     hold_del_reg || hold_ftl_reg;
    wire evt_in_ready;
    wire evt_valid;
    wire [EVT_ENTRY_W-1:0] evt_head;
    wire evt_lost;

    // Fill level is read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    wire [3:0] evt_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Pick one held event a cycle, by fixed priority
    always @(*) begin
        evt_take  = 6'd0;
        evt_entry = {EVT_ENTRY_W{1'b0}};
        if (hold_seq_reg) begin
            evt_take[0] = 1'b1;
            evt_entry = {
                1'b0,
                hold_seq_type_reg,
                2'd0,
                {`RNV_QID_W{1'b0}},
                (hold_seq_type_reg == `RNV_EVT_FATAL) ? FATAL_CC : 16'd0
            };
        end else if (hold_fetch_reg) begin
            evt_take[1] = 1'b1;
            evt_entry   = {1'b0, `RNV_EVT_FATAL, 2'd0, {`RNV_QID_W{1'b0}}, FATAL_FETCH};
        end else if (hold_wr_reg) begin
            evt_take[2] = 1'b1;
            evt_entry = {
                1'b0,
                `RNV_EVT_FATAL,
                2'd0,
                {`RNV_QID_W{1'b0}},
                hold_wr_msix_reg ? FATAL_MSIX : FATAL_CQ
            };
        end else if (hold_db_reg) begin
            evt_take[3] = 1'b1;
            evt_entry = {
                hold_db_cq_reg,
                `RNV_EVT_BAD_DB,
                hold_db_reason_reg,
                hold_db_qid_reg,
                hold_db_value_reg
            };
        end else if (hold_del_reg) begin
            evt_take[4] = 1'b1;
            evt_entry   = {1'b0, `RNV_EVT_SQ_DELETED, 2'd0, hold_del_qid_reg, 16'd0};
        end else if (hold_ftl_reg) begin
            evt_take[5] = 1'b1;
            evt_entry = {
                1'b0, `RNV_EVT_FTL_PROTO, 2'd0, {`RNV_QID_W{1'b0}}, 9'd0, hold_ftl_tag_reg
            };
        end
    end

    // A source firing while its previous event still waits loses the new one
    wire [5:0] evt_fire = {
        ftl_err_valid, sq_del_done_valid, db_evt_valid, wr_fatal_valid, fetch_fatal, seq_evt_valid
    };
    wire [5:0] evt_held = {
        hold_ftl_reg, hold_del_reg, hold_db_reg, hold_wr_reg, hold_fetch_reg, hold_seq_reg
    };
    wire [5:0] evt_load = evt_fire & (~evt_held | evt_take);
    wire evt_clash = |(evt_fire & evt_held & ~evt_take);

    assign evt_lost = (evt_any && !evt_in_ready) || evt_clash;

    always @(posedge clk) begin
        if (rst) begin
            hold_seq_reg   <= 1'b0;
            hold_fetch_reg <= 1'b0;
            hold_wr_reg    <= 1'b0;
            hold_db_reg    <= 1'b0;
            hold_del_reg   <= 1'b0;
            hold_ftl_reg   <= 1'b0;
            overflow_reg   <= 1'b0;
        end else begin
            hold_seq_reg   <= evt_load[0] || (hold_seq_reg && !evt_take[0]);
            hold_fetch_reg <= evt_load[1] || (hold_fetch_reg && !evt_take[1]);
            hold_wr_reg    <= evt_load[2] || (hold_wr_reg && !evt_take[2]);
            hold_db_reg    <= evt_load[3] || (hold_db_reg && !evt_take[3]);
            hold_del_reg   <= evt_load[4] || (hold_del_reg && !evt_take[4]);
            hold_ftl_reg   <= evt_load[5] || (hold_ftl_reg && !evt_take[5]);

            // A loss in the same cycle as EVT_POP keeps the bit set
            overflow_reg   <= evt_lost || (overflow_reg && !evt_pop);
        end
    end

    always @(posedge clk) begin
        if (evt_load[0]) begin
            hold_seq_type_reg <= seq_evt_type;
        end
        if (evt_load[2]) begin
            hold_wr_msix_reg <= wr_fatal_msix;
        end
        if (evt_load[3]) begin
            hold_db_cq_reg     <= db_evt_cq;
            hold_db_reason_reg <= db_evt_reason;
            hold_db_qid_reg    <= db_evt_qid;
            hold_db_value_reg  <= db_evt_value;
        end
        if (evt_load[4]) begin
            hold_del_qid_reg <= sq_del_done_qid;
        end
        if (evt_load[5]) begin
            hold_ftl_tag_reg <= ftl_err_tag;
        end
    end

    // Event log
    rnv_fifo #(
        .WIDTH    (EVT_ENTRY_W),
        .DEPTH_LOG(3)
    ) u_evt_fifo (
        .clk      (clk),
        .rst      (rst),
        .clear    (1'b0),
        .in_valid (evt_any),
        .in_ready (evt_in_ready),
        .in_data  (evt_entry),
        .out_valid(evt_valid),
        .out_ready(evt_pop),
        .out_data (evt_head),
        .count    (evt_count)
    );

    // Raise the firmware interrupt
    always @(posedge clk) begin
        if (rst) begin
            fw_irq_reg <= 1'b0;
        end else begin
            fw_irq_reg <= |({evt_valid, mbx_valid} & irq_enable_reg);
        end
    end

    assign fw_irq = fw_irq_reg;

    // Fetch a command dword from the command store
    wire [11:0] rd_offset = {rd_addr[11:2], 2'b00};
    wire        rd_cmd = rd_valid && (rd_addr[11:6] == CMD_DW_BLOCK);

    always @(posedge clk) begin
        if (rst) begin
            cmd_state_reg <= CMD_IDLE;
        end else begin
            case (cmd_state_reg)
                CMD_IDLE: begin
                    if (rd_cmd) begin
                        cmd_state_reg <= CMD_REQ;
                    end
                end
                CMD_REQ: begin
                    if (fw_cmd_req_ready) begin
                        cmd_state_reg <= CMD_WAIT;
                    end
                end
                default: begin
                    if (fw_cmd_rsp_valid) begin
                        cmd_state_reg <= CMD_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (cmd_state_reg == CMD_IDLE) begin
            cmd_addr_reg <= {cmd_sel_reg, rd_addr[5]};
        end
    end

    assign fw_cmd_req_valid = (cmd_state_reg == CMD_REQ);
    assign fw_cmd_req_addr  = cmd_addr_reg;

    // Read data
    always @(*) begin
        rd_done = rd_valid && !rd_cmd;
        rd_data = {`RNV_REG_DATA_W{1'b0}};
        if (rd_cmd) begin
            rd_done = (cmd_state_reg == CMD_WAIT) && fw_cmd_rsp_valid;
            rd_data = fw_cmd_rsp_data[{rd_addr[4:2], 5'd0}+:32];
        end else begin
            case (rd_offset)
                OFF_FW_STATUS:
                rd_data = {21'd0, 1'b0, state, 3'd0, csts_shst, csts_cfs, csts_rdy, cc_en};
                OFF_FW_IRQ_STATUS: rd_data = {30'd0, evt_valid, mbx_valid};
                OFF_FW_IRQ_ENABLE: rd_data = {30'd0, irq_enable_reg};
                OFF_NS_CFG: rd_data = {28'd0, lbads_reg};
                OFF_NN: rd_data = nn_reg;
                OFF_ARB_CFG: rd_data = {29'd0, arb_burst_reg};
                OFF_COAL_CFG: rd_data = {16'd0, coal_time_reg, coal_thr_reg};
                OFF_TICK_DIV: rd_data = {16'd0, tick_div_reg};
                OFF_COAL_DIS0: rd_data = coal_disable_reg[31:0];
                OFF_COAL_DIS1: rd_data = {31'd0, coal_disable_reg[32]};
                OFF_BUSY_TAGS: rd_data = {{(32 - `RNV_BUSY_CNT_W) {1'b0}}, busy_tags};
                OFF_MBX_HEAD: begin
                    if (mbx_valid) begin
                        rd_data = {1'b1, 9'd0, mbx_sqid, 9'd0, mbx_tag};
                    end
                end
                OFF_CMD_SEL: rd_data = {25'd0, cmd_sel_reg};
                OFF_POST_TAG: rd_data = {23'd0, post_deferred_reg, 1'b0, post_tag_reg};
                OFF_POST_STATUS: rd_data = {17'd0, post_status_reg};
                OFF_POST_DW0: rd_data = post_dw0_reg;
                OFF_POST_RESULT: rd_data = {30'd0, post_cq_full_reg, post_busy_reg};
                OFF_QOP_BASE_LO: rd_data = {qop_base_lo_reg, 12'd0};
                OFF_QOP_BASE_HI: rd_data = qop_base_hi_reg;
                OFF_QOP_ARG: rd_data = {7'd0, qop_ien_reg, 2'd0, qop_id_reg, qop_size_reg};
                OFF_QOP_RESULT: rd_data = {qop_busy_reg, 27'd0, qop_result_reg};
                OFF_EVT_HEAD: begin
                    rd_data = {
                        evt_valid, overflow_reg, 1'b0, evt_valid ? evt_head : {EVT_ENTRY_W{1'b0}}
                    };
                end
                default: rd_data = {`RNV_REG_DATA_W{1'b0}};
            endcase
        end
    end

endmodule
