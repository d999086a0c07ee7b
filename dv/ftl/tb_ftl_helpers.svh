// Command helpers, included in the testbench top

  int done_seen;
  // set once the firmware model has enabled the FTL
  bit brought_up;
  // map units counted valid per superblock by the last directory audit
  int audit_map_units[int];

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic ftl_cmd make_cmd(int opcode, longint unsigned slba, int nlb, bit fua = 0);
    ftl_cmd c;
    c = new();
    c.opcode = opcode;
    c.nsid = 1;
    c.slba = slba;
    c.nlb = (opcode == OPC_FLUSH) ? 0 : nlb;
    c.fua = fua;
    c.len = (opcode == OPC_FLUSH) ? 0 : (nlb + 1) << cfg_lbads;
    c.exp_status = ST_OK;
    if (opcode != OPC_FLUSH && slba + nlb >= capacity_lbas()) c.exp_status = ST_LBA_RANGE;
    return c;
  endfunction

  function automatic ftl_cmd submit_cmd(ftl_cmd c);
    u_media.submit(c);
    return c;
  endfunction

  function automatic ftl_cmd write_lba(longint unsigned slba, int nlb, bit fua = 0);
    return submit_cmd(make_cmd(OPC_WRITE, slba, nlb, fua));
  endfunction

  function automatic ftl_cmd read_lba(longint unsigned slba, int nlb);
    return submit_cmd(make_cmd(OPC_READ, slba, nlb));
  endfunction

  function automatic ftl_cmd flush_cmd();
    return submit_cmd(make_cmd(OPC_FLUSH, 0, 0));
  endfunction

  // Wait for one command's done
  task automatic wait_cmd(input ftl_cmd c, input int limit = 200000);
    longint unsigned t0;
    t0 = cycle;
    while (c.state != 3 && cycle < t0 + limit) @(posedge clk);
    check(c.state == 3, $sformatf("command %0d (opcode %0d LBA %0d) has no done after %0d cycles", c.serial, c.opcode,
                                  c.slba, limit));
  endtask

  // Wait until every submitted command is done or dropped by an abort
  task automatic wait_idle(input int limit = 1000000);
    longint unsigned t0;
    t0 = cycle;
    while (n_done + u_media.n_dropped < n_submitted && cycle < t0 + limit) @(posedge clk);
    check(n_done + u_media.n_dropped == n_submitted,
          $sformatf("%0d of %0d commands have no done after %0d cycles", n_submitted - n_done - u_media.n_dropped,
                    n_submitted, limit));
    if (n_done + u_media.n_dropped < n_submitted) begin
      longint unsigned t1;
      dump_state();
      // Tell a hang from a stall: wait as long again and say when the rest came
      t1 = cycle;
      while (n_done + u_media.n_dropped < n_submitted && cycle < t1 + limit) @(posedge clk);
      if (n_done + u_media.n_dropped == n_submitted)
        $display("[%0d] the last dones came %0d cycles after the limit", cycle, cycle - t1);
      else $display("[%0d] %0d commands still have no done", cycle, n_submitted - n_done - u_media.n_dropped);
    end
    // let the done watch see the last dones
    wait_cycles(2);
  endtask

  // Check durability at the dones of FUA Writes and Flushes
  task automatic done_watch();
    forever begin
      @(posedge clk);
      while (u_media.done_log.size() > 0) begin
        ftl_cmd c;
        int bad_lpn;
        bit durable;
        c = u_media.done_log.pop_front();
        done_seen++;
        if (c.opcode == OPC_WRITE && c.fua && c.status == ST_OK) begin
          durable = write_durable(c, ev_now, bad_lpn);
          check(durable, $sformatf("FUA Write LBA %0d NLB %0d done before LPN %0d was programmed", c.slba, c.nlb, bad_lpn));
          cover_hit("fua_write_durable");
        end
        if (c.opcode == OPC_FLUSH && c.status == ST_OK) begin
          foreach (c.flush_covers[i]) begin
            ftl_cmd w;
            w = c.flush_covers[i];
            if (w.checked_durable) continue;
            durable = write_durable(w, c.start_ev, bad_lpn);
            check(durable, $sformatf("Flush done before LPN %0d of Write LBA %0d NLB %0d was programmed", bad_lpn, w.slba,
                                     w.nlb));
            w.checked_durable = 1;
          end
          cover_hit("flush_durable");
        end
        if (c.opcode == OPC_FLUSH) reads_open.delete(c.serial);
      end
    end
  endtask

  function automatic int rand_len_sectors(int max_bytes);
    int r;
    int max_sect;
    max_sect = max_bytes >> cfg_lbads;
    if (max_sect < 1) max_sect = 1;
    r = $urandom_range(99);
    if (r < 40) return (4096 >> cfg_lbads) < max_sect ? (4096 >> cfg_lbads) : max_sect;
    if (r < 55) return max_sect;
    if (r < 75) return $urandom_range(sectors_per_unit() < max_sect ? sectors_per_unit() : max_sect, 1);
    return $urandom_range(max_sect, 1);
  endfunction

  // Random Reads, Writes and Flushes over a range of LBAs
  task automatic random_traffic(input int ncmd, input int max_bytes, input int pct_read, input int pct_write,
                                input longint unsigned lba_first, input longint unsigned lba_count,
                                input int max_out = 32, input int limit = 2000000);
    int sent;
    longint unsigned t0;
    sent = 0;
    t0 = cycle;
    while (sent < ncmd && cycle < t0 + limit) begin
      while (u_media.outstanding() < max_out && sent < ncmd) begin
        int r;
        int nsect;
        longint unsigned slba;
        r = $urandom_range(99);
        nsect = rand_len_sectors(max_bytes);
        if (nsect > lba_count) nsect = int'(lba_count);
        slba = lba_first + $urandom_range(int'(lba_count - nsect));
        if ($urandom_range(3) == 0) slba = slba - (slba % sectors_per_unit());
        if (slba + nsect > lba_first + lba_count) slba = lba_first + lba_count - nsect;
        if (r < pct_read) void'(read_lba(slba, nsect - 1));
        else if (r < pct_read + pct_write) void'(write_lba(slba, nsect - 1, $urandom_range(19) == 0));
        else begin
          ftl_cmd f;
          f = make_cmd(OPC_FLUSH, 0, 0);
          if ($urandom_range(1)) f.nsid = 32'hFFFF_FFFF;
          void'(submit_cmd(f));
        end
        sent++;
      end
      wait_cycles($urandom_range(8, 1));
      if (sent % 200 == 0 && verbose)
        $display("[%0d] traffic: %0d submitted, %0d done", cycle, sent, n_done);
    end
    $display("[%0d] traffic: %0d commands submitted, waiting for their dones", cycle, sent);
    wait_idle();
    $display("[%0d] traffic: %0d done", cycle, n_done);
  endtask

  task automatic dump_state();
    $display("[%0d] state: %0d submitted, %0d done, %0d queued, %0d tags in use, credits %0d, chunks started %0d",
             cycle, n_submitted, n_done, u_media.cmd_q.size(), u_media.tags_used, u_media.credits,
             u_media.start_q.size());
    for (int t = 0; t < 128; t++) begin
      if (u_media.tag_cmd[t] != null) begin
        ftl_cmd c;
        c = u_media.tag_cmd[t];
        $display("  tag %0d: opcode %0d LBA %0d NLB %0d state %0d chunks sent %0d seen %0d of %0d, accepted at %0d",
                 t, c.opcode, c.slba, c.nlb, c.state, c.next_chunk, c.chunks_seen, c.nchunks, c.accept_cycle);
      end
    end
    $display("  flash: %0d programs waiting for data, map reads outstanding %0d, writes %0d", u_nand.prog_q.size(),
             u_map.rd_outstanding, u_map.wr_outstanding);
    u_map.dump();
    u_nand.dump();
    if (brought_up && !u_fw.broken && !u_fw.bus_busy) begin
      bit [31:0] status;
      bit [31:0] free;
      bit [31:0] head;
      u_fw.reg_read(REG_STATUS, status);
      u_fw.reg_read(REG_FREE_COUNT, free);
      u_fw.reg_read(REG_EVT_HEAD, head);
      $display("  FTL_STATUS 0x%0h, FREE_COUNT %0d, EVT_HEAD 0x%0h", status, free, head);
    end
  endtask
