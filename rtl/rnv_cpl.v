// Completion engine
`include "rnv_defs.vh"

module rnv_cpl (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             ctl_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // The store resolves the CQ of post_sqid itself, so the CQ map is not needed here.
    input  wire [`RNV_NUM_Q*`RNV_QID_W-1:0] sq_cqid_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             creq_valid,
    output wire                             creq_ready,
    input  wire [           `RNV_TAG_W-1:0] creq_tag,
    input  wire [           `RNV_QID_W-1:0] creq_sqid,
    input  wire [           `RNV_CID_W-1:0] creq_cid,
    input  wire [        `RNV_STATUS_W-1:0] creq_status,
    input  wire [                     31:0] creq_dw0,
    input  wire                             creq_deferred,
    input  wire                             creq_fw,
    output wire                             post_valid,
    input  wire                             post_ready,
    output wire [           `RNV_QID_W-1:0] post_sqid,
    output wire                             post_deferred,
    input  wire                             post_rsp_valid,
    input  wire                             post_rsp_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slots are 16-byte aligned, so address bits 3:0 are zero and are not stored.
    input  wire [          `RNV_ADDR_W-1:0] post_rsp_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             post_rsp_phase,
    input  wire [          `RNV_QPTR_W-1:0] post_rsp_sqhd,
    input  wire [           `RNV_VEC_W-1:0] post_rsp_vector,
    input  wire                             post_rsp_ien,
    output wire                             cq_aw_valid,
    input  wire                             cq_aw_ready,
    output wire [          `RNV_ADDR_W-1:0] cq_aw_addr,
    output wire                             cq_w_valid,
    input  wire                             cq_w_ready,
    output wire [          `RNV_DATA_W-1:0] cq_w_data,
    output wire [          `RNV_STRB_W-1:0] cq_w_strb,
    output wire                             irq_evt_valid,
    output wire [           `RNV_VEC_W-1:0] irq_evt_vector,
    output wire                             tag_free_valid,
    output wire [           `RNV_TAG_W-1:0] tag_free_tag,
    output wire                             fwpost_rsp_valid,
    output wire                             fwpost_rsp_busy
);

    localparam SLOT_W = `RNV_ADDR_W - 4;
    localparam ENTRY_W     = 32 + `RNV_QID_W + `RNV_QPTR_W + `RNV_CID_W + `RNV_STATUS_W + 1 +
                             SLOT_W + `RNV_TAG_W + `RNV_VEC_W + 3;
    localparam CQE_W = 128;
    localparam CQE_STRB_W = CQE_W / 8;
    localparam ENTRY_DEPTH_LOG = 1;

    // Post handshake state
    reg                      post_wait_reg;

    // Entry queue
    wire                     entry_in_valid;
    wire                     entry_in_ready;
    wire [      ENTRY_W-1:0] entry_in_data;
    wire                     head_valid;
    wire                     head_pop;
    wire [      ENTRY_W-1:0] head_data;
    /* verilator lint_off UNUSEDSIGNAL */
    // Fill level is read only by the bound checker
    wire [ENTRY_DEPTH_LOG:0] entry_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Head entry fields
    wire [             31:0] head_dw0;
    wire [   `RNV_QID_W-1:0] head_sqid;
    wire [  `RNV_QPTR_W-1:0] head_sqhd;
    wire [   `RNV_CID_W-1:0] head_cid;
    wire [`RNV_STATUS_W-1:0] head_status;
    wire                     head_phase;
    wire [       SLOT_W-1:0] head_slot;
    wire [   `RNV_TAG_W-1:0] head_tag;
    wire [   `RNV_VEC_W-1:0] head_vector;
    wire                     head_ien;
    wire                     head_fw;
    wire                     head_busy;

    // Write channel progress
    reg                      aw_done_reg;
    reg                      w_done_reg;
    wire                     aw_fire;
    wire                     w_fire;

    // Output pulses
    reg                      irq_evt_valid_reg;
    reg  [   `RNV_VEC_W-1:0] irq_evt_vector_reg;
    reg                      tag_free_valid_reg;
    reg  [   `RNV_TAG_W-1:0] tag_free_tag_reg;
    reg                      fwpost_rsp_valid_reg;
    reg                      fwpost_rsp_busy_reg;

    wire                     rsp_take;
    wire [        CQE_W-1:0] head_cqe;

    // Issue the post straight from the request
    // The request is held by the tracker until the post response, so its payload
    // needs no copy here. A post starts only with a free entry place, because the
    // response cannot be held back.
    assign post_valid    = creq_valid && !post_wait_reg && entry_in_ready;
    assign post_sqid     = creq_sqid;
    assign post_deferred = creq_deferred;

    assign rsp_take      = post_rsp_valid && post_wait_reg;
    assign creq_ready    = rsp_take;

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            post_wait_reg <= 1'b0;
        end else if (rsp_take) begin
            post_wait_reg <= 1'b0;
        end else if (post_valid && post_ready) begin
            post_wait_reg <= 1'b1;
        end
    end

    // Queue the entry or the refusal
    assign entry_in_valid = rsp_take;
    assign entry_in_data = {
        creq_dw0,
        creq_sqid,
        post_rsp_sqhd,
        creq_cid,
        creq_status,
        post_rsp_phase,
        post_rsp_addr[`RNV_ADDR_W-1:4],
        creq_tag,
        post_rsp_vector,
        post_rsp_ien,
        creq_fw,
        post_rsp_busy
    };

    rnv_fifo #(
        .WIDTH    (ENTRY_W),
        .DEPTH_LOG(ENTRY_DEPTH_LOG)
    ) u_entries (
        .clk      (clk),
        .rst      (rst),
        .clear    (ctl_clear),
        .in_valid (entry_in_valid),
        .in_ready (entry_in_ready),
        .in_data  (entry_in_data),
        .out_valid(head_valid),
        .out_ready(head_pop),
        .out_data (head_data),
        .count    (entry_count)
    );

    assign {
        head_dw0,
        head_sqid,
        head_sqhd,
        head_cid,
        head_status,
        head_phase,
        head_slot,
        head_tag,
        head_vector,
        head_ien,
        head_fw,
        head_busy
    } = head_data;

    // Build the 16-byte entry
    assign head_cqe = {
        head_status,
        head_phase,
        head_cid,
        {(16 - `RNV_QID_W) {1'b0}},
        head_sqid,
        {(16 - `RNV_QPTR_W) {1'b0}},
        head_sqhd,
        32'h0,
        head_dw0
    };

    // Drive one beat in the lanes of address bit 4
    assign cq_aw_valid = head_valid && !head_busy && !aw_done_reg;
    assign cq_w_valid = head_valid && !head_busy && !w_done_reg;
    assign cq_aw_addr = {head_slot, 4'h0};
    assign cq_w_data = head_slot[0] ? {head_cqe, {CQE_W{1'b0}}} : {{CQE_W{1'b0}}, head_cqe};
    assign cq_w_strb   = head_slot[0] ? {{CQE_STRB_W{1'b1}}, {CQE_STRB_W{1'b0}}} :
                                        {{CQE_STRB_W{1'b0}}, {CQE_STRB_W{1'b1}}};

    assign aw_fire = cq_aw_valid && cq_aw_ready;
    assign w_fire = cq_w_valid && cq_w_ready;

    // Retire the head once both channels took it
    assign head_pop = head_valid &&
                      (head_busy || ((aw_done_reg || aw_fire) && (w_done_reg || w_fire)));

    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            aw_done_reg <= 1'b0;
            w_done_reg  <= 1'b0;
        end else begin
            aw_done_reg <= !head_pop && (aw_done_reg || aw_fire);
            w_done_reg  <= !head_pop && (w_done_reg || w_fire);
        end
    end

    // Report the entry in posting order
    always @(posedge clk) begin
        if (rst || ctl_clear) begin
            irq_evt_valid_reg    <= 1'b0;
            tag_free_valid_reg   <= 1'b0;
            fwpost_rsp_valid_reg <= 1'b0;
        end else begin
            irq_evt_valid_reg    <= aw_fire && head_ien;
            tag_free_valid_reg   <= head_pop && !head_busy;
            fwpost_rsp_valid_reg <= head_pop && head_fw;
        end
    end

    always @(posedge clk) begin
        if (aw_fire) begin
            irq_evt_vector_reg <= head_vector;
        end
        if (head_pop) begin
            tag_free_tag_reg    <= head_tag;
            fwpost_rsp_busy_reg <= head_busy;
        end
    end

    assign irq_evt_valid    = irq_evt_valid_reg;
    assign irq_evt_vector   = irq_evt_vector_reg;
    assign tag_free_valid   = tag_free_valid_reg;
    assign tag_free_tag     = tag_free_tag_reg;
    assign fwpost_rsp_valid = fwpost_rsp_valid_reg;
    assign fwpost_rsp_busy  = fwpost_rsp_busy_reg;

endmodule
