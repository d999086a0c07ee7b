// AXI read and write channel testbench
`timescale 1ns / 1ps
`include "rnv_defs.vh"

module tb_axi;

    localparam int WATCHDOG_CYCLES = 200000;
    localparam int CLIENTS = 3;
    localparam int SOURCES = 3;
    localparam int SOURCE_M2H = 0;
    localparam int SOURCE_CQ = 1;
    localparam int SOURCE_MSG = 2;

    logic clk = 1'b0;
    logic rst = 1'b1;
    logic ctl_stop;
    logic bus_master_enable;

    always #1.5 clk = ~clk;

    // Read clients, indexed by read ID
    logic                      client_ar_valid[CLIENTS];
    logic                      client_ar_ready[CLIENTS];
    logic [   `RNV_ADDR_W-1:0] client_ar_addr [CLIENTS];
    logic [`RNV_AXI_LEN_W-1:0] client_ar_len  [CLIENTS];
    logic                      client_r_valid [CLIENTS];
    logic                      client_r_ready [CLIENTS];
    logic [   `RNV_DATA_W-1:0] client_r_data  [CLIENTS];
    logic [               1:0] client_r_resp  [CLIENTS];
    logic                      client_r_last  [CLIENTS];

    // Read bus
    logic [ `RNV_AXI_ID_W-1:0] m_axi_arid;
    logic [   `RNV_ADDR_W-1:0] m_axi_araddr;
    logic [`RNV_AXI_LEN_W-1:0] m_axi_arlen;
    logic [               2:0] m_axi_arsize;
    logic [               1:0] m_axi_arburst;
    logic                      m_axi_arvalid;
    logic                      m_axi_arready;
    logic [ `RNV_AXI_ID_W-1:0] m_axi_rid;
    logic [   `RNV_DATA_W-1:0] m_axi_rdata;
    logic [               1:0] m_axi_rresp;
    logic                      m_axi_rlast;
    logic                      m_axi_rvalid;
    logic                      m_axi_rready;
    logic                      rd_idle;

    rnv_axi_rd u_rd (
        .clk              (clk),
        .rst              (rst),
        .ctl_stop         (ctl_stop),
        .bus_master_enable(bus_master_enable),
        .fetch_ar_valid   (client_ar_valid[0]),
        .fetch_ar_ready   (client_ar_ready[0]),
        .fetch_ar_addr    (client_ar_addr[0]),
        .fetch_ar_len     (client_ar_len[0]),
        .fetch_r_valid    (client_r_valid[0]),
        .fetch_r_ready    (client_r_ready[0]),
        .fetch_r_data     (client_r_data[0]),
        .fetch_r_resp     (client_r_resp[0]),
        .fetch_r_last     (client_r_last[0]),
        .list_ar_valid    (client_ar_valid[1]),
        .list_ar_ready    (client_ar_ready[1]),
        .list_ar_addr     (client_ar_addr[1]),
        .list_ar_len      (client_ar_len[1]),
        .list_r_valid     (client_r_valid[1]),
        .list_r_ready     (client_r_ready[1]),
        .list_r_data      (client_r_data[1]),
        .list_r_resp      (client_r_resp[1]),
        .list_r_last      (client_r_last[1]),
        .data_ar_valid    (client_ar_valid[2]),
        .data_ar_ready    (client_ar_ready[2]),
        .data_ar_addr     (client_ar_addr[2]),
        .data_ar_len      (client_ar_len[2]),
        .data_r_valid     (client_r_valid[2]),
        .data_r_ready     (client_r_ready[2]),
        .data_r_data      (client_r_data[2]),
        .data_r_resp      (client_r_resp[2]),
        .data_r_last      (client_r_last[2]),
        .m_axi_arid       (m_axi_arid),
        .m_axi_araddr     (m_axi_araddr),
        .m_axi_arlen      (m_axi_arlen),
        .m_axi_arsize     (m_axi_arsize),
        .m_axi_arburst    (m_axi_arburst),
        .m_axi_arvalid    (m_axi_arvalid),
        .m_axi_arready    (m_axi_arready),
        .m_axi_rid        (m_axi_rid),
        .m_axi_rdata      (m_axi_rdata),
        .m_axi_rresp      (m_axi_rresp),
        .m_axi_rlast      (m_axi_rlast),
        .m_axi_rvalid     (m_axi_rvalid),
        .m_axi_rready     (m_axi_rready),
        .rd_idle          (rd_idle)
    );

    // Write sources, indexed as M2H, CQ, MSI-X
    logic                      source_aw_valid[SOURCES];
    logic                      source_aw_ready[SOURCES];
    logic [   `RNV_ADDR_W-1:0] source_aw_addr [SOURCES];
    logic [`RNV_AXI_LEN_W-1:0] source_aw_len  [SOURCES];
    logic [    `RNV_TAG_W-1:0] source_aw_tag  [SOURCES];
    logic                      source_w_valid [SOURCES];
    logic                      source_w_ready [SOURCES];
    logic [   `RNV_DATA_W-1:0] source_w_data  [SOURCES];
    logic [   `RNV_STRB_W-1:0] source_w_strb  [SOURCES];
    logic                      source_w_last  [SOURCES];

    // Write bus
    logic [ `RNV_AXI_ID_W-1:0] m_axi_awid;
    logic [   `RNV_ADDR_W-1:0] m_axi_awaddr;
    logic [`RNV_AXI_LEN_W-1:0] m_axi_awlen;
    logic [               2:0] m_axi_awsize;
    logic [               1:0] m_axi_awburst;
    logic                      m_axi_awvalid;
    logic                      m_axi_awready;
    logic [   `RNV_DATA_W-1:0] m_axi_wdata;
    logic [   `RNV_STRB_W-1:0] m_axi_wstrb;
    logic                      m_axi_wlast;
    logic                      m_axi_wvalid;
    logic                      m_axi_wready;
    logic [ `RNV_AXI_ID_W-1:0] m_axi_bid;
    logic [               1:0] m_axi_bresp;
    logic                      m_axi_bvalid;
    logic                      m_axi_bready;
    logic [ `RNV_WR_CNT_W-1:0] wr_issue_count;
    logic [ `RNV_WR_CNT_W-1:0] wr_ack_count;
    logic                      wr_err_valid;
    logic [    `RNV_TAG_W-1:0] wr_err_tag;
    logic                      wr_fatal_valid;
    logic                      wr_fatal_msix;
    logic                      wr_idle;

    rnv_axi_wr u_wr (
        .clk              (clk),
        .rst              (rst),
        .ctl_stop         (ctl_stop),
        .bus_master_enable(bus_master_enable),
        .m2h_aw_valid     (source_aw_valid[0]),
        .m2h_aw_ready     (source_aw_ready[0]),
        .m2h_aw_addr      (source_aw_addr[0]),
        .m2h_aw_len       (source_aw_len[0]),
        .m2h_aw_tag       (source_aw_tag[0]),
        .m2h_w_valid      (source_w_valid[0]),
        .m2h_w_ready      (source_w_ready[0]),
        .m2h_w_data       (source_w_data[0]),
        .m2h_w_strb       (source_w_strb[0]),
        .m2h_w_last       (source_w_last[0]),
        .cq_aw_valid      (source_aw_valid[1]),
        .cq_aw_ready      (source_aw_ready[1]),
        .cq_aw_addr       (source_aw_addr[1]),
        .cq_w_valid       (source_w_valid[1]),
        .cq_w_ready       (source_w_ready[1]),
        .cq_w_data        (source_w_data[1]),
        .cq_w_strb        (source_w_strb[1]),
        .msg_aw_valid     (source_aw_valid[2]),
        .msg_aw_ready     (source_aw_ready[2]),
        .msg_aw_addr      (source_aw_addr[2]),
        .msg_w_valid      (source_w_valid[2]),
        .msg_w_ready      (source_w_ready[2]),
        .msg_w_data       (source_w_data[2]),
        .msg_w_strb       (source_w_strb[2]),
        .m_axi_awid       (m_axi_awid),
        .m_axi_awaddr     (m_axi_awaddr),
        .m_axi_awlen      (m_axi_awlen),
        .m_axi_awsize     (m_axi_awsize),
        .m_axi_awburst    (m_axi_awburst),
        .m_axi_awvalid    (m_axi_awvalid),
        .m_axi_awready    (m_axi_awready),
        .m_axi_wdata      (m_axi_wdata),
        .m_axi_wstrb      (m_axi_wstrb),
        .m_axi_wlast      (m_axi_wlast),
        .m_axi_wvalid     (m_axi_wvalid),
        .m_axi_wready     (m_axi_wready),
        .m_axi_bid        (m_axi_bid),
        .m_axi_bresp      (m_axi_bresp),
        .m_axi_bvalid     (m_axi_bvalid),
        .m_axi_bready     (m_axi_bready),
        .wr_issue_count   (wr_issue_count),
        .wr_ack_count     (wr_ack_count),
        .wr_err_valid     (wr_err_valid),
        .wr_err_tag       (wr_err_tag),
        .wr_fatal_valid   (wr_fatal_valid),
        .wr_fatal_msix    (wr_fatal_msix),
        .wr_idle          (wr_idle)
    );

    // Scoreboard
    int passed = 0;
    int failed = 0;

    function automatic void check(bit ok, string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("check failed: %s", what);
        end
    endfunction

    function automatic logic [`RNV_DATA_W-1:0] read_pattern(int id, logic [63:0] address);
        return {address, ~address, address ^ 64'h3C3C_C3C3_5555_AAAA, 64'(id) << 56 | address};
    endfunction

    function automatic logic [1:0] read_resp(logic [63:0] address);
        return (address[9:5] == 5'd13) ? 2'b10 : 2'b00;
    endfunction

    function automatic logic [`RNV_DATA_W-1:0] write_pattern(int source, int serial, int beat);
        return {
            32'(source),
            32'(serial),
            32'(beat),
            32'hFEED_0000 ^ 32'(serial * 7 + beat),
            {4{32'(serial * 131 + beat * 17 + source)}}
        };
    endfunction

    // Pick a start so that the burst stays inside one 4 KiB page
    function automatic logic [63:0] page_address(int length);
        logic [63:0] page = {$urandom, $urandom} & ~64'hFFF;
        return page | 64'(($urandom % (128 - length)) * 32);
    endfunction

    // Phase settings
    bit traffic_on;
    bit toggle_holds;
    int bus_ready_percent;
    int b_delay_max;
    int b_error_percent;

    // Read clients: issue addresses, check returned beats
    typedef struct {
        logic [63:0] addr;
        int          len;
    } read_t;

    read_t client_issued[CLIENTS][$];
    read_t client_expect[CLIENTS][$];
    int    client_beat[CLIENTS];
    int    client_wait[CLIENTS];
    int    reads_done[CLIENTS];
    int    hold_cycles;
    int    held_grants;

    for (genvar c = 0; c < CLIENTS; c++) begin : g_client
        always @(posedge clk) begin
            if (rst) begin
                client_ar_valid[c] <= 1'b0;
                client_ar_addr[c]  <= '0;
                client_ar_len[c]   <= '0;
                client_r_ready[c]  <= 1'b0;
                client_beat[c] = 0;
                client_wait[c] = 0;
                client_issued[c].delete();
                client_expect[c].delete();
            end else begin
                // Offer read addresses and check fairness
                if (client_ar_valid[c] && client_ar_ready[c]) begin
                    read_t read;
                    read.addr = client_ar_addr[c];
                    read.len  = client_ar_len[c];
                    client_issued[c].push_back(read);
                    client_expect[c].push_back(read);
                    client_ar_valid[c] <= 1'b0;
                    client_wait[c] = 0;
                end else if (client_ar_valid[c] && m_axi_arvalid && m_axi_arready) begin
                    client_wait[c]++;
                    check(client_wait[c] <= CLIENTS, $sformatf("read client %0d starved", c));
                end
                if ((!client_ar_valid[c] || client_ar_ready[c]) && traffic_on &&
                    client_expect[c].size() < 6 && ($urandom % 4 == 0)) begin
                    automatic int length = $urandom % 9;
                    client_ar_valid[c] <= 1'b1;
                    client_ar_addr[c]  <= page_address(length);
                    client_ar_len[c]   <= 8'(length);
                end

                // Take beats with backpressure
                if (client_r_valid[c] && client_r_ready[c]) begin
                    check(client_expect[c].size() != 0, $sformatf("client %0d beat without read", c
                          ));
                    if (client_expect[c].size() != 0) begin
                        automatic read_t read = client_expect[c][0];
                        automatic logic [63:0] address = read.addr + 64'(client_beat[c]) * 32;
                        check(client_r_data[c] == read_pattern(c, address
                              ) && client_r_resp[c] == read_resp(address
                              ) && client_r_last[c] == (client_beat[c] == read.len), $sformatf(
                              "client %0d beat %0d of read %h", c, client_beat[c], read.addr));
                        client_beat[c]++;
                        if (client_beat[c] > read.len) begin
                            void'(client_expect[c].pop_front());
                            client_beat[c] = 0;
                            reads_done[c]++;
                        end
                    end
                end
                client_r_ready[c] <= ($urandom % 100) < 70;
            end
        end
    end

    // Host memory read side
    read_t slave_reads[CLIENTS][$];
    int    slave_beat[CLIENTS];
    int    slave_open;
    int    slave_current;

    always @(posedge clk) begin
        if (rst) begin
            m_axi_arready <= 1'b0;
            m_axi_rvalid  <= 1'b0;
            m_axi_rid     <= '0;
            m_axi_rdata   <= '0;
            m_axi_rresp   <= '0;
            m_axi_rlast   <= 1'b0;
            slave_open = 0;
            for (int c = 0; c < CLIENTS; c++) begin
                slave_reads[c].delete();
                slave_beat[c] = 0;
            end
        end else begin
            if (rd_idle || slave_open == 0) begin
                check(rd_idle == (slave_open == 0 && !m_axi_arvalid), $sformatf(
                      "read idle %0d with %0d reads open", rd_idle, slave_open));
            end

            // Accept addresses in client order per ID
            if (m_axi_arvalid && m_axi_arready) begin
                automatic int id = m_axi_arid;
                check(id < CLIENTS && client_issued[id].size() != 0, "read address of no client");
                if (id < CLIENTS && client_issued[id].size() != 0) begin
                    automatic read_t read = client_issued[id].pop_front();
                    check(
                        m_axi_araddr == read.addr && m_axi_arlen == read.len &&
                          m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01,
                        $sformatf("read address %h len %0d on ID %0d", m_axi_araddr, m_axi_arlen, id
                        ));
                    slave_reads[id].push_back(read);
                    slave_open++;
                end
            end
            m_axi_arready <= ($urandom % 100) < bus_ready_percent;

            // Return beats, interleaving IDs
            if (m_axi_rvalid && m_axi_rready) begin
                slave_beat[slave_current]++;
                if (m_axi_rlast) begin
                    void'(slave_reads[slave_current].pop_front());
                    slave_beat[slave_current] = 0;
                    slave_open--;
                end
                m_axi_rvalid <= 1'b0;
            end
            if ((!m_axi_rvalid || m_axi_rready) && ($urandom % 100) < bus_ready_percent) begin
                automatic int start = $urandom % CLIENTS;
                automatic int pick = -1;
                for (int step = 0; step < CLIENTS; step++) begin
                    automatic int id = (start + step) % CLIENTS;
                    if (pick < 0 && slave_reads[id].size() != 0) begin
                        pick = id;
                    end
                end
                if (pick >= 0) begin
                    automatic read_t read = slave_reads[pick][0];
                    automatic logic [63:0] address = read.addr + 64'(slave_beat[pick]) * 32;
                    slave_current = pick;
                    m_axi_rvalid <= 1'b1;
                    m_axi_rid    <= 2'(pick);
                    m_axi_rdata  <= read_pattern(pick, address);
                    m_axi_rresp  <= read_resp(address);
                    m_axi_rlast  <= (slave_beat[pick] == read.len);
                end
            end
        end
    end

    // Read holds and idle flag
    always @(posedge clk) begin
        if (!rst) begin
            for (int c = 0; c < CLIENTS; c++) begin
                if (client_ar_valid[c] && client_ar_ready[c]) begin
                    check(!ctl_stop && bus_master_enable, "read address taken while held");
                    if (ctl_stop || !bus_master_enable) begin
                        held_grants++;
                    end
                end
            end
        end
    end

    // Write sources: addresses, beats and expected order
    typedef struct {
        int          source;
        int          serial;
        logic [63:0] addr;
        int          len;
        int          tag;
    } write_t;

    write_t source_queue      [SOURCES] [$];
    write_t source_beat_queue [SOURCES] [$];
    int     source_serial     [SOURCES];
    int     source_beat       [SOURCES];
    write_t accepted          [      $];
    write_t awaiting_response [      $];
    int     issue_model;
    int     ack_model;
    int     open_model;
    int     writes_accepted   [SOURCES];
    int     beats_during_hold;
    int     full_cycles;

    for (genvar s = 0; s < SOURCES; s++) begin : g_source
        always @(posedge clk) begin
            if (rst) begin
                source_aw_valid[s] <= 1'b0;
                source_w_valid[s]  <= 1'b0;
                source_aw_addr[s]  <= '0;
                source_aw_len[s]   <= '0;
                source_aw_tag[s]   <= '0;
                source_w_data[s]   <= '0;
                source_w_strb[s]   <= '0;
                source_w_last[s]   <= 1'b0;
                source_queue[s].delete();
                source_beat_queue[s].delete();
                source_beat[s] = 0;
            end else begin
                // Make new writes
                if (traffic_on && source_queue[s].size() < 3 && ($urandom % 5 == 0)) begin
                    write_t write;
                    write.source = s;
                    write.serial = source_serial[s]++;
                    write.len    = (s == SOURCE_M2H) ? $urandom % 16 : 0;
                    write.addr   = page_address(write.len);
                    write.tag    = (s == SOURCE_M2H) ? $urandom % 128 : 0;
                    source_queue[s].push_back(write);
                    source_beat_queue[s].push_back(write);
                end

                // Record acceptance order, then offer the next address
                if (source_aw_valid[s] && source_aw_ready[s]) begin
                    check(!ctl_stop && bus_master_enable, "write address taken while held");
                    accepted.push_back(source_queue[s].pop_front());
                    writes_accepted[s]++;
                    source_aw_valid[s] <= 1'b0;
                end
                if ((!source_aw_valid[s] || source_aw_ready[s]) && source_queue[s].size() != 0 &&
                    ($urandom % 3 != 0)) begin
                    automatic write_t write = source_queue[s][0];
                    source_aw_valid[s] <= 1'b1;
                    source_aw_addr[s]  <= write.addr;
                    source_aw_len[s]   <= 8'(write.len);
                    source_aw_tag[s]   <= 7'(write.tag);
                end

                // Offer beats in order, sometimes ahead of the address
                if (source_w_valid[s] && source_w_ready[s]) begin
                    source_w_valid[s] <= 1'b0;
                    source_beat[s]++;
                    if (source_beat[s] > source_beat_queue[s][0].len) begin
                        void'(source_beat_queue[s].pop_front());
                        source_beat[s] = 0;
                    end
                end
                if ((!source_w_valid[s] || source_w_ready[s]) && source_beat_queue[s].size() != 0 &&
                    ($urandom % 4 != 0)) begin
                    automatic write_t write = source_beat_queue[s][0];
                    source_w_valid[s] <= 1'b1;
                    source_w_data[s] <= write_pattern(s, write.serial, source_beat[s]);
                    source_w_strb[s]  <= (s == SOURCE_M2H) ? 32'hFFFF_FFFF : 32'h0000_FFFF << 16 * (write.serial % 2);
                    source_w_last[s] <= (source_beat[s] == write.len);
                end
            end
        end
    end

    // Model counts and holds
    always @(posedge clk) begin
        if (rst) begin
            issue_model <= 0;
            open_model  <= 0;
        end else begin
            automatic int taken = 0;
            for (int s = 0; s < SOURCES; s++) begin
                if (source_aw_valid[s] && source_aw_ready[s]) begin
                    taken++;
                end
            end
            check(wr_issue_count == 8'(issue_model), "issue count");
            issue_model <= issue_model + taken;
            open_model  <= open_model + taken - ((m_axi_bvalid && m_axi_bready) ? 1 : 0);
            if (wr_idle || open_model == 0) begin
                check(wr_idle == (open_model == 0), $sformatf(
                      "write idle %0d with %0d open", wr_idle, open_model));
            end
            if (open_model == 16) begin
                full_cycles++;
            end
            if ((ctl_stop || !bus_master_enable) && m_axi_wvalid && m_axi_wready) begin
                beats_during_hold++;
            end
        end
    end

    // Host memory write side
    int     bus_aw_index;
    int     bus_w_index;
    int     bus_w_beat;
    int     response_timer;
    write_t complete_writes  [$];
    int     responses_issued;

    always @(posedge clk) begin
        if (rst) begin
            m_axi_awready <= 1'b0;
            m_axi_wready  <= 1'b0;
            m_axi_bvalid  <= 1'b0;
            m_axi_bid     <= '0;
            m_axi_bresp   <= '0;
            bus_aw_index = 0;
            bus_w_index = 0;
            bus_w_beat = 0;
            responses_issued = 0;
            accepted.delete();
            response_timer = 0;
            complete_writes.delete();
            awaiting_response.delete();
        end else begin
            // Addresses follow acceptance order
            if (m_axi_awvalid && m_axi_awready) begin
                check(bus_aw_index < accepted.size(), "write address never accepted");
                if (bus_aw_index < accepted.size()) begin
                    automatic write_t write = accepted[bus_aw_index];
                    check(
                        m_axi_awaddr == write.addr && m_axi_awlen == write.len &&
                          m_axi_awid == 2'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01,
                        $sformatf(
                        "write address %h len %0d, expected %h len %0d from source %0d",
                        m_axi_awaddr,
                        m_axi_awlen,
                        write.addr,
                        write.len,
                        write.source
                        ));
                end
                bus_aw_index++;
            end
            m_axi_awready <= ($urandom % 100) < bus_ready_percent;

            // Beats follow acceptance order
            if (m_axi_wvalid && m_axi_wready) begin
                check(bus_w_index < accepted.size(), "write beat of no write");
                if (bus_w_index < accepted.size()) begin
                    automatic write_t write = accepted[bus_w_index];
                    automatic
                    logic [31:0]
                    strobe = (write.source == SOURCE_M2H) ? 32'hFFFF_FFFF :
                        32'h0000_FFFF << 16 * (write.serial % 2);
                    check(m_axi_wdata == write_pattern(write.source, write.serial, bus_w_beat
                          ) && m_axi_wstrb == strobe && m_axi_wlast == (bus_w_beat == write.len),
                          $sformatf(
                          "write beat %0d of write %0d from source %0d",
                          bus_w_beat,
                          write.serial,
                          write.source
                          ));
                    bus_w_beat++;
                    if (m_axi_wlast) begin
                        complete_writes.push_back(write);
                        bus_w_index++;
                        bus_w_beat = 0;
                    end
                end
            end
            m_axi_wready <= ($urandom % 100) < bus_ready_percent;

            // Respond in order once address and beats are in
            if (m_axi_bvalid && m_axi_bready) begin
                m_axi_bvalid <= 1'b0;
            end
            if (response_timer > 0) begin
                response_timer--;
            end
            if ((!m_axi_bvalid || m_axi_bready) && complete_writes.size() != 0 &&
                bus_aw_index > responses_issued && response_timer == 0) begin
                automatic write_t write = complete_writes.pop_front();
                automatic bit error = ($urandom % 100) < b_error_percent;
                m_axi_bvalid <= 1'b1;
                m_axi_bid    <= 2'd0;
                m_axi_bresp  <= error ? 2'b10 : 2'b00;
                write.tag = error ? write.tag : -1;
                awaiting_response.push_back(write);
                responses_issued++;
                response_timer = $urandom % (b_delay_max + 1);
            end
        end
    end

    // Acknowledgements and error routing
    int pending_ack;
    int pending_tag;
    int pending_source;
    int errors_routed;
    int fatals_routed;

    always @(posedge clk) begin
        if (rst) begin
            ack_model <= 0;
            pending_ack = 0;
        end else begin
            if (pending_ack) begin
                check(wr_ack_count == 8'(ack_model), "acknowledge count");
                check(
                    wr_err_valid == (pending_tag >= 0 && pending_source == SOURCE_M2H) &&
                      (!wr_err_valid || wr_err_tag == 7'(pending_tag)),
                    $sformatf(
                    "data write error %0d tag %0d, expected tag %0d",
                    wr_err_valid,
                    wr_err_tag,
                    pending_tag
                    ));
                check(
                    wr_fatal_valid == (pending_tag >= 0 && pending_source != SOURCE_M2H) &&
                      (!wr_fatal_valid || wr_fatal_msix == (pending_source == SOURCE_MSG)),
                    "fatal write error routing");
                errors_routed += wr_err_valid;
                fatals_routed += wr_fatal_valid;
            end else begin
                if (wr_err_valid || wr_fatal_valid) begin
                    check(0, "error report without a response");
                end
            end
            pending_ack = 0;
            if (m_axi_bvalid && m_axi_bready) begin
                automatic write_t write = awaiting_response.pop_front();
                pending_ack = 1;
                pending_tag = write.tag;
                pending_source = write.source;
                ack_model <= ack_model + 1;
            end
        end
    end

    // Random holds
    always @(posedge clk) begin
        if (rst || !toggle_holds) begin
            ctl_stop          <= 1'b0;
            bus_master_enable <= 1'b1;
        end else begin
            if ($urandom % 50 == 0) begin
                ctl_stop <= !ctl_stop;
            end
            if ($urandom % 70 == 0) begin
                bus_master_enable <= !bus_master_enable;
            end
        end
        if (ctl_stop || !bus_master_enable) begin
            hold_cycles++;
        end
    end

    // Watchdog
    int cycle = 0;
    always @(posedge clk) begin
        cycle++;
        if (cycle > WATCHDOG_CYCLES) begin
            $fatal(1, "watchdog: no progress after %0d cycles", cycle);
        end
    end

    function automatic bit all_quiet();
        bit quiet = 1;
        for (int c = 0; c < CLIENTS; c++) begin
            quiet &= client_expect[c].size() == 0 && !client_ar_valid[c];
        end
        for (int s = 0; s < SOURCES; s++) begin
            quiet &= source_queue[s].size() == 0 && source_beat_queue[s].size() == 0;
        end
        return quiet && slave_open == 0 && open_model == 0 && !m_axi_bvalid;
    endfunction

    task automatic run_phase(string name, int ready_percent, int delay, int errors, bit holds,
                             int cycles);
        int quiet_cycles;
        int reads_before = reads_done[0] + reads_done[1] + reads_done[2];
        int writes_before = accepted.size();
        $display("phase %s: bus ready %0d%%, response delay up to %0d, errors %0d%%, holds %0d",
                 name, ready_percent, delay, errors, holds);
        bus_ready_percent = ready_percent;
        b_delay_max       = delay;
        b_error_percent   = errors;
        toggle_holds      = holds;
        traffic_on        = 1;
        repeat (cycles) @(posedge clk);
        traffic_on   = 0;
        toggle_holds = 0;
        quiet_cycles = 0;
        while (quiet_cycles < 30) begin
            @(posedge clk);
            quiet_cycles = all_quiet() ? quiet_cycles + 1 : 0;
        end
        check(rd_idle && wr_idle, "both units idle at the end of the phase");
        check(wr_issue_count == wr_ack_count, "every write acknowledged");
        $display("phase %s: %0d reads, %0d writes, %0d passed so far", name,
                 reads_done[0] + reads_done[1] + reads_done[2] - reads_before,
                 accepted.size() - writes_before, passed);
    endtask

    initial begin
        traffic_on        = 0;
        toggle_holds      = 0;
        bus_ready_percent = 80;
        b_delay_max       = 4;
        b_error_percent   = 0;
        for (int s = 0; s < SOURCES; s++) begin
            source_serial[s]   = 0;
            writes_accepted[s] = 0;
        end
        for (int c = 0; c < CLIENTS; c++) begin
            reads_done[c] = 0;
        end
        hold_cycles = 0;
        held_grants = 0;
        beats_during_hold = 0;
        full_cycles = 0;
        errors_routed = 0;
        fatals_routed = 0;
        repeat (4) @(posedge clk);
        rst <= 1'b0;

        run_phase("fast", 95, 2, 0, 0, 3000);
        run_phase("slow", 40, 6, 0, 0, 3000);
        run_phase("errors", 80, 4, 20, 0, 3000);
        run_phase("holds", 70, 4, 5, 1, 4000);
        run_phase("late_responses", 90, 120, 5, 0, 4000);

        // Reset in mid-traffic, then traffic in the first cycle after
        $display("phase reset: reset with reads and writes in flight");
        traffic_on = 1;
        repeat (700) @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        @(posedge clk);
        rst <= 1'b0;
        run_phase("after_reset", 80, 8, 10, 1, 3000);

        check(full_cycles > 0, "outstanding write limit reached");
        check(beats_during_hold > 0, "started bursts continue while held");
        check(errors_routed > 0 && fatals_routed > 0, "both error routes seen");
        $display("%0d cycles at the write limit, %0d beats while held, %0d data errors, %0d fatal",
                 full_cycles, beats_during_hold, errors_routed, fatals_routed);
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
