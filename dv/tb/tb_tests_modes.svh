// Directed tests of interrupts, resets and mode changes

  // Limits used by the checks below
  localparam int MODES_TIME_SLACK = 16;
  localparam int MODES_SHN_SLACK = 8;
  localparam int MODES_FETCH_LIMIT = 20;
  localparam int MODES_CPL_LIMIT = 12;
  localparam int MODES_ACCEPT_LIMIT = 300;

  // Port observations
  longint unsigned modes_msix_cycle[33][$];
  longint unsigned modes_ar0_io_last;
  int modes_ar0_starts;
  bit modes_fetched[NUM_Q][1024];
  bit modes_db_armed;
  longint unsigned modes_db_cycle;
  int modes_fetch_lat;
  bit modes_ar_wait;
  bit modes_aw_wait;
  bit modes_bar0_aw_seen;
  bit modes_bar0_w_seen;
  bit [13:0] modes_bar0_addr;
  bit modes_fw_aw_seen;
  bit modes_fw_w_seen;
  bit [11:0] modes_fw_addr;
  bit [31:0] modes_fw_data;
  longint unsigned modes_shdone_cycle;
  int modes_shdone_unfinished;
  int modes_abort_rises;
  bit modes_abort_prev;
  int modes_reset_busy;
  bit modes_rst_prev;
  bit [3:0] modes_first_cycle;

  function automatic int modes_vector_of(longint unsigned addr);
    for (int i = 0; i < 33; i++) if (msix_addr[i] == {addr[63:2], 2'b00}) return i;
    return -1;
  endfunction

  // Count I/O commands fetched but not completed when firmware ends a shutdown
  function automatic int modes_fetched_open();
    int n;
    n = 0;
    foreach (key_out[k]) begin
      tb_cmd c;
      c = cmds[key_out[k]];
      if (c.sqid != 0 && modes_fetched[c.sqid][c.sq_abs % sq_size[c.sqid]] && c.state < 2) n++;
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      // every valid and ready output stays low from the second reset cycle on
      if (modes_rst_prev && (s_bar0_awready || s_bar0_wready || s_bar0_bvalid || s_bar0_arready || s_bar0_rvalid ||
                             s_fw_awready || s_fw_wready || s_fw_bvalid || s_fw_arready || s_fw_rvalid ||
                             m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid || m_axi_rready ||
                             m_media_cmd_valid || m_axis_h2m_tvalid || s_axis_m2h_tready || s_media_done_ready ||
                             media_abort_req))
        modes_reset_busy++;
      modes_ar_wait = 0;
      modes_aw_wait = 0;
      modes_bar0_aw_seen = 0;
      modes_bar0_w_seen = 0;
      modes_fw_aw_seen = 0;
      modes_fw_w_seen = 0;
      modes_abort_prev = 0;
    end else begin
      // what is offered in the first cycle after reset
      if (modes_rst_prev) modes_first_cycle = {s_bar0_arvalid, s_fw_arvalid, s_axis_m2h_tvalid, s_media_done_valid};

      // new read requests on ID 0
      if (m_axi_arvalid && !modes_ar_wait && m_axi_arid == 2'd0) begin
        longint unsigned off;
        int q;
        modes_ar0_starts++;
        if (modes_db_armed) begin
          modes_fetch_lat = int'(cycle - modes_db_cycle);
          modes_db_armed = 0;
        end
        if (m_axi_araddr >= RING_BASE && m_axi_araddr < RING_BASE + NUM_Q * 64'h10_0000) begin
          off = m_axi_araddr - RING_BASE;
          q = int'(off >> 20);
          if (q > 0) begin
            modes_ar0_io_last = cycle;
            for (int k = 0; k < (m_axi_arlen + 1) / 2; k++) modes_fetched[q][((off & 64'hF_FFFF) >> 6) + k] = 1;
          end
        end
      end
      modes_ar_wait = m_axi_arvalid && !m_axi_arready;

      // new MSI-X messages, by vector
      if (m_axi_awvalid && !modes_aw_wait && (m_axi_awaddr >> 12) == (MSIX_BASE >> 12)) begin
        int v;
        v = modes_vector_of(m_axi_awaddr);
        if (v >= 0) modes_msix_cycle[v].push_back(cycle);
      end
      modes_aw_wait = m_axi_awvalid && !m_axi_awready;

      // tail doorbell writes, complete once both AW and W were taken
      if (s_bar0_awvalid && s_bar0_awready) begin
        modes_bar0_aw_seen = 1;
        modes_bar0_addr = s_bar0_awaddr;
      end
      if (s_bar0_wvalid && s_bar0_wready) modes_bar0_w_seen = 1;
      if (modes_bar0_aw_seen && modes_bar0_w_seen) begin
        if (modes_bar0_addr >= REG_DB && modes_bar0_addr < REG_DB + 8 * NUM_Q && !modes_bar0_addr[2]) begin
          modes_db_cycle = cycle;
          modes_db_armed = 1;
        end
        modes_bar0_aw_seen = 0;
        modes_bar0_w_seen = 0;
      end

      // firmware writes of SHUTDOWN_DONE
      if (s_fw_awvalid && s_fw_awready) begin
        modes_fw_aw_seen = 1;
        modes_fw_addr = s_fw_awaddr;
      end
      if (s_fw_wvalid && s_fw_wready) begin
        modes_fw_w_seen = 1;
        modes_fw_data = s_fw_wdata;
      end
      if (modes_fw_aw_seen && modes_fw_w_seen) begin
        if (modes_fw_addr == FW_CTRL && modes_fw_data[1]) begin
          modes_shdone_cycle = cycle;
          modes_shdone_unfinished = modes_fetched_open();
        end
        modes_fw_aw_seen = 0;
        modes_fw_w_seen = 0;
      end

      // abort requests
      if (media_abort_req && !modes_abort_prev) modes_abort_rises++;
      modes_abort_prev = media_abort_req;
    end
    modes_rst_prev = rst;
  end

  // Serve the host for a while
  task automatic modes_settle(input int n);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (cycle < t0 + n) begin
      host_service();
      wait_cycles(4);
    end
  endtask

  // Submit one command, ring its SQ and wait for its completion
  task automatic modes_one(input int sqid, input int opcode, input int max_len, output tb_cmd c);
    /*verilator no_inline_task*/
    c = host_gen_io(sqid, opcode, max_len, 0);
    host_submit(c);
    ring_sq(sqid);
    host_wait_cmd(c);
  endtask

  task automatic modes_burst(input int sqid, input int n, input int opcode);
    /*verilator no_inline_task*/
    for (int i = 0; i < n; i++) begin
      tb_cmd c;
      while (!sq_has_room(sqid)) begin
        host_service();
        wait_cycles(4);
      end
      c = host_gen_io(sqid, opcode, 4096, 0);
      host_submit(c);
    end
    ring_sq(sqid);
  endtask

  function automatic int modes_msgs_after(int v, longint unsigned t);
    int n;
    n = 0;
    for (int i = 0; i < modes_msix_cycle[v].size(); i++) if (modes_msix_cycle[v][i] > t) n++;
    return n;
  endfunction

  task automatic modes_read_pba(output bit [32:0] pba);
    /*verilator no_inline_task*/
    bit [31:0] r;
    bar0_read(REG_PBA, r);
    pba[31:0] = r;
    bar0_read(REG_PBA + 4, r);
    pba[32] = r[0];
  endtask

  task automatic modes_mask(input int v, input bit masked);
    /*verilator no_inline_task*/
    if (!masked) msix_masked[v] = 0;
    bar0_write(REG_MSIX + 16 * v + 12, {31'd0, masked});
    if (masked) begin
      msix_masked[v] = 1;
      msix_mask_time[v] = cycle;
    end
  endtask

  // ---------------------------------------------------------------
  // irq_threshold: THR 3 coalesces four entries into one message
  // ---------------------------------------------------------------
  task automatic test_irq_threshold();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    int base;
    longint unsigned w0;
    cfg_thr = 3;
    cfg_time = 255;
    cfg_tick_div = 65535;
    cfg_coal_dis0 = 32'h0000_0004;
    cfg_coal_dis1 = 1;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    create_pair(3, 32, 32, 32);
    modes_settle(200);

    $display("[%0d] irq_threshold: single entries on vector 1", cycle);
    base = msix_count[1];
    for (int i = 1; i <= 12; i++) begin
      modes_one(1, 0, 0, c);
      modes_settle((i == 7) ? 3000 : 200);
      check(msix_count[1] - base == i / 4,
            $sformatf("vector 1 sent %0d messages for %0d entries with THR 3, %0d expected", msix_count[1] - base, i, i / 4));
      check(msix_entries_since[1] == i % 4,
            $sformatf("vector 1 has %0d unreported entries after %0d, %0d expected", msix_entries_since[1], i, i % 4));
    end

    $display("[%0d] irq_threshold: vector 0 is never coalesced", cycle);
    base = msix_count[0];
    for (int i = 1; i <= 4; i++) begin
      tb_cmd a;
      host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a);
      modes_settle(200);
      check(msix_count[0] - base == i, $sformatf("vector 0 sent %0d messages for %0d admin entries", msix_count[0] - base, i));
    end

    $display("[%0d] irq_threshold: coalescing disabled on vectors 2 and 32", cycle);
    for (int k = 0; k < 2; k++) begin
      int v;
      int q;
      v = (k == 0) ? 2 : 32;
      q = (k == 0) ? 2 : 3;
      base = msix_count[v];
      for (int i = 1; i <= 5; i++) begin
        modes_one(q, 0, 0, c);
        modes_settle(200);
        check(msix_count[v] - base == i,
              $sformatf("vector %0d with coalescing disabled sent %0d messages for %0d entries", v, msix_count[v] - base, i));
      end
    end

    $display("[%0d] irq_threshold: a burst of 24 entries on vector 1", cycle);
    base = msix_count[1];
    w0 = cq_wr[1];
    modes_burst(1, 24, 0);
    host_wait_idle();
    modes_settle(400);
    check(cq_wr[1] - w0 == 24, $sformatf("%0d entries written for 24 commands", cq_wr[1] - w0));
    check(msix_count[1] - base >= 1 && msix_count[1] - base <= 6,
          $sformatf("vector 1 sent %0d messages for 24 entries with THR 3, 1 to 6 expected", msix_count[1] - base));
    check(msix_entries_since[1] == 0, $sformatf("vector 1 left %0d entries unreported after the 24th", msix_entries_since[1]));
    $display("[%0d] irq_threshold: %0d messages for the burst", cycle, msix_count[1] - base);
    base = msix_count[2];
    modes_burst(2, 10, 0);
    host_wait_idle();
    modes_settle(300);
    check(msix_count[2] - base >= 1, "vector 2 sent nothing for a burst");
    check(msix_entries_since[2] == 0, "vector 2 with coalescing disabled left entries unreported");
    check(msix_count[9] == 0, "message on an unused vector");
  endtask

  // ---------------------------------------------------------------
  // irq_time: the aggregation time counts from the first uncounted entry
  // ---------------------------------------------------------------
  task automatic test_irq_time();
    /*verilator no_inline_task*/
    bit ok;
    int period;
    int lo;
    int hi;
    int worst;
    int best;
    cfg_thr = 255;
    cfg_time = 12;
    cfg_tick_div = 14;
    bp_awready = 100;
    bp_wready = 100;
    ftl_done_lat_max = 10;
    period = cfg_tick_div + 1;
    lo = (cfg_time - 1) * period - 2;
    hi = cfg_time * period + MODES_TIME_SLACK;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    modes_settle(600);
    worst = 0;
    best = 1 << 30;

    $display("[%0d] irq_time: single entries, message expected %0d to %0d cycles after the entry", cycle, lo, hi);
    for (int r = 0; r < 8; r++) begin
      tb_cmd c;
      int n0;
      int lat;
      longint unsigned t0;
      wait_cycles($urandom_range(60));
      n0 = modes_msix_cycle[1].size();
      modes_one(1, 0, 0, c);
      t0 = cycle;
      while (modes_msix_cycle[1].size() == n0 && cycle < t0 + 4 * hi) begin
        host_service();
        wait_cycles(1);
      end
      check(modes_msix_cycle[1].size() > n0, $sformatf("round %0d: no message within %0d cycles of the entry", r, 4 * hi));
      if (modes_msix_cycle[1].size() > n0) begin
        lat = int'(modes_msix_cycle[1][n0] - c.cq_aw_cycle);
        if (lat > worst) worst = lat;
        if (lat < best) best = lat;
        check(lat >= lo && lat <= hi, $sformatf("round %0d: message %0d cycles after the entry, %0d to %0d expected", r, lat, lo, hi));
      end
      modes_settle(2 * hi);
      check(modes_msix_cycle[1].size() == n0 + 1, $sformatf("round %0d: %0d messages for one entry", r, modes_msix_cycle[1].size() - n0));
      check(msix_entries_since[1] == 0, $sformatf("round %0d: entry left unreported", r));
    end

    $display("[%0d] irq_time: later entries do not restart the time", cycle);
    for (int r = 0; r < 4; r++) begin
      tb_cmd a;
      tb_cmd b[$];
      int n0;
      int lat;
      longint unsigned t0;
      wait_cycles($urandom_range(60));
      n0 = modes_msix_cycle[1].size();
      a = host_gen_io(1, 0, 0, 0);
      host_submit(a);
      ring_sq(1);
      t0 = cycle;
      while (a.state < 2 && cycle < t0 + 2000) wait_cycles(1);
      check(a.state >= 2, "first entry of the round not written");
      for (int i = 0; i < 2; i++) begin
        tb_cmd c;
        c = host_gen_io(1, 0, 0, 0);
        host_submit(c);
        b.push_back(c);
      end
      ring_sq(1);
      t0 = cycle;
      while (modes_msix_cycle[1].size() == n0 && cycle < t0 + 4 * hi) begin
        host_service();
        wait_cycles(1);
      end
      check(modes_msix_cycle[1].size() > n0, $sformatf("round %0d: no message", r));
      if (modes_msix_cycle[1].size() > n0) begin
        lat = int'(modes_msix_cycle[1][n0] - a.cq_aw_cycle);
        if (lat > worst) worst = lat;
        check(lat >= lo && lat <= hi,
              $sformatf("round %0d: message %0d cycles after the first of three entries, %0d to %0d expected", r, lat, lo, hi));
        foreach (b[i])
          check(b[i].state >= 2 && b[i].cq_aw_cycle < modes_msix_cycle[1][n0],
                $sformatf("round %0d: entry %0d not written before the message, the round shows nothing", r, i + 1));
      end
      host_wait_idle();
      modes_settle(2 * hi);
      check(modes_msix_cycle[1].size() == n0 + 1, $sformatf("round %0d: %0d messages for three early entries", r, modes_msix_cycle[1].size() - n0));
      check(msix_entries_since[1] == 0, $sformatf("round %0d: entries left unreported", r));
    end
    $display("[%0d] irq_time: message latency %0d to %0d cycles, window %0d to %0d", cycle, best, worst, lo, hi);
  endtask

  // ---------------------------------------------------------------
  // irq_mask_unmask: vector mask, function mask and MSI-X enable
  // ---------------------------------------------------------------
  task automatic test_irq_mask_unmask();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    bit [32:0] pba;
    longint unsigned t_mask;
    longint unsigned t_open;
    longint unsigned w0;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    modes_settle(200);

    $display("[%0d] irq_mask_unmask: vector 1 masked for a whole burst", cycle);
    modes_mask(1, 1);
    t_mask = cycle;
    bar0_read(REG_MSIX + 16 * 1 + 12, r);
    check(r[0] == 1, $sformatf("vector 1 control reads 0x%0h after masking", r));
    modes_burst(1, 20, 0);
    host_wait_idle();
    modes_settle(300);
    check(modes_msgs_after(1, t_mask) == 0, $sformatf("%0d messages on masked vector 1", modes_msgs_after(1, t_mask)));
    modes_read_pba(pba);
    check(pba[1] == 1, $sformatf("PBA 0x%0h, vector 1 pending expected", pba));
    check(pba[2] == 0 && pba[0] == 0, $sformatf("PBA 0x%0h, only vector 1 may be pending", pba));
    t_open = cycle;
    modes_mask(1, 0);
    modes_settle(400);
    check(modes_msgs_after(1, t_open) == 1, $sformatf("%0d messages after unmasking vector 1, one expected", modes_msgs_after(1, t_open)));
    check(msix_entries_since[1] == 0, "entries of vector 1 left unreported after the unmask");
    modes_read_pba(pba);
    check(pba[1] == 0, $sformatf("PBA 0x%0h, vector 1 still pending after its message", pba));

    $display("[%0d] irq_mask_unmask: unmask with nothing pending", cycle);
    modes_mask(2, 1);
    modes_settle(100);
    t_open = cycle;
    modes_mask(2, 0);
    modes_settle(300);
    check(modes_msgs_after(2, t_open) == 0, "message on unmasking a vector with nothing pending");

    $display("[%0d] irq_mask_unmask: vector 1 masked in the middle of a burst", cycle);
    w0 = cq_wr[1];
    modes_burst(1, 40, 0);
    t_mask = cycle;
    while (cq_wr[1] < w0 + 8 && cycle < t_mask + 20000) begin
      host_service();
      wait_cycles(1);
    end
    modes_mask(1, 1);
    t_mask = cycle;
    w0 = cq_wr[1];
    host_wait_idle();
    modes_settle(300);
    check(cq_wr[1] > w0, "no entry written after the mask, the burst ended too early");
    check(modes_msgs_after(1, t_mask) == 0, $sformatf("%0d messages on vector 1 after it was masked", modes_msgs_after(1, t_mask)));
    modes_read_pba(pba);
    check(pba[1] == (msix_entries_since[1] > 0),
          $sformatf("PBA bit 1 is %0d with %0d entries unreported", pba[1], msix_entries_since[1]));
    t_open = cycle;
    modes_mask(1, 0);
    modes_settle(400);
    check(modes_msgs_after(1, t_open) == 1, $sformatf("%0d messages after unmasking vector 1, one expected", modes_msgs_after(1, t_open)));
    modes_read_pba(pba);
    check(pba[1] == 0, "PBA bit 1 still set after the unmask message");

    // function mask, then MSI-X disable, with vector 2 also masked on its own
    for (int k = 0; k < 2; k++) begin
      string what;
      tb_cmd a;
      longint unsigned t_block;
      what = (k == 0) ? "function mask" : "MSI-X disable";
      $display("[%0d] irq_mask_unmask: %s with vector 2 masked", cycle, what);
      modes_mask(2, 1);
      if (k == 0) begin
        msix_function_mask <= 1'b1;
        msix_func_mask = 1;
      end else begin
        msix_enable <= 1'b0;
        msix_en = 0;
      end
      msix_block_time = cycle;
      t_block = cycle + 2;
      wait_cycles(4);
      modes_burst(1, 10, 0);
      modes_burst(2, 10, 0);
      host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a);
      host_wait_idle();
      modes_settle(300);
      for (int v = 0; v <= 2; v++)
        check(modes_msgs_after(v, t_block) == 0, $sformatf("%s: %0d messages on vector %0d", what, modes_msgs_after(v, t_block), v));
      modes_read_pba(pba);
      check(pba[2:0] == 3'b111, $sformatf("%s: PBA 0x%0h, vectors 0 to 2 pending expected", what, pba));
      t_open = cycle;
      if (k == 0) begin
        msix_function_mask <= 1'b0;
        msix_func_mask = 0;
      end else begin
        msix_enable <= 1'b1;
        msix_en = 1;
      end
      modes_settle(400);
      for (int v = 0; v <= 1; v++)
        check(modes_msgs_after(v, t_open) == 1,
              $sformatf("%s cleared: %0d messages on vector %0d, one expected", what, modes_msgs_after(v, t_open), v));
      check(modes_msgs_after(2, t_open) == 0, $sformatf("%s cleared: message on vector 2, still masked", what));
      modes_read_pba(pba);
      check(pba[2:0] == 3'b100, $sformatf("%s cleared: PBA 0x%0h, only vector 2 pending expected", what, pba));
      t_open = cycle;
      modes_mask(2, 0);
      modes_settle(400);
      check(modes_msgs_after(2, t_open) == 1, $sformatf("%s: %0d messages on unmasking vector 2", what, modes_msgs_after(2, t_open)));
      modes_read_pba(pba);
      check(pba == 0, $sformatf("%s: PBA 0x%0h at the end", what, pba));
    end
    traffic(40, 4096, 16);
  endtask

  // ---------------------------------------------------------------
  // irq_shared_vector: six CQs on one vector, and CQs without interrupts
  // ---------------------------------------------------------------
  task automatic test_irq_shared_vector();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    bit saved[NUM_Q];
    int base;
    longint unsigned entries;
    cfg_thr = 3;
    cfg_time = 2;
    cfg_tick_div = 49;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 6; q++) begin
      host_create_cq(q, $urandom_range(32, 4), 3, 1, st);
      check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", q, st));
      host_create_sq(q, $urandom_range(32, 4), q, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end
    host_create_sq(9, 16, 1, st);
    host_create_sq(10, 16, 4, st);
    host_create_cq(7, 16, 4, 0, st);
    host_create_sq(7, 32, 7, st);
    host_create_cq(8, 16, 3, 0, st);
    host_create_sq(8, 32, 8, st);
    check(cq_live[7] && cq_live[8] && sq_live[9] && sq_live[10], "queue creation for the shared-vector test failed");

    $display("[%0d] irq_shared_vector: traffic on every SQ", cycle);
    traffic(300, 8192, 96);
    modes_settle(1000);
    check(msix_count[4] == 0, $sformatf("%0d messages on vector 4, whose only CQ has interrupts disabled", msix_count[4]));
    check(msix_entries_since[3] == 0, $sformatf("vector 3 left %0d entries unreported after the aggregation time", msix_entries_since[3]));

    $display("[%0d] irq_shared_vector: traffic only on CQ8, interrupts disabled on vector 3", cycle);
    for (int q = 0; q < NUM_Q; q++) saved[q] = sq_live[q];
    for (int q = 1; q < NUM_Q; q++) if (q != 8) sq_live[q] = 0;
    base = msix_count[3];
    traffic(40, 4096, 16);
    modes_settle(1000);
    check(msix_count[3] == base, $sformatf("%0d messages on vector 3 for entries of CQ8 only", msix_count[3] - base));
    for (int q = 1; q < NUM_Q; q++) sq_live[q] = (q == 7);
    traffic(40, 4096, 16);
    modes_settle(1000);
    check(msix_count[4] == 0, "message on vector 4 for entries of CQ7");
    for (int q = 0; q < NUM_Q; q++) sq_live[q] = saved[q];

    $display("[%0d] irq_shared_vector: traffic on every SQ again", cycle);
    traffic(200, 8192, 128);
    modes_settle(1000);
    entries = 0;
    for (int q = 1; q <= 6; q++) entries += cq_wr[q];
    check(msix_entries_since[3] == 0, "vector 3 left entries unreported at the end");
    check(msix_count[3] >= 1 && msix_count[3] <= entries,
          $sformatf("%0d messages on vector 3 for %0d entries", msix_count[3], entries));
    check(msix_count[4] == 0, "message on vector 4");
    $display("[%0d] irq_shared_vector: %0d messages on vector 3 for %0d entries", cycle, msix_count[3], entries);
  endtask

  // ---------------------------------------------------------------
  // shutdown_writes: CC.SHN with Writes outstanding at the FTL
  // ---------------------------------------------------------------
  task automatic test_shutdown_writes();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    int busy_writes;
    int ar_io;
    int reads_01;
    int reads_early_10;
    longint unsigned t_shn;
    longint unsigned t0;
    tb_cmd late[$];
    tb_cmd a;
    ftl_done_lat_max = 2000;
    bp_h2m = 30;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 16, 64, 1);
    foreach (modes_fetched[q, s]) modes_fetched[q][s] = 0;
    for (int i = 0; i < 40; i++) begin
      tb_cmd c;
      c = host_gen_io(1, 1, 16384, 1);
      host_submit(c);
    end
    ring_sq(1);
    t0 = cycle;
    do begin
      host_service();
      wait_cycles(4);
      busy_writes = 0;
      foreach (key_out[k]) if (cmds[key_out[k]].ftl_seen && !cmds[key_out[k]].ftl_done) busy_writes++;
    end while (busy_writes < 8 && cycle < t0 + 10000);
    check(busy_writes >= 8, $sformatf("only %0d Writes at the FTL before the shutdown", busy_writes));

    $display("[%0d] shutdown_writes: CC.SHN with %0d Writes at the FTL", cycle, busy_writes);
    stall_limit = 1000000;
    modes_shdone_cycle = 0;
    bar0_write(REG_CC, 32'h0046_4001);
    t_shn = cycle;
    ar_io = modes_ar0_starts;
    bar0_read(REG_CSTS, r);
    check(r[3:2] == 2'b01 && r[0], $sformatf("CSTS 0x%0h right after CC.SHN, SHST 01 and RDY expected", r));

    // new I/O entries rung after the shutdown must never be fetched
    for (int i = 0; i < 5; i++) begin
      tb_cmd c;
      c = host_gen_io(1, 0, 0, 0);
      host_submit(c);
      late.push_back(c);
    end
    ring_sq(1);

    // admin goes on while Writes are still at the FTL
    host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a);
    busy_writes = 0;
    foreach (key_out[k]) if (cmds[key_out[k]].ftl_seen && !cmds[key_out[k]].ftl_done) busy_writes++;
    bar0_read(REG_CSTS, r);
    check(a.state >= 3, "admin command not completed during the shutdown");
    if (busy_writes > 0) check(r[3:2] == 2'b01, $sformatf("CSTS 0x%0h with %0d Writes outstanding, SHST 01 expected", r, busy_writes));
    else fail("every Write finished before the admin command, the shutdown window shows nothing");

    // SHST reaches 10 only after firmware wrote SHUTDOWN_DONE
    reads_01 = 0;
    reads_early_10 = 0;
    t0 = cycle;
    do begin
      host_service();
      wait_cycles(10);
      bar0_read(REG_CSTS, r);
      if (r[3:2] == 2'b01) reads_01++;
      if (r[3:2] == 2'b10 && (modes_shdone_cycle == 0 || modes_shdone_cycle >= cycle)) reads_early_10++;
      check(r[3:2] != 2'b00 && r[3:2] != 2'b11, $sformatf("CSTS 0x%0h during the shutdown", r));
    end while (r[3:2] != 2'b10 && cycle < t0 + 200000);
    check(r[3:2] == 2'b10, $sformatf("CSTS.SHST %0d, shutdown complete expected", r[3:2]));
    check(reads_early_10 == 0, "CSTS.SHST read 10 before firmware wrote SHUTDOWN_DONE");
    check(modes_shdone_cycle != 0, "shutdown complete without SHUTDOWN_DONE");
    check(modes_shdone_unfinished == 0,
          $sformatf("firmware saw no busy tag with %0d fetched I/O commands not completed", modes_shdone_unfinished));
    $display("[%0d] shutdown_writes: SHST 10 after %0d reads of 01, SHUTDOWN_DONE at %0d", cycle, reads_01, modes_shdone_cycle);
    modes_settle(500);
    check(modes_ar0_io_last <= t_shn + MODES_SHN_SLACK,
          $sformatf("I/O SQ fetch started at cycle %0d, the shutdown was written at %0d", modes_ar0_io_last, t_shn));
    foreach (late[i]) check(late[i].state == 1 && !modes_fetched[1][late[i].sq_abs % sq_size[1]],
                            $sformatf("I/O command rung after the shutdown was fetched (slot %0d)", late[i].sq_abs % sq_size[1]));
    foreach (cmds[s]) if (cmds[s].sqid == 1 && cmds[s].state == 1 && cmds[s].ftl_seen)
      fail($sformatf("Write SQ1 CID %0d at the FTL never completed", cmds[s].cid));
    $display("[%0d] shutdown_writes: %0d fetch reads on ID 0 since the shutdown", cycle, modes_ar0_starts - ar_io);

    host_disable(ok);
    host_drop_all();
    stall_limit = 30000;
    ftl_done_lat_max = 60;
    bp_h2m = 70;
    host_enable(8, 8, ok);
    if (!ok) return;
    create_pair(1, 16, 64, 1);
    traffic(40, 16384, 32);
  endtask

  // ---------------------------------------------------------------
  // ctrl_reset_full: CC.EN cleared with 128 tags busy and packets open
  // ---------------------------------------------------------------
  task automatic modes_check_kept(input int asq, input int acq, input int masked_a, input int masked_b);
    /*verilator no_inline_task*/
    bit [31:0] r;
    int bad;
    bar0_read(REG_CC, r);
    check(r == 32'h0046_0000, $sformatf("CC 0x%0h after the controller reset", r));
    bar0_read(REG_AQA, r);
    check(r == {4'd0, 12'(acq - 1), 4'd0, 12'(asq - 1)}, $sformatf("AQA 0x%0h not kept", r));
    bar0_read(REG_ASQ, r);
    check(r == (sq_ring_addr(0) & 32'hFFFF_F000), $sformatf("ASQ low 0x%0h not kept", r));
    bar0_read(REG_ASQ + 4, r);
    check(r == sq_ring_addr(0) >> 32, $sformatf("ASQ high 0x%0h not kept", r));
    bar0_read(REG_ACQ, r);
    check(r == (cq_ring_addr(0) & 32'hFFFF_F000), $sformatf("ACQ low 0x%0h not kept", r));
    bar0_read(REG_ACQ + 4, r);
    check(r == cq_ring_addr(0) >> 32, $sformatf("ACQ high 0x%0h not kept", r));
    bad = 0;
    for (int v = 0; v < 33; v++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      bit [31:0] d;
      bit [31:0] ctl;
      bar0_read(REG_MSIX + 16 * v, lo);
      bar0_read(REG_MSIX + 16 * v + 4, hi);
      bar0_read(REG_MSIX + 16 * v + 8, d);
      bar0_read(REG_MSIX + 16 * v + 12, ctl);
      if (lo[31:2] != msix_addr[v][31:2] || hi != msix_addr[v][63:32] || d != msix_data[v] ||
          ctl[0] != (v == masked_a || v == masked_b)) begin
        bad++;
        if (bad <= 4) $display("  vector %0d reads 0x%0h 0x%0h 0x%0h 0x%0h", v, lo, hi, d, ctl);
      end
    end
    check(bad == 0, $sformatf("%0d MSI-X table entries changed by the controller reset", bad));
  endtask

  task automatic test_ctrl_reset_full();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    int busy;
    int aborts;
    int cov_m2h;
    int cov_h2m;
    longint unsigned t0;
    start_models(16, 16, ok);
    if (!ok) return;
    modes_mask(7, 1);
    modes_mask(20, 1);
    for (int round = 0; round < 2; round++) begin
      for (int q = 1; q <= 3; q++) create_pair(q, 64, 64, q);
      ftl_done_lat_max = 20000;
      bp_m2h = 10;
      bp_h2m = 10;
      // three long Writes keep H2M busy, and Reads without PRP lists fill the tags behind them
      for (int i = 0; i < 170; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        if (i < 3) begin
          c = new_cmd(q, 1);
          build_io(c, 16384, 0, 0);
          ref_media_predict(c);
        end else begin
          c = new_cmd(q, 2);
          build_io(c, 8192, 0, 0);
          ref_media_predict(c);
        end
        host_submit(c);
        if (i % 8 == 0) ring_all_sq();
      end
      ring_all_sq();
      $display("[%0d] ctrl_reset_full: round %0d, %0d commands submitted, waiting for 128 busy tags", cycle, round, n_outstanding);
      t0 = cycle;
      busy = 0;
      while (busy < 128 && cycle < t0 + 30000) begin
        modes_settle(200);
        u_fw.busy_query = 1;
        while (u_fw.busy_query && !rst) @(posedge clk);
        busy = u_fw.busy_value;
      end
      check(busy == 128, $sformatf("BUSY_TAGS %0d with %0d commands outstanding and a slow FTL, 128 expected", busy, n_outstanding));
      t0 = cycle;
      // wait for both packets to have a good part left, so the abort meets them
      while (!(u_ftl.m2h_active && u_ftl.h2m_active && u_ftl.m2h_send_beats - u_ftl.m2h_beat > 24 && u_ftl.h2m_beat < 104) &&
             cycle < t0 + 30000) begin
        host_service();
        wait_cycles(1);
      end
      check(u_ftl.m2h_active && u_ftl.h2m_active, "no moment with packets open on both streams");
      cov_m2h = cover_count.exists("abort_during_m2h_packet") ? cover_count["abort_during_m2h_packet"] : 0;
      cov_h2m = cover_count.exists("abort_during_h2m_packet") ? cover_count["abort_during_h2m_packet"] : 0;
      aborts = modes_abort_rises;
      if (round == 1) begin
        // a shutdown in progress is ended by the controller reset
        bar0_write(REG_CC, 32'h0046_4001);
        bar0_read(REG_CSTS, r);
        check(r[3:2] == 2'b01, $sformatf("CSTS 0x%0h after CC.SHN, SHST 01 expected", r));
      end
      $display("[%0d] ctrl_reset_full: clearing CC.EN with %0d commands outstanding and both streams mid-packet", cycle, n_outstanding);
      host_disable(ok);
      check(u_mem.rd_q0.size() == 0 && u_mem.rd_q1.size() == 0 && u_mem.rd_q2.size() == 0,
            "host reads still open when CSTS.RDY read 0");
      check(u_mem.aw_q.size() == 0 && u_mem.w_q.size() == 0 && u_mem.b_due.size() == 0,
            "host writes still open when CSTS.RDY read 0");
      check(modes_abort_rises == aborts + 1, $sformatf("%0d abort requests for one controller reset", modes_abort_rises - aborts));
      wait_cycles(20);
      check(!media_abort_req && !media_abort_ack, "abort handshake not finished after CSTS.RDY read 0");
      check(cover_count.exists("abort_during_m2h_packet") && cover_count["abort_during_m2h_packet"] > cov_m2h,
            "the abort found no M2H packet open");
      check(cover_count.exists("abort_during_h2m_packet") && cover_count["abort_during_h2m_packet"] > cov_h2m,
            "the abort found no H2M packet open");
      bar0_read(REG_CSTS, r);
      check(r == 0, $sformatf("CSTS 0x%0h after the controller reset", r));
      modes_check_kept(16, 16, 7, 20);
      host_drop_all();
      wait_cycles(200);
      ftl_done_lat_max = 60;
      bp_m2h = 80;
      bp_h2m = 70;
      host_enable(16, 16, ok);
      if (!ok) return;
    end
    // clear CC.EN while media commands stream, so that the stop meets one being offered
    for (int round = 0; round < 8; round++) begin
      int gap;
      for (int q = 1; q <= 3; q++) create_pair(q, 64, 64, q);
      bp_media_cmd = 50;
      for (int i = 0; i < 90; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        c = host_gen_io(q, pick_opcode(50, 30), 4096, 0);
        host_submit(c);
      end
      ring_all_sq();
      gap = $urandom_range(300, 60);
      $display("[%0d] ctrl_reset_full: clearing CC.EN %0d cycles into a stream of media commands", cycle, gap);
      modes_settle(gap);
      host_disable(ok);
      host_drop_all();
      host_enable(16, 16, ok);
      if (!ok) return;
    end
    bp_media_cmd = 60;
    $display("[%0d] ctrl_reset_full: queues recreated at their old addresses", cycle);
    for (int q = 1; q <= 3; q++) create_pair(q, 64, 64, q);
    traffic(200, 16384, 128);
  endtask

  // ---------------------------------------------------------------
  // rst_mid_traffic: the reset input under traffic, and the first cycle after it
  // ---------------------------------------------------------------
  task automatic modes_first_cycle_read(input int addr, output bit [31:0] data, output bit answered);
    /*verilator no_inline_task*/
    longint unsigned t0;
    s_bar0_araddr <= addr[13:0];
    s_bar0_arvalid <= 1'b1;
    t0 = cycle;
    @(posedge clk);
    while (!(s_bar0_arvalid && s_bar0_arready) && cycle < t0 + 100) @(posedge clk);
    s_bar0_arvalid <= 1'b0;
    s_bar0_rready <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_rvalid && s_bar0_rready) && cycle < t0 + 200) @(posedge clk);
    answered = s_bar0_rvalid && s_bar0_rready;
    data = s_bar0_rdata;
    s_bar0_rready <= 1'b0;
  endtask

  task automatic modes_reset(input bit offer, input int cycles_in);
    /*verilator no_inline_task*/
    bit [31:0] d_bar0;
    bit [31:0] d_fw;
    bit answered;
    $display("[%0d] rst_mid_traffic: asserting rst with %0d commands outstanding%s", cycle, n_outstanding,
             offer ? ", transfers offered on every port for the first cycle after it" : "");
    rst <= 1'b1;
    rst_epoch++;
    u_fw.running = 0;
    bar0_idle();
    repeat (4) @(posedge clk);
    while (u_fw.init_done) @(posedge clk);
    for (int v = 0; v < 33; v++) begin
      msix_masked[v] = 1;
      msix_mask_time[v] = cycle;
    end
    host_drop_all();
    host_clear();
    host_wr_forbidden = 1;
    init_pools();
    if (offer) begin
      u_ftl.inject_m2h_tag = 5;
      u_ftl.inject_done_tag = 9;
      u_ftl.inject_m2h = 1;
      u_ftl.inject_done = 1;
      u_ftl.inject_credit = 1;
    end
    repeat (cycles_in) @(posedge clk);
    u_fw.fw_epoch = rst_epoch;
    rst <= 1'b0;
    fork
      begin
        modes_first_cycle_read(REG_CAP, d_bar0, answered);
        check(answered, "BAR0 read in the first cycle after reset not answered");
        check(d_bar0 == 32'h1401_03FF, $sformatf("CAP low 0x%0h read in the first cycle after reset", d_bar0));
      end
      begin
        u_fw.reg_read(FW_NS_CFG, d_fw);
        check(d_fw == 9, $sformatf("NS_CFG 0x%0h read in the first cycle after reset, 9 expected", d_fw));
      end
    join
  endtask

  task automatic modes_fw_read(input int addr, output bit [31:0] data);
    /*verilator no_inline_task*/
    u_fw.reg_read(addr, data);
  endtask

  task automatic test_rst_mid_traffic();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    longint unsigned t0;
    int masked;
    cfg_lbads = 10;
    cfg_nn = 2;
    cfg_ab = 3;
    cfg_thr = 5;
    cfg_time = 7;
    cfg_tick_div = 999;
    cfg_coal_dis0 = 32'h10;
    cfg_coal_dis1 = 1;
    expect_proto = 1;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 32, 64, 2);
    bp_m2h = 30;
    bp_h2m = 30;
    ftl_done_lat_max = 500;
    t0 = cycle;
    while (cycle < t0 + 1500 || !(u_ftl.m2h_active || u_ftl.h2m_active)) begin
      int q;
      if (cycle > t0 + 20000) break;
      host_service();
      q = host_pick_sq();
      if (q >= 0 && n_outstanding < 100) begin
        tb_cmd c;
        c = host_gen_io(q, pick_opcode(45, 45), 16384);
        host_submit(c);
      end
      wait_cycles($urandom_range(3, 1));
    end
    check(n_outstanding > 0 && (u_ftl.m2h_active || u_ftl.h2m_active), "no traffic in flight when the reset came");
    modes_reset_busy = 0;
    modes_reset(1, 3);
    check(modes_reset_busy == 0, $sformatf("a valid or ready output was high in %0d reset cycles", modes_reset_busy));
    check(modes_first_cycle == 4'b1111,
          $sformatf("first cycle after reset offered BAR0 AR, firmware AR, M2H and done as %b, all expected", modes_first_cycle));

    // the offered stream beat and done must not hang their ports
    t0 = cycle;
    while ((u_ftl.inject_m2h || u_ftl.inject_done) && cycle < t0 + MODES_ACCEPT_LIMIT) @(posedge clk);
    check(!u_ftl.inject_m2h, $sformatf("M2H beat of unknown tag 5 offered from reset not taken within %0d cycles", MODES_ACCEPT_LIMIT));
    check(!u_ftl.inject_done, $sformatf("done of unknown tag 9 offered from reset not taken within %0d cycles", MODES_ACCEPT_LIMIT));
    $display("[%0d] rst_mid_traffic: M2H beat %s, done of unknown tag 9 %s", cycle,
             u_ftl.inject_m2h ? "not taken" : $sformatf("taken at %0d", u_ftl.inject_m2h_taken),
             u_ftl.inject_done ? "not taken" : $sformatf("taken at %0d", u_ftl.inject_done_taken));

    // the controller is not ready after reset, so both are discarded without FTL_PROTOCOL
    begin
      int n;
      n = 0;
      wait_cycles(50);
      modes_fw_read(FW_EVT_HEAD, r);
      while (r[31] && n < 8) begin
        $display("[%0d] rst_mid_traffic: event 0x%0h logged after reset", cycle, r);
        check(r[27:24] != 7, $sformatf("event 0x%0h after reset, no FTL_PROTOCOL while the controller is not ready", r));
        u_fw.reg_write(FW_EVT_POP, 32'h1);
        modes_fw_read(FW_EVT_HEAD, r);
        n++;
      end
    end

    $display("[%0d] rst_mid_traffic: register values after reset", cycle);
    check_reset_values();
    bar0_read(REG_ASQ + 4, r);
    check(r == 0, $sformatf("ASQ high 0x%0h after reset", r));
    bar0_read(REG_ACQ, r);
    check(r == 0, $sformatf("ACQ low 0x%0h after reset", r));
    bar0_read(REG_VS + 4, r);
    check(r == 0, $sformatf("INTMS 0x%0h after reset", r));
    bar0_read(REG_PBA + 4, r);
    check(r == 0, $sformatf("PBA high 0x%0h after reset", r));
    masked = 0;
    for (int v = 0; v < 33; v++) begin
      bar0_read(REG_MSIX + 16 * v + 12, r);
      if (r[0]) masked++;
    end
    check(masked == 33, $sformatf("%0d of 33 MSI-X vectors masked after reset", masked));
    modes_fw_read(FW_STATUS, r);
    check(r == 0, $sformatf("FW_STATUS 0x%0h after reset", r));
    modes_fw_read(FW_NS_CFG, r);
    check(r == 9, $sformatf("NS_CFG 0x%0h after reset", r));
    modes_fw_read(FW_NN, r);
    check(r == 1, $sformatf("NN 0x%0h after reset", r));
    modes_fw_read(FW_ARB_CFG, r);
    check(r == 0, $sformatf("ARB_CFG 0x%0h after reset", r));
    modes_fw_read(FW_COAL_CFG, r);
    check(r == 0, $sformatf("COAL_CFG 0x%0h after reset", r));
    modes_fw_read(FW_TICK_DIV, r);
    check(r == 33299, $sformatf("TICK_DIV %0d after reset", r));
    modes_fw_read(FW_COAL_DIS0, r);
    check(r == 0, $sformatf("COAL_DIS0 0x%0h after reset", r));
    modes_fw_read(FW_COAL_DIS1, r);
    check(r == 0, $sformatf("COAL_DIS1 0x%0h after reset", r));
    modes_fw_read(FW_MBX_HEAD, r);
    check(!r[31], $sformatf("MBX_HEAD 0x%0h after reset", r));
    modes_fw_read(FW_QOP_RES, r);
    check(!r[31], $sformatf("QOP_RESULT 0x%0h after reset", r));
    modes_fw_read(FW_POST_RES, r);
    check(!r[0], $sformatf("POST_RESULT 0x%0h after reset", r));

    // a second reset, from idle, withdraws anything left from the stale transfers
    u_ftl.inject_m2h = 0;
    u_ftl.inject_done = 0;
    modes_reset_busy = 0;
    modes_reset(0, 1);
    check(modes_reset_busy == 0, $sformatf("a valid or ready output was high in %0d reset cycles", modes_reset_busy));
    bar0_read(REG_CSTS, r);
    check(r == 0, $sformatf("CSTS 0x%0h after the second reset", r));

    $display("[%0d] rst_mid_traffic: traffic after reset", cycle);
    bp_m2h = 80;
    bp_h2m = 70;
    ftl_done_lat_max = 60;
    u_fw.running = 1;
    while (!u_fw.init_done) @(posedge clk);
    host_msix_setup();
    host_enable(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 32, 64, 2);
    traffic(120, 8192, 64);
  endtask

  // ---------------------------------------------------------------
  // fatal_errors: SQ fetch, CQ entry and MSI-X write errors
  // ---------------------------------------------------------------
  task automatic test_fatal_errors();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    expect_fatal = 1;
    start_models(8, 8, ok);
    if (!ok) return;
    for (int kind = 0; kind < 3; kind++) begin
      string what;
      tb_cmd c;
      int ar_base;
      longint unsigned t0;
      what = (kind == 0) ? "SQ fetch read error" : (kind == 1) ? "CQ entry write error" : "MSI-X write error";
      create_pair(1, 32, 32, 1);
      create_pair(2, 32, 32, 2);
      traffic(20, 4096, 8);
      modes_settle(200);
      evt_fatal_q.delete();
      $display("[%0d] fatal_errors: %s", cycle, what);
      if (kind == 0) rd_err_page[sq_base[1] >> 12] = 1;
      else if (kind == 1) wr_err_page[cq_base[1] >> 12] = 1;
      else wr_err_page[MSIX_BASE >> 12] = 1;
      c = host_gen_io(1, 0, 0, 0);
      host_submit(c);
      ring_sq(1);
      t0 = cycle;
      do begin
        host_poll();
        wait_cycles(10);
        bar0_read(REG_CSTS, r);
      end while (!r[1] && cycle < t0 + 5000);
      check(r[1], $sformatf("%s: CSTS 0x%0h, CFS expected", what, r));
      wait_cycles(100);
      check(evt_fatal_q.size() >= 1 && evt_fatal_q[0] == kind,
            $sformatf("%s: FATAL event with value %0d expected, %0d events, first 0x%0h", what, kind, evt_fatal_q.size(),
                      evt_fatal_q.size() > 0 ? evt_fatal_q[0] : -1));
      foreach (evt_fatal_q[i]) check(evt_fatal_q[i] == kind, $sformatf("%s: FATAL event value %0d", what, evt_fatal_q[i]));

      // fetch stays stopped for I/O and admin doorbells
      ar_base = modes_ar0_starts;
      for (int i = 0; i < 4; i++) begin
        tb_cmd n;
        n = host_gen_io(2, 0, 0, 0);
        host_submit(n);
      end
      ring_sq(2);
      begin
        tb_cmd a;
        host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a, 0);
        ring_sq(0);
      end
      for (int i = 0; i < 100; i++) begin
        host_poll();
        wait_cycles(10);
      end
      check(modes_ar0_starts == ar_base, $sformatf("%s: %0d fetch reads after CSTS.CFS was seen", what, modes_ar0_starts - ar_base));
      rd_err_page.delete();
      wr_err_page.delete();
      host_disable(ok);
      host_drop_all();
      bar0_read(REG_CSTS, r);
      check(r == 0, $sformatf("%s: CSTS 0x%0h after CC.EN 1 to 0, CFS clear expected", what, r));
      host_enable(8, 8, ok);
      if (!ok) return;
    end
    create_pair(1, 32, 32, 1);
    traffic(40, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // fatal_fetch_two_reads: a fetch read error with a second SQ's read behind it
  // ---------------------------------------------------------------
  localparam int FATAL_READ_FLOOR = 400;

  // Port observations while the case runs
  bit fatal_watch;
  longint unsigned fatal_ar_addr[$];
  int fatal_ar_len[$];
  int fatal_r_beats;
  int fatal_r_errors;
  int fatal_r_before_b;
  int fatal_media_offers;
  int fatal_media_first;

  always @(posedge clk) begin
    if (!rst && fatal_watch) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'd0) begin
        fatal_ar_addr.push_back(m_axi_araddr);
        fatal_ar_len.push_back(m_axi_arlen);
        if (fatal_ar_addr.size() == 2) fatal_r_before_b = fatal_r_beats;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 2'd0) begin
        fatal_r_beats++;
        if (m_axi_rresp != 2'b00) fatal_r_errors++;
      end
      if (m_media_cmd_valid) begin
        if (fatal_media_offers == 0) fatal_media_first = int'(m_media_cmd_cdw14);
        fatal_media_offers++;
      end
    end
  end

  function automatic tb_cmd fatal_entry(int sqid, bit mailbox);
    tb_cmd c;
    if (!mailbox) return host_gen_io(sqid, 2, 4096, 0);
    c = new_cmd(sqid, 8'h08);
    c.dw[1] = 1;
    c.fw_status = ST_BAD_OPCODE;
    return c;
  endfunction

  task automatic fatal_wait_ar(input int count, input int limit);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (fatal_ar_addr.size() < count && cycle < t0 + limit) @(posedge clk);
  endtask

  // SQ A reads two entries and fails on error_beat (2 or 3), SQ B reads one entry behind it
  task automatic fatal_two_reads_round(input int sq_a, input int sq_b, input bit a0_mailbox, input int error_beat);
    /*verilator no_inline_task*/
    tb_cmd a0;
    tb_cmd a1;
    tb_cmd b0;
    tb_cmd late;
    tb_cmd trapped[$];
    longint unsigned error_addr;
    longint unsigned t0;
    bit [31:0] r;
    bit ok;
    int mbx_base;
    int ftl_base;
    string what;
    what = $sformatf("SQ%0d error on beat %0d, SQ%0d behind", sq_a, error_beat, sq_b);

    // Start from an idle block with short traffic on both pairs
    create_pair(1, 32, 32, 1);
    create_pair(2, 32, 32, 2);
    traffic(16, 4096, 8);
    modes_settle(300);
    check(n_outstanding == 0, $sformatf("%s: %0d commands outstanding before the case", what, n_outstanding));
    check(sq_tail[sq_a] % 32 != 31, $sformatf("%s: SQ%0d entries would wrap the ring", what, sq_a));
    evt_fatal_q.delete();
    mbx_base = u_fw.stat_mbx;
    ftl_base = u_ftl.stat_cmds;

    // Write the three entries and mark the failing beat
    a0 = fatal_entry(sq_a, a0_mailbox);
    a1 = fatal_entry(sq_a, 0);
    b0 = fatal_entry(sq_b, !a0_mailbox);
    host_submit(a0);
    host_submit(a1);
    host_submit(b0);
    trapped = '{a0, a1, b0};
    error_addr = sq_base[sq_a] + (a0.sq_abs % sq_size[sq_a]) * 64 + error_beat * 32;
    rd_err_beat[error_addr] = 1;
    $display("[%0d] fatal_fetch_two_reads: %s, error beat at 0x%0h", cycle, what, error_addr);

    // Ring A, and ring B once A's read is out, so both reads are in flight
    u_mem.lat_rd_floor = FATAL_READ_FLOOR;
    fatal_ar_addr.delete();
    fatal_ar_len.delete();
    fatal_r_beats = 0;
    fatal_r_errors = 0;
    fatal_r_before_b = -1;
    fatal_media_offers = 0;
    fatal_watch = 1;
    ring_sq(sq_a);
    fatal_wait_ar(1, 200);
    check(fatal_ar_addr.size() == 1, $sformatf("%s: %0d fetch reads after the SQ%0d doorbell, 1 expected", what,
                                               fatal_ar_addr.size(), sq_a));
    ring_sq(sq_b);
    fatal_wait_ar(2, 200);
    check(fatal_ar_addr.size() == 2, $sformatf("%s: %0d fetch reads after both doorbells, 2 expected", what, fatal_ar_addr.size()));
    if (fatal_ar_addr.size() == 2) begin
      check(fatal_ar_addr[0] == sq_base[sq_a] + (a0.sq_abs % sq_size[sq_a]) * 64 && fatal_ar_len[0] == 3,
            $sformatf("%s: first fetch read 0x%0h of %0d beats, SQ%0d slot %0d with 4 beats expected", what, fatal_ar_addr[0],
                      fatal_ar_len[0] + 1, sq_a, a0.sq_abs % sq_size[sq_a]));
      check(fatal_ar_addr[1] == sq_base[sq_b] + (b0.sq_abs % sq_size[sq_b]) * 64 && fatal_ar_len[1] == 1,
            $sformatf("%s: second fetch read 0x%0h of %0d beats, SQ%0d slot %0d with 2 beats expected", what, fatal_ar_addr[1],
                      fatal_ar_len[1] + 1, sq_b, b0.sq_abs % sq_size[sq_b]));
      check(fatal_r_before_b == 0, $sformatf("%s: %0d beats of the first read returned before the second read started", what,
                                            fatal_r_before_b));
    end

    // Wait for both reads and for CSTS.CFS
    t0 = cycle;
    do begin
      host_poll();
      wait_cycles(10);
      bar0_read(REG_CSTS, r);
    end while ((!r[1] || fatal_r_beats < 6) && cycle < t0 + 3000);
    check(r[1], $sformatf("%s: CSTS 0x%0h, CFS expected after the fetch read error", what, r));
    check(fatal_r_beats == 6 && fatal_r_errors == 1, $sformatf("%s: %0d fetch beats with %0d errors, 6 with 1 expected", what,
                                                              fatal_r_beats, fatal_r_errors));
    $display("[%0d] fatal_fetch_two_reads: CFS set, both reads returned", cycle);

    // A doorbell after the error must start no fetch
    late = fatal_entry(sq_b, 0);
    host_submit(late);
    ring_sq(sq_b);

    // Watch for anything dispatched from the reads
    t0 = cycle;
    while (cycle < t0 + 3000) begin
      host_poll();
      wait_cycles(10);
    end
    check(evt_fatal_q.size() == 1 && evt_fatal_q[0] == 0,
          $sformatf("%s: %0d FATAL events, one with value 0 expected (first 0x%0h)", what, evt_fatal_q.size(),
                    evt_fatal_q.size() > 0 ? evt_fatal_q[0] : -1));
    check(fatal_ar_addr.size() == 2, $sformatf("%s: %0d fetch reads after CSTS.CFS", what, fatal_ar_addr.size() - 2));
    check(fatal_media_offers == 0, $sformatf("%s: media command offered for %0d cycles, first CDW14 0x%0h", what,
                                            fatal_media_offers, fatal_media_first));
    check(u_ftl.stat_cmds == ftl_base, $sformatf("%s: %0d media commands reached the FTL", what, u_ftl.stat_cmds - ftl_base));
    check(u_fw.stat_mbx == mbx_base, $sformatf("%s: %0d commands taken from the mailbox", what, u_fw.stat_mbx - mbx_base));
    foreach (trapped[i])
      check(!trapped[i].ftl_seen && !trapped[i].fw_seen && trapped[i].state == 1,
            $sformatf("%s: SQ%0d CID %0d at slot %0d dispatched after the fetch error (FTL %0d, mailbox %0d, state %0d)",
                      what, trapped[i].sqid, trapped[i].cid, trapped[i].sq_abs, trapped[i].ftl_seen, trapped[i].fw_seen,
                      trapped[i].state));
    fatal_watch = 0;

    // Recover with CC.EN 1 to 0
    rd_err_beat.delete();
    u_mem.lat_rd_floor = 0;
    host_disable(ok);
    host_drop_all();
    bar0_read(REG_CSTS, r);
    check(r == 0, $sformatf("%s: CSTS 0x%0h after CC.EN 1 to 0, 0 expected", what, r));
    host_enable(8, 8, ok);
  endtask

  task automatic test_fatal_fetch_two_reads();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    expect_fatal = 1;
    start_models(8, 8, ok);
    if (!ok) return;

    // Fetch up to four entries a read, whatever the arbitration burst
    cfg_ab = 7;
    u_fw.reconfig_req = 1;
    while (u_fw.reconfig_req) @(posedge clk);

    fatal_two_reads_round(1, 2, 0, 2);
    fatal_two_reads_round(2, 1, 1, 3);

    // Both pairs serve Reads again
    create_pair(1, 32, 32, 1);
    create_pair(2, 32, 32, 2);
    for (int q = 1; q <= 2; q++) begin
      modes_one(q, 2, 4096, c);
      check(c.state >= 3 && c.seen_dw3[31:17] == ST_OK, $sformatf("SQ%0d Read after recovery: state %0d status 0x%0h", q,
                                                                 c.state, c.seen_dw3[31:17]));
    end
    traffic(30, 8192, 16);
    $display("[%0d] fatal_fetch_two_reads: traffic after recovery done", cycle);
    cfg_ab = 0;
  endtask

  // ---------------------------------------------------------------
  // fetch_latency_idle, completion_latency_idle: every command of the run
  // ---------------------------------------------------------------
  task automatic test_latency_idle(input bit fetch);
    /*verilator no_inline_task*/
    bit ok;
    int worst;
    int over;
    int hist[int];
    bp_arready = 100;
    bp_awready = 100;
    bp_wready = 100;
    bp_rvalid = 100;
    bp_media_cmd = 100;
    bp_h2m = 100;
    bp_m2h = 100;
    lat_rd_max = 20;
    lat_b_max = 20;
    ftl_done_lat_max = 0;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) begin
      bit [14:0] st;
      host_create_cq(q, 64, q, 1, st);
    end
    for (int q = 1; q <= 8; q++) begin
      bit [14:0] st;
      host_create_sq(q, 64, ((q - 1) % 4) + 1, st);
    end
    worst = -1000;
    over = 0;
    for (int i = 0; i < 50; i++) begin
      tb_cmd c;
      int lat;
      int opcode;
      longint unsigned later;
      host_wait_idle();
      modes_settle(100);
      opcode = (i % 5 == 4) ? 0 : (i % 2) ? 1 : 2;
      c = host_gen_io((i % 8) + 1, opcode, (i % 3 == 0) ? 16384 : 4096, 1);
      host_submit(c);
      modes_db_armed = 0;
      modes_fetch_lat = -1;
      ring_sq(c.sqid);
      host_wait_cmd(c);
      if (fetch) begin
        lat = modes_fetch_lat;
        check(lat >= 0 && lat <= MODES_FETCH_LIMIT,
              $sformatf("command %0d on SQ%0d: first fetch read %0d cycles after the doorbell, limit %0d", i, c.sqid, lat, MODES_FETCH_LIMIT));
      end else begin
        later = (c.done_cycle > c.last_b_cycle) ? c.done_cycle : c.last_b_cycle;
        lat = int'(c.cq_aw_cycle) - int'(later);
        check(c.ftl_done && lat <= MODES_CPL_LIMIT,
              $sformatf("command %0d opcode %0d: CQ entry %0d cycles after the later of done and the last data B, limit %0d",
                        i, opcode, lat, MODES_CPL_LIMIT));
      end
      if (lat > worst) worst = lat;
      if (lat > (fetch ? MODES_FETCH_LIMIT : MODES_CPL_LIMIT)) over++;
      if (hist.exists(lat)) hist[lat]++;
      else hist[lat] = 1;
    end
    $display("[%0d] %s latency over 50 idle commands: worst %0d cycles, %0d over the limit", cycle,
             fetch ? "fetch" : "completion", worst, over);
    foreach (hist[l]) $display("  %3d cycles: %0d commands", l, hist[l]);
  endtask

  // ---------------------------------------------------------------
  // perf_pcie: throughput behind host memory with PCIe-like latency and backpressure
  // ---------------------------------------------------------------
  bit modes_bus_on;
  longint unsigned modes_bus_cycles;
  longint unsigned modes_w_beats;
  longint unsigned modes_w_stall;
  longint unsigned modes_w_idle;
  longint unsigned modes_aw_data;
  longint unsigned modes_aw_data_beats;
  longint unsigned modes_aw_cq;
  longint unsigned modes_aw_msix;
  longint unsigned modes_aw_stall;
  longint modes_wr_open_sum;
  longint unsigned modes_wr_full;
  longint modes_rd0_open_sum;
  longint unsigned modes_rd0_reads;
  longint unsigned modes_m2h_beats;
  longint unsigned modes_m2h_stall;
  int modes_wr_open;
  int modes_rd0_open;

  // Count bus use from the ports while the throughput run lasts
  task automatic modes_bus_sample();
    /*verilator no_inline_task*/
    modes_wr_open = u_mem.outstanding_wr;
    modes_rd0_open = u_mem.rd_q0.size();
    while (modes_bus_on) begin
      @(posedge clk);
      modes_bus_cycles++;
      if (m_axi_wvalid && m_axi_wready) modes_w_beats++;
      else if (m_axi_wvalid) modes_w_stall++;
      else modes_w_idle++;
      if (m_axi_awvalid && !m_axi_awready) modes_aw_stall++;
      if (m_axi_awvalid && m_axi_awready) begin
        modes_wr_open++;
        if (ring_page_cq.exists(m_axi_awaddr >> 12)) modes_aw_cq++;
        else if ((m_axi_awaddr >> 12) == (MSIX_BASE >> 12)) modes_aw_msix++;
        else begin
          modes_aw_data++;
          modes_aw_data_beats += m_axi_awlen + 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) modes_wr_open--;
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'd0) begin
        modes_rd0_open++;
        modes_rd0_reads++;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 2'd0 && m_axi_rlast) modes_rd0_open--;
      if (s_axis_m2h_tvalid && s_axis_m2h_tready) modes_m2h_beats++;
      else if (s_axis_m2h_tvalid) modes_m2h_stall++;
      modes_wr_open_sum += modes_wr_open;
      if (modes_wr_open >= 16) modes_wr_full++;
      modes_rd0_open_sum += modes_rd0_open;
    end
  endtask

  function automatic real modes_pct(longint unsigned part, longint unsigned whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  task automatic test_perf_pcie();
    /*verilator no_inline_task*/
    bit ok;
    int ncmd;
    int sent;
    int printed;
    int done;
    longint unsigned t0;
    longint unsigned c0;
    real per_cmd;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 20000;
    bp_media_cmd = 100;
    bp_h2m = 100;
    bp_m2h = 100;
    ftl_done_lat_max = 0;
    data_check_every = 16;
    // reads answered in 250 to 350 cycles, writes in 80 to 120, every channel throttled to 80%
    u_mem.lat_rd_floor = 249;
    lat_rd_max = 101;
    lat_b_floor = 79;
    lat_b_max = 41;
    bp_arready = 80;
    bp_awready = 80;
    bp_wready = 80;
    bp_rvalid = 80;
    u_mem.bp_bvalid = 80;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) begin
      bit [14:0] st;
      host_create_cq(q, 256, q, 1, st);
      check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", q, st));
    end
    for (int q = 1; q <= 8; q++) begin
      bit [14:0] st;
      host_create_sq(q, 256, ((q - 1) % 4) + 1, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end

    // 4 KiB Reads, up to 128 outstanding
    host_rel_pct = 100;
    sq_db_pct = 100;
    t0 = cycle;
    c0 = n_completed;
    sent = 0;
    printed = 0;
    modes_bus_on = 1;
    fork
      modes_bus_sample();
    join_none
    while (sent < ncmd && !stalled) begin
      host_service();
      for (int i = 0; i < 8 && sent < ncmd && n_outstanding < 128; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        c = new_cmd(q, 2);
        build_io(c, 4096, 0, 0);
        ref_media_predict(c);
        host_submit(c);
        sent++;
      end
      if (sent >= printed + 2000) begin
        printed = sent;
        $display("[%0d] perf_pcie: %0d submitted, %0d completed", cycle, sent, n_completed - c0);
      end
      wait_cycles(1);
    end
    host_wait_idle();
    modes_bus_on = 0;
    done = n_completed - c0;
    per_cmd = real'(cycle - t0) / real'(done);
    $display("[%0d] perf_pcie: %0d Reads of 4 KiB in %0d cycles, %0.1f cycles per completion (target 200)",
             cycle, done, cycle - t0, per_cmd);
    $display("[%0d] perf_pcie: W beats in %0.1f%% of cycles, W valid and not ready %0.1f%%, W idle %0.1f%%, AW valid and not ready %0.1f%%",
             cycle, modes_pct(modes_w_beats, modes_bus_cycles), modes_pct(modes_w_stall, modes_bus_cycles),
             modes_pct(modes_w_idle, modes_bus_cycles), modes_pct(modes_aw_stall, modes_bus_cycles));
    $display("[%0d] perf_pcie: %0d data AWs of %0.1f beats on average, %0d CQ entry AWs, %0d MSI-X AWs",
             cycle, modes_aw_data, (modes_aw_data == 0) ? 0.0 : real'(modes_aw_data_beats) / real'(modes_aw_data),
             modes_aw_cq, modes_aw_msix);
    $display("[%0d] perf_pcie: %0.2f writes unacknowledged on average, 16 of them in %0.1f%% of cycles",
             cycle, real'(modes_wr_open_sum) / real'(modes_bus_cycles), modes_pct(modes_wr_full, modes_bus_cycles));
    $display("[%0d] perf_pcie: %0d SQ fetch reads, %0.2f entries each, %0.2f outstanding on average",
             cycle, modes_rd0_reads, (modes_rd0_reads == 0) ? 0.0 : real'(done) / real'(modes_rd0_reads),
             real'(modes_rd0_open_sum) / real'(modes_bus_cycles));
    $display("[%0d] perf_pcie: M2H beats in %0.1f%% of cycles, M2H valid and not ready %0.1f%%",
             cycle, modes_pct(modes_m2h_beats, modes_bus_cycles), modes_pct(modes_m2h_stall, modes_bus_cycles));
    check(done == ncmd, $sformatf("%0d of %0d Reads completed", done, ncmd));
    check(per_cmd <= 200.0, $sformatf("throughput %0.1f cycles per completion over the target of 200", per_cmd));
  endtask

  task automatic run_modes_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "irq_threshold":           test_irq_threshold();
      "irq_time":                test_irq_time();
      "irq_mask_unmask":         test_irq_mask_unmask();
      "irq_shared_vector":       test_irq_shared_vector();
      "shutdown_writes":         test_shutdown_writes();
      "ctrl_reset_full":         test_ctrl_reset_full();
      "rst_mid_traffic":         test_rst_mid_traffic();
      "fatal_errors":            test_fatal_errors();
      "fatal_fetch_two_reads":   test_fatal_fetch_two_reads();
      "fetch_latency_idle":      test_latency_idle(1);
      "completion_latency_idle": test_latency_idle(0);
      "perf_pcie":               test_perf_pcie();
      default: found = 1'b0;
    endcase
  endtask
