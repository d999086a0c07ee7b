// Shutdown and disable fetch tests

  localparam int SHN_QUEUES = 6;
  localparam int SHN_RING = 8;
  localparam int SHN_SHST_LIMIT = 2000;
  localparam int SHN_DONE_LIMIT = 100000;
  localparam int SHN_FETCH_LATENCY = 20;

  // Port observations, taken while a trial is armed
  bit shn_armed;
  longint unsigned shn_cc_cycle;
  longint unsigned shn_01_cycle;
  longint unsigned shn_10_cycle;
  longint unsigned shn_evt4_cycle;
  longint unsigned shn_done_cycle;
  int shn_done_open;
  string shn_done_what;
  int shn_busy_after_evt4[$];
  longint unsigned shn_db_cycle[NUM_Q];
  longint unsigned shn_fetch_cycle[int];
  int shn_late_fetch;
  string shn_late_what;
  int shn_admin_after_stop;
  int shn_media_after_10;
  int shn_io_cq_after_10;
  bit shn_ar_wait;
  bit shn_aw_wait;
  bit shn_bar0_aw_seen;
  bit shn_bar0_w_seen;
  bit [13:0] shn_bar0_waddr;
  bit [31:0] shn_bar0_wdata;
  bit [13:0] shn_bar0_raddr;
  bit shn_fw_aw_seen;
  bit shn_fw_w_seen;
  bit [11:0] shn_fw_waddr;
  bit [31:0] shn_fw_wdata;
  bit [11:0] shn_fw_raddr;

  function automatic void shn_clear();
    shn_cc_cycle = 0;
    shn_01_cycle = 0;
    shn_10_cycle = 0;
    shn_evt4_cycle = 0;
    shn_done_cycle = 0;
    shn_done_open = 0;
    shn_done_what = "";
    shn_busy_after_evt4.delete();
    for (int q = 0; q < NUM_Q; q++) shn_db_cycle[q] = 0;
    shn_fetch_cycle.delete();
    shn_late_fetch = 0;
    shn_late_what = "";
    shn_admin_after_stop = 0;
    shn_media_after_10 = 0;
    shn_io_cq_after_10 = 0;
  endfunction

  // No I/O SQ may be read after SHST reads 01 or firmware sees event 4, whichever comes first
  function automatic longint unsigned shn_stop();
    if (shn_01_cycle == 0) return shn_evt4_cycle;
    if (shn_evt4_cycle == 0) return shn_01_cycle;
    return (shn_01_cycle < shn_evt4_cycle) ? shn_01_cycle : shn_evt4_cycle;
  endfunction

  function automatic int shn_slot_key(int sqid, longint unsigned sq_abs);
    return sqid * 1024 + int'(sq_abs % sq_size[sqid]);
  endfunction

  // Count I/O commands whose entry was read but whose completion is not written
  function automatic int shn_fetched_open(output string what);
    int n;
    n = 0;
    what = "";
    foreach (key_out[k]) begin
      tb_cmd c;
      int key;
      c = cmds[key_out[k]];
      key = shn_slot_key(c.sqid, c.sq_abs);
      if (c.sqid != 0 && shn_fetch_cycle.exists(key) && c.state < 2) begin
        what = {what, $sformatf(" SQ%0d CID %0d (fetched at %0d)", c.sqid, c.cid, shn_fetch_cycle[key])};
        n++;
      end
    end
    return n;
  endfunction

  // A doorbell taken shortly before the CC write whose entry was not yet fetched when CC was written
  function automatic bit shn_pending(int sqid, tb_cmd c);
    int key;
    key = shn_slot_key(sqid, c.sq_abs);
    return shn_db_cycle[sqid] != 0 && shn_db_cycle[sqid] < shn_cc_cycle &&
           shn_db_cycle[sqid] + SHN_FETCH_LATENCY >= shn_cc_cycle &&
           (!shn_fetch_cycle.exists(key) || shn_fetch_cycle[key] > shn_cc_cycle);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      shn_ar_wait = 0;
      shn_aw_wait = 0;
      shn_bar0_aw_seen = 0;
      shn_bar0_w_seen = 0;
      shn_fw_aw_seen = 0;
      shn_fw_w_seen = 0;
    end else if (shn_armed) begin
      longint unsigned stop;
      stop = shn_stop();

      // new SQ fetch reads
      if (m_axi_arvalid && !shn_ar_wait && m_axi_arid == 2'd0 &&
          m_axi_araddr >= RING_BASE && m_axi_araddr < RING_BASE + NUM_Q * 64'h10_0000) begin
        longint unsigned off;
        int q;
        off = m_axi_araddr - RING_BASE;
        q = int'(off >> 20);
        if (q == 0) begin
          if (stop != 0 && cycle > stop) shn_admin_after_stop++;
        end else begin
          for (int k = 0; k < (m_axi_arlen + 1) / 2; k++) begin
            int key;
            key = q * 1024 + int'((off & 64'hF_FFFF) >> 6) + k;
            if (!shn_fetch_cycle.exists(key)) shn_fetch_cycle[key] = cycle;
          end
          if (stop != 0 && cycle > stop) begin
            if (shn_late_fetch == 0)
              shn_late_what = $sformatf("fetch of SQ%0d slot %0d at cycle %0d, %0d cycles after SHST read 01 (cycle %0d) and %0d after the CC write (cycle %0d), %s",
                                        q, (off & 64'hF_FFFF) >> 6, cycle, cycle - shn_01_cycle, shn_01_cycle,
                                        cycle - shn_cc_cycle, shn_cc_cycle,
                                        (shn_evt4_cycle == 0) ? "event 4 not yet seen" :
                                        $sformatf("event 4 seen at %0d", shn_evt4_cycle));
            shn_late_fetch++;
          end
        end
      end
      shn_ar_wait = m_axi_arvalid && !m_axi_arready;

      // completions and media commands after SHST read 10
      if (m_axi_awvalid && !shn_aw_wait && shn_10_cycle != 0 && cycle > shn_10_cycle &&
          m_axi_awaddr >= cq_ring_addr(1) && m_axi_awaddr < cq_ring_addr(NUM_Q))
        shn_io_cq_after_10++;
      shn_aw_wait = m_axi_awvalid && !m_axi_awready;
      if (m_media_cmd_valid && m_media_cmd_ready && shn_10_cycle != 0 && cycle > shn_10_cycle) shn_media_after_10++;

      // host writes of CC and tail doorbells
      if (s_bar0_awvalid && s_bar0_awready) begin
        shn_bar0_aw_seen = 1;
        shn_bar0_waddr = s_bar0_awaddr;
      end
      if (s_bar0_wvalid && s_bar0_wready) begin
        shn_bar0_w_seen = 1;
        shn_bar0_wdata = s_bar0_wdata;
      end
      if (shn_bar0_aw_seen && shn_bar0_w_seen) begin
        if (shn_bar0_waddr == REG_CC && shn_bar0_wdata[15:14] != 0 && shn_cc_cycle == 0) shn_cc_cycle = cycle;
        if (shn_bar0_waddr >= REG_DB && shn_bar0_waddr < REG_DB + 8 * NUM_Q && !shn_bar0_waddr[2])
          shn_db_cycle[(shn_bar0_waddr - REG_DB) >> 3] = cycle;
        shn_bar0_aw_seen = 0;
        shn_bar0_w_seen = 0;
      end

      // host reads of CSTS
      if (s_bar0_arvalid && s_bar0_arready) shn_bar0_raddr = s_bar0_araddr;
      if (s_bar0_rvalid && s_bar0_rready && shn_bar0_raddr == REG_CSTS) begin
        if (s_bar0_rdata[3:2] == 2'b01 && shn_01_cycle == 0) shn_01_cycle = cycle;
        if (s_bar0_rdata[3:2] == 2'b10 && shn_10_cycle == 0) shn_10_cycle = cycle;
      end

      // firmware reads of the event log and BUSY_TAGS
      if (s_fw_arvalid && s_fw_arready) shn_fw_raddr = s_fw_araddr;
      if (s_fw_rvalid && s_fw_rready) begin
        if (shn_fw_raddr == FW_EVT_HEAD && s_fw_rdata[31] && s_fw_rdata[27:24] == 4 && shn_evt4_cycle == 0)
          shn_evt4_cycle = cycle;
        if (shn_fw_raddr == FW_BUSY_TAGS && shn_evt4_cycle != 0 && shn_done_cycle == 0)
          shn_busy_after_evt4.push_back(int'(s_fw_rdata));
      end

      // firmware write of SHUTDOWN_DONE
      if (s_fw_awvalid && s_fw_awready) begin
        shn_fw_aw_seen = 1;
        shn_fw_waddr = s_fw_awaddr;
      end
      if (s_fw_wvalid && s_fw_wready) begin
        shn_fw_w_seen = 1;
        shn_fw_wdata = s_fw_wdata;
      end
      if (shn_fw_aw_seen && shn_fw_w_seen) begin
        if (shn_fw_waddr == FW_CTRL && shn_fw_wdata[1] && shn_done_cycle == 0) begin
          shn_done_cycle = cycle;
          shn_done_open = shn_fetched_open(shn_done_what);
        end
        shn_fw_aw_seen = 0;
        shn_fw_w_seen = 0;
      end
    end
  end

  // One shutdown written while the I/O SQs are rung in turn
  task automatic shn_trial(input int trial, input int after, input int delay, input bit [1:0] shn,
                           inout int hits, inout int drained, inout int held, inout int late);
    /*verilator no_inline_task*/
    tb_cmd io[SHN_QUEUES + 1];
    tb_cmd admin;
    bit [31:0] r;
    bit ok;
    bit hit;
    int reads_00;
    longint unsigned stop;
    longint unsigned t0;

    // queue one Read on each SQ
    for (int q = 1; q <= SHN_QUEUES; q++) begin
      io[q] = host_gen_io(q, 2, 4096, 1);
      host_submit(io[q]);
    end
    shn_clear();
    shn_armed = 1;

    // ring SQs in turn, CC.SHN after the chosen doorbell
    for (int q = 1; q <= after; q++) ring_sq(q);
    wait_cycles(delay);
    bar0_write(REG_CC, 32'h0046_0001 | (32'(shn) << 14));

    // read CSTS at once
    reads_00 = 0;
    t0 = cycle;
    bar0_read(REG_CSTS, r);
    while (r[3:2] == 2'b00 && cycle < t0 + SHN_SHST_LIMIT) begin
      reads_00++;
      bar0_read(REG_CSTS, r);
    end
    check(r[3:2] == 2'b01 && r[0] && !r[1], $sformatf("CSTS 0x%0h after CC.SHN, SHST 01 and RDY expected", r));
    for (int q = after + 1; q <= SHN_QUEUES; q++) ring_sq(q);

    // classify the doorbells still unfetched when CC was written
    hit = 0;
    for (int q = 1; q <= after; q++) if (shn_pending(q, io[q])) hit = 1;
    if (hit) begin
      hits++;
      cover_hit("shutdown_with_fetch_pending");
    end

    // admin goes on
    host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, admin);
    check(admin.state >= 3, "admin command not completed after SHST read 01");
    check(shn_admin_after_stop > 0, "no admin SQ fetch read after SHST read 01");

    // wait for the shutdown to complete
    t0 = cycle;
    do begin
      host_service();
      wait_cycles(10);
      bar0_read(REG_CSTS, r);
      check(r[3:2] != 2'b00 && r[3:2] != 2'b11, $sformatf("CSTS 0x%0h during the shutdown", r));
    end while (r[3:2] != 2'b10 && cycle < t0 + SHN_DONE_LIMIT);
    check(r[3:2] == 2'b10, $sformatf("CSTS.SHST %0d, shutdown complete expected", r[3:2]));
    modes_settle(600);
    stop = shn_stop();

    // every command fetched before the stop completes, every other one stays unfetched
    for (int q = 1; q <= SHN_QUEUES; q++) begin
      int key;
      bit pending;
      key = shn_slot_key(q, io[q].sq_abs);
      pending = shn_pending(q, io[q]);
      if (shn_fetch_cycle.exists(key) && shn_fetch_cycle[key] <= stop) begin
        check(io[q].state == 3, $sformatf("SQ%0d CID %0d fetched at cycle %0d before the stop, state %0d at the end",
                                          q, io[q].cid, shn_fetch_cycle[key], io[q].state));
        if (pending) drained++;
      end else if (!shn_fetch_cycle.exists(key)) begin
        check(io[q].state == 1, $sformatf("SQ%0d CID %0d never fetched, state %0d", q, io[q].cid, io[q].state));
        if (pending) held++;
      end else if (pending) begin
        late++;
      end
    end
    check(shn_cc_cycle != 0, "the CC write was not seen");
    check(shn_evt4_cycle != 0, "firmware never saw event 4");
    check(shn_late_fetch == 0, $sformatf("%0d I/O SQ fetch reads after the stop, first: %s", shn_late_fetch, shn_late_what));
    check(shn_done_cycle != 0 && shn_10_cycle > shn_done_cycle, "SHST read 10 before SHUTDOWN_DONE");
    check(shn_done_open == 0,
          $sformatf("SHUTDOWN_DONE at cycle %0d with %0d fetched I/O commands not completed:%s, BUSY_TAGS after event 4 read %p",
                    shn_done_cycle, shn_done_open, shn_done_what, shn_busy_after_evt4));
    check(shn_media_after_10 == 0, $sformatf("%0d media commands after SHST read 10", shn_media_after_10));
    check(shn_io_cq_after_10 == 0, $sformatf("%0d I/O completions after SHST read 10", shn_io_cq_after_10));
    $display("[%0d] shutdown_fetch_stop: trial %0d SHN %0d after SQ%0d + %0d cycles, CC at %0d, SHST 01 at %0d (%0d reads of 00), event 4 at %0d, SHUTDOWN_DONE at %0d, pending %0d, late fetches %0d",
             cycle, trial, shn, after, delay, shn_cc_cycle, shn_01_cycle, reads_00, shn_evt4_cycle, shn_done_cycle, hit,
             shn_late_fetch);

    // a controller reset leaves nothing owed
    shn_armed = 0;
    host_disable(ok);
    host_drop_all();
  endtask

  // ---------------------------------------------------------------
  // shutdown_fetch_stop: CC.SHN swept across a run of SQ fetches
  // ---------------------------------------------------------------
  task automatic test_shutdown_fetch_stop();
    /*verilator no_inline_task*/
    bit ok;
    int trials;
    int hits;
    int drained;
    int held;
    int late;
    if (!$value$plusargs("SHN_TRIALS=%d", trials)) trials = 18;
    hits = 0;
    drained = 0;
    held = 0;
    late = 0;
    start_models(8, 8, ok);
    if (!ok) return;

    for (int t = 0; t < trials; t++) begin
      int after;
      int delay;
      if (t > 0) begin
        host_enable(8, 8, ok);
        if (!ok) return;
      end
      for (int q = 1; q <= SHN_QUEUES; q++) begin
        create_pair(q, SHN_RING, SHN_RING, q);
        // Keep CIDs apart from those dropped by earlier resets, so a stale entry cannot match a new command
        sq_cid_next[q] = 16 * t;
      end
      after = SHN_QUEUES - (t % 3);
      delay = (t / 3) * 3 + $urandom_range(2);
      shn_trial(t, after, delay, (t % 2) ? 2'b10 : 2'b01, hits, drained, held, late);
    end

    $display("[%0d] shutdown_fetch_stop: %0d of %0d trials wrote CC within %0d cycles of a doorbell not yet fetched",
             cycle, hits, trials, SHN_FETCH_LATENCY);
    $display("[%0d] shutdown_fetch_stop: of those SQs %0d fetched before the stop, %0d never fetched, %0d fetched after it",
             cycle, drained, held, late);
    check(hits > 0, "no trial wrote CC.SHN while a rung SQ waited for its fetch");
  endtask

  // Port observations around a controller reset
  bit dis_armed;
  longint unsigned dis_cc_cycle;
  longint unsigned dis_b_cycle;
  longint unsigned dis_evt5_cycle;
  longint unsigned dis_state3_cycle;
  longint unsigned dis_last_req;
  longint unsigned dis_prev_req;
  bit dis_busy;
  int dis_req_after_b;
  int dis_fetch_after_b;
  int dis_late_req;
  string dis_late_what;
  int dis_late_media;
  bit dis_cc_pending;
  bit dis_ar_wait;
  bit dis_aw_wait;
  bit dis_media_prev;
  bit dis_bar0_aw_seen;
  bit dis_bar0_w_seen;
  bit [13:0] dis_bar0_waddr;
  bit [31:0] dis_bar0_wdata;
  bit [11:0] dis_fw_raddr;

  function automatic void dis_clear();
    dis_cc_cycle = 0;
    dis_b_cycle = 0;
    dis_evt5_cycle = 0;
    dis_state3_cycle = 0;
    dis_last_req = 0;
    dis_prev_req = 0;
    dis_busy = 0;
    dis_req_after_b = 0;
    dis_fetch_after_b = 0;
    dis_late_req = 0;
    dis_late_what = "";
    dis_late_media = 0;
    dis_cc_pending = 0;
  endfunction

  // First point at which firmware can see the reset (event 5, or FW_STATUS state 3)
  function automatic longint unsigned dis_stop();
    if (dis_evt5_cycle == 0) return dis_state3_cycle;
    if (dis_state3_cycle == 0) return dis_evt5_cycle;
    return (dis_evt5_cycle < dis_state3_cycle) ? dis_evt5_cycle : dis_state3_cycle;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      dis_ar_wait = 0;
      dis_aw_wait = 0;
      dis_media_prev = 0;
      dis_bar0_aw_seen = 0;
      dis_bar0_w_seen = 0;
    end else if (dis_armed) begin
      longint unsigned stop;
      bit new_ar;
      bit new_aw;
      stop = dis_stop();

      // new host reads and writes
      new_ar = m_axi_arvalid && !dis_ar_wait;
      new_aw = m_axi_awvalid && !dis_aw_wait;
      if ((new_ar || new_aw) && dis_cc_cycle == 0) dis_prev_req = cycle;
      if ((new_ar || new_aw) && dis_cc_cycle != 0 && cycle > dis_cc_cycle) begin
        dis_last_req = cycle;
        if (dis_b_cycle != 0 && cycle > dis_b_cycle) begin
          dis_req_after_b++;
          if (new_ar && m_axi_arid == 2'd0) dis_fetch_after_b++;
        end
        if (stop != 0 && cycle > stop) begin
          if (dis_late_req == 0)
            dis_late_what = $sformatf("%s ID %0d at 0x%0h at cycle %0d, %0d cycles after the CC write (cycle %0d), firmware saw the reset at %0d",
                                      new_ar ? "AR" : "AW", new_ar ? m_axi_arid : m_axi_awid,
                                      new_ar ? m_axi_araddr : m_axi_awaddr, cycle, cycle - dis_cc_cycle, dis_cc_cycle, stop);
          dis_late_req++;
        end
      end
      dis_ar_wait = m_axi_arvalid && !m_axi_arready;
      dis_aw_wait = m_axi_awvalid && !m_axi_awready;

      // new media commands
      if (m_media_cmd_valid && !dis_media_prev && stop != 0 && cycle > stop) dis_late_media++;
      dis_media_prev = m_media_cmd_valid && !m_media_cmd_ready;

      // the CC write that clears EN, and its response
      if (s_bar0_awvalid && s_bar0_awready) begin
        dis_bar0_aw_seen = 1;
        dis_bar0_waddr = s_bar0_awaddr;
      end
      if (s_bar0_wvalid && s_bar0_wready) begin
        dis_bar0_w_seen = 1;
        dis_bar0_wdata = s_bar0_wdata;
      end
      if (dis_bar0_aw_seen && dis_bar0_w_seen) begin
        if (dis_bar0_waddr == REG_CC && !dis_bar0_wdata[0] && dis_cc_cycle == 0) begin
          dis_cc_cycle = cycle;
          dis_cc_pending = 1;
          dis_busy = dis_prev_req != 0 && cycle <= dis_prev_req + SHN_FETCH_LATENCY;
        end
        dis_bar0_aw_seen = 0;
        dis_bar0_w_seen = 0;
      end
      if (s_bar0_bvalid && s_bar0_bready && dis_cc_pending) begin
        dis_b_cycle = cycle;
        dis_cc_pending = 0;
      end

      // firmware reads of the event log and FW_STATUS
      if (s_fw_arvalid && s_fw_arready) dis_fw_raddr = s_fw_araddr;
      if (s_fw_rvalid && s_fw_rready) begin
        if (dis_fw_raddr == FW_EVT_HEAD && s_fw_rdata[31] && s_fw_rdata[27:24] == 5 && dis_evt5_cycle == 0)
          dis_evt5_cycle = cycle;
        if (dis_fw_raddr == FW_STATUS && s_fw_rdata[10:8] == 3 && dis_state3_cycle == 0) dis_state3_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------
  // disable_fetch_stop: CC.EN cleared across a run of fetches and transfers
  // ---------------------------------------------------------------
  task automatic test_disable_fetch_stop();
    /*verilator no_inline_task*/
    bit ok;
    int trials;
    int busy_trials;
    int after_b_trials;
    int fetch_after_b_trials;
    int worst_gap;
    if (!$value$plusargs("DIS_TRIALS=%d", trials)) trials = 12;
    busy_trials = 0;
    after_b_trials = 0;
    fetch_after_b_trials = 0;
    worst_gap = 0;
    fw_reset_ack_delay = 200;
    start_models(8, 8, ok);
    if (!ok) return;

    for (int t = 0; t < trials; t++) begin
      int delay;
      if (t > 0) begin
        host_enable(8, 8, ok);
        if (!ok) return;
      end
      for (int q = 1; q <= 4; q++) begin
        create_pair(q, 16, 16, q);
        sq_cid_next[q] = 64 * t;
      end

      // queue Reads and Writes on four SQs and ring them in turn
      for (int q = 1; q <= 4; q++) begin
        for (int i = 0; i < 6; i++) begin
          tb_cmd c;
          c = host_gen_io(q, (i % 2) ? 1 : 2, 16384, 1);
          host_submit(c);
        end
      end
      dis_clear();
      dis_armed = 1;
      for (int q = 1; q <= 4; q++) ring_sq(q);
      delay = 25 * t + $urandom_range(24);
      wait_cycles(delay);

      // clear CC.EN and wait for RDY to fall
      host_disable(ok);
      modes_settle(200);
      dis_armed = 0;
      if (dis_last_req > dis_cc_cycle && int'(dis_last_req - dis_cc_cycle) > worst_gap) worst_gap = int'(dis_last_req - dis_cc_cycle);
      if (dis_busy) busy_trials++;
      if (dis_req_after_b > 0) after_b_trials++;
      if (dis_fetch_after_b > 0) fetch_after_b_trials++;
      check(dis_cc_cycle != 0 && dis_b_cycle > dis_cc_cycle, "the CC write or its response was not seen");
      check(dis_stop() != 0, "firmware never saw the controller reset");
      check(dis_late_req == 0, $sformatf("%0d host reads or writes started after firmware saw the reset, first: %s",
                                         dis_late_req, dis_late_what));
      check(dis_late_media == 0, $sformatf("%0d media commands offered after firmware saw the reset", dis_late_media));
      $display("[%0d] disable_fetch_stop: trial %0d, CC.EN cleared %0d cycles after the doorbells, CC at %0d (last request before it at %0d), BRESP at %0d, event 5 at %0d, state 3 at %0d, last new request at %0d, %0d requests after BRESP (%0d fetches)",
               cycle, t, delay, dis_cc_cycle, dis_prev_req, dis_b_cycle, dis_evt5_cycle, dis_state3_cycle, dis_last_req,
               dis_req_after_b, dis_fetch_after_b);
      host_drop_all();
    end

    fw_reset_ack_delay = 0;
    $display("[%0d] disable_fetch_stop: %0d of %0d trials cleared CC.EN within %0d cycles of a new host read or write",
             cycle, busy_trials, trials, SHN_FETCH_LATENCY);
    $display("[%0d] disable_fetch_stop: new requests after the CC write's response in %0d trials (fetches in %0d), at most %0d cycles after the write",
             cycle, after_b_trials, fetch_after_b_trials, worst_gap);
    check(busy_trials > 0, "no trial cleared CC.EN while host reads or writes were being issued");
  endtask

  task automatic run_shutdown_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "shutdown_fetch_stop": test_shutdown_fetch_stop();
      "disable_fetch_stop":  test_disable_fetch_stop();
      default: found = 1'b0;
    endcase
  endtask
