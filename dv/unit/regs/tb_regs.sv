// Registers and doorbells unit testbench
`include "rnv_defs.vh"

module tb_regs;

    // Register offsets, taken from the interface specification
    localparam [13:0] B_CAP_LO = 14'h0000;
    localparam [13:0] B_CAP_HI = 14'h0004;
    localparam [13:0] B_VS = 14'h0008;
    localparam [13:0] B_INTMS = 14'h000C;
    localparam [13:0] B_INTMC = 14'h0010;
    localparam [13:0] B_CC = 14'h0014;
    localparam [13:0] B_CSTS = 14'h001C;
    localparam [13:0] B_AQA = 14'h0024;
    localparam [13:0] B_ASQ_LO = 14'h0028;
    localparam [13:0] B_ASQ_HI = 14'h002C;
    localparam [13:0] B_ACQ_LO = 14'h0030;
    localparam [13:0] B_ACQ_HI = 14'h0034;

    localparam [11:0] F_CTRL = 12'h000;
    localparam [11:0] F_STATUS = 12'h004;
    localparam [11:0] F_IRQ_STATUS = 12'h008;
    localparam [11:0] F_IRQ_ENABLE = 12'h00C;
    localparam [11:0] F_NS_CFG = 12'h010;
    localparam [11:0] F_NN = 12'h014;
    localparam [11:0] F_ARB_CFG = 12'h018;
    localparam [11:0] F_COAL_CFG = 12'h01C;
    localparam [11:0] F_TICK_DIV = 12'h020;
    localparam [11:0] F_COAL_DIS0 = 12'h024;
    localparam [11:0] F_COAL_DIS1 = 12'h028;
    localparam [11:0] F_BUSY_TAGS = 12'h02C;
    localparam [11:0] F_MBX_HEAD = 12'h040;
    localparam [11:0] F_MBX_POP = 12'h044;
    localparam [11:0] F_CMD_SEL = 12'h048;
    localparam [11:0] F_CMD_DW0 = 12'h080;
    localparam [11:0] F_POST_TAG = 12'h100;
    localparam [11:0] F_POST_STAT = 12'h104;
    localparam [11:0] F_POST_DW0 = 12'h108;
    localparam [11:0] F_POST_GO = 12'h10C;
    localparam [11:0] F_POST_RES = 12'h110;
    localparam [11:0] F_QOP_LO = 12'h140;
    localparam [11:0] F_QOP_HI = 12'h144;
    localparam [11:0] F_QOP_ARG = 12'h148;
    localparam [11:0] F_QOP_CMD = 12'h14C;
    localparam [11:0] F_QOP_RES = 12'h150;
    localparam [11:0] F_EVT_HEAD = 12'h180;
    localparam [11:0] F_EVT_POP = 12'h184;

    localparam int WATCHDOG_CYCLES = 400000;

    // Clock and reset
    logic clk = 1'b0;
    logic rst = 1'b1;
    always #5 clk = ~clk;

    int unsigned cycle = 0;
    always @(posedge clk) cycle <= cycle + 1;

    // Host MMIO
    logic [ 13:0] s_bar0_awaddr = '0;
    logic         s_bar0_awvalid = 1'b0;
    wire          s_bar0_awready;
    logic [ 31:0] s_bar0_wdata = '0;
    logic [  3:0] s_bar0_wstrb = '0;
    logic         s_bar0_wvalid = 1'b0;
    wire          s_bar0_wready;
    wire  [  1:0] s_bar0_bresp;
    wire          s_bar0_bvalid;
    logic         s_bar0_bready = 1'b0;
    logic [ 13:0] s_bar0_araddr = '0;
    logic         s_bar0_arvalid = 1'b0;
    wire          s_bar0_arready;
    wire  [ 31:0] s_bar0_rdata;
    wire  [  1:0] s_bar0_rresp;
    wire          s_bar0_rvalid;
    logic         s_bar0_rready = 1'b0;

    // Firmware registers
    logic [ 11:0] s_fw_awaddr = '0;
    logic         s_fw_awvalid = 1'b0;
    wire          s_fw_awready;
    logic [ 31:0] s_fw_wdata = '0;
    logic [  3:0] s_fw_wstrb = '0;
    logic         s_fw_wvalid = 1'b0;
    wire          s_fw_wready;
    wire  [  1:0] s_fw_bresp;
    wire          s_fw_bvalid;
    logic         s_fw_bready = 1'b0;
    logic [ 11:0] s_fw_araddr = '0;
    logic         s_fw_arvalid = 1'b0;
    wire          s_fw_arready;
    wire  [ 31:0] s_fw_rdata;
    wire  [  1:0] s_fw_rresp;
    wire          s_fw_rvalid;
    logic         s_fw_rready = 1'b0;
    wire          fw_irq;

    // Store side
    wire          qop_valid;
    logic         qop_ready = 1'b0;
    wire  [  3:0] qop_code;
    wire  [  5:0] qop_qid;
    wire  [ 15:0] qop_value;
    wire  [ 51:0] qop_base;
    wire  [  5:0] qop_cqid;
    wire  [  5:0] qop_vector;
    wire          qop_ien;
    logic         qop_rsp_valid = 1'b0;
    logic [  3:0] qop_rsp_status = '0;
    logic         sq_del_done_valid = 1'b0;
    logic [  5:0] sq_del_done_qid = '0;

    // Fetch control and errors
    wire          fetch_en_admin;
    wire          fetch_en_io;
    logic         io_ar_pending = 1'b0;
    logic         io_fetch_open = 1'b0;
    logic         fetch_fatal = 1'b0;
    logic         wr_fatal_valid = 1'b0;
    logic         wr_fatal_msix = 1'b0;
    logic         ftl_err_valid = 1'b0;
    logic [  6:0] ftl_err_tag = '0;

    // Configuration
    wire  [  2:0] cfg_arb_burst;
    wire  [  3:0] cfg_lbads;
    wire  [ 31:0] cfg_nn;
    wire  [  7:0] cfg_coal_thr;
    wire  [  7:0] cfg_coal_time;
    wire  [ 15:0] cfg_tick_div;
    wire  [ 32:0] cfg_coal_disable;

    // MSI-X window
    wire          msix_req_valid;
    logic         msix_req_ready = 1'b0;
    wire          msix_req_write;
    wire  [ 10:0] msix_req_index;
    wire  [ 31:0] msix_req_wdata;
    wire  [  3:0] msix_req_wstrb;
    logic         msix_rsp_valid = 1'b0;
    logic [ 31:0] msix_rsp_rdata = '0;

    // Tracker side
    logic         mbx_valid = 1'b0;
    logic [  6:0] mbx_tag = '0;
    logic [  5:0] mbx_sqid = '0;
    wire          mbx_pop;
    wire          fw_cmd_req_valid;
    logic         fw_cmd_req_ready = 1'b0;
    wire  [  7:0] fw_cmd_req_addr;
    logic         fw_cmd_rsp_valid = 1'b0;
    logic [255:0] fw_cmd_rsp_data = '0;
    wire          fwpost_valid;
    logic         fwpost_ready = 1'b0;
    wire  [  6:0] fwpost_tag;
    wire  [ 14:0] fwpost_status;
    wire  [ 31:0] fwpost_dw0;
    wire          fwpost_deferred;
    logic         fwpost_rsp_valid = 1'b0;
    logic         fwpost_rsp_busy = 1'b0;
    logic [  7:0] busy_tags = '0;

    // Controller reset
    wire          ctl_stop;
    wire          ctl_clear;
    logic         rd_idle = 1'b1;
    logic         wr_idle = 1'b1;
    logic         h2m_idle = 1'b1;
    logic         m2h_idle = 1'b1;
    wire          media_abort_req;
    logic         media_abort_ack = 1'b0;

    rnv_regs dut (.*);

    // Scoreboard
    int passed = 0;
    int failed = 0;

    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("[%0d] FAIL: %s", cycle, what);
        end
    endtask

    task automatic check_eq(input logic [127:0] got, input logic [127:0] want, input string what);
        check(got === want, $sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    endtask

    task automatic wait_cycles(input int n);
        repeat (n) @(posedge clk);
    endtask

    // Watchdog
    initial begin
        wait_cycles(WATCHDOG_CYCLES);
        $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end

    // ------------------------------------------------------------------
    // AXI4-Lite masters
    // ------------------------------------------------------------------
    int unsigned bar0_wr_done_cycle;
    int          axi_max_delay = 3;

    task automatic bar0_wr(input logic [13:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
        int unsigned aw_cycle;
        int unsigned w_cycle;
        fork
            begin
                wait_cycles($urandom_range(0, axi_max_delay));
                s_bar0_awaddr  <= addr;
                s_bar0_awvalid <= 1'b1;
                do @(posedge clk); while (!s_bar0_awready);
                aw_cycle = cycle;
                s_bar0_awvalid <= 1'b0;
            end
            begin
                wait_cycles($urandom_range(0, axi_max_delay));
                s_bar0_wdata  <= data;
                s_bar0_wstrb  <= strb;
                s_bar0_wvalid <= 1'b1;
                do @(posedge clk); while (!s_bar0_wready);
                w_cycle = cycle;
                s_bar0_wvalid <= 1'b0;
            end
        join
        bar0_wr_done_cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
        wait_cycles($urandom_range(0, axi_max_delay));
        s_bar0_bready <= 1'b1;
        do @(posedge clk); while (!s_bar0_bvalid);
        check_eq(s_bar0_bresp, 2'b00, "BAR0 BRESP");
        s_bar0_bready <= 1'b0;
    endtask

    task automatic bar0_rd(input logic [13:0] addr, output logic [31:0] data);
        wait_cycles($urandom_range(0, axi_max_delay));
        s_bar0_araddr  <= addr;
        s_bar0_arvalid <= 1'b1;
        do @(posedge clk); while (!s_bar0_arready);
        s_bar0_arvalid <= 1'b0;
        wait_cycles($urandom_range(0, axi_max_delay));
        s_bar0_rready <= 1'b1;
        do @(posedge clk); while (!s_bar0_rvalid);
        data = s_bar0_rdata;
        check_eq(s_bar0_rresp, 2'b00, "BAR0 RRESP");
        s_bar0_rready <= 1'b0;
    endtask

    task automatic fw_wr(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
        fork
            begin
                wait_cycles($urandom_range(0, axi_max_delay));
                s_fw_awaddr  <= addr;
                s_fw_awvalid <= 1'b1;
                do @(posedge clk); while (!s_fw_awready);
                s_fw_awvalid <= 1'b0;
            end
            begin
                wait_cycles($urandom_range(0, axi_max_delay));
                s_fw_wdata  <= data;
                s_fw_wstrb  <= strb;
                s_fw_wvalid <= 1'b1;
                do @(posedge clk); while (!s_fw_wready);
                s_fw_wvalid <= 1'b0;
            end
        join
        wait_cycles($urandom_range(0, axi_max_delay));
        s_fw_bready <= 1'b1;
        do @(posedge clk); while (!s_fw_bvalid);
        check_eq(s_fw_bresp, 2'b00, "FW BRESP");
        s_fw_bready <= 1'b0;
    endtask

    task automatic fw_rd(input logic [11:0] addr, output logic [31:0] data);
        wait_cycles($urandom_range(0, axi_max_delay));
        s_fw_araddr  <= addr;
        s_fw_arvalid <= 1'b1;
        do @(posedge clk); while (!s_fw_arready);
        s_fw_arvalid <= 1'b0;
        wait_cycles($urandom_range(0, axi_max_delay));
        s_fw_rready <= 1'b1;
        do @(posedge clk); while (!s_fw_rvalid);
        data = s_fw_rdata;
        check_eq(s_fw_rresp, 2'b00, "FW RRESP");
        s_fw_rready <= 1'b0;
    endtask

    task automatic bar0_expect(input logic [13:0] addr, input logic [31:0] want, input string what);
        logic [31:0] data;
        bar0_rd(addr, data);
        check_eq(data, want, what);
    endtask

    task automatic fw_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
        logic [31:0] data;
        fw_rd(addr, data);
        check_eq(data, want, what);
    endtask

    // ------------------------------------------------------------------
    // Queue context store model
    // ------------------------------------------------------------------
    typedef struct {
        logic [3:0]  code;
        logic [5:0]  qid;
        logic [15:0] value;
        logic [51:0] base;
        logic [5:0]  cqid;
        logic [5:0]  vector;
        logic        ien;
        logic [3:0]  result;
        int unsigned valid_cycle;
    } qop_t;

    qop_t        qop_log                   [   $];
    bit          store_ready_hold = 1'b0;
    bit          store_rsp_hold = 1'b0;
    int unsigned qop_first_valid_cycle = 0;

    bit          sq_valid                  [0:32];
    bit          sq_deleting               [0:32];
    int          sq_size                   [0:32];
    int          sq_tail                   [0:32];
    int          sq_head                   [0:32];
    int          sq_cq                     [0:32];
    bit          cq_valid                  [0:32];
    int          cq_size                   [0:32];
    int          cq_head                   [0:32];
    int          cq_posted                 [0:32];

    function automatic void store_clear();
        for (int q = 0; q <= 32; q++) begin
            sq_valid[q]    = 1'b0;
            sq_deleting[q] = 1'b0;
            cq_valid[q]    = 1'b0;
        end
    endfunction

    // Answer one operation from the model
    function automatic logic [3:0] store_exec(input qop_t op);
        int q;
        int n;
        q = op.qid;
        if (q > 32) begin
            return `RNV_QRES_BAD_QID;
        end
        case (op.code)
            `RNV_QOP_DB_SQ_TAIL: begin
                if (!sq_valid[q] || sq_deleting[q]) return `RNV_QRES_NO_QUEUE;
                n = sq_size[q] + 1;
                if (op.value >= n) return `RNV_QRES_DB_RANGE;
                if (((op.value - sq_head[q] + n) % n) < ((sq_tail[q] - sq_head[q] + n) % n)) begin
                    return `RNV_QRES_DB_SQ_PASS;
                end
                sq_tail[q] = op.value;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DB_CQ_HEAD: begin
                if (!cq_valid[q]) return `RNV_QRES_NO_QUEUE;
                n = cq_size[q] + 1;
                if (op.value >= n) return `RNV_QRES_DB_RANGE;
                if (((op.value - cq_head[q] + n) % n) > ((cq_posted[q] - cq_head[q] + n) % n)) begin
                    return `RNV_QRES_DB_CQ_PASS;
                end
                cq_head[q] = op.value;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_CREATE_SQ: begin
                if (sq_valid[q]) return `RNV_QRES_Q_EXISTS;
                if (op.value < 1 || op.value > 1023) return `RNV_QRES_BAD_SIZE;
                if (op.cqid > 32 || !cq_valid[op.cqid]) return `RNV_QRES_NO_CQ;
                sq_valid[q]    = 1'b1;
                sq_deleting[q] = 1'b0;
                sq_size[q]     = op.value;
                sq_tail[q]     = 0;
                sq_head[q]     = 0;
                sq_cq[q]       = op.cqid;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_CREATE_CQ: begin
                if (cq_valid[q]) return `RNV_QRES_Q_EXISTS;
                if (op.value < 1 || op.value > 1023) return `RNV_QRES_BAD_SIZE;
                cq_valid[q]  = 1'b1;
                cq_size[q]   = op.value;
                cq_head[q]   = 0;
                cq_posted[q] = 0;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DELETE_SQ: begin
                if (!sq_valid[q] || sq_deleting[q]) return `RNV_QRES_NO_QUEUE;
                sq_deleting[q] = 1'b1;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DELETE_CQ: begin
                if (!cq_valid[q]) return `RNV_QRES_NO_QUEUE;
                for (int s = 0; s <= 32; s++) begin
                    if (sq_valid[s] && sq_cq[s] == q) return `RNV_QRES_CQ_IN_USE;
                end
                cq_valid[q] = 1'b0;
                return `RNV_QRES_OK;
            end
            `RNV_QOP_DEFER: begin
                if (!sq_valid[q]) return `RNV_QRES_NO_QUEUE;
                return `RNV_QRES_OK;
            end
            default: return `RNV_QRES_BAD_QID;
        endcase
    endfunction

    // Take operations with random backpressure and answer after a random delay
    initial begin
        qop_t op;
        bit   seen_valid;
        store_clear();
        seen_valid = 1'b0;
        forever begin
            @(posedge clk);
            if (qop_valid && !seen_valid) begin
                qop_first_valid_cycle = cycle;
            end
            seen_valid = qop_valid && !qop_ready;
            if (qop_valid && qop_ready) begin
                op.code        = qop_code;
                op.qid         = qop_qid;
                op.value       = qop_value;
                op.base        = qop_base;
                op.cqid        = qop_cqid;
                op.vector      = qop_vector;
                op.ien         = qop_ien;
                op.valid_cycle = qop_first_valid_cycle;
                qop_ready <= 1'b0;
                op.result = store_exec(op);
                qop_log.push_back(op);
                wait_cycles($urandom_range(0, 3));
                while (store_rsp_hold) @(posedge clk);
                qop_rsp_valid  <= 1'b1;
                qop_rsp_status <= op.result;
                @(posedge clk);
                qop_rsp_valid <= 1'b0;
                if (op.code == `RNV_QOP_DELETE_SQ && op.result == `RNV_QRES_OK) begin
                    sq_del_done_qid   <= op.qid;
                    sq_del_done_valid <= 1'b1;
                    @(posedge clk);
                    sq_del_done_valid <= 1'b0;
                    sq_valid[op.qid]    = 1'b0;
                    sq_deleting[op.qid] = 1'b0;
                end
            end else begin
                qop_ready <= !rst && !store_ready_hold && ($urandom_range(0, 3) != 0);
            end
        end
    end

    // Clear the store on a controller reset
    int clear_count = 0;
    always @(posedge clk) begin
        if (ctl_clear) begin
            clear_count <= clear_count + 1;
            store_clear();
        end
    end

    // ------------------------------------------------------------------
    // Interrupt unit model: MSI-X table and PBA dwords
    // ------------------------------------------------------------------
    logic [31:0] msix_mem           [0:2047];
    logic [10:0] msix_last_index;
    int          msix_req_count = 0;

    initial begin
        for (int i = 0; i < 2048; i++) msix_mem[i] = 32'h0;
        forever begin
            @(posedge clk);
            if (msix_req_valid && msix_req_ready) begin
                msix_req_ready <= 1'b0;
                msix_last_index = msix_req_index;
                msix_req_count++;
                if (msix_req_write) begin
                    for (int b = 0; b < 4; b++) begin
                        if (msix_req_wstrb[b])
                            msix_mem[msix_req_index][b*8+:8] = msix_req_wdata[b*8+:8];
                    end
                end
                wait_cycles($urandom_range(0, 4));
                msix_rsp_valid <= 1'b1;
                msix_rsp_rdata <= msix_req_write ? 32'h0 : msix_mem[msix_last_index];
                @(posedge clk);
                msix_rsp_valid <= 1'b0;
                msix_rsp_rdata <= 32'hDEAD_BEEF;
            end else begin
                msix_req_ready <= !rst && ($urandom_range(0, 2) != 0);
            end
        end
    end

    // ------------------------------------------------------------------
    // Tracker model: mailbox, command store reads, posts
    // ------------------------------------------------------------------
    typedef struct {
        logic [6:0]  tag;
        logic [14:0] status;
        logic [31:0] dw0;
        logic        deferred;
    } post_t;

    post_t       post_log                  [$];
    bit          post_ready_hold = 1'b0;
    bit          post_rsp_hold = 1'b0;
    bit          post_rsp_busy_next = 1'b0;
    int          mbx_pop_count = 0;
    logic  [7:0] cmd_last_addr;
    int          cmd_req_count = 0;

    // Command dword k of a tag, an arbitrary but fixed pattern
    function automatic logic [31:0] cmd_dword(input int tag, input int k);
        return {tag[7:0], k[7:0], 16'hC0DE} ^ (32'h9E37_79B9 * (tag + 1) * (k + 3));
    endfunction

    always @(posedge clk) begin
        if (mbx_pop) begin
            mbx_pop_count <= mbx_pop_count + 1;
            mbx_valid     <= 1'b0;
        end
    end

    initial begin
        logic [7:0] addr;
        forever begin
            @(posedge clk);
            if (fw_cmd_req_valid && fw_cmd_req_ready) begin
                fw_cmd_req_ready <= 1'b0;
                addr = fw_cmd_req_addr;
                cmd_last_addr = addr;
                cmd_req_count++;
                wait_cycles($urandom_range(0, 2));
                fw_cmd_rsp_valid <= 1'b1;
                for (int k = 0; k < 8; k++) begin
                    fw_cmd_rsp_data[k*32+:32] <= cmd_dword(addr[7:1], addr[0] * 8 + k);
                end
                @(posedge clk);
                fw_cmd_rsp_valid <= 1'b0;
                fw_cmd_rsp_data  <= {8{32'hBAD0_BAD0}};
            end else begin
                fw_cmd_req_ready <= !rst && ($urandom_range(0, 2) != 0);
            end
        end
    end

    initial begin
        post_t p;
        forever begin
            @(posedge clk);
            if (fwpost_valid && fwpost_ready) begin
                fwpost_ready <= 1'b0;
                p.tag      = fwpost_tag;
                p.status   = fwpost_status;
                p.dw0      = fwpost_dw0;
                p.deferred = fwpost_deferred;
                post_log.push_back(p);
                wait_cycles($urandom_range(1, 4));
                while (post_rsp_hold) @(posedge clk);
                fwpost_rsp_valid <= 1'b1;
                fwpost_rsp_busy  <= post_rsp_busy_next;
                @(posedge clk);
                fwpost_rsp_valid <= 1'b0;
                fwpost_rsp_busy  <= 1'b0;
            end else begin
                fwpost_ready <= !rst && !post_ready_hold && ($urandom_range(0, 2) != 0);
            end
        end
    end

    // ------------------------------------------------------------------
    // FTL abort model
    // ------------------------------------------------------------------
    bit ftl_ack_hold = 1'b0;
    bit ftl_ack_keep = 1'b0;

    always @(posedge clk) begin
        if (rst) begin
            media_abort_ack <= 1'b0;
        end else if (media_abort_req && !ftl_ack_hold) begin
            media_abort_ack <= 1'b1;
        end else if (!media_abort_req && !ftl_ack_keep) begin
            media_abort_ack <= 1'b0;
        end
    end

    // ------------------------------------------------------------------
    // Helpers built on the register map
    // ------------------------------------------------------------------
    function automatic logic [31:0] cc_value(input bit en, input int css = 0, input int mps = 0,
                                             input int ams = 0, input int shn = 0,
                                             input int iosqes = 6, input int iocqes = 4);
        return (en ? 32'h1 : 32'h0) | (css << 4) | (mps << 7) | (ams << 11) | (shn << 14) | (iosqes << 16) |
               (iocqes << 20);
    endfunction

    function automatic logic [31:0] evt_word(input int typ, input bit cq = 0, input int reason = 0,
                                             input int qid = 0, input int value = 0);
        return (32'h1 << 31) | (cq << 28) | (typ << 24) | (reason << 22) | (qid << 16) | value[15:0];
    endfunction

    task automatic fw_state(output int st, output logic [31:0] raw);
        fw_rd(F_STATUS, raw);
        st = raw[10:8];
    endtask

    task automatic expect_state(input int want, input string what);
        int          st;
        logic [31:0] raw;
        fw_state(st, raw);
        check_eq(st, want, {what, ": FW_STATUS.state"});
    endtask

    // Pop one event and compare it, ignoring the overflow bit
    task automatic expect_event(input logic [31:0] want, input string what);
        logic [31:0] head;
        fw_rd(F_EVT_HEAD, head);
        check_eq(head & 32'hBFFF_FFFF, want, what);
        fw_wr(F_EVT_POP, 32'h1);
    endtask

    task automatic expect_no_event(input string what);
        logic [31:0] head;
        fw_rd(F_EVT_HEAD, head);
        check_eq(head[31], 1'b0, {what, ": event log empty"});
    endtask

    // Wait for the store to have seen n operations in all
    task automatic wait_qops(input int n, input int limit = 400);
        int waited = 0;
        while (qop_log.size() < n && waited < limit) begin
            @(posedge clk);
            waited++;
        end
        check(qop_log.size() >= n, $sformatf(
              "store saw %0d operations, expected %0d", qop_log.size(), n));
        wait_cycles(8);
    endtask

    // Run one firmware queue operation and return its result
    task automatic fw_qop(input int opcode, input int qid, input int size, input int id,
                          input bit ien, input logic [63:0] base, output logic [31:0] result);
        logic [31:0] status;
        fw_wr(F_QOP_LO, base[31:0]);
        fw_wr(F_QOP_HI, base[63:32]);
        fw_wr(F_QOP_ARG, (ien << 24) | (id << 16) | size[15:0]);
        fw_wr(F_QOP_CMD, (qid << 8) | opcode);
        do fw_rd(F_QOP_RES, status); while (status[31]);
        result = status;
    endtask

    // Take the controller from disabled to ready
    task automatic enable_controller(input int asqs, input int acqs, input logic [63:0] asq,
                                     input logic [63:0] acq);
        int n0;
        n0 = qop_log.size();
        bar0_wr(B_AQA, (acqs << 16) | asqs);
        bar0_wr(B_ASQ_LO, asq[31:0]);
        bar0_wr(B_ASQ_HI, asq[63:32]);
        bar0_wr(B_ACQ_LO, acq[31:0]);
        bar0_wr(B_ACQ_HI, acq[63:32]);
        bar0_wr(B_CC, cc_value(1));
        wait_qops(n0 + 2);
        expect_event(evt_word(`RNV_EVT_ENABLE), "ENABLE event");
        fw_wr(F_CTRL, 32'h1);
        wait_cycles(4);
    endtask

    // ------------------------------------------------------------------
    // Tests
    // ------------------------------------------------------------------
    task automatic test_reset_values();
        $display("[%0d] test: reset values", cycle);
        bar0_expect(B_CAP_LO, 32'h1401_03FF, "CAP low (MQES 1023, CQR, TO 20)");
        bar0_expect(B_CAP_HI, 32'h0000_0020, "CAP high (CSS NVM)");
        bar0_expect(B_VS, 32'h0001_0400, "VS 1.4.0");
        bar0_expect(B_INTMS, 32'h0, "INTMS");
        bar0_expect(B_INTMC, 32'h0, "INTMC");
        bar0_expect(B_CC, 32'h0, "CC reset");
        bar0_expect(B_CSTS, 32'h0, "CSTS reset");
        bar0_expect(B_AQA, 32'h0, "AQA reset");
        bar0_expect(B_ASQ_LO, 32'h0, "ASQ low reset");
        bar0_expect(B_ACQ_HI, 32'h0, "ACQ high reset");
        bar0_expect(14'h0018, 32'h0, "unmapped 0x18");
        bar0_expect(14'h0FFC, 32'h0, "unmapped 0xFFC");
        bar0_expect(14'h1000, 32'h0, "SQ0 doorbell reads 0");
        fw_expect(F_STATUS, 32'h0, "FW_STATUS reset");
        fw_expect(F_NS_CFG, 32'd9, "NS_CFG reset");
        fw_expect(F_NN, 32'd1, "NN reset");
        fw_expect(F_ARB_CFG, 32'd0, "ARB_CFG reset");
        fw_expect(F_COAL_CFG, 32'd0, "COAL_CFG reset");
        fw_expect(F_TICK_DIV, 32'd33299, "TICK_DIV reset");
        fw_expect(F_COAL_DIS0, 32'd0, "COAL_DIS0 reset");
        fw_expect(F_COAL_DIS1, 32'd0, "COAL_DIS1 reset");
        fw_expect(F_MBX_HEAD, 32'd0, "MBX_HEAD empty");
        fw_expect(F_POST_RES, 32'd0, "POST_RESULT reset");
        fw_expect(F_QOP_RES, 32'd0, "QOP_RESULT reset");
        fw_expect(F_EVT_HEAD, 32'd0, "EVT_HEAD empty");
        fw_expect(12'hFFC, 32'd0, "firmware unmapped");
        check_eq({
                 cfg_lbads,
                 cfg_nn,
                 cfg_arb_burst,
                 cfg_coal_thr,
                 cfg_coal_time,
                 cfg_tick_div,
                 cfg_coal_disable
                 }, {4'd9, 32'd1, 3'd0, 8'd0, 8'd0, 16'd33299, 33'd0},
                 "configuration outputs at reset");
        check({fetch_en_admin, fetch_en_io, ctl_stop, media_abort_req, fw_irq} == 5'b00100,
              "control outputs at reset");
    endtask

    task automatic test_register_access();
        $display("[%0d] test: register access", cycle);
        bar0_wr(B_AQA, 32'hFABC_F123);
        bar0_expect(B_AQA, 32'h0ABC_0123, "AQA keeps ASQS and ACQS only");
        bar0_wr(B_ASQ_LO, 32'h1234_5FFF);
        bar0_wr(B_ASQ_HI, 32'h89AB_CDEF);
        bar0_expect(B_ASQ_LO, 32'h1234_5000, "ASQ low bits 11:0 read 0");
        bar0_expect(B_ASQ_HI, 32'h89AB_CDEF, "ASQ high");
        bar0_wr(B_ACQ_LO, 32'hFFFF_F001);
        bar0_wr(B_ACQ_HI, 32'h0000_0001);
        bar0_expect(B_ACQ_LO, 32'hFFFF_F000, "ACQ low");
        bar0_expect(B_ACQ_HI, 32'h0000_0001, "ACQ high");
        bar0_wr(B_AQA, 32'h0000_0000, 4'h3);
        bar0_expect(B_AQA, 32'h0ABC_0123, "partial write ignored");
        bar0_wr(B_CC, 32'hFF0F_FFFE);
        bar0_expect(B_CC, 32'h000F_FFF0, "CC keeps its fields, EN 0");
        bar0_wr(B_CC, 32'h0);
        bar0_wr(B_CAP_LO, 32'hFFFF_FFFF);
        bar0_expect(B_CAP_LO, 32'h1401_03FF, "CAP is read-only");
        bar0_wr(B_CSTS, 32'hFFFF_FFFF);
        bar0_expect(B_CSTS, 32'h0, "CSTS is read-only");
        expect_state(0, "CC write with EN 0");

        fw_wr(F_NS_CFG, 32'd12);
        fw_expect(F_NS_CFG, 32'd12, "LBADS 12");
        fw_wr(F_NS_CFG, 32'd13);
        fw_expect(F_NS_CFG, 32'd12, "LBADS 13 refused");
        fw_wr(F_NS_CFG, 32'd8);
        fw_expect(F_NS_CFG, 32'd12, "LBADS 8 refused");
        fw_wr(F_NN, 32'hDEAD_0004);
        fw_wr(F_ARB_CFG, 32'hFFFF_FFFD);
        fw_wr(F_COAL_CFG, 32'hFFFF_3456);
        fw_wr(F_TICK_DIV, 32'hFFFF_1111);
        fw_wr(F_COAL_DIS0, 32'hA5A5_5A5A);
        fw_wr(F_COAL_DIS1, 32'hFFFF_FFFF);
        fw_expect(F_NN, 32'hDEAD_0004, "NN");
        fw_expect(F_ARB_CFG, 32'd5, "ARB_CFG");
        fw_expect(F_COAL_CFG, 32'h3456, "COAL_CFG");
        fw_expect(F_TICK_DIV, 32'h1111, "TICK_DIV");
        fw_expect(F_COAL_DIS0, 32'hA5A5_5A5A, "COAL_DIS0");
        fw_expect(F_COAL_DIS1, 32'h1, "COAL_DIS1");
        check_eq({
                 cfg_lbads,
                 cfg_nn,
                 cfg_arb_burst,
                 cfg_coal_thr,
                 cfg_coal_time,
                 cfg_tick_div,
                 cfg_coal_disable
                 }, {4'd12, 32'hDEAD_0004, 3'd5, 8'h56, 8'h34, 16'h1111, 1'b1, 32'hA5A5_5A5A},
                 "configuration outputs");
        fw_wr(F_NN, 32'h1234_5678, 4'h1);
        fw_expect(F_NN, 32'hDEAD_0004, "firmware partial write ignored");
        busy_tags <= 8'd77;
        fw_expect(F_BUSY_TAGS, 32'd77, "BUSY_TAGS");
        fw_wr(F_STATUS, 32'hFFFF_FFFF);
        fw_expect(F_STATUS, 32'h0, "FW_STATUS is read-only");
    endtask

    task automatic test_doorbell_disabled();
        int n0;
        $display("[%0d] test: doorbells while disabled", cycle);
        n0 = qop_log.size();
        bar0_wr(14'h1000, 32'd3);
        bar0_wr(14'h1004, 32'd1);
        wait_cycles(20);
        check_eq(qop_log.size(), n0, "doorbells ignored while disabled");
    endtask

    task automatic test_bad_enable();
        int n0;
        $display("[%0d] test: enable with a bad CC", cycle);
        n0 = qop_log.size();
        bar0_wr(B_AQA, (32'd15 << 16) | 32'd31);
        bar0_wr(B_CC, cc_value(1, 0, 1));
        wait_cycles(10);
        bar0_expect(B_CSTS, 32'h2, "CFS after a bad MPS, RDY 0");
        expect_state(1, "failed enable");
        expect_event(evt_word(`RNV_EVT_FATAL, 0, 0, 0, 3), "FATAL event, CC check");
        check_eq(qop_log.size(), n0, "no admin create after a failed check");
        check(!fetch_en_admin && ctl_stop, "fetch stays off");
        run_plain_reset();
        bar0_expect(B_CSTS, 32'h0, "CFS cleared by the controller reset");

        // Try each other check once
        check_bad_cc(cc_value(1, 1), 32'h000F_001F, "CSS 1");
        check_bad_cc(cc_value(1, 0, 0, 1), 32'h000F_001F, "AMS 1");
        check_bad_cc(cc_value(1, 0, 0, 0, 0, 7), 32'h000F_001F, "IOSQES 7");
        check_bad_cc(cc_value(1, 0, 0, 0, 0, 6, 3), 32'h000F_001F, "IOCQES 3");
        check_bad_cc(cc_value(1), 32'h000F_0000, "ASQS 0");
        check_bad_cc(cc_value(1), 32'h0400_001F, "ACQS 1024");
    endtask

    task automatic check_bad_cc(input logic [31:0] cc, input logic [31:0] aqa, input string what);
        bar0_wr(B_AQA, aqa);
        bar0_wr(B_CC, cc);
        wait_cycles(6);
        bar0_expect(B_CSTS, 32'h2, {"CFS after bad ", what});
        expect_event(evt_word(`RNV_EVT_FATAL, 0, 0, 0, 3), {"FATAL event, ", what});
        run_plain_reset();
    endtask

    // Clear CC.EN and answer the reset with nothing outstanding
    task automatic run_plain_reset();
        int c0;
        c0 = clear_count;
        bar0_wr(B_CC, cc_value(0));
        wait_cycles(4);
        expect_state(3, "controller reset");
        expect_event(evt_word(`RNV_EVT_CTRL_RESET), "CTRL_RESET event");
        fw_wr(F_CTRL, 32'h4);
        wait_cycles(10);
        check_eq(clear_count, c0 + 1, "one ctl_clear pulse");
        expect_state(0, "after reset");
        bar0_expect(B_CSTS, 32'h0, "CSTS after reset");
    endtask

    task automatic test_good_enable();
        qop_t op;
        int   n0;
        $display("[%0d] test: enable and admin creates", cycle);
        n0 = qop_log.size();
        bar0_wr(B_AQA, (32'd15 << 16) | 32'd31);
        bar0_wr(B_ASQ_LO, 32'h5555_6000);
        bar0_wr(B_ASQ_HI, 32'h0000_0012);
        bar0_wr(B_ACQ_LO, 32'hAAAA_7000);
        bar0_wr(B_ACQ_HI, 32'h0000_0034);
        bar0_wr(B_CC, cc_value(1));
        wait_qops(n0 + 2);
        op = qop_log[n0];
        check_eq(op.code, `RNV_QOP_CREATE_CQ, "first admin create is CQ 0");
        check_eq({op.qid, op.value, op.vector, op.ien}, {6'd0, 16'd15, 6'd0, 1'b1},
                 "CQ 0 qid, size, vector, ien");
        check_eq(op.base, 52'h34_AAAA_7, "CQ 0 base");
        op = qop_log[n0+1];
        check_eq(op.code, `RNV_QOP_CREATE_SQ, "second admin create is SQ 0");
        check_eq({op.qid, op.value, op.cqid}, {6'd0, 16'd31, 6'd0}, "SQ 0 qid, size, cqid");
        check_eq(op.base, 52'h12_5555_6, "SQ 0 base");
        expect_state(1, "waiting for ENABLE_ACK");
        bar0_expect(B_CSTS, 32'h0, "RDY 0 before ENABLE_ACK");
        expect_event(evt_word(`RNV_EVT_ENABLE), "ENABLE event");
        check(!fetch_en_admin, "no fetch before ready");
        fw_wr(F_CTRL, 32'h1);
        wait_cycles(3);
        bar0_expect(B_CSTS, 32'h1, "RDY after ENABLE_ACK");
        expect_state(2, "ready");
        check(fetch_en_admin && fetch_en_io && !ctl_stop, "fetch enabled when ready");
        fw_expect(F_STATUS, 32'h0000_0203, "FW_STATUS ready: EN, RDY, state 2");
    endtask

    // Firmware queue operations
    task automatic test_queue_ops();
        logic [31:0] result;
        int          n0;
        qop_t        op;
        bit          arg_done;
        $display("[%0d] test: firmware queue operations", cycle);
        n0 = qop_log.size();
        fw_qop(2, 1, 7, 3, 1'b1, 64'h0000_0001_2345_6000, result);
        check_eq(result, `RNV_QRES_OK, "create CQ 1");
        op = qop_log[n0];
        check_eq({op.code, op.qid, op.value, op.vector, op.ien}, {
                 `RNV_QOP_CREATE_CQ, 6'd1, 16'd7, 6'd3, 1'b1}, "create CQ 1 payload");
        check_eq(op.base, 52'h1_2345_6, "create CQ 1 base");
        fw_qop(1, 1, 15, 1, 1'b0, 64'h0000_0002_0000_0000, result);
        check_eq(result, `RNV_QRES_OK, "create SQ 1");
        op = qop_log[n0+1];
        check_eq({op.code, op.qid, op.value, op.cqid}, {`RNV_QOP_CREATE_SQ, 6'd1, 16'd15, 6'd1},
                 "create SQ 1 payload");
        check_eq(op.base, 52'h2_0000_0, "create SQ 1 base");
        fw_qop(1, 1, 15, 1, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_Q_EXISTS, "create SQ 1 again");
        fw_qop(2, 2, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_BAD_SIZE, "create CQ with size 0");
        fw_qop(1, 3, 4, 9, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_NO_CQ, "create SQ on a missing CQ");
        fw_qop(4, 1, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_CQ_IN_USE, "delete CQ in use");
        fw_qop(3, 40, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_BAD_QID, "QID above 32 answered by the store");
        check_eq(qop_log[qop_log.size()-1].qid, 6'd40, "QID 40 reached the store");

        // Admin queue operations are refused without reaching the store
        n0 = qop_log.size();
        fw_qop(1, 0, 4, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_BAD_QID, "create SQ 0 refused");
        fw_qop(3, 0, 4, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_BAD_QID, "delete SQ 0 refused");
        wait_cycles(10);
        check_eq(qop_log.size(), n0, "QID 0 never reaches the store");

        // Defer on the admin SQ is allowed
        fw_qop(5, 0, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_OK, "defer on SQ 0");
        check_eq({qop_log[n0].code, qop_log[n0].qid}, {`RNV_QOP_DEFER, 6'd0}, "defer payload");

        // Busy while the store holds the answer, and a second command is ignored
        n0 = qop_log.size();
        store_rsp_hold = 1'b1;
        fw_wr(F_QOP_CMD, (32'd2 << 8) | 32'd2);
        wait_cycles(10);
        fw_rd(F_QOP_RES, result);
        check_eq(result[31], 1'b1, "QOP_RESULT busy while outstanding");
        fw_wr(F_QOP_CMD, (32'd3 << 8) | 32'd2);
        arg_done = 1'b0;
        fork
            begin
                fw_wr(F_QOP_ARG, 32'd99);
                arg_done = 1'b1;
            end
            begin
                wait_cycles(15);
                check(!arg_done, "QOP_ARG write waits while the operation is outstanding");
                store_rsp_hold = 1'b0;
            end
        join
        do fw_rd(F_QOP_RES, result); while (result[31]);
        check_eq(result, `RNV_QRES_BAD_SIZE, "held operation result");
        wait_cycles(10);
        check_eq(qop_log.size(), n0 + 1, "QOP_CMD while busy ignored");
        fw_expect(F_QOP_ARG, 32'd99, "QOP_ARG written after the operation");

        // Unknown opcodes are ignored
        fw_wr(F_QOP_CMD, (32'd2 << 8) | 32'd6);
        fw_wr(F_QOP_CMD, (32'd2 << 8) | 32'd0);
        wait_cycles(10);
        check_eq(qop_log.size(), n0 + 1, "unknown opcodes ignored");

        // Delete SQ then see SQ_DELETED
        fw_qop(2, 5, 3, 0, 1'b0, 64'h0, result);
        fw_qop(1, 5, 3, 5, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_OK, "create SQ 5");
        fw_qop(3, 5, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_OK, "delete SQ 5");
        wait_cycles(5);
        expect_event(evt_word(`RNV_EVT_SQ_DELETED, 0, 0, 5), "SQ_DELETED event");
        fw_qop(4, 5, 0, 0, 1'b0, 64'h0, result);
        check_eq(result, `RNV_QRES_OK, "delete CQ 5");
    endtask

    // Doorbells: queueing, latency, invalid writes
    task automatic test_doorbells();
        int   n0;
        qop_t op;
        $display("[%0d] test: doorbells", cycle);

        // Valid tail and head doorbells in order
        n0 = qop_log.size();
        bar0_wr(14'h1000 + 8 * 1, 32'd4);
        bar0_wr(14'h1000 + 8 * 1, 32'hFFFF_0009);
        cq_posted[1] = 5;
        bar0_wr(14'h1004 + 8 * 1, 32'd3);
        wait_qops(n0 + 3);
        check_eq({qop_log[n0].code, qop_log[n0].qid, qop_log[n0].value}, {
                 `RNV_QOP_DB_SQ_TAIL, 6'd1, 16'd4}, "SQ 1 tail doorbell");
        check_eq({qop_log[n0+1].code, qop_log[n0+1].value}, {`RNV_QOP_DB_SQ_TAIL, 16'd9},
                 "second tail doorbell, bits 31:16 dropped");
        check_eq({qop_log[n0+2].code, qop_log[n0+2].qid, qop_log[n0+2].value}, {
                 `RNV_QOP_DB_CQ_HEAD, 6'd1, 16'd3}, "CQ 1 head doorbell");
        expect_no_event("valid doorbells");

        // Invalid doorbells, one per reason
        n0 = qop_log.size();
        bar0_wr(14'h1000 + 8 * 7, 32'd2);
        wait_qops(n0 + 1);
        expect_event(evt_word(`RNV_EVT_BAD_DB, 0, 0, 7, 2), "BAD_DOORBELL no queue");
        bar0_wr(14'h1000 + 8 * 1, 32'd16);
        wait_qops(n0 + 2);
        expect_event(evt_word(`RNV_EVT_BAD_DB, 0, 1, 1, 16), "BAD_DOORBELL range");
        sq_head[1] = 6;
        bar0_wr(14'h1000 + 8 * 1, 32'd8);
        wait_qops(n0 + 3);
        expect_event(evt_word(`RNV_EVT_BAD_DB, 0, 2, 1, 8), "BAD_DOORBELL SQ pass");
        bar0_wr(14'h1004 + 8 * 1, 32'd7);
        wait_qops(n0 + 4);
        expect_event(evt_word(`RNV_EVT_BAD_DB, 1, 3, 1, 7), "BAD_DOORBELL CQ pass");
        bar0_wr(14'h1004 + 8 * 32, 32'd1);
        wait_qops(n0 + 5);
        expect_event(evt_word(`RNV_EVT_BAD_DB, 1, 0, 32, 1), "BAD_DOORBELL CQ 32 missing");

        // Unmapped doorbell offsets and partial writes never reach the store
        n0 = qop_log.size();
        bar0_wr(14'h1000 + 8 * 33, 32'd1);
        bar0_wr(14'h1FFC, 32'd1);
        bar0_wr(14'h1800, 32'd1);
        bar0_wr(14'h1008, 32'd1, 4'h3);
        wait_cycles(20);
        check_eq(qop_log.size(), n0, "unmapped or partial doorbells dropped");

        // Latency with the store idle and always ready
        axi_max_delay = 0;
        for (int i = 0; i < 4; i++) begin
            n0 = qop_log.size();
            bar0_wr(14'h1000 + 8 * 1, 32'd9);
            wait_qops(n0 + 1);
            op = qop_log[n0];
            check(op.valid_cycle - bar0_wr_done_cycle <= 2, $sformatf(
                  "doorbell qop_valid %0d cycles after the write handshake",
                  op.valid_cycle - bar0_wr_done_cycle
                  ));
        end
        axi_max_delay = 3;
        expect_no_event("repeated tail value accepted");
    endtask

    // Four doorbells fill the queue, the fifth waits for room
    task automatic test_doorbell_full();
        int n0;
        bit fifth_done;
        $display("[%0d] test: doorbell queue full", cycle);
        n0 = qop_log.size();
        store_ready_hold = 1'b1;
        wait_cycles(3);
        for (int i = 0; i < 4; i++) begin
            bar0_wr(14'h1000 + 8 * 1, 32'd10 + i);
        end
        check_eq(dut.db_count, 3'd4, "doorbell queue holds four");
        fifth_done = 1'b0;
        fork
            begin
                bar0_wr(14'h1000 + 8 * 1, 32'd14);
                fifth_done = 1'b1;
            end
        join_none
        wait_cycles(40);
        check(!fifth_done, "fifth doorbell waits while the queue is full");
        check_eq(qop_log.size(), n0, "nothing taken while the store is busy");
        store_ready_hold = 1'b0;
        wait (fifth_done);
        wait_qops(n0 + 5);
        for (int i = 0; i < 5; i++) begin
            check_eq(qop_log[n0+i].value, 10 + i, $sformatf("doorbell %0d in write order", i));
        end
        expect_no_event("queued doorbells valid");
    endtask

    // Firmware and doorbell operations contend for the store
    task automatic test_qop_contention();
        int          n0;
        int          db_seen;
        int          fw_seen;
        logic [31:0] result;
        $display("[%0d] test: doorbell and firmware operations together", cycle);
        sq_head[1] = sq_tail[1];
        n0 = qop_log.size();
        fork
            for (int i = 0; i < 6; i++) bar0_wr(14'h1000 + 8 * 1, 32'd1 + i);
            for (int i = 0; i < 3; i++) begin
                fw_qop(5, 1, 0, 0, 1'b0, 64'h0, result);
                check_eq(result, `RNV_QRES_OK, "defer during doorbells");
            end
        join
        wait_qops(n0 + 9);
        db_seen = 0;
        fw_seen = 0;
        for (int i = n0; i < qop_log.size(); i++) begin
            if (qop_log[i].code == `RNV_QOP_DB_SQ_TAIL) begin
                db_seen++;
                check_eq(qop_log[i].value, db_seen,
                         "doorbells keep their order among other operations");
            end else if (qop_log[i].code == `RNV_QOP_DEFER) begin
                fw_seen++;
            end
        end
        check_eq({db_seen, fw_seen}, {32'd6, 32'd3}, "every operation reached the store once");
        expect_no_event("contended doorbells valid");
    endtask

    task automatic test_shutdown();
        $display("[%0d] test: shutdown", cycle);
        bar0_wr(B_CC, cc_value(1, 0, 0, 0, 1));
        wait_cycles(3);
        bar0_expect(B_CSTS, 32'h5, "SHST 01 while shutting down");
        check(fetch_en_admin && !fetch_en_io, "admin fetch only during shutdown");
        expect_event(evt_word(`RNV_EVT_SHUTDOWN), "SHUTDOWN event");
        bar0_wr(B_CC, cc_value(1, 0, 0, 0, 2));
        wait_cycles(3);
        expect_no_event("second SHN write while shutting down");
        fw_wr(F_CTRL, 32'h2);
        wait_cycles(3);
        bar0_expect(B_CSTS, 32'h9, "SHST 10 after SHUTDOWN_DONE");
        fw_expect(F_STATUS, 32'h0000_0213, "FW_STATUS shows SHST");
    endtask

    task automatic test_fatal_events();
        logic [31:0] got   [$];
        logic [31:0] head;
        logic [31:0] want  [4];
        bit          found;
        $display("[%0d] test: fatal errors and simultaneous events", cycle);
        @(posedge clk);
        fetch_fatal <= 1'b1;
        @(posedge clk);
        fetch_fatal <= 1'b0;
        wait_cycles(3);
        bar0_expect(B_CSTS, 32'hB, "CFS after a fetch read error");
        check(!fetch_en_admin && !fetch_en_io, "fetch stops on a fatal error");
        expect_event(evt_word(`RNV_EVT_FATAL, 0, 0, 0, 0), "FATAL fetch");

        // Four sources in one cycle all reach the log
        @(posedge clk);
        wr_fatal_valid    <= 1'b1;
        wr_fatal_msix     <= 1'b1;
        fetch_fatal       <= 1'b1;
        ftl_err_valid     <= 1'b1;
        ftl_err_tag       <= 7'd99;
        sq_del_done_valid <= 1'b1;
        sq_del_done_qid   <= 6'd17;
        @(posedge clk);
        wr_fatal_valid    <= 1'b0;
        wr_fatal_msix     <= 1'b0;
        fetch_fatal       <= 1'b0;
        ftl_err_valid     <= 1'b0;
        sq_del_done_valid <= 1'b0;
        wait_cycles(10);
        want[0] = evt_word(`RNV_EVT_FATAL, 0, 0, 0, 2);
        want[1] = evt_word(`RNV_EVT_FATAL, 0, 0, 0, 0);
        want[2] = evt_word(`RNV_EVT_FTL_PROTO, 0, 0, 0, 99);
        want[3] = evt_word(`RNV_EVT_SQ_DELETED, 0, 0, 17, 0);
        for (int i = 0; i < 4; i++) begin
            fw_rd(F_EVT_HEAD, head);
            got.push_back(head);
            fw_wr(F_EVT_POP, 32'h1);
        end
        for (int i = 0; i < 4; i++) begin
            found = 1'b0;
            foreach (got[j]) if ((got[j] & 32'hBFFF_FFFF) == want[i]) found = 1'b1;
            check(found, $sformatf("simultaneous event 0x%08h logged", want[i]));
        end
        foreach (got[j]) check(got[j][30] == 1'b0, "no overflow for four events");
        expect_no_event("all simultaneous events popped");
        bar0_expect(B_CSTS, 32'hB, "CFS stays set");
    endtask

    task automatic test_event_overflow();
        logic [31:0] head;
        $display("[%0d] test: event log overflow", cycle);
        for (int i = 0; i < 11; i++) begin
            @(posedge clk);
            ftl_err_valid <= 1'b1;
            ftl_err_tag   <= i;
            @(posedge clk);
            ftl_err_valid <= 1'b0;
            wait_cycles(2);
        end
        for (int i = 0; i < 8; i++) begin
            fw_rd(F_EVT_HEAD, head);
            check_eq(head & 32'hBFFF_FFFF, evt_word(`RNV_EVT_FTL_PROTO, 0, 0, 0, i), $sformatf(
                     "kept event %0d", i));
            check_eq(head[30], (i == 0), $sformatf("overflow bit until the first pop, event %0d", i
                     ));
            fw_wr(F_EVT_POP, 32'h1);
        end
        expect_no_event("three events dropped");
        fw_expect(F_EVT_HEAD, 32'h0, "overflow cleared by EVT_POP");

        // Back-to-back events of one source while another holds the writer
        @(posedge clk);
        ftl_err_valid     <= 1'b1;
        ftl_err_tag       <= 7'd1;
        sq_del_done_valid <= 1'b1;
        sq_del_done_qid   <= 6'd3;
        @(posedge clk);
        ftl_err_tag       <= 7'd2;
        sq_del_done_valid <= 1'b0;
        @(posedge clk);
        ftl_err_valid <= 1'b0;
        wait_cycles(5);
        fw_rd(F_EVT_HEAD, head);
        check_eq(head & 32'hBFFF_FFFF, evt_word(`RNV_EVT_SQ_DELETED, 0, 0, 3, 0),
                 "SQ_DELETED first");
        check_eq(head[30], 1'b1, "clash of one source counted as overflow");
        fw_wr(F_EVT_POP, 32'h1);
        fw_rd(F_EVT_HEAD, head);
        check_eq(head & 32'hBFFF_FFFF, evt_word(`RNV_EVT_FTL_PROTO, 0, 0, 0, 1),
                 "waiting FTL event kept");
        fw_wr(F_EVT_POP, 32'h1);
        expect_no_event("clash drained");
    endtask

    task automatic test_mailbox();
        logic [31:0] data;
        int          pops;
        $display("[%0d] test: mailbox and command reads", cycle);
        fw_wr(F_IRQ_ENABLE, 32'h1);
        wait_cycles(2);
        check(!fw_irq, "no interrupt with an empty mailbox");
        @(posedge clk);
        mbx_valid <= 1'b1;
        mbx_tag   <= 7'd93;
        mbx_sqid  <= 6'd0;
        wait_cycles(3);
        check(fw_irq, "mailbox raises fw_irq");
        fw_expect(F_IRQ_STATUS, 32'h1, "FW_IRQ_STATUS mailbox");
        fw_expect(F_MBX_HEAD, 32'h8000_005D, "MBX_HEAD tag 93 SQ 0");
        fw_wr(F_CMD_SEL, 32'd93);
        fw_expect(F_CMD_SEL, 32'd93, "CMD_SEL readback");
        for (int k = 0; k < 16; k++) begin
            fw_rd(F_CMD_DW0 + 4 * k, data);
            check_eq(data, cmd_dword(93, k), $sformatf("CMD_DW%0d", k));
            check_eq(cmd_last_addr, {7'd93, k >= 8}, $sformatf("command store word for dword %0d", k
                     ));
        end
        pops = mbx_pop_count;
        fw_wr(F_MBX_POP, 32'h1);
        wait_cycles(2);
        check_eq(mbx_pop_count, pops + 1, "MBX_POP pulses mbx_pop once");
        fw_expect(F_MBX_HEAD, 32'h0, "mailbox empty after pop");
        fw_wr(F_MBX_POP, 32'h1);
        wait_cycles(2);
        check_eq(mbx_pop_count, pops + 1, "MBX_POP on an empty mailbox ignored");
        check(!fw_irq, "fw_irq drops with the mailbox");
        @(posedge clk);
        mbx_valid <= 1'b1;
        mbx_tag   <= 7'd5;
        mbx_sqid  <= 6'd12;
        fw_expect(F_MBX_HEAD, 32'h800C_0005, "MBX_HEAD tag 5 SQ 12");
        fw_wr(F_IRQ_ENABLE, 32'h2);
        wait_cycles(3);
        check(!fw_irq, "mailbox interrupt masked");
        fw_wr(F_MBX_POP, 32'h1);
        fw_wr(F_CMD_SEL, 32'd127);
        fw_rd(F_CMD_DW0 + 4 * 15, data);
        check_eq(data, cmd_dword(127, 15), "CMD_DW15 of tag 127");
    endtask

    task automatic test_posts();
        logic  [31:0] result;
        post_t        p;
        int           n0;
        bit           tag_done;
        $display("[%0d] test: completion posts", cycle);
        n0 = post_log.size();
        fw_wr(F_POST_TAG, 32'h0000_0145);
        fw_wr(F_POST_STAT, 32'hFFFF_C002);
        fw_wr(F_POST_DW0, 32'hCAFE_F00D);
        fw_expect(F_POST_TAG, 32'h0000_0145, "POST_TAG readback");
        fw_expect(F_POST_STAT, 32'h0000_4002, "POST_STATUS readback");
        post_rsp_hold = 1'b1;
        fw_wr(F_POST_GO, 32'h1);
        fw_rd(F_POST_RES, result);
        check_eq(result, 32'h1, "POST_RESULT busy");
        fw_wr(F_POST_GO, 32'h1);
        wait_cycles(10);
        post_rsp_hold = 1'b0;
        do fw_rd(F_POST_RES, result); while (result[0]);
        check_eq(result, 32'h0, "post done, CQ not full");
        check_eq(post_log.size(), n0 + 1, "POST_GO while busy ignored");
        p = post_log[n0];
        check_eq({p.tag, p.status, p.dw0, p.deferred}, {7'h45, 15'h4002, 32'hCAFE_F00D, 1'b1},
                 "post payload");

        // A deferred post refused for a full CQ
        post_rsp_busy_next = 1'b1;
        fw_wr(F_POST_TAG, 32'h0000_0102);
        fw_wr(F_POST_GO, 32'h1);
        do fw_rd(F_POST_RES, result); while (result[0]);
        check_eq(result, 32'h2, "CQ full reported");
        post_rsp_busy_next = 1'b0;

        // Arguments written while the post is still offered wait for the handshake
        post_ready_hold = 1'b1;
        wait_cycles(3);
        fw_wr(F_POST_TAG, 32'h0000_0011);
        fw_wr(F_POST_GO, 32'h1);
        tag_done = 1'b0;
        fork
            begin
                fw_wr(F_POST_TAG, 32'h0000_0022);
                tag_done = 1'b1;
            end
            begin
                wait_cycles(20);
                check(!tag_done, "POST_TAG write waits while the post is offered");
                post_ready_hold = 1'b0;
            end
        join
        do fw_rd(F_POST_RES, result); while (result[0]);
        check_eq(result, 32'h0, "post after full CQ");
        check_eq(post_log[post_log.size()-1].tag, 7'h11, "payload held until taken");
        fw_expect(F_POST_TAG, 32'h0000_0022, "later POST_TAG write applied");
    endtask

    task automatic test_msix_window();
        logic [31:0] data;
        logic [31:0] shadow;
        int          n0;
        $display("[%0d] test: MSI-X window", cycle);
        bar0_wr(14'h2000 + 16 * 3 + 8, 32'h1234_5678);
        check_eq(msix_last_index, 11'd14, "vector 3 data dword index");
        bar0_expect(14'h2000 + 16 * 3 + 8, 32'h1234_5678, "vector 3 data readback");
        bar0_wr(14'h2000 + 16 * 3 + 8, 32'hAABB_CCDD, 4'b0101);
        shadow = 32'h12BB_56DD;
        bar0_expect(14'h2000 + 16 * 3 + 8, shadow, "MSI-X byte strobes honoured");
        bar0_wr(14'h2000 + 16 * 32 + 12, 32'h0);
        check_eq(msix_last_index, 11'd131, "vector 32 control index");
        msix_mem[11'h400] = 32'h8000_0001;
        msix_mem[11'h401] = 32'h1;
        bar0_expect(14'h3000, 32'h8000_0001, "PBA dword 0");
        check_eq(msix_last_index, 11'h400, "PBA index 0x400");
        bar0_expect(14'h3004, 32'h1, "PBA dword 1");
        bar0_expect(14'h3FFC, 32'h0, "last window dword");
        check_eq(msix_last_index, 11'h7FF, "last window index");

        // Reads and writes of the window at the same time
        n0 = msix_req_count;
        fork
            for (int i = 0; i < 8; i++) bar0_wr(14'h2000 + 4 * i, 32'h100 + i);
            for (int i = 0; i < 8; i++) begin
                bar0_rd(14'h2100 + 4 * i, data);
                check_eq(data, msix_mem[64+i], "window read during writes");
            end
        join
        check_eq(msix_req_count, n0 + 16, "sixteen window accesses forwarded");
        for (int i = 0; i < 8; i++) check_eq(msix_mem[i], 32'h100 + i, "window writes landed");
    endtask

    // Controller reset with every wait condition held, released one at a time
    // Controller reset with every wait condition held, the given one released last
    task automatic reset_blocked(input int last, input bit keep_ack);
        int c0;
        int n0;
        int order[8];
        int t;
        int j;
        $display("[%0d] reset with condition %0d released last", cycle, last);
        n0 = qop_log.size();

        // Leave one doorbell in the store and one in the queue
        store_rsp_hold = 1'b1;
        bar0_wr(14'h1000 + 8 * 1, 32'd2);
        wait_qops(n0 + 1);
        store_ready_hold = 1'b1;
        bar0_wr(14'h1000 + 8 * 1, 32'd3);
        rd_idle  <= 1'b0;
        wr_idle  <= 1'b0;
        h2m_idle <= 1'b0;
        m2h_idle <= 1'b0;
        ftl_ack_hold = 1'b1;
        ftl_ack_keep = keep_ack;
        fw_wr(F_CTRL, 32'h4);

        c0 = clear_count;
        bar0_wr(B_CC, cc_value(0));
        wait_cycles(3);
        expect_state(3, "reset entered");
        check(ctl_stop && media_abort_req && !fetch_en_admin && !fetch_en_io, "reset outputs");
        bar0_expect(B_CSTS, 32'h1, "RDY stays 1 until the reset finishes");
        expect_event(evt_word(`RNV_EVT_CTRL_RESET), "CTRL_RESET event");
        bar0_wr(14'h1000 + 8 * 1, 32'd4);

        // Release the others in random order, then the chosen one
        for (int i = 0; i < 8; i++) order[i] = i;
        order[last] = 7;
        order[7]    = last;
        for (int i = 6; i > 0; i--) begin
            j        = $urandom_range(0, i);
            t        = order[i];
            order[i] = order[j];
            order[j] = t;
        end
        for (int i = 0; i < 8; i++) begin
            case (order[i])
                0: rd_idle <= 1'b1;
                1: wr_idle <= 1'b1;
                2: h2m_idle <= 1'b1;
                3: m2h_idle <= 1'b1;
                4: ftl_ack_hold = 1'b0;
                5: fw_wr(F_CTRL, 32'h4);
                6: store_rsp_hold = 1'b0;
                default: store_ready_hold = 1'b0;
            endcase
            wait_cycles(25);
            if (i < 7) begin
                check_eq(clear_count, c0, $sformatf(
                         "no clear with %0d conditions left (released %0d)", 7 - i, order[i]));
                check(media_abort_req, "abort request held");
            end
        end
        check_eq(clear_count, c0 + 1, "ctl_clear after the last condition");
        check(!media_abort_req, "abort request lowered");
        expect_state(0, "disabled after reset");
        bar0_expect(B_CSTS, 32'h0, "RDY, CFS and SHST cleared");
        check_eq(qop_log.size(), n0 + 2, "doorbell written during the reset dropped");
        bar0_expect(B_AQA, (32'd15 << 16) | 32'd31, "AQA kept across reset");
        fw_expect(F_NN, 32'hDEAD_0004, "firmware configuration kept");
    endtask

    task automatic test_ctrl_reset();
        int          c0;
        int          n0;
        logic [31:0] result;
        $display("[%0d] test: controller reset wait conditions", cycle);
        for (int last = 0; last < 8; last++) begin
            if (last != 0) begin
                enable_controller(31, 15, 64'h1000, 64'h2000);
                fw_qop(2, 1, 7, 1, 1'b1, 64'h3000, result);
                fw_qop(1, 1, 15, 1, 1'b0, 64'h4000, result);
                check_eq(result, `RNV_QRES_OK, "SQ 1 created for the next reset");
            end
            reset_blocked(last, last == 7);
        end

        // An enable cannot complete while the FTL still acknowledges
        wait_cycles(2);
        check(media_abort_ack, "FTL still acknowledging");
        n0 = qop_log.size();
        bar0_wr(B_CC, cc_value(1));
        wait_qops(n0 + 2);
        expect_event(evt_word(`RNV_EVT_ENABLE), "ENABLE event with acknowledge high");
        fw_wr(F_CTRL, 32'h1);
        wait_cycles(10);
        bar0_expect(B_CSTS, 32'h0, "RDY waits for the acknowledge to fall");

        // A reset from here raises the request only once the acknowledge falls
        bar0_wr(B_CC, cc_value(0));
        wait_cycles(5);
        expect_state(3, "reset from enabling");
        check(!media_abort_req, "no request while the old acknowledge is high");
        ftl_ack_keep = 1'b0;
        wait_cycles(5);
        check(media_abort_req, "request raised after the acknowledge fell");
        expect_event(evt_word(`RNV_EVT_CTRL_RESET), "CTRL_RESET from enabling");
        c0 = clear_count;
        fw_wr(F_CTRL, 32'h4);
        wait_cycles(10);
        check_eq(clear_count, c0 + 1, "reset from enabling finished");
        expect_state(0, "disabled again");

        // Reset while the admin CQ create is still in the store
        n0 = qop_log.size();
        store_rsp_hold = 1'b1;
        bar0_wr(B_CC, cc_value(1));
        wait_qops(n0 + 1);
        c0 = clear_count;
        bar0_wr(B_CC, cc_value(0));
        fw_wr(F_CTRL, 32'h4);
        wait_cycles(20);
        check_eq(clear_count, c0, "reset waits for the admin create");
        store_rsp_hold = 1'b0;
        wait_cycles(20);
        check_eq(clear_count, c0 + 1, "reset ends after the create answered");
        check_eq(qop_log.size(), n0 + 1, "no SQ create after the reset began");
        expect_event(evt_word(`RNV_EVT_CTRL_RESET), "CTRL_RESET during creates");
        expect_no_event("no ENABLE for an interrupted enable");

        // A queue operation answered as ready again after the reset
        enable_controller(31, 15, 64'h1000, 64'h2000);
        expect_state(2, "ready after re-enable");
        fw_qop(2, 1, 7, 1, 1'b1, 64'h3000, result);
        check_eq(result, `RNV_QRES_OK, "CQ 1 created again after reset");
    endtask

    // Reset input in mid-operation, then an access in the first cycle after it
    task automatic test_reset_input();
        logic [31:0] data;
        $display("[%0d] test: reset input in mid-operation", cycle);
        store_rsp_hold = 1'b1;
        fork
            bar0_wr(14'h1000 + 8 * 1, 32'd1);
        join_none
        wait_cycles(12);
        rst <= 1'b1;
        disable fork;
        s_bar0_awvalid <= 1'b0;
        s_bar0_wvalid  <= 1'b0;
        s_bar0_bready  <= 1'b0;
        store_rsp_hold = 1'b0;
        wait_cycles(3);
        check(
            !s_bar0_awready && !s_bar0_arready && !s_fw_awready && !qop_valid && !msix_req_valid &&
              !fwpost_valid && !fw_cmd_req_valid,
            "ready and valid outputs low in reset");
        wait_cycles(3);
        rst <= 1'b0;
        store_clear();
        axi_max_delay = 0;
        bar0_expect(B_VS, 32'h0001_0400, "access in the first cycle after reset");
        bar0_expect(B_CC, 32'h0, "CC back to 0 after reset");
        fw_expect(F_STATUS, 32'h0, "FW_STATUS back to 0 after reset");
        axi_max_delay = 3;
    endtask

    logic [31:0] result_scratch;

    initial begin
        $display("tb_regs: start");
        wait_cycles(5);
        rst <= 1'b0;
        wait_cycles(2);
        test_reset_values();
        test_register_access();
        test_doorbell_disabled();
        test_bad_enable();
        test_good_enable();
        test_queue_ops();
        test_doorbells();
        test_doorbell_full();
        test_qop_contention();
        test_mailbox();
        test_posts();
        test_msix_window();
        test_event_overflow();
        test_shutdown();
        test_fatal_events();
        run_plain_reset();
        enable_controller(31, 15, 64'h1000, 64'h2000);
        fw_qop(2, 1, 7, 1, 1'b1, 64'h3000, result_scratch);
        fw_qop(1, 1, 15, 1, 1'b0, 64'h4000, result_scratch);
        test_ctrl_reset();
        test_reset_input();
        wait_cycles(10);
        $display("%0d passed, %0d failed", passed, failed);
        if (failed != 0) begin
            $fatal(1, "tb_regs: %0d checks failed", failed);
        end
        $finish;
    end

endmodule
