  // Random aborts

  localparam int ABORT_TRIGGER_KINDS = 7;

  // Host units written by good Writes, and units of dropped Writes, since the last counter check
  longint unsigned abort_good_units_base;
  longint unsigned abort_dropped_units;
  bit [63:0] abort_counter_base;

  function automatic string abort_trigger_name(int kind);
    case (kind)
      u_media.TRIG_CMD_TRANSFER: return "a command transfer";
      u_media.TRIG_H2M_BEAT:     return "an H2M beat";
      u_media.TRIG_H2M_FIRST:    return "the first beat of an H2M packet";
      u_media.TRIG_M2H_LAST:     return "the last beat of an M2H packet";
      u_media.TRIG_DONE_OFFER:   return "a done offer";
      u_media.TRIG_CMD_OFFER:    return "a command offer";
      default:                   return "a timeout";
    endcase
  endfunction

  // One Read, Write or Flush over a window of LBAs that runs past the end of the drive
  function automatic ftl_cmd abort_random_cmd(longint unsigned first_lba, longint unsigned span_lbas);
    ftl_cmd c;
    int r;
    int nsect;
    longint unsigned slba;
    r = $urandom_range(99);
    nsect = $urandom_range(4 * sectors_per_unit(), 1);
    if ($urandom_range(2) == 0) nsect = sectors_per_unit();
    slba = first_lba + $urandom_range(int'(span_lbas - 1));
    if ($urandom_range(2) == 0) slba = slba - (slba % sectors_per_unit());

    // Send a few far past the end of the drive
    if ($urandom_range(49) == 0) slba = 64'h1_0000_0000 + $urandom_range(1 << 20);

    if (r < 5) begin
      c = make_cmd(OPC_FLUSH, 0, 0);
      if ($urandom_range(1)) c.nsid = 32'hFFFF_FFFF;
    end else if (r < 50) begin
      c = make_cmd(OPC_READ, slba, nsect - 1);
    end else begin
      c = make_cmd(OPC_WRITE, slba, nsect - 1, $urandom_range(9) == 0);
    end
    return submit_cmd(c);
  endfunction

  // Check the event log, the status and the host write counter at a quiesce point
  task automatic abort_random_counters(input string where);
    bit [31:0] head;
    bit [31:0] value;
    bit [63:0] written;
    longint unsigned good;
    longint unsigned delta;
    bit ok;

    // Expect no event and no fatal or read-only state
    u_fw.reg_read(REG_EVT_HEAD, head);
    if (head[31]) begin
      u_fw.reg_read(REG_EVT_VALUE, value);
      fail($sformatf("%s: FTL event type %0d value 0x%0h", where, head[3:0], value));
    end
    u_fw.reg_read(REG_STATUS, value);
    check(!value[3] && !value[4], $sformatf("%s: FTL_STATUS 0x%0h has FATAL or READ_ONLY set", where, value));

    // Units written to the map lie between the good Writes' and those plus every dropped Write's
    fw_pause(1, ok);
    check(ok, $sformatf("%s: FTL did not reach paused and idle before the counters were read", where));
    u_fw.reg_read64(REG_CNT_HOST_WR, written);
    fw_pause(0, ok);
    good = stat_host_units_written - abort_good_units_base;
    delta = written - abort_counter_base;
    check(written >= abort_counter_base && delta >= good && delta <= good + abort_dropped_units,
          $sformatf("%s: CNT_HOST_WRITE rose by %0d, with %0d units of good Writes and %0d of dropped ones", where,
                    delta, good, abort_dropped_units));
    $display("[%0d] abort_random %s: CNT_HOST_WRITE rose by %0d, %0d units of good Writes, %0d of dropped ones",
             cycle, where, delta, good, abort_dropped_units);
    if (delta > good) stat_host_units_written += delta - good;
    abort_counter_base = written;
    abort_good_units_base = stat_host_units_written;
    abort_dropped_units = 0;
  endtask

  // Audit, then read every unit of the window back through the host path
  task automatic abort_random_audit(input string where, input int first_lpn, input int count);
    quiesce_and_audit(where);
    abort_random_counters(where);
    for (int u = 0; u < count; u++) begin
      while (u_media.outstanding() >= u_media.tag_pool) @(posedge clk);
      void'(read_lba(longint'(first_lpn + u) << (12 - cfg_lbads), sectors_per_unit() - 1));
    end
    wait_all(100000, 1);
    $display("[%0d] abort_random %s: %0d units read back", cycle, where, count);
  endtask

  // ---------------------------------------------------------------
  // abort_random: aborts timed from port events under random traffic
  // ---------------------------------------------------------------
  task automatic test_abort_random();
    bit ok;
    int rounds;
    int audit_every;
    int window_units;
    int window_first;
    int fired[ABORT_TRIGGER_KINDS];
    int tag_drops[128];
    bit tag_dropped_before[128];
    int reused_writes_near;
    int writes_dropped_in_flight;
    bit [63:0] counter;

    cfg_lbads = ($urandom_range(1) == 0) ? 9 : 12;
    cfg_dies = 4;
    cfg_pages = 4;
    cfg_superblocks = 32;
    cfg_capacity_units = 1024;
    preload_lpns = 896;
    window_units = 192;
    window_first = cfg_capacity_units - window_units;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 300;
    if (!$value$plusargs("AUDIT_EVERY=%d", audit_every)) audit_every = 50;
    bring_up(ok);
    if (!ok) return;
    u_media.tag_pool = 12;
    u_media.h2m_order = 2;
    u_media.check_write_done_data = 1;
    $display("[%0d] abort_random: LBADS %0d, %0d rounds over LPNs %0d to %0d and past the end, tags 0 to %0d", cycle,
             cfg_lbads, rounds, window_first, cfg_capacity_units - 1, u_media.tag_pool - 1);

    // Take the counter base with nothing in flight
    fw_pause(1, ok);
    u_fw.reg_read64(REG_CNT_HOST_WR, counter);
    fw_pause(0, ok);
    abort_counter_base = counter;
    abort_good_units_base = stat_host_units_written;
    abort_dropped_units = 0;

    for (int round = 0; round < rounds; round++) begin
      ftl_cmd cmds[$];
      int ncmd;
      int kind;
      int aborts_before;
      int dropped;
      int done_ok;
      longint unsigned t0;

      // Pick this round's port timing
      u_media.h2m_read_lat_max = ($urandom_range(2) == 0) ? $urandom_range(3, 1) : 24;
      u_media.abort_fall_wait = $urandom_range(30);
      u_media.abort_done_wait = ($urandom_range(3) == 0) ? $urandom_range(12, 2) : 1;
      bp_done_ready = ($urandom_range(1) == 0) ? 70 : 100;
      bp_cmd_valid = ($urandom_range(1) == 0) ? 70 : 100;

      // Arm the abort on a port event
      kind = $urandom_range(ABORT_TRIGGER_KINDS - 1, 1);
      ncmd = $urandom_range(14, 3);
      u_media.abort_trigger_skip = 0;
      u_media.abort_delay = $urandom_range(1) ? $urandom_range(6) : $urandom_range(30);
      case (kind)
        u_media.TRIG_CMD_TRANSFER: u_media.abort_trigger_skip = $urandom_range(ncmd - 1);
        u_media.TRIG_H2M_BEAT:     u_media.abort_trigger_skip = $urandom_range(400);
        u_media.TRIG_H2M_FIRST:    u_media.abort_trigger_skip = $urandom_range(6);
        u_media.TRIG_M2H_LAST:     u_media.abort_trigger_skip = $urandom_range(6);
        u_media.TRIG_DONE_OFFER: begin
          u_media.abort_trigger_skip = $urandom_range(ncmd - 1);
          if ($urandom_range(1)) u_media.abort_delay = 0;
        end
        default: begin
          u_media.abort_trigger_skip = $urandom_range(ncmd - 1);
          if ($urandom_range(1)) u_media.abort_delay = 0;
        end
      endcase
      aborts_before = u_media.stat_aborts;
      u_media.abort_trigger = kind;

      // Offer the commands, with gaps now and then
      for (int i = 0; i < ncmd; i++) begin
        cmds.push_back(abort_random_cmd(longint'(window_first) << (12 - cfg_lbads),
                                        longint'(window_units + 16) << (12 - cfg_lbads)));
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(40, 1));
      end

      // Fall back to an abort now if the event never came
      t0 = cycle;
      while (u_media.stat_aborts == aborts_before && cycle < t0 + 30000) @(posedge clk);
      if (u_media.stat_aborts == aborts_before) begin
        u_media.abort_trigger = u_media.TRIG_NONE;
        u_media.abort_cycle = cycle + 1;
        kind = 0;
        while (u_media.stat_aborts == aborts_before && cycle < t0 + 40000) @(posedge clk);
      end
      check(u_media.stat_aborts > aborts_before, $sformatf("round %0d: the abort request never rose", round));
      if (u_media.stat_aborts == aborts_before) begin
        dump_state();
        report();
      end
      fired[kind]++;

      // Queue a few commands for the end of the abort
      for (int i = $urandom_range(4); i > 0; i--)
        cmds.push_back(abort_random_cmd(longint'(window_first) << (12 - cfg_lbads),
                                        longint'(window_units + 16) << (12 - cfg_lbads)));

      // Wait for the handshake, and end the test at once on a missing acknowledge or an H2M stall, because
      // the checkers would otherwise fail every cycle until the watchdog
      t0 = cycle;
      while (u_media.abort_on && cycle < t0 + 40000) @(posedge clk);
      check(!u_media.abort_on, $sformatf("round %0d: abort handshake did not finish in 40000 cycles", round));
      if (u_media.abort_on || u_media.abort_ack_cycle <= u_media.abort_rise_cycle || u_media.stat_h2m_stalls > 0) begin
        $display("[%0d] abort_random: round %0d ends the test, request %0d cycles after %s", cycle, round,
                 u_media.abort_delay, abort_trigger_name(kind));
        dump_state();
        report();
      end

      // Record what the abort dropped
      for (int t = 0; t < 128; t++) begin
        if (u_media.abort_tags[t]) begin
          tag_drops[t]++;
        end
      end
      foreach (cmds[i]) begin
        ftl_cmd c;
        c = cmds[i];
        if (c.state != 4 || c.opcode != OPC_WRITE) continue;
        if (c.exp_status == ST_OK) abort_dropped_units += c.nchunks;
        if (c.next_chunk > 0) writes_dropped_in_flight++;
        if (tag_dropped_before[c.tag] && c.accept_cycle + 6 >= u_media.abort_rise_cycle &&
            u_media.h2m_first_beat_at.exists(c.serial) && u_media.h2m_first_beat_at[c.serial] <= c.accept_cycle + 3) begin
          reused_writes_near++;
          cover_hit("abort_reused_write_first_beat_near");
          $display("[%0d] abort_random: Write on tag %0d, dropped before, taken at %0d, first H2M beat %0d and request %0d cycles later",
                   cycle, c.tag, c.accept_cycle, u_media.h2m_first_beat_at[c.serial] - c.accept_cycle,
                   longint'(u_media.abort_rise_cycle + 1) - longint'(c.accept_cycle));
        end
      end
      for (int t = 0; t < 128; t++) if (u_media.abort_tags[t]) tag_dropped_before[t] = 1;

      // Commands after the abort finish, and Reads among them are checked against the logical disk
      wait_all(100000, 1);
      dropped = 0;
      done_ok = 0;
      foreach (cmds[i]) begin
        check(cmds[i].state == 3 || cmds[i].state == 4,
              $sformatf("round %0d: command %0d in state %0d after the round", round, cmds[i].serial, cmds[i].state));
        if (cmds[i].state == 4) dropped++;
        else done_ok++;
      end
      $display("[%0d] abort_random: round %0d, %0d commands, request at %0d, %0d cycles after %s on tag %0d, ack after %0d, %0d dropped, %0d done",
               cycle, round, cmds.size(), u_media.abort_rise_cycle + 1, u_media.abort_delay, abort_trigger_name(kind),
               u_media.abort_trigger_tag, u_media.abort_ack_cycle - u_media.abort_rise_cycle, dropped, done_ok);

      // Audit every few rounds and at the end
      if ((round + 1) % audit_every == 0 || round == rounds - 1)
        abort_random_audit($sformatf("after round %0d", round), window_first, window_units);
    end

    // Report the stimulus reached
    bp_done_ready = 70;
    bp_cmd_valid = 70;
    for (int k = 0; k < ABORT_TRIGGER_KINDS; k++)
      $display("[%0d] abort_random: %0d aborts after %s", cycle, fired[k], abort_trigger_name(k));
    $display("[%0d] abort_random: %0d aborts, %0d with the request and a done rising together, %0d with a done already offered, %0d dones raised during an abort, %0d dones discarded, %0d commands taken during an abort",
             cycle, u_media.stat_aborts, u_media.stat_abort_with_done, u_media.stat_abort_done_early,
             u_media.stat_abort_done_after, u_media.stat_abort_dones, u_media.stat_abort_taken);
    $display("[%0d] abort_random: %0d Writes dropped with chunks started, %0d Writes on a reused tag with the first beat near the request, %0d erases",
             cycle, writes_dropped_in_flight, reused_writes_near, stat_erases);

    // Every trigger fired, and every tag was dropped by several aborts
    for (int k = 1; k < ABORT_TRIGGER_KINDS; k++)
      check(fired[k] > 0, $sformatf("no abort followed %s", abort_trigger_name(k)));
    for (int t = 0; t < u_media.tag_pool; t++)
      check(tag_drops[t] >= 2, $sformatf("tag %0d was dropped by %0d aborts", t, tag_drops[t]));
    check(u_media.stat_abort_taken > 0, "no command was taken during an abort");
    check(writes_dropped_in_flight > 0, "no Write was dropped with its chunks started");
  endtask
