// Test sequences, included in the testbench top

  int force_len = -1;
  int force_off = -1;
  int force_loff = -1;
  bit expect_bad_db;
  bit expect_fatal;
  bit expect_proto;

  task automatic start_models(input int asq, input int acq, output bit ok);
    /*verilator no_inline_task*/
    u_fw.running = 1;
    while (!u_fw.init_done) @(posedge clk);
    $display("[%0d] firmware configured", cycle);
    host_msix_setup();
    $display("[%0d] host: MSI-X table written", cycle);
    host_enable(asq, acq, ok);
    last_progress = cycle;
    stalled = 0;
  endtask

  task automatic create_pair(input int qid, input int cq_size_v, input int sq_size_v, input int vec);
    /*verilator no_inline_task*/
    bit [14:0] st;
    host_create_cq(qid, cq_size_v, vec, 1, st);
    check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", qid, st));
    host_create_sq(qid, sq_size_v, qid, st);
    check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", qid, st));
  endtask

  function automatic tb_cmd gen_io(int sqid, int opcode, int max_len);
    tb_cmd c;
    c = host_gen_io(sqid, opcode, (force_len > 0) ? force_len : max_len, force_off != 0);
    return c;
  endfunction

  function automatic int pick_opcode(int pct_read, int pct_write);
    int r;
    r = $urandom_range(99);
    if (r < pct_read) return 2;
    if (r < pct_read + pct_write) return 1;
    return 0;
  endfunction

  // Random traffic over every live I/O SQ
  task automatic traffic(input int ncmd, input int max_len, input int max_out, input int pct_read = 45,
                         input int pct_write = 45, input int pct_admin = 0,
                         input int drain_limit = 200000);
    /*verilator no_inline_task*/
    int sent;
    tb_cmd admin_q[$];
    sent = 0;
    last_progress = cycle;
    while (sent < ncmd && !stalled && !rst) begin
      host_service();
      if (n_outstanding < max_out) begin
        int nb;
        nb = $urandom_range(6, 1);
        for (int i = 0; i < nb && sent < ncmd; i++) begin
          int q;
          tb_cmd c;
          q = host_pick_sq();
          if (q < 0) break;
          c = gen_io(q, pick_opcode(pct_read, pct_write), max_len);
          host_submit(c);
          sent++;
        end
      end
      if (admin_q.size() > 0 && admin_q[0].state >= 3) void'(admin_q.pop_front());
      if (pct_admin > 0 && $urandom_range(99) < pct_admin && sq_has_room(0) && admin_q.size() < 4) begin
        tb_cmd a;
        host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a, 0);
        admin_q.push_back(a);
      end
      wait_cycles($urandom_range(10, 1));
      if (verbose && sent % 50 == 0) $display("[%0d] submitted %0d completed %0d outstanding %0d", cycle, sent, n_completed, n_outstanding);
    end
    $display("[%0d] traffic submitted %0d commands, waiting for completions", cycle, sent);
    host_wait_idle(drain_limit);
    $display("[%0d] traffic done, %0d completed", cycle, n_completed);
  endtask

  function automatic bit [31:0] pop_bad_db();
    if (evt_bad_db_q.size() == 0) return 0;
    return evt_bad_db_q.pop_front();
  endfunction

  task automatic wait_event_bad_db(input int limit = 3000);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (evt_bad_db_q.size() == 0 && cycle < t0 + limit) begin
      host_service();
      wait_cycles(4);
    end
  endtask

  task automatic expect_bad_doorbell(input bit is_cq, input int reason, input int qid, input int value, input string what);
    /*verilator no_inline_task*/
    bit [31:0] e;
    wait_event_bad_db();
    check(evt_bad_db_q.size() > 0, $sformatf("%s: no BAD_DOORBELL event", what));
    if (evt_bad_db_q.size() > 0) begin
      e = pop_bad_db();
      check(e[27:24] == 1 && e[28] == is_cq && e[23:22] == reason && e[21:16] == qid && e[15:0] == value,
            $sformatf("%s: event 0x%0h, expected CQ %0d reason %0d QID %0d value %0d", what, e, is_cq, reason, qid, value));
    end
  endtask

  // Ask the firmware model for BUSY_TAGS once the block is idle
  task automatic check_tags_free();
    /*verilator no_inline_task*/
    int held;
    if (n_outstanding != aer_serials.size() || !u_fw.init_done) return;
    wait_cycles(200);
    u_fw.busy_query = 1;
    while (u_fw.busy_query && !rst) @(posedge clk);
    held = aer_serials.size();
    check(u_fw.busy_value == held, $sformatf("BUSY_TAGS %0d at idle, %0d AERs held", u_fw.busy_value, held));
  endtask

  task automatic final_checks();
    /*verilator no_inline_task*/
    check_tags_free();
    check(expect_fatal || evt_fatal_q.size() == 0, $sformatf("%0d unexpected FATAL events", evt_fatal_q.size()));
    check(expect_bad_db || evt_bad_db_q.size() == 0, $sformatf("%0d unexpected BAD_DOORBELL events", evt_bad_db_q.size()));
    check(expect_proto || evt_ftl_proto_q.size() == 0, $sformatf("%0d unexpected FTL_PROTOCOL events", evt_ftl_proto_q.size()));
  endtask

  // ---------------------------------------------------------------
  // four_slot: a 4-entry CQ walked through passes P = 1, 0, 1
  // ---------------------------------------------------------------
  task automatic test_four_slot();
    /*verilator no_inline_task*/
    bit ok;
    int sent;
    int full_seen;
    longint unsigned quiet;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 4, 8, 1);
    cq_rel_mode[1] = 2;
    sent = 0;
    full_seen = 0;
    quiet = cycle;
    while (cq_head[1] < 12 && !stalled && cycle < quiet + 20000) begin
      while (sent < 12 && sq_has_room(1) && sent - int'(cq_head[1]) < 6) begin
        tb_cmd c;
        c = host_gen_io(1, 2, 512, 0);
        host_submit(c);
        sent++;
      end
      ring_sq(1);
      host_service();
      if (cq_head[1] - cq_rel[1] == 3) begin
        // the CQ is full: hold the release and let the controller try
        if (sent > cq_head[1]) full_seen++;
        for (int i = 0; i < 60; i++) begin
          host_service();
          wait_cycles(5);
        end
        check(cq_wr[1] == cq_head[1], "controller wrote past a full 4-entry CQ");
        ring_cq(1);
        quiet = cycle;
      end else if (cq_head[1] != cq_rel[1] && cycle > cq_last_use[1] + 400) begin
        ring_cq(1);
        quiet = cycle;
      end
      wait_cycles(3);
    end
    check(cq_head[1] == 12, $sformatf("four-slot CQ consumed %0d entries, expected 12", cq_head[1]));
    check(full_seen > 0, "the four-slot CQ never filled with commands waiting");
    for (int i = 0; i < cq_log_slot[1].size() && i < 12; i++) begin
      check(cq_log_slot[1][i] == i % 4 && cq_log_p[1][i] == (((i / 4) % 2) == 0),
            $sformatf("entry %0d at slot %0d P %0d, expected slot %0d P %0d", i, cq_log_slot[1][i], cq_log_p[1][i], i % 4, ((i / 4) % 2) == 0));
    end
    $display("[%0d] four_slot: passes P=1,0,1 walked, CQ filled %0d times", cycle, full_seen);
    ring_cq(1);
    host_wait_idle();
  endtask

  // ---------------------------------------------------------------
  // random_rw: random Read, Write and Flush with backpressure
  // ---------------------------------------------------------------
  task automatic test_random_rw();
    /*verilator no_inline_task*/
    bit ok;
    int nq;
    int ncmd;
    int maxlen;
    int shared;
    if (!$value$plusargs("NQ=%d", nq)) nq = 1;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 300;
    if (!$value$plusargs("MAXLEN=%d", maxlen)) maxlen = 8192;
    if (!$value$plusargs("SHARED=%d", shared)) shared = 0;
    start_models($urandom_range(32, 2), $urandom_range(32, 2), ok);
    if (!ok) return;
    for (int q = 1; q <= nq; q++) begin
      bit [14:0] st;
      int cqid;
      cqid = shared ? ((q - 1) % 4) + 1 : q;
      if (!cq_live[cqid]) begin
        host_create_cq(cqid, $urandom_range(64, 2), $urandom_range(32), 1, st);
        check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", cqid, st));
      end
      host_create_sq(q, $urandom_range(64, 2), cqid, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end
    $display("[%0d] random_rw: %0d I/O SQs, %0d commands up to %0d bytes", cycle, nq, ncmd, maxlen);
    traffic(ncmd, maxlen, 128, 45, 45, 3);
  endtask

  // ---------------------------------------------------------------
  // admin_path: Identify, features, unknown opcodes, queue create and delete
  // ---------------------------------------------------------------
  task automatic test_admin_path();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    tb_cmd aer;
    bit [14:0] st;
    start_models(4, 4, ok);
    if (!ok) return;
    $display("[%0d] admin_path: identify and features", cycle);
    host_admin(OPC_IDENTIFY, 0, 32'h1, 0, ADMIN_BUF, c);
    host_admin(OPC_IDENTIFY, 1, 32'h0, 0, ADMIN_BUF + 4096, c);
    host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, c);
    host_admin(OPC_SET_FEAT, 0, 32'h08, 32'h0000_0A05, 0, c);
    host_admin(OPC_GET_FEAT, 0, 32'h08, 0, 0, c);
    host_admin(OPC_SET_FEAT, 0, 32'h0B, 32'h0000_0100, 0, c);
    host_admin(OPC_GET_FEAT, 0, 32'h0B, 0, 0, c);
    host_admin(OPC_SET_FEAT, 0, 32'h07, 32'h0003_0003, 0, c);
    host_admin(OPC_GET_FEAT, 0, 32'h99, 0, 0, c);
    host_admin(8'hC5, 0, 0, 0, 0, c);
    host_admin(8'h7F, 0, 0, 0, 0, c);

    $display("[%0d] admin_path: queue creation and its errors", cycle);
    create_pair(1, 16, 16, 3);
    host_create_cq(1, 16, 3, 1, st);
    check(st == ST_BAD_QID, "create of an existing CQ accepted");
    host_create_cq(2, 1, 3, 1, st);
    check(st == ST_BAD_QSIZE, "create of a 1-entry CQ accepted");
    host_create_cq(2, 1025, 3, 1, st);
    check(st == ST_BAD_QSIZE, "create of a 1025-entry CQ accepted");
    host_create_cq(40, 16, 3, 1, st);
    check(st == ST_BAD_QID, "create of CQ40 accepted");
    host_create_cq(2, 16, 40, 1, st);
    check(st == ST_BAD_VECTOR, "create of a CQ on vector 40 accepted");
    host_create_sq(2, 16, 5, st);
    check(st == ST_CQ_INVALID, "create of an SQ on a missing CQ accepted");
    host_create_sq(1, 16, 1, st);
    check(st == ST_BAD_QID, "create of an existing SQ accepted");
    host_create_sq(3, 1, 1, st);
    check(st == ST_BAD_QSIZE, "create of a 1-entry SQ accepted");

    $display("[%0d] admin_path: I/O traffic and a non-media I/O opcode", cycle);
    for (int i = 0; i < 3; i++) begin
      c = new_cmd(1, 8'h08);
      c.dw[1] = 1;
      c.fw_status = ST_BAD_OPCODE;
      c.check_dw0 = 1;
      c.exp_dw0 = 0;
      host_submit(c);
    end
    traffic(30, 4096, 16);

    $display("[%0d] admin_path: deletion", cycle);
    host_delete_cq(1, st);
    check(st == ST_BAD_QDELETE, "delete of a CQ in use accepted");
    host_delete_sq(1, st);
    check(st == ST_OK, $sformatf("delete SQ1 status 0x%0h", st));
    host_delete_sq(1, st);
    check(st == ST_BAD_QID, "second delete of SQ1 accepted");
    host_delete_cq(1, st);
    check(st == ST_OK, $sformatf("delete CQ1 status 0x%0h", st));
    host_delete_cq(1, st);
    check(st == ST_BAD_QID, "second delete of CQ1 accepted");

    $display("[%0d] admin_path: recreate at the same addresses over stale entries", cycle);
    create_pair(1, 8, 8, 2);
    traffic(20, 2048, 8);

    $display("[%0d] admin_path: asynchronous event on an invalid doorbell", cycle);
    expect_bad_db = 1;
    host_admin(OPC_AER, 0, 0, 0, 0, aer, 0);
    ring_all_sq();
    for (int i = 0; i < 100; i++) begin
      host_service();
      wait_cycles(4);
    end
    aer.check_dw0 = 1;
    aer.exp_dw0 = 32'h0001_0000;
    bar0_write(REG_DB + 8 * 7, 32'h3);
    expect_bad_doorbell(0, 0, 7, 3, "SQ7 tail doorbell without SQ7");
    host_wait_cmd(aer);
    host_wait_idle();
  endtask

  // ---------------------------------------------------------------
  // check_table: every rejection of the media check table
  // ---------------------------------------------------------------
  task automatic submit_expect(tb_cmd c, bit [14:0] exp, string what);
    /*verilator no_inline_task*/
    ref_media_predict(c);
    check((c.pre_fail ? c.pre_status : ST_OK) == exp,
          $sformatf("%s: reference model predicts 0x%0h, table says 0x%0h", what, c.pre_status, exp));
    host_submit(c);
    host_wait_cmd(c);
    check(c.seen_dw3[31:17] == exp, $sformatf("%s: status 0x%0h, expected 0x%0h", what, c.seen_dw3[31:17], exp));
  endtask

  task automatic test_check_table();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[0][9:8] = 2'b01;
    submit_expect(c, ST_BAD_FIELD, "FUSE 1");
    c = host_gen_io(1, 1, 4096, 0);
    c.dw[0][15:14] = 2'b01;
    submit_expect(c, ST_BAD_FIELD, "PSDT 1");
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[1] = 0;
    submit_expect(c, ST_BAD_NS, "NSID 0");
    c = host_gen_io(1, 1, 4096, 0);
    c.dw[1] = 2;
    submit_expect(c, ST_BAD_NS, "NSID 2 of 1");
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[1] = 32'hFFFF_FFFF;
    submit_expect(c, ST_BAD_NS, "Read NSID broadcast");
    c = host_gen_io(1, 0, 0, 0);
    c.dw[1] = 32'hFFFF_FFFF;
    submit_expect(c, ST_OK, "Flush NSID broadcast");
    c = host_gen_io(1, 2, 512, 0);
    c.dw[12][15:0] = 256;
    submit_expect(c, ST_BAD_FIELD, "Read of 257 blocks");
    c = host_gen_io(1, 1, 512, 0);
    c.dw[12][15:0] = 16'hFFFF;
    submit_expect(c, ST_BAD_FIELD, "Write of 65536 blocks");
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[6][1:0] = 2'b10;
    submit_expect(c, ST_PRP_OFFSET, "PRP1 bits 1:0");
    force_len = 8192;
    c = host_gen_io(1, 2, 8192, 0);
    while (c.pages.size() != 2) begin
      ref_release(c);
      c = host_gen_io(1, 2, 8192, 0);
    end
    c.dw[8][11:0] = 12'h100;
    submit_expect(c, ST_PRP_OFFSET, "two pages, PRP2 offset");
    c = host_gen_io(1, 1, 16384, 0);
    while (c.pages.size() < 3) begin
      ref_release(c);
      c = host_gen_io(1, 1, 16384, 0);
    end
    c.dw[8][2:0] = 3'b100;
    submit_expect(c, ST_PRP_OFFSET, "list pointer bits 2:0");
    c = host_gen_io(1, 2, 16384, 0);
    while (c.pages.size() < 3) begin
      ref_release(c);
      c = host_gen_io(1, 2, 16384, 0);
    end
    mem_wr64({c.dw[9], c.dw[8]}, c.pages[1] + 64'h10);
    submit_expect(c, ST_PRP_OFFSET, "list entry offset");
    c = host_gen_io(1, 1, 16384, 0);
    while (c.pages.size() < 3) begin
      ref_release(c);
      c = host_gen_io(1, 1, 16384, 0);
    end
    rd_err_page[{c.dw[9], c.dw[8]} >> 12] = 1;
    submit_expect(c, ST_XFER_ERR, "list read error");
    rd_err_page.delete();
    force_len = -1;
    c = new_cmd(1, 8'h08);
    c.dw[1] = 1;
    c.fw_status = ST_BAD_OPCODE;
    host_submit(c);
    host_wait_cmd(c);
    traffic(40, 8192, 32);
  endtask

  // ---------------------------------------------------------------
  // bad_doorbell: each invalid doorbell is logged and changes nothing
  // ---------------------------------------------------------------
  task automatic test_bad_doorbell();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    expect_bad_db = 1;
    u_fw.running = 1;
    while (!u_fw.init_done) @(posedge clk);
    // doorbells before enable are ignored
    bar0_write(REG_DB, 32'h1);
    host_msix_setup();
    host_enable(8, 8, ok);
    if (!ok) return;
    check(evt_bad_db_q.size() == 0, "doorbell while disabled was logged");
    create_pair(1, 2, 8, 1);
    create_pair(2, 8, 8, 2);
    bar0_write(REG_DB + 8 * 5, 32'h1);
    expect_bad_doorbell(0, 0, 5, 1, "SQ5 tail without SQ5");
    bar0_write(REG_DB + 8 * 6 + 4, 32'h1);
    expect_bad_doorbell(1, 0, 6, 1, "CQ6 head without CQ6");
    bar0_write(REG_DB + 8 * 2, 32'd8);
    expect_bad_doorbell(0, 1, 2, 8, "SQ2 tail equal to its size");
    bar0_write(REG_DB + 8 * 2 + 4, 32'd9);
    expect_bad_doorbell(1, 1, 2, 9, "CQ2 head past its size");
    // CQ2 with two posted entries, then a head beyond them
    for (int i = 0; i < 2; i++) begin
      c = host_gen_io(2, 0, 0, 0);
      host_submit(c);
    end
    ring_sq(2);
    cq_rel_mode[2] = 2;
    host_wait_cmd(c);
    bar0_write(REG_DB + 8 * 2 + 4, 32'd5);
    expect_bad_doorbell(1, 3, 2, 5, "CQ2 head past the posted entries");
    cq_rel_mode[2] = 0;
    // SQ1 stalled on its 2-entry CQ, then a tail that passes the head
    cq_rel_mode[1] = 2;
    for (int i = 0; i < 4; i++) begin
      c = host_gen_io(1, 0, 0, 0);
      host_submit(c);
    end
    ring_sq(1);
    for (int i = 0; i < 150; i++) begin
      host_service();
      wait_cycles(4);
    end
    check(cq_head[1] == 1, $sformatf("2-entry CQ1 took %0d entries without a release", cq_head[1]));
    bar0_write(REG_DB + 8 * 1, 32'd1);
    expect_bad_doorbell(0, 2, 1, 1, "SQ1 tail passing its head");
    cq_rel_mode[1] = 0;
    host_wait_idle();
    // ten invalid doorbells into the 8-deep event log
    u_fw.paused = 1;
    wait_cycles(200);
    for (int i = 0; i < 10; i++) bar0_write(REG_DB + 8 * 20, i);
    wait_cycles(100);
    u_fw.paused = 0;
    wait_cycles(1500);
    check(evt_bad_db_q.size() == 8, $sformatf("%0d events kept of 10, the log holds 8", evt_bad_db_q.size()));
    for (int i = 0; i < evt_bad_db_q.size(); i++) begin
      check(evt_bad_db_q[i][15:0] == i && evt_bad_db_q[i][21:16] == 20, $sformatf("event %0d is 0x%0h", i, evt_bad_db_q[i]));
      check(evt_bad_db_q[i][30] == (i == 0), $sformatf("event %0d overflow bit %0d", i, evt_bad_db_q[i][30]));
    end
    evt_bad_db_q.delete();
    traffic(40, 4096, 16);
  endtask

  // ---------------------------------------------------------------
  // cq_full: a full shared CQ stalls only its own SQs
  // ---------------------------------------------------------------
  task automatic test_cq_full();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    int count0;
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 2, 1, 1, st);
    for (int q = 1; q <= 3; q++) begin
      host_create_sq(q, 32, 1, st);
      check(st == ST_OK, "create SQ on the shared 2-entry CQ");
    end
    create_pair(4, 16, 16, 4);
    host_create_sq(5, 32, 4, st);
    cq_rel_mode[1] = 2;
    // fill SQ1..3 behind the full CQ
    for (int q = 1; q <= 3; q++) begin
      for (int i = 0; i < 20; i++) begin
        tb_cmd c;
        c = host_gen_io(q, pick_opcode(50, 40), 2048);
        host_submit(c);
      end
      ring_sq(q);
    end
    for (int i = 0; i < 100; i++) begin
      host_service();
      wait_cycles(4);
    end
    count0 = cq_head[1];
    check(count0 == 1, $sformatf("2-entry CQ took %0d entries with no release", count0));
    // other queues go on while CQ1 stays full
    sq_live[1] = 0;
    sq_live[2] = 0;
    sq_live[3] = 0;
    for (int i = 0; i < 60; i++) begin
      tb_cmd c;
      int q;
      q = (i % 2) ? 4 : 5;
      while (!sq_has_room(q)) begin
        host_service();
        wait_cycles(4);
      end
      c = host_gen_io(q, pick_opcode(50, 40), 4096);
      host_submit(c);
    end
    begin
      tb_cmd a;
      host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a);
    end
    last_progress = cycle;
    while (n_outstanding > 59 && !stalled) begin
      host_service();
      wait_cycles(4);
    end
    check(n_outstanding == 59, $sformatf("%0d commands left, only the 59 behind the full CQ expected", n_outstanding));
    check(cq_head[1] == count0, "full CQ1 took entries with no release");
    $display("[%0d] cq_full: other queues drained while CQ1 stayed full", cycle);
    sq_live[1] = 1;
    sq_live[2] = 1;
    sq_live[3] = 1;
    cq_rel_mode[1] = 1;
    host_wait_idle();
    // one doorbell frees a whole ring
    cq_rel_mode[4] = 1;
    traffic(150, 4096, 64);
  endtask

  // ---------------------------------------------------------------
  // prp_list: list layouts of the design review
  // ---------------------------------------------------------------
  task automatic prp_case(int opcode, int len, int off, int loff, string what);
    /*verilator no_inline_task*/
    tb_cmd c;
    c = new_cmd(1, opcode);
    build_io(c, len, off, loff);
    ref_media_predict(c);
    check(!c.pre_fail, $sformatf("%s: reference model rejects the command", what));
    host_submit(c);
    host_wait_cmd(c);
    check(c.seen_dw3[31:17] == c.ftl_status, $sformatf("%s: status 0x%0h", what, c.seen_dw3[31:17]));
  endtask

  function automatic void build_io(tb_cmd c, int len, int off, int loff);
    int npages;
    int region;
    longint unsigned prp1;
    longint unsigned prp2;
    c.nsid = 1;
    c.len = len;
    c.off = off;
    do region = $urandom_range(255); while (region_busy.exists(4096 + region));
    region_busy[4096 + region] = 1;
    c.region = 4096 + region;
    c.slba = region * 256;
    npages = (off + len + 4095) >> 12;
    for (int i = 0; i < npages; i++) begin
      longint unsigned pg;
      pg = DATA_BASE + longint'(data_free.pop_front()) * 4096;
      c.pages.push_back(pg);
      mem_fill_random(pg, 4096);
    end
    prp1 = c.pages[0] + off;
    if (npages == 2) prp2 = c.pages[1];
    else begin
      longint unsigned lp;
      longint unsigned ptr;
      int remaining;
      int idx;
      lp = LIST_BASE + longint'(list_free.pop_front()) * 4096;
      c.list_pages.push_back(lp);
      prp2 = lp + loff;
      ptr = prp2;
      remaining = npages - 1;
      idx = 1;
      while (remaining > 0) begin
        if (ptr[11:0] == 12'hFF8 && remaining > 1) begin
          lp = LIST_BASE + longint'(list_free.pop_front()) * 4096;
          c.list_pages.push_back(lp);
          mem_wr64(ptr, lp);
          ptr = lp;
        end else begin
          mem_wr64(ptr, c.pages[idx]);
          idx++;
          remaining--;
          ptr = ptr + 8;
        end
      end
    end
    c.dw[1] = 1;
    c.dw[6] = prp1[31:0];
    c.dw[7] = prp1[63:32];
    c.dw[8] = prp2[31:0];
    c.dw[9] = prp2[63:32];
    c.dw[10] = c.slba[31:0];
    c.dw[11] = c.slba[63:32];
    c.dw[12] = (len >> cfg_lbads) - 1;
    c.dw[14] = c.serial;
  endfunction

  task automatic test_prp_list();
    /*verilator no_inline_task*/
    bit ok;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 16, 16, 1);
    for (int op = 1; op <= 2; op++) begin
      string n;
      n = (op == 1) ? "Write" : "Read";
      prp_case(op, 12288, 0, 'hFF0, {n, " 12 KiB, list at 0xFF0"});
      prp_case(op, 131072, 'h204, 'hF00, {n, " 128 KiB, PRP1 offset, list at 0xF00"});
      prp_case(op, 131072, 0, 'hFC0, {n, " 128 KiB, list chained mid-command"});
      prp_case(op, 131072, 'hFFC, 'hFF8, {n, " 128 KiB, list chained at its first entry"});
      prp_case(op, 65536 + 512, 'h10, 'h0, {n, " 64.5 KiB, list at 0"});
      prp_case(op, 8192, 'h800, 'h0, {n, " 8 KiB over three pages"});
    end
    // read back what was written through lists
    traffic(60, 131072, 32);
  endtask

  // ---------------------------------------------------------------
  // data_errors: host error responses on data, lists, CQ and fetch
  // ---------------------------------------------------------------
  task automatic test_data_errors();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    bit [31:0] r;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    lat_b_max = 1;
    for (int i = 0; i < 6; i++) begin
      c = host_gen_io(1, 1, 16384, 1);
      rd_err_page[c.pages[$urandom_range(c.pages.size() - 1)] >> 12] = 1;
      ref_media_predict(c);
      host_submit(c);
      host_wait_cmd(c);
      check(c.seen_dw3[31:17] == ST_XFER_ERR, "Write with a data read error");
      rd_err_page.delete();
      c = host_gen_io(1, 2, 16384, 1);
      wr_err_page[c.pages[(i % 2) ? 0 : c.pages.size() - 1] >> 12] = 1;
      ref_media_predict(c);
      host_submit(c);
      host_wait_cmd(c);
      check(c.seen_dw3[31:17] == ST_XFER_ERR, "Read with a data write error");
      wr_err_page.delete();
    end
    lat_b_max = 40;
    traffic(40, 8192, 16);
    // an error on a CQ entry write is fatal
    expect_fatal = 1;
    wr_err_page[cq_base[1] >> 12] = 1;
    c = host_gen_io(1, 0, 0, 0);
    host_submit(c);
    ring_sq(1);
    for (int i = 0; i < 400; i++) begin
      host_poll();
      wait_cycles(2);
    end
    bar0_read(REG_CSTS, r);
    check(r[1], "CSTS.CFS not set after a CQ write error");
    check(evt_fatal_q.size() == 1 && evt_fatal_q[0] == 1, "FATAL event with value 1 expected after a CQ write error");
    wr_err_page.delete();
    host_disable(ok);
    host_drop_all();
    // an error on an SQ fetch is fatal
    evt_fatal_q.delete();
    host_enable(8, 8, ok);
    create_pair(1, 32, 32, 1);
    rd_err_page[sq_base[1] >> 12] = 1;
    c = host_gen_io(1, 0, 0, 0);
    host_submit(c);
    ring_sq(1);
    wait_cycles(600);
    bar0_read(REG_CSTS, r);
    check(r[1], "CSTS.CFS not set after an SQ fetch error");
    check(evt_fatal_q.size() == 1 && evt_fatal_q[0] == 0, "FATAL event with value 0 expected after a fetch error");
    rd_err_page.delete();
    host_disable(ok);
    host_drop_all();
    host_enable(8, 8, ok);
    create_pair(1, 32, 32, 1);
    traffic(30, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // ftl_errors: media error status, early Write done, stream faults
  // ---------------------------------------------------------------
  task automatic test_ftl_errors();
    /*verilator no_inline_task*/
    bit ok;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    create_pair(2, 16, 32, 2);
    ftl_err_pct = 20;
    ftl_early_write_done_pct = 20;
    ftl_proto_err_pct = 5;
    expect_proto = 1;
    traffic(200, 16384, 64);
    check(evt_ftl_proto_q.size() > 0, "no FTL_PROTOCOL event after stream faults");
    ftl_err_pct = 0;
    ftl_early_write_done_pct = 0;
    ftl_proto_err_pct = 0;
    traffic(50, 8192, 32);
  endtask

  // ---------------------------------------------------------------
  // ctrl_reset: CC.EN cleared with commands in flight
  // ---------------------------------------------------------------
  task automatic test_ctrl_reset();
    /*verilator no_inline_task*/
    bit ok;
    int sent;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int round = 0; round < 2; round++) begin
      create_pair(1, 64, 64, 1);
      create_pair(2, 64, 64, 2);
      create_pair(3, 32, 64, 3);
      ftl_done_lat_max = 2000;
      bp_m2h = 30;
      sent = 0;
      for (int i = 0; i < 600 && sent < 160; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q >= 0) begin
          c = host_gen_io(q, pick_opcode(45, 45), 16384);
          host_submit(c);
          sent++;
        end
        if (i % 8 == 0) begin
          ring_all_sq();
          host_service();
        end
      end
      ring_all_sq();
      for (int i = 0; i < 300; i++) begin
        host_service();
        wait_cycles(2);
      end
      $display("[%0d] ctrl_reset: clearing CC.EN with %0d commands outstanding", cycle, n_outstanding);
      host_disable(ok);
      host_drop_all();
      for (int i = 0; i < 200; i++) wait_cycles(1);
      ftl_done_lat_max = 60;
      bp_m2h = 80;
      host_enable(16, 16, ok);
      if (!ok) return;
    end
    create_pair(1, 64, 64, 1);
    traffic(100, 8192, 64);
  endtask

  // ---------------------------------------------------------------
  // hw_reset: the reset input in mid-traffic, then an access in its first cycle after
  // ---------------------------------------------------------------
  task automatic check_reset_values();
    /*verilator no_inline_task*/
    bit [31:0] r;
    bar0_read(REG_CAP, r);
    check(r == 32'h1401_03FF, $sformatf("CAP low 0x%0h", r));
    bar0_read(REG_CAP + 4, r);
    check(r == 32'h0000_0020, $sformatf("CAP high 0x%0h", r));
    bar0_read(REG_VS, r);
    check(r == 32'h0001_0400, $sformatf("VS 0x%0h", r));
    bar0_read(REG_CC, r);
    check(r == 0, $sformatf("CC 0x%0h after reset", r));
    bar0_read(REG_CSTS, r);
    check(r == 0, $sformatf("CSTS 0x%0h after reset", r));
    bar0_read(REG_AQA, r);
    check(r == 0, $sformatf("AQA 0x%0h after reset", r));
    bar0_read(REG_ASQ, r);
    check(r == 0, $sformatf("ASQ 0x%0h after reset", r));
    bar0_read(REG_ACQ + 4, r);
    check(r == 0, $sformatf("ACQ high 0x%0h after reset", r));
    bar0_read(REG_MSIX + 16 * 5 + 12, r);
    check(r[0] == 1, "MSI-X vector 5 not masked after reset");
    bar0_read(REG_PBA, r);
    check(r == 0, $sformatf("PBA 0x%0h after reset", r));
    bar0_read(REG_DB, r);
    check(r == 0, "doorbell reads back nonzero");
  endtask

  // Reset input for a few cycles, then a register read in the first cycle after it
  task automatic pulse_rst();
    /*verilator no_inline_task*/
    $display("[%0d] hw_reset: asserting rst with %0d commands outstanding", cycle, n_outstanding);
    rst <= 1'b1;
    rst_epoch++;
    bar0_idle();
    repeat (4) @(posedge clk);
    while (u_fw.init_done) @(posedge clk);
    for (int v = 0; v < 33; v++) begin
      msix_masked[v] = 1;
      msix_mask_time[v] = cycle;
    end
    host_drop_all();
    host_clear();
    host_wr_forbidden = 1;
    init_pools();
    // the first cycle after reset carries a register read
    rst <= 1'b0;
    s_bar0_araddr <= REG_CC;
    s_bar0_arvalid <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_arvalid && s_bar0_arready)) @(posedge clk);
    s_bar0_arvalid <= 1'b0;
    s_bar0_rready <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_rvalid && s_bar0_rready)) @(posedge clk);
    check(s_bar0_rdata == 0, $sformatf("CC read in the first cycle after reset gives 0x%0h", s_bar0_rdata));
    s_bar0_rready <= 1'b0;
  endtask

  task automatic test_hw_reset();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    check_reset_values();
    start_models(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 32, 64, 2);
    for (int i = 0; i < 200; i++) begin
      int q;
      tb_cmd c;
      q = host_pick_sq();
      if (q >= 0 && n_outstanding < 80) begin
        c = host_gen_io(q, pick_opcode(45, 45), 8192);
        host_submit(c);
      end
      if (i % 6 == 0) begin
        ring_all_sq();
        host_service();
      end
      wait_cycles(2);
    end
    pulse_rst();
    check_reset_values();
    while (!u_fw.init_done) @(posedge clk);
    host_msix_setup();
    host_enable(16, 16, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    traffic(100, 8192, 64);
  endtask

  // ---------------------------------------------------------------
  // sq_delete: delete an SQ under traffic, mailbox commands pending
  // ---------------------------------------------------------------
  task automatic test_sq_delete();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    tb_cmd del;
    start_models(8, 8, ok);
    if (!ok) return;
    host_create_cq(1, 32, 1, 1, st);
    host_create_sq(1, 32, 1, st);
    host_create_sq(2, 32, 1, st);
    ftl_done_lat_max = 800;
    fw_delay_max = 600;
    for (int i = 0; i < 24; i++) begin
      tb_cmd c;
      if (i % 6 == 0) begin
        c = new_cmd(1, 8'h08);
        c.dw[1] = 1;
        c.fw_status = ST_BAD_OPCODE;
      end else begin
        c = host_gen_io(1, pick_opcode(50, 40), 8192);
      end
      host_submit(c);
    end
    ring_sq(1);
    wait_cycles(200);
    sq_live[1] = 0;
    host_admin(OPC_DEL_SQ, 0, 1, 0, 0, del, 0);
    ring_all_sq();
    // a tail doorbell while the SQ is being deleted is invalid
    expect_bad_db = 1;
    while (u_fw.del_tag[1] < 0 && del.state < 2) begin
      host_service();
      wait_cycles(2);
    end
    if (del.state < 2 && n_outstanding > 1) begin
      bar0_write(REG_DB + 8 * 1, (sq_tail[1] + 1) % sq_size[1]);
      expect_bad_doorbell(0, 0, 1, int'((sq_tail[1] + 1) % sq_size[1]), "SQ1 tail while SQ1 is deleted");
      cover_hit("doorbell_while_deleting");
    end
    host_wait_cmd(del, 100000);
    check(del.seen_dw3[31:17] == ST_OK, "delete SQ1 under traffic");
    foreach (cmds[s]) if (cmds[s].sqid == 1 && cmds[s].serial != del.serial && cmds[s].state == 1)
      fail($sformatf("SQ1 CID %0d not completed when its SQ delete completed", cmds[s].cid));
    check(evt_sq_deleted_q.size() == 1 && evt_sq_deleted_q[0] == 1, "SQ_DELETED event for SQ1 expected");
    ftl_done_lat_max = 60;
    fw_delay_max = 40;
    host_create_sq(1, 16, 1, st);
    check(st == ST_OK, "recreate SQ1 over its stale ring");
    traffic(80, 8192, 32);
  endtask

  // ---------------------------------------------------------------
  // aer_small_cq: a deferred AER on a 2-entry admin CQ
  // ---------------------------------------------------------------
  task automatic test_aer_small_cq();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd aer;
    tb_cmd c;
    start_models(4, 2, ok);
    if (!ok) return;
    expect_bad_db = 1;
    host_admin(OPC_AER, 0, 0, 0, 0, aer, 0);
    for (int i = 0; i < 8; i++) host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, c);
    create_pair(1, 8, 8, 1);
    aer.check_dw0 = 1;
    aer.exp_dw0 = 32'h0001_0100;
    // fill the admin CQ so the deferred post finds it full
    cq_rel_mode[0] = 2;
    host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, c);
    bar0_write(REG_DB + 8 * 1, 32'd9);
    expect_bad_doorbell(0, 1, 1, 9, "SQ1 tail beyond its size");
    for (int i = 0; i < 150; i++) begin
      host_service();
      wait_cycles(4);
    end
    check(aer.state == 1, "deferred AER took a slot of a full admin CQ");
    cq_rel_mode[0] = 0;
    host_wait_cmd(aer);
    traffic(30, 4096, 8, 45, 45, 20);
  endtask

  // ---------------------------------------------------------------
  // msix: masking, pending bits, function mask and coalescing
  // ---------------------------------------------------------------
  task automatic test_msix();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    int count0;
    cfg_thr = 3;
    cfg_time = 255;
    cfg_tick_div = 65535;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 64, 64, 1);
    create_pair(2, 64, 64, 2);
    begin
      bit [14:0] st;
      host_create_cq(3, 16, 9, 0, st);
      host_create_sq(3, 16, 3, st);
    end
    // vector 1 masked: no message, the pending bit rises
    bar0_write(REG_MSIX + 16 * 1 + 12, 32'h1);
    msix_masked[1] = 1;
    msix_mask_time[1] = cycle;
    count0 = msix_count[1];
    traffic(40, 4096, 16);
    check(msix_count[1] == count0, "vector 1 sent while masked");
    bar0_read(REG_PBA, r);
    check(r[1], $sformatf("PBA 0x%0h, vector 1 pending expected", r));
    msix_masked[1] = 0;
    bar0_write(REG_MSIX + 16 * 1 + 12, 32'h0);
    wait_cycles(300);
    check(msix_count[1] == count0 + 1, $sformatf("%0d messages on unmask, one expected", msix_count[1] - count0));
    bar0_read(REG_PBA, r);
    check(!r[1], "PBA bit 1 still set after the message");
    // vector 2 coalesced by a threshold of 4
    count0 = msix_count[2];
    begin
      longint unsigned w0;
      w0 = cq_wr[2];
      for (int i = 0; i < 40; i++) begin
        tb_cmd c;
        c = host_gen_io(2, 0, 0, 0);
        while (!sq_has_room(2)) begin
          host_service();
          wait_cycles(4);
        end
        host_submit(c);
      end
      host_wait_idle();
      check(msix_count[2] - count0 <= (cq_wr[2] - w0) / 4 && msix_count[2] - count0 >= (cq_wr[2] - w0) / 4 - 1,
            $sformatf("%0d messages for %0d entries with threshold 3", msix_count[2] - count0, cq_wr[2] - w0));
    end
    // function mask holds every vector
    msix_function_mask <= 1'b1;
    msix_func_mask = 1;
    msix_block_time = cycle;
    count0 = msix_count[0];
    begin
      tb_cmd c;
      host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, c);
    end
    wait_cycles(200);
    check(msix_count[0] == count0, "vector 0 sent under the function mask");
    msix_function_mask <= 1'b0;
    msix_func_mask = 0;
    wait_cycles(300);
    check(msix_count[0] == count0 + 1, "vector 0 not sent after the function mask cleared");
    traffic(40, 4096, 16);
    check(msix_count[9] == 0, $sformatf("%0d messages on vector 9, whose only CQ has interrupts disabled", msix_count[9]));
  endtask

  // ---------------------------------------------------------------
  // bus_master: no new AR or AW while bus_master_enable is low
  // ---------------------------------------------------------------
  task automatic test_bus_master();
    /*verilator no_inline_task*/
    bit ok;
    int ar0;
    int aw0;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    for (int i = 0; i < 20; i++) begin
      tb_cmd c;
      c = host_gen_io(1, pick_opcode(50, 50), 8192);
      host_submit(c);
    end
    ring_sq(1);
    wait_cycles(60);
    bus_master_enable <= 1'b0;
    wait_cycles(100);
    ar0 = u_mem.stat_ar;
    aw0 = u_mem.stat_aw;
    wait_cycles(1000);
    check(u_mem.stat_ar == ar0 && u_mem.stat_aw == aw0, "AR or AW accepted long after bus_master_enable fell");
    bus_master_enable <= 1'b1;
    host_wait_idle();
    traffic(40, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // shutdown: CC.SHN with traffic in flight
  // ---------------------------------------------------------------
  task automatic test_shutdown();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    longint unsigned t0;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    for (int i = 0; i < 30; i++) begin
      tb_cmd c;
      c = host_gen_io(1, pick_opcode(50, 40), 8192);
      host_submit(c);
    end
    ring_sq(1);
    wait_cycles(100);
    bar0_write(REG_CC, 32'h0046_4001);
    t0 = cycle;
    do begin
      host_service();
      wait_cycles(10);
      bar0_read(REG_CSTS, r);
    end while (r[3:2] != 2'b10 && cycle < t0 + 100000);
    check(r[3:2] == 2'b10, $sformatf("CSTS.SHST %0d, shutdown complete expected", r[3:2]));
    for (int i = 0; i < 100; i++) begin
      host_service();
      wait_cycles(4);
    end
    begin
      tb_cmd late;
      tb_cmd a;
      late = host_gen_io(1, 0, 0, 0);
      if (sq_has_room(1)) begin
        host_submit(late);
        ring_sq(1);
        host_admin(OPC_GET_FEAT, 0, 32'h07, 0, 0, a);
        wait_cycles(500);
        check(!late.ftl_seen && late.state == 1, "I/O command fetched after shutdown");
      end
    end
    host_disable(ok);
    host_drop_all();
    host_enable(8, 8, ok);
    create_pair(1, 32, 32, 1);
    traffic(30, 8192, 16);
  endtask

  // ---------------------------------------------------------------
  // random_multi: 8 SQs on 4 shared CQs, PRP lists up to 128 KiB
  // ---------------------------------------------------------------
  task automatic test_random_multi();
    /*verilator no_inline_task*/
    bit ok;
    int ncmd;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 600;
    cfg_ab = $urandom_range(7);
    start_models($urandom_range(32, 2), $urandom_range(32, 2), ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) begin
      bit [14:0] st;
      host_create_cq(q, $urandom_range(48, 2), $urandom_range(32), 1, st);
      check(st == ST_OK, $sformatf("create CQ%0d status 0x%0h", q, st));
    end
    for (int q = 1; q <= 8; q++) begin
      bit [14:0] st;
      host_create_sq(q, $urandom_range(64, 2), ((q - 1) % 4) + 1, st);
      check(st == ST_OK, $sformatf("create SQ%0d status 0x%0h", q, st));
    end
    cq_rel_mode[$urandom_range(4, 1)] = 1;
    // Writes of up to 128 KiB drain one chunk at a time behind a 70% stream, which
    // takes about 240,000 cycles on seed 2
    traffic(ncmd, 131072, 128, 45, 45, 2, 400000);
  endtask

  // ---------------------------------------------------------------
  // perf: fetch and completion latency when idle, then throughput
  // ---------------------------------------------------------------
  task automatic test_perf();
    /*verilator no_inline_task*/
    bit ok;
    int ncmd;
    int sent;
    int worst_fetch;
    int worst_cpl;
    int printed;
    longint unsigned t0;
    longint unsigned c0;
    real per_cmd;
    if (!$value$plusargs("NCMD=%d", ncmd)) ncmd = 20000;
    bp_arready = 100;
    bp_awready = 100;
    bp_wready = 100;
    bp_rvalid = 100;
    bp_media_cmd = 100;
    bp_h2m = 100;
    bp_m2h = 100;
    lat_rd_max = 20;
    lat_b_max = 20;
    ftl_done_lat_max = 0;
    data_check_every = 16;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) begin
      bit [14:0] st;
      host_create_cq(q, 256, q, 1, st);
    end
    for (int q = 1; q <= 8; q++) begin
      bit [14:0] st;
      host_create_sq(q, 256, ((q - 1) % 4) + 1, st);
    end
    // idle latencies, one 4 KiB Read at a time
    worst_fetch = 0;
    worst_cpl = 0;
    for (int i = 0; i < 20; i++) begin
      tb_cmd c;
      int lat;
      longint unsigned later;
      wait_cycles(100);
      c = new_cmd((i % 8) + 1, 2);
      build_io(c, 4096, 0, 0);
      ref_media_predict(c);
      host_submit(c);
      ar0_armed = 1;
      ring_sq(c.sqid);
      while (ar0_armed) wait_cycles(1);
      lat = int'(ar0_first_valid - db_accept_cycle);
      if (lat > worst_fetch) worst_fetch = lat;
      host_wait_cmd(c);
      later = (c.done_cycle > c.last_b_cycle) ? c.done_cycle : c.last_b_cycle;
      lat = int'(c.cq_aw_cycle - later);
      if (lat > worst_cpl) worst_cpl = lat;
    end
    $display("[%0d] perf: idle fetch latency %0d cycles (target 20), completion latency %0d cycles (target 12)",
             cycle, worst_fetch, worst_cpl);
    check(worst_fetch <= 20, $sformatf("fetch latency %0d cycles over the target of 20", worst_fetch));
    check(worst_cpl <= 12, $sformatf("completion latency %0d cycles over the target of 12", worst_cpl));
    // throughput with 4 KiB Reads
    host_rel_pct = 100;
    sq_db_pct = 100;
    t0 = cycle;
    c0 = n_completed;
    sent = 0;
    printed = 0;
    while (sent < ncmd && !stalled) begin
      host_service();
      for (int i = 0; i < 8 && sent < ncmd && n_outstanding < 128; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        c = new_cmd(q, 2);
        build_io(c, 4096, 0, 0);
        ref_media_predict(c);
        host_submit(c);
        sent++;
      end
      if (sent >= printed + 2000) begin
        printed = sent;
        $display("[%0d] perf: %0d submitted, %0d completed", cycle, sent, n_completed - c0);
      end
      wait_cycles(1);
    end
    host_wait_idle();
    per_cmd = real'(cycle - t0) / real'(n_completed - c0);
    $display("[%0d] perf: %0d Reads of 4 KiB in %0d cycles, %0.1f cycles per completion (target 200)",
             cycle, n_completed - c0, cycle - t0, per_cmd);
    check(per_cmd <= 200.0, $sformatf("throughput %0.1f cycles per completion over the target of 200", per_cmd));
  endtask

  // ---------------------------------------------------------------
  // namespaces: 4 KiB blocks and three namespaces
  // ---------------------------------------------------------------
  task automatic test_namespaces();
    /*verilator no_inline_task*/
    bit ok;
    tb_cmd c;
    cfg_lbads = 12;
    cfg_nn = 3;
    start_models(8, 8, ok);
    if (!ok) return;
    create_pair(1, 32, 32, 1);
    create_pair(2, 32, 32, 2);
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[1] = 4;
    submit_expect(c, ST_BAD_NS, "NSID 4 of 3");
    c = host_gen_io(1, 2, 4096, 0);
    c.dw[12][15:0] = 32;
    submit_expect(c, ST_BAD_FIELD, "Read of 33 blocks of 4 KiB");
    c = host_gen_io(1, 1, 4096, 0);
    c.dw[12][15:0] = 31;
    ref_release(c);
    c = new_cmd(1, 1);
    build_io(c, 131072, 0, 'h100);
    submit_expect(c, ST_OK, "Write of 32 blocks of 4 KiB");
    traffic(200, 65536, 64);
  endtask

  // ---------------------------------------------------------------
  // regs: register access rules of the host slave
  // ---------------------------------------------------------------
  task automatic test_regs();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    check_reset_values();
    bar0_read(REG_VS + 4, r);
    check(r == 0, $sformatf("INTMS 0x%0h", r));
    bar0_read('h0100, r);
    check(r == 0, $sformatf("unmapped register reads 0x%0h", r));
    bar0_write(REG_CAP, 32'hFFFF_FFFF);
    bar0_read(REG_CAP, r);
    check(r == 32'h1401_03FF, "CAP changed by a write");
    bar0_write(REG_AQA, 32'hFFFF_FFFF);
    bar0_read(REG_AQA, r);
    check(r == 32'h0FFF_0FFF, $sformatf("AQA 0x%0h after writing all ones", r));
    bar0_write(REG_AQA, 32'h0000_0000, 4'h3);
    bar0_read(REG_AQA, r);
    check(r == 32'h0FFF_0FFF, "AQA changed by a partial-strobe write");
    bar0_write(REG_ASQ, 32'h1234_5678);
    bar0_write(REG_ASQ + 4, 32'h0000_00AB);
    bar0_read(REG_ASQ, r);
    check(r == 32'h1234_5000, $sformatf("ASQ low 0x%0h, bits 11:0 must read 0", r));
    bar0_read(REG_ASQ + 4, r);
    check(r == 32'h0000_00AB, $sformatf("ASQ high 0x%0h", r));
    bar0_write(REG_MSIX + 16 * 3 + 8, 32'h1111_1111);
    bar0_write(REG_MSIX + 16 * 3 + 8, 32'h0000_AB00, 4'h2);
    bar0_read(REG_MSIX + 16 * 3 + 8, r);
    check(r == 32'h1111_AB11, $sformatf("MSI-X data 0x%0h after a one-byte write", r));
    bar0_read(REG_MSIX + 16 * 33, r);
    check(r == 0, "MSI-X table past vector 32 reads nonzero");
    bar0_read(REG_PBA + 4, r);
    check(r == 0, "PBA high nonzero");
    bar0_write(REG_CC, 32'h0046_0001, 4'h1);
    bar0_read(REG_CC, r);
    check(r == 0, "CC changed by a partial-strobe write");
    // a bad CC at enable is fatal
    expect_fatal = 1;
    u_fw.running = 1;
    while (!u_fw.init_done) @(posedge clk);
    host_msix_setup();
    bar0_write(REG_AQA, 32'h0007_0007);
    bar0_write(REG_CC, 32'h0056_0001);
    wait_cycles(300);
    bar0_read(REG_CSTS, r);
    check(r[1] && !r[0], $sformatf("CSTS 0x%0h after an enable with IOCQES 5, CFS expected", r));
    check(evt_fatal_q.size() == 1 && evt_fatal_q[0] == 3, "FATAL event with value 3 expected after a bad CC");
    bar0_write(REG_CC, 32'h0046_0000);
    wait_cycles(300);
    bar0_read(REG_CSTS, r);
    check(r == 0, $sformatf("CSTS 0x%0h after clearing CC.EN", r));
    evt_fatal_q.delete();
    expect_fatal = 0;
    host_enable(8, 8, ok);
    if (!ok) return;
    create_pair(1, 16, 16, 1);
    traffic(30, 4096, 8);
  endtask

  // ---------------------------------------------------------------
  // reset_stress: controller resets, reset input and aborted enables under traffic
  // ---------------------------------------------------------------
  task automatic background(input int cycles_run, input int max_len);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    while (cycle < t0 + cycles_run) begin
      int q;
      host_service();
      q = host_pick_sq();
      if (q >= 0 && n_outstanding < 128) begin
        tb_cmd c;
        c = host_gen_io(q, pick_opcode(45, 45), max_len);
        host_submit(c);
      end
      wait_cycles($urandom_range(4, 1));
    end
  endtask

  task automatic test_reset_stress();
    /*verilator no_inline_task*/
    bit ok;
    bit [31:0] r;
    start_models(16, 16, ok);
    if (!ok) return;
    for (int round = 0; round < 6; round++) begin
      int action;
      for (int q = 1; q <= 3; q++) create_pair(q, $urandom_range(64, 2), $urandom_range(64, 2), q);
      ftl_done_lat_max = $urandom_range(1000, 10);
      bp_m2h = $urandom_range(90, 20);
      background($urandom_range(3000, 100), 16384);
      action = $urandom_range(2);
      $display("[%0d] reset_stress: round %0d, action %0d with %0d commands outstanding", cycle, round, action, n_outstanding);
      if (action == 0) begin
        host_disable(ok);
        host_drop_all();
      end else if (action == 1) begin
        pulse_rst();
        while (!u_fw.init_done) @(posedge clk);
        host_msix_setup();
      end else begin
        host_disable(ok);
        host_drop_all();
        // enable, then clear CC.EN before or around the firmware's answer
        host_wr_forbidden = 0;
        bar0_write(REG_CC, 32'h0046_0001);
        wait_cycles($urandom_range(60));
        host_disable(ok);
      end
      ftl_done_lat_max = 60;
      bp_m2h = 80;
      host_enable(16, 16, ok);
      if (!ok) return;
    end
    create_pair(1, 32, 32, 1);
    create_pair(2, 16, 32, 2);
    traffic(150, 16384, 64);
  endtask

  // ---------------------------------------------------------------
  // coalesce_time: the aggregation time sends every pending vector
  // ---------------------------------------------------------------
  task automatic test_coalesce_time();
    /*verilator no_inline_task*/
    bit ok;
    int entries;
    int messages;
    cfg_thr = 7;
    cfg_time = 3;
    cfg_tick_div = 99;
    start_models(8, 8, ok);
    if (!ok) return;
    for (int q = 1; q <= 4; q++) create_pair(q, 64, 64, q + 4);
    for (int burst = 0; burst < 6; burst++) begin
      int n;
      n = $urandom_range(20, 1);
      for (int i = 0; i < n; i++) begin
        int q;
        tb_cmd c;
        q = host_pick_sq();
        if (q < 0) break;
        c = host_gen_io(q, 0, 0, 0);
        host_submit(c);
      end
      host_wait_idle();
      wait_cycles(1000);
      for (int v = 5; v <= 8; v++)
        check(msix_entries_since[v] == 0, $sformatf("vector %0d has %0d entries and no message after the aggregation time", v, msix_entries_since[v]));
    end
    entries = 0;
    messages = 0;
    for (int v = 5; v <= 8; v++) begin
      entries += cq_wr[v - 4];
      messages += msix_count[v];
    end
    $display("[%0d] coalesce_time: %0d messages for %0d entries", cycle, messages, entries);
    check(messages < entries, "coalescing sent a message for every entry");
  endtask

  // ---------------------------------------------------------------
  // big_queues: 1,024-entry rings wrapped several times
  // ---------------------------------------------------------------
  task automatic test_big_queues();
    /*verilator no_inline_task*/
    bit ok;
    bit [14:0] st;
    start_models(1024, 1024, ok);
    if (!ok) return;
    host_create_cq(1, 1024, 1, 1, st);
    check(st == ST_OK, "create a 1024-entry CQ");
    host_create_sq(1, 1024, 1, st);
    check(st == ST_OK, "create a 1024-entry SQ");
    host_create_sq(2, 1024, 1, st);
    cq_rel_mode[1] = 1;
    traffic(2600, 1024, 128, 10, 10, 5);
    check(cq_wr[1] > 2048, "the 1024-entry CQ did not reach its third pass");
  endtask

  task automatic run_test(string name);
    /*verilator no_inline_task*/
    case (name)
      "four_slot":    test_four_slot();
      "random_rw":    test_random_rw();
      "random_multi": test_random_multi();
      "perf":         test_perf();
      "namespaces":   test_namespaces();
      "regs":         test_regs();
      "reset_stress": test_reset_stress();
      "coalesce_time": test_coalesce_time();
      "big_queues":   test_big_queues();
      "admin_path":   test_admin_path();
      "check_table":  test_check_table();
      "bad_doorbell": test_bad_doorbell();
      "cq_full":      test_cq_full();
      "prp_list":     test_prp_list();
      "data_errors":  test_data_errors();
      "ftl_errors":   test_ftl_errors();
      "ctrl_reset":   test_ctrl_reset();
      "hw_reset":     test_hw_reset();
      "sq_delete":    test_sq_delete();
      "aer_small_cq": test_aer_small_cq();
      "msix":         test_msix();
      "bus_master":   test_bus_master();
      "shutdown":     test_shutdown();
      default: begin
        bit found;
        found = 1'b0;
        run_review_test(name, found);
        if (!found) run_modes_test(name, found);
        if (!found) run_dispatch_test(name, found);
        if (!found) run_media_test(name, found);
        if (!found) run_shutdown_test(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
    final_checks();
  endtask
