  // Map store and durability tests

  // ---------------------------------------------------------------
  // first_unit: the first Read and Write after bring-up, one segment load each
  // ---------------------------------------------------------------
  task automatic test_first_unit();
    bit ok;
    ftl_cmd c;
    cfg_lbads = 12;
    cfg_capacity_units = 128;
    cfg_frames = 4;
    cfg_superblocks = 40;
    bring_up(ok);
    if (!ok) return;

    // Read the unit while its segment is NEVER_WRITTEN
    $display("[%0d] first_unit: 4 KiB Read of LPN 0", cycle);
    c = read_lba(0, 0);
    wait_cmd(c, 100000);
    if (c.state != 3) return;
    check(c.chunks_seen == 1, $sformatf("first Read sent %0d chunks", c.chunks_seen));
    check(cover_count.exists("read_unmapped_zeros"), "first Read did not return zeros");

    // Write it, then read it back
    $display("[%0d] first_unit: 4 KiB Write of LPN 0", cycle);
    c = write_lba(0, 0);
    wait_cmd(c, 100000);
    if (c.state != 3) return;
    $display("[%0d] first_unit: Read of LPN 0 after its Write", cycle);
    c = read_lba(0, 0);
    wait_cmd(c, 100000);
    if (c.state != 3) return;
    quiesce_and_audit("after the first unit");
  endtask

  // ---------------------------------------------------------------
  // first_write: the first command after bring-up is a Write
  // ---------------------------------------------------------------
  task automatic test_first_write();
    bit ok;
    ftl_cmd c;
    cfg_lbads = 12;
    cfg_capacity_units = 128;
    cfg_frames = 4;
    cfg_superblocks = 40;
    bring_up(ok);
    if (!ok) return;

    // Write LPN 0 while its segment is NEVER_WRITTEN
    $display("[%0d] first_write: 4 KiB Write of LPN 0", cycle);
    c = write_lba(0, 0);
    wait_cmd(c, 100000);
    if (c.state != 3) return;
    read_units(0, 1);
    quiesce_and_audit("after the first Write");
  endtask

  // ---------------------------------------------------------------
  // loaded_gc: a drive loaded from flash is collected at enable
  // ---------------------------------------------------------------
  task automatic test_loaded_gc();
    bit ok;
    bit [31:0] status;
    longint unsigned t0;
    cfg_lbads = 12;
    cfg_capacity_units = 128;
    cfg_frames = 4;
    cfg_dies = 2;
    cfg_pages = 4;
    // Superblock 0 holds the data, 1 the map unit, and the 8 free ones put GC at its start mark
    cfg_superblocks = 10;
    cfg_wm_start = 8;
    cfg_wm_stop = 9;
    cfg_wm_urgent = 4;
    cfg_wm_reserve = 3;
    preload_lpns = 16;
    bring_up(ok);
    if (!ok) return;

    // Wait for both victims to be erased on every die
    t0 = cycle;
    while (cycle < t0 + 200000 && !(sb_erased(0) && sb_erased(1))) wait_cycles(100);
    $display("[%0d] loaded_gc: superblock 0 %0s, superblock 1 %0s", cycle, sb_erased(0) ? "erased" : "not erased",
             sb_erased(1) ? "erased" : "not erased");
    check(sb_erased(0) && sb_erased(1), "GC did not erase both loaded superblocks within 200,000 cycles");
    if (!(sb_erased(0) && sb_erased(1))) begin
      u_fw.reg_read(REG_STATUS, status);
      $display("[%0d] loaded_gc: FTL_STATUS 0x%0h", cycle, status);
      return;
    end

    // Wait for GC to go idle, then check each victim came back free
    u_fw.reg_wait(REG_STATUS, STATUS_GC_ACTIVE, 0, 100000, ok);
    check(ok, "FTL_STATUS.GC_ACTIVE stayed set after both victims were erased");
    for (int sb = 0; sb < 2; sb++) begin
      int state;
      int vpc;
      bit map;
      bit [31:0] hi;
      fw_sb_entry(sb, state, vpc, map);
      u_fw.reg_read(REG_SB_ENTRY_HI, hi);
      $display("[%0d] loaded_gc: superblock %0d state %0d VPC %0d erases %0d", cycle, sb, state, vpc, hi[15:0]);
      check(state == SBST_FREE && vpc == 0 && hi[15:0] == 1,
            $sformatf("collected superblock %0d has state %0d VPC %0d erases %0d", sb, state, vpc, hi[15:0]));
    end
    cover_hit("loaded_victims_collected");

    // Read the relocated data back
    read_units(0, preload_lpns);
    quiesce_and_audit("after the loaded superblocks were collected");
    read_units(0, preload_lpns);
  endtask

  function automatic bit sb_erased(int sb);
    for (int d = 0; d < cfg_dies; d++)
      if (!die_bad(d, sb) && !nand_erase_count.exists(block_key(sb, d))) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------
  // flush_gc: Flushes overtaken by Writes to the units they cover while GC erases
  // ---------------------------------------------------------------

  // LPNs whose latest copy sits in the full superblock holding the fewest of them
  function automatic void coldest_lpns(ref int lpns[$]);
    int by_sb[int][$];
    int best;
    lpns.delete();
    foreach (lpn_copies[lpn]) begin
      longint p;
      p = latest_copy(lpn);
      if (p >= 0) by_sb[ppn_sb(p)].push_back(lpn);
    end
    best = -1;
    foreach (by_sb[sb])
      if (sb_full_on_flash(sb) && (best < 0 || by_sb[sb].size() < by_sb[best].size())) best = sb;
    if (best >= 0) lpns = by_sb[best];
  endfunction

  // Random traffic in which each Flush is followed at once by Writes to the coldest superblock's LPNs
  task automatic flush_overtake_traffic(input int ncmd, input int max_out);
    int sent;
    sent = 0;
    while (sent < ncmd) begin
      int r;
      longint unsigned slba;
      int nsect;
      while (u_media.outstanding() >= max_out) @(posedge clk);
      r = $urandom_range(99);
      nsect = $urandom_range(8, 1);
      slba = $urandom_range(int'(capacity_lbas()) - nsect);
      if (r < 20) begin
        void'(read_lba(slba, nsect - 1));
      end else if (r < 82) begin
        void'(write_lba(slba, nsect - 1));
      end else begin
        int lpns[$];
        void'(flush_cmd());
        coldest_lpns(lpns);
        lpns.shuffle();
        for (int i = 0; i < lpns.size() && i < 4; i++) void'(write_lba(longint'(lpns[i]) * 8, 7));
        sent += (lpns.size() < 4) ? lpns.size() : 4;
      end
      sent++;
      wait_cycles($urandom_range(40, 1));
    end
    wait_idle();
  endtask

  task automatic test_flush_gc();
    bit ok;
    int rounds;
    cfg_lbads = 9;
    cfg_capacity_units = 64;
    cfg_dies = 2;
    cfg_pages = 4;
    cfg_superblocks = 14;
    cfg_wm_start = 5;
    cfg_wm_stop = 7;
    cfg_wm_urgent = 4;
    cfg_wm_reserve = 3;
    // Slow programs keep each Flush open across more erases
    flash_t_prog_min = 1500;
    flash_t_prog_max = 3000;
    flash_t_erase_min = 100;
    flash_t_erase_max = 300;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
    bring_up(ok);
    if (!ok) return;
    fill_units(0, cfg_capacity_units);

    for (int round = 0; round < rounds; round++) begin
      flush_overtake_traffic(500, 8);
      $display("[%0d] flush_gc: round %0d, %0d Flushes audited over %0d LPNs, %0d LPNs overtaken by a later Write, %0d erases",
               cycle, round, stat_flush_audits, stat_flush_lpns, stat_flush_overtaken, stat_erases);
      quiesce_and_audit($sformatf("after round %0d", round));
    end
    check(stat_flush_audits >= 50, $sformatf("only %0d Flushes were audited", stat_flush_audits));
    check(stat_flush_overtaken > 0, "no Flush had a covered LPN overtaken by a later Write");
    check(stat_erases > 0, "GC erased no superblock");
  endtask

  task automatic run_store_test(input string name);
    case (name)
      "first_unit":       test_first_unit();
      "first_write":      test_first_write();
      "loaded_gc":        test_loaded_gc();
      "flush_gc":         test_flush_gc();
      default:            run_ops_test(name);
    endcase
  endtask
