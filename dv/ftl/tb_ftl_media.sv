// Media interface driver, the host block's side
module tb_ftl_media (
    input  logic         clk,
    input  logic         rst,
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output logic [6:0]   cmd_tag,
    output logic [7:0]   cmd_opcode,
    output logic [31:0]  cmd_nsid,
    output logic [63:0]  cmd_slba,
    output logic [31:0]  cmd_cdw12,
    output logic [31:0]  cmd_cdw13,
    output logic [31:0]  cmd_cdw14,
    output logic [31:0]  cmd_cdw15,
    output logic [17:0]  cmd_len,
    output logic         h2m_tvalid,
    input  logic         h2m_tready,
    output logic [255:0] h2m_tdata,
    output logic [6:0]   h2m_tid,
    output logic [6:0]   h2m_tuser,
    output logic         h2m_tlast,
    input  logic         h2m_credit,
    input  logic         m2h_tvalid,
    output logic         m2h_tready,
    input  logic [255:0] m2h_tdata,
    input  logic [6:0]   m2h_tid,
    input  logic [5:0]   m2h_tuser,
    input  logic         m2h_tlast,
    input  logic         done_valid,
    output logic         done_ready,
    input  logic [6:0]   done_tag,
    input  logic [14:0]  done_status,
    output logic         abort_req,
    input  logic         abort_ack
);
  import tb_ftl_pkg::*;

  typedef struct {
    ftl_cmd c;
    int chunk;
    longint unsigned due;
    bit filler;
  } chunk_start_t;

  ftl_cmd cmd_q[$];
  ftl_cmd tag_cmd[128];
  bit tag_live[128];
  int tags_used;
  ftl_cmd wr_active[$];

  // Credits held by the block, and chunks started on them whose first beat is not yet taken
  int credits;
  int credits_max_seen;
  chunk_start_t start_q[$];
  // chunks the block starts ahead of their packets
  int h2m_prefetch = 4;
  int h2m_read_lat_max = 24;

  bit h2m_active;
  chunk_start_t h2m_cur;
  int h2m_beat;
  int h2m_beats;
  int h2m_low_run;
  bit h2m_low_failed;
  int h2m_hold_tag;

  bit m2h_active;
  int m2h_tag;
  int m2h_chunk;
  int m2h_beat;
  int m2h_gap_run;
  bit m2h_gap_failed;
  bit [255:0] m2h_buf[128];
  bit m2h_offered;
  bit [255:0] m2h_last_data;
  bit [6:0] m2h_last_tid;
  bit [5:0] m2h_last_tuser;
  bit m2h_last_tlast;

  bit done_offered;
  bit [6:0] done_last_tag;
  bit [14:0] done_last_status;
  bit done_rand;
  bit [127:0] tag_m2h_busy;
  int max_outstanding = 128;
  // commands take tags 0 to tag_pool - 1
  int tag_pool = 128;

  // Test hooks on chunk order and the done port
  bit h2m_hold;
  int h2m_allow_tag = -1;
  // 0 one of the four oldest Writes, 1 the newest Write, 2 any Write at the FTL
  int h2m_order;
  bit done_block;
  // Slow host reads on h2m_slow_tag: each packet's first beat waits h2m_slow_first cycles and its last beat
  // h2m_slow_last cycles with tvalid low. The block has no gap limit on its own H2M packets.
  int h2m_slow_tag = -1;
  int h2m_slow_first;
  int h2m_slow_last;
  int h2m_slow_left;

  // Media abort: the request rises at abort_cycle and falls abort_fall_wait cycles after the acknowledge
  longint unsigned abort_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
  int abort_fall_wait = 4;
  // cycles from the request's rise in which no done is taken, at least the first
  int abort_done_wait = 1;
  int abort_done_hold;
  int abort_ack_limit = 20000;
  // Alternatively the request rises abort_offset cycles after the transfer of the next command on
  // abort_tag, as the FTL sees both. At offset 0 it rises with the command's offer.
  int abort_tag = -1;
  int abort_offset;
  // tag for the next command, or -1 for a random free one
  int force_tag = -1;
  bit abort_on;
  bit abort_first;
  bit abort_acked;
  longint unsigned abort_rise_cycle;
  longint unsigned abort_ack_cycle;
  longint unsigned abort_fall_cycle;
  bit [127:0] abort_tags;
  bit [127:0] abort_taken;
  bit done_valid_last;
  bit done_taken_last;
  bit abort_ack_last;
  int stat_aborts;
  int stat_abort_with_done;
  int stat_abort_done_early;
  int stat_abort_done_after;
  int stat_abort_dones;
  int stat_abort_taken;
  int n_dropped;

  // Abort trigger: after abort_trigger_skip events of the armed kind, the request rises abort_delay cycles
  // after the next one. After a command offer, a delay of 0 raises the request in the offer's first cycle.
  localparam int TRIG_NONE = 0;
  localparam int TRIG_CMD_TRANSFER = 1;
  localparam int TRIG_H2M_BEAT = 2;
  localparam int TRIG_H2M_FIRST = 3;
  localparam int TRIG_M2H_LAST = 4;
  localparam int TRIG_DONE_OFFER = 5;
  localparam int TRIG_CMD_OFFER = 6;
  int abort_trigger = TRIG_NONE;
  int abort_trigger_skip;
  int abort_delay;
  longint unsigned abort_trigger_cycle;
  int abort_trigger_tag;

  // An OK Write done offered outside an abort must follow the last beat of every chunk
  bit check_write_done_data;
  // cycle of each command's first H2M beat, by serial
  longint unsigned h2m_first_beat_at[int];

  // Flush and FUA commands accepted and not yet done
  int fua_flush_open;
  int fua_flush_open_max;
  // cycle each command's done was first offered, by serial
  longint unsigned done_offered_at[int];

  // Statistics
  longint unsigned stat_h2m_beats;
  longint unsigned stat_m2h_beats;
  longint unsigned stat_credits;
  int stat_h2m_stalls;
  int stat_cmds;
  int stat_pkts_in;
  int stat_pkts_out;
  longint unsigned first_m2h_beat_cycle;
  longint unsigned last_m2h_beat_cycle;
  longint unsigned first_h2m_beat_cycle;
  longint unsigned last_h2m_beat_cycle;

  // Callback hooks set by the top
  ftl_cmd done_log[$];

  function automatic void submit(ftl_cmd c);
    c.serial = next_serial++;
    c.state = 0;
    if (c.opcode == OPC_WRITE && c.token == 0) c.token = next_token++;
    c.nchunks = chunk_count(c);
    c.next_chunk = 0;
    c.chunks_seen = 0;
    for (int k = 0; k < 64; k++) c.chunk_seen[k] = 0;
    cmd_log[c.serial] = c;
    cmd_q.push_back(c);
    n_submitted++;
  endfunction

  function automatic int outstanding();
    return tags_used + cmd_q.size();
  endfunction

  function automatic int pick_tag();
    int free[$];
    if (force_tag >= 0) return (tag_cmd[force_tag] == null) ? force_tag : -1;
    for (int t = 0; t < tag_pool && t < 128; t++) if (tag_cmd[t] == null) free.push_back(t);
    if (free.size() == 0) return -1;
    return free[$urandom_range(free.size() - 1)];
  endfunction

  // Tags whose done the block holds, updated every cycle from the state above
  logic [127:0] done_hold;

  // Dones are taken whatever the hold during an abort, but never in the request's first cycle
  assign done_ready = done_rand && !done_block && !abort_first && abort_done_hold == 0 &&
                      (abort_req || !done_hold[done_tag]);

  function automatic logic [127:0] hold_mask();
    logic [127:0] m;
    m = tag_m2h_busy;
    foreach (wr_active[i]) if (wr_active[i].next_chunk < wr_active[i].nchunks) m[wr_active[i].tag] = 1'b1;
    foreach (start_q[i]) m[start_q[i].c.tag] = 1'b1;
    if (h2m_active) m[h2m_cur.c.tag] = 1'b1;
    return m;
  endfunction

  // Pick the Write whose chunk starts next
  function automatic ftl_cmd pick_write();
    ftl_cmd cand[$];
    foreach (wr_active[i]) begin
      if (wr_active[i].next_chunk < wr_active[i].nchunks) begin
        if (h2m_hold && wr_active[i].tag != h2m_allow_tag) continue;
        if (wr_active[i].tag == h2m_hold_tag) return wr_active[i];
        if (cand.size() < 4 || h2m_order != 0) cand.push_back(wr_active[i]);
      end
    end
    if (cand.size() == 0) return null;
    if (h2m_order == 1) return cand[$];
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  function automatic bit is_flush_or_fua(ftl_cmd c);
    return c.opcode == OPC_FLUSH || (c.opcode == OPC_WRITE && c.fua);
  endfunction

  function automatic void prune_writes();
    for (int i = wr_active.size() - 1; i >= 0; i--)
      if (wr_active[i].next_chunk >= wr_active[i].nchunks) wr_active.delete(i);
  endfunction

  function automatic bit [255:0] h2m_beat_data(ftl_cmd c, int k, int beat);
    longint unsigned sector;
    int off0;
    int sector_beat;
    off0 = (k == 0) ? int'(c.slba % sectors_per_unit()) << cfg_lbads : 0;
    sector = chunk_sector(c, k, beat);
    sector_beat = ((off0 + beat * 32) >> 5) & 15;
    return pattern_beat(c.token, sector, sector_beat);
  endfunction

  // Check a finished Read packet against the logical disk. A unit is read whole, so
  // two sectors may not show two Writes that each covered both sectors.
  function automatic void check_read_packet(ftl_cmd c, int k, int beats);
    int bad;
    int nsect;
    int unsigned found[8];
    longint unsigned sectors[8];
    bad = 0;
    nsect = beats / 16;
    for (int s = 0; s < nsect; s++) begin
      bit [255:0] sec[16];
      int unsigned tokens[$];
      for (int b = 0; b < 16; b++) sec[b] = m2h_buf[s * 16 + b];
      sectors[s] = chunk_sector(c, k, s * 16);
      disk_allowed(sectors[s], c.start_ev, tokens);
      if (!sector_matches(sec, sectors[s], tokens, found[s])) begin
        if (bad < 2)
          fail($sformatf("Read tag %0d chunk %0d sector %0d (LBA byte 0x%0h): data is %s, allowed tokens %p",
                         c.tag, k, sectors[s], sectors[s] << 9, token_guess(sec[0], sectors[s], 0), tokens));
        bad++;
      end else begin
        if (tokens.size() > 1) cover_hit("read_sees_one_of_two");
        if (found[s] == 0) cover_hit("read_unmapped_zeros");
      end
    end
    check(bad == 0, $sformatf("Read tag %0d chunk %0d: %0d of %0d sectors match the logical disk", c.tag, k,
                              nsect - bad, nsect));
    if (bad != 0) return;
    for (int i = 0; i < nsect; i++) begin
      for (int j = i + 1; j < nsect; j++) begin
        if (found[i] != found[j] && disk_has(sectors[j], found[i]) && disk_has(sectors[i], found[j])) begin
          fail($sformatf("Read tag %0d chunk %0d mixes tokens %0d and %0d inside one unit (sectors %0d and %0d)",
                         c.tag, k, found[i], found[j], sectors[i], sectors[j]));
          return;
        end
      end
    end
  endfunction

  // A failed Read sends zeros
  function automatic void check_zero_packet(ftl_cmd c, int k, int beats);
    int bad;
    bad = 0;
    for (int b = 0; b < beats; b++) if (m2h_buf[b] != '0) bad++;
    check(bad == 0, $sformatf("Read tag %0d chunk %0d, failed with 0x%0h, has %0d beats that are not zero", c.tag, k,
                              c.exp_status, bad));
  endfunction

  function automatic void on_accept(ftl_cmd c);
    c.state = 2;
    c.accept_cycle = cycle;
    c.start_ev = next_event();
    tag_live[c.tag] = 1;
    stat_cmds++;
    if (is_flush_or_fua(c)) begin
      fua_flush_open++;
      if (fua_flush_open > fua_flush_open_max) fua_flush_open_max = fua_flush_open;
    end
    if (c.opcode == OPC_WRITE) begin
      if (c.exp_status == ST_OK) begin
        for (int s = 0; s < cmd_sectors(c); s++) disk_write_start(cmd_first_sector(c) + s, c.token, c.start_ev);
      end
      wr_active.push_back(c);
    end else if (c.opcode == OPC_READ) begin
      reads_open[c.serial] = c.start_ev;
    end else begin
      // a Flush holds back pruning like a Read, so the durability check still knows what it may find
      reads_open[c.serial] = c.start_ev;
      foreach (cmd_log[i]) if (cmd_log[i].opcode == OPC_WRITE && cmd_log[i].state == 3 && !cmd_log[i].checked_durable
                               && cmd_log[i].status == ST_OK) c.flush_covers.push_back(cmd_log[i]);
    end
  endfunction

  function automatic void on_done(ftl_cmd c, bit [14:0] status);
    longint unsigned ev;
    c.state = 3;
    c.status = status;
    c.done_cycle = cycle;
    ev = next_event();
    check(status == c.exp_status, $sformatf("%s tag %0d LBA %0d NLB %0d: done status 0x%0h, expected 0x%0h",
                                              c.opcode == OPC_READ ? "Read" : c.opcode == OPC_WRITE ? "Write" : "Flush",
                                              c.tag, c.slba, c.nlb, status, c.exp_status));
    if (c.opcode == OPC_READ) begin
      check(c.chunks_seen == c.nchunks, $sformatf("Read tag %0d done after %0d of %0d chunks", c.tag, c.chunks_seen, c.nchunks));
      reads_open.delete(c.serial);
    end else if (c.opcode == OPC_WRITE && c.exp_status == ST_OK) begin
      longint unsigned horizon;
      if (status == ST_OK) stat_host_units_written += c.nchunks;
      horizon = oldest_read_start();
      for (int s = 0; s < cmd_sectors(c); s++)
        disk_write_end(cmd_first_sector(c) + s, c.token, ev, status == ST_OK, horizon);
    end
    tag_live[c.tag] = 0;
    tag_cmd[c.tag] = null;
    tags_used--;
    if (is_flush_or_fua(c)) fua_flush_open--;
    n_done++;
    if (status != ST_OK) n_bad_done++;
    done_log.push_back(c);
  endfunction

  // A command dropped by an abort gets no done. A dropped Write may have left any of its units written.
  function automatic void drop_cmd(ftl_cmd c);
    longint unsigned ev;
    c.state = 4;
    c.done_cycle = cycle;
    ev = next_event();
    if (c.opcode == OPC_WRITE && c.exp_status == ST_OK) begin
      longint unsigned horizon;
      horizon = oldest_read_start();
      for (int s = 0; s < cmd_sectors(c); s++) disk_write_end(cmd_first_sector(c) + s, c.token, ev, 0, horizon);
    end
    reads_open.delete(c.serial);
    for (int i = wr_active.size() - 1; i >= 0; i--) if (wr_active[i] == c) wr_active.delete(i);
    if (is_flush_or_fua(c)) fua_flush_open--;
    tag_live[c.tag] = 0;
    tag_cmd[c.tag] = null;
    tags_used--;
    n_dropped++;
  endfunction

  // Raise the abort request in this cycle
  function automatic void raise_abort();
    abort_on = 1;
    abort_acked = 0;
    abort_first <= 1'b1;
    abort_done_hold <= abort_done_wait - 1;
    abort_req <= 1'b1;
    abort_rise_cycle = cycle;
    abort_fall_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    abort_taken = '0;
    stat_aborts++;
  endfunction

  // Count an event of the armed kind, and time the request from the one after the skipped ones
  function automatic void trigger_event(int kind, int tag);
    if (abort_trigger != kind || abort_on) return;
    if (abort_trigger_skip > 0) begin
      abort_trigger_skip--;
      return;
    end
    abort_trigger = TRIG_NONE;
    abort_trigger_cycle = cycle;
    abort_trigger_tag = tag;
    abort_cycle = cycle + abort_delay;
  endfunction

  // Whether a started chunk of a dropped Write has yet to leave
  function automatic bit filler_pending();
    foreach (start_q[i]) if (start_q[i].filler) return 1;
    return h2m_active && h2m_cur.filler;
  endfunction

  // Stop starting chunks of the tags an abort drops, and finish the started ones as filler
  function automatic void abort_chunks();
    for (int i = wr_active.size() - 1; i >= 0; i--) if (abort_tags[wr_active[i].tag]) wr_active.delete(i);
    foreach (start_q[i]) if (abort_tags[start_q[i].c.tag]) start_q[i].filler = 1;
    if (h2m_active && abort_tags[h2m_cur.c.tag]) h2m_cur.filler = 1;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int t = 0; t < 128; t++) begin
        tag_cmd[t] = null;
        tag_live[t] = 0;
      end
      tags_used = 0;
      credits = 0;
      start_q.delete();
      wr_active.delete();
      h2m_active = 0;
      h2m_low_run = 0;
      h2m_low_failed = 0;
      h2m_hold_tag = -1;
      m2h_active = 0;
      m2h_gap_run = 0;
      m2h_offered = 0;
      done_offered = 0;
      tag_m2h_busy = '0;
      done_hold <= '0;
      abort_on = 0;
      abort_first <= 1'b0;
      abort_done_hold <= 0;
      abort_acked = 0;
      abort_tags = '0;
      abort_taken = '0;
      abort_trigger = TRIG_NONE;
      done_valid_last = 0;
      done_taken_last = 0;
      abort_ack_last = 0;
      cmd_valid <= 1'b0;
      cmd_tag <= '0;
      cmd_opcode <= '0;
      cmd_nsid <= '0;
      cmd_slba <= '0;
      cmd_cdw12 <= '0;
      cmd_cdw13 <= '0;
      cmd_cdw14 <= '0;
      cmd_cdw15 <= '0;
      cmd_len <= '0;
      h2m_tvalid <= 1'b0;
      h2m_tdata <= '0;
      h2m_tid <= '0;
      h2m_tuser <= '0;
      h2m_tlast <= 1'b0;
      m2h_tready <= 1'b0;
      done_rand <= 1'b0;
      abort_req <= 1'b0;
    end else begin
      // Time the abort from port events seen in this cycle
      if (cmd_valid && cmd_ready) trigger_event(TRIG_CMD_TRANSFER, cmd_tag);
      if (h2m_tvalid && h2m_tready) begin
        trigger_event(TRIG_H2M_BEAT, h2m_tid);
        if (h2m_beat == 0) trigger_event(TRIG_H2M_FIRST, h2m_tid);
      end
      if (m2h_tvalid && m2h_tready && m2h_tlast) trigger_event(TRIG_M2H_LAST, m2h_tid);
      if (done_valid && (!done_valid_last || done_taken_last)) trigger_event(TRIG_DONE_OFFER, done_tag);

      // Take a media command; one taken during an abort is dropped with the rest
      if (cmd_valid && cmd_ready) begin
        on_accept(tag_cmd[cmd_tag]);
        cmd_valid <= 1'b0;
        if (cmd_tag == abort_tag && abort_offset > 0) begin
          abort_cycle = cycle + abort_offset - 1;
          abort_tag = -1;
        end
        if (abort_req) begin
          abort_tags[cmd_tag] = 1'b1;
          abort_taken[cmd_tag] = 1'b1;
          stat_abort_taken++;
          abort_chunks();
        end
      end

      // Raise the abort request at the chosen cycle
      abort_first <= 1'b0;
      if (abort_done_hold > 0 && !abort_first) abort_done_hold <= abort_done_hold - 1;
      if (!abort_on && abort_cycle == cycle) raise_abort();

      // First cycle of the request: every tag at the FTL is dropped
      if (abort_first) begin
        abort_tags = '0;
        for (int t = 0; t < 128; t++) if (tag_live[t]) abort_tags[t] = 1'b1;
        abort_chunks();
        if (done_valid && !done_valid_last) begin
          stat_abort_with_done++;
          $display("[%0d] abort %0d: the request and a done of tag %0d rose together", cycle, stat_aborts, done_tag);
        end else if (done_valid) begin
          stat_abort_done_early++;
        end
      end

      // Acknowledge: only on a request, raised with no command offered and no packet in progress
      if (abort_ack && !abort_ack_last) begin
        check(abort_req, "media_abort_ack rose with no request");
        check(!cmd_valid, "media_abort_ack rose while a media command was offered");
        check(!done_valid || done_ready, $sformatf("media_abort_ack rose while a done of tag %0d was offered", done_tag));
        check((!m2h_active && !m2h_tvalid) || (m2h_active && m2h_tvalid && m2h_tready && m2h_tlast),
              $sformatf("media_abort_ack rose inside an M2H packet of tag %0d", m2h_active ? m2h_tag : m2h_tid));
        if (abort_req && !abort_acked) begin
          abort_acked = 1;
          abort_ack_cycle = cycle;
          abort_fall_cycle = cycle + abort_fall_wait;
          for (int t = 0; t < 128; t++) if (abort_tags[t] && tag_cmd[t] != null) drop_cmd(tag_cmd[t]);
          $display("[%0d] abort %0d: acknowledged %0d cycles after the request", cycle, stat_aborts,
                   cycle - abort_rise_cycle);
        end
      end
      if (abort_req) begin
        if (!abort_first) check(cmd_ready, "s_media_cmd_ready low after the first cycle of media_abort_req");
        if (!abort_acked && cycle > abort_rise_cycle + abort_ack_limit) begin
          fail($sformatf("no media_abort_ack %0d cycles after the request", abort_ack_limit));
          abort_acked = 1;
          abort_fall_cycle = cycle;
        end
        if (abort_acked && !abort_ack && abort_ack_last) fail("media_abort_ack fell while the request was high");
      end
      if (abort_req && !abort_first && !abort_acked && done_valid && (!done_valid_last || done_taken_last))
        stat_abort_done_after++;
      if (abort_ack && abort_acked) begin
        if (done_valid && (!done_valid_last || done_taken_last))
          fail($sformatf("done of tag %0d raised after the abort acknowledge", done_tag));
        if (m2h_tvalid && !m2h_active) fail($sformatf("M2H packet of tag %0d begun after the abort acknowledge", m2h_tid));
      end
      if (abort_req && abort_acked && cycle >= abort_fall_cycle) abort_req <= 1'b0;
      if (abort_on && !abort_req && abort_acked && !abort_ack) abort_on = 0;
      if (abort_on && !abort_req && abort_acked && abort_ack && cycle > abort_fall_cycle + 2000) begin
        fail("media_abort_ack still high 2000 cycles after the request fell");
        abort_on = 0;
      end

      // Offer the next command on a free tag, except during an abort. The block's controller reset ends only
      // after every started chunk has left, so a packet of a dropped tag never follows a new command on it.
      if ((!cmd_valid || cmd_ready) && cmd_q.size() > 0 && tags_used < max_outstanding && !abort_on &&
          !filler_pending() && $urandom_range(99) < bp_cmd_valid) begin
        automatic int t;
        t = pick_tag();
        if (t >= 0) begin
          automatic ftl_cmd c;
          c = cmd_q.pop_front();
          c.tag = t;
          c.state = 1;
          tag_cmd[t] = c;
          tags_used++;
          cmd_valid <= 1'b1;
          cmd_tag <= t[6:0];
          cmd_opcode <= c.opcode[7:0];
          cmd_nsid <= c.nsid;
          cmd_slba <= c.slba;
          cmd_cdw12 <= {1'b0, c.fua, 14'd0, c.nlb[15:0]};
          cmd_cdw13 <= '0;
          cmd_cdw14 <= '0;
          cmd_cdw15 <= '0;
          cmd_len <= c.len[17:0];
          if (abort_trigger == TRIG_CMD_OFFER) begin
            trigger_event(TRIG_CMD_OFFER, t);
            if (abort_cycle == cycle) raise_abort();
          end

          // Raise the request with the offer
          if (t == abort_tag && abort_offset == 0) begin
            abort_tag = -1;
            raise_abort();
          end
        end
      end

      // Count tready low while a beat is offered
      if (h2m_tvalid && !h2m_tready) begin
        h2m_low_run++;
        if (h2m_low_run > STREAM_GAP_MAX && !h2m_low_failed) begin
          fail($sformatf("H2M tready low for %0d cycles with a beat offered (tag %0d)", h2m_low_run, h2m_tid));
          h2m_low_failed = 1;
          stat_h2m_stalls++;
        end
      end else begin
        h2m_low_run = 0;
        h2m_low_failed = 0;
      end

      // Retire an H2M beat
      if (h2m_tvalid && h2m_tready) begin
        if (h2m_active && !h2m_first_beat_at.exists(h2m_cur.c.serial)) h2m_first_beat_at[h2m_cur.c.serial] = cycle;
        if (h2m_active && h2m_tlast) h2m_cur.c.chunks_seen++;
        stat_h2m_beats++;
        if (first_h2m_beat_cycle == 0) first_h2m_beat_cycle = cycle;
        last_h2m_beat_cycle = cycle;
        h2m_beat++;
        if (h2m_active && h2m_beat == 1 && h2m_cur.c.tag == h2m_slow_tag) h2m_slow_left = h2m_slow_last;
        if (h2m_tlast) begin
          h2m_active = 0;
          stat_pkts_out++;
        end
        h2m_tvalid <= 1'b0;
      end

      // Start a chunk's host reads on a credit held before this cycle
      if (credits > 0 && start_q.size() < h2m_prefetch) begin
        automatic ftl_cmd w;
        w = pick_write();
        if (w != null && $urandom_range(99) < bp_h2m_valid) begin
          automatic chunk_start_t s;
          s.c = w;
          s.chunk = w.next_chunk;
          s.due = cycle + $urandom_range(h2m_read_lat_max, 1);
          s.filler = 0;
          w.next_chunk++;
          credits--;
          start_q.push_back(s);
          prune_writes();
        end
      end
      if (h2m_credit) begin
        credits++;
        stat_credits++;
        check(credits + start_q.size() + (h2m_active && h2m_beat == 0) <= 32,
              $sformatf("H2M credit raises the credits outstanding to %0d", credits + start_q.size() + (h2m_active && h2m_beat == 0)));
        if (credits + start_q.size() > credits_max_seen) credits_max_seen = credits + start_q.size();
      end

      // Send the next beat of the packet in progress, or begin the next packet
      if (!h2m_active && start_q.size() > 0 && start_q[0].due <= cycle) begin
        h2m_cur = start_q.pop_front();
        h2m_active = 1;
        h2m_beat = 0;
        h2m_beats = chunk_bytes(h2m_cur.c, h2m_cur.chunk) / 32;
        h2m_slow_left = (h2m_cur.c.tag == h2m_slow_tag) ? h2m_slow_first : 0;
      end
      if (h2m_active && (!h2m_tvalid || h2m_tready) && h2m_beat < h2m_beats) begin
        if (h2m_slow_left > 0 && (h2m_beat == 0 || h2m_beat == h2m_beats - 1)) begin
          h2m_slow_left--;
        end else if ($urandom_range(99) < bp_h2m_valid || h2m_beat == 0) begin
          h2m_tvalid <= 1'b1;
          h2m_tdata <= h2m_beat_data(h2m_cur.c, h2m_cur.chunk, h2m_beat);
          h2m_tid <= h2m_cur.c.tag[6:0];
          h2m_tuser <= {h2m_cur.filler && (h2m_beat == h2m_beats - 1), h2m_cur.chunk[5:0]};
          h2m_tlast <= (h2m_beat == h2m_beats - 1);
        end
      end

      // M2H: check stability of an offered beat
      if (m2h_offered) begin
        check(m2h_tvalid, "M2H tvalid withdrawn before its beat was taken");
        if (m2h_tvalid)
          check(m2h_tdata == m2h_last_data && m2h_tid == m2h_last_tid && m2h_tuser == m2h_last_tuser &&
                m2h_tlast == m2h_last_tlast, "M2H beat changed while offered");
      end
      m2h_offered = m2h_tvalid && !m2h_tready;
      m2h_last_data = m2h_tdata;
      m2h_last_tid = m2h_tid;
      m2h_last_tuser = m2h_tuser;
      m2h_last_tlast = m2h_tlast;

      // M2H: gap inside a packet
      if (m2h_active && !m2h_tvalid) begin
        m2h_gap_run++;
        if (m2h_gap_run > STREAM_GAP_MAX && !m2h_gap_failed) begin
          fail($sformatf("M2H packet of tag %0d chunk %0d idle for %0d cycles after beat %0d", m2h_tag, m2h_chunk,
                         m2h_gap_run, m2h_beat));
          m2h_gap_failed = 1;
        end
      end else begin
        m2h_gap_run = 0;
      end

      // M2H: take a beat
      if (m2h_tvalid && m2h_tready) begin
        automatic ftl_cmd c;
        stat_m2h_beats++;
        if (first_m2h_beat_cycle == 0) first_m2h_beat_cycle = cycle;
        last_m2h_beat_cycle = cycle;
        if (!m2h_active) begin
          m2h_active = 1;
          m2h_gap_failed = 0;
          m2h_tag = m2h_tid;
          m2h_chunk = m2h_tuser;
          m2h_beat = 0;
          c = tag_cmd[m2h_tag];
          tag_m2h_busy[m2h_tag] = 1;
          check(tag_live[m2h_tag] && c != null, $sformatf("M2H packet names tag %0d, which is not at the FTL", m2h_tag));
          if (c != null) begin
            check(c.opcode == OPC_READ, $sformatf("M2H packet names tag %0d, a %0s", m2h_tag, c.opcode == 1 ? "Write" : "Flush"));
            check(m2h_chunk < c.nchunks, $sformatf("M2H chunk %0d of tag %0d past its %0d chunks", m2h_chunk, m2h_tag, c.nchunks));
            check(m2h_chunk >= 64 || !c.chunk_seen[m2h_chunk], $sformatf("M2H chunk %0d of tag %0d sent twice", m2h_chunk, m2h_tag));
            if (c.first_m2h_cycle == 0) c.first_m2h_cycle = cycle;
          end
        end else begin
          check(m2h_tid == m2h_tag && m2h_tuser == m2h_chunk, "M2H tid or tuser changed inside a packet");
        end
        if (m2h_beat < 128) m2h_buf[m2h_beat] = m2h_tdata;
        m2h_beat++;
        if (m2h_tlast) begin
          c = tag_cmd[m2h_tag];
          m2h_active = 0;
          tag_m2h_busy[m2h_tag] = 0;
          stat_pkts_in++;
          if (c != null && c.opcode == OPC_READ && m2h_chunk < c.nchunks) begin
            automatic int beats;
            beats = chunk_bytes(c, m2h_chunk) / 32;
            check(m2h_beat == beats, $sformatf("M2H chunk %0d of tag %0d has %0d beats, expected %0d", m2h_chunk, m2h_tag, m2h_beat, beats));
            if (m2h_beat == beats && c.exp_status == ST_OK) check_read_packet(c, m2h_chunk, beats);
            else if (m2h_beat == beats) check_zero_packet(c, m2h_chunk, beats);
            if (!c.chunk_seen[m2h_chunk]) c.chunks_seen++;
            c.chunk_seen[m2h_chunk] = 1;
            c.last_m2h_cycle = cycle;
          end
        end
      end
      m2h_tready <= ($urandom_range(99) < bp_m2h_ready);

      // Dones: stability, then take one
      if (done_valid && tag_cmd[done_tag] != null && !done_offered_at.exists(tag_cmd[done_tag].serial)) begin
        automatic ftl_cmd c;
        c = tag_cmd[done_tag];
        done_offered_at[c.serial] = cycle;
        if (check_write_done_data && !abort_req && tag_live[done_tag] && c.opcode == OPC_WRITE && done_status == ST_OK)
          check(c.chunks_seen == c.nchunks,
                $sformatf("Write tag %0d LBA %0d taken at %0d offered a good done after %0d of its %0d chunks arrived (%0d started), last abort request at %0d",
                          done_tag, c.slba, c.accept_cycle, c.chunks_seen, c.nchunks, c.next_chunk, abort_rise_cycle + 1));
      end
      if (done_offered) begin
        check(done_valid, "done valid withdrawn before it was taken");
        if (done_valid) check(done_tag == done_last_tag && done_status == done_last_status, "done changed while offered");
      end
      h2m_hold_tag = -1;
      if (done_valid && !done_ready && tag_cmd[done_tag] != null && tag_cmd[done_tag].opcode == OPC_WRITE &&
          done_hold[done_tag])
        h2m_hold_tag = done_tag;
      done_offered = done_valid && !done_ready;
      done_last_tag = done_tag;
      done_last_status = done_status;
      if (done_valid && done_ready && abort_req) begin
        // A done taken during the abort is discarded; it must name a tag the FTL held at the request
        check(abort_tags[done_tag] && !abort_taken[done_tag],
              $sformatf("done of tag %0d during the abort names a tag %s", done_tag,
                        abort_taken[done_tag] ? "taken during the abort" : "not at the FTL"));
        if (tag_cmd[done_tag] != null && abort_tags[done_tag]) drop_cmd(tag_cmd[done_tag]);
        stat_abort_dones++;
      end else if (done_valid && done_ready) begin
        if (!tag_live[done_tag] || tag_cmd[done_tag] == null) begin
          fail($sformatf("done names tag %0d, which is not at the FTL", done_tag));
        end else begin
          on_done(tag_cmd[done_tag], done_status);
        end
      end
      done_rand <= ($urandom_range(99) < bp_done_ready);
      done_hold <= hold_mask();
      done_valid_last = done_valid;
      done_taken_last = done_valid && done_ready;
      abort_ack_last = abort_ack;
    end
  end

endmodule
