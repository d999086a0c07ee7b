  // Repair tests

  function automatic int count_taken(ref ftl_cmd cmds[$]);
    int n;
    n = 0;
    foreach (cmds[i]) if (cmds[i].state >= 2) n++;
    return n;
  endfunction

  // Take eight 4 KiB FUA Writes with their data held back and credits in hand
  task automatic hold_eight_fua(input int first_lpn, ref ftl_cmd held[$], output bit ok);
    longint unsigned t0;
    u_media.h2m_hold = 1;
    for (int i = 0; i < 8; i++)
      held.push_back(write_lba(longint'(first_lpn + 3 * i) << (12 - cfg_lbads), sectors_per_unit() - 1, 1));
    t0 = cycle;
    while ((count_taken(held) < 8 || u_media.credits < 9) && cycle < t0 + 20000) @(posedge clk);
    ok = count_taken(held) == 8 && u_media.credits >= 9;
    check(count_taken(held) == 8, $sformatf("%0d of 8 FUA Writes taken with their data held back", count_taken(held)));
    check(u_media.credits >= 9, $sformatf("%0d credits granted with eight Writes waiting for data", u_media.credits));
    $display("[%0d] eight FUA Writes taken, none of their data sent, %0d credits in hand", cycle, u_media.credits);
  endtask

  // Wait for every command, and end the test at once on a hang. With stop_on_stall an H2M stall
  // ends it too, because the stall has already failed it and the wait would only fill the log.
  task automatic wait_all(input int limit, input bit stop_on_stall = 0);
    longint unsigned t0;
    t0 = cycle;
    while (n_done + u_media.n_dropped < n_submitted && cycle < t0 + limit &&
           !(stop_on_stall && u_media.stat_h2m_stalls > 0))
      @(posedge clk);
    if (stop_on_stall && u_media.stat_h2m_stalls > 0) begin
      fail("H2M stalled, so the test ends");
      dump_state();
      report();
    end
    if (n_done + u_media.n_dropped < n_submitted) begin
      fail($sformatf("%0d of %0d commands have no done after %0d cycles", n_submitted - n_done - u_media.n_dropped,
                     n_submitted, limit));
      dump_state();
      report();
    end
    wait_cycles(2);
  endtask

  // Wait while commands keep completing. After an H2M stall a shorter silence ends the test, because
  // the stall has already failed it and a hang would only fill the log.
  task automatic wait_progress(input int limit, input int max_out);
    longint unsigned last;
    int seen;
    last = cycle;
    seen = n_done + u_media.n_dropped;
    while (u_media.outstanding() > max_out) begin
      @(posedge clk);
      if (n_done + u_media.n_dropped != seen) begin
        seen = n_done + u_media.n_dropped;
        last = cycle;
      end
      if (cycle > last + (u_media.stat_h2m_stalls > 0 ? 50000 : limit)) begin
        fail($sformatf("no done for %0d cycles with %0d commands outstanding", cycle - last, u_media.outstanding()));
        dump_state();
        report();
      end
    end
  endtask

  // Cycle the first done of a group was offered, or the largest value if none was
  function automatic longint unsigned first_done_offer(ref ftl_cmd cmds[$]);
    longint unsigned first;
    first = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (cmds[i])
      if (u_media.done_offered_at.exists(cmds[i].serial) && u_media.done_offered_at[cmds[i].serial] < first)
        first = u_media.done_offered_at[cmds[i].serial];
    return first;
  endfunction

  // A Flush or FUA Write offered while eight wait for their data waits on the port, and is taken by the
  // cycle the first done of the eight is offered
  task automatic check_waits_for_room(input ftl_cmd c, ref ftl_cmd held[$], input string what);
    longint unsigned first;
    first = first_done_offer(held);
    check(c.state >= 2 && c.accept_cycle <= first,
          $sformatf("%s taken at cycle %0d, the first done of the eight offered at cycle %0d", what, c.accept_cycle, first));
  endtask

  // Read back single units
  task automatic read_lpns(input int lpns[$]);
    foreach (lpns[i]) void'(read_lba(longint'(lpns[i]) << (12 - cfg_lbads), sectors_per_unit() - 1));
    wait_all(200000);
  endtask

  // ---------------------------------------------------------------
  // fua_ninth: a ninth FUA Write whose chunk starts ahead of the eight aborts_before it
  // ---------------------------------------------------------------
  task automatic test_fua_ninth();
    bit ok;
    ftl_cmd held[$];
    ftl_cmd ninth;
    int lpns[$];
    longint unsigned t0;
    cfg_lbads = 12;
    bring_up(ok);
    if (!ok) return;
    u_media.h2m_order = 1;
    hold_eight_fua(100, held, ok);
    if (!ok) return;

    // Offer the ninth and start its chunk first if it is taken
    ninth = write_lba(200, 0, 1);
    t0 = cycle;
    while (ninth.state < 2 && cycle < t0 + 2000) @(posedge clk);
    if (ninth.state >= 2) begin
      fail($sformatf("ninth FUA Write taken at cycle %0d while eight FUA Writes wait for their data", ninth.accept_cycle));
      $display("[%0d] fua_ninth: ninth FUA Write taken as tag %0d, starting its chunk first", cycle, ninth.tag);
      u_media.h2m_allow_tag = ninth.tag;
      t0 = cycle;
      while (ninth.next_chunk == 0 && cycle < t0 + 2000) @(posedge clk);
      check(ninth.next_chunk == 1, "the ninth Write's chunk did not start on a credit in hand");
      wait_cycles(400);
      cover_hit("fua_ninth_chunk_first");
    end else begin
      $display("[%0d] fua_ninth: ninth FUA Write still offered after 2000 cycles", cycle);
      cover_hit("fua_ninth_held_at_port");
    end

    // Release the data of every Write, newest first
    u_media.h2m_allow_tag = -1;
    u_media.h2m_hold = 0;
    wait_all(100000);
    foreach (held[i]) check(held[i].state == 3 && held[i].status == ST_OK,
                            $sformatf("FUA Write of LBA %0d has no good done", held[i].slba));
    check(ninth.state == 3 && ninth.status == ST_OK, "the ninth FUA Write has no good done");
    if (cover_count.exists("fua_ninth_held_at_port")) check_waits_for_room(ninth, held, "ninth FUA Write");
    $display("[%0d] fua_ninth: nine FUA Writes done, at most %0d Flush or FUA commands in flight at the port", cycle,
             u_media.fua_flush_open_max);

    // Read the nine units back
    foreach (held[i]) lpns.push_back(int'(first_unit(held[i])));
    lpns.push_back(200);
    read_lpns(lpns);
    quiesce_and_audit("after nine FUA Writes");
  endtask

  // ---------------------------------------------------------------
  // fua_bound: eight Flush or FUA commands in flight while more are offered
  // ---------------------------------------------------------------
  task automatic test_fua_bound();
    bit ok;
    ftl_cmd held[$];
    ftl_cmd plain[$];
    ftl_cmd waiting[$];
    int lpns[$];
    longint unsigned t0;
    cfg_lbads = 12;
    bring_up(ok);
    if (!ok) return;
    hold_eight_fua(300, held, ok);
    if (!ok) return;

    // Offer Writes and Reads, which are taken as usual
    for (int i = 0; i < 3; i++) begin
      plain.push_back(write_lba(410 + i, 0, 0));
      plain.push_back(read_lba(420 + i, 0));
    end
    t0 = cycle;
    while (count_taken(plain) < plain.size() && cycle < t0 + 3000) @(posedge clk);
    check(count_taken(plain) == plain.size(),
          $sformatf("%0d of %0d Writes and Reads taken while eight FUA Writes wait for their data", count_taken(plain),
                    plain.size()));

    // Offer Flushes and FUA Writes, which must wait on the port
    for (int i = 0; i < 3; i++) begin
      waiting.push_back(flush_cmd());
      waiting.push_back(write_lba(400 + i, 0, 1));
    end
    wait_cycles(3000);
    check(count_taken(waiting) == 0,
          $sformatf("%0d Flush or FUA commands taken while eight FUA Writes wait for their data", count_taken(waiting)));
    $display("[%0d] fua_bound: %0d of %0d Writes and Reads and %0d of %0d Flush or FUA commands taken behind the eight",
             cycle, count_taken(plain), plain.size(), count_taken(waiting), waiting.size());

    // Release the held Writes one at a time
    foreach (held[i]) begin
      u_media.h2m_allow_tag = held[i].tag;
      wait_cmd(held[i], 100000);
      if (held[i].state != 3) begin
        dump_state();
        report();
      end
      check(held[i].status == ST_OK, $sformatf("FUA Write of LBA %0d done with 0x%0h", held[i].slba, held[i].status));
      if (i == 0) check_waits_for_room(waiting[0], held, "Flush offered behind eight FUA Writes");
      $display("[%0d] fua_bound: held Write %0d done, %0d of %0d Flush or FUA commands taken behind the eight", cycle, i,
               count_taken(waiting), waiting.size());
    end
    u_media.h2m_allow_tag = -1;
    u_media.h2m_hold = 0;
    wait_all(100000);
    foreach (plain[i]) check(plain[i].state == 3, $sformatf("command %0d offered beside the eight has no done", i));
    foreach (waiting[i]) check(waiting[i].state == 3, $sformatf("command %0d offered behind the eight has no done", i));
    $display("[%0d] fua_bound: at most %0d Flush or FUA commands in flight at the port", cycle,
             u_media.fua_flush_open_max);
    cover_hit("eight_flush_fua_in_flight");

    foreach (held[i]) lpns.push_back(int'(first_unit(held[i])));
    for (int i = 0; i < 3; i++) begin
      lpns.push_back(400 + i);
      lpns.push_back(410 + i);
    end
    read_lpns(lpns);
    quiesce_and_audit("after eight Flush or FUA commands");
  endtask

  // Random Reads, Writes, FUA Writes and Flushes, heavy on FUA
  task automatic fua_traffic(input int ncmd, input int max_bytes, input int max_out);
    int sent;
    sent = 0;
    while (sent < ncmd) begin
      while (u_media.outstanding() < max_out && sent < ncmd) begin
        int r;
        int nsect;
        longint unsigned slba;
        r = $urandom_range(99);
        nsect = rand_len_sectors(max_bytes);
        slba = $urandom_range(int'(capacity_lbas() - nsect));
        if ($urandom_range(1)) slba = slba - (slba % sectors_per_unit());
        if (r < 15) void'(read_lba(slba, nsect - 1));
        else if (r < 50) void'(write_lba(slba, nsect - 1, 0));
        else if (r < 85) void'(write_lba(slba, nsect - 1, 1));
        else void'(flush_cmd());
        sent++;
      end
      wait_cycles($urandom_range(8, 1));
      wait_progress(1000000, max_out - 1);
      if (sent % 100 == 0)
        $display("[%0d] fua_random: %0d submitted, %0d done, %0d Flush or FUA in flight (most %0d)", cycle, sent,
                 n_done, u_media.fua_flush_open, u_media.fua_flush_open_max);
    end
    wait_progress(1000000, 0);
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------
  // fua_random: FUA-heavy traffic with GC, chunks started in any order
  // ---------------------------------------------------------------
  task automatic test_fua_random();
    bit ok;
    int ncmd;
    cfg_lbads = ($urandom_range(1) == 0) ? 9 : 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 32;
    cfg_capacity_units = 1280;
    flash_t_prog_min = 1000;
    flash_t_prog_max = 3000;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 400;
    preload_lpns = cfg_capacity_units * 3 / 4;
    bring_up(ok);
    if (!ok) return;
    u_media.h2m_order = 2;
    $display("[%0d] fua_random: LBADS %0d, two rounds of %0d commands", cycle, cfg_lbads, ncmd);
    for (int round = 0; round < 2; round++) begin
      fua_traffic(ncmd, 32768, 40);
      quiesce_and_audit($sformatf("after round %0d", round));
    end
    $display("[%0d] fua_random: at most %0d Flush or FUA commands in flight, %0d erases", cycle,
             u_media.fua_flush_open_max, stat_erases);
    check(u_media.fua_flush_open_max >= 8,
          $sformatf("never eight Flush or FUA commands in flight (most %0d)", u_media.fua_flush_open_max));
    check(stat_erases > 0, "GC collected no superblock");
  endtask

  // Raise the abort request at a cycle and wait for the whole handshake
  task automatic abort_at(input longint unsigned when, output bit ok);
    int aborts_before;
    longint unsigned t0;
    aborts_before = u_media.stat_aborts;
    u_media.abort_cycle = when;
    t0 = cycle;
    while (u_media.stat_aborts == aborts_before && cycle < t0 + 100000) @(posedge clk);
    while (!u_media.abort_req && cycle < t0 + 100000) @(posedge clk);
    u_media.done_block = 0;
    while (u_media.abort_on && cycle < t0 + 100000) @(posedge clk);
    ok = u_media.stat_aborts > aborts_before && !u_media.abort_on;
    check(ok, "abort handshake did not finish");
  endtask

  // ---------------------------------------------------------------
  // abort_done: an abort whose request rises with a Read's done
  // ---------------------------------------------------------------
  task automatic test_abort_done();
    bit ok;
    int offsets;
    int lpns[$];
    cfg_lbads = 12;
    bring_up(ok);
    if (!ok) return;
    bp_m2h_ready = 100;
    if (!$value$plusargs("OFFSETS=%d", offsets)) offsets = 24;
    fill_units(0, 8);
    read_units(0, 8);

    // Sweep the request over the cycles after a short Read's last M2H beat
    for (int kind = 0; kind < 3; kind++) begin
      int lpn;
      lpn = (kind == 0) ? 2 : (kind == 1) ? 600 : 5;
      if (kind == 2) quiesce();
      // On the last Read kind the block also waits a while before it takes a done
      u_media.abort_done_wait = (kind == 2) ? 12 : 1;
      for (int offset = 1; offset <= offsets; offset++) begin
        ftl_cmd c;
        int together;
        longint unsigned t0;
        together = u_media.stat_abort_with_done;
        u_media.done_block = 1;
        c = read_lba(lpn, 0);
        t0 = cycle;
        while (c.chunks_seen < c.nchunks && cycle < t0 + 50000) @(posedge clk);
        check(c.chunks_seen == c.nchunks, $sformatf("Read of LPN %0d sent %0d of its chunks", lpn, c.chunks_seen));
        abort_at(c.last_m2h_cycle + offset > cycle ? c.last_m2h_cycle + offset : cycle + 1, ok);
        if (!ok) return;
        check(c.state == 4, $sformatf("Read of LPN %0d in state %0d after the abort, expected dropped", lpn, c.state));
        if (verbose || u_media.stat_abort_with_done > together)
          $display("[%0d] abort_done: LPN %0d, request %0d cycles after the last beat%s", cycle, lpn, offset,
                   u_media.stat_abort_with_done > together ? ", rose with the done" : "");
      end
    end
    u_media.abort_done_wait = 1;
    $display("[%0d] abort_done: %0d aborts, %0d with the request and a done rising together, %0d with a done already offered, %0d dones raised during an abort, %0d dones discarded",
             cycle, u_media.stat_aborts, u_media.stat_abort_with_done, u_media.stat_abort_done_early,
             u_media.stat_abort_done_after, u_media.stat_abort_dones);
    check(u_media.stat_abort_with_done > 0, "no abort request rose in the cycle a done rose");
    if (u_media.stat_abort_with_done > 0) cover_hit("abort_with_done");

    // Hold a command at the port with PAUSE, then abort: it is taken and dropped with no done
    begin
      ftl_cmd c;
      longint unsigned t0;
      u_fw.reg_write(REG_CTRL, 3);
      wait_cycles(20);
      c = read_lba(1, 0);
      t0 = cycle;
      while (!(u_media.cmd_valid && c.state == 1) && cycle < t0 + 2000) @(posedge clk);
      wait_cycles(8);
      check(c.state == 1, $sformatf("Read in state %0d aborts_before the abort, expected still offered under PAUSE", c.state));
      abort_at(cycle + 2, ok);
      if (!ok) return;
      check(c.state == 4, $sformatf("Read offered at the abort in state %0d, expected taken and dropped", c.state));
      check(u_media.stat_abort_taken > 0, "no command was taken during an abort");
      u_fw.reg_write(REG_CTRL, 1);
    end

    // Abort Writes with packets under way. Units a dropped Write already wrote to the map stay, so the
    // counter of host units written may rise by up to the dropped Writes' units.
    begin
      ftl_cmd w[$];
      longint unsigned beats;
      longint unsigned t0;
      bit [63:0] written_before;
      bit [63:0] written_after;
      int dropped_units;
      longint unsigned good_before;
      longint unsigned good_units;
      longint unsigned delta;
      wait_all(50000);
      fw_pause(1, ok);
      u_fw.reg_read64(REG_CNT_HOST_WR, written_before);
      fw_pause(0, ok);
      good_before = stat_host_units_written;
      beats = u_media.stat_h2m_beats;
      for (int i = 0; i < 6; i++) w.push_back(write_lba(32 + 8 * i, 3));
      t0 = cycle;
      while (u_media.stat_h2m_beats < beats + 300 && cycle < t0 + 50000) @(posedge clk);
      abort_at(cycle + 1, ok);
      if (!ok) return;
      wait_all(50000);
      fw_pause(1, ok);
      check(ok, "FTL did not reach paused and idle after the Writes were aborted");
      u_fw.reg_read64(REG_CNT_HOST_WR, written_after);
      fw_pause(0, ok);
      dropped_units = 0;
      foreach (w[i]) if (w[i].state == 4) dropped_units += w[i].nchunks;
      $display("[%0d] abort_done: Writes aborted after %0d H2M beats, %0d of their units dropped, %0d written", cycle,
               u_media.stat_h2m_beats - beats, dropped_units, written_after - written_before);
      delta = written_after - written_before;
      good_units = stat_host_units_written - good_before;
      check(written_after >= written_before && delta >= good_units && delta <= good_units + dropped_units,
            $sformatf("CNT_HOST_WRITE rose by %0d, with %0d units of good Writes and %0d of dropped ones", delta,
                      good_units, dropped_units));
      stat_host_units_written += delta - good_units;
    end

    // Commands after the aborts see the right data
    fill_units(8, 8);
    for (int i = 0; i < 16; i++) lpns.push_back(i);
    for (int i = 0; i < 6; i++) for (int u = 0; u < 4; u++) lpns.push_back(32 + 8 * i + u);
    read_lpns(lpns);
    quiesce_and_audit("after aborts");
    read_lpns(lpns);
  endtask

  task automatic run_repair_test(input string name);
    case (name)
      "fua_ninth":        test_fua_ninth();
      "fua_bound":        test_fua_bound();
      "fua_random":       test_fua_random();
      "abort_done":       test_abort_done();
      default:            run_store_test(name);
    endcase
  endtask
