// Firmware bring-up, included in the testbench top

  localparam int SB_FREE = 0;
  localparam int SB_DATA = 1;
  localparam int SB_MAP = 2;
  localparam int SB_FW = 3;

  // Superblock table as firmware loads it
  int sb_kind[int];
  int sb_vpc[int];
  int free_list[$];
  // LPNs written straight into flash before enable, from LPN 0
  int preload_lpns;
  longint unsigned seq_next;
  bit [31:0] preload_dir[int];

  // Free count watch for the steady-state figure
  int free_watch_min;
  bit free_watch_on;
  int free_watch_samples;
  int free_watch_period = 2000;

  function automatic int good_mask(int sb);
    int m;
    m = 0;
    for (int d = 0; d < cfg_dies; d++) if (!die_bad(d, sb)) m |= 1 << d;
    return m;
  endfunction

  // Program one unit behind the FTL's back, as a drive written before power-up
  function automatic void backdoor_unit(longint unsigned ppn, bit [15:0] kind, bit [31:0] name,
                                        ref unit_data_t data);
    bit [95:0] m;
    m = {kind, seq_next[47:0], name};
    seq_next++;
    nand_data[ppn] = data;
    nand_meta[ppn] = m;
    nand_prog_cycle[ppn] = 0;
    if (kind == KIND_DATA) lpn_copies[int'(name)].push_back(ppn);
  endfunction

  // Position n of a superblock in program order: page, then die, then unit
  function automatic longint unsigned sb_position(int sb, int n);
    int per_page;
    int page;
    int k;
    int die;
    per_page = good_dies(sb) * UNITS_PER_PAGE;
    page = n / per_page;
    k = (n % per_page) / UNITS_PER_PAGE;
    die = 0;
    for (int d = 0; d < cfg_dies; d++) begin
      if (!die_bad(d, sb)) begin
        if (k == 0) begin
          die = d;
          break;
        end
        k--;
      end
    end
    return make_ppn(sb, page, die, n % UNITS_PER_PAGE);
  endfunction

  function automatic void close_superblock(int sb, int used);
    unit_data_t zero;
    for (int b = 0; b < BEATS_PER_UNIT; b++) zero[b] = '0;
    for (int n = used; n < sb_capacity_units(sb); n++) backdoor_unit(sb_position(sb, n), KIND_PAD, 0, zero);
    for (int d = 0; d < cfg_dies; d++) if (!die_bad(d, sb)) nand_next_page[block_key(sb, d)] = cfg_pages;
  endfunction

  // Lay out the superblock table, and write preloaded data and its map segments into flash
  function automatic void plan_drive();
    int sb;
    int n;
    int segments;
    int seg_entries[int][$];
    sb_kind.delete();
    sb_vpc.delete();
    free_list.delete();
    preload_dir.delete();
    seq_next = cfg_seq_start;
    for (int s = 0; s < cfg_superblocks; s++) begin
      sb_kind[s] = (s < cfg_fw_superblocks) ? SB_FW : SB_FREE;
      sb_vpc[s] = 0;
    end
    sb = cfg_fw_superblocks;
    n = 0;
    for (int lpn = 0; lpn < preload_lpns; lpn++) begin
      unit_data_t data;
      int unsigned token;
      longint unsigned ppn;
      if (n == 0) sb_kind[sb] = SB_DATA;
      token = next_token++;
      for (int s = 0; s < 8; s++) begin
        for (int b = 0; b < 16; b++) data[s * 16 + b] = pattern_beat(token, longint'(lpn) * 8 + s, b);
        disk_settle(longint'(lpn) * 8 + s, token);
      end
      ppn = sb_position(sb, n);
      backdoor_unit(ppn, KIND_DATA, lpn, data);
      seg_entries[lpn >> 10].push_back(int'(ppn));
      sb_vpc[sb]++;
      n++;
      if (n == sb_capacity_units(sb) || lpn == preload_lpns - 1) begin
        close_superblock(sb, n);
        sb++;
        n = 0;
      end
    end
    if (preload_lpns > 0) begin
      segments = (preload_lpns + MAP_ENTRIES_PER_SEGMENT - 1) / MAP_ENTRIES_PER_SEGMENT;
      sb_kind[sb] = SB_MAP;
      for (int s = 0; s < segments; s++) begin
        unit_data_t data;
        longint unsigned ppn;
        for (int b = 0; b < BEATS_PER_UNIT; b++) data[b] = '1;
        for (int i = 0; i < seg_entries[s].size(); i++) begin
          int lpn;
          lpn = s * MAP_ENTRIES_PER_SEGMENT + i;
          data[(lpn & 1023) / 8][32 * (lpn % 8) +: 32] = seg_entries[s][i];
        end
        ppn = sb_position(sb, s);
        backdoor_unit(ppn, KIND_MAP, s, data);
        preload_dir[s] = ppn[31:0];
        sb_vpc[sb]++;
      end
      close_superblock(sb, segments);
      sb++;
      $display("[%0d] bring-up: %0d units and %0d segments written into superblocks %0d to %0d", cycle, preload_lpns,
               segments, cfg_fw_superblocks, sb - 1);
    end
    for (int s = cfg_fw_superblocks; s < cfg_superblocks; s++) if (sb_kind[s] == SB_FREE) free_list.push_back(s);
    cfg_seq_start = seq_next;
  endfunction

  // Lay the map memory out: directory, frame table, frames
  function automatic void plan_map_memory();
    int segments;
    segments = (cfg_capacity_units + MAP_ENTRIES_PER_SEGMENT - 1) / MAP_ENTRIES_PER_SEGMENT;
    for (int s = 0; s < segments; s++)
      u_map.poke32(cfg_dir_base + s * 4, preload_dir.exists(s) ? preload_dir[s] : DIR_NEVER);
    for (int f = 0; f < cfg_frames; f++) u_map.poke64(cfg_ftab_base + f * 8, '1);
  endfunction

  // Configure the FTL, load its tables and enable it
  task automatic bring_up(output bit ok);
    bit [31:0] v;
    int die_mask;
    ok = 0;
    die_mask = (1 << cfg_dies) - 1;
    plan_drive();
    plan_map_memory();
    $display("[%0d] bring-up: %0d dies, %0d superblocks of %0d pages, %0d units of capacity, %0d frames, LBADS %0d",
             cycle, cfg_dies, cfg_superblocks, cfg_pages, cfg_capacity_units, cfg_frames, cfg_lbads);

    // Write the configuration
    u_fw.reg_write(REG_NS_CFG, cfg_lbads);
    u_fw.reg_write(REG_CAPACITY, cfg_capacity_units);
    u_fw.reg_write(REG_GEOMETRY, {die_mask[15:0], 4'd0, 12'(cfg_pages - 1)});
    u_fw.reg_write(REG_GC_WM0, {5'd0, 11'(cfg_wm_stop), 5'd0, 11'(cfg_wm_start)});
    u_fw.reg_write(REG_GC_WM1, {5'd0, 11'(cfg_wm_reserve), 5'd0, 11'(cfg_wm_urgent)});
    u_fw.reg_write(REG_GC_CFG, cfg_bucket_shift);
    u_fw.reg_write(REG_IDLE_TIME, (cfg_idle_timer + 255) / 256);
    u_fw.reg_write64(REG_DIR_BASE, cfg_dir_base);
    u_fw.reg_write64(REG_FTAB_BASE, cfg_ftab_base);
    u_fw.reg_write64(REG_FRAME_BASE, cfg_frame_base);
    u_fw.reg_write(REG_FRAMES, cfg_frames);
    u_fw.reg_write64(REG_SEQ, cfg_seq_start);

    // Read back what verification depends on
    u_fw.reg_read(REG_NS_CFG, v);
    check(v[3:0] == cfg_lbads, $sformatf("NS_CFG reads 0x%0h after writing LBADS %0d", v, cfg_lbads));
    u_fw.reg_read(REG_CAPACITY, v);
    check(v == cfg_capacity_units, $sformatf("CAPACITY reads %0d after writing %0d", v, cfg_capacity_units));
    u_fw.reg_read(REG_FRAMES, v);
    check(v == cfg_frames, $sformatf("FRAMES reads %0d after writing %0d", v, cfg_frames));

    // Load every superblock entry, then the free FIFO in order of use
    for (int sb = 0; sb < 1024 && !u_fw.broken; sb++) begin
      int state;
      int vpc;
      bit map;
      state = SBST_RETIRED;
      vpc = 0;
      map = 0;
      if (sb < cfg_superblocks) begin
        case (sb_kind[sb])
          SB_FREE: state = SBST_FREE;
          SB_DATA: state = SBST_CLOSED;
          SB_MAP: begin
            state = SBST_CLOSED;
            map = 1;
          end
          default: state = SBST_FIRMWARE;
        endcase
        vpc = sb_vpc[sb];
      end
      u_fw.reg_write(REG_SB_SEL, sb);
      u_fw.reg_write(REG_SB_ENTRY_LO, {8'd0, map, 3'(state), 1'b0, 19'(vpc)});
      u_fw.reg_write(REG_SB_ENTRY_HI, {16'(sb < cfg_superblocks ? good_mask(sb) : 0), 16'd0});
    end
    foreach (free_list[i]) u_fw.reg_write(REG_FREE_PUSH, free_list[i]);
    u_fw.reg_read(REG_FREE_COUNT, v);
    check(v == free_list.size(), $sformatf("FREE_COUNT reads %0d after pushing %0d superblocks", v, free_list.size()));

    // Spot-check the table as loaded
    for (int sb = 0; sb < cfg_superblocks; sb += 7) begin
      bit [31:0] lo;
      bit [31:0] hi;
      u_fw.reg_write(REG_SB_SEL, sb);
      u_fw.reg_read(REG_SB_ENTRY_LO, lo);
      u_fw.reg_read(REG_SB_ENTRY_HI, hi);
      check(lo[18:0] == sb_vpc[sb] && hi[31:16] == good_mask(sb),
            $sformatf("superblock %0d reads VPC %0d dies 0x%0h, loaded %0d and 0x%0h", sb, lo[18:0], hi[31:16], sb_vpc[sb],
                      good_mask(sb)));
    end

    // Enable
    if (u_fw.broken) return;
    u_fw.reg_write(REG_CTRL, 1);
    u_fw.reg_wait(REG_STATUS, STATUS_ENABLED, STATUS_ENABLED, 2000, ok);
    check(ok, "FTL_STATUS.ENABLED did not rise after ENABLE");
    if (ok) $display("[%0d] bring-up: enabled, %0d superblocks free", cycle, free_list.size());
    brought_up = ok;
    fork
      free_watch();
    join_none
  endtask

  // Pause or resume; a pause waits for FTL_STATUS.PAUSED
  task automatic fw_pause(input bit on, output bit ok);
    u_fw.reg_write(REG_CTRL, on ? 3 : 1);
    ok = 1;
    if (on) u_fw.reg_wait(REG_STATUS, STATUS_PAUSED, STATUS_PAUSED, 400000, ok);
  endtask

  task automatic fw_flush_all(output bit ok);
    u_fw.reg_write(REG_FLUSH_ALL, 1);
    wait_cycles(4);
    u_fw.reg_wait(REG_STATUS, STATUS_FLUSH_BUSY, 0, 400000, ok);
  endtask

  // Name the next victim; relocate ends on its own
  task automatic fw_name_victim(input int sb);
    bit ok;
    u_fw.reg_wait(REG_GCOP_STATUS, 32'h1, 32'h0, 400000, ok);
    check(ok, "GCOP stayed busy before a relocate");
    u_fw.reg_write(REG_GCOP_TARGET, make_ppn(sb, 0, 0, 0));
    u_fw.reg_write(REG_GCOP_CMD, GCOP_RELOCATE);
    $display("[%0d] firmware: relocate superblock %0d", cycle, sb);
  endtask

  task automatic fw_sb_entry(input int sb, output int state, output int vpc, output bit map);
    bit [31:0] lo;
    u_fw.reg_write(REG_SB_SEL, sb);
    u_fw.reg_read(REG_SB_ENTRY_LO, lo);
    vpc = lo[18:0];
    state = lo[22:20];
    map = lo[23];
  endtask

  task automatic fw_free_count(output int n);
    bit [31:0] v;
    u_fw.reg_read(REG_FREE_COUNT, v);
    n = v[10:0];
  endtask

  // Sample the free count in the background for the steady-state figure
  task automatic free_watch();
    forever begin
      wait_cycles(free_watch_period);
      if (free_watch_on && !u_fw.bus_busy) begin
        int n;
        fw_free_count(n);
        free_watch_samples++;
        if (n < free_watch_min) free_watch_min = n;
      end
    end
  endtask

  // Drain the event log; every event fails a main-path test
  task automatic check_events();
    bit [31:0] head;
    bit [31:0] value;
    int n;
    n = 0;
    u_fw.reg_read(REG_EVT_HEAD, head);
    while (head[31] && n < 16) begin
      u_fw.reg_read(REG_EVT_VALUE, value);
      fail($sformatf("FTL event type %0d value 0x%0h%s", head[3:0], value, head[30] ? " (log overflowed)" : ""));
      u_fw.reg_write(REG_EVT_POP, 1);
      u_fw.reg_read(REG_EVT_HEAD, head);
      n++;
    end
    u_fw.reg_read(REG_STATUS, value);
    check(!value[3], "FTL_STATUS.FATAL is set");
    check(!value[4], "FTL_STATUS.READ_ONLY is set");
    check_counters();
  endtask

  // Compare the FTL's counters with what the models saw
  task automatic check_counters();
    bit [63:0] host_read;
    bit [63:0] host_write;
    bit [63:0] gc_units;
    bit [63:0] map_units;
    bit [31:0] erases;
    bit ok;
    fw_pause(1, ok);
    check(ok, "FTL did not reach paused and idle before the counters were read");
    u_fw.reg_read64(REG_CNT_HOST_RD, host_read);
    u_fw.reg_read64(REG_CNT_HOST_WR, host_write);
    u_fw.reg_read64(REG_CNT_GC, gc_units);
    u_fw.reg_read64(REG_CNT_MAP, map_units);
    u_fw.reg_read(REG_CNT_ERASES, erases);
    fw_pause(0, ok);
    $display("[%0d] counters: host units read %0d written %0d, GC units %0d, map units %0d, erases %0d", cycle,
             host_read, host_write, gc_units, map_units, erases);
    check(host_write == stat_host_units_written,
          $sformatf("CNT_HOST_WRITE %0d, %0d units written by Writes with a good done", host_write, stat_host_units_written));
    check(erases == stat_erases, $sformatf("CNT_ERASES %0d, the back end erased %0d blocks", erases, stat_erases));
  endtask

  // Compare the superblock table with the recount of valid units
  task automatic audit_superblocks(ref int valid[int], output int errors);
    int free_seen;
    int free_count;
    errors = 0;
    free_seen = 0;
    for (int sb = 0; sb < cfg_superblocks; sb++) begin
      int state;
      int vpc;
      bit map;
      int expect_vpc;
      fw_sb_entry(sb, state, vpc, map);
      expect_vpc = valid.exists(sb) ? valid[sb] : 0;
      if (vpc != expect_vpc) begin
        if (errors < 8) fail($sformatf("audit: superblock %0d (state %0d) has VPC %0d, recount %0d", sb, state, vpc, expect_vpc));
        errors++;
      end
      if (expect_vpc > 0 && map != audit_map_units.exists(sb)) begin
        if (errors < 8) fail($sformatf("audit: superblock %0d has MAP %0d and holds valid %0s units", sb, map,
                                       audit_map_units.exists(sb) ? "map" : "data"));
        errors++;
      end
      if (state == SBST_FREE) begin
        free_seen++;
        for (int d = 0; d < cfg_dies; d++) begin
          if (die_bad(d, sb)) continue;
          if (nand_next_page.exists(block_key(sb, d)) && nand_next_page[block_key(sb, d)] != 0) begin
            if (errors < 8) fail($sformatf("audit: free superblock %0d has programmed pages on die %0d", sb, d));
            errors++;
          end
        end
      end
      if (state == SBST_RETIRED || (sb < cfg_fw_superblocks) != (state == SBST_FIRMWARE)) begin
        if (errors < 8) fail($sformatf("audit: superblock %0d in state %0d", sb, state));
        errors++;
      end
    end
    fw_free_count(free_count);
    if (free_count != free_seen) begin
      fail($sformatf("audit: FREE_COUNT %0d, %0d superblocks in the free state", free_count, free_seen));
      errors++;
    end
  endtask

