// Registers, doorbells and controller sequencing
`include "rnv_defs.vh"

module rnv_regs (
    input wire clk,
    input wire rst,

    // Host MMIO (BAR0)
    input  wire [ `RNV_BAR0_ADDR_W-1:0] s_bar0_awaddr,
    input  wire                         s_bar0_awvalid,
    output wire                         s_bar0_awready,
    input  wire [  `RNV_REG_DATA_W-1:0] s_bar0_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0] s_bar0_wstrb,
    input  wire                         s_bar0_wvalid,
    output wire                         s_bar0_wready,
    output wire [                  1:0] s_bar0_bresp,
    output wire                         s_bar0_bvalid,
    input  wire                         s_bar0_bready,
    input  wire [ `RNV_BAR0_ADDR_W-1:0] s_bar0_araddr,
    input  wire                         s_bar0_arvalid,
    output wire                         s_bar0_arready,
    output wire [  `RNV_REG_DATA_W-1:0] s_bar0_rdata,
    output wire [                  1:0] s_bar0_rresp,
    output wire                         s_bar0_rvalid,
    input  wire                         s_bar0_rready,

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

    // Queue operations
    output wire                   qop_valid,
    input  wire                   qop_ready,
    output wire [ `RNV_QOP_W-1:0] qop_code,
    output wire [ `RNV_QID_W-1:0] qop_qid,
    output wire [           15:0] qop_value,
    output wire [`RNV_PAGE_W-1:0] qop_base,
    output wire [ `RNV_QID_W-1:0] qop_cqid,
    output wire [ `RNV_VEC_W-1:0] qop_vector,
    output wire                   qop_ien,
    input  wire                   qop_rsp_valid,
    input  wire [`RNV_QRES_W-1:0] qop_rsp_status,
    input  wire                   sq_del_done_valid,
    input  wire [ `RNV_QID_W-1:0] sq_del_done_qid,

    // Fetch control and errors
    output wire                  fetch_en_admin,
    output wire                  fetch_en_io,
    input  wire                  io_ar_pending,
    input  wire                  io_fetch_open,
    input  wire                  fetch_fatal,
    input  wire                  wr_fatal_valid,
    input  wire                  wr_fatal_msix,
    input  wire                  ftl_err_valid,
    input  wire [`RNV_TAG_W-1:0] ftl_err_tag,

    // Configuration
    output wire [             2:0] cfg_arb_burst,
    output wire [             3:0] cfg_lbads,
    output wire [            31:0] cfg_nn,
    output wire [             7:0] cfg_coal_thr,
    output wire [             7:0] cfg_coal_time,
    output wire [            15:0] cfg_tick_div,
    output wire [`RNV_NUM_VEC-1:0] cfg_coal_disable,

    // MSI-X window
    output wire                         msix_req_valid,
    input  wire                         msix_req_ready,
    output wire                         msix_req_write,
    output wire [  `RNV_MSIX_IDX_W-1:0] msix_req_index,
    output wire [  `RNV_REG_DATA_W-1:0] msix_req_wdata,
    output wire [`RNV_REG_DATA_W/8-1:0] msix_req_wstrb,
    input  wire                         msix_rsp_valid,
    input  wire [  `RNV_REG_DATA_W-1:0] msix_rsp_rdata,

    // Mailbox and command store read
    input  wire                   mbx_valid,
    input  wire [ `RNV_TAG_W-1:0] mbx_tag,
    input  wire [ `RNV_QID_W-1:0] mbx_sqid,
    output wire                   mbx_pop,
    output wire                   fw_cmd_req_valid,
    input  wire                   fw_cmd_req_ready,
    output wire [   `RNV_TAG_W:0] fw_cmd_req_addr,
    input  wire                   fw_cmd_rsp_valid,
    input  wire [`RNV_DATA_W-1:0] fw_cmd_rsp_data,

    // Firmware post
    output wire                       fwpost_valid,
    input  wire                       fwpost_ready,
    output wire [     `RNV_TAG_W-1:0] fwpost_tag,
    output wire [  `RNV_STATUS_W-1:0] fwpost_status,
    output wire [               31:0] fwpost_dw0,
    output wire                       fwpost_deferred,
    input  wire                       fwpost_rsp_valid,
    input  wire                       fwpost_rsp_busy,
    input  wire [`RNV_BUSY_CNT_W-1:0] busy_tags,

    // Controller reset
    output wire ctl_stop,
    output wire ctl_clear,
    input  wire rd_idle,
    input  wire wr_idle,
    input  wire h2m_idle,
    input  wire m2h_idle,
    output wire media_abort_req,
    input  wire media_abort_ack
);

    // Controller configuration and status
    wire                   cc_en;
    wire [            2:0] cc_css;
    wire [            3:0] cc_mps;
    wire [            2:0] cc_ams;
    wire [            3:0] cc_iosqes;
    wire [            3:0] cc_iocqes;
    wire                   shn_req;
    wire [           11:0] aqa_asqs;
    wire [           11:0] aqa_acqs;
    wire [`RNV_PAGE_W-1:0] asq_base;
    wire [`RNV_PAGE_W-1:0] acq_base;
    wire                   admin_hold;
    wire                   csts_rdy;
    wire                   csts_cfs;
    wire [            1:0] csts_shst;
    wire [            1:0] state;
    wire                   db_accept;
    wire                   fw_enable_ack;
    wire                   fw_shutdown_done;
    wire                   fw_reset_ack;

    // Doorbell queue
    wire                   db_valid;
    wire                   db_ready;
    wire                   db_is_cq;
    wire [ `RNV_QID_W-1:0] db_qid;
    wire [           15:0] db_value;
    wire [            2:0] db_count;

    // Firmware queue operation
    wire                   fwq_valid;
    wire [ `RNV_QOP_W-1:0] fwq_code;
    wire [ `RNV_QID_W-1:0] fwq_qid;
    wire [           15:0] fwq_value;
    wire [`RNV_PAGE_W-1:0] fwq_base;
    wire [ `RNV_QID_W-1:0] fwq_cqid;
    wire [ `RNV_VEC_W-1:0] fwq_vector;
    wire                   fwq_ien;
    wire                   fwq_done;
    wire [`RNV_QRES_W-1:0] fwq_status;

    // Events
    wire                   seq_evt_valid;
    wire [ `RNV_EVT_W-1:0] seq_evt_type;
    wire                   db_evt_valid;
    wire                   db_evt_cq;
    wire [ `RNV_QID_W-1:0] db_evt_qid;
    wire [            1:0] db_evt_reason;
    wire [           15:0] db_evt_value;

    // Host registers
    rnv_bar0_regs u_bar0 (
        .clk           (clk),
        .rst           (rst),
        .s_bar0_awaddr (s_bar0_awaddr),
        .s_bar0_awvalid(s_bar0_awvalid),
        .s_bar0_awready(s_bar0_awready),
        .s_bar0_wdata  (s_bar0_wdata),
        .s_bar0_wstrb  (s_bar0_wstrb),
        .s_bar0_wvalid (s_bar0_wvalid),
        .s_bar0_wready (s_bar0_wready),
        .s_bar0_bresp  (s_bar0_bresp),
        .s_bar0_bvalid (s_bar0_bvalid),
        .s_bar0_bready (s_bar0_bready),
        .s_bar0_araddr (s_bar0_araddr),
        .s_bar0_arvalid(s_bar0_arvalid),
        .s_bar0_arready(s_bar0_arready),
        .s_bar0_rdata  (s_bar0_rdata),
        .s_bar0_rresp  (s_bar0_rresp),
        .s_bar0_rvalid (s_bar0_rvalid),
        .s_bar0_rready (s_bar0_rready),
        .cc_en         (cc_en),
        .cc_css        (cc_css),
        .cc_mps        (cc_mps),
        .cc_ams        (cc_ams),
        .cc_iosqes     (cc_iosqes),
        .cc_iocqes     (cc_iocqes),
        .shn_req       (shn_req),
        .aqa_asqs      (aqa_asqs),
        .aqa_acqs      (aqa_acqs),
        .asq_base      (asq_base),
        .acq_base      (acq_base),
        .admin_hold    (admin_hold),
        .csts_rdy      (csts_rdy),
        .csts_cfs      (csts_cfs),
        .csts_shst     (csts_shst),
        .db_accept     (db_accept),
        .db_valid      (db_valid),
        .db_ready      (db_ready),
        .db_is_cq      (db_is_cq),
        .db_qid        (db_qid),
        .db_value      (db_value),
        .db_count      (db_count),
        .msix_req_valid(msix_req_valid),
        .msix_req_ready(msix_req_ready),
        .msix_req_write(msix_req_write),
        .msix_req_index(msix_req_index),
        .msix_req_wdata(msix_req_wdata),
        .msix_req_wstrb(msix_req_wstrb),
        .msix_rsp_valid(msix_rsp_valid),
        .msix_rsp_rdata(msix_rsp_rdata)
    );

    // Controller sequencing
    rnv_ctrl_seq u_ctrl_seq (
        .clk             (clk),
        .rst             (rst),
        .cc_en           (cc_en),
        .cc_css          (cc_css),
        .cc_mps          (cc_mps),
        .cc_ams          (cc_ams),
        .cc_iosqes       (cc_iosqes),
        .cc_iocqes       (cc_iocqes),
        .shn_req         (shn_req),
        .aqa_asqs        (aqa_asqs),
        .aqa_acqs        (aqa_acqs),
        .asq_base        (asq_base),
        .acq_base        (acq_base),
        .admin_hold      (admin_hold),
        .csts_rdy        (csts_rdy),
        .csts_cfs        (csts_cfs),
        .csts_shst       (csts_shst),
        .state           (state),
        .db_accept       (db_accept),
        .fw_enable_ack   (fw_enable_ack),
        .fw_shutdown_done(fw_shutdown_done),
        .fw_reset_ack    (fw_reset_ack),
        .db_valid        (db_valid),
        .db_ready        (db_ready),
        .db_is_cq        (db_is_cq),
        .db_qid          (db_qid),
        .db_value        (db_value),
        .db_count        (db_count),
        .fwq_valid       (fwq_valid),
        .fwq_code        (fwq_code),
        .fwq_qid         (fwq_qid),
        .fwq_value       (fwq_value),
        .fwq_base        (fwq_base),
        .fwq_cqid        (fwq_cqid),
        .fwq_vector      (fwq_vector),
        .fwq_ien         (fwq_ien),
        .fwq_done        (fwq_done),
        .fwq_status      (fwq_status),
        .qop_valid       (qop_valid),
        .qop_ready       (qop_ready),
        .qop_code        (qop_code),
        .qop_qid         (qop_qid),
        .qop_value       (qop_value),
        .qop_base        (qop_base),
        .qop_cqid        (qop_cqid),
        .qop_vector      (qop_vector),
        .qop_ien         (qop_ien),
        .qop_rsp_valid   (qop_rsp_valid),
        .qop_rsp_status  (qop_rsp_status),
        .fetch_fatal     (fetch_fatal),
        .wr_fatal_valid  (wr_fatal_valid),
        .seq_evt_valid   (seq_evt_valid),
        .seq_evt_type    (seq_evt_type),
        .db_evt_valid    (db_evt_valid),
        .db_evt_cq       (db_evt_cq),
        .db_evt_qid      (db_evt_qid),
        .db_evt_reason   (db_evt_reason),
        .db_evt_value    (db_evt_value),
        .fetch_en_admin  (fetch_en_admin),
        .fetch_en_io     (fetch_en_io),
        .io_ar_pending   (io_ar_pending),
        .io_fetch_open   (io_fetch_open),
        .ctl_stop        (ctl_stop),
        .ctl_clear       (ctl_clear),
        .rd_idle         (rd_idle),
        .wr_idle         (wr_idle),
        .h2m_idle        (h2m_idle),
        .m2h_idle        (m2h_idle),
        .media_abort_req (media_abort_req),
        .media_abort_ack (media_abort_ack)
    );

    // Firmware registers
    rnv_fw_regs u_fw (
        .clk              (clk),
        .rst              (rst),
        .s_fw_awaddr      (s_fw_awaddr),
        .s_fw_awvalid     (s_fw_awvalid),
        .s_fw_awready     (s_fw_awready),
        .s_fw_wdata       (s_fw_wdata),
        .s_fw_wstrb       (s_fw_wstrb),
        .s_fw_wvalid      (s_fw_wvalid),
        .s_fw_wready      (s_fw_wready),
        .s_fw_bresp       (s_fw_bresp),
        .s_fw_bvalid      (s_fw_bvalid),
        .s_fw_bready      (s_fw_bready),
        .s_fw_araddr      (s_fw_araddr),
        .s_fw_arvalid     (s_fw_arvalid),
        .s_fw_arready     (s_fw_arready),
        .s_fw_rdata       (s_fw_rdata),
        .s_fw_rresp       (s_fw_rresp),
        .s_fw_rvalid      (s_fw_rvalid),
        .s_fw_rready      (s_fw_rready),
        .fw_irq           (fw_irq),
        .cc_en            (cc_en),
        .csts_rdy         (csts_rdy),
        .csts_cfs         (csts_cfs),
        .csts_shst        (csts_shst),
        .state            (state),
        .ctl_clear        (ctl_clear),
        .fw_enable_ack    (fw_enable_ack),
        .fw_shutdown_done (fw_shutdown_done),
        .fw_reset_ack     (fw_reset_ack),
        .cfg_arb_burst    (cfg_arb_burst),
        .cfg_lbads        (cfg_lbads),
        .cfg_nn           (cfg_nn),
        .cfg_coal_thr     (cfg_coal_thr),
        .cfg_coal_time    (cfg_coal_time),
        .cfg_tick_div     (cfg_tick_div),
        .cfg_coal_disable (cfg_coal_disable),
        .busy_tags        (busy_tags),
        .mbx_valid        (mbx_valid),
        .mbx_tag          (mbx_tag),
        .mbx_sqid         (mbx_sqid),
        .mbx_pop          (mbx_pop),
        .fw_cmd_req_valid (fw_cmd_req_valid),
        .fw_cmd_req_ready (fw_cmd_req_ready),
        .fw_cmd_req_addr  (fw_cmd_req_addr),
        .fw_cmd_rsp_valid (fw_cmd_rsp_valid),
        .fw_cmd_rsp_data  (fw_cmd_rsp_data),
        .fwpost_valid     (fwpost_valid),
        .fwpost_ready     (fwpost_ready),
        .fwpost_tag       (fwpost_tag),
        .fwpost_status    (fwpost_status),
        .fwpost_dw0       (fwpost_dw0),
        .fwpost_deferred  (fwpost_deferred),
        .fwpost_rsp_valid (fwpost_rsp_valid),
        .fwpost_rsp_busy  (fwpost_rsp_busy),
        .fwq_valid        (fwq_valid),
        .fwq_code         (fwq_code),
        .fwq_qid          (fwq_qid),
        .fwq_value        (fwq_value),
        .fwq_base         (fwq_base),
        .fwq_cqid         (fwq_cqid),
        .fwq_vector       (fwq_vector),
        .fwq_ien          (fwq_ien),
        .fwq_done         (fwq_done),
        .fwq_status       (fwq_status),
        .seq_evt_valid    (seq_evt_valid),
        .seq_evt_type     (seq_evt_type),
        .db_evt_valid     (db_evt_valid),
        .db_evt_cq        (db_evt_cq),
        .db_evt_qid       (db_evt_qid),
        .db_evt_reason    (db_evt_reason),
        .db_evt_value     (db_evt_value),
        .fetch_fatal      (fetch_fatal),
        .wr_fatal_valid   (wr_fatal_valid),
        .wr_fatal_msix    (wr_fatal_msix),
        .ftl_err_valid    (ftl_err_valid),
        .ftl_err_tag      (ftl_err_tag),
        .sq_del_done_valid(sq_del_done_valid),
        .sq_del_done_qid  (sq_del_done_qid)
    );

endmodule
