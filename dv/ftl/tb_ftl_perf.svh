// Budget measurements, included in the testbench top

  // Remove every model stall, so the FTL alone sets the pace
  function automatic void perf_models(int map_latency);
    bp_m2h_ready = 100;
    bp_done_ready = 100;
    bp_h2m_valid = 100;
    bp_cmd_valid = 100;
    bp_map_ar = 100;
    bp_map_aw = 100;
    bp_map_w = 100;
    bp_map_r = 100;
    bp_fcmd_ready = 100;
    bp_fprog_ready = 100;
    bp_fread_valid = 100;
    bp_fdone_valid = 100;
    map_lat_min = map_latency;
    map_lat_max = map_latency;
    map_wr_lat_max = 1;
    flash_t_read_min = 0;
    flash_t_read_max = 0;
    flash_t_prog_min = 0;
    flash_t_prog_max = 0;
    flash_t_erase_min = 0;
    flash_t_erase_max = 0;
    u_media.h2m_read_lat_max = 1;
    u_media.h2m_prefetch = 8;
  endfunction

  // Random 4 KiB commands at full queue depth, returning cycles per completion
  task automatic perf_random_4k(input int opcode, input int ncmd, input int first_lpn, input int units,
                                output real per_cmd);
    longint unsigned t0;
    int base_done;
    int sent;
    int shown;
    shown = 0;
    base_done = n_done;
    t0 = cycle;
    sent = 0;
    while (sent < ncmd) begin
      while (u_media.outstanding() < 128 && sent < ncmd) begin
        longint unsigned lba;
        lba = longint'(first_lpn + $urandom_range(units - 1)) << (12 - cfg_lbads);
        void'(submit_cmd(make_cmd(opcode, lba, sectors_per_unit() - 1)));
        sent++;
      end
      @(posedge clk);
      if (sent / 2000 != shown / 2000) begin
        shown = sent;
        $display("[%0d] perf: %0d submitted, %0d done", cycle, sent, n_done - base_done);
      end
    end
    wait_idle(4000000);
    per_cmd = real'(cycle - t0) / real'(ncmd);
  endtask

  // ---------------------------------------------------------------
  // Random 4 KiB Reads and Writes at 300 cycles of map latency
  // ---------------------------------------------------------------
  task automatic perf_rand(input bit writes);
    bit ok;
    real per_cmd;
    int ncmd;
    int units;
    cfg_lbads = 12;
    cfg_dies = 8;
    cfg_pages = 64;
    cfg_superblocks = 40;
    cfg_capacity_units = 4 * MAP_ENTRIES_PER_SEGMENT;
    cfg_frames = 8;
    cfg_wm_start = 2;
    cfg_wm_stop = 3;
    cfg_wm_urgent = 1;
    cfg_wm_reserve = 1;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 20000;
    perf_models(300);
    units = cfg_capacity_units;
    preload_lpns = units;
    bring_up(ok);
    if (!ok) return;
    // Touch every segment once so that all are resident
    for (int s = 0; s < units / MAP_ENTRIES_PER_SEGMENT; s++) void'(read_lba(longint'(s) * MAP_ENTRIES_PER_SEGMENT, 0));
    wait_idle();
    $display("[%0d] perf: %0d random 4 KiB %0s", cycle, ncmd, writes ? "Writes" : "Reads");
    perf_random_4k(writes ? OPC_WRITE : OPC_READ, ncmd, 0, units, per_cmd);
    figure(writes ? "4 KiB random Writes, cycles per completion" : "4 KiB random Reads, cycles per completion",
           per_cmd, 200.0, 1, "cycles");
    check(stat_erases == 0, "GC erased a superblock during the random Write figure");
  endtask

  // ---------------------------------------------------------------
  // Random 4 KiB Reads over four times the cache's reach
  // ---------------------------------------------------------------
  task automatic perf_cache_reach();
    bit ok;
    real per_cmd;
    longint unsigned map_reads_before;
    int ncmd;
    int units;
    cfg_lbads = 12;
    cfg_dies = 8;
    cfg_pages = 32;
    cfg_superblocks = 48;
    cfg_frames = 2;
    cfg_capacity_units = 4 * cfg_frames * MAP_ENTRIES_PER_SEGMENT;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 4000;
    perf_models(300);
    units = cfg_capacity_units;
    preload_lpns = units;
    bring_up(ok);
    if (!ok) return;
    map_reads_before = map_unit_reads();
    perf_random_4k(OPC_READ, ncmd, 0, units, per_cmd);
    figure_info("4 KiB random Reads over 4x the cache reach, cycles per completion", per_cmd, "cycles");
    figure_info("segment miss rate", 100.0 * real'(map_unit_reads() - map_reads_before) / real'(ncmd), "percent");
    check(map_unit_reads() > map_reads_before, "Reads over four times the cache's reach loaded no segment");
  endtask

  // Flash reads of map units so far, counted by the NAND model's packets
  function automatic longint unsigned map_unit_reads();
    return u_nand.stat_map_unit_reads;
  endfunction

  // ---------------------------------------------------------------
  // 128 KiB sequential Writes, then Reads
  // ---------------------------------------------------------------
  task automatic perf_seq();
    bit ok;
    int ncmd;
    longint unsigned beats0;
    real rate;
    cfg_lbads = 12;
    cfg_dies = 8;
    cfg_pages = 64;
    cfg_superblocks = 24;
    cfg_capacity_units = 4 * MAP_ENTRIES_PER_SEGMENT;
    cfg_frames = 8;
    cfg_wm_start = 2;
    cfg_wm_stop = 3;
    cfg_wm_urgent = 1;
    cfg_wm_reserve = 1;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 96;
    perf_models(300);
    bring_up(ok);
    if (!ok) return;

    // Writes
    beats0 = u_media.stat_h2m_beats;
    u_media.first_h2m_beat_cycle = 0;
    for (int i = 0; i < ncmd; i++) begin
      while (u_media.outstanding() >= 32) @(posedge clk);
      void'(write_lba(longint'(i) * 32, 31));
    end
    wait_idle(4000000);
    rate = real'(u_media.stat_h2m_beats - beats0) / real'(u_media.last_h2m_beat_cycle - u_media.first_h2m_beat_cycle + 1);
    figure("128 KiB sequential Writes, H2M beats per cycle", rate, 0.8, 0, "beats");

    // Reads of the same range
    beats0 = u_media.stat_m2h_beats;
    u_media.first_m2h_beat_cycle = 0;
    for (int i = 0; i < ncmd; i++) begin
      while (u_media.outstanding() >= 32) @(posedge clk);
      void'(read_lba(longint'(i) * 32, 31));
    end
    wait_idle(4000000);
    rate = real'(u_media.stat_m2h_beats - beats0) / real'(u_media.last_m2h_beat_cycle - u_media.first_m2h_beat_cycle + 1);
    figure("128 KiB sequential Reads, M2H beats per cycle", rate, 0.8, 0, "beats");
  endtask

  // ---------------------------------------------------------------
  // Idle Read latencies
  // ---------------------------------------------------------------
  task automatic perf_idle_latency();
    bit ok;
    int worst_issue;
    int worst_out;
    int samples;
    cfg_lbads = 12;
    perf_models(300);
    preload_lpns = 256;
    bring_up(ok);
    if (!ok) return;
    worst_issue = 0;
    worst_out = 0;
    samples = 0;
    for (int i = 0; i < 24; i++) begin
      int lpn;
      longint unsigned entry_addr;
      longint unsigned ppn;
      ftl_cmd r;
      longint unsigned map_cycle;
      longint unsigned issue_cycle;
      longint unsigned last_beat;
      lpn = $urandom_range(255);
      // Make the segment resident first, then measure a Read of an idle FTL
      if (i == 0) begin
        r = read_lba(lpn, 0);
        wait_cmd(r);
      end
      wait_cycles(3000);
      entry_addr = entry_address(lpn);
      if (entry_addr == 0) begin
        fail($sformatf("segment of LPN %0d is not resident before its idle Read", lpn));
        continue;
      end
      u_map.watch_word[entry_addr >> 3] = 1;
      u_map.watch_return.delete(entry_addr >> 3);
      ppn = current_entry(lpn);
      u_nand.read_issue_cycle.delete(ppn & ~64'h3);
      u_nand.read_unit_last_beat.delete(ppn);
      r = read_lba(lpn, 0);
      wait_cmd(r);
      if (!u_map.watch_return.exists(entry_addr >> 3) || !u_nand.read_issue_cycle.exists(ppn & ~64'h3) ||
          !u_nand.read_unit_last_beat.exists(ppn)) begin
        fail($sformatf("idle Read of LPN %0d: entry return, flash read or read data not seen", lpn));
        continue;
      end
      map_cycle = u_map.watch_return[entry_addr >> 3];
      issue_cycle = u_nand.read_issue_cycle[ppn & ~64'h3];
      last_beat = u_nand.read_unit_last_beat[ppn];
      if (int'(issue_cycle - map_cycle) > worst_issue) worst_issue = int'(issue_cycle - map_cycle);
      if (int'(r.first_m2h_cycle - last_beat) > worst_out) worst_out = int'(r.first_m2h_cycle - last_beat);
      samples++;
    end
    check(samples >= 20, $sformatf("only %0d idle Reads measured", samples));
    figure("idle Read, map data to flash read issued", real'(worst_issue), 16.0, 1, "cycles");
    figure("idle Read, last flash beat to first M2H beat", real'(worst_out), 16.0, 1, "cycles");
  endtask

  // ---------------------------------------------------------------
  // Steady-state 4 KiB random Writes over a full drive
  // ---------------------------------------------------------------
  task automatic perf_steady();
    bit ok;
    int units;
    longint unsigned programmed0;
    longint unsigned pads0;
    int sent;
    cfg_lbads = 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 32;
    cfg_capacity_units = 1280;
    cfg_frames = 2;
    units = cfg_capacity_units;
    preload_lpns = units;
    bring_up(ok);
    if (!ok) return;
    programmed0 = stat_units_programmed;
    pads0 = stat_units_pad;
    free_watch_min = 1 << 30;
    free_watch_on = 1;
    sent = 0;
    while (fewest_erases() < 2 && sent < 200000) begin
      while (u_media.outstanding() >= 32) @(posedge clk);
      void'(write_lba($urandom_range(units - 1), 0));
      sent++;
      if (sent % 1000 == 0) $display("[%0d] steady: %0d Writes, %0d erases, fewest erases %0d", cycle, sent,
                                     stat_erases, fewest_erases());
    end
    wait_idle();
    free_watch_on = 0;
    check(fewest_erases() >= 2, $sformatf("after %0d Writes some superblock has been erased fewer than twice", sent));
    $display("[%0d] steady: %0d Writes, %0d superblocks open at the end and not counted", cycle, sent, open_superblocks());
    check(free_watch_samples > 0, "free superblock count was never sampled");
    figure("steady state, fewest free superblocks seen", real'(free_watch_min), real'(cfg_wm_reserve), 0, "superblocks");
    figure_info("steady state, write amplification",
                real'(stat_units_programmed - programmed0 - (stat_units_pad - pads0)) / real'(sent), "units per host unit");
    figure_info("steady state, pad units per host unit", real'(stat_units_pad - pads0) / real'(sent), "units");
    quiesce_and_audit("after steady-state Writes");
    read_units(0, units);
  endtask

  // A superblock being written by a stream shows some pages programmed and some not
  function automatic bit sb_open_on_flash(int sb);
    int programmed;
    int erased;
    programmed = 0;
    erased = 0;
    for (int d = 0; d < cfg_dies; d++) begin
      int next;
      if (die_bad(d, sb)) continue;
      next = nand_next_page.exists(block_key(sb, d)) ? nand_next_page[block_key(sb, d)] : 0;
      programmed += next;
      erased += cfg_pages - next;
    end
    return programmed > 0 && erased > 0;
  endfunction

  function automatic int open_superblocks();
    int n;
    n = 0;
    for (int sb = cfg_fw_superblocks; sb < cfg_superblocks; sb++) if (sb_open_on_flash(sb)) n++;
    return n;
  endfunction

  // Fewest erases of any superblock that a stream is not writing now
  function automatic int fewest_erases();
    int fewest;
    fewest = 1 << 30;
    for (int sb = cfg_fw_superblocks; sb < cfg_superblocks; sb++) begin
      if (sb_open_on_flash(sb)) continue;
      for (int d = 0; d < cfg_dies; d++) begin
        int n;
        if (die_bad(d, sb)) continue;
        n = nand_erase_count.exists(block_key(sb, d)) ? nand_erase_count[block_key(sb, d)] : 0;
        if (n < fewest) fewest = n;
        break;
      end
    end
    return fewest;
  endfunction

  task automatic run_perf_test(input string name);
    case (name)
      "perf_rand_read":   perf_rand(0);
      "perf_rand_write":  perf_rand(1);
      "perf_cache_reach": perf_cache_reach();
      "perf_seq":         perf_seq();
      "perf_idle_lat":    perf_idle_latency();
      "steady":           perf_steady();
      default:            run_repair_test(name);
    endcase
  endtask
