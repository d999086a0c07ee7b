// Dispatch, list slot and FTL tag tests

  localparam int DISPATCH_EVENT_LIMIT = 5000;
  localparam int DISPATCH_REACH_LIMIT = 20000;

  // Host memory at the start of a fault window, and the Read ranges allowed to change in it
  page_t dispatch_snap[longint unsigned];
  int dispatch_range_lo[longint unsigned][$];
  int dispatch_range_hi[longint unsigned][$];

  // The fetch monitor of the mode tests marks every I/O SQ slot read on ID 0
  function automatic void dispatch_clear_fetched();
    foreach (modes_fetched[q, s]) modes_fetched[q][s] = 0;
  endfunction

  // Count media commands whose entry was fetched and that are not yet at the FTL
  function automatic int dispatch_fetched_waiting(tb_cmd list[$]);
    int n;
    n = 0;
    foreach (list[i]) begin
      tb_cmd c;
      c = list[i];
      if (c.state == 1 && !c.ftl_seen && modes_fetched[c.sqid][c.sq_abs % sq_size[c.sqid]]) n++;
    end
    return n;
  endfunction

  function automatic int dispatch_count_seen(tb_cmd list[$]);
    int n;
    n = 0;
    foreach (list[i]) if (list[i].ftl_seen) n++;
    return n;
  endfunction

  function automatic int dispatch_count_done(tb_cmd list[$]);
    int n;
    n = 0;
    foreach (list[i]) if (list[i].state >= 3) n++;
    return n;
  endfunction

  // Build a Read or Write of len bytes at a PRP1 offset; lists of up to three entries stay in one list page
  function automatic tb_cmd dispatch_io(int sqid, int opcode, int len, int off);
    tb_cmd c;
    int npages;
    int loff;
    if (opcode == 0) return host_gen_io(sqid, 0, 0, 0);
    c = new_cmd(sqid, opcode);
    npages = (off + len + 4095) >> 12;
    loff = (npages <= 4) ? 8 * $urandom_range(509) : 8 * $urandom_range(511);
    build_io(c, len, off, loff);
    if (npages == 1) begin
      c.dw[8] = 0;
      c.dw[9] = 0;
    end
    c.dw[13] = $urandom_range(255);
    c.dw[15] = $urandom();
    ref_media_predict(c);
    return c;
  endfunction

  // Pick a size from 4 KiB to 128 KiB, and an offset PRP1 half of the time
  function automatic tb_cmd dispatch_random_io(int sqid);
    int r;
    int len;
    int off;
    r = $urandom_range(99);
    if (r < 10) return dispatch_io(sqid, 0, 0, 0);
    len = ($urandom_range(1)) ? (4096 << $urandom_range(5)) : 4096 * $urandom_range(32, 1);
    off = ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0;
    return dispatch_io(sqid, (r < 55) ? 2 : 1, len, off);
  endfunction

  // Submit a mailbox command: Identify, Abort, Get Features, or Dataset Management on an I/O SQ
  task automatic dispatch_admin(input int kind, input int io_sqid, output tb_cmd a);
    /*verilator no_inline_task*/
    case (kind)
      0: host_admin(OPC_IDENTIFY, 0, 32'h1, 0, ADMIN_BUF + (next_serial % 256) * 4096, a, 0);
      1: host_admin(8'h08, 0, {16'd0, 16'(io_sqid)}, 0, 0, a, 0);
      2: host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a, 0);
      default: begin
        while (!sq_has_room(io_sqid)) begin
          host_service();
          wait_cycles(4);
        end
        a = new_cmd(io_sqid, 8'h09);
        a.dw[1] = 1;
        a.dw[11] = 32'h4;
        a.fw_status = ST_BAD_OPCODE;
        host_submit(a);
      end
    endcase
  endtask

  // Serve the host until every command of a list has reached the FTL
  task automatic dispatch_wait_seen(tb_cmd list[$], input int limit, output int seen);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    ring_all_sq();
    seen = dispatch_count_seen(list);
    while (seen < list.size() && cycle < t0 + limit) begin
      host_service();
      wait_cycles(8);
      seen = dispatch_count_seen(list);
    end
  endtask

  task automatic dispatch_wait_done(tb_cmd list[$], input int limit, output int done);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    ring_all_sq();
    done = dispatch_count_done(list);
    while (done < list.size() && cycle < t0 + limit) begin
      host_service();
      wait_cycles(8);
      done = dispatch_count_done(list);
    end
  endtask

  // Snapshot host memory and note the PRP ranges of the Reads that may write in the window
  function automatic void dispatch_snapshot(tb_cmd reads[$]);
    dispatch_snap = mem_pages;
    dispatch_range_lo.delete();
    dispatch_range_hi.delete();
    foreach (reads[i]) begin
      tb_cmd c;
      c = reads[i];
      if (c.opcode == 2 && c.media) begin
        for (int k = 0; k < c.pages.size(); k++) begin
          int lo;
          int hi;
          lo = (k == 0) ? c.off : 0;
          hi = (c.off + c.len) - (k << 12);
          if (hi > 4096) hi = 4096;
          dispatch_range_lo[c.pages[k] >> 12].push_back(lo);
          dispatch_range_hi[c.pages[k] >> 12].push_back(hi);
        end
      end
    end
  endfunction

  // Count the bytes changed since the snapshot outside CQ rings, MSI-X messages and the noted Read ranges
  function automatic int dispatch_changed(output int pages_seen, output longint unsigned first_addr);
    int bad;
    bad = 0;
    pages_seen = 0;
    first_addr = 0;
    foreach (mem_pages[p]) begin
      page_t was;
      bit same;
      if (ring_page_cq.exists(p) || p == (MSIX_BASE >> 12)) continue;
      pages_seen++;
      if (dispatch_snap.exists(p)) was = dispatch_snap[p];
      else for (int b = 0; b < 4096; b++) was[b] = fill_byte((p << 12) + b);
      same = (mem_pages[p] == was);
      if (!same) begin
        for (int b = 0; b < 4096; b++) begin
          bit in_range;
          in_range = 0;
          if (dispatch_range_lo.exists(p))
            for (int r = 0; r < dispatch_range_lo[p].size(); r++)
              if (b >= dispatch_range_lo[p][r] && b < dispatch_range_hi[p][r]) in_range = 1;
          if (!in_range && mem_pages[p][b] != was[b]) begin
            if (bad == 0) first_addr = (p << 12) + b;
            bad++;
          end
        end
      end
    end
    return bad;
  endfunction

  task automatic dispatch_check_memory(input string what);
    /*verilator no_inline_task*/
    int bad;
    int pages_seen;
    longint unsigned first_addr;
    bad = dispatch_changed(pages_seen, first_addr);
    check(bad == 0, $sformatf("%s: %0d host bytes outside live PRP ranges changed, the first at 0x%0h", what, bad, first_addr));
    $display("[%0d] %s: %0d host pages compared with the snapshot, %0d bytes changed outside live PRP ranges", cycle, what,
             pages_seen, bad);
  endtask

  // Wait until firmware has seen every predicted FTL_PROTOCOL event, and check the newest against its tag
  task automatic dispatch_wait_event(input int tag, input string what);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (evt_ftl_proto_q.size() < exp_proto_q.size() && cycle < t0 + DISPATCH_EVENT_LIMIT) begin
      host_service();
      wait_cycles(4);
    end
    check(evt_ftl_proto_q.size() >= exp_proto_q.size(),
          $sformatf("%s: %0d FTL_PROTOCOL events after %0d cycles, %0d predicted", what, evt_ftl_proto_q.size(),
                    DISPATCH_EVENT_LIMIT, exp_proto_q.size()));
    if (evt_ftl_proto_q.size() > 0)
      check(evt_ftl_proto_q[evt_ftl_proto_q.size() - 1] == tag,
            $sformatf("%s: FTL_PROTOCOL names tag %0d, tag %0d predicted", what, evt_ftl_proto_q[evt_ftl_proto_q.size() - 1], tag));
    $display("[%0d] %s: FTL_PROTOCOL event %0d of %0d predicted, tag %0d", cycle, what, evt_ftl_proto_q.size(),
             exp_proto_q.size(), tag);
  endtask

  // Compare every logged FTL_PROTOCOL tag with the predictions
  function automatic void dispatch_check_events();
    int seen[$];
    int pred[$];
    seen = evt_ftl_proto_q;
    pred = exp_proto_q;
    seen.sort();
    pred.sort();
    check(seen == pred, $sformatf("FTL_PROTOCOL tags %p logged, %p predicted", seen, pred));
    check(evt_overflow_count == 0, $sformatf("event log overflow seen %0d times", evt_overflow_count));
  endfunction

  // Offer a packet on a tag and wait for its event
  task automatic dispatch_inject_packet(input int tag, input int chunk, input int beats, input bit live_tag, input string what);
    /*verilator no_inline_task*/
    longint unsigned t0;
    u_ftl.fault_pkt_tag = tag;
    u_ftl.fault_pkt_chunk = chunk;
    u_ftl.fault_pkt_beats = beats;
    u_ftl.fault_pkt_live = live_tag;
    u_ftl.fault_pkt_req = 1;
    t0 = cycle;
    while ((u_ftl.fault_pkt_req || u_ftl.fault_pkt_active) && cycle < t0 + DISPATCH_EVENT_LIMIT) begin
      host_service();
      wait_cycles(2);
    end
    check(!u_ftl.fault_pkt_req && !u_ftl.fault_pkt_active,
          $sformatf("%s: the packet of %0d beats on tag %0d was not taken within %0d cycles", what, beats, tag, DISPATCH_EVENT_LIMIT));
    if (u_ftl.fault_pkt_req) begin
      u_ftl.fault_pkt_req = 0;
      return;
    end
    $display("[%0d] %s: packet of %0d beats on tag %0d, chunk %0d, taken from cycle %0d to %0d", cycle, what, beats, tag, chunk,
             u_ftl.fault_pkt_first, u_ftl.fault_pkt_end);
    dispatch_wait_event(tag, what);
  endtask

  task automatic dispatch_inject_done(input int tag, input bit [14:0] status, input string what);
    /*verilator no_inline_task*/
    longint unsigned t0;
    int taken;
    taken = u_ftl.stat_fault_dones;
    u_ftl.fault_done_tag = tag;
    u_ftl.fault_done_status = status;
    u_ftl.fault_done_req = 1;
    t0 = cycle;
    while (u_ftl.stat_fault_dones == taken && cycle < t0 + DISPATCH_EVENT_LIMIT) begin
      host_service();
      wait_cycles(2);
    end
    check(u_ftl.stat_fault_dones > taken, $sformatf("%s: the done on tag %0d was not taken within %0d cycles", what, tag,
                                                    DISPATCH_EVENT_LIMIT));
    if (u_ftl.fault_done_req) begin
      u_ftl.fault_done_req = 0;
      return;
    end
    $display("[%0d] %s: done on tag %0d taken at cycle %0d", cycle, what, tag, u_ftl.fault_done_taken);
    dispatch_wait_event(tag, what);
  endtask

  // Arm a done or a packet on the tag of the next done taken, and wait for its event
  task automatic dispatch_inject_after_done(input int kind, input string what);
    /*verilator no_inline_task*/
    longint unsigned t0;
    int n0;
    n0 = exp_proto_q.size();
    u_ftl.fault_after_done = kind;
    t0 = cycle;
    while ((u_ftl.fault_after_done != 0 || exp_proto_q.size() == n0 || u_ftl.fault_pkt_req || u_ftl.fault_pkt_active ||
            u_ftl.fault_done_req) && cycle < t0 + DISPATCH_REACH_LIMIT) begin
      host_service();
      wait_cycles(2);
    end
    check(exp_proto_q.size() > n0 && !u_ftl.fault_pkt_req && !u_ftl.fault_pkt_active && !u_ftl.fault_done_req,
          $sformatf("%s: no fault was sent on the tag of a done within %0d cycles", what, DISPATCH_REACH_LIMIT));
    if (exp_proto_q.size() == n0) begin
      u_ftl.fault_after_done = 0;
      return;
    end
    $display("[%0d] %s: %s on tag %0d right after its done", cycle, what, (kind == 1) ? "done" : "packet",
             u_ftl.fault_after_tag);
    dispatch_wait_event(u_ftl.fault_after_tag, what);
  endtask

  // ---------------------------------------------------------------
  // dispatch_admin_blocked: mailbox commands pass a stalled media command channel
  // ---------------------------------------------------------------
  task automatic test_dispatch_admin_blocked();
    /*verilator no_inline_task*/
    bit ok;
    int waiting;
    int taken;
    longint unsigned t0;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    mon_read_content = 1;
    stall_limit = 200000;
    for (int round = 0; round < 3; round++) begin
      tb_cmd media[$];
      tb_cmd adm[$];
      tb_cmd a;
      dispatch_clear_fetched();
      ftl_cmd_hold = 1;
      wait_cycles(4);
      taken = u_ftl.stat_cmds;

      // fill the dispatch path with media commands of every kind
      for (int i = 0; i < 24; i++) begin
        tb_cmd c;
        int r;
        r = $urandom_range(99);
        if (r < 10) c = dispatch_io((i % 2) + 1, 0, 0, 0);
        else c = dispatch_io((i % 2) + 1, (r < 60) ? 2 : 1, 4096 << $urandom_range(4), (round == 1) ? 4 * $urandom_range(1023) : 0);
        host_submit(c);
        media.push_back(c);
      end
      ring_all_sq();
      t0 = cycle;
      do begin
        host_service();
        wait_cycles(8);
        waiting = dispatch_fetched_waiting(media);
      end while (waiting <= 16 && cycle < t0 + DISPATCH_REACH_LIMIT);
      wait_cycles(200);
      waiting = dispatch_fetched_waiting(media);
      check(waiting > 16, $sformatf("round %0d: %0d media commands fetched and waiting, more than 16 expected", round, waiting));
      $display("[%0d] dispatch_admin_blocked: round %0d, %0d media commands fetched and waiting at a held m_media_cmd_ready",
               cycle, round, waiting);

      // admin and I/O mailbox commands must complete while media dispatch is stuck
      for (int k = 0; k < 4; k++) begin
        dispatch_admin(k, (k % 2) + 1, a);
        adm.push_back(a);
      end
      dispatch_admin(3, 2 - (round % 2), a);
      adm.push_back(a);
      ring_all_sq();
      foreach (adm[i]) host_wait_cmd(adm[i], DISPATCH_REACH_LIMIT);
      foreach (adm[i])
        check(adm[i].state >= 3, $sformatf("round %0d: mailbox command opcode 0x%0h on SQ%0d not completed behind held media commands",
                                           round, adm[i].opcode, adm[i].sqid));
      check(u_ftl.stat_cmds == taken, "a media command was taken while the FTL held m_media_cmd_ready low");
      waiting = dispatch_fetched_waiting(media);
      check(dispatch_count_done(media) == 0, "a media command completed while the FTL held m_media_cmd_ready low");
      $display("[%0d] dispatch_admin_blocked: round %0d, %0d of %0d mailbox commands completed, %0d media commands still waiting",
               cycle, round, dispatch_count_done(adm), adm.size(), waiting);

      ftl_cmd_hold = 0;
      host_wait_idle();
    end
    traffic(40, 16384, 32, 45, 45, 5);
  endtask

  // ---------------------------------------------------------------
  // dispatch_admin_reserve: admin commands find a tag with every I/O SQ full behind a held media channel
  // ---------------------------------------------------------------
  task automatic test_dispatch_admin_reserve();
    /*verilator no_inline_task*/
    bit ok;
    int waiting;
    int prev;
    int busy;
    int taken;
    int done;
    longint unsigned t0;
    longint unsigned t_change;
    tb_cmd media[$];
    tb_cmd adm[$];
    start_models(32, 32, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) begin
      bit [14:0] st;
      host_create_cq(q, 512, q, 1, st);
      check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", q, st));
    end
    for (int q = 1; q <= 8; q++) begin
      bit [14:0] st;
      host_create_sq(q, 128, ((q - 1) % 4) + 1, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end
    mon_read_content = 1;
    stall_limit = 400000;
    dispatch_clear_fetched();
    ftl_cmd_hold = 1;
    wait_cycles(4);
    taken = u_ftl.stat_cmds;

    // fill every I/O SQ with Flushes, a 4 KiB Read in every eight and a 4 KiB Write in every sixteen
    for (int q = 1; q <= 8; q++) begin
      int n;
      n = 0;
      while (sq_has_room(q)) begin
        tb_cmd c;
        if (n % 8 == 1) c = dispatch_io(q, 2, 4096, ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        else if (n % 16 == 5) c = dispatch_io(q, 1, 4096, ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        else c = dispatch_io(q, 0, 0, 0);
        host_submit(c);
        media.push_back(c);
        n++;
      end
    end
    ring_all_sq();
    $display("[%0d] dispatch_admin_reserve: %0d media commands on 8 full I/O SQs, m_media_cmd_ready held low", cycle, media.size());

    // wait until fetching stops
    t0 = cycle;
    t_change = cycle;
    prev = -1;
    while (cycle < t_change + 3000 && cycle < t0 + 5 * DISPATCH_REACH_LIMIT) begin
      host_service();
      wait_cycles(16);
      waiting = dispatch_fetched_waiting(media);
      if (waiting != prev) begin
        prev = waiting;
        t_change = cycle;
      end
    end
    u_fw.busy_query = 1;
    while (u_fw.busy_query && !rst) @(posedge clk);
    busy = u_fw.busy_value;
    $display("[%0d] dispatch_admin_reserve: I/O fetch stopped, %0d media commands fetched and waiting, BUSY_TAGS %0d", cycle,
             waiting, busy);
    // fetch goes on while more than four tags are free, and the admin SQ needs at least one
    check(busy >= 124 && busy <= 127,
          $sformatf("BUSY_TAGS %0d with %0d I/O commands waiting behind a held media channel, 124 to 127 expected", busy,
                    media.size() - dispatch_count_seen(media)));

    // admin commands must find a tag and complete while media stays blocked
    for (int i = 0; i < 16; i++) begin
      tb_cmd a;
      dispatch_admin(i % 3, (i % 8) + 1, a);
      adm.push_back(a);
    end
    dispatch_wait_done(adm, DISPATCH_REACH_LIMIT, done);
    check(done == adm.size(), $sformatf("%0d of %0d admin commands completed with every I/O SQ full and media held", done,
                                        adm.size()));
    check(u_ftl.stat_cmds == taken, "a media command was taken while the FTL held m_media_cmd_ready low");
    check(dispatch_count_done(media) == 0, "a media command completed while the FTL held m_media_cmd_ready low");
    $display("[%0d] dispatch_admin_reserve: %0d of %0d admin commands completed, %0d mailbox commands taken by firmware", cycle,
             done, adm.size(), u_fw.stat_mbx);

    // release the FTL and drain every SQ
    ftl_cmd_hold = 0;
    host_wait_idle(1500000);
    done = dispatch_count_done(media);
    check(done == media.size(), $sformatf("%0d of %0d media commands completed after the FTL released them", done, media.size()));
    $display("[%0d] dispatch_admin_reserve: %0d of %0d media commands completed after the release", cycle, done, media.size());
  endtask

  // ---------------------------------------------------------------
  // dispatch_list_slots: short lists and no lists pass a command waiting for a list slot
  // ---------------------------------------------------------------
  task automatic test_dispatch_list_slots();
    /*verilator no_inline_task*/
    bit ok;
    int seen;
    int done;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    mon_read_content = 1;
    stall_limit = 300000;
    for (int round = 0; round < 2; round++) begin
      tb_cmd big[$];
      tb_cmd short_reads[$];
      tb_cmd mid;
      ftl_freeze = 1;

      // eight 64 KiB Reads take every list slot and stay at the FTL
      for (int i = 0; i < 8; i++) begin
        tb_cmd c;
        c = dispatch_io(1, 2, 65536, 0);
        host_submit(c);
        big.push_back(c);
      end
      dispatch_wait_seen(big, DISPATCH_REACH_LIMIT, seen);
      check(seen == 8, $sformatf("round %0d: %0d of 8 Reads of 64 KiB reached the FTL", round, seen));
      $display("[%0d] dispatch_list_slots: round %0d, %0d Reads of 64 KiB held at the FTL", cycle, round, seen);

      // a 32 KiB Read then waits for a slot
      mid = dispatch_io(1, 2, 32768, 0);
      host_submit(mid);
      ring_sq(1);
      modes_settle(2000);

      // Reads with no list or a list of up to three entries are fetched behind it
      for (int i = 0; i < 16; i++) begin
        tb_cmd c;
        int len;
        int off;
        int q;
        if (round == 0) begin
          len = (i % 2) ? 16384 : 4096;
          off = 0;
          q = 1;
        end else begin
          len = 4096 * ((i % 4) + 1);
          off = (len == 4096) ? 4 * $urandom_range(1023, 1) : 0;
          q = (i % 3 == 0) ? 2 : 1;
        end
        c = dispatch_io(q, 2, len, off);
        check(c.pages.size() <= 4, "a short Read needs more than three list entries");
        host_submit(c);
        short_reads.push_back(c);
      end
      dispatch_wait_seen(short_reads, DISPATCH_REACH_LIMIT, seen);
      check(seen == short_reads.size(), $sformatf("round %0d: %0d of %0d Reads with at most three list entries reached the FTL past a Read waiting for a list slot",
                                            round, seen, short_reads.size()));
      foreach (short_reads[i])
        if (!short_reads[i].ftl_seen)
          $display("  not at the FTL: SQ%0d CID %0d of %0d bytes, PRP1 offset 0x%0h", short_reads[i].sqid, short_reads[i].cid, short_reads[i].len,
                   short_reads[i].off);
      $display("[%0d] dispatch_list_slots: round %0d, %0d of %0d short Reads at the FTL, the 32 KiB Read %s", cycle, round, seen,
               short_reads.size(), mid.ftl_seen ? "also reached it" : "still waits");

      // the FTL serves its held Reads in random order, so wait for all 25
      ftl_freeze = 0;
      begin
        tb_cmd all_reads[$];
        all_reads = short_reads;
        all_reads.push_back(mid);
        foreach (big[i]) all_reads.push_back(big[i]);
        dispatch_wait_done(all_reads, 200000, done);
      end
      check(done == short_reads.size() + 9 && mid.state >= 3 && dispatch_count_done(big) == 8,
            $sformatf("round %0d: not every Read completed after the FTL released them", round));
      host_wait_idle();
    end
  endtask

  // ---------------------------------------------------------------
  // dispatch_h2m_blocked: fetch, list reads and Reads go on while Writes wait for credits
  // ---------------------------------------------------------------
  task automatic test_dispatch_h2m_blocked();
    /*verilator no_inline_task*/
    bit ok;
    bit held;
    int done;
    int pkts;
    longint unsigned t0;
    longint unsigned fetch0;
    longint unsigned list0;
    longint unsigned data0;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    mon_read_content = 1;
    stall_limit = 300000;
    for (int round = 0; round < 2; round++) begin
      tb_cmd writes[$];
      tb_cmd unsent[$];
      tb_cmd reads[$];
      ftl_credit_stop = 1;

      // Writes of more chunks than the credits still held, so some wait
      for (int i = 0; i < 10; i++) begin
        tb_cmd c;
        c = dispatch_io((round == 1 && i % 2) ? 2 : 1, 1, 4096 << $urandom_range(4, 2), ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        host_submit(c);
        writes.push_back(c);
      end
      ring_all_sq();

      // the Writes spend the credits granted before the stop
      t0 = cycle;
      media_wait_held(DISPATCH_REACH_LIMIT, held);
      check(held, $sformatf("round %0d: the FTL model still holds %0d credits after %0d cycles", round, u_ftl.credit_out,
                            DISPATCH_REACH_LIMIT));
      pkts = u_ftl.stat_h2m_pkts;
      foreach (writes[i]) if (writes[i].next_chunk < cmd_chunks(writes[i])) unsent.push_back(writes[i]);
      $display("[%0d] dispatch_h2m_blocked: round %0d, credits spent after %0d cycles, %0d of %0d Writes with data left", cycle, round,
               cycle - t0, unsent.size(), writes.size());
      check(unsent.size() > 0, $sformatf("round %0d: every Write sent its data with credits stopped", round));
      modes_settle(3000);
      $display("[%0d] dispatch_h2m_blocked: round %0d, %0d of %0d Writes at the FTL with no credit", cycle, round,
               dispatch_count_seen(writes), writes.size());

      // Reads with and without lists behind them, on the same SQ and on another
      fetch0 = media_ar_count[0];
      list0 = media_ar_count[1];
      data0 = media_ar_count[2];
      for (int i = 0; i < 18; i++) begin
        tb_cmd c;
        c = dispatch_io((i < 12) ? 1 : 2, 2, 4096 << $urandom_range(4), ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
        host_submit(c);
        reads.push_back(c);
      end
      dispatch_wait_done(reads, 60000, done);
      check(done == reads.size(), $sformatf("round %0d: %0d of %0d Reads completed while Writes waited for credits", round,
                                            done, reads.size()));
      foreach (reads[i])
        if (reads[i].state < 3)
          $display("  not completed: Read SQ%0d CID %0d of %0d bytes, at the FTL %0d", reads[i].sqid, reads[i].cid, reads[i].len,
                   reads[i].ftl_seen);
      check(u_ftl.h2m_held && u_ftl.stat_h2m_pkts == pkts && dispatch_count_done(unsent) == 0,
            "a Write moved data while the FTL granted no credit");
      check(media_ar_count[0] > fetch0 && media_ar_count[1] > list0,
            $sformatf("round %0d: %0d fetch reads and %0d list reads while Writes waited, both expected", round,
                      media_ar_count[0] - fetch0, media_ar_count[1] - list0));
      check(media_ar_count[2] == data0, $sformatf("round %0d: %0d data reads of Writes with no credit", round, media_ar_count[2] - data0));
      $display("[%0d] dispatch_h2m_blocked: round %0d, %0d of %0d Reads completed, %0d fetch and %0d list reads, no credit", cycle,
               round, done, reads.size(), media_ar_count[0] - fetch0, media_ar_count[1] - list0);

      ftl_credit_stop = 0;
      host_wait_idle();
    end
  endtask

  // ---------------------------------------------------------------
  // dispatch_tags: how many Reads of one size the FTL can hold at once
  // ---------------------------------------------------------------
  task automatic test_dispatch_tags();
    /*verilator no_inline_task*/
    bit ok;
    int kib;
    int prev;
    int peak;
    longint unsigned t0;
    longint unsigned t_change;
    if (!$value$plusargs("READ_KIB=%d", kib)) kib = 16;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) create_pair(q, 64, 64, q);
    if (kib >= 64) data_check_every = 4;
    stall_limit = 2000000;
    ftl_freeze = 1;
    u_ftl.at_ftl_max = u_ftl.at_ftl;
    for (int i = 0; i < 128; i++) begin
      tb_cmd c;
      c = dispatch_io((i % 4) + 1, 2, kib * 1024, 0);
      host_submit(c);
    end
    ring_all_sq();
    $display("[%0d] dispatch_tags: 128 Reads of %0d KiB submitted, the FTL holds their data and dones", cycle, kib);

    // wait until the count at the FTL stops rising
    t0 = cycle;
    t_change = cycle;
    prev = u_ftl.at_ftl;
    while (u_ftl.at_ftl < 128 && cycle < t_change + 10000 && cycle < t0 + 200000) begin
      host_service();
      wait_cycles(16);
      if (u_ftl.at_ftl != prev) begin
        prev = u_ftl.at_ftl;
        t_change = cycle;
      end
    end
    peak = u_ftl.at_ftl_max;
    $display("[%0d] dispatch_tags: largest number of commands at the FTL: %0d (Reads of %0d KiB, 128 submitted)", cycle, peak, kib);
    if (kib <= 16) check(peak >= 128, $sformatf("only %0d Reads of %0d KiB at the FTL at once, 128 expected", peak, kib));
    else check(peak > 0, $sformatf("no Read of %0d KiB reached the FTL", kib));

    // release them quickly
    ftl_freeze = 0;
    bp_m2h = 100;
    bp_awready = 100;
    bp_wready = 100;
    lat_b_max = 10;
    host_wait_idle(1500000);
  endtask

  // ---------------------------------------------------------------
  // dispatch_ftl_faults: packets and dones on tags not at the FTL are dropped and logged
  // ---------------------------------------------------------------
  task automatic test_dispatch_ftl_faults();
    /*verilator no_inline_task*/
    bit ok;
    int fw_tag;
    int free_tag;
    int held;
    longint unsigned t0;
    tb_cmd aer;
    tb_cmd batch[$];
    tb_cmd wr;
    tb_cmd wr2;
    tb_cmd rd;
    int mask;
    // one bit per fault, so that a failing fault can be run alone
    if (!$value$plusargs("FAULT_MASK=%h", mask)) mask = 'h1FFF;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    mon_read_content = 1;
    expect_proto = 1;
    stall_limit = 300000;
    traffic(30, 32768, 16);

    // firmware keeps the tag of an AER
    host_admin(OPC_AER, 0, 0, 0, 0, aer, 0);
    ring_sq(0);
    t0 = cycle;
    while (u_fw.aer_tags.size() == 0 && cycle < t0 + DISPATCH_REACH_LIMIT) begin
      host_service();
      wait_cycles(8);
    end
    check(u_fw.aer_tags.size() > 0, "firmware never deferred the AER");
    if (u_fw.aer_tags.size() == 0) return;
    fw_tag = u_fw.aer_tags[0];

    // an idle block: a free tag and the firmware's tag
    $display("[%0d] dispatch_ftl_faults: idle block, AER held by firmware on tag %0d", cycle, fw_tag);
    dispatch_snapshot(batch);
    free_tag = (fw_tag + 1 + $urandom_range(125)) % 128;
    if (mask[0]) dispatch_inject_done(free_tag, ST_OK, "done on a free tag");
    if (mask[1]) dispatch_inject_packet(free_tag, 0, 128, 0, "packet on a free tag");
    if (mask[2]) dispatch_inject_done(fw_tag, ST_OK, "done on the firmware's tag");
    if (mask[3]) dispatch_inject_packet(fw_tag, 0, 128, 0, "packet on the firmware's tag");
    if (mask[4])
      dispatch_inject_packet((free_tag + 7) % 128 == fw_tag ? (free_tag + 8) % 128 : (free_tag + 7) % 128, 3, 1, 0,
                             "one-beat packet on a free tag");
    modes_settle(1000);
    check(aer.state == 1, "the AER completed on an FTL done or packet naming its tag");
    dispatch_check_memory("idle faults");

    // traffic held at the FTL: a packet on a live Write, a chunk outside a live Read
    ftl_done_hold = 1;
    batch.delete();
    for (int i = 0; i < 24; i++) begin
      tb_cmd c;
      int opcode;
      opcode = (i % 3 == 1) ? 1 : 2;
      c = dispatch_io((i % 2) + 1, opcode, (i < 4) ? 4096 : (4096 << $urandom_range(4)), ($urandom_range(1)) ? 4 * $urandom_range(1023) : 0);
      host_submit(c);
      batch.push_back(c);
    end
    dispatch_snapshot(batch);
    ring_all_sq();
    wr = null;
    wr2 = null;
    rd = null;
    t0 = cycle;
    while ((wr == null || wr2 == null || rd == null) && cycle < t0 + DISPATCH_REACH_LIMIT) begin
      host_service();
      wait_cycles(8);
      foreach (batch[i]) begin
        if (batch[i].opcode == 1 && batch[i].ftl_seen && u_ftl.live[batch[i].tag] && batch[i].next_chunk >= cmd_chunks(batch[i])) begin
          if (wr == null) wr = batch[i];
          else if (wr2 == null && batch[i] != wr) wr2 = batch[i];
        end
        if (rd == null && batch[i].opcode == 2 && batch[i].len == 4096 && batch[i].ftl_seen && u_ftl.live[batch[i].tag]) rd = batch[i];
      end
    end
    check(wr != null && wr2 != null && rd != null, "no two Writes and no 4 KiB Read held at the FTL for the live-tag faults");
    if (wr != null && mask[5]) begin
      // the Write's own done is offered inside the packet and must wait for its last beat
      u_ftl.fault_with_done_offered = 0;
      u_ftl.fault_pkt_with_done = 1;
      dispatch_inject_packet(wr.tag, 0, chunk_len(wr, 0) / 32, 1, "packet on a live Write's tag");
      u_ftl.fault_pkt_with_done = 0;
      check(u_ftl.fault_pkt_at_ftl && wr.data_err, "the packet on the live Write's tag was not taken while the Write was at the FTL");
      check(u_ftl.fault_with_done_offered != 0 && u_ftl.fault_with_done_offered < u_ftl.fault_pkt_end,
            "the Write's done was not offered inside the packet on its tag");
      check(!wr.ftl_done || wr.done_cycle >= u_ftl.fault_pkt_end,
            $sformatf("the done of tag %0d was taken at cycle %0d, inside a packet of that tag ending at cycle %0d", wr.tag,
                      wr.done_cycle, u_ftl.fault_pkt_end));
      $display("[%0d] dispatch_ftl_faults: the Write's done offered at cycle %0d, taken at %0d, packet ended at %0d", cycle,
               u_ftl.fault_with_done_offered, wr.ftl_done ? wr.done_cycle : 0, u_ftl.fault_pkt_end);
    end
    if (rd != null && mask[6]) begin
      dispatch_inject_packet(rd.tag, 5, 8, 1, "chunk 5 of a live 4 KiB Read");
      check(u_ftl.fault_pkt_at_ftl && rd.data_err, "chunk 5 of the live Read was not taken while the Read was at the FTL");
    end
    if (wr2 != null && mask[12]) begin
      // offer the Write's done with the packet's first beat. A done taken in the first beat's cycle or earlier leaves the
      // Write's status alone, and one held until the last beat makes it Data Transfer Error.
      u_ftl.fault_with_done_offered = 0;
      u_ftl.fault_first_offered = 1;
      u_ftl.fault_pkt_done_first = 1;
      dispatch_inject_packet(wr2.tag, 0, chunk_len(wr2, 0) / 32, 1, "packet on a live Write's tag with its done");
      u_ftl.fault_pkt_done_first = 0;
      check(u_ftl.fault_with_done_offered == u_ftl.fault_first_offered,
            $sformatf("the Write's done was offered at cycle %0d, the packet's first beat at cycle %0d", u_ftl.fault_with_done_offered,
                      u_ftl.fault_first_offered));
      check(wr2.data_err == u_ftl.fault_pkt_at_ftl, "the Write's transfer error differs from the tag state at the first beat");
      $display("[%0d] dispatch_ftl_faults: done and first beat offered at cycle %0d, first beat taken at %0d, done taken at %0d, %s",
               cycle, u_ftl.fault_first_offered, u_ftl.fault_pkt_first, wr2.ftl_done ? wr2.done_cycle : 0,
               u_ftl.fault_pkt_at_ftl ? "the packet named a tag at the FTL" : "the done came first");
    end

    // dones released in bursts: a done and then a packet on a tag right after its done
    ftl_done_burst = 1;
    ftl_done_hold = 0;
    if (mask[7]) dispatch_inject_after_done(1, "done on a tag already done");
    ftl_done_hold = 1;
    modes_settle(2000);
    ftl_done_hold = 0;
    if (mask[8]) dispatch_inject_after_done(2, "packet on a tag already done");
    host_wait_idle(300000);
    dispatch_check_memory("faults with traffic");
    if (wr != null) $display("[%0d] dispatch_ftl_faults: the Write with a packet on its tag completed with status 0x%0h", cycle,
                             wr.seen_dw3[31:17]);
    if (rd != null) $display("[%0d] dispatch_ftl_faults: the Read with a chunk outside it completed with status 0x%0h", cycle,
                             rd.seen_dw3[31:17]);
    if (wr2 != null) $display("[%0d] dispatch_ftl_faults: the Write with its done offered at the first beat completed with status 0x%0h",
                              cycle, wr2.seen_dw3[31:17]);

    // a tag done long ago, and the firmware's tag again
    dispatch_snapshot(batch);
    held = (rd != null) ? rd.tag : free_tag;
    if (held == fw_tag) held = (held + 1) % 128;
    if (mask[9]) dispatch_inject_packet(held, 0, 128, 0, "packet on a tag done long ago");
    if (mask[10]) dispatch_inject_done(held, ST_OK, "done on a tag done long ago");
    if (mask[11]) dispatch_inject_done(fw_tag, ST_WRITE_FAULT, "done on the firmware's tag again");
    modes_settle(1000);
    dispatch_check_memory("faults after traffic");
    check(aer.state == 1, "the AER completed on an FTL done or packet naming its tag");

    // every real command completes once, and each fault logged exactly one event
    ftl_done_burst = 0;
    traffic(60, 65536, 32);
    modes_settle(2000);
    dispatch_check_events();
    $display("[%0d] dispatch_ftl_faults: %0d fault packets and %0d fault dones sent, %0d FTL_PROTOCOL events logged", cycle,
             u_ftl.stat_fault_pkts, u_ftl.stat_fault_dones, evt_ftl_proto_q.size());
  endtask

  // ---------------------------------------------------------------
  // dispatch_random: mixed sizes and admin commands against a slow, bursty FTL
  // ---------------------------------------------------------------
  task automatic test_dispatch_random();
    /*verilator no_inline_task*/
    bit ok;
    int ncmd;
    int sent;
    int admin_sent;
    tb_cmd admin_q[$];
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 150;
    cfg_ab = $urandom_range(7);
    start_models($urandom_range(32, 4), $urandom_range(32, 4), ok);
    if (!ok) return;
    for (int q = 1; q <= 3; q++) begin
      bit [14:0] st;
      host_create_cq(q, $urandom_range(64, 8), q, 1, st);
      check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", q, st));
    end
    for (int q = 1; q <= 6; q++) begin
      bit [14:0] st;
      host_create_sq(q, $urandom_range(64, 8), ((q - 1) % 3) + 1, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end
    mon_read_content = 1;
    stall_limit = 200000;
    ftl_hold_rate = '{3, 3, 4};
    ftl_hold_len = '{2500, 2500, 2000};
    ftl_done_burst = 1;
    ftl_done_lat_max = 300;
    ftl_err_pct = 3;
    ftl_early_write_done_pct = 3;
    u_ftl.at_ftl_max = 0;
    $display("[%0d] dispatch_random: %0d commands against an FTL with long holds", cycle, ncmd);
    sent = 0;
    admin_sent = 0;
    last_progress = cycle;
    while (sent < ncmd && !stalled && !rst) begin
      host_service();
      if (n_outstanding < 96) begin
        int nb;
        nb = $urandom_range(6, 1);
        for (int i = 0; i < nb && sent < ncmd; i++) begin
          int q;
          tb_cmd c;
          q = host_pick_sq();
          if (q < 0) break;
          c = dispatch_random_io(q);
          host_submit(c);
          sent++;
        end
      end
      while (admin_q.size() > 0 && admin_q[0].state >= 3) void'(admin_q.pop_front());
      if ($urandom_range(99) < 12 && sq_has_room(0) && admin_q.size() < 4) begin
        tb_cmd a;
        int q;
        q = host_pick_sq();
        if (q > 0) begin
          dispatch_admin($urandom_range(3), q, a);
          admin_q.push_back(a);
          admin_sent++;
        end
      end
      wait_cycles($urandom_range(10, 1));
    end
    $display("[%0d] dispatch_random: %0d media and %0d mailbox commands submitted, waiting for completions", cycle, sent, admin_sent);
    host_wait_idle(1000000);
    $display("[%0d] dispatch_random: %0d completed, holds of the command channel %0d, of H2M %0d, of dones %0d", cycle,
             n_completed, u_ftl.stat_holds[0], u_ftl.stat_holds[1], u_ftl.stat_holds[2]);
    $display("[%0d] dispatch_random: largest number of commands at the FTL: %0d", cycle, u_ftl.at_ftl_max);
    ftl_hold_rate = '{0, 0, 0};
  endtask

  task automatic run_dispatch_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "dispatch_admin_blocked": test_dispatch_admin_blocked();
      "dispatch_admin_reserve": test_dispatch_admin_reserve();
      "dispatch_list_slots":    test_dispatch_list_slots();
      "dispatch_h2m_blocked":   test_dispatch_h2m_blocked();
      "dispatch_tags":          test_dispatch_tags();
      "dispatch_ftl_faults":    test_dispatch_ftl_faults();
      "dispatch_random":        test_dispatch_random();
      default: found = 1'b0;
    endcase
  endtask
