  // Firmware operation tests

  localparam int OPS_REG_GCOP_ADDR = 'h0A0;
  localparam int OPS_REG_GCOP_UNITS = 'h0AC;
  localparam int OPS_REG_GCOP_NAME = 'h0B0;
  localparam int OPS_REG_GCOP_META = 'h0BC;
  localparam int OPS_GCOP_RAW_READ = 3;
  localparam int OPS_GCOP_RAW_PROGRAM = 4;
  localparam int OPS_GCOP_RAW_ERASE = 5;
  localparam int OPS_RESULT_DONE = 0;
  localparam int OPS_RESULT_REFUSED = 3;
  localparam bit [31:0] OPS_IRQ_EVENT = 32'h1;
  localparam bit [31:0] OPS_IRQ_GCOP_DONE = 32'h4;
  localparam int OPS_EVT_ERASED_READ = 11;
  localparam int OPS_EVT_DEPTH = 8;

  // Fixed data of a raw buffer unit, one 64-bit word at a time
  function automatic bit [63:0] ops_word(int unsigned seed, int word);
    bit [63:0] x;
    x = {seed, 32'h0} ^ (longint'(word) * 64'h9E37_79B9_7F4A_7C15) ^ 64'h0F1E_2D3C_4B5A_6978;
    x = x ^ (x >> 31);
    return x * 64'hBF58_476D_1CE4_E5B9;
  endfunction

  // Run one GC or raw operation and return its GCOP_STATUS
  task automatic ops_gcop(input int op, input longint unsigned target, output bit [31:0] status);
    bit [31:0] v;
    bit ok;
    u_fw.reg_read(REG_GCOP_STATUS, v);
    check(!v[0], $sformatf("GCOP_STATUS 0x%0h shows BUSY before operation %0d", v, op));
    u_fw.reg_write(REG_IRQ_STATUS, OPS_IRQ_GCOP_DONE);
    u_fw.reg_write(REG_GCOP_TARGET, target[31:0]);
    u_fw.reg_write(REG_GCOP_CMD, op);
    u_fw.reg_wait(REG_IRQ_STATUS, OPS_IRQ_GCOP_DONE, OPS_IRQ_GCOP_DONE, 200000, ok);
    check(ok, $sformatf("operation %0d on PPN 0x%0h set no GCOP_DONE", op, target));
    u_fw.reg_read(REG_GCOP_STATUS, status);
    check(!status[0], $sformatf("GCOP_STATUS 0x%0h shows BUSY after GCOP_DONE", status));
    u_fw.reg_write(REG_IRQ_STATUS, OPS_IRQ_GCOP_DONE);
    $display("[%0d] gcop: operation %0d on PPN 0x%0h ends with GCOP_STATUS 0x%0h", cycle, op, target, status);
  endtask

  // Raw read of one unit, checked against the flash model
  task automatic ops_raw_read_check(input longint unsigned ppn, input longint unsigned addr);
    bit [31:0] status;
    bit [31:0] meta[3];
    bit [95:0] expect_meta;
    int bad;
    if (!unit_programmed(ppn)) begin
      fail($sformatf("raw read of PPN 0x%0h asked for, but the unit is not programmed", ppn));
      return;
    end
    for (int w = 0; w < 512; w++) u_map.poke64(addr + 8 * w, 64'hDEAD_BEEF_0BAD_F00D);
    u_fw.reg_write64(OPS_REG_GCOP_ADDR, addr);
    ops_gcop(OPS_GCOP_RAW_READ, ppn, status);
    check(status[2:1] == OPS_RESULT_DONE, $sformatf("raw read of PPN 0x%0h ends with RESULT %0d", ppn, status[2:1]));
    for (int i = 0; i < 3; i++) u_fw.reg_read(OPS_REG_GCOP_META + 4 * i, meta[i]);

    // Compare status, metadata and data with what the flash holds
    expect_meta = nand_meta[ppn];
    check(status[5:4] == 0 && status[7:6] == 0,
          $sformatf("raw read of PPN 0x%0h: DSTAT %0d MSTAT %0d, expected CLEAN", ppn, status[5:4], status[7:6]));
    check({meta[2], meta[1], meta[0]} == expect_meta,
          $sformatf("raw read of PPN 0x%0h: GCOP_META 0x%0h, flash holds 0x%0h", ppn, {meta[2], meta[1], meta[0]},
                    expect_meta));
    bad = 0;
    for (int w = 0; w < 512; w++)
      if (u_map.peek64(addr + 8 * w) != nand_data[ppn][w / 4][64 * (w % 4) +: 64]) bad++;
    check(bad == 0, $sformatf("raw read of PPN 0x%0h: %0d of 512 words in the raw buffer differ from flash", ppn, bad));
    cover_hit("raw_read_data");
  endtask

  // ---------------------------------------------------------------
  // gcop_raw: raw program, read and erase of a firmware superblock,
  // refusals, and raw operations while disabled
  // ---------------------------------------------------------------
  task automatic test_gcop_raw();
    bit ok;
    bit [31:0] v;
    bit [31:0] status;
    bit [3:0] units;
    bit [31:0] name;
    longint unsigned page_ppn;
    longint unsigned data_ppn;
    int spare;
    longint unsigned erases;
    cfg_lbads = 12;
    cfg_fw_superblocks = 2;
    preload_lpns = 64;

    // Check the GC-operation registers straight after reset
    u_fw.reg_read(REG_GCOP_STATUS, v);
    check(v[2:0] == 0, $sformatf("GCOP_STATUS reads 0x%0h after reset, expected BUSY 0 and RESULT 0", v));
    u_fw.reg_read(REG_IRQ_STATUS, v);
    check(!v[2], $sformatf("IRQ_STATUS reads 0x%0h after reset, GCOP_DONE set", v));

    bring_up(ok);
    if (!ok) return;
    u_fw.reg_read(REG_GCOP_STATUS, v);
    check(!v[0], $sformatf("GCOP_STATUS reads 0x%0h after bring-up, BUSY set", v));
    fill_units(64, 32);

    // Program page 0 of firmware superblock 1 on die 2 with three units and a pad
    units = 4'b1011;
    name = 32'h5A5A_0001;
    page_ppn = make_ppn(1, 0, 2, 0);
    for (int u = 0; u < 4; u++)
      for (int w = 0; w < 512; w++)
        u_map.poke64(cfg_raw_base + 4096 * u + 8 * w, units[u] ? ops_word(name + u, w) : 64'hDEAD_BEEF_0BAD_F00D);
    u_fw.reg_write64(OPS_REG_GCOP_ADDR, cfg_raw_base);
    u_fw.reg_write(OPS_REG_GCOP_UNITS, units);
    u_fw.reg_write(OPS_REG_GCOP_NAME, name);
    ops_gcop(OPS_GCOP_RAW_PROGRAM, page_ppn, status);
    check(status[2:1] == OPS_RESULT_DONE, $sformatf("raw program ends with RESULT %0d", status[2:1]));
    for (int u = 0; u < 4; u++) begin
      longint unsigned ppn;
      int bad;
      ppn = make_ppn(1, 0, 2, u);
      if (!unit_programmed(ppn)) begin
        fail($sformatf("raw program left unit %0d of PPN 0x%0h erased", u, page_ppn));
        continue;
      end
      if (!units[u]) begin
        check(meta_kind(nand_meta[ppn]) == KIND_PAD, $sformatf("raw program unit %0d outside GCOP_UNITS has kind 0x%0h",
                                                               u, meta_kind(nand_meta[ppn])));
        continue;
      end
      check(nand_meta[ppn] == {KIND_RAW, 48'd0, name},
            $sformatf("raw program unit %0d metadata 0x%0h, expected 0x%0h", u, nand_meta[ppn], {KIND_RAW, 48'd0, name}));
      bad = 0;
      for (int w = 0; w < 512; w++) if (nand_data[ppn][w / 4][64 * (w % 4) +: 64] != ops_word(name + u, w)) bad++;
      check(bad == 0, $sformatf("raw program unit %0d: %0d of 512 words differ from the raw buffer", u, bad));
    end
    cover_hit("raw_program");

    // Read the programmed units back, then erase the block
    ops_raw_read_check(make_ppn(1, 0, 2, 0), cfg_raw_base + 'h1_0000);
    ops_raw_read_check(make_ppn(1, 0, 2, 3), cfg_raw_base + 'h1_0000);
    ops_gcop(OPS_GCOP_RAW_ERASE, make_ppn(1, 0, 2, 0), status);
    check(status[2:1] == OPS_RESULT_DONE, $sformatf("raw erase ends with RESULT %0d", status[2:1]));
    check(!unit_programmed(make_ppn(1, 0, 2, 0)) && nand_next_page[block_key(1, 2)] == 0,
          "raw erase of superblock 1 die 2 left the block programmed");

    // Refuse raw operations on superblocks the FTL owns while enabled
    spare = free_list[free_list.size() - 1];
    data_ppn = latest_copy(5);
    ops_gcop(OPS_GCOP_RAW_READ, data_ppn, status);
    check(status[2:1] == OPS_RESULT_REFUSED, $sformatf("raw read of data superblock %0d while enabled ends with RESULT %0d",
                                                       ppn_sb(data_ppn), status[2:1]));
    erases = stat_erases;
    ops_gcop(OPS_GCOP_RAW_ERASE, make_ppn(spare, 0, 0, 0), status);
    check(status[2:1] == OPS_RESULT_REFUSED, $sformatf("raw erase of free superblock %0d while enabled ends with RESULT %0d",
                                                       spare, status[2:1]));
    check(stat_erases == erases, "a refused raw erase reached the flash");
    ops_gcop(OPS_GCOP_RAW_PROGRAM, make_ppn(spare, 0, 0, 0), status);
    check(status[2:1] == OPS_RESULT_REFUSED, $sformatf("raw program of free superblock %0d while enabled ends with RESULT %0d",
                                                       spare, status[2:1]));
    check(!unit_programmed(make_ppn(spare, 0, 0, 0)), "a refused raw program reached the flash");
    void'(read_lba(5 << (12 - cfg_lbads), sectors_per_unit() - 1));

    // Disable the FTL, then read a data unit and erase a free block
    wait_idle();
    fw_pause(1, ok);
    check(ok, "FTL did not reach paused before it was disabled");
    u_fw.reg_write(REG_CTRL, 2);
    u_fw.reg_wait(REG_STATUS, STATUS_ENABLED, 0, 20000, ok);
    check(ok, "FTL_STATUS.ENABLED did not fall after ENABLE was cleared");
    u_fw.reg_read(REG_GCOP_STATUS, v);
    check(!v[0], $sformatf("GCOP_STATUS reads 0x%0h while disabled, BUSY set", v));
    ops_raw_read_check(data_ppn, cfg_raw_base + 'h2_0000);
    ops_gcop(OPS_GCOP_RAW_PROGRAM, make_ppn(spare, 0, 0, 0), status);
    check(status[2:1] == OPS_RESULT_REFUSED, $sformatf("raw program of free superblock %0d while disabled ends with RESULT %0d",
                                                       spare, status[2:1]));
    check(!unit_programmed(make_ppn(spare, 0, 0, 0)), "a refused raw program reached the flash");
    ops_gcop(OPS_GCOP_RAW_ERASE, make_ppn(spare, 0, 3, 0), status);
    check(status[2:1] == OPS_RESULT_DONE, $sformatf("raw erase of free superblock %0d while disabled ends with RESULT %0d",
                                                    spare, status[2:1]));
    cover_hit("raw_while_disabled");

    // Enable again and read every unit back
    u_fw.reg_write(REG_CTRL, 1);
    u_fw.reg_wait(REG_STATUS, STATUS_ENABLED, STATUS_ENABLED, 20000, ok);
    check(ok, "FTL_STATUS.ENABLED did not rise after ENABLE was set again");
    read_units(0, 96);
    quiesce_and_audit("after raw operations");
  endtask

  // ---------------------------------------------------------------
  // event_log: the event log filled past its depth and drained
  // ---------------------------------------------------------------
  task automatic ops_read_lost(input int lpn);
    ftl_cmd c;
    c = make_cmd(OPC_READ, longint'(lpn) << (12 - cfg_lbads), sectors_per_unit() - 1);
    c.exp_status = ST_READ_ERR;
    void'(submit_cmd(c));
    wait_cmd(c);
    wait_cycles(200);
  endtask

  task automatic ops_expect_events(input longint unsigned ppns[$], input bit overflow);
    bit [31:0] head;
    bit [31:0] value;
    bit [31:0] irq;
    foreach (ppns[i]) begin
      u_fw.reg_read(REG_EVT_HEAD, head);
      u_fw.reg_read(REG_EVT_VALUE, value);
      check(head[31] && head[3:0] == OPS_EVT_ERASED_READ && value == ppns[i][31:0],
            $sformatf("event %0d: EVT_HEAD 0x%0h EVT_VALUE 0x%0h, expected ERASED_READ of PPN 0x%0h", i, head, value,
                      ppns[i]));
      check(head[30] == (overflow && i == 0),
            $sformatf("event %0d: OVERFLOW %0d, expected %0d", i, head[30], overflow && i == 0));
      u_fw.reg_read(REG_IRQ_STATUS, irq);
      check(irq[0], $sformatf("IRQ_STATUS 0x%0h has EVENT clear with %0d events logged", irq, ppns.size() - i));
      u_fw.reg_write(REG_EVT_POP, 1);
    end
    u_fw.reg_read(REG_EVT_HEAD, head);
    check(!head[31] && !head[30], $sformatf("EVT_HEAD reads 0x%0h after %0d pops, expected an empty log", head, ppns.size()));
    u_fw.reg_read(REG_IRQ_STATUS, irq);
    check(!irq[0], $sformatf("IRQ_STATUS 0x%0h has EVENT set with the log empty", irq));
  endtask

  task automatic test_event_log();
    bit ok;
    bit [31:0] head;
    longint unsigned lost[$];
    longint unsigned logged[$];
    cfg_lbads = 12;
    preload_lpns = 64;
    bring_up(ok);
    if (!ok) return;
    u_fw.reg_read(REG_EVT_HEAD, head);
    check(head == 0, $sformatf("EVT_HEAD reads 0x%0h after bring-up", head));

    // Wipe the flash copy of twelve units behind the FTL, so their Reads find them erased
    for (int lpn = 0; lpn < 12; lpn++) begin
      longint unsigned ppn;
      ppn = latest_copy(lpn);
      nand_meta.delete(ppn);
      nand_data.delete(ppn);
      nand_prog_cycle.delete(ppn);
      lost.push_back(ppn);
    end

    // Fill the log past its depth, one Read at a time
    for (int lpn = 0; lpn < 12; lpn++) ops_read_lost(lpn);
    logged = lost[0:OPS_EVT_DEPTH-1];
    $display("[%0d] event_log: %0d erased Reads done, %0d events expected in the log", cycle, lost.size(), logged.size());
    ops_expect_events(logged, 1);
    cover_hit("event_log_overflow");

    // Log a few more and drain again
    logged.delete();
    for (int lpn = 9; lpn < 12; lpn++) begin
      ops_read_lost(lpn);
      logged.push_back(lost[lpn]);
    end
    ops_expect_events(logged, 0);

    // Write the lost units again and read them back
    fill_units(0, 12);
    read_units(0, 64);
    quiesce_and_audit("after the event log");
  endtask

  // ---------------------------------------------------------------
  // flush_queue: eight Flush or FUA commands in flight with more offered
  // ---------------------------------------------------------------
  int ops_flush_max;

  function automatic int ops_flush_in_flight();
    int n;
    n = 0;
    for (int t = 0; t < 128; t++) begin
      ftl_cmd c;
      c = u_media.tag_cmd[t];
      if (c != null && c.state == 2 && (c.opcode == OPC_FLUSH || (c.opcode == OPC_WRITE && c.fua))) n++;
    end
    return n;
  endfunction

  task automatic ops_flush_watch();
    forever begin
      @(posedge clk);
      if (ops_flush_in_flight() > ops_flush_max) ops_flush_max = ops_flush_in_flight();
    end
  endtask

  task automatic test_flush_queue();
    bit ok;
    ftl_cmd batch[$];
    cfg_lbads = 12;
    cfg_idle_timer = 60000;
    flash_t_prog_min = 6000;
    flash_t_prog_max = 8000;
    bring_up(ok);
    if (!ok) return;
    fork
      ops_flush_watch();
    join_none
    for (int round = 0; round < 4; round++) begin
      batch.delete();
      // Leave an open page, then offer Flushes and FUA Writes at once
      for (int u = 0; u < 3; u++) void'(write_lba(round * 64 + u, 0));
      wait_idle();
      for (int i = 0; i < 16; i++) begin
        if (i % 4 == 3) batch.push_back(write_lba(round * 64 + 8 + i, 0, 1));
        else batch.push_back(flush_cmd());
      end

      // Stop at the first command with no done, so the run does not sit out the final wait
      foreach (batch[i]) begin
        wait_cmd(batch[i], 200000);
        if (batch[i].state != 3) break;
      end
      if (n_fail > 0) begin
        dump_state();
        report();
      end
      $display("[%0d] flush_queue: round %0d done, at most %0d Flush or FUA commands in flight", cycle, round,
               ops_flush_max);
    end
    check(ops_flush_max >= 8, $sformatf("at most %0d Flush or FUA commands were in flight, the test needs eight",
                                        ops_flush_max));
    cover_hit("flush_queue_full");
    read_units(0, 4 * 64);
  endtask

  task automatic run_ops_test(input string name);
    case (name)
      "gcop_raw":         test_gcop_raw();
      "event_log":        test_event_log();
      "flush_queue":      test_flush_queue();
      default:            run_abort_test(name);
    endcase
  endtask
