// Directed and random tests, included in the testbench top

  // Latest programmed data copy of an LPN, or -1
  function automatic longint latest_copy(int lpn);
    longint unsigned best;
    bit found;
    found = 0;
    if (!lpn_copies.exists(lpn)) return -1;
    for (int i = 0; i < lpn_copies[lpn].size(); i++) begin
      longint unsigned p;
      p = lpn_copies[lpn][i];
      if (unit_programmed(p) && meta_name(nand_meta[p]) == lpn && meta_kind(nand_meta[p]) == KIND_DATA) begin
        if (!found || nand_prog_cycle[p] >= nand_prog_cycle[best]) best = p;
        found = 1;
      end
    end
    return found ? longint'(best) : -1;
  endfunction

  // LPNs whose latest copy sits in a superblock
  function automatic void lpns_in_sb(int sb, ref int lpns[$]);
    lpns.delete();
    foreach (lpn_copies[lpn]) begin
      longint p;
      p = latest_copy(lpn);
      if (p >= 0 && ppn_sb(p) == sb) lpns.push_back(lpn);
    end
  endfunction

  // Whether every page of a superblock is programmed on every good die
  function automatic bit sb_full_on_flash(int sb);
    for (int d = 0; d < cfg_dies; d++) begin
      if (die_bad(d, sb)) continue;
      if (!nand_next_page.exists(block_key(sb, d)) || nand_next_page[block_key(sb, d)] != cfg_pages) return 0;
    end
    return 1;
  endfunction

  // Commands of one opcode on an LPN accepted before a cycle and done after it
  function automatic int cmds_across(int opcode, int lpn, longint unsigned when);
    int n;
    n = 0;
    foreach (cmd_log[i]) begin
      ftl_cmd c;
      c = cmd_log[i];
      if (c.opcode == opcode && c.state == 3 && first_unit(c) <= lpn && first_unit(c) + c.nchunks > lpn &&
          c.accept_cycle < when && c.done_cycle > when)
        n++;
    end
    return n;
  endfunction

  // Commands of one opcode on an LPN accepted inside a window
  function automatic int cmds_inside(int opcode, int lpn, longint unsigned from, longint unsigned upto);
    int n;
    n = 0;
    foreach (cmd_log[i]) begin
      ftl_cmd c;
      c = cmd_log[i];
      if (c.opcode == opcode && first_unit(c) <= lpn && first_unit(c) + c.nchunks > lpn &&
          c.accept_cycle > from && c.accept_cycle < upto)
        n++;
    end
    return n;
  endfunction

  // Write every unit of an LPN range once, in order, in 4 KiB commands
  task automatic fill_units(input int first_lpn, input int count, input int max_out = 32);
    for (int u = 0; u < count; u++) begin
      while (u_media.outstanding() >= max_out) @(posedge clk);
      void'(write_lba(longint'(first_lpn + u) << (12 - cfg_lbads), sectors_per_unit() - 1));
    end
    wait_idle();
  endtask

  // Read an LPN range back in 4 KiB commands
  task automatic read_units(input int first_lpn, input int count, input int max_out = 32);
    for (int u = 0; u < count; u++) begin
      while (u_media.outstanding() >= max_out) @(posedge clk);
      void'(read_lba(longint'(first_lpn + u) << (12 - cfg_lbads), sectors_per_unit() - 1));
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------
  // lba_format: Reads and Writes of every size in one LBA format
  // ---------------------------------------------------------------
  task automatic test_lba_format(input int lbads);
    bit ok;
    cfg_lbads = lbads;
    bring_up(ok);
    if (!ok) return;
    $display("[%0d] lba_format: LBADS %0d, %0d LBAs", cycle, lbads, capacity_lbas());
    fill_units(0, 64);
    read_units(0, 64);
    random_traffic(300, 131072, 45, 45, 0, capacity_lbas() / 4, 16);
    quiesce_and_audit("after random traffic");
    read_units(0, 64);
  endtask

  // ---------------------------------------------------------------
  // partial_offsets: a partial Write at every sector offset and length
  // ---------------------------------------------------------------
  task automatic test_partial_offsets();
    bit ok;
    int lpn;
    cfg_lbads = 9;
    bring_up(ok);
    if (!ok) return;
    // Old copy on flash for the first half, unmapped for the second
    fill_units(0, 36);
    quiesce();
    lpn = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int off = 0; off < 8; off++) begin
        for (int n = 1; off + n <= 8; n++) begin
          int base;
          base = (pass == 0) ? lpn : 64 + lpn;
          while (u_media.outstanding() >= 24) @(posedge clk);
          void'(write_lba(longint'(base) * 8 + off, n - 1));
          lpn++;
        end
      end
      lpn = 0;
    end
    wait_idle();
    cover_hit("partial_offsets_written");
    read_units(0, 36);
    read_units(64, 36);
    quiesce_and_audit("after partial Writes");
    read_units(0, 36);
    read_units(64, 36);
  endtask

  // ---------------------------------------------------------------
  // partial_pair: two partial Writes to disjoint sectors of one unit in flight
  // ---------------------------------------------------------------
  task automatic test_partial_pair();
    bit ok;
    cfg_lbads = 9;
    bring_up(ok);
    if (!ok) return;
    fill_units(0, 16);
    for (int round = 0; round < 3; round++) begin
      for (int u = 0; u < 32; u++) begin
        int split;
        split = $urandom_range(7, 1);
        while (u_media.outstanding() >= 24) @(posedge clk);
        void'(write_lba(longint'(u) * 8, split - 1));
        void'(write_lba(longint'(u) * 8 + split, 8 - split - 1));
      end
      wait_idle();
      read_units(0, 32);
      if (round == 1) quiesce_and_audit("after paired partial Writes");
    end
    cover_hit("partial_pair_rounds");
    quiesce_and_audit("at the end");
  endtask

  // ---------------------------------------------------------------
  // read_buffer: Reads of data still in the buffer and of pages being programmed
  // ---------------------------------------------------------------
  task automatic test_read_buffer();
    bit ok;
    longint unsigned reads_before;
    cfg_lbads = 12;
    flash_t_prog_min = 6000;
    flash_t_prog_max = 8000;
    bring_up(ok);
    if (!ok) return;
    for (int round = 0; round < 4; round++) begin
      ftl_cmd w[$];
      reads_before = u_nand.stat_unit_reads;
      for (int u = 0; u < 12; u++) w.push_back(write_lba(round * 64 + u, 0));
      foreach (w[i]) wait_cmd(w[i]);
      // read back at once while the pages sit in slots or are being programmed
      for (int u = 0; u < 12; u++) void'(read_lba(round * 64 + u, 0));
      wait_idle();
      $display("[%0d] read_buffer: round %0d, %0d flash unit reads for 12 buffered Reads", cycle, round,
               u_nand.stat_unit_reads - reads_before);
      check(u_nand.stat_unit_reads == reads_before,
            $sformatf("Reads of units whose pages were not yet programmed read flash %0d times", u_nand.stat_unit_reads - reads_before));
      cover_hit("reads_served_from_buffer");
    end
    quiesce_and_audit("after buffered Reads");
    for (int round = 0; round < 4; round++) read_units(round * 64, 12);
  endtask

  // ---------------------------------------------------------------
  // flush_half: a Flush with a half-filled page
  // ---------------------------------------------------------------
  task automatic test_flush_half();
    bit ok;
    ftl_cmd f;
    longint unsigned pads_before;
    cfg_lbads = 12;
    cfg_idle_timer = 60000;
    bring_up(ok);
    if (!ok) return;
    for (int round = 0; round < 6; round++) begin
      pads_before = stat_units_pad;
      for (int u = 0; u < 2 + round % 2; u++) void'(write_lba(round * 16 + u, 0));
      wait_idle();
      f = flush_cmd();
      wait_cmd(f);
      check(f.status == ST_OK, $sformatf("Flush status 0x%0h", f.status));
      check(stat_units_pad > pads_before, $sformatf("Flush of a half-filled page programmed no pad unit (round %0d)", round));
    end
    quiesce_and_audit("after Flushes");
    for (int round = 0; round < 6; round++) read_units(round * 16, 4);
  endtask

  // ---------------------------------------------------------------
  // fua: Writes with FUA of every size
  // ---------------------------------------------------------------
  task automatic test_fua();
    bit ok;
    cfg_lbads = 9;
    cfg_idle_timer = 60000;
    bring_up(ok);
    if (!ok) return;
    for (int i = 0; i < 40; i++) begin
      int nsect;
      longint unsigned slba;
      nsect = $urandom_range(256, 1);
      slba = $urandom_range(8000);
      while (u_media.outstanding() >= 8) @(posedge clk);
      void'(write_lba(slba, nsect - 1, 1));
      if (i % 3 == 0) void'(write_lba(slba + 4096, 7, 0));
    end
    wait_idle();
    check(cover_count.exists("fua_write_durable") && cover_count["fua_write_durable"] >= 40,
          "not every FUA Write was checked for durability");
    quiesce_and_audit("after FUA Writes");
  endtask

  // ---------------------------------------------------------------
  // idle_pad: the idle timer pads and programs an open page
  // ---------------------------------------------------------------
  task automatic test_idle_pad();
    bit ok;
    cfg_lbads = 12;
    cfg_idle_timer = 3000;
    bring_up(ok);
    if (!ok) return;
    for (int round = 0; round < 4; round++) begin
      ftl_cmd w;
      int bad_lpn;
      longint unsigned pads_before;
      pads_before = stat_units_pad;
      w = write_lba(round * 32, 0);
      wait_cmd(w);
      wait_cycles(cfg_idle_timer * 3 + 4000);
      ok = write_durable(w, ev_now, bad_lpn);
      check(ok, $sformatf("unit of LPN %0d not programmed %0d cycles after its Write with the host idle", bad_lpn,
                          cfg_idle_timer * 3 + 4000));
      check(stat_units_pad > pads_before, "idle timer programmed no pad unit");
    end
    cover_hit("idle_timer_pad");
    quiesce_and_audit("after idle padding");
  endtask

  // ---------------------------------------------------------------
  // unmapped: Reads of LBAs never written return zeros
  // ---------------------------------------------------------------
  task automatic test_unmapped();
    bit ok;
    cfg_lbads = 9;
    bring_up(ok);
    if (!ok) return;
    for (int i = 0; i < 40; i++) void'(read_lba($urandom_range(capacity_lbas() - 256), $urandom_range(255)));
    wait_idle();
    for (int u = 0; u < 16; u += 2) void'(write_lba(longint'(u) * 8 + 2, 3));
    wait_idle();
    read_units(0, 16);
    for (int i = 0; i < 20; i++) void'(read_lba(capacity_lbas() - 1 - $urandom_range(64), 0));
    wait_idle();
    check(cover_count.exists("read_unmapped_zeros"), "no Read returned zeros");
    quiesce_and_audit("after unmapped Reads");
  endtask

  // ---------------------------------------------------------------
  // small_cache: a few frames with misses, write-backs, loads and map GC
  // ---------------------------------------------------------------
  task automatic test_small_cache();
    bit ok;
    int segments;
    cfg_lbads = 9;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 24;
    cfg_capacity_units = 6 * MAP_ENTRIES_PER_SEGMENT;
    cfg_frames = 2;
    // The reserve covers a victim's relocation and a write-back, padded to a page, for each of its units
    cfg_wm_reserve = 5;
    cfg_wm_urgent = 7;
    cfg_wm_start = 8;
    cfg_wm_stop = 10;
    bring_up(ok);
    if (!ok) return;
    segments = cfg_capacity_units / MAP_ENTRIES_PER_SEGMENT;
    for (int i = 0; i < 2400; i++) begin
      int seg;
      longint unsigned slba;
      seg = $urandom_range(segments - 1);
      slba = (longint'(seg) * MAP_ENTRIES_PER_SEGMENT + $urandom_range(63)) * 8 + $urandom_range(7);
      while (u_media.outstanding() >= 16) @(posedge clk);
      if ($urandom_range(2) == 0) void'(read_lba(slba, 0));
      else void'(write_lba(slba, $urandom_range(7 - int'(slba % 8))));
      if (i % 800 == 799) begin
        wait_idle();
        quiesce_and_audit($sformatf("after %0d commands", i + 1));
      end
    end
    wait_idle();
    $display("[%0d] small_cache: map units programmed %0d, segment loads %0d, map superblock erases %0d", cycle,
             stat_units_map, u_nand.stat_map_unit_reads, u_nand.stat_map_block_erases);
    check(stat_units_map > 0, "no map unit was ever written back");
    check(u_nand.stat_map_unit_reads > 0, "no segment was ever loaded from flash");
    check(u_nand.stat_map_block_erases > 0, "no map superblock was collected");
    quiesce_and_audit("at the end");
  endtask

  // ---------------------------------------------------------------
  // gc_overwrite: the host overwrites units while GC relocates them
  // ---------------------------------------------------------------
  task automatic test_gc_overwrite();
    bit ok;
    int units;
    int named;
    int overwritten;
    longint unsigned named_at;
    cfg_lbads = 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 24;
    cfg_capacity_units = 1024;
    units = cfg_capacity_units * 3 / 4;
    preload_lpns = units;
    bring_up(ok);
    if (!ok) return;
    named = 0;
    overwritten = 0;
    for (int round = 0; round < 6; round++) begin
      int lpns[$];
      int victim;
      victim = -1;
      // Name a full superblock holding valid units and hammer its LPNs while GC moves them
      for (int sb = cfg_superblocks - 1; sb >= 0 && victim < 0; sb--) begin
        lpns_in_sb(sb, lpns);
        if (lpns.size() > 8 && sb_full_on_flash(sb)) victim = sb;
      end
      if (victim >= 0) begin
        fw_name_victim(victim);
        named++;
        named_at = cycle;
      end
      for (int i = 0; i < 400; i++) begin
        int lpn;
        while (u_media.outstanding() >= 24) @(posedge clk);
        if (lpns.size() > 0 && $urandom_range(1)) lpn = lpns[$urandom_range(lpns.size() - 1)];
        else lpn = $urandom_range(units - 1);
        if ($urandom_range(3) == 0) void'(read_lba(lpn, 0));
        else void'(write_lba(lpn, 0));
      end
      wait_idle();
      quiesce_and_audit($sformatf("after GC round %0d", round));
      if (victim >= 0 && nand_erase_cycle.exists(block_key(victim, 0)) && nand_erase_cycle[block_key(victim, 0)] > named_at) begin
        int raced;
        raced = 0;
        foreach (lpns[i]) raced += cmds_inside(OPC_WRITE, lpns[i], named_at, nand_erase_cycle[block_key(victim, 0)]);
        $display("[%0d] gc_overwrite: round %0d, %0d Writes to the victim's units while superblock %0d was collected", cycle,
                 round, raced, victim);
        overwritten += raced;
      end
    end
    check(overwritten > 0, "no Write hit a unit of a victim while it was collected");
    check(named >= 4, $sformatf("only %0d victims could be named", named));
    check(stat_erases > 0, "GC erased no superblock");
  endtask

  // ---------------------------------------------------------------
  // erase_fence: the last unit of a superblock is overwritten while Reads of it are in flight
  // ---------------------------------------------------------------
  task automatic test_erase_fence();
    bit ok;
    int hits;
    longint latest_copy_before;
    cfg_lbads = 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 40;
    cfg_capacity_units = 1024;
    map_lat_min = 250;
    map_lat_max = 350;
    map_wr_lat_max = 4;
    map_read_early = 1;
    map_read_any_id = 1;
    flash_t_read_min = 300;
    flash_t_read_max = 600;
    flash_t_erase_min = 20;
    flash_t_erase_max = 60;
    bring_up(ok);
    if (!ok) return;
    hits = 0;
    for (int round = 0; round < 8; round++) begin
      int base;
      int lpns[$];
      int sb;
      longint erases_before;
      base = round * 96;
      fill_units(base, 96);
      quiesce();
      sb = ppn_sb(latest_copy(base));
      lpns_in_sb(sb, lpns);
      if (lpns.size() < 2 || !sb_full_on_flash(sb)) begin
        $display("[%0d] erase_fence: round %0d, superblock %0d not usable", cycle, round, sb);
        continue;
      end
      // Leave one valid unit, then start Reads of it and collect the superblock under them
      latest_copy_before = latest_copy(lpns[0]);
      for (int i = 1; i < lpns.size(); i++) void'(write_lba(lpns[i], 0));
      wait_idle();
      quiesce();
      erases_before = stat_erases;
      for (int k = 0; k < 8; k++) void'(read_lba(lpns[0], 0));
      wait_cycles(30);
      fw_name_victim(sb);
      for (int k = 0; k < 200 && stat_erases == erases_before; k++) begin
        while (u_media.outstanding() >= 24) @(posedge clk);
        if (k % 16 == 15) void'(write_lba(lpns[0], 0));
        else void'(read_lba(lpns[0], 0));
        wait_cycles(8);
      end
      wait_idle();
      quiesce();
      if (sb_full_on_flash(sb)) begin
        $display("[%0d] erase_fence: round %0d, superblock %0d still full after naming it", cycle, round, sb);
        continue;
      end
      begin
        int spanning;
        longint unsigned erased;
        erased = nand_erase_cycle[block_key(sb, ppn_die(latest_copy_before))];
        spanning = cmds_across(OPC_READ, lpns[0], erased);
        $display("[%0d] erase_fence: round %0d, superblock %0d erased at %0d with %0d Reads of LPN %0d around it", cycle,
                 round, sb, erased, spanning, lpns[0]);
        if (spanning > 0) hits++;
      end
    end
    $display("[%0d] erase_fence: %0d superblocks erased under Reads, %0d map reads served ahead of a write", cycle, hits,
             u_map.stat_early);
    check(hits >= 4, $sformatf("only %0d superblocks were erased while a Read of their last unit was in flight", hits));
    cover_hit("erase_with_reads_in_flight");
    quiesce_and_audit("at the end");
  endtask

  // ---------------------------------------------------------------
  // partial_victim: partial Writes to units whose only copy is in the victim
  // ---------------------------------------------------------------
  task automatic test_partial_victim(input bit at_reserve);
    bit ok;
    int units;
    int named;
    int raced;
    longint unsigned named_at;
    cfg_lbads = 9;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 20;
    cfg_capacity_units = 768;
    // At the reserve GC starts only when the host stream is already held back
    if (at_reserve) begin
      cfg_wm_start = 3;
      cfg_wm_stop = 4;
      cfg_wm_urgent = 3;
      cfg_wm_reserve = 3;
    end else begin
      cfg_wm_start = 8;
      cfg_wm_stop = 9;
      cfg_wm_urgent = 8;
      cfg_wm_reserve = 3;
    end
    units = cfg_capacity_units;
    preload_lpns = units;
    bring_up(ok);
    if (!ok) return;
    free_watch_period = 300;
    free_watch_min = 1 << 30;
    free_watch_on = 1;
    named = 0;
    raced = 0;
    for (int round = 0; round < 6; round++) begin
      int lpns[$];
      int victim;
      victim = -1;
      for (int sb = 0; sb < cfg_superblocks && victim < 0; sb++) begin
        lpns_in_sb(sb, lpns);
        if (lpns.size() > 0 && sb_full_on_flash(sb)) victim = sb;
      end
      if (victim < 0) break;
      // One 512-byte Write into every unit whose only copy is in the victim
      fw_name_victim(victim);
      named++;
      named_at = cycle;
      foreach (lpns[i]) begin
        while (u_media.outstanding() >= 24) @(posedge clk);
        void'(write_lba(longint'(lpns[i]) * 8 + $urandom_range(7), 0));
      end
      for (int i = 0; i < 150; i++) begin
        while (u_media.outstanding() >= 24) @(posedge clk);
        void'(write_lba(longint'($urandom_range(units - 1)) * 8 + $urandom_range(7), $urandom_range(3)));
      end
      wait_idle();
      if (nand_erase_cycle.exists(block_key(victim, 0)) && nand_erase_cycle[block_key(victim, 0)] > named_at)
        foreach (lpns[i]) raced += cmds_inside(OPC_WRITE, lpns[i], named_at, nand_erase_cycle[block_key(victim, 0)]);
    end
    free_watch_on = 0;
    $display("[%0d] partial_victim: %0d partial Writes reached units of a victim before its erase", cycle, raced);
    check(raced > 0, "no partial Write reached a unit of a victim before the victim was erased");
    $display("[%0d] partial_victim: %0d victims named, fewest free superblocks seen %0d", cycle, named, free_watch_min);
    check(named >= 4, $sformatf("only %0d victims could be named", named));
    if (at_reserve) check(free_watch_min <= cfg_wm_reserve,
                          $sformatf("free superblocks never fell to the reserve of %0d (fewest %0d)", cfg_wm_reserve, free_watch_min));
    else check(free_watch_min < cfg_wm_urgent,
               $sformatf("free superblocks never fell below the urgent watermark of %0d (fewest %0d)", cfg_wm_urgent, free_watch_min));
    cover_hit(at_reserve ? "partial_victim_reserve" : "partial_victim_urgent");
    quiesce_and_audit("after partial Writes into victims");
    read_units(0, units);
  endtask

  // ---------------------------------------------------------------
  // bad_dies: superblocks with factory-bad blocks
  // ---------------------------------------------------------------
  task automatic test_bad_dies();
    bit ok;
    int units;
    cfg_lbads = 12;
    cfg_dies = 8;
    cfg_pages = 4;
    cfg_superblocks = 16;
    cfg_capacity_units = 1024;
    factory_bad[block_key(1, 3)] = 1;
    factory_bad[block_key(2, 0)] = 1;
    factory_bad[block_key(2, 7)] = 1;
    for (int d = 1; d < 8; d += 2) factory_bad[block_key(5, d)] = 1;
    factory_bad[block_key(9, 5)] = 1;
    bring_up(ok);
    if (!ok) return;
    units = cfg_capacity_units * 3 / 4;
    fill_units(0, units);
    random_traffic(1500, 4096, 20, 80, 0, longint'(units), 24);
    quiesce_and_audit("after traffic over bad dies");
    check(nand_erase_count.exists(block_key(2, 3)) || nand_erase_count.exists(block_key(5, 0)),
          "no superblock with a bad die was collected");
    read_units(0, units);
  endtask

  // ---------------------------------------------------------------
  // seq_top: the sequence counter started near its top
  // ---------------------------------------------------------------
  task automatic test_seq_top();
    bit ok;
    longint unsigned last_seq[int];
    int checked;
    cfg_lbads = 12;
    cfg_seq_start = 64'h0000_FFFF_FFFF_F000;
    bring_up(ok);
    if (!ok) return;
    for (int pass = 0; pass < 3; pass++) begin
      for (int u = 0; u < 200; u++) begin
        while (u_media.outstanding() >= 16) @(posedge clk);
        void'(write_lba(u, 0));
      end
      wait_idle();
      quiesce();
      checked = 0;
      for (int u = 0; u < 200; u++) begin
        longint p;
        p = latest_copy(u);
        if (p < 0) continue;
        check(meta_seq(nand_meta[p]) >= cfg_seq_start, $sformatf("LPN %0d sequence 0x%0h below the start 0x%0h", u,
                                                                 meta_seq(nand_meta[p]), cfg_seq_start));
        if (last_seq.exists(u))
          check(meta_seq(nand_meta[p]) > last_seq[u], $sformatf("LPN %0d sequence 0x%0h not above its previous 0x%0h", u,
                                                               meta_seq(nand_meta[p]), last_seq[u]));
        last_seq[u] = meta_seq(nand_meta[p]);
        checked++;
      end
      check(checked == 200, $sformatf("%0d of 200 units found on flash", checked));
    end
    cover_hit("sequence_near_top");
    quiesce_and_audit("at the end");
  endtask

  // ---------------------------------------------------------------
  // cmd_checks: namespace and LBA range checks
  // ---------------------------------------------------------------
  task automatic test_cmd_checks();
    bit ok;
    ftl_cmd c;
    cfg_lbads = 9;
    bring_up(ok);
    if (!ok) return;
    fill_units(0, 8);
    for (int i = 0; i < 12; i++) begin
      // Reads, Writes and Flushes naming other namespaces
      c = make_cmd(i % 3 == 0 ? OPC_READ : i % 3 == 1 ? OPC_WRITE : OPC_FLUSH, $urandom_range(63), $urandom_range(15));
      c.nsid = (i < 6) ? 0 : 2 + $urandom_range(100);
      c.exp_status = ST_BAD_NS;
      void'(submit_cmd(c));
      if (i % 3 == 1) begin
        // an all-namespaces Write is refused like any other
        c = make_cmd(OPC_WRITE, $urandom_range(63), 7);
        c.nsid = 32'hFFFF_FFFF;
        c.exp_status = ST_BAD_NS;
        void'(submit_cmd(c));
      end
    end
    c = make_cmd(OPC_FLUSH, 0, 0);
    c.nsid = 32'hFFFF_FFFF;
    void'(submit_cmd(c));
    wait_idle();
    // Ranges that end on the last LBA, and ones that pass it
    void'(write_lba(capacity_lbas() - 8, 7));
    void'(read_lba(capacity_lbas() - 16, 15));
    for (int n = 1; n <= 256; n *= 4) begin
      void'(read_lba(capacity_lbas() - n + 1 + $urandom_range(3), n - 1));
      void'(write_lba(capacity_lbas() - n + 1 + $urandom_range(3), n - 1));
    end
    void'(read_lba(64'h0000_0001_0000_0000, 0));
    void'(write_lba(64'hFFFF_FFFF_FFFF_FFF0, 7));
    wait_idle();
    read_units(0, 8);
    void'(read_lba(capacity_lbas() - 16, 15));
    wait_idle();
    quiesce_and_audit("after command checks");
  endtask

  // ---------------------------------------------------------------
  // random: mixed traffic of every size, long enough for GC in steady state
  // ---------------------------------------------------------------
  task automatic test_random();
    bit ok;
    int ncmd;
    int rounds;
    cfg_lbads = ($urandom_range(1) == 0) ? 9 : 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 32;
    cfg_capacity_units = 1280;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 250;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
    map_read_any_id = $urandom_range(1);
    preload_lpns = cfg_capacity_units * 3 / 4;
    bring_up(ok);
    if (!ok) return;
    $display("[%0d] random: LBADS %0d, %0d rounds of %0d commands", cycle, cfg_lbads, rounds, ncmd);
    for (int round = 0; round < rounds; round++) begin
      random_traffic(ncmd, 131072, 40, 50, 0, capacity_lbas(), 32);
      quiesce_and_audit($sformatf("after round %0d", round));
    end
    check(stat_erases > 0, "random traffic never collected a superblock");
  endtask

  task automatic run_test(input string name);
    fork
      done_watch();
    join_none
    case (name)
      "lba512":           test_lba_format(9);
      "lba4k":            test_lba_format(12);
      "partial_offsets":  test_partial_offsets();
      "partial_pair":     test_partial_pair();
      "read_buffer":      test_read_buffer();
      "flush_half":       test_flush_half();
      "fua":              test_fua();
      "idle_pad":         test_idle_pad();
      "unmapped":         test_unmapped();
      "small_cache":      test_small_cache();
      "gc_overwrite":     test_gc_overwrite();
      "erase_fence":      test_erase_fence();
      "partial_victim_urgent": test_partial_victim(0);
      "partial_victim_reserve": test_partial_victim(1);
      "bad_dies":         test_bad_dies();
      "seq_top":          test_seq_top();
      "random":           test_random();
      "cmd_checks":       test_cmd_checks();
      default:            run_perf_test(name);
    endcase
    if (brought_up) begin
      wait_idle();
      check_events();
    end
  endtask
