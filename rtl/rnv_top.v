// Rottnest-NVMe I/O queue engine
`include "rnv_defs.vh"

module rnv_top (
    input  wire                             clk,
    input  wire                             rst,

    // Host MMIO (BAR0)
    input  wire [`RNV_BAR0_ADDR_W-1:0]      s_bar0_awaddr,
    input  wire                             s_bar0_awvalid,
    output wire                             s_bar0_awready,
    input  wire [`RNV_REG_DATA_W-1:0]       s_bar0_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0]     s_bar0_wstrb,
    input  wire                             s_bar0_wvalid,
    output wire                             s_bar0_wready,
    output wire [1:0]                       s_bar0_bresp,
    output wire                             s_bar0_bvalid,
    input  wire                             s_bar0_bready,
    input  wire [`RNV_BAR0_ADDR_W-1:0]      s_bar0_araddr,
    input  wire                             s_bar0_arvalid,
    output wire                             s_bar0_arready,
    output wire [`RNV_REG_DATA_W-1:0]       s_bar0_rdata,
    output wire [1:0]                       s_bar0_rresp,
    output wire                             s_bar0_rvalid,
    input  wire                             s_bar0_rready,

    // Firmware registers
    input  wire [`RNV_FW_ADDR_W-1:0]        s_fw_awaddr,
    input  wire                             s_fw_awvalid,
    output wire                             s_fw_awready,
    input  wire [`RNV_REG_DATA_W-1:0]       s_fw_wdata,
    input  wire [`RNV_REG_DATA_W/8-1:0]     s_fw_wstrb,
    input  wire                             s_fw_wvalid,
    output wire                             s_fw_wready,
    output wire [1:0]                       s_fw_bresp,
    output wire                             s_fw_bvalid,
    input  wire                             s_fw_bready,
    input  wire [`RNV_FW_ADDR_W-1:0]        s_fw_araddr,
    input  wire                             s_fw_arvalid,
    output wire                             s_fw_arready,
    output wire [`RNV_REG_DATA_W-1:0]       s_fw_rdata,
    output wire [1:0]                       s_fw_rresp,
    output wire                             s_fw_rvalid,
    input  wire                             s_fw_rready,
    output wire                             fw_irq,

    // Host memory master
    output wire [`RNV_AXI_ID_W-1:0]         m_axi_awid,
    output wire [`RNV_ADDR_W-1:0]           m_axi_awaddr,
    output wire [`RNV_AXI_LEN_W-1:0]        m_axi_awlen,
    output wire [2:0]                       m_axi_awsize,
    output wire [1:0]                       m_axi_awburst,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    output wire [`RNV_DATA_W-1:0]           m_axi_wdata,
    output wire [`RNV_STRB_W-1:0]           m_axi_wstrb,
    output wire                             m_axi_wlast,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    input  wire [`RNV_AXI_ID_W-1:0]         m_axi_bid,
    input  wire [1:0]                       m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,
    output wire [`RNV_AXI_ID_W-1:0]         m_axi_arid,
    output wire [`RNV_ADDR_W-1:0]           m_axi_araddr,
    output wire [`RNV_AXI_LEN_W-1:0]        m_axi_arlen,
    output wire [2:0]                       m_axi_arsize,
    output wire [1:0]                       m_axi_arburst,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    input  wire [`RNV_AXI_ID_W-1:0]         m_axi_rid,
    input  wire [`RNV_DATA_W-1:0]           m_axi_rdata,
    input  wire [1:0]                       m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,

    // Media commands
    output wire                             m_media_cmd_valid,
    input  wire                             m_media_cmd_ready,
    output wire [`RNV_TAG_W-1:0]            m_media_cmd_tag,
    output wire [`RNV_OPC_W-1:0]            m_media_cmd_opcode,
    output wire [31:0]                      m_media_cmd_nsid,
    output wire [63:0]                      m_media_cmd_slba,
    output wire [31:0]                      m_media_cmd_cdw12,
    output wire [31:0]                      m_media_cmd_cdw13,
    output wire [31:0]                      m_media_cmd_cdw14,
    output wire [31:0]                      m_media_cmd_cdw15,
    output wire [`RNV_LEN_W-1:0]            m_media_cmd_len,

    // Write data to the media buffer
    output wire                             m_axis_h2m_tvalid,
    input  wire                             m_axis_h2m_tready,
    output wire [`RNV_DATA_W-1:0]           m_axis_h2m_tdata,
    output wire [`RNV_TAG_W-1:0]            m_axis_h2m_tid,
    output wire [`RNV_CHUNK_W:0]            m_axis_h2m_tuser,
    output wire                             m_axis_h2m_tlast,
    input  wire                             h2m_credit,

    // Read data from the media buffer
    input  wire                             s_axis_m2h_tvalid,
    output wire                             s_axis_m2h_tready,
    input  wire [`RNV_DATA_W-1:0]           s_axis_m2h_tdata,
    input  wire [`RNV_TAG_W-1:0]            s_axis_m2h_tid,
    input  wire [`RNV_CHUNK_W-1:0]          s_axis_m2h_tuser,
    input  wire                             s_axis_m2h_tlast,

    // Media done
    input  wire                             s_media_done_valid,
    output wire                             s_media_done_ready,
    input  wire [`RNV_TAG_W-1:0]            s_media_done_tag,
    input  wire [`RNV_STATUS_W-1:0]         s_media_done_status,

    // Media abort
    output wire                             media_abort_req,
    input  wire                             media_abort_ack,

    // Endpoint configuration state
    input  wire                             msix_enable,
    input  wire                             msix_function_mask,
    input  wire                             bus_master_enable
);

    // Controller sequencing
    wire                                    ctl_stop;
    wire                                    ctl_clear;
    wire                                    fetch_en_admin;
    wire                                    fetch_en_io;
    wire                                    io_ar_pending;
    wire                                    io_fetch_open;
    wire [2:0]                              cfg_arb_burst;
    wire [3:0]                              cfg_lbads;
    wire [31:0]                             cfg_nn;
    wire [7:0]                              cfg_coal_thr;
    wire [7:0]                              cfg_coal_time;
    wire [15:0]                             cfg_tick_div;
    wire [`RNV_NUM_VEC-1:0]                 cfg_coal_disable;
    wire                                    rd_idle;
    wire                                    wr_idle;
    wire                                    h2m_idle;
    wire                                    m2h_idle;
    wire [`RNV_BUSY_CNT_W-1:0]              busy_tags;

    // Queue operations from the registers
    wire                                    qop_valid;
    wire                                    qop_ready;
    wire [`RNV_QOP_W-1:0]                   qop_code;
    wire [`RNV_QID_W-1:0]                   qop_qid;
    wire [15:0]                             qop_value;
    wire [`RNV_PAGE_W-1:0]                  qop_base;
    wire [`RNV_QID_W-1:0]                   qop_cqid;
    wire [`RNV_VEC_W-1:0]                   qop_vector;
    wire                                    qop_ien;
    wire                                    qop_rsp_valid;
    wire [`RNV_QRES_W-1:0]                  qop_rsp_status;
    wire                                    sq_del_done_valid;
    wire [`RNV_QID_W-1:0]                   sq_del_done_qid;

    // Queue state flops
    wire [`RNV_NUM_Q-1:0]                   sq_ready;
    wire [`RNV_NUM_Q*`RNV_QID_W-1:0]        sq_cqid_flat;

    // Claim and consume
    wire                                    claim_valid;
    wire                                    claim_ready;
    wire [`RNV_QID_W-1:0]                   claim_sqid;
    wire [2:0]                              claim_count;
    wire                                    claim_rsp_valid;
    wire [2:0]                              claim_rsp_count;
    wire [`RNV_ADDR_W-1:0]                  claim_rsp_addr;
    wire                                    consume_valid;
    wire                                    consume_ready;
    wire [`RNV_QID_W-1:0]                   consume_sqid;
    wire [2:0]                              consume_count;
    wire                                    consume_rsp_valid;

    // Post
    wire                                    post_valid;
    wire                                    post_ready;
    wire [`RNV_QID_W-1:0]                   post_sqid;
    wire                                    post_deferred;
    wire                                    post_rsp_valid;
    wire                                    post_rsp_busy;
    wire [`RNV_ADDR_W-1:0]                  post_rsp_addr;
    wire                                    post_rsp_phase;
    wire [`RNV_QPTR_W-1:0]                  post_rsp_sqhd;
    wire [`RNV_VEC_W-1:0]                   post_rsp_vector;
    wire                                    post_rsp_ien;

    // Tag reservation
    wire [2:0]                              rsv_avail;
    wire [2:0]                              rsv_avail_io;
    wire                                    rsv_valid;
    wire [2:0]                              rsv_count;
    wire                                    unrsv_valid;
    wire [2:0]                              unrsv_count;

    // Fetched entries
    wire                                    fbeat_valid;
    wire [`RNV_QID_W-1:0]                   fbeat_sqid;
    wire                                    fbeat_half;
    wire [`RNV_DATA_W-1:0]                  fbeat_data;
    wire                                    fbeat_drop;
    wire                                    cons_done_valid;
    wire [2:0]                              cons_done_count;
    wire                                    fetch_fatal;

    // Read channel clients
    wire                                    fetch_ar_valid;
    wire                                    fetch_ar_ready;
    wire [`RNV_ADDR_W-1:0]                  fetch_ar_addr;
    wire [`RNV_AXI_LEN_W-1:0]               fetch_ar_len;
    wire                                    fetch_r_valid;
    wire                                    fetch_r_ready;
    wire [`RNV_DATA_W-1:0]                  fetch_r_data;
    wire [1:0]                              fetch_r_resp;
    wire                                    fetch_r_last;
    wire                                    list_ar_valid;
    wire                                    list_ar_ready;
    wire [`RNV_ADDR_W-1:0]                  list_ar_addr;
    wire [`RNV_AXI_LEN_W-1:0]               list_ar_len;
    wire                                    list_r_valid;
    wire                                    list_r_ready;
    wire [`RNV_DATA_W-1:0]                  list_r_data;
    wire [1:0]                              list_r_resp;
    wire                                    list_r_last;
    wire                                    data_ar_valid;
    wire                                    data_ar_ready;
    wire [`RNV_ADDR_W-1:0]                  data_ar_addr;
    wire [`RNV_AXI_LEN_W-1:0]               data_ar_len;
    wire                                    data_r_valid;
    wire                                    data_r_ready;
    wire [`RNV_DATA_W-1:0]                  data_r_data;
    wire [1:0]                              data_r_resp;
    wire                                    data_r_last;

    // Write channel clients
    wire                                    m2h_aw_valid;
    wire                                    m2h_aw_ready;
    wire [`RNV_ADDR_W-1:0]                  m2h_aw_addr;
    wire [`RNV_AXI_LEN_W-1:0]               m2h_aw_len;
    wire [`RNV_TAG_W-1:0]                   m2h_aw_tag;
    wire                                    m2h_w_valid;
    wire                                    m2h_w_ready;
    wire [`RNV_DATA_W-1:0]                  m2h_w_data;
    wire [`RNV_STRB_W-1:0]                  m2h_w_strb;
    wire                                    m2h_w_last;
    wire                                    cq_aw_valid;
    wire                                    cq_aw_ready;
    wire [`RNV_ADDR_W-1:0]                  cq_aw_addr;
    wire                                    cq_w_valid;
    wire                                    cq_w_ready;
    wire [`RNV_DATA_W-1:0]                  cq_w_data;
    wire [`RNV_STRB_W-1:0]                  cq_w_strb;
    wire                                    msg_aw_valid;
    wire                                    msg_aw_ready;
    wire [`RNV_ADDR_W-1:0]                  msg_aw_addr;
    wire                                    msg_w_valid;
    wire                                    msg_w_ready;
    wire [`RNV_DATA_W-1:0]                  msg_w_data;
    wire [`RNV_STRB_W-1:0]                  msg_w_strb;
    wire [`RNV_WR_CNT_W-1:0]                wr_issue_count;
    wire [`RNV_WR_CNT_W-1:0]                wr_ack_count;
    wire                                    wr_err_valid;
    wire [`RNV_TAG_W-1:0]                   wr_err_tag;
    wire                                    wr_fatal_valid;
    wire                                    wr_fatal_msix;

    // Media dispatch and PRP walker
    wire                                    disp_valid;
    wire                                    disp_ready;
    wire [`RNV_TAG_W-1:0]                   disp_tag;
    wire [`RNV_CLASS_W-1:0]                 disp_class;
    wire                                    prp_list_done;
    wire                                    prp_slot_free;
    wire                                    prp_write_slot_ok;
    wire                                    prp_cmd_req_valid;
    wire                                    prp_cmd_req_ready;
    wire [`RNV_TAG_W:0]                     prp_cmd_req_addr;
    wire                                    prp_cmd_req_write;
    wire [`RNV_LANE_W-1:0]                  prp_cmd_req_lane;
    wire [63:0]                             prp_cmd_req_wdata;
    wire                                    prp_cmd_rsp_valid;
    wire [`RNV_DATA_W-1:0]                  prp_cmd_rsp_data;
    wire                                    ttw_valid;
    wire                                    ttw_ready;
    wire [`RNV_TAG_W-1:0]                   ttw_tag;
    wire [`RNV_LEN_W-1:0]                   ttw_len;
    wire [2:0]                              ttw_unit_offset;
    wire [`RNV_SLOT_W-1:0]                  ttw_slot;
    wire                                    ttw_slot_valid;
    wire                                    ttw_write;
    wire                                    ttr_req_valid;
    wire                                    ttr_req_ready;
    wire [`RNV_TAG_W-1:0]                   ttr_req_tag;
    wire                                    ttr_rsp_valid;
    wire [`RNV_LEN_W-1:0]                   ttr_rsp_len;
    wire [`RNV_SLOT_W-1:0]                  ttr_rsp_slot;
    wire                                    ttr_rsp_slot_valid;
    wire                                    ttr_rsp_write;
    wire [2:0]                              ttr_rsp_unit_offset;
    wire                                    rej_valid;
    wire                                    rej_ready;
    wire [`RNV_TAG_W-1:0]                   rej_tag;
    wire [`RNV_STATUS_W-1:0]                rej_status;
    wire                                    h2m_cmd_valid;
    wire [`RNV_TAG_W-1:0]                   h2m_cmd_tag;
    wire                                    media_acc_valid;
    wire [`RNV_TAG_W-1:0]                   media_acc_tag;
    wire                                    m2h_held_valid;
    wire [`RNV_TAG_W-1:0]                   m2h_held_tag;

    // Chunk resolution
    wire                                    h2m_res_req_valid;
    wire                                    h2m_res_req_ready;
    wire [`RNV_TAG_W-1:0]                   h2m_res_req_tag;
    wire [`RNV_CHUNK_W-1:0]                 h2m_res_req_chunk;
    wire                                    h2m_res_rsp_valid;
    wire                                    h2m_res_rsp_err;
    wire                                    h2m_res_rsp_last;
    wire [`RNV_ADDR_W-1:0]                  h2m_res_rsp_addr0;
    wire [`RNV_SEG_LEN_W-1:0]               h2m_res_rsp_len0;
    wire [`RNV_ADDR_W-1:0]                  h2m_res_rsp_addr1;
    wire [`RNV_SEG_LEN_W-1:0]               h2m_res_rsp_len1;
    wire                                    m2h_res_req_valid;
    wire                                    m2h_res_req_ready;
    wire [`RNV_TAG_W-1:0]                   m2h_res_req_tag;
    wire [`RNV_CHUNK_W-1:0]                 m2h_res_req_chunk;
    wire                                    m2h_res_rsp_valid;
    wire                                    m2h_res_rsp_err;
    // M2H needs no last flag; the walker's bound checker reads this one.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                                    m2h_res_rsp_last;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`RNV_ADDR_W-1:0]                  m2h_res_rsp_addr0;
    wire [`RNV_SEG_LEN_W-1:0]               m2h_res_rsp_len0;
    wire [`RNV_ADDR_W-1:0]                  m2h_res_rsp_addr1;
    wire [`RNV_SEG_LEN_W-1:0]               m2h_res_rsp_len1;

    // Data mover side signals
    wire [`RNV_NUM_TAGS-1:0]                h2m_open;
    wire                                    h2m_err_valid;
    wire [`RNV_TAG_W-1:0]                   h2m_err_tag;
    wire                                    ftl_err_valid;
    wire [`RNV_TAG_W-1:0]                   ftl_err_tag;
    wire                                    ftl_evt_valid;
    wire [`RNV_TAG_W-1:0]                   ftl_evt_tag;
    wire                                    done_valid;
    wire                                    done_ready;
    wire [`RNV_TAG_W-1:0]                   done_tag;
    wire [`RNV_STATUS_W-1:0]                done_status;
    wire [`RNV_WR_CNT_W-1:0]                done_fence;

    // Mailbox and firmware posts
    wire                                    mbx_valid;
    wire [`RNV_TAG_W-1:0]                   mbx_tag;
    wire [`RNV_QID_W-1:0]                   mbx_sqid;
    wire                                    mbx_pop;
    wire                                    fw_cmd_req_valid;
    wire                                    fw_cmd_req_ready;
    wire [`RNV_TAG_W:0]                     fw_cmd_req_addr;
    wire                                    fw_cmd_rsp_valid;
    wire [`RNV_DATA_W-1:0]                  fw_cmd_rsp_data;
    wire                                    fwpost_valid;
    wire                                    fwpost_ready;
    wire [`RNV_TAG_W-1:0]                   fwpost_tag;
    wire [`RNV_STATUS_W-1:0]                fwpost_status;
    wire [31:0]                             fwpost_dw0;
    wire                                    fwpost_deferred;
    wire                                    fwpost_rsp_valid;
    wire                                    fwpost_rsp_busy;

    // Completion requests and tag release
    wire                                    creq_valid;
    wire                                    creq_ready;
    wire [`RNV_TAG_W-1:0]                   creq_tag;
    wire [`RNV_QID_W-1:0]                   creq_sqid;
    wire [`RNV_CID_W-1:0]                   creq_cid;
    wire [`RNV_STATUS_W-1:0]                creq_status;
    wire [31:0]                             creq_dw0;
    wire                                    creq_deferred;
    wire                                    creq_fw;
    wire                                    tag_free_valid;
    wire [`RNV_TAG_W-1:0]                   tag_free_tag;

    // Interrupt events and the MSI-X window
    wire                                    irq_evt_valid;
    wire [`RNV_VEC_W-1:0]                   irq_evt_vector;
    wire                                    msix_req_valid;
    wire                                    msix_req_ready;
    wire                                    msix_req_write;
    wire [`RNV_MSIX_IDX_W-1:0]              msix_req_index;
    wire [`RNV_REG_DATA_W-1:0]              msix_req_wdata;
    wire [`RNV_REG_DATA_W/8-1:0]            msix_req_wstrb;
    wire                                    msix_rsp_valid;
    wire [`RNV_REG_DATA_W-1:0]              msix_rsp_rdata;

    // Registers and doorbells
    rnv_regs u_regs (
        .clk               (clk),
        .rst               (rst),
        .s_bar0_awaddr     (s_bar0_awaddr),
        .s_bar0_awvalid    (s_bar0_awvalid),
        .s_bar0_awready    (s_bar0_awready),
        .s_bar0_wdata      (s_bar0_wdata),
        .s_bar0_wstrb      (s_bar0_wstrb),
        .s_bar0_wvalid     (s_bar0_wvalid),
        .s_bar0_wready     (s_bar0_wready),
        .s_bar0_bresp      (s_bar0_bresp),
        .s_bar0_bvalid     (s_bar0_bvalid),
        .s_bar0_bready     (s_bar0_bready),
        .s_bar0_araddr     (s_bar0_araddr),
        .s_bar0_arvalid    (s_bar0_arvalid),
        .s_bar0_arready    (s_bar0_arready),
        .s_bar0_rdata      (s_bar0_rdata),
        .s_bar0_rresp      (s_bar0_rresp),
        .s_bar0_rvalid     (s_bar0_rvalid),
        .s_bar0_rready     (s_bar0_rready),
        .s_fw_awaddr       (s_fw_awaddr),
        .s_fw_awvalid      (s_fw_awvalid),
        .s_fw_awready      (s_fw_awready),
        .s_fw_wdata        (s_fw_wdata),
        .s_fw_wstrb        (s_fw_wstrb),
        .s_fw_wvalid       (s_fw_wvalid),
        .s_fw_wready       (s_fw_wready),
        .s_fw_bresp        (s_fw_bresp),
        .s_fw_bvalid       (s_fw_bvalid),
        .s_fw_bready       (s_fw_bready),
        .s_fw_araddr       (s_fw_araddr),
        .s_fw_arvalid      (s_fw_arvalid),
        .s_fw_arready      (s_fw_arready),
        .s_fw_rdata        (s_fw_rdata),
        .s_fw_rresp        (s_fw_rresp),
        .s_fw_rvalid       (s_fw_rvalid),
        .s_fw_rready       (s_fw_rready),
        .fw_irq            (fw_irq),
        .qop_valid         (qop_valid),
        .qop_ready         (qop_ready),
        .qop_code          (qop_code),
        .qop_qid           (qop_qid),
        .qop_value         (qop_value),
        .qop_base          (qop_base),
        .qop_cqid          (qop_cqid),
        .qop_vector        (qop_vector),
        .qop_ien           (qop_ien),
        .qop_rsp_valid     (qop_rsp_valid),
        .qop_rsp_status    (qop_rsp_status),
        .sq_del_done_valid (sq_del_done_valid),
        .sq_del_done_qid   (sq_del_done_qid),
        .fetch_en_admin    (fetch_en_admin),
        .fetch_en_io       (fetch_en_io),
        .io_ar_pending     (io_ar_pending),
        .io_fetch_open     (io_fetch_open),
        .fetch_fatal       (fetch_fatal),
        .wr_fatal_valid    (wr_fatal_valid),
        .wr_fatal_msix     (wr_fatal_msix),
        .ftl_err_valid     (ftl_evt_valid),
        .ftl_err_tag       (ftl_evt_tag),
        .cfg_arb_burst     (cfg_arb_burst),
        .cfg_lbads         (cfg_lbads),
        .cfg_nn            (cfg_nn),
        .cfg_coal_thr      (cfg_coal_thr),
        .cfg_coal_time     (cfg_coal_time),
        .cfg_tick_div      (cfg_tick_div),
        .cfg_coal_disable  (cfg_coal_disable),
        .msix_req_valid    (msix_req_valid),
        .msix_req_ready    (msix_req_ready),
        .msix_req_write    (msix_req_write),
        .msix_req_index    (msix_req_index),
        .msix_req_wdata    (msix_req_wdata),
        .msix_req_wstrb    (msix_req_wstrb),
        .msix_rsp_valid    (msix_rsp_valid),
        .msix_rsp_rdata    (msix_rsp_rdata),
        .mbx_valid         (mbx_valid),
        .mbx_tag           (mbx_tag),
        .mbx_sqid          (mbx_sqid),
        .mbx_pop           (mbx_pop),
        .fw_cmd_req_valid  (fw_cmd_req_valid),
        .fw_cmd_req_ready  (fw_cmd_req_ready),
        .fw_cmd_req_addr   (fw_cmd_req_addr),
        .fw_cmd_rsp_valid  (fw_cmd_rsp_valid),
        .fw_cmd_rsp_data   (fw_cmd_rsp_data),
        .fwpost_valid      (fwpost_valid),
        .fwpost_ready      (fwpost_ready),
        .fwpost_tag        (fwpost_tag),
        .fwpost_status     (fwpost_status),
        .fwpost_dw0        (fwpost_dw0),
        .fwpost_deferred   (fwpost_deferred),
        .fwpost_rsp_valid  (fwpost_rsp_valid),
        .fwpost_rsp_busy   (fwpost_rsp_busy),
        .busy_tags         (busy_tags),
        .ctl_stop          (ctl_stop),
        .ctl_clear         (ctl_clear),
        .rd_idle           (rd_idle),
        .wr_idle           (wr_idle),
        .h2m_idle          (h2m_idle),
        .m2h_idle          (m2h_idle),
        .media_abort_req   (media_abort_req),
        .media_abort_ack   (media_abort_ack)
    );

    // Queue context store
    rnv_qctx u_qctx (
        .clk               (clk),
        .rst               (rst),
        .ctl_clear         (ctl_clear),
        .qop_valid         (qop_valid),
        .qop_ready         (qop_ready),
        .qop_code          (qop_code),
        .qop_qid           (qop_qid),
        .qop_value         (qop_value),
        .qop_base          (qop_base),
        .qop_cqid          (qop_cqid),
        .qop_vector        (qop_vector),
        .qop_ien           (qop_ien),
        .qop_rsp_valid     (qop_rsp_valid),
        .qop_rsp_status    (qop_rsp_status),
        .sq_del_done_valid (sq_del_done_valid),
        .sq_del_done_qid   (sq_del_done_qid),
        .claim_valid       (claim_valid),
        .claim_ready       (claim_ready),
        .claim_sqid        (claim_sqid),
        .claim_count       (claim_count),
        .claim_rsp_valid   (claim_rsp_valid),
        .claim_rsp_count   (claim_rsp_count),
        .claim_rsp_addr    (claim_rsp_addr),
        .consume_valid     (consume_valid),
        .consume_ready     (consume_ready),
        .consume_sqid      (consume_sqid),
        .consume_count     (consume_count),
        .consume_rsp_valid (consume_rsp_valid),
        .post_valid        (post_valid),
        .post_ready        (post_ready),
        .post_sqid         (post_sqid),
        .post_deferred     (post_deferred),
        .post_rsp_valid    (post_rsp_valid),
        .post_rsp_busy     (post_rsp_busy),
        .post_rsp_addr     (post_rsp_addr),
        .post_rsp_phase    (post_rsp_phase),
        .post_rsp_sqhd     (post_rsp_sqhd),
        .post_rsp_vector   (post_rsp_vector),
        .post_rsp_ien      (post_rsp_ien),
        .sq_ready          (sq_ready),
        .sq_cqid_flat      (sq_cqid_flat)
    );

    // SQ arbiter and fetch
    rnv_sq_fetch u_sq_fetch (
        .clk               (clk),
        .rst               (rst),
        .ctl_clear         (ctl_clear),
        .fetch_en_admin    (fetch_en_admin),
        .fetch_en_io       (fetch_en_io),
        .cfg_arb_burst     (cfg_arb_burst),
        .sq_ready          (sq_ready),
        .rsv_avail         (rsv_avail),
        .rsv_avail_io      (rsv_avail_io),
        .rsv_valid         (rsv_valid),
        .rsv_count         (rsv_count),
        .unrsv_valid       (unrsv_valid),
        .unrsv_count       (unrsv_count),
        .claim_valid       (claim_valid),
        .claim_ready       (claim_ready),
        .claim_sqid        (claim_sqid),
        .claim_count       (claim_count),
        .claim_rsp_valid   (claim_rsp_valid),
        .claim_rsp_count   (claim_rsp_count),
        .claim_rsp_addr    (claim_rsp_addr),
        .consume_valid     (consume_valid),
        .consume_ready     (consume_ready),
        .consume_sqid      (consume_sqid),
        .consume_count     (consume_count),
        .consume_rsp_valid (consume_rsp_valid),
        .fetch_ar_valid    (fetch_ar_valid),
        .fetch_ar_ready    (fetch_ar_ready),
        .fetch_ar_addr     (fetch_ar_addr),
        .fetch_ar_len      (fetch_ar_len),
        .fetch_r_valid     (fetch_r_valid),
        .fetch_r_ready     (fetch_r_ready),
        .fetch_r_data      (fetch_r_data),
        .fetch_r_resp      (fetch_r_resp),
        .fetch_r_last      (fetch_r_last),
        .fbeat_valid       (fbeat_valid),
        .fbeat_sqid        (fbeat_sqid),
        .fbeat_half        (fbeat_half),
        .fbeat_data        (fbeat_data),
        .fbeat_drop        (fbeat_drop),
        .cons_done_valid   (cons_done_valid),
        .cons_done_count   (cons_done_count),
        .fetch_fatal       (fetch_fatal),
        .io_ar_pending     (io_ar_pending),
        .io_fetch_open     (io_fetch_open)
    );

    // Command tracker
    rnv_tracker u_tracker (
        .clk                (clk),
        .rst                (rst),
        .ctl_clear          (ctl_clear),
        .ctl_stop           (ctl_stop),
        .rsv_avail          (rsv_avail),
        .rsv_avail_io       (rsv_avail_io),
        .cfg_lbads          (cfg_lbads),
        .fetch_fatal        (fetch_fatal),
        .rsv_valid          (rsv_valid),
        .rsv_count          (rsv_count),
        .unrsv_valid        (unrsv_valid),
        .unrsv_count        (unrsv_count),
        .fbeat_valid        (fbeat_valid),
        .fbeat_sqid         (fbeat_sqid),
        .fbeat_half         (fbeat_half),
        .fbeat_data         (fbeat_data),
        .fbeat_drop         (fbeat_drop),
        .cons_done_valid    (cons_done_valid),
        .cons_done_count    (cons_done_count),
        .disp_valid         (disp_valid),
        .disp_ready         (disp_ready),
        .disp_tag           (disp_tag),
        .disp_class         (disp_class),
        .prp_list_done      (prp_list_done),
        .prp_slot_free      (prp_slot_free),
        .prp_write_slot_ok  (prp_write_slot_ok),
        .prp_cmd_req_valid  (prp_cmd_req_valid),
        .prp_cmd_req_ready  (prp_cmd_req_ready),
        .prp_cmd_req_addr   (prp_cmd_req_addr),
        .prp_cmd_req_write  (prp_cmd_req_write),
        .prp_cmd_req_lane   (prp_cmd_req_lane),
        .prp_cmd_req_wdata  (prp_cmd_req_wdata),
        .prp_cmd_rsp_valid  (prp_cmd_rsp_valid),
        .prp_cmd_rsp_data   (prp_cmd_rsp_data),
        .ttw_valid          (ttw_valid),
        .ttw_ready          (ttw_ready),
        .ttw_tag            (ttw_tag),
        .ttw_len            (ttw_len),
        .ttw_unit_offset    (ttw_unit_offset),
        .ttw_slot           (ttw_slot),
        .ttw_slot_valid     (ttw_slot_valid),
        .ttw_write          (ttw_write),
        .ttr_req_valid      (ttr_req_valid),
        .ttr_req_ready      (ttr_req_ready),
        .ttr_req_tag        (ttr_req_tag),
        .ttr_rsp_valid      (ttr_rsp_valid),
        .ttr_rsp_len        (ttr_rsp_len),
        .ttr_rsp_slot       (ttr_rsp_slot),
        .ttr_rsp_slot_valid (ttr_rsp_slot_valid),
        .ttr_rsp_write      (ttr_rsp_write),
        .ttr_rsp_unit_offset (ttr_rsp_unit_offset),
        .rej_valid          (rej_valid),
        .rej_ready          (rej_ready),
        .rej_tag            (rej_tag),
        .rej_status         (rej_status),
        .mbx_valid          (mbx_valid),
        .mbx_tag            (mbx_tag),
        .mbx_sqid           (mbx_sqid),
        .mbx_pop            (mbx_pop),
        .fw_cmd_req_valid   (fw_cmd_req_valid),
        .fw_cmd_req_ready   (fw_cmd_req_ready),
        .fw_cmd_req_addr    (fw_cmd_req_addr),
        .fw_cmd_rsp_valid   (fw_cmd_rsp_valid),
        .fw_cmd_rsp_data    (fw_cmd_rsp_data),
        .fwpost_valid       (fwpost_valid),
        .fwpost_ready       (fwpost_ready),
        .fwpost_tag         (fwpost_tag),
        .fwpost_status      (fwpost_status),
        .fwpost_dw0         (fwpost_dw0),
        .fwpost_deferred    (fwpost_deferred),
        .done_valid         (done_valid),
        .done_ready         (done_ready),
        .done_tag           (done_tag),
        .done_status        (done_status),
        .done_fence         (done_fence),
        .wr_ack_count       (wr_ack_count),
        .wr_err_valid       (wr_err_valid),
        .wr_err_tag         (wr_err_tag),
        .h2m_err_valid      (h2m_err_valid),
        .h2m_err_tag        (h2m_err_tag),
        .ftl_err_valid      (ftl_err_valid),
        .ftl_err_tag        (ftl_err_tag),
        .creq_valid         (creq_valid),
        .creq_ready         (creq_ready),
        .creq_tag           (creq_tag),
        .creq_sqid          (creq_sqid),
        .creq_cid           (creq_cid),
        .creq_status        (creq_status),
        .creq_dw0           (creq_dw0),
        .creq_deferred      (creq_deferred),
        .creq_fw            (creq_fw),
        .tag_free_valid     (tag_free_valid),
        .tag_free_tag       (tag_free_tag),
        .busy_tags          (busy_tags)
    );

    // PRP walker
    rnv_prp u_prp (
        .clk                (clk),
        .rst                (rst),
        .ctl_clear          (ctl_clear),
        .ctl_stop           (ctl_stop),
        .cfg_lbads          (cfg_lbads),
        .cfg_nn             (cfg_nn),
        .disp_valid         (disp_valid),
        .disp_ready         (disp_ready),
        .disp_tag           (disp_tag),
        .disp_class         (disp_class),
        .prp_list_done      (prp_list_done),
        .prp_slot_free      (prp_slot_free),
        .prp_write_slot_ok  (prp_write_slot_ok),
        .prp_cmd_req_valid  (prp_cmd_req_valid),
        .prp_cmd_req_ready  (prp_cmd_req_ready),
        .prp_cmd_req_addr   (prp_cmd_req_addr),
        .prp_cmd_req_write  (prp_cmd_req_write),
        .prp_cmd_req_lane   (prp_cmd_req_lane),
        .prp_cmd_req_wdata  (prp_cmd_req_wdata),
        .prp_cmd_rsp_valid  (prp_cmd_rsp_valid),
        .prp_cmd_rsp_data   (prp_cmd_rsp_data),
        .ttw_valid          (ttw_valid),
        .ttw_ready          (ttw_ready),
        .ttw_tag            (ttw_tag),
        .ttw_len            (ttw_len),
        .ttw_unit_offset    (ttw_unit_offset),
        .ttw_slot           (ttw_slot),
        .ttw_slot_valid     (ttw_slot_valid),
        .ttw_write          (ttw_write),
        .ttr_req_valid      (ttr_req_valid),
        .ttr_req_ready      (ttr_req_ready),
        .ttr_req_tag        (ttr_req_tag),
        .ttr_rsp_valid      (ttr_rsp_valid),
        .ttr_rsp_len        (ttr_rsp_len),
        .ttr_rsp_slot       (ttr_rsp_slot),
        .ttr_rsp_slot_valid (ttr_rsp_slot_valid),
        .ttr_rsp_write      (ttr_rsp_write),
        .ttr_rsp_unit_offset (ttr_rsp_unit_offset),
        .rej_valid          (rej_valid),
        .rej_ready          (rej_ready),
        .rej_tag            (rej_tag),
        .rej_status         (rej_status),
        .list_ar_valid      (list_ar_valid),
        .list_ar_ready      (list_ar_ready),
        .list_ar_addr       (list_ar_addr),
        .list_ar_len        (list_ar_len),
        .list_r_valid       (list_r_valid),
        .list_r_ready       (list_r_ready),
        .list_r_data        (list_r_data),
        .list_r_resp        (list_r_resp),
        .list_r_last        (list_r_last),
        .m_media_cmd_valid  (m_media_cmd_valid),
        .m_media_cmd_ready  (m_media_cmd_ready),
        .m_media_cmd_tag    (m_media_cmd_tag),
        .m_media_cmd_opcode (m_media_cmd_opcode),
        .m_media_cmd_nsid   (m_media_cmd_nsid),
        .m_media_cmd_slba   (m_media_cmd_slba),
        .m_media_cmd_cdw12  (m_media_cmd_cdw12),
        .m_media_cmd_cdw13  (m_media_cmd_cdw13),
        .m_media_cmd_cdw14  (m_media_cmd_cdw14),
        .m_media_cmd_cdw15  (m_media_cmd_cdw15),
        .m_media_cmd_len    (m_media_cmd_len),
        .h2m_cmd_valid      (h2m_cmd_valid),
        .h2m_cmd_tag        (h2m_cmd_tag),
        .media_acc_valid    (media_acc_valid),
        .media_acc_tag      (media_acc_tag),
        .h2m_res_req_valid  (h2m_res_req_valid),
        .h2m_res_req_ready  (h2m_res_req_ready),
        .h2m_res_req_tag    (h2m_res_req_tag),
        .h2m_res_req_chunk  (h2m_res_req_chunk),
        .h2m_res_rsp_valid  (h2m_res_rsp_valid),
        .h2m_res_rsp_err    (h2m_res_rsp_err),
        .h2m_res_rsp_last   (h2m_res_rsp_last),
        .h2m_res_rsp_addr0  (h2m_res_rsp_addr0),
        .h2m_res_rsp_len0   (h2m_res_rsp_len0),
        .h2m_res_rsp_addr1  (h2m_res_rsp_addr1),
        .h2m_res_rsp_len1   (h2m_res_rsp_len1),
        .m2h_res_req_valid  (m2h_res_req_valid),
        .m2h_res_req_ready  (m2h_res_req_ready),
        .m2h_res_req_tag    (m2h_res_req_tag),
        .m2h_res_req_chunk  (m2h_res_req_chunk),
        .m2h_res_rsp_valid  (m2h_res_rsp_valid),
        .m2h_res_rsp_err    (m2h_res_rsp_err),
        .m2h_res_rsp_last   (m2h_res_rsp_last),
        .m2h_res_rsp_addr0  (m2h_res_rsp_addr0),
        .m2h_res_rsp_len0   (m2h_res_rsp_len0),
        .m2h_res_rsp_addr1  (m2h_res_rsp_addr1),
        .m2h_res_rsp_len1   (m2h_res_rsp_len1),
        .tag_free_valid     (tag_free_valid),
        .tag_free_tag       (tag_free_tag)
    );

    // Host-to-media data
    rnv_dma_h2m u_dma_h2m (
        .clk               (clk),
        .rst               (rst),
        .ctl_clear         (ctl_clear),
        .ctl_stop          (ctl_stop),
        .h2m_cmd_valid     (h2m_cmd_valid),
        .h2m_cmd_tag       (h2m_cmd_tag),
        .h2m_credit        (h2m_credit),
        .m2h_held_valid    (m2h_held_valid),
        .m2h_held_tag      (m2h_held_tag),
        .h2m_res_req_valid (h2m_res_req_valid),
        .h2m_res_req_ready (h2m_res_req_ready),
        .h2m_res_req_tag   (h2m_res_req_tag),
        .h2m_res_req_chunk (h2m_res_req_chunk),
        .h2m_res_rsp_valid (h2m_res_rsp_valid),
        .h2m_res_rsp_err   (h2m_res_rsp_err),
        .h2m_res_rsp_last  (h2m_res_rsp_last),
        .h2m_res_rsp_addr0 (h2m_res_rsp_addr0),
        .h2m_res_rsp_len0  (h2m_res_rsp_len0),
        .h2m_res_rsp_addr1 (h2m_res_rsp_addr1),
        .h2m_res_rsp_len1  (h2m_res_rsp_len1),
        .data_ar_valid     (data_ar_valid),
        .data_ar_ready     (data_ar_ready),
        .data_ar_addr      (data_ar_addr),
        .data_ar_len       (data_ar_len),
        .data_r_valid      (data_r_valid),
        .data_r_ready      (data_r_ready),
        .data_r_data       (data_r_data),
        .data_r_resp       (data_r_resp),
        .data_r_last       (data_r_last),
        .m_axis_h2m_tvalid (m_axis_h2m_tvalid),
        .m_axis_h2m_tready (m_axis_h2m_tready),
        .m_axis_h2m_tdata  (m_axis_h2m_tdata),
        .m_axis_h2m_tid    (m_axis_h2m_tid),
        .m_axis_h2m_tuser  (m_axis_h2m_tuser),
        .m_axis_h2m_tlast  (m_axis_h2m_tlast),
        .h2m_open          (h2m_open),
        .h2m_err_valid     (h2m_err_valid),
        .h2m_err_tag       (h2m_err_tag),
        .h2m_idle          (h2m_idle)
    );

    // Media-to-host data and done
    rnv_dma_m2h u_dma_m2h (
        .clk                 (clk),
        .rst                 (rst),
        .ctl_clear           (ctl_clear),
        .ctl_stop            (ctl_stop),
        .s_axis_m2h_tvalid   (s_axis_m2h_tvalid),
        .s_axis_m2h_tready   (s_axis_m2h_tready),
        .s_axis_m2h_tdata    (s_axis_m2h_tdata),
        .s_axis_m2h_tid      (s_axis_m2h_tid),
        .s_axis_m2h_tuser    (s_axis_m2h_tuser),
        .s_axis_m2h_tlast    (s_axis_m2h_tlast),
        .s_media_done_valid  (s_media_done_valid),
        .s_media_done_ready  (s_media_done_ready),
        .s_media_done_tag    (s_media_done_tag),
        .s_media_done_status (s_media_done_status),
        .media_acc_valid     (media_acc_valid),
        .media_acc_tag       (media_acc_tag),
        .m2h_res_req_valid   (m2h_res_req_valid),
        .m2h_res_req_ready   (m2h_res_req_ready),
        .m2h_res_req_tag     (m2h_res_req_tag),
        .m2h_res_req_chunk   (m2h_res_req_chunk),
        .m2h_res_rsp_valid   (m2h_res_rsp_valid),
        .m2h_res_rsp_err     (m2h_res_rsp_err),
        .m2h_res_rsp_addr0   (m2h_res_rsp_addr0),
        .m2h_res_rsp_len0    (m2h_res_rsp_len0),
        .m2h_res_rsp_addr1   (m2h_res_rsp_addr1),
        .m2h_res_rsp_len1    (m2h_res_rsp_len1),
        .m2h_aw_valid        (m2h_aw_valid),
        .m2h_aw_ready        (m2h_aw_ready),
        .m2h_aw_addr         (m2h_aw_addr),
        .m2h_aw_len          (m2h_aw_len),
        .m2h_aw_tag          (m2h_aw_tag),
        .m2h_w_valid         (m2h_w_valid),
        .m2h_w_ready         (m2h_w_ready),
        .m2h_w_data          (m2h_w_data),
        .m2h_w_strb          (m2h_w_strb),
        .m2h_w_last          (m2h_w_last),
        .wr_issue_count      (wr_issue_count),
        .h2m_open            (h2m_open),
        .done_valid          (done_valid),
        .done_ready          (done_ready),
        .done_tag            (done_tag),
        .done_status         (done_status),
        .done_fence          (done_fence),
        .ftl_err_valid       (ftl_err_valid),
        .ftl_err_tag         (ftl_err_tag),
        .ftl_evt_valid       (ftl_evt_valid),
        .ftl_evt_tag         (ftl_evt_tag),
        .m2h_held_valid      (m2h_held_valid),
        .m2h_held_tag        (m2h_held_tag),
        .m2h_idle            (m2h_idle)
    );

    // Read channel
    rnv_axi_rd u_axi_rd (
        .clk               (clk),
        .rst               (rst),
        .ctl_stop          (ctl_stop),
        .bus_master_enable (bus_master_enable),
        .fetch_ar_valid    (fetch_ar_valid),
        .fetch_ar_ready    (fetch_ar_ready),
        .fetch_ar_addr     (fetch_ar_addr),
        .fetch_ar_len      (fetch_ar_len),
        .fetch_r_valid     (fetch_r_valid),
        .fetch_r_ready     (fetch_r_ready),
        .fetch_r_data      (fetch_r_data),
        .fetch_r_resp      (fetch_r_resp),
        .fetch_r_last      (fetch_r_last),
        .list_ar_valid     (list_ar_valid),
        .list_ar_ready     (list_ar_ready),
        .list_ar_addr      (list_ar_addr),
        .list_ar_len       (list_ar_len),
        .list_r_valid      (list_r_valid),
        .list_r_ready      (list_r_ready),
        .list_r_data       (list_r_data),
        .list_r_resp       (list_r_resp),
        .list_r_last       (list_r_last),
        .data_ar_valid     (data_ar_valid),
        .data_ar_ready     (data_ar_ready),
        .data_ar_addr      (data_ar_addr),
        .data_ar_len       (data_ar_len),
        .data_r_valid      (data_r_valid),
        .data_r_ready      (data_r_ready),
        .data_r_data       (data_r_data),
        .data_r_resp       (data_r_resp),
        .data_r_last       (data_r_last),
        .m_axi_arid        (m_axi_arid),
        .m_axi_araddr      (m_axi_araddr),
        .m_axi_arlen       (m_axi_arlen),
        .m_axi_arsize      (m_axi_arsize),
        .m_axi_arburst     (m_axi_arburst),
        .m_axi_arvalid     (m_axi_arvalid),
        .m_axi_arready     (m_axi_arready),
        .m_axi_rid         (m_axi_rid),
        .m_axi_rdata       (m_axi_rdata),
        .m_axi_rresp       (m_axi_rresp),
        .m_axi_rlast       (m_axi_rlast),
        .m_axi_rvalid      (m_axi_rvalid),
        .m_axi_rready      (m_axi_rready),
        .rd_idle           (rd_idle)
    );

    // Write channel
    rnv_axi_wr u_axi_wr (
        .clk               (clk),
        .rst               (rst),
        .ctl_stop          (ctl_stop),
        .bus_master_enable (bus_master_enable),
        .m2h_aw_valid      (m2h_aw_valid),
        .m2h_aw_ready      (m2h_aw_ready),
        .m2h_aw_addr       (m2h_aw_addr),
        .m2h_aw_len        (m2h_aw_len),
        .m2h_aw_tag        (m2h_aw_tag),
        .m2h_w_valid       (m2h_w_valid),
        .m2h_w_ready       (m2h_w_ready),
        .m2h_w_data        (m2h_w_data),
        .m2h_w_strb        (m2h_w_strb),
        .m2h_w_last        (m2h_w_last),
        .cq_aw_valid       (cq_aw_valid),
        .cq_aw_ready       (cq_aw_ready),
        .cq_aw_addr        (cq_aw_addr),
        .cq_w_valid        (cq_w_valid),
        .cq_w_ready        (cq_w_ready),
        .cq_w_data         (cq_w_data),
        .cq_w_strb         (cq_w_strb),
        .msg_aw_valid      (msg_aw_valid),
        .msg_aw_ready      (msg_aw_ready),
        .msg_aw_addr       (msg_aw_addr),
        .msg_w_valid       (msg_w_valid),
        .msg_w_ready       (msg_w_ready),
        .msg_w_data        (msg_w_data),
        .msg_w_strb        (msg_w_strb),
        .m_axi_awid        (m_axi_awid),
        .m_axi_awaddr      (m_axi_awaddr),
        .m_axi_awlen       (m_axi_awlen),
        .m_axi_awsize      (m_axi_awsize),
        .m_axi_awburst     (m_axi_awburst),
        .m_axi_awvalid     (m_axi_awvalid),
        .m_axi_awready     (m_axi_awready),
        .m_axi_wdata       (m_axi_wdata),
        .m_axi_wstrb       (m_axi_wstrb),
        .m_axi_wlast       (m_axi_wlast),
        .m_axi_wvalid      (m_axi_wvalid),
        .m_axi_wready      (m_axi_wready),
        .m_axi_bid         (m_axi_bid),
        .m_axi_bresp       (m_axi_bresp),
        .m_axi_bvalid      (m_axi_bvalid),
        .m_axi_bready      (m_axi_bready),
        .wr_issue_count    (wr_issue_count),
        .wr_ack_count      (wr_ack_count),
        .wr_err_valid      (wr_err_valid),
        .wr_err_tag        (wr_err_tag),
        .wr_fatal_valid    (wr_fatal_valid),
        .wr_fatal_msix     (wr_fatal_msix),
        .wr_idle           (wr_idle)
    );

    // Completion engine
    rnv_cpl u_cpl (
        .clk              (clk),
        .rst              (rst),
        .ctl_clear        (ctl_clear),
        .sq_cqid_flat     (sq_cqid_flat),
        .creq_valid       (creq_valid),
        .creq_ready       (creq_ready),
        .creq_tag         (creq_tag),
        .creq_sqid        (creq_sqid),
        .creq_cid         (creq_cid),
        .creq_status      (creq_status),
        .creq_dw0         (creq_dw0),
        .creq_deferred    (creq_deferred),
        .creq_fw          (creq_fw),
        .post_valid       (post_valid),
        .post_ready       (post_ready),
        .post_sqid        (post_sqid),
        .post_deferred    (post_deferred),
        .post_rsp_valid   (post_rsp_valid),
        .post_rsp_busy    (post_rsp_busy),
        .post_rsp_addr    (post_rsp_addr),
        .post_rsp_phase   (post_rsp_phase),
        .post_rsp_sqhd    (post_rsp_sqhd),
        .post_rsp_vector  (post_rsp_vector),
        .post_rsp_ien     (post_rsp_ien),
        .cq_aw_valid      (cq_aw_valid),
        .cq_aw_ready      (cq_aw_ready),
        .cq_aw_addr       (cq_aw_addr),
        .cq_w_valid       (cq_w_valid),
        .cq_w_ready       (cq_w_ready),
        .cq_w_data        (cq_w_data),
        .cq_w_strb        (cq_w_strb),
        .irq_evt_valid    (irq_evt_valid),
        .irq_evt_vector   (irq_evt_vector),
        .tag_free_valid   (tag_free_valid),
        .tag_free_tag     (tag_free_tag),
        .fwpost_rsp_valid (fwpost_rsp_valid),
        .fwpost_rsp_busy  (fwpost_rsp_busy)
    );

    // Interrupt unit
    rnv_irq u_irq (
        .clk                (clk),
        .rst                (rst),
        .ctl_clear          (ctl_clear),
        .msix_enable        (msix_enable),
        .msix_function_mask (msix_function_mask),
        .cfg_coal_thr       (cfg_coal_thr),
        .cfg_coal_time      (cfg_coal_time),
        .cfg_tick_div       (cfg_tick_div),
        .cfg_coal_disable   (cfg_coal_disable),
        .irq_evt_valid      (irq_evt_valid),
        .irq_evt_vector     (irq_evt_vector),
        .msix_req_valid     (msix_req_valid),
        .msix_req_ready     (msix_req_ready),
        .msix_req_write     (msix_req_write),
        .msix_req_index     (msix_req_index),
        .msix_req_wdata     (msix_req_wdata),
        .msix_req_wstrb     (msix_req_wstrb),
        .msix_rsp_valid     (msix_rsp_valid),
        .msix_rsp_rdata     (msix_rsp_rdata),
        .msg_aw_valid       (msg_aw_valid),
        .msg_aw_ready       (msg_aw_ready),
        .msg_aw_addr        (msg_aw_addr),
        .msg_w_valid        (msg_w_valid),
        .msg_w_ready        (msg_w_ready),
        .msg_w_data         (msg_w_data),
        .msg_w_strb         (msg_w_strb)
    );

endmodule
