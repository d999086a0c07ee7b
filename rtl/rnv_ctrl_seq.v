// Controller sequencing and queue operation arbiter
`include "rnv_defs.vh"

module rnv_ctrl_seq (
    input wire clk,
    input wire rst,

    // Controller configuration
    input  wire                   cc_en,
    input  wire [            2:0] cc_css,
    input  wire [            3:0] cc_mps,
    input  wire [            2:0] cc_ams,
    input  wire [            3:0] cc_iosqes,
    input  wire [            3:0] cc_iocqes,
    input  wire                   shn_req,
    input  wire [           11:0] aqa_asqs,
    input  wire [           11:0] aqa_acqs,
    input  wire [`RNV_PAGE_W-1:0] asq_base,
    input  wire [`RNV_PAGE_W-1:0] acq_base,
    output wire                   admin_hold,

    // Controller status
    output wire       csts_rdy,
    output wire       csts_cfs,
    output wire [1:0] csts_shst,
    output wire [1:0] state,
    output wire       db_accept,

    // Firmware acknowledgements
    input wire fw_enable_ack,
    input wire fw_shutdown_done,
    input wire fw_reset_ack,

    // Doorbell queue head
    input  wire                  db_valid,
    output wire                  db_ready,
    input  wire                  db_is_cq,
    input  wire [`RNV_QID_W-1:0] db_qid,
    input  wire [          15:0] db_value,
    input  wire [           2:0] db_count,

    // Firmware queue operation
    input  wire                   fwq_valid,
    input  wire [ `RNV_QOP_W-1:0] fwq_code,
    input  wire [ `RNV_QID_W-1:0] fwq_qid,
    input  wire [           15:0] fwq_value,
    input  wire [`RNV_PAGE_W-1:0] fwq_base,
    input  wire [ `RNV_QID_W-1:0] fwq_cqid,
    input  wire [ `RNV_VEC_W-1:0] fwq_vector,
    input  wire                   fwq_ien,
    output wire                   fwq_done,
    output wire [`RNV_QRES_W-1:0] fwq_status,

    // Queue operations to the store
    output wire                   qop_valid,
    input  wire                   qop_ready,
    output reg  [ `RNV_QOP_W-1:0] qop_code,
    output reg  [ `RNV_QID_W-1:0] qop_qid,
    output reg  [           15:0] qop_value,
    output reg  [`RNV_PAGE_W-1:0] qop_base,
    output reg  [ `RNV_QID_W-1:0] qop_cqid,
    output reg  [ `RNV_VEC_W-1:0] qop_vector,
    output reg                    qop_ien,
    input  wire                   qop_rsp_valid,
    input  wire [`RNV_QRES_W-1:0] qop_rsp_status,

    // Errors
    input wire fetch_fatal,
    input wire wr_fatal_valid,

    // Events for the log
    output wire                  seq_evt_valid,
    output wire [`RNV_EVT_W-1:0] seq_evt_type,
    output wire                  db_evt_valid,
    output wire                  db_evt_cq,
    output wire [`RNV_QID_W-1:0] db_evt_qid,
    output reg  [           1:0] db_evt_reason,
    output wire [          15:0] db_evt_value,

    // Fetch enables and controller reset
    output wire fetch_en_admin,
    output wire fetch_en_io,
    input  wire io_ar_pending,
    input  wire io_fetch_open,
    output wire ctl_stop,
    output wire ctl_clear,
    input  wire rd_idle,
    input  wire wr_idle,
    input  wire h2m_idle,
    input  wire m2h_idle,
    output wire media_abort_req,
    input  wire media_abort_ack
);

    // Controller states, as FW_STATUS.state shows them
    localparam [1:0] ST_DISABLED = 2'd0;
    localparam [1:0] ST_ENABLING = 2'd1;
    localparam [1:0] ST_READY = 2'd2;
    localparam [1:0] ST_RESET = 2'd3;

    // Enable steps
    localparam [2:0] EN_CHECK = 3'd0;
    localparam [2:0] EN_CQ = 3'd1;
    localparam [2:0] EN_SQ = 3'd2;
    localparam [2:0] EN_WAIT = 3'd3;
    localparam [2:0] EN_FAILED = 3'd4;

    // Shutdown status
    localparam [1:0] SHST_NORMAL = 2'b00;
    localparam [1:0] SHST_ACTIVE = 2'b01;
    localparam [1:0] SHST_COMPLETE = 2'b10;

    // Queue operation sources
    localparam [1:0] SRC_DB = 2'd0;
    localparam [1:0] SRC_CREATE = 2'd1;
    localparam [1:0] SRC_FW = 2'd2;
    localparam NUM_SRC = 3;

    // Values checked at enable
    localparam [3:0] IOSQES_64B = 4'd6;
    localparam [3:0] IOCQES_16B = 4'd4;

    reg [1:0] state_reg;
    reg [1:0] state_next;
    reg [2:0] step_reg;
    reg [2:0] step_next;
    reg rdy_reg;
    reg rdy_next;
    reg cfs_reg;
    reg cfs_next;
    reg [1:0] shst_reg;
    reg [1:0] shst_next;
    reg shn_wait_reg;
    reg shn_wait_next;
    reg shn_event_reg;
    reg shn_event_next;
    reg create_req_reg;
    reg create_req_next;
    reg create_cq_reg;
    reg create_cq_next;
    reg enable_ack_reg;
    reg enable_ack_next;
    reg reset_ack_reg;
    reg reset_ack_next;
    reg abort_req_reg;
    reg abort_req_next;
    reg clear_next;
    reg evt_next;
    reg [`RNV_EVT_W-1:0] evt_type_next;

    reg ctl_clear_reg;
    reg ctl_stop_reg;
    reg fetch_en_admin_reg;
    reg fetch_en_io_reg;
    reg seq_evt_valid_reg;
    reg [`RNV_EVT_W-1:0] seq_evt_type_reg;

    reg qop_busy_reg;
    reg [1:0] qop_src_reg;
    reg lock_reg;
    reg [NUM_SRC-1:0] lock_grant_reg;

    wire [NUM_SRC-1:0] arb_req;
    wire [NUM_SRC-1:0] arb_grant;
    wire [1:0] arb_grant_idx;
    wire arb_grant_valid;

    // Check CC and the admin queue sizes
    wire asqs_ok = (aqa_asqs != 12'd0) && (aqa_asqs[11:10] == 2'd0);
    wire acqs_ok = (aqa_acqs != 12'd0) && (aqa_acqs[11:10] == 2'd0);
    wire cc_ok    = (cc_css == 3'd0) && (cc_mps == 4'd0) && (cc_ams == 3'd0) &&
                    (cc_iosqes == IOSQES_64B) && (cc_iocqes == IOCQES_16B) && asqs_ok && acqs_ok;

    // Route the response of the outstanding operation
    wire rsp_db = qop_rsp_valid && qop_busy_reg && (qop_src_reg == SRC_DB);
    wire rsp_create = qop_rsp_valid && qop_busy_reg && (qop_src_reg == SRC_CREATE);
    wire rsp_fw = qop_rsp_valid && qop_busy_reg && (qop_src_reg == SRC_FW);

    // Reset may end once everything has drained
    wire reset_drained = abort_req_reg && media_abort_ack && reset_ack_reg && rd_idle && wr_idle &&
                         h2m_idle && m2h_idle && (db_count == 3'd0) && !fwq_valid && !create_req_reg && !qop_busy_reg;

    // Sequence the controller
    always @(*) begin
        state_next      = state_reg;
        step_next       = step_reg;
        rdy_next        = rdy_reg;
        cfs_next        = cfs_reg;
        shst_next       = shst_reg;
        shn_wait_next   = shn_wait_reg;
        shn_event_next  = shn_event_reg;
        create_req_next = create_req_reg;
        create_cq_next  = create_cq_reg;
        enable_ack_next = enable_ack_reg;
        reset_ack_next  = reset_ack_reg;
        abort_req_next  = abort_req_reg;
        clear_next      = 1'b0;
        evt_next        = 1'b0;
        evt_type_next   = `RNV_EVT_ENABLE;

        case (state_reg)
            ST_DISABLED: begin
                if (cc_en) begin
                    state_next = ST_ENABLING;
                    step_next  = EN_CHECK;
                end
            end

            ST_ENABLING: begin
                case (step_reg)
                    EN_CHECK: begin
                        if (cc_ok) begin
                            step_next       = EN_CQ;
                            create_req_next = 1'b1;
                            create_cq_next  = 1'b1;
                        end else begin
                            step_next     = EN_FAILED;
                            cfs_next      = 1'b1;
                            evt_next      = 1'b1;
                            evt_type_next = `RNV_EVT_FATAL;
                        end
                    end
                    EN_CQ: begin
                        if (rsp_create) begin
                            if (qop_rsp_status == `RNV_QRES_OK) begin
                                step_next      = EN_SQ;
                                create_cq_next = 1'b0;
                            end else begin
                                step_next       = EN_FAILED;
                                create_req_next = 1'b0;
                                cfs_next        = 1'b1;
                                evt_next        = 1'b1;
                                evt_type_next   = `RNV_EVT_FATAL;
                            end
                        end
                    end
                    EN_SQ: begin
                        if (rsp_create) begin
                            create_req_next = 1'b0;
                            evt_next        = 1'b1;
                            if (qop_rsp_status == `RNV_QRES_OK) begin
                                step_next       = EN_WAIT;
                                enable_ack_next = 1'b0;
                                evt_type_next   = `RNV_EVT_ENABLE;
                            end else begin
                                step_next     = EN_FAILED;
                                cfs_next      = 1'b1;
                                evt_type_next = `RNV_EVT_FATAL;
                            end
                        end
                    end
                    EN_WAIT: begin
                        if (fw_enable_ack) begin
                            enable_ack_next = 1'b1;
                        end
                        if ((enable_ack_reg || fw_enable_ack) && !media_abort_ack) begin
                            state_next = ST_READY;
                            rdy_next   = 1'b1;
                        end
                    end
                    default: ;
                endcase
            end

            ST_READY: begin
                if (shn_req && (shst_reg == SHST_NORMAL)) begin
                    shn_wait_next = 1'b1;
                end

                // Report SHST 01 only after the last I/O fetch read has started, because an
                // I/O claim already in the context store still issues its read.
                if (shn_wait_reg && !io_ar_pending) begin
                    shst_next      = SHST_ACTIVE;
                    shn_wait_next  = 1'b0;
                    shn_event_next = 1'b1;
                end

                // Log the shutdown once every fetched I/O entry has reached the tracker
                if (shn_event_reg && !io_fetch_open) begin
                    shn_event_next = 1'b0;
                    evt_next       = 1'b1;
                    evt_type_next  = `RNV_EVT_SHUTDOWN;
                end
            end

            default: begin
                if (fw_reset_ack) begin
                    reset_ack_next = 1'b1;
                end
                if (!media_abort_ack) begin
                    abort_req_next = 1'b1;
                end
                if (reset_drained) begin
                    state_next     = ST_DISABLED;
                    rdy_next       = 1'b0;
                    cfs_next       = 1'b0;
                    shst_next      = SHST_NORMAL;
                    abort_req_next = 1'b0;
                    clear_next     = 1'b1;
                end
            end
        endcase

        // Enter controller reset whenever CC.EN clears
        if ((state_reg == ST_ENABLING || state_reg == ST_READY) && !cc_en) begin
            state_next     = ST_RESET;
            shst_next      = shst_reg;
            shn_wait_next  = 1'b0;
            shn_event_next = 1'b0;
            reset_ack_next = 1'b0;
            abort_req_next = !media_abort_ack;
            evt_next       = 1'b1;
            evt_type_next  = `RNV_EVT_CTRL_RESET;
            if (rsp_create) begin
                create_req_next = 1'b0;
            end
        end

        // Drop an admin create answered during the reset
        if (state_reg == ST_RESET && rsp_create) begin
            create_req_next = 1'b0;
        end

        // Finish shutdown
        if (fw_shutdown_done && (shst_reg == SHST_ACTIVE)) begin
            shst_next = SHST_COMPLETE;
        end

        // Record fatal errors
        if (fetch_fatal || wr_fatal_valid) begin
            cfs_next = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            state_reg          <= ST_DISABLED;
            step_reg           <= EN_CHECK;
            rdy_reg            <= 1'b0;
            cfs_reg            <= 1'b0;
            shst_reg           <= SHST_NORMAL;
            shn_wait_reg       <= 1'b0;
            shn_event_reg      <= 1'b0;
            create_req_reg     <= 1'b0;
            create_cq_reg      <= 1'b0;
            enable_ack_reg     <= 1'b0;
            reset_ack_reg      <= 1'b0;
            abort_req_reg      <= 1'b0;
            ctl_clear_reg      <= 1'b0;
            ctl_stop_reg       <= 1'b1;
            fetch_en_admin_reg <= 1'b0;
            fetch_en_io_reg    <= 1'b0;
            seq_evt_valid_reg  <= 1'b0;
            seq_evt_type_reg   <= `RNV_EVT_ENABLE;
        end else begin
            state_reg <= state_next;
            step_reg <= step_next;
            rdy_reg <= rdy_next;
            cfs_reg <= cfs_next;
            shst_reg <= shst_next;
            shn_wait_reg <= shn_wait_next;
            shn_event_reg <= shn_event_next;
            create_req_reg <= create_req_next;
            create_cq_reg <= create_cq_next;
            enable_ack_reg <= enable_ack_next;
            reset_ack_reg <= reset_ack_next;
            abort_req_reg <= abort_req_next;
            ctl_clear_reg <= clear_next;
            ctl_stop_reg <= (state_next != ST_READY);
            fetch_en_admin_reg <= (state_next == ST_READY) && !cfs_next;
            fetch_en_io_reg <= (state_next == ST_READY) && !cfs_next && (shst_next == SHST_NORMAL) && !shn_wait_next;
            seq_evt_valid_reg <= evt_next;
            seq_evt_type_reg <= evt_type_next;
        end
    end

    assign admin_hold      = create_req_reg;
    assign csts_rdy        = rdy_reg;
    assign csts_cfs        = cfs_reg;
    assign csts_shst       = shst_reg;
    assign state           = state_reg;
    assign db_accept       = (state_reg == ST_READY);
    assign fetch_en_admin  = fetch_en_admin_reg;
    assign fetch_en_io     = fetch_en_io_reg;
    assign ctl_stop        = ctl_stop_reg;
    assign ctl_clear       = ctl_clear_reg;
    assign media_abort_req = abort_req_reg;
    assign seq_evt_valid   = seq_evt_valid_reg;
    assign seq_evt_type    = seq_evt_type_reg;

    // Arbitrate queue operations, holding the pick until it is taken
    assign arb_req         = lock_reg ? lock_grant_reg : {fwq_valid, create_req_reg, db_valid};

    rnv_rr_arb #(
        .N    (NUM_SRC),
        .IDX_W(2)
    ) u_qop_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (arb_req),
        .advance    (qop_valid && qop_ready),
        .grant      (arb_grant),
        .grant_idx  (arb_grant_idx),
        .grant_valid(arb_grant_valid)
    );

    assign qop_valid = !qop_busy_reg && arb_grant_valid;

    // Select the operation payload
    always @(*) begin
        qop_code   = db_is_cq ? `RNV_QOP_DB_CQ_HEAD : `RNV_QOP_DB_SQ_TAIL;
        qop_qid    = db_qid;
        qop_value  = db_value;
        qop_base   = {`RNV_PAGE_W{1'b0}};
        qop_cqid   = {`RNV_QID_W{1'b0}};
        qop_vector = {`RNV_VEC_W{1'b0}};
        qop_ien    = 1'b0;
        if (arb_grant[SRC_CREATE]) begin
            qop_code  = create_cq_reg ? `RNV_QOP_CREATE_CQ : `RNV_QOP_CREATE_SQ;
            qop_qid   = {`RNV_QID_W{1'b0}};
            qop_value = {4'd0, create_cq_reg ? aqa_acqs : aqa_asqs};
            qop_base  = create_cq_reg ? acq_base : asq_base;
            qop_ien   = create_cq_reg;
        end else if (arb_grant[SRC_FW]) begin
            qop_code   = fwq_code;
            qop_qid    = fwq_qid;
            qop_value  = fwq_value;
            qop_base   = fwq_base;
            qop_cqid   = fwq_cqid;
            qop_vector = fwq_vector;
            qop_ien    = fwq_ien;
        end
    end

    // Track the outstanding operation
    always @(posedge clk) begin
        if (rst) begin
            qop_busy_reg   <= 1'b0;
            qop_src_reg    <= SRC_DB;
            lock_reg       <= 1'b0;
            lock_grant_reg <= {NUM_SRC{1'b0}};
        end else begin
            lock_reg       <= qop_valid && !qop_ready;
            lock_grant_reg <= arb_grant;
            if (qop_valid && qop_ready) begin
                qop_busy_reg <= 1'b1;
                qop_src_reg  <= arb_grant_idx;
            end else if (qop_rsp_valid) begin
                qop_busy_reg <= 1'b0;
            end
        end
    end

    // Sources hold their request until the response
    assign db_ready   = rsp_db;
    assign fwq_done   = rsp_fw;
    assign fwq_status = qop_rsp_status;

    // Report invalid doorbells
    assign db_evt_valid = rsp_db && (qop_rsp_status != `RNV_QRES_OK);
    assign db_evt_cq    = db_is_cq;
    assign db_evt_qid   = db_qid;
    assign db_evt_value = db_value;

    always @(*) begin
        case (qop_rsp_status)
            `RNV_QRES_DB_RANGE:   db_evt_reason = 2'd1;
            `RNV_QRES_DB_SQ_PASS: db_evt_reason = 2'd2;
            `RNV_QRES_DB_CQ_PASS: db_evt_reason = 2'd3;
            default:              db_evt_reason = 2'd0;
        endcase
    end

endmodule
