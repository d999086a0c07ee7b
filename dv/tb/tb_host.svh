// Host driver tasks, included in the testbench top

  int cq_log_slot[NUM_Q][$];
  bit cq_log_p[NUM_Q][$];
  int cq_rel_mode[NUM_Q];
  longint unsigned cq_last_use[NUM_Q];
  bit host_auto_release = 1;
  int host_rel_pct = 30;
  int sq_db_pct = 40;
  longint unsigned last_progress;
  int last_completed;
  int stall_limit = 30000;
  longint unsigned db_accept_cycle;
  bit stalled;
  // a recreated CQ keeps its stale ring, and the host then takes only entries seen written
  bit host_keep_cq_memory = 0;
  bit cq_poll_written_only[NUM_Q];

  // BAR0 register access
  task automatic bar0_write(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    /*verilator no_inline_task*/
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    aw_delay = $urandom_range(2);
    w_delay = $urandom_range(2);
    aw_done = 0;
    w_done = 0;
    while (!(aw_done && w_done) && !rst) begin
      if (!aw_done) begin
        if (aw_delay == 0) begin
          s_bar0_awaddr <= addr[13:0];
          s_bar0_awvalid <= 1'b1;
        end else begin
          aw_delay--;
        end
      end
      if (!w_done) begin
        if (w_delay == 0) begin
          s_bar0_wdata <= data;
          s_bar0_wstrb <= strb;
          s_bar0_wvalid <= 1'b1;
        end else begin
          w_delay--;
        end
      end
      @(posedge clk);
      if (s_bar0_awvalid && s_bar0_awready) begin
        aw_done = 1;
        s_bar0_awvalid <= 1'b0;
      end
      if (s_bar0_wvalid && s_bar0_wready) begin
        w_done = 1;
        s_bar0_wvalid <= 1'b0;
      end
    end
    db_accept_cycle = cycle;
    s_bar0_bready <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_bvalid && s_bar0_bready) && !rst) @(posedge clk);
    if (!rst) check(s_bar0_bresp == 2'b00, $sformatf("BAR0 write 0x%0h BRESP %0d", addr, s_bar0_bresp));
    s_bar0_bready <= 1'b0;
  endtask

  task automatic bar0_read(input int addr, output bit [31:0] data);
    /*verilator no_inline_task*/
    s_bar0_araddr <= addr[13:0];
    s_bar0_arvalid <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_arvalid && s_bar0_arready) && !rst) @(posedge clk);
    s_bar0_arvalid <= 1'b0;
    s_bar0_rready <= 1'b1;
    @(posedge clk);
    while (!(s_bar0_rvalid && s_bar0_rready) && !rst) @(posedge clk);
    data = s_bar0_rdata;
    if (!rst) check(s_bar0_rresp == 2'b00, $sformatf("BAR0 read 0x%0h RRESP %0d", addr, s_bar0_rresp));
    s_bar0_rready <= 1'b0;
  endtask

  task automatic bar0_idle();
    /*verilator no_inline_task*/
    s_bar0_awvalid <= 1'b0;
    s_bar0_wvalid <= 1'b0;
    s_bar0_bready <= 1'b0;
    s_bar0_arvalid <= 1'b0;
    s_bar0_rready <= 1'b0;
    s_bar0_awaddr <= '0;
    s_bar0_wdata <= '0;
    s_bar0_wstrb <= '0;
    s_bar0_araddr <= '0;
  endtask

  task automatic wait_cycles(input int n);
    /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
  endtask

  // Host state
  function automatic void host_clear();
    for (int q = 0; q < NUM_Q; q++) begin
      cq_live[q] = 0;
      sq_live[q] = 0;
      cq_head[q] = 0;
      cq_rel[q] = 0;
      cq_wr[q] = 0;
      sq_tail[q] = 0;
      sq_db[q] = 0;
      sq_head[q] = 0;
      sq_cid_next[q] = 0;
      cq_rel_mode[q] = 0;
      cq_log_slot[q].delete();
      cq_log_p[q].delete();
      ref_sq[q] = 0;
      ref_cq[q] = 0;
    end
    ring_page_cq.delete();
  endfunction

  // Drop every outstanding command, as a controller reset does
  function automatic void host_drop_all();
    int keys[$];
    foreach (key_out[k]) keys.push_back(k);
    foreach (keys[i]) begin
      tb_cmd c;
      c = cmds[key_out[keys[i]]];
      c.state = 4;
      ref_release(c);
      n_dropped++;
      key_out.delete(keys[i]);
    end
    n_outstanding = 0;
    page_owner.delete();
    read_owner.delete();
    region_busy.delete();
    for (int t = 0; t < 128; t++) begin
      tag_busy[t] = 0;
      tag_cmd[t] = null;
    end
    aer_serials.delete();
  endfunction

  function automatic longint unsigned sq_ring_addr(int qid);
    return RING_BASE + qid * 64'h10_0000;
  endfunction

  function automatic longint unsigned cq_ring_addr(int qid);
    return RING_BASE + 64'h400_0000 + qid * 64'h10_0000;
  endfunction

  function automatic void cq_register(int qid, longint unsigned base, int size, int vec, bit ien);
    cq_base[qid] = base;
    cq_size[qid] = size;
    cq_vec[qid] = vec;
    cq_ien[qid] = ien;
    cq_head[qid] = 0;
    cq_rel[qid] = 0;
    cq_wr[qid] = 0;
    cq_last_use[qid] = cycle;
    cq_log_slot[qid].delete();
    cq_log_p[qid].delete();
    // the driver clears a ring before it hands it over
    if (!host_keep_cq_memory) mem_zero(base, size * 16);
    for (int p = 0; p < (size * 16 + 4095) / 4096; p++) ring_page_cq[(base >> 12) + p] = qid;
    cq_live[qid] = 1;
  endfunction

  function automatic void sq_register(int qid, longint unsigned base, int size, int cqid);
    sq_base[qid] = base;
    sq_size[qid] = size;
    sq_cqid[qid] = cqid;
    sq_tail[qid] = 0;
    sq_db[qid] = 0;
    sq_head[qid] = 0;
    sq_live[qid] = 1;
  endfunction

  function automatic void cq_unregister(int qid);
    cq_live[qid] = 0;
    for (int p = 0; p < (cq_size[qid] * 16 + 4095) / 4096; p++) ring_page_cq.delete((cq_base[qid] >> 12) + p);
  endfunction

  function automatic int alloc_cid(int sqid);
    int cid;
    do begin
      cid = sq_cid_next[sqid];
      sq_cid_next[sqid] = (sq_cid_next[sqid] + 1) & 'hFFFF;
    end while (key_out.exists(key_of(sqid, cid)));
    return cid;
  endfunction

  function automatic bit sq_has_room(int sqid);
    return sq_live[sqid] && (sq_tail[sqid] - sq_head[sqid] < sq_size[sqid] - 1);
  endfunction

  function automatic tb_cmd new_cmd(int sqid, int opcode);
    tb_cmd c;
    c = new();
    c.serial = next_serial++;
    c.sqid = sqid;
    c.cid = alloc_cid(sqid);
    c.opcode = opcode;
    c.io = (sqid != 0);
    c.region = -1;
    c.tag = -1;
    for (int i = 0; i < 16; i++) c.dw[i] = 0;
    c.dw[0] = {c.cid[15:0], 8'h00, opcode[7:0]};
    return c;
  endfunction

  // Write the entry into the SQ ring and register it
  function automatic void host_submit(tb_cmd c);
    longint unsigned a;
    a = sq_base[c.sqid] + (sq_tail[c.sqid] % sq_size[c.sqid]) * 64;
    for (int i = 0; i < 16; i++) mem_wr32(a + 4 * i, c.dw[i]);
    c.sq_abs = sq_tail[c.sqid];
    sq_tail[c.sqid]++;
    ref_submit(c);
  endfunction

  task automatic ring_sq(int sqid);
    /*verilator no_inline_task*/
    sq_db[sqid] = sq_tail[sqid];
    bar0_write(REG_DB + 8 * sqid, sq_tail[sqid] % sq_size[sqid]);
  endtask

  task automatic ring_cq(int cqid);
    /*verilator no_inline_task*/
    cq_rel[cqid] = cq_head[cqid];
    bar0_write(REG_DB + 8 * cqid + 4, cq_head[cqid] % cq_size[cqid]);
  endtask

  task automatic ring_all_sq();
    /*verilator no_inline_task*/
    for (int q = 0; q < NUM_Q; q++) if (sq_live[q] && sq_tail[q] != sq_db[q]) ring_sq(q);
  endtask

  // Check one consumed completion against the reference model
  function automatic void host_check_entry(int cqid, tb_cmd c, bit [31:0] dw0, bit [31:0] dw2, bit [31:0] dw3);
    bit [14:0] st;
    bit [14:0] exp;
    int sqhd;
    int n;
    longint unsigned delta;
    st = dw3[31:17];
    sqhd = dw2[15:0];
    c.seen_dw0 = dw0;
    c.seen_dw3 = dw3;
    if (c.pre_fail) exp = c.pre_status;
    else if (c.media) exp = c.data_err ? ST_XFER_ERR : c.ftl_status;
    else exp = c.fw_status;
    if (c.media && !c.pre_fail) begin
      check(c.ftl_done, $sformatf("SQ%0d CID %0d completed before the FTL gave done", c.sqid, c.cid));
      if (c.opcode == 1) check(c.next_chunk == cmd_chunks(c),
                               $sformatf("Write SQ%0d CID %0d completed after %0d chunks", c.sqid, c.cid, c.next_chunk));
    end
    if (!c.status_any)
      check(st == exp || (c.alt_ok && st == c.alt_status),
            $sformatf("SQ%0d CID %0d opcode 0x%0h status 0x%0h, expected 0x%0h", c.sqid, c.cid, c.opcode, st, exp));
    if (c.check_dw0) check(dw0 == c.exp_dw0, $sformatf("SQ%0d CID %0d DW0 0x%0h, expected 0x%0h", c.sqid, c.cid, dw0, c.exp_dw0));
    // SQHD has to lie between the host's last known head and its doorbell, and cover the command
    n = sq_size[c.sqid];
    check(sqhd < n, $sformatf("SQ%0d SQHD %0d not below size %0d", c.sqid, sqhd, n));
    delta = (sqhd + n - (sq_head[c.sqid] % n)) % n;
    check(sq_head[c.sqid] + delta <= sq_db[c.sqid],
          $sformatf("SQ%0d SQHD %0d beyond the tail doorbell (head %0d, doorbell %0d)", c.sqid, sqhd, sq_head[c.sqid], sq_db[c.sqid]));
    if (sq_head[c.sqid] + delta <= sq_db[c.sqid]) sq_head[c.sqid] = sq_head[c.sqid] + delta;
    check(sq_head[c.sqid] > c.sq_abs, $sformatf("SQ%0d SQHD %0d does not cover CID %0d at slot %0d", c.sqid, sqhd, c.cid, c.sq_abs % n));
    // data
    if (c.media && c.opcode == 2 && !c.pre_fail && st == ST_OK && exp == ST_OK && (c.serial % data_check_every) == 0) begin
      int bad;
      bad = 0;
      for (int o = 0; o < c.len; o++) begin
        if (mem_rd8(cmd_addr(c, o)) != media_rd8(c.nsid, c.slba * blk_bytes() + o)) bad++;
      end
      check(bad == 0, $sformatf("Read SQ%0d CID %0d: %0d of %0d host bytes differ from the media", c.sqid, c.cid, bad, c.len));
    end
    if (keep_seen_data && c.media && c.opcode != 0 && !c.pre_fail) begin
      c.seen_data.delete();
      for (int o = 0; o < c.len; o++) c.seen_data.push_back(mem_rd8(cmd_addr(c, o)));
    end
    if (c.check_identify && st == ST_OK) begin
      int bad;
      bad = 0;
      for (int k = 0; k < 4096; k++) if (mem_rd8(c.id_addr + k) != identify_byte(c.dw[10][7:0], c.dw[1], k)) bad++;
      check(bad == 0, $sformatf("Identify CID %0d: %0d bytes differ", c.cid, bad));
    end
  endfunction

  // Consume every new entry of every live CQ by phase
  task automatic host_poll();
    /*verilator no_inline_task*/
    for (int q = 0; q < NUM_Q; q++) begin
      if (cq_live[q]) begin
        forever begin
          longint unsigned a;
          bit [31:0] d0;
          bit [31:0] d2;
          bit [31:0] d3;
          bit p;
          int key;
          a = cq_base[q] + (cq_head[q] % cq_size[q]) * 16;
          d3 = mem_rd32(a + 12);
          p = ((cq_head[q] / cq_size[q]) % 2) == 0;
          if (cq_poll_written_only[q] && cq_head[q] >= cq_wr[q]) break;
          if (d3[16] != p) break;
          d0 = mem_rd32(a);
          d2 = mem_rd32(a + 8);
          cq_log_slot[q].push_back(int'(cq_head[q] % cq_size[q]));
          cq_log_p[q].push_back(d3[16]);
          cq_head[q]++;
          cq_last_use[q] = cycle;
          key = key_of(d2[31:16], d3[15:0]);
          if (!key_out.exists(key)) begin
            fail($sformatf("host found CQ%0d entry for SQ%0d CID %0d that is not outstanding", q, d2[31:16], d3[15:0]));
          end else begin
            tb_cmd c;
            c = cmds[key_out[key]];
            check(c.state == 2, $sformatf("host found SQ%0d CID %0d in state %0d", c.sqid, c.cid, c.state));
            host_check_entry(q, c, d0, d2, d3);
            if (c.opcode == OPC_AER && !c.io) begin
              int idx[$];
              idx = aer_serials.find_first_index(x) with (x == c.serial);
              if (idx.size() > 0) aer_serials.delete(idx[0]);
            end
            c.state = 3;
            key_out.delete(key);
            n_outstanding--;
            n_completed++;
            ref_release(c);
            last_progress = cycle;
          end
        end
      end
    end
  endtask

  // Release consumed slots in batches
  task automatic host_release();
    /*verilator no_inline_task*/
    for (int q = 0; q < NUM_Q; q++) begin
      if (cq_live[q] && cq_head[q] != cq_rel[q]) begin
        longint unsigned pend;
        bit go;
        pend = cq_head[q] - cq_rel[q];
        go = 0;
        if (cq_rel_mode[q] == 0) begin
          go = ($urandom_range(99) < host_rel_pct) || pend >= cq_size[q] / 2 || cycle > cq_last_use[q] + 200;
        end else if (cq_rel_mode[q] == 1) begin
          go = (pend == cq_size[q] - 1) || cycle > cq_last_use[q] + 3000;
        end
        if (go) ring_cq(q);
      end
    end
  endtask

  task automatic host_service();
    /*verilator no_inline_task*/
    host_poll();
    if (host_auto_release) host_release();
    for (int q = 0; q < NUM_Q; q++) begin
      if (sq_live[q] && sq_tail[q] != sq_db[q] && ($urandom_range(99) < sq_db_pct || sq_tail[q] - sq_db[q] >= 4)) ring_sq(q);
    end
    if (n_completed != last_completed) begin
      last_completed = n_completed;
      last_progress = cycle;
    end
    if (n_outstanding > 0 && cycle > last_progress + stall_limit && !stalled) begin
      stalled = 1;
      fail($sformatf("no completion for %0d cycles with %0d commands outstanding", stall_limit, n_outstanding));
      dump_outstanding();
    end
  endtask

  function automatic void dump_outstanding();
    int shown;
    shown = 0;
    foreach (key_out[k]) begin
      tb_cmd c;
      c = cmds[key_out[k]];
      if (shown < 12) $display("  outstanding SQ%0d CID %0d opcode 0x%0h state %0d media %0d ftl_seen %0d ftl_done %0d fw_seen %0d tag %0d",
                               c.sqid, c.cid, c.opcode, c.state, c.media, c.ftl_seen, c.ftl_done, c.fw_seen, c.tag);
      shown++;
    end
    for (int q = 0; q < NUM_Q; q++)
      if (cq_live[q]) $display("  CQ%0d size %0d written %0d consumed %0d released %0d", q, cq_size[q], cq_wr[q], cq_head[q], cq_rel[q]);
    for (int q = 0; q < NUM_Q; q++)
      if (sq_live[q]) $display("  SQ%0d size %0d tail %0d doorbell %0d head %0d", q, sq_size[q], sq_tail[q], sq_db[q], sq_head[q]);
  endfunction

  // Wait for one command, serving every queue meanwhile
  task automatic host_wait_cmd(tb_cmd c, input int limit = 60000);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    ring_all_sq();
    while (c.state < 3 && cycle < t0 + limit && !rst) begin
      host_service();
      ring_all_sq();
      wait_cycles($urandom_range(8, 1));
    end
    check(c.state >= 3, $sformatf("SQ%0d CID %0d opcode 0x%0h not completed within %0d cycles", c.sqid, c.cid, c.opcode, limit));
    if (c.state < 3) dump_outstanding();
  endtask

  task automatic host_wait_idle(input int limit = 200000);
    /*verilator no_inline_task*/
    longint unsigned t0;
    t0 = cycle;
    ring_all_sq();
    last_progress = cycle;
    while ((n_outstanding - aer_serials.size()) > 0 && cycle < t0 + limit && !stalled) begin
      host_service();
      ring_all_sq();
      wait_cycles($urandom_range(8, 1));
    end
    check((n_outstanding - aer_serials.size()) == 0,
          $sformatf("%0d commands still outstanding after %0d cycles", n_outstanding - aer_serials.size(), cycle - t0));
    if ((n_outstanding - aer_serials.size()) > 0 && !stalled) dump_outstanding();
    // release everything consumed so later tests start clean
    for (int q = 0; q < NUM_Q; q++) if (cq_live[q] && cq_head[q] != cq_rel[q] && cq_rel_mode[q] == 0) ring_cq(q);
  endtask

  // Admin command on SQ 0, waits for its completion
  task automatic host_admin(input int opcode, input bit [31:0] nsid, input bit [31:0] cdw10, input bit [31:0] cdw11,
                            input longint unsigned prp1, output tb_cmd c, input bit wait_done = 1);
    /*verilator no_inline_task*/
    c = new_cmd(0, opcode);
    c.dw[1] = nsid;
    c.dw[6] = prp1[31:0];
    c.dw[7] = prp1[63:32];
    c.dw[10] = cdw10;
    c.dw[11] = cdw11;
    c.fw_status = ref_admin_predict(c);
    while (!sq_has_room(0)) begin
      host_service();
      wait_cycles(4);
    end
    host_submit(c);
    if (opcode == OPC_AER) aer_serials.push_back(c.serial);
    if (wait_done) host_wait_cmd(c);
  endtask

  task automatic host_create_cq(input int qid, input int size, input int vec, input bit ien, output bit [14:0] st);
    /*verilator no_inline_task*/
    tb_cmd c;
    longint unsigned base;
    bit will;
    base = cq_ring_addr(qid);
    // register before the command so the write monitor knows the ring
    will = qid >= 1 && qid <= 32 && !ref_cq[qid] && size >= 2 && size <= 1024 && vec <= 32;
    if (will) cq_register(qid, base, size, vec, ien);
    host_admin(OPC_CRT_CQ, 0, {16'(size - 1), 16'(qid)}, {16'(vec), 14'd0, ien, 1'b1}, base, c);
    st = c.seen_dw3[31:17];
    if (st != ST_OK && will) cq_unregister(qid);
    $display("[%0d] host: create CQ%0d of %0d entries on vector %0d, status 0x%0h", cycle, qid, size, vec, st);
  endtask

  task automatic host_create_sq(input int qid, input int size, input int cqid, output bit [14:0] st);
    /*verilator no_inline_task*/
    tb_cmd c;
    longint unsigned base;
    base = sq_ring_addr(qid);
    host_admin(OPC_CRT_SQ, 0, {16'(size - 1), 16'(qid)}, {16'(cqid), 15'd0, 1'b1}, base, c);
    st = c.seen_dw3[31:17];
    if (st == ST_OK) sq_register(qid, base, size, cqid);
    $display("[%0d] host: create SQ%0d of %0d entries on CQ%0d, status 0x%0h", cycle, qid, size, cqid, st);
  endtask

  task automatic host_delete_sq(input int qid, output bit [14:0] st);
    /*verilator no_inline_task*/
    tb_cmd c;
    if (qid >= 1 && qid <= 32) sq_live[qid] = 0;
    host_admin(OPC_DEL_SQ, 0, qid, 0, 0, c);
    st = c.seen_dw3[31:17];
  endtask

  task automatic host_delete_cq(input int qid, output bit [14:0] st);
    /*verilator no_inline_task*/
    tb_cmd c;
    host_admin(OPC_DEL_CQ, 0, qid, 0, 0, c);
    st = c.seen_dw3[31:17];
    if (st == ST_OK) cq_unregister(qid);
  endtask

  // Controller enable with the admin queue pair
  task automatic host_enable(input int asq_size, input int acq_size, output bit ok);
    /*verilator no_inline_task*/
    bit [31:0] r;
    longint unsigned t0;
    $display("[%0d] host: enabling with a %0d-entry admin SQ and a %0d-entry admin CQ", cycle, asq_size, acq_size);
    host_clear();
    sq_register(0, sq_ring_addr(0), asq_size, 0);
    cq_register(0, cq_ring_addr(0), acq_size, 0, 1);
    ref_sq[0] = 1;
    ref_cq[0] = 1;
    ref_sq_cq[0] = 0;
    bar0_write(REG_AQA, {4'd0, 12'(acq_size - 1), 4'd0, 12'(asq_size - 1)});
    bar0_write(REG_ASQ, sq_base[0][31:0]);
    bar0_write(REG_ASQ + 4, sq_base[0][63:32]);
    bar0_write(REG_ACQ, cq_base[0][31:0]);
    bar0_write(REG_ACQ + 4, cq_base[0][63:32]);
    host_wr_forbidden = 0;
    bar0_write(REG_CC, 32'h0046_0001);
    t0 = cycle;
    do begin
      wait_cycles(20);
      bar0_read(REG_CSTS, r);
    end while (!r[0] && !r[1] && cycle < t0 + 20000);
    ok = r[0] && !r[1];
    check(ok, $sformatf("CSTS 0x%0h after enable, RDY expected", r));
    if (ok) $display("[%0d] host: controller ready", cycle);
  endtask

  // Controller reset through CC.EN, waits for RDY to fall
  task automatic host_disable(output bit ok);
    /*verilator no_inline_task*/
    bit [31:0] r;
    longint unsigned t0;
    $display("[%0d] host: clearing CC.EN", cycle);
    bar0_write(REG_CC, 32'h0046_0000);
    t0 = cycle;
    do begin
      wait_cycles(10);
      bar0_read(REG_CSTS, r);
    end while (r[0] && cycle < t0 + 50000);
    ok = !r[0];
    check(ok, "CSTS.RDY did not fall after CC.EN was cleared");
    host_wr_forbidden = 1;
    check(r[3:1] == 0, $sformatf("CSTS 0x%0h after the controller reset, CFS and SHST expected 0", r));
  endtask

  task automatic host_msix_setup();
    /*verilator no_inline_task*/
    for (int v = 0; v < 33; v++) begin
      msix_addr[v] = MSIX_BASE + v * 32 + (v % 8) * 4;
      msix_data[v] = 32'hC0DE_0000 | v;
      bar0_write(REG_MSIX + 16 * v, msix_addr[v][31:0]);
      bar0_write(REG_MSIX + 16 * v + 4, msix_addr[v][63:32]);
      bar0_write(REG_MSIX + 16 * v + 8, msix_data[v]);
      msix_masked[v] = 0;
      msix_entries_since[v] = 0;
      msix_may_repeat[v] = 0;
      bar0_write(REG_MSIX + 16 * v + 12, 32'h0);
    end
  endtask

  // Build an I/O command with its buffers, PRPs and LBA range
  function automatic tb_cmd host_gen_io(int sqid, int opcode, int max_len, bit allow_offset = 1);
    tb_cmd c;
    int nblk;
    int maxblk;
    int npages;
    int region;
    int tries;
    longint unsigned prp1;
    longint unsigned prp2;
    c = new_cmd(sqid, opcode);
    c.nsid = $urandom_range(cfg_nn, 1);
    if (opcode == 0) begin
      c.dw[1] = ($urandom_range(3) == 0) ? 32'hFFFF_FFFF : c.nsid;
      c.dw[6] = $urandom();
      c.dw[8] = $urandom();
      c.dw[14] = c.serial;
      ref_media_predict(c);
      return c;
    end
    maxblk = max_len >> cfg_lbads;
    if (maxblk < 1) maxblk = 1;
    nblk = ($urandom_range(3) == 0) ? 1 : $urandom_range(maxblk, 1);
    c.len = nblk << cfg_lbads;
    // lock an LBA region so no two commands in flight overlap
    tries = 0;
    do begin
      region = $urandom_range(255);
      tries++;
    end while (region_busy.exists(c.nsid * 4096 + region) && tries < 1000);
    region_busy[c.nsid * 4096 + region] = 1;
    c.region = c.nsid * 4096 + region;
    c.slba = region * 256 + $urandom_range(256 - nblk);
    c.off = (allow_offset && $urandom_range(1)) ? 4 * $urandom_range(1023) : 0;
    npages = (c.off + c.len + 4095) >> 12;
    for (int i = 0; i < npages; i++) begin
      longint unsigned pg;
      pg = DATA_BASE + longint'(data_free.pop_front()) * 4096;
      c.pages.push_back(pg);
      mem_fill_random(pg, 4096);
    end
    prp1 = c.pages[0] + c.off;
    if (npages == 1) prp2 = ($urandom_range(1)) ? 64'h0 : {$urandom(), $urandom()};
    else if (npages == 2) prp2 = c.pages[1];
    else begin
      longint unsigned lp;
      longint unsigned ptr;
      int remaining;
      int idx;
      int loff;
      loff = ($urandom_range(3) == 0) ? 8 * $urandom_range(511, 480) : 8 * $urandom_range(511);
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
    c.dw[1] = c.nsid;
    c.dw[6] = prp1[31:0];
    c.dw[7] = prp1[63:32];
    c.dw[8] = prp2[31:0];
    c.dw[9] = prp2[63:32];
    c.dw[10] = c.slba[31:0];
    c.dw[11] = c.slba[63:32];
    c.dw[12] = {1'b0, $urandom_range(1) == 1, 14'd0, 16'(nblk - 1)};
    c.dw[13] = $urandom_range(255);
    c.dw[14] = c.serial;
    c.dw[15] = $urandom();
    ref_media_predict(c);
    return c;
  endfunction

  // Pick an I/O SQ with room
  function automatic int host_pick_sq();
    int cand[$];
    for (int q = 1; q < NUM_Q; q++) if (sq_has_room(q)) cand.push_back(q);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size() - 1)];
  endfunction
