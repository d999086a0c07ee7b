// Media interface tests

  // Reads accepted on m_axi by ID, and the first cycle after the last rst
  longint unsigned media_ar_count[4];
  longint unsigned cycle_after_rst;
  bit media_rst_prev;

  always @(posedge clk) begin
    if (!rst && m_axi_arvalid && m_axi_arready) media_ar_count[m_axi_arid]++;
    if (!rst && media_rst_prev) cycle_after_rst = cycle;
    media_rst_prev = rst;
  end

  // Build a Read or Write at a chosen LBA, PRP1 offset and list offset
  function automatic tb_cmd media_io_at(int sqid, int opcode, longint unsigned slba, int nblk, int off);
    tb_cmd c;
    int len;
    c = new_cmd(sqid, opcode);
    len = nblk << cfg_lbads;
    build_io(c, len, off, 8 * $urandom_range(511));
    region_busy.delete(c.region);
    c.region = -1;
    if (c.pages.size() == 1) begin
      c.dw[8] = 0;
      c.dw[9] = 0;
    end
    c.dw[10] = slba[31:0];
    c.dw[11] = slba[63:32];
    c.dw[13] = $urandom_range(255);
    c.dw[15] = $urandom();
    ref_media_predict(c);
    return c;
  endfunction

  // Count the Writes of a list that sent any chunk
  function automatic int media_count_sent(tb_cmd list[$]);
    int n;
    n = 0;
    foreach (list[i]) if (list[i].next_chunk > 0) n++;
    return n;
  endfunction

  // Wait for the FTL model to hold no credit, serving the host meanwhile
  task automatic media_wait_held(input int limit, output bit held);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (!u_ftl.h2m_held && cycle < t0 + limit) begin
      host_service();
      wait_cycles(4);
    end
    held = u_ftl.h2m_held;
  endtask

  // Change LBADS through the firmware model with nothing outstanding
  task automatic media_set_lbads(input int lbads);
    /*verilator no_inline_task*/
    bit [31:0] r;
    check(io_rw_outstanding() == 0, $sformatf("%0d Reads or Writes outstanding before the LBADS change", io_rw_outstanding()));
    cfg_lbads = lbads;
    u_fw.reconfig_req = 1;
    while (u_fw.reconfig_req && !rst) @(posedge clk);
    $display("[%0d] media: LBADS set to %0d (%0d-byte blocks, %0d blocks a unit)", cycle, lbads, 1 << lbads, 1 << (12 - lbads));
  endtask

  // ---------------------------------------------------------------
  // perf_pcie_wr: Write throughput behind the PCIe-like host
  // ---------------------------------------------------------------
  task automatic test_perf_pcie_wr();
    /*verilator no_inline_task*/
    bit ok;
    int ncmd;
    int kib;
    int sent;
    int printed;
    int done;
    int pkts0;
    longint unsigned t0;
    longint unsigned c0;
    longint unsigned bytes;
    real per_cmd;
    real per_cycle;
    if (!$value$plusargs("WRITE_KIB=%d", kib)) kib = 4;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = (kib >= 64) ? 600 : 20000;
    bp_media_cmd = 100;
    bp_h2m = 100;
    bp_m2h = 100;
    ftl_credit_pct = 100;
    ftl_done_lat_max = 0;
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

    // submit Writes of WRITE_KIB, up to 128 outstanding
    $display("[%0d] perf_pcie_wr: %0d Writes of %0d KiB on 8 SQs and 4 CQs", cycle, ncmd, kib);
    host_rel_pct = 100;
    sq_db_pct = 100;
    t0 = cycle;
    c0 = n_completed;
    pkts0 = u_ftl.stat_h2m_pkts;
    sent = 0;
    printed = 0;
    while (sent < ncmd && !stalled) begin
      host_service();
      for (int i = 0; i < 8 && sent < ncmd && n_outstanding < 128; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        c = new_cmd(q, 1);
        build_io(c, kib * 1024, 0, 0);
        ref_media_predict(c);
        host_submit(c);
        sent++;
      end
      if (sent >= printed + ((kib >= 64) ? 100 : 2000)) begin
        printed = sent;
        $display("[%0d] perf_pcie_wr: %0d submitted, %0d completed", cycle, sent, n_completed - c0);
      end
      wait_cycles(1);
    end
    host_wait_idle(2000000);
    done = n_completed - c0;
    per_cmd = real'(cycle - t0) / real'((done == 0) ? 1 : done);
    bytes = longint'(done) * kib * 1024;
    per_cycle = real'(bytes) / real'(cycle - t0);
    $display("[%0d] perf_pcie_wr: %0d Writes of %0d KiB in %0d cycles, %0.1f cycles per completion%s",
             cycle, done, kib, cycle - t0, per_cmd, (kib <= 4) ? " (target 200)" : "");
    $display("[%0d] perf_pcie_wr: H2M stream rate %0.2f bytes per cycle, %0.2f GB/s at 333 MHz, %0d packets, %0d credits outstanding at most",
             cycle, per_cycle, per_cycle * 0.333, u_ftl.stat_h2m_pkts - pkts0, u_ftl.credit_out_max);
    check(done == ncmd, $sformatf("%0d of %0d Writes completed", done, ncmd));
    check(u_ftl.stat_h2m_pkts - pkts0 == ncmd * ((kib * 1024 + 4095) / 4096),
          $sformatf("%0d H2M packets for %0d Writes of %0d KiB", u_ftl.stat_h2m_pkts - pkts0, done, kib));
    if (kib <= 4) check(per_cmd <= 200.0, $sformatf("throughput %0.1f cycles per completion over the target of 200", per_cmd));
  endtask

  // ---------------------------------------------------------------
  // lba512_offsets: chunks on units at every block offset, for each LBADS in turn
  // ---------------------------------------------------------------
  task automatic media_offsets_run(input int lbads, input int round, output int n33);
    /*verilator no_inline_task*/
    int per_unit;
    int max_blk;
    int region;
    tb_cmd writes[$];
    tb_cmd reads[$];
    int done;
    n33 = 0;
    per_unit = 1 << (12 - lbads);
    max_blk = 131072 >> lbads;
    region = 0;
    for (int offset = 0; offset < per_unit; offset++) begin
      int lens[$];
      writes.delete();
      reads.delete();

      // pick one block, the rest of the unit, two random lengths and 128 KiB
      lens.push_back(1);
      lens.push_back(per_unit - offset);
      lens.push_back($urandom_range(2 * per_unit, 2));
      lens.push_back($urandom_range(max_blk, 2));
      lens.push_back(max_blk);
      if (per_unit > 1 && offset == 0) lens.push_back(max_blk - $urandom_range(per_unit - 1, 1));

      // write each range on its own LBAs, with a PRP1 offset half of the time
      foreach (lens[i]) begin
        tb_cmd w;
        longint unsigned slba;
        slba = (longint'(round) * 64 + region) * (longint'(1) << (18 - lbads)) + $urandom_range(3) * per_unit + offset;
        region++;
        w = media_io_at((i % 2) + 1, 1, slba, lens[i], ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        check(!w.pre_fail, $sformatf("reference model rejects a Write of %0d blocks at LBA %0d", lens[i], slba));
        check(w.uoff == offset << lbads, $sformatf("Write at LBA %0d: unit offset %0d, expected %0d", slba, w.uoff, offset << lbads));
        host_submit(w);
        writes.push_back(w);
      end
      dispatch_wait_done(writes, 200000, done);
      check(done == writes.size(), $sformatf("LBADS %0d offset %0d: %0d of %0d Writes completed", lbads, offset, done, writes.size()));

      // read each range back into other buffers at other offsets
      foreach (writes[i]) begin
        tb_cmd r;
        r = media_io_at((i % 2) + 2, 2, writes[i].slba, writes[i].len >> lbads, ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        host_submit(r);
        reads.push_back(r);
      end
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].seen_dw3[31:17] != ST_OK) continue;
        if (cmd_chunks(writes[i]) == 33) n33++;
      end
      dispatch_wait_done(reads, 200000, done);
      check(done == reads.size(), $sformatf("LBADS %0d offset %0d: %0d of %0d Reads completed", lbads, offset, done, reads.size()));

      // compare what each Read returned with what its Write took
      foreach (reads[i]) begin
        int bad;
        tb_cmd w;
        tb_cmd r;
        w = writes[i];
        r = reads[i];
        bad = 0;
        if (r.state >= 3 && r.seen_dw3[31:17] == ST_OK && w.seen_dw3[31:17] == ST_OK) begin
          if (cmd_chunks(r) == 33) n33++;
          for (int o = 0; o < r.len; o++) if (r.seen_data[o] != w.seen_data[o]) bad++;
          check(bad == 0, $sformatf("LBADS %0d: %0d of %0d bytes read back at LBA %0d differ from the Write", lbads, bad, r.len, r.slba));
        end else begin
          fail($sformatf("LBADS %0d: Write or Read at LBA %0d of %0d bytes did not complete with success", lbads, r.slba, r.len));
        end
      end
      $display("[%0d] lba512_offsets: LBADS %0d, block offset %0d in its unit: %0d Writes and Reads of 1 to %0d blocks checked",
               cycle, lbads, offset, writes.size(), max_blk);
    end
  endtask

  task automatic test_lba512_offsets();
    /*verilator no_inline_task*/
    bit ok;
    string order;
    int lbads_list[$];
    int cnt33[int];
    if (!$value$plusargs("LBADS_ORDER=%s", order)) order = "9,12,10";
    begin
      int v;
      v = 0;
      for (int i = 0; i < order.len(); i++) begin
        if (order[i] >= "0" && order[i] <= "9") v = v * 10 + (order[i] - "0");
        else begin
          lbads_list.push_back(v);
          v = 0;
        end
      end
      lbads_list.push_back(v);
    end
    check(lbads_list.size() > 0 && lbads_list[0] == 9, $sformatf("LBADS order %s does not start with 512-byte blocks", order));
    cfg_lbads = lbads_list[0];
    mon_read_content = 1;
    keep_seen_data = 1;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 3; q++) create_pair(q, 64, 64, q);
    foreach (lbads_list[k]) begin
      int n33;
      check(lbads_list[k] >= 9 && lbads_list[k] <= 12, $sformatf("LBADS %0d in the order is not 9 to 12", lbads_list[k]));
      if (lbads_list[k] < 9 || lbads_list[k] > 12) continue;
      if (k > 0) media_set_lbads(lbads_list[k]);
      media_offsets_run(lbads_list[k], k, n33);
      $display("[%0d] lba512_offsets: LBADS %0d done, %0d commands of 33 chunks completed", cycle, lbads_list[k], n33);
      if (lbads_list[k] < 12) check(n33 >= 2, $sformatf("LBADS %0d: only %0d commands of 33 chunks completed", lbads_list[k], n33));
    end
    check(cover_count.exists("h2m_short_first_chunk") && cover_count.exists("h2m_short_last_chunk"),
          "no short first or short last H2M chunk was seen");
    check(cover_count.exists("m2h_short_first_chunk"), "no short first M2H chunk was sent");
  endtask

  // ---------------------------------------------------------------
  // write_slots: Writes waiting for credits hold at most four list slots
  // ---------------------------------------------------------------
  task automatic test_write_slots();
    /*verilator no_inline_task*/
    bit ok;
    int done;
    int pkts;
    longint unsigned list0;
    tb_cmd writes[$];
    tb_cmd reads[$];
    ftl_credit_stop = 1;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    mon_read_content = 1;
    stall_limit = 300000;
    check(u_ftl.credit_out == 0, $sformatf("FTL model holds %0d credits with granting stopped from reset", u_ftl.credit_out));

    // submit twelve 64 KiB Writes with lists and no credit
    for (int i = 0; i < 12; i++) begin
      tb_cmd c;
      c = dispatch_io((i % 2) + 1, 1, 65536, ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
      host_submit(c);
      writes.push_back(c);
    end
    ring_all_sq();
    modes_settle(5000);
    pkts = u_ftl.stat_h2m_pkts;
    $display("[%0d] write_slots: 12 Writes of 64 KiB submitted with no credit, %0d at the FTL", cycle, dispatch_count_seen(writes));

    // queue Reads with long lists behind them on both SQs
    list0 = media_ar_count[1];
    for (int i = 0; i < 16; i++) begin
      tb_cmd c;
      c = dispatch_io((i % 2) + 1, 2, (i % 4 < 2) ? 65536 : 131072, ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
      host_submit(c);
      reads.push_back(c);
    end
    dispatch_wait_done(reads, 200000, done);
    check(done == reads.size(), $sformatf("%0d of %0d Reads of 64 and 128 KiB completed while Writes waited for credits", done,
                                          reads.size()));
    foreach (reads[i])
      if (reads[i].state < 3)
        $display("  not completed: Read SQ%0d CID %0d of %0d bytes, at the FTL %0d", reads[i].sqid, reads[i].cid, reads[i].len,
                 reads[i].ftl_seen);
    check(u_ftl.stat_h2m_pkts == pkts && media_count_sent(writes) == 0 && dispatch_count_done(writes) == 0,
          "a Write moved data with no credit granted");
    check(media_ar_count[1] > list0, "no PRP list read while the Writes waited");
    $display("[%0d] write_slots: %0d of %0d Reads completed, %0d list reads, %0d Writes at the FTL, no credit granted", cycle, done,
             reads.size(), media_ar_count[1] - list0, dispatch_count_seen(writes));

    // resume credits and finish every Write
    ftl_credit_stop = 0;
    dispatch_wait_done(writes, 200000, done);
    check(done == writes.size(), $sformatf("%0d of %0d Writes completed once credits resumed", done, writes.size()));
    host_wait_idle();
    traffic(60, 131072, 32);
  endtask

  // ---------------------------------------------------------------
  // credit_reset: credits across a controller reset and across rst
  // ---------------------------------------------------------------
  task automatic media_grant(input int n);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    u_ftl.credit_grant_req += n;
    while (u_ftl.credit_grant_req > 0 && !rst && cycle < t0 + 1000) @(posedge clk);
    check(u_ftl.credit_grant_req == 0, $sformatf("FTL model could not grant %0d of %0d credits", u_ftl.credit_grant_req, n));
    u_ftl.credit_grant_req = 0;
    wait_cycles(2);
  endtask

  // Submit Writes with credits stopped, and count the packets the held credits let through
  task automatic media_spend(input int expect_pkts, input string what, output tb_cmd writes[$]);
    /*verilator no_inline_task*/
    int pkts;
    int total;
    longint unsigned t0;
    writes.delete();
    total = 0;
    while (total < expect_pkts + 4) begin
      tb_cmd c;
      c = dispatch_io(1, 1, 8192, 0);
      host_submit(c);
      writes.push_back(c);
      total += cmd_chunks(c);
    end
    pkts = u_ftl.stat_h2m_pkts;
    ring_all_sq();
    t0 = cycle;
    while (cycle < t0 + 20000 && (u_ftl.stat_h2m_pkts - pkts < expect_pkts || u_ftl.h2m_active)) begin
      host_service();
      wait_cycles(4);
    end
    modes_settle(3000);
    $display("[%0d] credit_reset: %s: %0d Writes of %0d chunks, %0d packets sent on %0d held credits", cycle, what, writes.size(),
             total, u_ftl.stat_h2m_pkts - pkts, expect_pkts);
    check(u_ftl.stat_h2m_pkts - pkts == expect_pkts,
          $sformatf("%s: %0d H2M packets with %0d credits held, the block and the FTL disagree", what, u_ftl.stat_h2m_pkts - pkts,
                    expect_pkts));
    check(u_ftl.credit_out == 0, $sformatf("%s: %0d credits still unused", what, u_ftl.credit_out));
  endtask

  task automatic test_credit_reset();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    int held;
    int done;
    longint unsigned t0;
    tb_cmd writes[$];
    ftl_credit_stop = 1;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);

    // grant credits before, during and at the end of a controller reset, and spend them after it
    media_grant(5);
    check(u_ftl.credit_out == 5, $sformatf("FTL model holds %0d credits, 5 granted", u_ftl.credit_out));
    u_ftl.credit_at_abort_end = 1;
    fork
      begin
        wait (media_abort_req);
        @(posedge clk);
        u_ftl.credit_grant_req += 2;
      end
      host_disable(ok);
    join
    host_drop_all();
    check(u_ftl.stat_abort_credits == 1, "no credit granted as the abort ended");
    $display("[%0d] credit_reset: controller reset done, 5 credits granted before it, 2 during the abort, 1 at cycle %0d as the abort ended",
             cycle, u_ftl.abort_end_credit_cycle);
    host_enable(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    held = u_ftl.credit_out;
    check(held == 8, $sformatf("FTL model holds %0d credits after the controller reset, 8 granted", held));
    media_spend(held, "after the controller reset", writes);

    // finish the Writes on new credits
    ftl_credit_stop = 0;
    dispatch_wait_done(writes, 60000, done);
    check(done == writes.size(), $sformatf("%0d of %0d Writes completed once credits resumed", done, writes.size()));
    host_wait_idle();

    // hold credits at rst, grant one in the first cycle after it, and spend only that one
    ftl_credit_stop = 1;
    wait_cycles(4);
    if (u_ftl.credit_out < 6) media_grant(6 - u_ftl.credit_out);
    check(u_ftl.credit_out >= 6, $sformatf("FTL model holds %0d credits before rst, 6 or more wanted", u_ftl.credit_out));
    $display("[%0d] credit_reset: %0d credits held, asserting rst with a credit, tready, an M2H beat and a done for the first cycle after it",
             cycle, u_ftl.credit_out);
    u_ftl.inject_credit = 1;
    modes_reset(1, 3);
    check(!u_ftl.inject_credit && u_ftl.inject_credit_cycle == cycle_after_rst,
          $sformatf("credit offered in the first cycle after rst, taken at %0d, rst ended at %0d", u_ftl.inject_credit_cycle,
                    cycle_after_rst));
    t0 = cycle;
    while ((u_ftl.inject_m2h || u_ftl.inject_done) && cycle < t0 + MODES_ACCEPT_LIMIT) @(posedge clk);
    check(!u_ftl.inject_m2h && !u_ftl.inject_done, "M2H beat or done offered in the first cycle after rst not taken");
    check(u_ftl.credit_out == 1, $sformatf("FTL model holds %0d credits after rst, 1 granted", u_ftl.credit_out));
    u_fw.running = 1;
    while (!u_fw.init_done) @(posedge clk);
    host_msix_setup();
    host_enable(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    media_spend(1, "after rst", writes);
    ftl_credit_stop = 0;
    dispatch_wait_done(writes, 60000, done);
    check(done == writes.size(), $sformatf("%0d of %0d Writes completed once credits resumed after rst", done, writes.size()));
    modes_fw_read(FW_EVT_HEAD, r);
    check(!(r[31] && r[27:24] == 7), $sformatf("event 0x%0h after rst, no FTL_PROTOCOL expected", r));
    traffic(80, 16384, 32);
  endtask

  task automatic run_media_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "perf_pcie_wr":   test_perf_pcie_wr();
      "lba512_offsets": test_lba512_offsets();
      "write_slots":    test_write_slots();
      "credit_reset":   test_credit_reset();
      default: found = 1'b0;
    endcase
  endtask
