// Directed tests of the design-review cases

  tb_cmd review_watch_cmd;
  bit review_watch_on;
  longint unsigned review_done_raise;
  bit review_bme_on;
  int review_bme_bad;
  bit review_ar_on;
  int review_ar_sq[$];
  int review_ar_n[$];

  // Forget a command that its deleted SQ never fetched
  function automatic void review_drop(tb_cmd c);
    c.state = 4;
    key_out.delete(key_of(c.sqid, c.cid));
    n_outstanding--;
    n_dropped++;
    ref_release(c);
  endfunction

  // Build a command on a given LBA, with its own fresh buffer
  function automatic tb_cmd review_io_at(int sqid, int opcode, int len, int off, longint unsigned slba);
    tb_cmd c;
    c = new_cmd(sqid, opcode);
    build_io(c, len, off, 0);
    region_busy.delete(c.region);
    c.region = -1;
    c.dw[10] = slba[31:0];
    c.dw[11] = slba[63:32];
    ref_media_predict(c);
    return c;
  endfunction

  function automatic void review_media_snapshot(longint unsigned slba, int len, ref byte unsigned old[$]);
    old.delete();
    for (int o = 0; o < len; o++) old.push_back(media_rd8(1, slba * blk_bytes() + o));
  endfunction

  // Read an LBA range back and compare it with bytes saved earlier
  task automatic review_read_back(int sqid, longint unsigned slba, int len, ref byte unsigned old[$], input string what);
    /*verilator no_inline_task*/
    tb_cmd rd;
    longint unsigned pages[$];
    int off;
    int bad;
    rd = review_io_at(sqid, 2, len, 4 * $urandom_range(1023), slba);
    pages = rd.pages;
    off = rd.off;
    host_submit(rd);
    host_wait_cmd(rd);
    check(rd.seen_dw3[31:17] == ST_OK, $sformatf("%s: read-back status 0x%0h", what, rd.seen_dw3[31:17]));
    bad = 0;
    for (int o = 0; o < len; o++) begin
      longint unsigned a;
      a = pages[(off + o) >> 12] + ((off + o) & 4095);
      if (mem_rd8(a) != old[o]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d of %0d bytes read back differ from the old media data", what, bad, len));
  endtask

  // Poll CSTS until RDY falls, returning the cycle it was seen low
  task automatic review_wait_rdy_low(input int limit, output longint unsigned t_low, output longint unsigned t_high);
    /*verilator no_inline_task*/
    bit [31:0] r;
    longint unsigned t0;
    t0 = cycle;
    t_low = 0;
    t_high = 0;
    while (cycle < t0 + limit) begin
      bar0_read(REG_CSTS, r);
      if (!r[0]) begin
        t_low = cycle;
        host_wr_forbidden = 1;
        check(r[3:1] == 0, $sformatf("CSTS 0x%0h after the controller reset, CFS and SHST expected 0", r));
        break;
      end
      t_high = cycle;
      wait_cycles(10);
    end
  endtask

  task automatic review_watch_done();
    /*verilator no_inline_task*/
    while (review_watch_on) begin
      @(posedge clk);
      if (review_watch_cmd != null && review_watch_cmd.ftl_seen && review_done_raise == 0 && s_media_done_valid &&
          s_media_done_tag == review_watch_cmd.tag[6:0])
        review_done_raise = cycle;
    end
  endtask

  // ---------------------------------------------------------------
  // review_early_write_done: an early FTL error done is held until the last H2M beat
  // ---------------------------------------------------------------
  task automatic test_review_early_write_done();
    /*verilator no_inline_task*/
    bit ok;
    int lens[4];
    int offs[4];
    int failed_tags[$];
    int first_serial;
    int reused;
    byte unsigned old[$];
    lens = '{65536, 16384, 8192, 131072};
    offs = '{0, 'h200, 0, 'h400};
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    lat_rd_max = 400;
    ftl_done_lat_max = 0;
    first_serial = next_serial;
    for (int round = 0; round < 4; round++) begin
      tb_cmd w;
      longint unsigned slba;
      w = new_cmd(1, 1);
      build_io(w, lens[round], offs[round], 8 * $urandom_range(511));
      ref_media_predict(w);
      w.ftl_fail_early = 1;
      slba = w.slba;
      review_media_snapshot(slba, w.len, old);
      review_watch_cmd = w;
      review_done_raise = 0;
      review_watch_on = 1;
      fork
        review_watch_done();
      join_none
      $display("[%0d] review_early_write_done: Write of %0d bytes, PRP1 offset 0x%0h, read latency up to %0d", cycle, w.len,
               offs[round], lat_rd_max);
      host_submit(w);
      host_wait_cmd(w, 200000);
      review_watch_on = 0;
      check(w.seen_dw3[31:17] == ST_WRITE_FAULT,
            $sformatf("failed Write status 0x%0h, the FTL gave 0x%0h", w.seen_dw3[31:17], ST_WRITE_FAULT));
      check(review_done_raise != 0 && review_done_raise < w.h2m_last_cycle,
            $sformatf("the FTL's done (cycle %0d) did not come before the last H2M beat (cycle %0d)", review_done_raise,
                      w.h2m_last_cycle));
      check(w.h2m_beats == w.len / 32, $sformatf("failed Write sent %0d H2M beats, %0d expected", w.h2m_beats, w.len / 32));
      check(w.done_cycle >= w.h2m_last_cycle,
            $sformatf("early done accepted at cycle %0d before the last H2M beat at cycle %0d", w.done_cycle, w.h2m_last_cycle));
      check(w.cq_aw_cycle > w.h2m_last_cycle,
            $sformatf("completion AW at cycle %0d not after the last H2M beat at cycle %0d", w.cq_aw_cycle, w.h2m_last_cycle));
      $display("[%0d] review_early_write_done: done offered at %0d, last H2M beat %0d, done taken %0d, CQ AW %0d", cycle,
               review_done_raise, w.h2m_last_cycle, w.done_cycle, w.cq_aw_cycle);
      failed_tags.push_back(w.tag);
      review_read_back(1, slba, w.len, old, "failed Write");
    end

    // Reuse the tags with new Writes, each checked against its own data
    lat_rd_max = 40;
    $display("[%0d] review_early_write_done: 150 Writes reusing the tags", cycle);
    traffic(150, 8192, 24, 0, 100);
    reused = 0;
    foreach (cmds[s]) begin
      if (s > first_serial && cmds[s].opcode == 1 && cmds[s].ftl_seen && !cmds[s].ftl_fail_early) begin
        foreach (failed_tags[i]) if (cmds[s].tag == failed_tags[i]) reused++;
      end
    end
    check(reused > 0, "no later Write reused a tag of a failed Write");
    $display("[%0d] review_early_write_done: %0d later Writes reused a failed Write's tag", cycle, reused);
  endtask

  // ---------------------------------------------------------------
  // review_h2m_read_error: one host read beat with SLVERR flags its chunk
  // ---------------------------------------------------------------
  task automatic test_review_h2m_read_error();
    /*verilator no_inline_task*/
    bit ok;
    int offs[4];
    int errs[4];
    byte unsigned old[$];
    offs = '{0, 0, 'h800, 'h800};
    errs = '{37 * 32, 4095, 3000, 0};
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    for (int round = 0; round < 4; round++) begin
      tb_cmd w;
      tb_cmd good;
      longint unsigned slba;
      longint unsigned beat;
      int flagged0;
      w = new_cmd(1, 1);
      build_io(w, 4096, offs[round], 0);
      ref_media_predict(w);
      slba = w.slba;
      beat = cmd_addr(w, errs[round]) & ~64'h1F;
      rd_err_beat[beat] = 1;
      w.data_err = 1;
      review_media_snapshot(slba, 4096, old);
      flagged0 = u_ftl.stat_flagged;
      $display("[%0d] review_h2m_read_error: 4 KiB Write, PRP1 offset 0x%0h, SLVERR on the beat at 0x%0h", cycle, offs[round], beat);
      host_submit(w);
      host_wait_cmd(w);
      rd_err_beat.delete();
      check(w.seen_dw3[31:17] == ST_XFER_ERR, $sformatf("Write with a host read error: status 0x%0h, expected 0x%0h",
                                                        w.seen_dw3[31:17], ST_XFER_ERR));
      check(u_ftl.stat_flagged == flagged0 + 1, $sformatf("%0d chunks flagged with tuser[6], one expected",
                                                          u_ftl.stat_flagged - flagged0));
      review_read_back(1, slba, 4096, old, "Write with a read error");

      // Store a clean Write of the same blocks and read it back
      good = review_io_at(1, 1, 4096, offs[round], slba);
      host_submit(good);
      host_wait_cmd(good);
      check(good.seen_dw3[31:17] == ST_OK, $sformatf("clean Write after the error: status 0x%0h", good.seen_dw3[31:17]));
      check(u_ftl.stat_flagged == flagged0 + 1, "a clean chunk was flagged with tuser[6]");
      begin
        tb_cmd rd;
        rd = review_io_at(1, 2, 4096, 0, slba);
        host_submit(rd);
        host_wait_cmd(rd);
      end
    end
    traffic(30, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // review_reset_waits_fw: CSTS.RDY and the queues wait for a late RESET_ACK
  // ---------------------------------------------------------------
  task automatic test_review_reset_waits_fw();
    /*verilator no_inline_task*/
    bit ok;
    int busy_exp;
    int ar_mark;
    longint unsigned t_clear;
    longint unsigned t_low;
    longint unsigned t_high;
    bit rang;
    tb_cmd late;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);

    // Hold every command in firmware and the FTL
    fw_delay_max = 1000000000;
    bp_m2h = 0;
    for (int i = 0; i < 6; i++) begin
      tb_cmd a;
      host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a, 0);
    end
    for (int i = 0; i < 3; i++) begin
      tb_cmd c;
      c = new_cmd(1, 8'h08);
      c.dw[1] = 1;
      c.fw_status = ST_BAD_OPCODE;
      host_submit(c);
    end
    for (int i = 0; i < 20; i++) begin
      tb_cmd c;
      c = host_gen_io(1, 2, 8192);
      host_submit(c);
    end
    ring_all_sq();
    begin
      longint unsigned t0;
      int seen;
      t0 = cycle;
      do begin
        wait_cycles(50);
        seen = 0;
        foreach (key_out[k]) if (cmds[key_out[k]].fw_seen || cmds[key_out[k]].ftl_seen) seen++;
      end while (seen < n_outstanding && cycle < t0 + 20000);
      check(seen == n_outstanding, $sformatf("only %0d of %0d commands reached firmware or the FTL", seen, n_outstanding));
    end
    busy_exp = n_outstanding;
    u_fw.busy_query = 1;
    while (u_fw.busy_query) @(posedge clk);
    check(u_fw.busy_value == busy_exp, $sformatf("BUSY_TAGS %0d before the reset, %0d commands held", u_fw.busy_value, busy_exp));

    // Clear CC.EN with firmware 3,000 cycles late
    fw_reset_ack_delay = 3000;
    fw_reset_ack_start = 0;
    $display("[%0d] review_reset_waits_fw: clearing CC.EN with %0d commands held, RESET_ACK %0d cycles late", cycle, busy_exp,
             fw_reset_ack_delay);
    bar0_write(REG_CC, 32'h0046_0000);
    t_clear = cycle;
    wait_cycles(200);
    ar_mark = u_mem.stat_ar;
    rang = 0;
    t_low = 0;
    t_high = 0;
    while (cycle < t_clear + 20000) begin
      bit [31:0] r;
      bar0_read(REG_CSTS, r);
      if (!r[0]) begin
        t_low = cycle;
        host_wr_forbidden = 1;
        break;
      end
      t_high = cycle;
      // Ring a doorbell that the reset must drop
      if (!rang && cycle > t_clear + 1000) begin
        late = host_gen_io(1, 0, 0, 0);
        host_submit(late);
        ring_sq(1);
        rang = 1;
      end
      wait_cycles(20);
    end
    check(t_low != 0, "CSTS.RDY did not fall within 20,000 cycles of clearing CC.EN");
    check(fw_reset_ack_start > t_clear, "firmware never wrote RESET_ACK");
    check(t_low > fw_reset_ack_start, $sformatf("CSTS.RDY read 0 at cycle %0d, before RESET_ACK was written at cycle %0d", t_low,
                                               fw_reset_ack_start));
    check(t_high + 100 >= t_clear + fw_reset_ack_delay,
          $sformatf("CSTS.RDY last read 1 at cycle %0d, RESET_ACK came %0d cycles after the clear", t_high, fw_reset_ack_delay));
    check(u_mem.stat_ar == ar_mark, $sformatf("%0d host reads accepted during the controller reset", u_mem.stat_ar - ar_mark));
    check(!late.ftl_seen, "the doorbell written during the controller reset was fetched");
    check(fw_probe_status.size() >= 10, $sformatf("firmware probed only %0d times during its delay", fw_probe_status.size()));
    foreach (fw_probe_status[i]) begin
      check(fw_probe_status[i][10:8] == 3 && fw_probe_status[i][1],
            $sformatf("FW_STATUS 0x%0h at cycle %0d before RESET_ACK, state 3 with RDY expected", fw_probe_status[i], fw_probe_cycle[i]));
      check(fw_probe_busy[i] == busy_exp,
            $sformatf("BUSY_TAGS %0d at cycle %0d before RESET_ACK, %0d tags expected kept", fw_probe_busy[i], fw_probe_cycle[i], busy_exp));
    end
    $display("[%0d] review_reset_waits_fw: RESET_ACK at %0d, RDY last 1 at %0d, first 0 at %0d, %0d probes", cycle,
             fw_reset_ack_start, t_high, t_low, fw_probe_status.size());
    u_fw.busy_query = 1;
    while (u_fw.busy_query) @(posedge clk);
    check(u_fw.busy_value == 0, $sformatf("BUSY_TAGS %0d after the controller reset", u_fw.busy_value));

    // Return to normal service
    fw_reset_ack_delay = 0;
    fw_delay_max = 40;
    bp_m2h = 80;
    host_drop_all();
    host_enable(16, 16, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    traffic(40, 8192, 16, 45, 45, 5);
  endtask

  // ---------------------------------------------------------------
  // review_defer_unblocks: deferred AERs free admin credit; a blocked CQ recreated
  // ---------------------------------------------------------------
  task automatic test_review_defer_unblocks();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    tb_cmd aer[3];
    tb_cmd id;
    tb_cmd c1;
    tb_cmd c2;
    longint unsigned rel0;
    start_models(8, 4, ok);
    if (!ok) return;
    expect_bad_db = 1;

    // Send three AERs and an Identify to a 4-entry admin CQ, with no head doorbell
    cq_rel_mode[0] = 2;
    rel0 = cq_rel[0];
    check(cq_head[0] == cq_rel[0], "admin CQ holds consumed entries before the test");
    for (int i = 0; i < 3; i++) host_admin(OPC_AER, 0, 0, 0, 0, aer[i], 0);
    host_admin(OPC_IDENTIFY, 0, 32'h1, 0, ADMIN_BUF, id, 0);
    $display("[%0d] review_defer_unblocks: three AERs and an Identify on a 4-entry admin CQ", cycle);
    host_wait_cmd(id, 20000);
    check(id.state >= 3, "Identify did not complete behind three deferred AERs");
    check(id.seen_dw3[31:17] == ST_OK, $sformatf("Identify status 0x%0h", id.seen_dw3[31:17]));
    check(cq_rel[0] == rel0, "the host released an admin CQ slot during the test");
    check(u_fw.aer_tags.size() == 3, $sformatf("firmware holds %0d deferred AERs, 3 expected", u_fw.aer_tags.size()));
    $display("[%0d] review_defer_unblocks: Identify completed with no head doorbell", cycle);

    // Complete each deferred AER with an invalid doorbell
    cq_rel_mode[0] = 0;
    ring_cq(0);
    for (int i = 0; i < 3; i++) begin
      aer[i].check_dw0 = 1;
      aer[i].exp_dw0 = 32'h0001_0000;
      bar0_write(REG_DB + 8 * 9, i + 1);
      expect_bad_doorbell(0, 0, 9, i + 1, "SQ9 tail doorbell without SQ9");
    end
    for (int i = 0; i < 3; i++) host_wait_cmd(aer[i]);

    // Delete a credit-blocked I/O pair and recreate it
    create_pair(1, 2, 8, 1);
    cq_rel_mode[1] = 2;
    c1 = host_gen_io(1, 0, 0, 0);
    c2 = host_gen_io(1, 0, 0, 0);
    host_submit(c1);
    host_submit(c2);
    ring_sq(1);
    host_wait_cmd(c1);
    for (int i = 0; i < 100; i++) begin
      host_service();
      wait_cycles(4);
    end
    check(c2.state == 1 && !c2.ftl_seen, "second command fetched although its 2-entry CQ was full");
    $display("[%0d] review_defer_unblocks: deleting SQ1 and CQ1 while CQ1 is credit-blocked", cycle);
    host_delete_sq(1, st);
    check(st == ST_OK, $sformatf("delete SQ1 status 0x%0h", st));
    review_drop(c2);
    host_delete_cq(1, st);
    check(st == ST_OK, $sformatf("delete CQ1 status 0x%0h", st));
    host_create_cq(1, 2, 1, 1, st);
    check(st == ST_OK, $sformatf("recreate CQ1 status 0x%0h", st));
    host_create_sq(1, 8, 1, st);
    check(st == ST_OK, $sformatf("recreate SQ1 status 0x%0h", st));
    cq_rel_mode[1] = 0;
    for (int i = 0; i < 12; i++) begin
      tb_cmd c;
      while (!sq_has_room(1)) begin
        host_service();
        wait_cycles(4);
      end
      c = host_gen_io(1, pick_opcode(40, 30), 4096);
      host_submit(c);
    end
    host_wait_idle(40000);
    $display("[%0d] review_defer_unblocks: fetch resumed on the recreated pair", cycle);
  endtask

  // ---------------------------------------------------------------
  // review_sqhd_covers: a 2-entry SQ on a busy shared CQ, one command at a time
  // ---------------------------------------------------------------
  task automatic test_review_sqhd_covers();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    tb_cmd cur;
    int done;
    longint unsigned t_sub;
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 64, 1, 1, st);
    host_create_sq(1, 2, 1, st);
    check(st == ST_OK, "create the 2-entry SQ1");
    host_create_sq(2, 64, 1, st);
    check(st == ST_OK, "create SQ2 on the shared CQ1");
    ftl_done_lat_max = 0;
    bp_media_cmd = 100;
    cur = null;
    done = 0;
    t_sub = cycle;
    while (done < 200 && !stalled) begin
      int busy;
      host_service();

      // Keep SQ2 busy on the shared CQ
      busy = 0;
      foreach (key_out[k]) if (cmds[key_out[k]].sqid == 2) busy++;
      while (busy < 24 && sq_has_room(2)) begin
        tb_cmd c;
        c = host_gen_io(2, pick_opcode(35, 35), 4096);
        host_submit(c);
        busy++;
      end

      // Send one Flush at a time on SQ1
      if (cur != null && cur.state >= 3) begin
        check(sq_head[1] == cur.sq_abs + 1, $sformatf("SQ1 CID %0d at slot %0d: SQHD left the host head at %0d, %0d expected", cur.cid,
                                                    cur.sq_abs % 2, sq_head[1], cur.sq_abs + 1));
        check(sq_has_room(1), $sformatf("SQ1 looks full after its only command completed (head %0d, tail %0d)", sq_head[1],
                                        sq_tail[1]));
        done++;
        cur = null;
        if (done % 50 == 0) $display("[%0d] review_sqhd_covers: %0d single commands completed", cycle, done);
      end
      if (cur == null && done < 200) begin
        if (!sq_has_room(1)) begin
          fail("SQ1 has no room for the next single command");
          break;
        end
        cur = host_gen_io(1, 0, 0, 0);
        host_submit(cur);
        ring_sq(1);
        t_sub = cycle;
      end else if (cur != null && cycle > t_sub + 20000) begin
        fail($sformatf("SQ1 CID %0d not completed within 20,000 cycles", cur.cid));
        break;
      end
      wait_cycles($urandom_range(4, 1));
    end
    check(done == 200, $sformatf("%0d of 200 single commands completed", done));
    host_wait_idle();
  endtask

  // ---------------------------------------------------------------
  // review_bme_then_reset: bus mastering off between the two reads of a chunk, then CC.EN cleared
  // ---------------------------------------------------------------
  task automatic review_bme_monitor();
    /*verilator no_inline_task*/
    bit first;
    bit ar_old;
    bit aw_old;
    first = 1;
    ar_old = 0;
    aw_old = 0;
    while (review_bme_on) begin
      @(posedge clk);
      if (!bus_master_enable) begin
        // Let a request that was valid when the enable fell complete
        if (first) begin
          ar_old = m_axi_arvalid;
          aw_old = m_axi_awvalid;
          first = 0;
        end
        if (m_axi_arvalid && m_axi_arready) begin
          if (ar_old) ar_old = 0;
          else begin
            review_bme_bad++;
            fail($sformatf("AR 0x%0h ID %0d accepted while bus_master_enable is low", m_axi_araddr, m_axi_arid));
          end
        end
        if (m_axi_awvalid && m_axi_awready) begin
          if (aw_old) aw_old = 0;
          else begin
            review_bme_bad++;
            fail($sformatf("AW 0x%0h accepted while bus_master_enable is low", m_axi_awaddr));
          end
        end
      end
    end
  endtask

  task automatic test_review_bme_then_reset();
    /*verilator no_inline_task*/
    bit ok;
    u_h2m_mon.require_filler = 1;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 16, 16, 1);
    for (int round = 0; round < 3; round++) begin
      tb_cmd w;
      longint unsigned t0;
      longint unsigned t_fall;
      longint unsigned t_low;
      longint unsigned t_high;
      int beats_at_clear;
      w = new_cmd(1, 1);
      build_io(w, 4096, 'h800, 0);
      ref_media_predict(w);

      // Hold the media command so the data reads start on cue
      bp_media_cmd = 0;
      host_submit(w);
      ring_sq(1);
      t0 = cycle;
      while (!m_media_cmd_valid && cycle < t0 + 5000) @(posedge clk);
      check(m_media_cmd_valid, "the Write never reached the media command port");
      mem_ar_hold = 1;
      bp_media_cmd = 100;
      while (!(m_axi_arvalid && m_axi_arid == 2'd2) && cycle < t0 + 10000) @(posedge clk);
      check(m_axi_arvalid && m_axi_arid == 2'd2, "no data read for the Write");
      check(m_axi_araddr == w.pages[0] + 'h800, $sformatf("first data read at 0x%0h, expected 0x%0h", m_axi_araddr,
                                                            w.pages[0] + 'h800));

      // Drop bus mastering while the first read waits
      bus_master_enable <= 1'b0;
      mem_ar_hold = 0;
      t_fall = cycle;
      review_bme_bad = 0;
      review_bme_on = 1;
      fork
        review_bme_monitor();
      join_none
      $display("[%0d] review_bme_then_reset: round %0d, bus_master_enable low with the first of two reads pending", cycle, round);
      wait_cycles(300 + $urandom_range(300));
      check(u_mem.outstanding_rd2 == 0, "the first data read did not complete while bus_master_enable was low");
      beats_at_clear = w.h2m_beats;
      if (beats_at_clear > 0 && beats_at_clear < 128) cover_hit("bme_h2m_packet_half_sent");

      // Clear CC.EN with bus mastering still off
      bar0_write(REG_CC, 32'h0046_0000);
      t0 = cycle;
      review_wait_rdy_low(10000, t_low, t_high);
      check(t_low != 0, "CSTS.RDY did not fall within 10,000 cycles with bus_master_enable low");
      check(!u_ftl.h2m_active, "the H2M packet in progress was never finished");
      check(w.h2m_beats == 0 || w.h2m_beats == 128, $sformatf("H2M packet ended after %0d of 128 beats", w.h2m_beats));
      check(review_bme_bad == 0, $sformatf("%0d requests accepted while bus_master_enable was low", review_bme_bad));
      $display("[%0d] review_bme_then_reset: %0d beats sent before the clear, RDY fell %0d cycles after it", cycle, beats_at_clear,
               t_low - t0);
      review_bme_on = 0;
      wait_cycles(2);
      bus_master_enable <= 1'b1;
      host_drop_all();
      host_enable(8, 8, ok);
      if (!ok) return;
      create_pair(1, 16, 16, 1);
    end
    traffic(30, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // corner_shared_cq_full: four SQs on one 8-entry CQ, released by one doorbell
  // ---------------------------------------------------------------
  task automatic test_corner_shared_cq_full();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    longint unsigned t0;
    int waiting[5];
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 8, 1, 1, st);
    for (int q = 1; q <= 4; q++) begin
      host_create_sq(q, 16, 1, st);
      check(st == ST_OK, $sformatf("create SQ%0d on the shared CQ1", q));
    end
    cq_rel_mode[1] = 2;
    for (int q = 1; q <= 4; q++) begin
      for (int i = 0; i < 10; i++) begin
        tb_cmd c;
        c = host_gen_io(q, pick_opcode(35, 35), 4096);
        host_submit(c);
      end
      ring_sq(q);
    end
    t0 = cycle;
    while (cq_wr[1] < 7 && cycle < t0 + 20000) begin
      host_service();
      wait_cycles(4);
    end
    for (int i = 0; i < 150; i++) begin
      host_service();
      wait_cycles(4);
    end
    check(cq_wr[1] == 7 && cq_head[1] == 7, $sformatf("shared 8-entry CQ: %0d written, %0d consumed, 7 expected", cq_wr[1], cq_head[1]));
    for (int q = 1; q <= 4; q++) waiting[q] = 0;
    foreach (key_out[k]) waiting[cmds[key_out[k]].sqid]++;
    for (int q = 1; q <= 4; q++) check(waiting[q] > 0, $sformatf("SQ%0d has no command waiting behind the full CQ", q));
    $display("[%0d] corner_shared_cq_full: CQ1 full, waiting SQ1..4 = %0d %0d %0d %0d; one head doorbell", cycle, waiting[1],
             waiting[2], waiting[3], waiting[4]);
    ring_cq(1);
    cq_rel_mode[1] = 1;
    host_wait_idle(60000);
    check(cq_head[1] == 40, $sformatf("%0d of 40 entries consumed", cq_head[1]));
    for (int i = 0; i < cq_log_slot[1].size(); i++)
      check(cq_log_slot[1][i] == i % 8 && cq_log_p[1][i] == (((i / 8) % 2) == 0),
            $sformatf("entry %0d at slot %0d P %0d, expected slot %0d P %0d", i, cq_log_slot[1][i], cq_log_p[1][i], i % 8,
                      ((i / 8) % 2) == 0));
    traffic(80, 4096, 32);
  endtask

  // ---------------------------------------------------------------
  // corner_one_doorbell_ring: one doorbell fills a 1,024-entry SQ, one frees the CQ
  // ---------------------------------------------------------------
  task automatic test_corner_one_doorbell_ring();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 1024, 1, 1, st);
    check(st == ST_OK, "create a 1024-entry CQ");
    host_create_sq(1, 1024, 1, st);
    check(st == ST_OK, "create a 1024-entry SQ");
    cq_rel_mode[1] = 2;
    ftl_done_lat_max = 20;
    for (int pass = 0; pass < 2; pass++) begin
      longint unsigned base;
      longint unsigned t0;
      tb_cmd extra[$];
      base = cq_wr[1];
      for (int i = 0; i < 1023; i++) begin
        tb_cmd c;
        c = host_gen_io(1, 0, 0, 0);
        host_submit(c);
      end
      check(sq_tail[1] - sq_head[1] == 1023, $sformatf("SQ1 holds %0d entries, 1023 expected", sq_tail[1] - sq_head[1]));
      $display("[%0d] corner_one_doorbell_ring: pass %0d, one tail doorbell of %0d for 1023 entries", cycle, pass, sq_tail[1] % 1024);
      ring_sq(1);
      t0 = cycle;
      while (cq_wr[1] < base + 1023 && cycle < t0 + 300000 && !stalled) begin
        host_service();
        wait_cycles(8);
      end
      check(cq_wr[1] == base + 1023, $sformatf("%0d of 1023 completions written with no head doorbell", cq_wr[1] - base));

      // Check that a full ring takes no further entry
      for (int i = 0; i < 4; i++) begin
        tb_cmd c;
        c = host_gen_io(1, 0, 0, 0);
        host_submit(c);
        extra.push_back(c);
      end
      ring_sq(1);
      for (int i = 0; i < 200; i++) begin
        host_service();
        wait_cycles(5);
      end
      check(cq_wr[1] == base + 1023, "an entry was written to the full 1024-entry CQ");
      check(cq_head[1] - cq_rel[1] == 1023, $sformatf("%0d entries consumed and unreleased, 1023 expected", cq_head[1] - cq_rel[1]));
      $display("[%0d] corner_one_doorbell_ring: one head doorbell frees 1023 slots", cycle);
      ring_cq(1);
      foreach (extra[i]) host_wait_cmd(extra[i]);
      ring_cq(1);
    end
    check(cq_wr[1] == 2054, $sformatf("%0d entries written, 2054 expected", cq_wr[1]));
    cq_rel_mode[1] = 0;
    ftl_done_lat_max = 60;
    traffic(100, 4096, 64);
  endtask

  // ---------------------------------------------------------------
  // corner_recreate_stale: a pair recreated over a stale SQ and a stale CQ ring
  // ---------------------------------------------------------------
  function automatic int review_stale_p1(int qid, int size);
    int n;
    n = 0;
    for (int s = 0; s < size; s++) if (mem_rd32(cq_ring_addr(qid) + s * 16 + 12) & 32'h0001_0000) n++;
    return n;
  endfunction

  task automatic test_corner_recreate_stale();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    int lives[3];
    lives = '{12, 20, 12};
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 8, 8, 1);
    for (int life = 0; life < 3; life++) begin
      int stale;
      $display("[%0d] corner_recreate_stale: life %0d of the pair, %0d commands", cycle, life, lives[life]);
      for (int i = 0; i < lives[life]; i++) begin
        tb_cmd c;
        while (!sq_has_room(1)) begin
          host_service();
          wait_cycles(4);
        end
        c = host_gen_io(1, pick_opcode(35, 35), 4096);
        host_submit(c);
      end
      host_wait_idle();
      check(cq_wr[1] == lives[life], $sformatf("%0d entries written in this life, %0d expected", cq_wr[1], lives[life]));
      if (life == 2) break;
      host_delete_sq(1, st);
      check(st == ST_OK, $sformatf("delete SQ1 status 0x%0h", st));
      host_delete_cq(1, st);
      check(st == ST_OK, $sformatf("delete CQ1 status 0x%0h", st));

      // Recreate at the same addresses, leaving both rings as they are
      host_keep_cq_memory = 1;
      cq_poll_written_only[1] = 1;
      host_create_cq(1, 8, 1, 1, st);
      check(st == ST_OK, $sformatf("recreate CQ1 status 0x%0h", st));
      host_create_sq(1, 8, 1, st);
      check(st == ST_OK, $sformatf("recreate SQ1 status 0x%0h", st));
      host_keep_cq_memory = 0;
      stale = review_stale_p1(1, 8);
      check(stale > 0, "no stale entry with P = 1 left in the recreated CQ ring");
      $display("[%0d] corner_recreate_stale: recreated over %0d stale entries with P = 1, old SQ head at slot %0d", cycle, stale,
               lives[life] % 8);
    end
    cq_poll_written_only[1] = 0;
    traffic(40, 4096, 16);
  endtask

  // ---------------------------------------------------------------
  // corner_prp_pool: more list commands than pool slots, then 128 KiB back to back
  // ---------------------------------------------------------------
  task automatic test_corner_prp_pool();
    /*verilator no_inline_task*/
    bit ok;
    int max_at_ftl;
    tb_cmd batch[$];
    tb_cmd writes[$];
    longint unsigned t0;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);

    // Queue 24 list commands against 8 slots, with slow read streams
    bp_m2h = 40;
    ftl_done_lat_max = 1500;
    lat_rd_max = 100;
    for (int i = 0; i < 24; i++) begin
      tb_cmd c;
      c = new_cmd((i % 2) + 1, (i % 3 == 0) ? 1 : 2);
      build_io(c, 4096 * $urandom_range(12, 3), 4 * $urandom_range(1023), 8 * $urandom_range(511));
      ref_media_predict(c);
      check(!c.pre_fail && c.pages.size() > 2, "pool command does not need a PRP list");
      host_submit(c);
      batch.push_back(c);
    end
    $display("[%0d] corner_prp_pool: 24 commands with PRP lists at once", cycle);
    ring_all_sq();
    max_at_ftl = 0;
    t0 = cycle;
    while (n_outstanding > 0 && cycle < t0 + 300000 && !stalled) begin
      int at_ftl;
      int waiting;
      at_ftl = 0;
      waiting = 0;
      foreach (batch[i]) begin
        if (batch[i].ftl_seen && !batch[i].ftl_done) at_ftl++;
        if (!batch[i].ftl_seen) waiting++;
      end
      if (at_ftl > max_at_ftl) max_at_ftl = at_ftl;
      if (at_ftl >= 8 && waiting > 0) cover_hit("prp_pool_commands_waiting");
      host_service();
      wait_cycles(8);
    end
    foreach (batch[i]) check(batch[i].state >= 3, $sformatf("pool command SQ%0d CID %0d lost", batch[i].sqid, batch[i].cid));
    $display("[%0d] corner_prp_pool: all 24 completed, at most %0d at the FTL at once", cycle, max_at_ftl);

    // Run 128 KiB Reads and Writes back to back, with a longer stall limit because
    // interleaved 128 KiB Reads at the FTL all finish late
    stall_limit = 100000;
    bp_m2h = 100;
    bp_h2m = 100;
    bp_rvalid = 100;
    bp_arready = 100;
    bp_awready = 100;
    bp_wready = 100;
    ftl_done_lat_max = 0;
    lat_rd_max = 20;
    batch.delete();
    for (int i = 0; i < 16; i++) begin
      tb_cmd c;
      int loffs[4];
      loffs = '{0, 'hF00, 'hFF0, 'hFC0};
      c = new_cmd(1, (i % 2) ? 2 : 1);
      build_io(c, 131072, (i % 4 == 1) ? 'h204 : 0, loffs[i % 4]);
      ref_media_predict(c);
      host_submit(c);
      if (c.opcode == 1) writes.push_back(c);
    end
    $display("[%0d] corner_prp_pool: 16 commands of 128 KiB back to back", cycle);
    ring_sq(1);
    host_wait_idle();

    // Read the written blocks back through lists
    foreach (writes[i]) begin
      tb_cmd rd;
      rd = new_cmd(2, 2);
      build_io(rd, 131072, 0, 'h800);
      region_busy.delete(rd.region);
      rd.region = -1;
      rd.dw[10] = writes[i].dw[10];
      rd.dw[11] = writes[i].dw[11];
      ref_media_predict(rd);
      host_submit(rd);
    end
    host_wait_idle();
    bp_h2m = 70;
    bp_m2h = 80;
    bp_rvalid = 80;
    bp_arready = 70;
    bp_awready = 70;
    bp_wready = 80;
    ftl_done_lat_max = 60;
    lat_rd_max = 40;
    traffic(40, 131072, 32);
  endtask

  // ---------------------------------------------------------------
  // corner_cq_credit: 1,000 commands behind an unreaped 2-entry CQ
  // ---------------------------------------------------------------
  task automatic test_corner_cq_credit();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    int sent;
    int others;
    longint unsigned t0;
    tb_cmd admin_q[$];
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 2, 1, 1, st);
    host_create_sq(1, 1024, 1, st);
    check(st == ST_OK, "create the 1024-entry SQ1 on a 2-entry CQ");
    create_pair(2, 32, 64, 2);
    cq_rel_mode[1] = 2;
    for (int i = 0; i < 1000; i++) begin
      tb_cmd c;
      c = (i % 20 == 0) ? host_gen_io(1, 2, 4096, 0) : host_gen_io(1, 0, 0, 0);
      host_submit(c);
    end
    ring_sq(1);
    $display("[%0d] corner_cq_credit: 1000 commands on SQ1 behind its 2-entry CQ", cycle);

    // Run SQ2 and the admin queue while CQ1 stays full
    sq_live[1] = 0;
    sent = 0;
    t0 = cycle;
    while (sent < 200 && cycle < t0 + 200000 && !stalled) begin
      host_service();
      others = 0;
      foreach (key_out[k]) if (cmds[key_out[k]].sqid != 1) others++;
      if (others < 32 && sq_has_room(2)) begin
        tb_cmd c;
        c = host_gen_io(2, pick_opcode(45, 45), 8192);
        host_submit(c);
        sent++;
      end
      if (admin_q.size() > 0 && admin_q[0].state >= 3) void'(admin_q.pop_front());
      if (sent % 10 == 0 && admin_q.size() < 2 && sq_has_room(0)) begin
        tb_cmd a;
        host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a, 0);
        admin_q.push_back(a);
      end
      wait_cycles($urandom_range(6, 1));
    end
    do begin
      host_service();
      wait_cycles(4);
      others = 0;
      foreach (key_out[k]) if (cmds[key_out[k]].sqid != 1) others++;
    end while (others > 0 && cycle < t0 + 300000);
    check(others == 0, $sformatf("%0d commands of SQ2 and the admin queue left behind the full CQ1", others));
    check(cq_wr[1] == 1, $sformatf("2-entry CQ1 written %0d times with no release", cq_wr[1]));
    u_fw.busy_query = 1;
    while (u_fw.busy_query) @(posedge clk);
    check(u_fw.busy_value == 0, $sformatf("BUSY_TAGS %0d while only the full CQ1 has work, a full CQ holds no tag", u_fw.busy_value));
    $display("[%0d] corner_cq_credit: SQ2 and admin drained, CQ1 full, %0d tags busy; reaping CQ1", cycle, u_fw.busy_value);

    // Reap CQ1 so that SQ1 finishes
    sq_live[1] = 1;
    cq_rel_mode[1] = 0;
    host_wait_idle(400000);
    check(cq_wr[1] == 1000, $sformatf("CQ1 took %0d entries, 1000 expected", cq_wr[1]));
  endtask

  // ---------------------------------------------------------------
  // corner_arb_burst: arbitration burst 0 to 7 over four busy SQs
  // ---------------------------------------------------------------
  task automatic review_ar_monitor();
    /*verilator no_inline_task*/
    while (review_ar_on) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 2'd0) begin
        int q;
        q = -1;
        for (int s = 0; s < NUM_Q; s++)
          if (sq_live[s] && m_axi_araddr >= sq_base[s] && m_axi_araddr < sq_base[s] + sq_size[s] * 64) q = s;
        review_ar_sq.push_back(q);
        review_ar_n.push_back((m_axi_arlen + 1) / 2);
      end
    end
  endtask

  task automatic test_corner_arb_burst();
    /*verilator no_inline_task*/
    bit ok;
    int per_sq;
    per_sq = 40;
    start_models(8, 8, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) create_pair(q, 64, 64, q);
    for (int ab = 0; ab <= 7; ab++) begin
      int remaining[5];
      int limit;
      int run_q;
      int run_n;
      int runs;
      int longest;
      cfg_ab = ab;
      u_fw.reconfig_req = 1;
      while (u_fw.reconfig_req) @(posedge clk);

      // Ring the doorbells while bus mastering is off, so every SQ has work at once
      bus_master_enable <= 1'b0;
      wait_cycles(4);
      for (int q = 1; q <= 4; q++) begin
        for (int i = 0; i < per_sq; i++) begin
          tb_cmd c;
          c = host_gen_io(q, 0, 0, 0);
          host_submit(c);
        end
        ring_sq(q);
      end
      wait_cycles(100);
      review_ar_sq.delete();
      review_ar_n.delete();
      review_ar_on = 1;
      fork
        review_ar_monitor();
      join_none
      bus_master_enable <= 1'b1;
      host_wait_idle();
      review_ar_on = 0;
      wait_cycles(2);

      // Judge the fetch order from the ID 0 read addresses
      for (int q = 1; q <= 4; q++) remaining[q] = per_sq;
      limit = (ab == 7) ? 1 << 30 : 1 << ab;
      run_q = -1;
      run_n = 0;
      runs = 0;
      longest = 0;
      foreach (review_ar_sq[i]) begin
        int q;
        int n;
        bit all_busy;
        bit other_busy;
        q = review_ar_sq[i];
        n = review_ar_n[i];
        if (q < 1 || q > 4) begin
          fail($sformatf("AB %0d: SQ fetch read %0d names no busy SQ", ab, i));
          continue;
        end
        check(n >= 1 && n <= 4, $sformatf("AB %0d: fetch read of %0d entries", ab, n));
        all_busy = 1;
        other_busy = 0;
        for (int s = 1; s <= 4; s++) begin
          if (remaining[s] < 5) all_busy = 0;
          if (s != q && remaining[s] > 0) other_busy = 1;
        end
        // Exempt the first four reads, which may have been claimed before every doorbell landed
        if (i >= 4 && ab == 0 && all_busy)
          check(q == (review_ar_sq[i - 1] % 4) + 1,
                $sformatf("AB 0: fetch read %0d from SQ%0d after SQ%0d, round robin expected", i, q, review_ar_sq[i - 1]));
        if (q == run_q) run_n += n;
        else begin
          run_q = q;
          run_n = n;
          runs++;
        end
        if (run_n > longest) longest = run_n;
        if (i >= 4 && other_busy)
          check(run_n <= limit, $sformatf("AB %0d: SQ%0d kept for %0d commands while other SQs waited", ab, q, run_n));
        remaining[q] -= n;
      end
      for (int q = 1; q <= 4; q++) check(remaining[q] == 0, $sformatf("AB %0d: SQ%0d fetched %0d of %0d entries", ab, q, per_sq - remaining[q], per_sq));
      $display("[%0d] corner_arb_burst: AB %0d, %0d fetch reads in %0d runs, longest run %0d commands", cycle, ab,
               review_ar_sq.size(), runs, longest);
    end
    cfg_ab = 0;
  endtask

  task automatic run_review_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "review_early_write_done": test_review_early_write_done();
      "review_h2m_read_error":   test_review_h2m_read_error();
      "review_reset_waits_fw":   test_review_reset_waits_fw();
      "review_defer_unblocks":   test_review_defer_unblocks();
      "review_sqhd_covers":      test_review_sqhd_covers();
      "review_bme_then_reset":   test_review_bme_then_reset();
      "corner_shared_cq_full":   test_corner_shared_cq_full();
      "corner_one_doorbell_ring": test_corner_one_doorbell_ring();
      "corner_recreate_stale":   test_corner_recreate_stale();
      "corner_prp_pool":         test_corner_prp_pool();
      "corner_cq_credit":        test_corner_cq_credit();
      "corner_arb_burst":        test_corner_arb_burst();
      default: found = 1'b0;
    endcase
  endtask
