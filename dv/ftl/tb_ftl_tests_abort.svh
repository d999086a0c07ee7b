  // Abort tests

  // Beats of dropped Writes that must never reach flash, by data, with the Write's serial
  int abort_banned[bit [255:0]];
  int abort_banned_hits;
  int abort_prog_beat;
  // First H2M beat offered and last beat taken for each tag, since the test last cleared them
  longint unsigned abort_first_beat[128];
  longint unsigned abort_last_beat[128];

  // Watch H2M packets and program data
  always @(posedge clk) begin
    if (rst) begin
      abort_prog_beat = 0;
      for (int t = 0; t < 128; t++) begin
        abort_first_beat[t] = 0;
        abort_last_beat[t] = 0;
      end
    end else begin
      if (h2m_tvalid && abort_first_beat[h2m_tid] == 0) abort_first_beat[h2m_tid] = cycle;
      if (h2m_tvalid && h2m_tready && h2m_tlast) abort_last_beat[h2m_tid] = cycle;
      if (fprog_tvalid && fprog_tready) begin
        if (abort_banned.exists(fprog_tdata)) begin
          abort_banned_hits++;
          if (abort_banned_hits <= 4) begin
            ftl_cmd c;
            c = cmd_log[abort_banned[fprog_tdata]];
            fail($sformatf("program data of operation %0d unit %0d beat %0d carries data of the dropped Write tag %0d SLBA %0d",
                           fprog_tid, fprog_tdest, abort_prog_beat, c.tag, c.slba));
          end
        end
        abort_prog_beat = fprog_tlast ? 0 : abort_prog_beat + 1;
      end
    end
  end

  // Ban every beat of a Write's data from flash
  function automatic void abort_ban(ftl_cmd c);
    for (int k = 0; k < c.nchunks; k++)
      for (int b = 0; b < chunk_bytes(c, k) / 32; b++) abort_banned[u_media.h2m_beat_data(c, k, b)] = c.serial;
  endfunction

  function automatic void abort_unban(ftl_cmd c);
    for (int k = 0; k < c.nchunks; k++)
      for (int b = 0; b < chunk_bytes(c, k) / 32; b++) abort_banned.delete(u_media.h2m_beat_data(c, k, b));
  endfunction

  // Remove a Write from the logical disk, so that a Read or audit that finds its data fails
  function automatic void abort_forget(ftl_cmd c);
    for (int s = 0; s < cmd_sectors(c); s++) begin
      longint unsigned sector;
      sector = cmd_first_sector(c) + s;
      if (!disk.exists(sector)) continue;
      for (int i = disk[sector].size() - 1; i >= 0; i--) if (disk[sector][i].token == c.token) disk[sector].delete(i);
    end
  endfunction

  // Run one command to its done, and end the test at once on a hang
  task automatic abort_run(input ftl_cmd c, input string what);
    wait_cmd(c, u_media.stat_h2m_stalls > 0 ? 3000 : 50000);
    if (c.state != 3) begin
      dump_state();
      report();
    end
    check(c.status == ST_OK, $sformatf("%s (tag %0d LPN %0d) after an abort done with 0x%0h", what, c.tag,
                                       first_unit(c), c.status));
  endtask

  // Wait for an abort handshake the media model has been told to start
  // After an H2M stall a shorter wait ends the test, because the stall has already failed it.
  task automatic abort_finish(input int aborts_before, input string what);
    longint unsigned t0;
    int limit;
    t0 = cycle;
    limit = 20000;
    while (u_media.stat_aborts == aborts_before && cycle < t0 + limit) begin
      @(posedge clk);
      if (u_media.stat_h2m_stalls > 0) limit = 2000;
    end
    while (u_media.abort_on && cycle < t0 + 2 * limit) begin
      @(posedge clk);
      if (u_media.stat_h2m_stalls > 0) limit = 2000;
    end
    if (u_media.stat_aborts == aborts_before || u_media.abort_on) begin
      fail($sformatf("abort %s did not finish in %0d cycles", what, cycle - t0));
      dump_state();
      report();
    end
  endtask

  // Abort with no command in flight
  task automatic abort_idle();
    int aborts_before;
    aborts_before = u_media.stat_aborts;
    u_media.abort_cycle = cycle + 2;
    abort_finish(aborts_before, "with no command in flight");
  endtask

  // Wait until no H2M packet is started or in progress
  task automatic abort_h2m_quiet();
    longint unsigned t0;
    t0 = cycle;
    while ((u_media.h2m_active || u_media.start_q.size() > 0 || h2m_tvalid) && cycle < t0 + 3000) @(posedge clk);
    check(!u_media.h2m_active && u_media.start_q.size() == 0, "H2M packet still under way 3000 cycles after an abort");
  endtask

  int abort_offset_seen[int];
  int abort_dropped_writes;
  int abort_chunks_before;
  int abort_chunks_after;
  int abort_next_lpn;
  int abort_write_latency_max;

  // Complete a Read and a Write on a tag, the Read first or last
  task automatic abort_commands(input int tag, input bit read_last);
    ftl_cmd r;
    ftl_cmd w;
    int read_lpn;
    int write_lpn;
    read_lpn = abort_next_lpn % 32;
    write_lpn = 32 + abort_next_lpn % 16;
    abort_next_lpn++;
    u_media.force_tag = tag;
    if (!read_last) begin
      r = read_lba(longint'(read_lpn), 0);
      abort_run(r, "Read");
    end
    w = write_lba(longint'(write_lpn), 0);
    abort_run(w, "Write");
    if (w.state == 3 && int'(w.done_cycle - w.accept_cycle) > abort_write_latency_max)
      abort_write_latency_max = int'(w.done_cycle - w.accept_cycle);
    if (read_last) begin
      r = read_lba(longint'(read_lpn), 0);
      abort_run(r, "Read");
    end
    u_media.force_tag = -1;
  endtask

  // One 4 KiB Write on a tag, with the request rising the given number of cycles after its transfer.
  // Returns the transfer cycle, the cycle the FTL saw the request and the cycle the chunk's first beat
  // was offered (0 if none).
  task automatic abort_write(input int tag, input int offset, input longint unsigned slba,
                             output longint unsigned taken, output longint unsigned request,
                             output longint unsigned first_beat);
    ftl_cmd w;
    int aborts_before;
    int actual;
    longint unsigned t0;

    // Wait for a credit in hand, so that the chunk starts with the transfer
    t0 = cycle;
    while (u_media.credits == 0 && cycle < t0 + 5000) @(posedge clk);
    check(u_media.credits > 0, "no H2M credit in hand before the aborted Write");

    // Offer the Write and raise the request after its transfer
    w = make_cmd(OPC_WRITE, slba, 0);
    w.token = next_token++;
    w.nchunks = chunk_count(w);
    abort_ban(w);
    abort_first_beat[tag] = 0;
    abort_last_beat[tag] = 0;
    aborts_before = u_media.stat_aborts;
    u_media.abort_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    u_media.abort_offset = offset;
    u_media.abort_tag = tag;
    u_media.force_tag = tag;
    void'(submit_cmd(w));
    abort_finish(aborts_before, $sformatf("%0d cycles after a Write", offset));
    u_media.abort_tag = -1;
    u_media.force_tag = -1;

    // Check the timing asked for
    if (verbose)
      $display("[%0d] abort_chunk: Write SLBA %0d on tag %0d taken at %0d, request at %0d, first beat offered at %0d, state %0d",
               cycle, slba, tag, w.accept_cycle, u_media.abort_rise_cycle + 1, abort_first_beat[tag], w.state);
    taken = w.accept_cycle;
    request = u_media.abort_rise_cycle + 1;
    first_beat = abort_first_beat[tag];
    actual = int'(longint'(request) - longint'(taken));
    check(w.state >= 2 && w.tag == tag, $sformatf("aborted Write in state %0d on tag %0d, expected taken on tag %0d",
                                                  w.state, w.tag, tag));
    if (offset == 0)
      check(actual == 0 || actual == -1,
            $sformatf("request seen %0d cycles after the Write's transfer, expected 0 or -1", actual));
    else
      check(actual == offset, $sformatf("request seen %0d cycles after the Write's transfer, expected %0d", actual, offset));
    abort_offset_seen[actual] = abort_offset_seen.exists(actual) ? abort_offset_seen[actual] + 1 : 1;
    if (offset >= 1)
      check(first_beat == taken + 2,
            $sformatf("first beat of the aborted Write's chunk offered at cycle %0d, transfer at %0d", first_beat, taken));
    if (first_beat != 0 && first_beat < request) abort_chunks_before++;
    else if (first_beat != 0) abort_chunks_after++;

    // The Write is dropped with no done, and its data may stay only if its chunk ended before the request
    check(w.state == 4, $sformatf("Write on tag %0d aborted %0d cycles after its transfer is in state %0d, expected dropped",
                                  tag, offset, w.state));
    abort_dropped_writes++;
    if (abort_last_beat[tag] != 0 && abort_last_beat[tag] < request) begin
      abort_unban(w);
      cover_hit("abort_chunk_ended_before_request");
    end else begin
      abort_forget(w);
    end
    abort_h2m_quiet();
  endtask

  function automatic longint unsigned abort_slba(bit out_of_range);
    abort_next_lpn++;
    return out_of_range ? 128 + (abort_next_lpn * 7) % 96 : 64 + abort_next_lpn % 64;
  endfunction

  // ---------------------------------------------------------------
  // abort_chunk: aborts early in a Write's first chunk, on tags with every kind of history
  // ---------------------------------------------------------------
  task automatic test_abort_chunk();
    bit ok;
    int passes;
    int tags[4];
    bit [63:0] written;
    longint unsigned taken;
    longint unsigned request;
    longint unsigned first_beat;
    int lpns[$];

    cfg_lbads = 12;
    cfg_capacity_units = 128;
    cfg_frames = 4;
    cfg_superblocks = 40;
    cfg_dies = 4;
    cfg_dir_base = 64'h0000_0000_1000_0000;
    if (!$value$plusargs("PASSES=%d", passes)) passes = 6;
    bring_up(ok);
    if (!ok) return;

    // Start every chunk as early as the block can
    bp_h2m_valid = 100;
    u_media.h2m_read_lat_max = 1;
    tags = '{82, 5, 64, 127};

    // Fill the units the Reads use, on one tag so that the others stay unused
    u_media.force_tag = 1;
    fill_units(0, 32);
    u_media.force_tag = -1;
    $display("[%0d] abort_chunk: LPNs 0 to 31 written on tag 1", cycle);

    // Directed: tag 82 carries a Write that completes, then one abort, then an out-of-range Write whose
    // first beat comes two cycles after its transfer, with the request one cycle later
    abort_commands(82, 0);
    abort_idle();
    abort_write(82, 3, 133, taken, request, first_beat);
    $display("[%0d] abort_chunk: directed Write SLBA 133 on tag 82 taken at %0d, first beat offered at %0d, request at %0d",
             cycle, taken, first_beat, request);
    check(first_beat == taken + 2 && request == taken + 3,
          $sformatf("directed case ran with the first beat %0d and the request %0d cycles after the transfer",
                    first_beat - taken, request - taken));
    abort_commands(17, 0);
    abort_commands(18, 1);
    $display("[%0d] abort_chunk: commands after the directed abort done", cycle);

    // Directed: the tag's last command is a Write dropped late in its chunk, and the out-of-range Write
    // follows with the request one, two and three cycles after its transfer
    for (int offset = 1; offset <= 3; offset++) begin
      abort_commands(82, 0);
      abort_write(82, 8 + 6 * offset, 101, taken, request, first_beat);
      abort_write(82, offset, 133, taken, request, first_beat);
      abort_commands(17, 0);
      abort_commands(18, 1);
      $display("[%0d] abort_chunk: directed Write SLBA 133 on tag 82 after a dropped Write, taken at %0d, request at %0d, first beat offered at %0d, %0d failed checks",
               cycle, taken, request, first_beat, n_fail);
    end

    // Sweep the request over the first 24 cycles after a Write's transfer. Between a tag's last
    // command and the swept Write come the abort that dropped that command (odd passes) and 0, 1 or 2
    // aborts with nothing in flight, so both epoch parities meet. Other tags carry the commands that
    // must complete after each abort.
    for (int pass = 0; pass < passes; pass++) begin
      int tag;
      int other;
      int gaps;
      bit dropped;
      tag = tags[pass % 4];
      other = tags[(pass + 1) % 4];
      gaps = (pass / 2) % 3;
      dropped = pass % 2;
      for (int offset = 0; offset < 24; offset++) begin
        bit out_of_range;
        longint unsigned slba;
        out_of_range = ((offset + pass / 2) % 2) == 1;
        if (dropped) abort_write(tag, (offset * 5) % 23 + 1, abort_slba(offset % 3 == 0), taken, request, first_beat);
        else abort_commands(tag, offset % 2);
        abort_commands(other, offset % 2);
        repeat (gaps) abort_idle();
        slba = abort_slba(out_of_range);
        abort_write(tag, offset, slba, taken, request, first_beat);
      end
      abort_commands(other, 0);
      $display("[%0d] abort_chunk: pass %0d on tag %0d, last command %s, %0d aborts with nothing in flight, %0d aborts so far, %0d failed checks",
               cycle, pass, tag, dropped ? "dropped" : "done", gaps, u_media.stat_aborts, n_fail);
    end

    // Abort the first command of unused tags at every offset
    for (int offset = 0; offset < 24; offset++) begin
      abort_write(100 + offset, offset, abort_slba(offset % 2 == 1), taken, request, first_beat);
      abort_commands(17, offset % 2);
    end
    $display("[%0d] abort_chunk: first commands of tags 100 to 123 aborted, %0d aborts so far, %0d failed checks", cycle,
             u_media.stat_aborts, n_fail);

    foreach (abort_offset_seen[k]) $display("  request %0d cycles after the transfer: %0d Writes", k, abort_offset_seen[k]);
    for (int k = 1; k < 24; k++)
      check(abort_offset_seen.exists(k), $sformatf("no Write was aborted %0d cycles after its transfer", k));
    check(abort_offset_seen.exists(0) || abort_offset_seen.exists(-1), "no Write was taken with the request");
    check(abort_chunks_before > 0 && abort_chunks_after > 0,
          $sformatf("%0d aborted chunks began before the request and %0d after it, expected some of each",
                    abort_chunks_before, abort_chunks_after));

    // Audit the map and flash, and read every written unit back
    quiesce_and_audit("after the abort sweep");
    fw_pause(1, ok);
    check(ok, "FTL did not reach paused and idle after the abort sweep");
    u_fw.reg_read64(REG_CNT_HOST_WR, written);
    fw_pause(0, ok);
    check(written == stat_host_units_written,
          $sformatf("CNT_HOST_WRITE %0d after %0d dropped Writes, %0d units written by Writes with a good done", written,
                    abort_dropped_writes, stat_host_units_written));
    for (int i = 0; i < 48; i++) lpns.push_back(i);
    for (int i = 64; i < 128; i++) lpns.push_back(i);
    read_lpns(lpns);
    check(abort_banned_hits == 0, $sformatf("%0d program beats carried data of dropped Writes", abort_banned_hits));
    $display("[%0d] abort_chunk: %0d aborts, %0d Writes dropped (%0d chunks begun before the request, %0d after), %0d commands taken during an abort, %0d program beats of dropped data",
             cycle, u_media.stat_aborts, abort_dropped_writes, abort_chunks_before, abort_chunks_after,
             u_media.stat_abort_taken, abort_banned_hits);
  endtask

  // ---------------------------------------------------------------
  // abort_late: the started chunk of a dropped Write ends after the request falls
  // ---------------------------------------------------------------
  int late_cases;
  int late_spanning;
  int late_offset_cases[int];
  int late_ack_max;
  int late_stray_dones;

  // One 4 KiB Write on a tag, dropped by a request that rises the given number of cycles after its
  // transfer. The host reads of its chunk are slow: the first beat waits first_hold cycles and the last
  // beat 150 more.
  task automatic late_write(input int tag, input int offset, input int first_hold, input longint unsigned slba,
                            output bit late);
    ftl_cmd w;
    int aborts_before;
    int actual;
    int window;
    longint unsigned t0;
    longint unsigned request;
    longint unsigned fall;
    longint unsigned first_beat;
    longint unsigned last_beat;

    // Wait for a credit in hand, so that the chunk starts with the transfer
    t0 = cycle;
    while (u_media.credits == 0 && cycle < t0 + 5000) @(posedge clk);
    check(u_media.credits > 0, "no H2M credit in hand before the late Write");

    // Offer the Write and raise the request after its transfer
    w = make_cmd(OPC_WRITE, slba, 0);
    w.token = next_token++;
    w.nchunks = chunk_count(w);
    abort_ban(w);
    abort_first_beat[tag] = 0;
    abort_last_beat[tag] = 0;
    aborts_before = u_media.stat_aborts;
    u_media.abort_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    u_media.abort_offset = offset;
    u_media.abort_tag = tag;
    u_media.force_tag = tag;
    u_media.h2m_slow_tag = tag;
    u_media.h2m_slow_first = first_hold;
    u_media.h2m_slow_last = 150;
    void'(submit_cmd(w));
    abort_finish(aborts_before, $sformatf("%0d cycles after a late Write", offset));
    u_media.abort_tag = -1;
    u_media.force_tag = -1;
    if (int'(u_media.abort_ack_cycle - u_media.abort_rise_cycle) > late_ack_max)
      late_ack_max = int'(u_media.abort_ack_cycle - u_media.abort_rise_cycle);

    // Let the slow chunk end
    abort_h2m_quiet();
    u_media.h2m_slow_tag = -1;

    // Check the timing asked for
    request = u_media.abort_rise_cycle + 1;
    fall = u_media.abort_fall_cycle + 1;
    first_beat = abort_first_beat[tag];
    last_beat = abort_last_beat[tag];
    actual = int'(longint'(request) - longint'(w.accept_cycle));
    check(w.state >= 2 && w.tag == tag, $sformatf("late Write in state %0d on tag %0d, expected taken on tag %0d",
                                                  w.state, w.tag, tag));
    if (offset == 0)
      check(actual == 0 || actual == -1,
            $sformatf("request seen %0d cycles after the late Write's transfer, expected 0 or -1", actual));
    else
      check(actual == offset,
            $sformatf("request seen %0d cycles after the late Write's transfer, expected %0d", actual, offset));
    if (offset >= 1) begin
      check(first_beat == w.accept_cycle + 2 + first_hold,
            $sformatf("first beat of the late Write's chunk offered at cycle %0d, transfer at %0d, hold %0d",
                      first_beat, w.accept_cycle, first_hold));
      check(last_beat != 0, $sformatf("started chunk of the late Write on tag %0d never ended", tag));
    end
    late = last_beat != 0 && last_beat >= fall;
    if (late) begin
      late_cases++;
      if (first_beat < fall) late_spanning++;
      late_offset_cases[offset] = late_offset_cases.exists(offset) ? late_offset_cases[offset] + 1 : 1;
    end
    if (verbose)
      $display("[%0d] abort_late: Write SLBA %0d on tag %0d taken at %0d, request at %0d, acknowledge at %0d, fall at %0d, beats at %0d to %0d%s",
               cycle, slba, tag, w.accept_cycle, request, u_media.abort_ack_cycle + 1, fall, first_beat, last_beat,
               late ? ", late" : "");

    // The Write is dropped with no done, before or after its chunk ends
    check(w.state == 4, $sformatf("late Write on tag %0d dropped %0d cycles after its transfer is in state %0d",
                                  tag, offset, w.state));
    abort_dropped_writes++;
    abort_forget(w);
    window = 3 * abort_write_latency_max;
    if (window < 1000) window = 1000;
    t0 = cycle;
    while (cycle < t0 + window) begin
      @(posedge clk);
      if (media_done_valid && media_done_tag == tag && !media_abort_req) begin
        late_stray_dones++;
        fail($sformatf("done 0x%0h offered for tag %0d %0d cycles after the last beat of its dropped Write (SLBA %0d, request %0d cycles after the transfer, acknowledge at %0d, fall at %0d, beats at %0d to %0d)",
                       media_done_status, tag, cycle - last_beat, slba, actual, u_media.abort_ack_cycle + 1, fall,
                       first_beat, last_beat));
        break;
      end
    end
  endtask

  task automatic test_abort_late();
    bit ok;
    int tags[4];
    int holds[7];
    int fresh_tag;
    bit late;
    bit [63:0] written;
    longint unsigned taken;
    longint unsigned request;
    longint unsigned first_beat;
    int lpns[$];
    string histories[5];

    cfg_lbads = 12;
    cfg_capacity_units = 128;
    cfg_frames = 4;
    cfg_superblocks = 40;
    cfg_dies = 4;
    cfg_dir_base = 64'h0000_0000_1000_0000;
    bring_up(ok);
    if (!ok) return;

    // Start every chunk as early as the block can
    bp_h2m_valid = 100;
    u_media.h2m_read_lat_max = 1;
    tags = '{82, 5, 64, 127};
    holds = '{0, 3, 6, 9, 12, 16, 20};
    histories = '{"a done Write", "a done Read", "a Write dropped early", "a Write dropped late", "nothing"};
    fresh_tag = 20;

    // Fill the units the Reads use, on one tag so that the others stay unused
    u_media.force_tag = 1;
    fill_units(0, 32);
    u_media.force_tag = -1;
    abort_commands(17, 0);
    $display("[%0d] abort_late: LPNs 0 to 31 written on tag 1", cycle);

    // Sweep the request over 0 to 8 cycles after the transfer and the first beat over 0 to 20 cycles later
    // than it can come, for every history of the tag and with 0, 1 or 2 aborts with nothing in flight
    // between that history and the late Write
    for (int history = 0; history < 5; history++) begin
      for (int gaps = 0; gaps < 3; gaps++) begin
        for (int offset = 0; offset <= 8; offset++) begin
          for (int h = 0; h < 7; h++) begin
            int tag;
            longint unsigned slba;
            if (history == 4) begin
              tag = fresh_tag;
              fresh_tag = (fresh_tag == 81) ? 20 : fresh_tag + 1;
            end else begin
              tag = tags[history];
            end

            // Give the tag its history
            case (history)
              0: abort_commands(tag, 0);
              1: abort_commands(tag, 1);
              2: abort_write(tag, 8 + (offset * 5 + h) % 13, abort_slba((offset + h) % 3 == 0), taken, request,
                             first_beat);
              3: late_write(tag, 1 + (offset + h) % 6, holds[(h + 3) % 7], abort_slba(0), late);
              default: ;
            endcase
            abort_commands(17, (offset + h) % 2);
            repeat (gaps) abort_idle();

            // Drop the late Write, then check that other tags still work
            slba = abort_slba((offset + history + gaps + h) % 3 == 2);
            late_write(tag, offset, holds[h], slba, late);
            abort_commands(18, (offset + h) % 2);
          end
        end
        $display("[%0d] abort_late: tag history %s, %0d aborts between, %0d aborts so far, %0d late chunks, %0d dones for dropped tags, %0d failed checks",
                 cycle, histories[history], gaps, u_media.stat_aborts, late_cases, late_stray_dones, n_fail);
      end
    end

    // Check that the intended timing happened
    foreach (late_offset_cases[k]) $display("  request %0d cycles after the transfer: %0d chunks ended after the fall", k,
                                            late_offset_cases[k]);
    $display("  %0d late chunks were in progress at the fall, slowest acknowledge %0d cycles, slowest Write %0d cycles",
             late_spanning, late_ack_max, abort_write_latency_max);
    check(late_cases > 0, "no started chunk of a dropped Write ended after the request fell");
    for (int k = 1; k <= 8; k++)
      check(late_offset_cases.exists(k),
            $sformatf("no chunk ended after the fall with the request %0d cycles after the transfer", k));

    // Audit the map and flash, and read every written unit back
    quiesce_and_audit("after the late aborts");
    fw_pause(1, ok);
    check(ok, "FTL did not reach paused and idle after the late aborts");
    u_fw.reg_read64(REG_CNT_HOST_WR, written);
    fw_pause(0, ok);
    check(written == stat_host_units_written,
          $sformatf("CNT_HOST_WRITE %0d after %0d dropped Writes, %0d units written by Writes with a good done", written,
                    abort_dropped_writes, stat_host_units_written));
    for (int i = 0; i < 48; i++) lpns.push_back(i);
    for (int i = 64; i < 128; i++) lpns.push_back(i);
    read_lpns(lpns);
    check(abort_banned_hits == 0, $sformatf("%0d program beats carried data of dropped Writes", abort_banned_hits));
    $display("[%0d] abort_late: %0d aborts, %0d Writes dropped, %0d chunks ended after the fall, %0d dones for dropped tags, %0d program beats of dropped data",
             cycle, u_media.stat_aborts, abort_dropped_writes, late_cases, late_stray_dones, abort_banned_hits);
  endtask

  task automatic run_abort_test(input string name);
    case (name)
      "abort_chunk":      test_abort_chunk();
      "abort_late":       test_abort_late();
      default:            fail($sformatf("unknown test %s", name));
    endcase
  endtask
