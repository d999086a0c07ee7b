  // Unit-pick stress test

  // Commands at the FTL and ID 0 map reads outstanding, with their peaks
  int pick_in_flight;
  int pick_in_flight_peak;
  int pick_map_reads;
  int pick_map_reads_peak;

  // Reads that followed a Write's done, by where the data had to come from
  int pick_raw_buffer;
  int pick_raw_flash;

  // Set when the FTL stops completing commands, so the phases end early
  bit pick_stuck;
  bit pick_weather_on;
  bit pick_weather_running;
  longint unsigned pick_latency_peak;
  string pick_latency_what;

  always @(posedge clk) begin
    if (rst) begin
      pick_in_flight = 0;
      pick_map_reads = 0;
    end else begin
      if (media_cmd_valid && media_cmd_ready) pick_in_flight++;
      if (media_done_valid && media_done_ready) pick_in_flight--;
      if (pick_in_flight > pick_in_flight_peak) pick_in_flight_peak = pick_in_flight;
      if (map_arvalid && map_arready && map_arid == 0) pick_map_reads++;
      if (map_rvalid && map_rready && map_rlast && map_rid == 0) pick_map_reads--;
      if (pick_map_reads > pick_map_reads_peak) pick_map_reads_peak = pick_map_reads;
    end
  end

  function automatic ftl_cmd pick_write_sectors(int lpn, int first, int count, bit fua = 0);
    return write_lba(longint'(lpn) * 8 + first, count - 1, fua);
  endfunction

  function automatic ftl_cmd pick_read_sectors(int lpn, int first, int count);
    return read_lba(longint'(lpn) * 8 + first, count - 1);
  endfunction

  // Wait until fewer than limit commands are outstanding; fail if no done comes for a long time
  task automatic pick_wait_room(input int limit);
    longint unsigned last;
    int seen;
    last = cycle;
    seen = n_done;
    while (u_media.outstanding() >= limit && !pick_stuck) begin
      @(posedge clk);
      if (n_done != seen) begin
        seen = n_done;
        last = cycle;
      end
      if (cycle > last + 200000) begin
        fail($sformatf("no done for 200000 cycles with %0d commands outstanding", u_media.outstanding()));
        dump_state();
        pick_stuck = 1;
      end
    end
  endtask

  // Wait for every done, then record the longest command
  task automatic pick_drain(input string phase);
    wait_idle();
    if (n_done < n_submitted) pick_stuck = 1;
    foreach (cmd_log[i]) begin
      ftl_cmd c;
      c = cmd_log[i];
      if (c.state == 3 && c.done_cycle - c.accept_cycle > pick_latency_peak) begin
        pick_latency_peak = c.done_cycle - c.accept_cycle;
        pick_latency_what = $sformatf("%s LBA %0d NLB %0d%s accepted at %0d", c.opcode == OPC_READ ? "Read" :
                                      c.opcode == OPC_WRITE ? "Write" : "Flush", c.slba, c.nlb, c.fua ? " FUA" : "",
                                      c.accept_cycle);
      end
    end
    $display("[%0d] %s drained, %0d commands done, longest so far %0d cycles", cycle, phase, n_done, pick_latency_peak);
  endtask

  // Move the map memory and M2H knobs between calm, stalled and random spells
  task automatic pick_weather();
    int saved[5];
    pick_weather_running = 1;
    saved = '{bp_m2h_ready, bp_map_ar, bp_map_aw, bp_map_w, bp_map_r};
    while (pick_weather_on) begin
      case ($urandom_range(4))
        0: begin
          bp_m2h_ready = 95;
          bp_map_ar = 90;
          bp_map_r = 90;
          bp_map_aw = 90;
          bp_map_w = 90;
        end
        1: bp_m2h_ready = 4;
        2: begin
          bp_map_ar = 15;
          bp_map_r = 10;
        end
        3: begin
          bp_map_aw = 10;
          bp_map_w = 15;
        end
        default: begin
          bp_m2h_ready = $urandom_range(90, 10);
          bp_map_ar = $urandom_range(90, 10);
          bp_map_aw = $urandom_range(90, 10);
          bp_map_w = $urandom_range(90, 10);
          bp_map_r = $urandom_range(90, 10);
        end
      endcase
      wait_cycles($urandom_range(1500, 100));
    end
    bp_m2h_ready = saved[0];
    bp_map_ar = saved[1];
    bp_map_aw = saved[2];
    bp_map_w = saved[3];
    bp_map_r = saved[4];
    pick_weather_running = 0;
  endtask

  task automatic pick_weather_stop();
    pick_weather_on = 0;
    while (pick_weather_running) @(posedge clk);
  endtask

  // ---------------------------------------------------------------
  // Phase A: short Reads of a few LPNs while they are written
  // ---------------------------------------------------------------
  task automatic pick_phase_hot(input int ncmd);
    int hot[$];
    ftl_cmd last_write[int];
    bit followed[int];
    ftl_cmd flushes[$];
    int sent;
    hot = '{1, 2, 1535, 1536, 2100, 4095};
    $display("[%0d] pick_stress: phase A, %0d short Reads and Writes over LPNs %p", cycle, ncmd, hot);
    sent = 0;
    while (sent < ncmd && !pick_stuck) begin
      int lpn;
      int r;
      pick_wait_room(40);

      // Read each unit again as soon as its Write is done
      foreach (hot[i]) begin
        lpn = hot[i];
        if (last_write.exists(lpn) && !followed[lpn] && last_write[lpn].state == 3) begin
          int bad_lpn;
          int first;
          followed[lpn] = 1;
          if (last_write[lpn].status != ST_OK) continue;
          if (write_durable(last_write[lpn], ev_now, bad_lpn)) pick_raw_flash++;
          else pick_raw_buffer++;
          first = $urandom_range(7);
          void'(pick_read_sectors(lpn, first, $urandom_range(8 - first, 1)));
          void'(pick_read_sectors(lpn, 0, 8));
          sent += 2;
        end
      end

      // Read every hot unit once a Flush is done, from flash where its last Write came before the Flush
      while (flushes.size() > 0 && flushes[0].state == 3) begin
        ftl_cmd f;
        f = flushes.pop_front();
        if (f.status != ST_OK) continue;
        foreach (hot[i]) begin
          lpn = hot[i];
          if (last_write.exists(lpn) && last_write[lpn].state == 3 && last_write[lpn].done_cycle < f.accept_cycle)
            pick_raw_flash++;
          void'(pick_read_sectors(lpn, 0, 8));
          sent++;
        end
      end

      // Send one Write, Flush or Read
      r = $urandom_range(99);
      lpn = hot[$urandom_range(hot.size() - 1)];
      if (r < 30 && !(last_write.exists(lpn) && last_write[lpn].state != 3)) begin
        int first;
        first = $urandom_range(1) ? 0 : $urandom_range(7);
        last_write[lpn] = pick_write_sectors(lpn, first, first == 0 ? 8 : $urandom_range(8 - first, 1));
        followed[lpn] = 0;
      end else if (r < 33) begin
        flushes.push_back(flush_cmd());
      end else if (r < 45) begin
        void'(read_lba($urandom_range(1535 * 8), $urandom_range(15)));
      end else if (r < 60) begin
        int pair;
        int offset;
        pair = $urandom_range(1) ? 1 : 1535;
        offset = $urandom_range(7, 1);
        void'(pick_read_sectors(pair, offset, 8 - offset + $urandom_range(8, 1)));
      end else begin
        int first;
        first = $urandom_range(7);
        void'(pick_read_sectors(lpn, first, $urandom_range(8 - first, 1)));
      end
      sent++;
      if (sent % 200 == 0) $display("[%0d] pick_stress: phase A, %0d sent, %0d done", cycle, sent, n_done);
      wait_cycles($urandom_range(3));
    end
    pick_drain("pick_stress: phase A");
    $display("[%0d] pick_stress: phase A, %0d Reads after a Write's done with the data buffered, %0d from flash", cycle,
             pick_raw_buffer, pick_raw_flash);
    check(pick_raw_buffer >= 10, $sformatf("phase A: only %0d Reads followed a Write whose data was not yet on flash",
                                           pick_raw_buffer));
    check(pick_raw_flash >= 10, $sformatf("phase A: only %0d Reads followed a Write whose data was on flash",
                                          pick_raw_flash));
  endtask

  // ---------------------------------------------------------------
  // Phase B: partial Writes mixed with full Writes on the same units
  // ---------------------------------------------------------------

  // Cut a unit into two to four pieces of whole sectors
  function automatic void pick_cut(ref int starts[$], ref int counts[$]);
    int cuts[$];
    int pieces;
    starts.delete();
    counts.delete();
    pieces = $urandom_range(4, 2);
    while (cuts.size() < pieces - 1) begin
      int c;
      c = $urandom_range(7, 1);
      if (!(c inside {cuts})) cuts.push_back(c);
    end
    cuts.sort();
    cuts.push_front(0);
    cuts.push_back(8);
    for (int i = 0; i + 1 < cuts.size(); i++) begin
      starts.push_back(cuts[i]);
      counts.push_back(cuts[i + 1] - cuts[i]);
    end
  endfunction

  task automatic pick_phase_merge(input int rounds);
    int pairs[$];
    pairs = '{4, 6, 1534, 1536, 2100, 3000};
    $display("[%0d] pick_stress: phase B, %0d rounds of partial and full Writes on unit pairs %p", cycle, rounds, pairs);
    for (int round = 0; round < rounds && !pick_stuck; round++) begin
      int chosen[$];
      int mode;
      int first_pair;
      int second_pair;
      mode = round % 3;
      first_pair = $urandom_range(pairs.size() - 1);
      second_pair = (first_pair + $urandom_range(pairs.size() - 1, 1)) % pairs.size();
      chosen = '{pairs[first_pair], pairs[first_pair] + 1, pairs[second_pair], pairs[second_pair] + 1};
      pick_wait_room(24);

      foreach (chosen[i]) begin
        int lpn;
        int starts[$];
        int counts[$];
        lpn = chosen[i];
        case (mode)
          // Disjoint pieces in flight together, each merged into the rest
          0: begin
            pick_cut(starts, counts);
            foreach (starts[k]) begin
              void'(pick_write_sectors(lpn, starts[k], counts[k]));
              if ($urandom_range(1)) void'(pick_read_sectors(lpn, 0, 8));
            end
          end
          // Full and partial Writes overlapping on the unit
          1: begin
            for (int k = $urandom_range(3, 2); k > 0; k--) begin
              int first;
              first = $urandom_range(7);
              if ($urandom_range(2) == 0) void'(pick_write_sectors(lpn, 0, 8));
              else void'(pick_write_sectors(lpn, first, $urandom_range(8 - first, 1), $urandom_range(5) == 0));
              first = $urandom_range(7);
              void'(pick_read_sectors(lpn, first, $urandom_range(8 - first, 1)));
            end
          end
          // A Write across the pair's boundary beside disjoint partial Writes of both units
          default: begin
            if (i % 2 == 0) begin
              int offset;
              int tail;
              offset = $urandom_range(7, 1);
              tail = $urandom_range(7, 1);
              void'(pick_write_sectors(lpn + 1, tail, 8 - tail));
              void'(pick_write_sectors(lpn, offset, 8 - offset + tail, $urandom_range(3) == 0));
              void'(pick_write_sectors(lpn, 0, offset));
              void'(pick_read_sectors(lpn, 0, 16));
            end
          end
        endcase
      end
      pick_drain($sformatf("pick_stress: phase B round %0d", round));

      // Read the units back once every Write of the round is done
      foreach (chosen[i]) void'(pick_read_sectors(chosen[i], 0, 8));
      if (round % 4 == 3) void'(flush_cmd());
      pick_drain($sformatf("pick_stress: phase B round %0d read-back", round));
    end
  endtask

  // ---------------------------------------------------------------
  // Phase C: slow, stalling map memory and M2H backpressure
  // ---------------------------------------------------------------

  // Pick an LPN: a hot one, one of the two preloaded segments, or any
  function automatic int pick_lpn(int span);
    int hot[$];
    int r;
    hot = '{1, 2, 5, 1535, 1536, 2100, 2101, 3000, 4000};
    r = $urandom_range(99);
    if (r < 10) return 2100;
    if (r < 35) return hot[$urandom_range(hot.size() - 1)];
    if (r < 70) return $urandom_range(2047);
    return $urandom_range(cfg_capacity_units - span);
  endfunction

  // Send one random command for the map phases
  function automatic void pick_random_cmd();
    int r;
    int lpn;
    int first;
    r = $urandom_range(99);
    if (r < 52) begin
      if ($urandom_range(4) == 0) begin
        lpn = pick_lpn(8);
        void'(pick_read_sectors(lpn, $urandom_range(7), $urandom_range(56, 9)));
      end else begin
        lpn = pick_lpn(1);
        first = $urandom_range(7);
        void'(pick_read_sectors(lpn, first, $urandom_range(8 - first, 1)));
      end
    end else if (r < 90) begin
      if ($urandom_range(3) == 0) begin
        lpn = pick_lpn(4);
        void'(pick_write_sectors(lpn, $urandom_range(7), $urandom_range(24, 9)));
      end else begin
        lpn = pick_lpn(1);
        first = $urandom_range(1) ? 0 : $urandom_range(7);
        void'(pick_write_sectors(lpn, first, first == 0 ? 8 : $urandom_range(8 - first, 1)));
      end
    end else if (r < 93) begin
      void'(pick_write_sectors(pick_lpn(1), 0, 8, 1));
    end else begin
      void'(flush_cmd());
    end
  endfunction

  task automatic pick_phase_map(input int ncmd);
    int sent;
    map_lat_min = 250;
    map_lat_max = 900;
    map_wr_lat_max = 400;
    map_read_any_id = 1;
    bp_map_ar = 40;
    bp_map_aw = 40;
    bp_map_w = 50;
    bp_map_r = 50;
    bp_m2h_ready = 40;
    pick_weather_on = 1;
    fork
      pick_weather();
    join_none
    pick_map_reads_peak = pick_map_reads;
    $display("[%0d] pick_stress: phase C, %0d commands with map reads of %0d to %0d cycles and changing backpressure",
             cycle, ncmd, map_lat_min, map_lat_max);
    sent = 0;
    while (sent < ncmd && !pick_stuck) begin
      pick_wait_room(64);
      pick_random_cmd();
      sent++;
      if (sent % 200 == 0)
        $display("[%0d] pick_stress: phase C, %0d sent, %0d done, %0d map reads outstanding", cycle, sent, n_done,
                 pick_map_reads);
      wait_cycles($urandom_range(2));
    end
    pick_drain("pick_stress: phase C");
    $display("[%0d] pick_stress: phase C, at most %0d map entry reads outstanding", cycle, pick_map_reads_peak);
    check(pick_map_reads_peak >= 8,
          $sformatf("phase C: at most %0d map entry reads were outstanding, so the lookups never piled up",
                    pick_map_reads_peak));
  endtask

  // ---------------------------------------------------------------
  // Phase D: more commands offered than there are tags
  // ---------------------------------------------------------------
  task automatic pick_phase_full(input int rounds);
    int saved_cmd_valid;
    saved_cmd_valid = bp_cmd_valid;
    bp_cmd_valid = 100;
    map_lat_min = 400;
    pick_in_flight_peak = pick_in_flight;
    $display("[%0d] pick_stress: phase D, %0d rounds of 200 commands offered at once", cycle, rounds);
    for (int round = 0; round < rounds && !pick_stuck; round++) begin
      for (int i = 0; i < 200; i++) begin
        int r;
        r = $urandom_range(99);
        if (r < 80) begin
          int lpn;
          lpn = pick_lpn(4);
          void'(pick_read_sectors(lpn, $urandom_range(7), $urandom_range(24, 1)));
        end else begin
          pick_random_cmd();
        end
      end
      $display("[%0d] pick_stress: phase D round %0d offered, %0d at the FTL", cycle, round, pick_in_flight);
      pick_drain($sformatf("pick_stress: phase D round %0d", round));
    end
    bp_cmd_valid = saved_cmd_valid;
    $display("[%0d] pick_stress: phase D, at most %0d commands at the FTL", cycle, pick_in_flight_peak);
  endtask

  // ---------------------------------------------------------------
  // pick_stress: the command front end's unit steps under load
  // ---------------------------------------------------------------
  task automatic test_pick_stress();
    bit ok;
    int touched[$];
    int saved_latency[3];
    bit saved_any_id;
    cfg_lbads = 9;
    cfg_dies = 8;
    cfg_pages = 8;
    cfg_superblocks = 32;
    cfg_capacity_units = 4096;
    cfg_frames = 3;
    preload_lpns = 1536;
    flash_t_prog_min = 1500;
    flash_t_prog_max = 3000;
    saved_latency = '{map_lat_min, map_lat_max, map_wr_lat_max};
    saved_any_id = map_read_any_id;
    bring_up(ok);
    if (!ok) return;

    // Run the phases
    pick_phase_hot(1600);
    pick_phase_merge(30);
    if (!pick_stuck) quiesce_and_audit("after the merge phase");
    pick_phase_map(2000);
    pick_phase_full(4);
    pick_weather_stop();
    if (pick_stuck) return;

    // Restore the map latency so the audits and the read-back run at the usual pace
    map_lat_min = saved_latency[0];
    map_lat_max = saved_latency[1];
    map_wr_lat_max = saved_latency[2];
    map_read_any_id = saved_any_id;
    quiesce_and_audit("at the end");

    // Read back every unit the phases kept returning to
    touched = '{1, 2, 4, 5, 6, 7, 1534, 1535, 1536, 1537, 2100, 2101, 3000, 3001, 4000, 4095};
    foreach (touched[i]) void'(pick_read_sectors(touched[i], 0, 8));
    pick_drain("pick_stress: final read-back");

    figure_info("pick_stress most commands at the FTL", pick_in_flight_peak, "commands");
    figure_info("pick_stress most map entry reads outstanding", pick_map_reads_peak, "reads");
    figure_info("pick_stress longest command", pick_latency_peak, "cycles");
    $display("[%0d] pick_stress: the longest command was a %s", cycle, pick_latency_what);
    cover_hit("pick_stress_finished");
  endtask

  // ---------------------------------------------------------------
  // pick_tags: Reads offered on every tag are all taken
  // ---------------------------------------------------------------
  task automatic test_pick_tags();
    bit ok;
    int saved_cmd_valid;
    cfg_lbads = 12;
    preload_lpns = 1024;
    map_lat_min = 300;
    map_lat_max = 300;
    bring_up(ok);
    if (!ok) return;

    // Load the segment before counting
    read_units(0, 1);
    saved_cmd_valid = bp_cmd_valid;
    bp_cmd_valid = 100;
    for (int round = 0; round < 2 && !pick_stuck; round++) begin
      pick_in_flight_peak = pick_in_flight;
      for (int i = 0; i < 200; i++) void'(read_lba($urandom_range(1023), 0));
      $display("[%0d] pick_tags: round %0d, 200 Reads of 4 KiB offered", cycle, round);
      pick_drain($sformatf("pick_tags: round %0d", round));
      $display("[%0d] pick_tags: round %0d, at most %0d commands at the FTL", cycle, round, pick_in_flight_peak);
      check(pick_in_flight_peak == 128,
            $sformatf("round %0d: at most %0d Reads were at the FTL at once with 200 offered, not 128", round,
                      pick_in_flight_peak));
    end
    bp_cmd_valid = saved_cmd_valid;
    figure_info("pick_tags most commands at the FTL", pick_in_flight_peak, "commands");
  endtask

  task automatic run_pick_test(input string name);
    case (name)
      "pick_stress":      test_pick_stress();
      "pick_tags":        test_pick_tags();
      default:            run_abort_test(name);
    endcase
  endtask
