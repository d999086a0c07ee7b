// Flash translation layer model
module tb_ftl (
    input  logic         clk,
    input  logic         rst,
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  logic [6:0]   cmd_tag,
    input  logic [7:0]   cmd_opcode,
    input  logic [31:0]  cmd_nsid,
    input  logic [63:0]  cmd_slba,
    input  logic [31:0]  cmd_cdw12,
    input  logic [31:0]  cmd_cdw13,
    input  logic [31:0]  cmd_cdw14,
    input  logic [31:0]  cmd_cdw15,
    input  logic [17:0]  cmd_len,
    input  logic         h2m_tvalid,
    output logic         h2m_tready,
    input  logic [255:0] h2m_tdata,
    input  logic [6:0]   h2m_tid,
    input  logic [6:0]   h2m_tuser,
    input  logic         h2m_tlast,
    output logic         h2m_credit,
    output logic         m2h_tvalid,
    input  logic         m2h_tready,
    output logic [255:0] m2h_tdata,
    output logic [6:0]   m2h_tid,
    output logic [5:0]   m2h_tuser,
    output logic         m2h_tlast,
    output logic         done_valid,
    input  logic         done_ready,
    output logic [6:0]   done_tag,
    output logic [14:0]  done_status,
    input  logic         abort_req,
    output logic         abort_ack
);
  import tb_pkg::*;

  typedef struct {
    int tag;
    bit [14:0] status;
    longint unsigned due;
    bit fault;
  } done_t;

  int rd_chunks[128][$];
  int rd_tags[$];
  bit failed_wr[128];
  done_t done_q[$];

  bit m2h_active;
  int m2h_tag;
  int m2h_chunk;
  int m2h_beat;
  int m2h_beats;
  int m2h_send_beats;
  bit m2h_send;

  bit h2m_active;
  int h2m_tag;
  int h2m_chunk;
  int h2m_beat;
  int h2m_mismatch;
  longint unsigned h2m_start;
  byte unsigned h2m_buf[4096];

  bit aborting;
  // every tag was dropped in this abort, so a command still taken is dropped at once
  bit abort_dropped;
  bit cmd_waiting;
  longint unsigned cmd_first;
  longint unsigned abort_seen;
  done_t cur_done;

  int stat_cmds;
  int stat_m2h_pkts;
  int stat_h2m_pkts;
  int stat_dones;
  int stat_flagged;

  // Tags at the FTL, as the FTL sees them
  bit live[128];
  int at_ftl;
  int at_ftl_max;

  // Holds in progress and their counts: command, H2M, done
  int hold_left[3];
  int stat_holds[3];

  // Credits as the block counts them, granted and not yet used by a first beat
  int credit_out;
  int credit_out_max;
  int stat_credits;
  bit credit_stopped;
  bit credit_now;
  // credits a test asks for, granted one a cycle even while credits are stopped
  int credit_grant_req;
  // grant one credit and show tready when the abort ends, in the cycle the request is seen low
  bit credit_at_abort_end;
  int stat_abort_credits;
  longint unsigned abort_end_credit_cycle;
  // no credit outstanding and none granted while credits are stopped, so no Write chunk can start
  bit h2m_held;
  int h2m_low_run;
  int m2h_low_run;

  // Write whose done is held, and how many other new Writes may still start before it
  int held_tag;
  int held_spare;
  longint unsigned held_since;
  int stat_held_dones;

  // A fenced tag's media command is not taken, so an injected fault keeps its tag away from the FTL
  logic cmd_ready_q;
  logic [127:0] fence_q;

  // Fault injection: a packet or a done on a chosen tag, or on the tag of the next done taken
  bit fault_pkt_req;
  int fault_pkt_tag;
  int fault_pkt_chunk;
  int fault_pkt_beats;
  bit fault_pkt_live;
  bit fault_pkt_active;
  bit m2h_fault;
  longint unsigned fault_pkt_first;
  longint unsigned fault_pkt_end;
  bit fault_done_req;
  int fault_done_tag;
  bit [14:0] fault_done_status;
  longint unsigned fault_done_taken;
  int fault_after_done;
  int fault_after_tag;
  // offer the tag's own done once the fault packet's first beat is taken, or together with that first beat
  bit fault_pkt_with_done;
  bit fault_pkt_done_first;
  bit m2h_first_now;
  longint unsigned fault_first_offered;
  longint unsigned fault_with_done_offered;
  // the last fault packet counted as naming a tag at the FTL when its first beat was taken
  bit fault_pkt_at_ftl;
  int stat_fault_pkts;
  int stat_fault_dones;

  // Transfers offered from reset on, off by default
  bit inject_credit;
  longint unsigned inject_credit_cycle;
  bit inject_m2h;
  int inject_m2h_tag;
  bit inject_done;
  int inject_done_tag;
  longint unsigned inject_m2h_taken;
  longint unsigned inject_done_taken;

  function automatic bit chunk_has_rd_err(tb_cmd c, int k);
    int first;
    int last;
    first = (c.off + chunk_first(c, k)) >> 12;
    last = (c.off + chunk_end(c, k) - 1) >> 12;
    for (int p = first; p <= last; p++) if (rd_err_page.exists(c.pages[p] >> 12)) return 1;
    // Step through every host beat the chunk touches
    if (rd_err_beat.size() > 0) begin
      for (int o = chunk_first(c, k); o < chunk_end(c, k); o += 32)
        if (rd_err_beat.exists(cmd_addr(c, o) & ~64'h1F)) return 1;
      if (rd_err_beat.exists(cmd_addr(c, chunk_end(c, k) - 1) & ~64'h1F)) return 1;
    end
    return 0;
  endfunction

  // Media byte address of a command byte
  function automatic longint unsigned media_addr(tb_cmd c, int o);
    return (c.slba << c.lbads) + o;
  endfunction

  function automatic void push_done(int tag, bit [14:0] status);
    done_t d;
    if (tag_cmd[tag] != null && tag_cmd[tag].opcode == 2)
      check(rd_chunks[tag].size() == 0 && !(m2h_active && m2h_tag == tag),
            $sformatf("FTL model: done of Read tag %0d queued before every chunk was sent", tag));
    d.tag = tag;
    d.status = status;
    d.due = cycle + $urandom_range(ftl_done_lat_max, 0);
    d.fault = 0;
    done_q.push_back(d);
    tag_cmd[tag].ftl_status = status;
  endfunction

  function automatic void drop_all();
    for (int t = 0; t < 128; t++) begin
      rd_chunks[t].delete();
      failed_wr[t] = 0;
      tag_busy[t] = 0;
      tag_cmd[t] = null;
      live[t] = 0;
    end
    at_ftl = 0;
    held_tag = -1;
    fault_pkt_req = 0;
    fault_done_req = 0;
    fault_after_done = 0;
    rd_tags.delete();
    done_q.delete();
  endfunction

  // A fault packet waits for its tag to be away from the FTL, or at it when it must name a live command
  function automatic bit fault_pkt_ready();
    return fault_pkt_live ? live[fault_pkt_tag] : !live[fault_pkt_tag];
  endfunction

  // No done is offered for a tag whose fault packet is pending
  function automatic bit done_blocked(int tag);
    return (fault_pkt_req || fault_pkt_active) && fault_pkt_tag == tag;
  endfunction

  // The queued done of the tag that the fault packet in progress names
  function automatic int own_done_index();
    foreach (done_q[i]) if (done_q[i].tag == m2h_tag) return i;
    return -1;
  endfunction

  // A Write done offered early obliges the FTL to keep taking H2M
  function automatic bit write_done_offered();
    tb_cmd c;
    if (!done_valid || cur_done.fault) return 0;
    c = tag_cmd[cur_done.tag];
    return c != null && c.opcode == 1 && c.next_chunk < cmd_chunks(c);
  endfunction

  function automatic bit [255:0] media_beat(tb_cmd c, int chunk, int beat);
    bit [255:0] v;
    longint unsigned base;
    base = media_addr(c, chunk_first(c, chunk) + beat * 32);
    for (int i = 0; i < 32; i++) v[8*i +: 8] = media_rd8(c.nsid, base + i);
    return v;
  endfunction

  assign cmd_ready = cmd_ready_q && !(cmd_valid && fence_q[cmd_tag]);

  always @(posedge clk) begin
    if (rst) begin
      drop_all();
      m2h_active = 0;
      m2h_fault = 0;
      fault_pkt_active = 0;
      h2m_active = 0;
      h2m_held = 0;
      h2m_low_run = 0;
      credit_out = 0;
      m2h_low_run = 0;
      held_tag = -1;
      aborting = 0;
      abort_dropped = 0;
      cmd_waiting = 0;
      for (int k = 0; k < 3; k++) hold_left[k] = 0;
      cmd_ready_q <= 1'b0;
      fence_q <= '0;
      // grant a credit and show tready in the first cycle after reset when asked
      h2m_credit <= inject_credit;
      h2m_tready <= inject_credit;
      m2h_tvalid <= 1'b0;
      m2h_tlast <= 1'b0;
      m2h_tid <= '0;
      m2h_tuser <= '0;
      m2h_tdata <= '0;
      done_valid <= 1'b0;
      done_tag <= '0;
      done_status <= '0;
      abort_ack <= 1'b0;
      // offer a one-beat packet and a done in the first cycle after reset
      if (inject_m2h) begin
        m2h_tag = inject_m2h_tag;
        m2h_tvalid <= 1'b1;
        m2h_tid <= inject_m2h_tag[6:0];
        m2h_tuser <= '0;
        m2h_tlast <= 1'b1;
        m2h_tdata <= {8{32'hA5A5_0000 | inject_m2h_tag}};
      end
      if (inject_done) begin
        cur_done.tag = inject_done_tag;
        cur_done.status = ST_OK;
        cur_done.fault = 0;
        done_valid <= 1'b1;
        done_tag <= inject_done_tag[6:0];
        done_status <= ST_OK;
      end
    end else begin
      // note when an offered transfer is taken
      if (inject_m2h && m2h_tvalid && m2h_tready) begin
        inject_m2h = 0;
        inject_m2h_taken = cycle;
      end
      if (inject_done && done_valid && done_ready) begin
        inject_done = 0;
        inject_done_taken = cycle;
      end
      if (inject_credit && h2m_credit) begin
        inject_credit = 0;
        inject_credit_cycle = cycle;
      end

      // count the credit the block sees in this cycle
      if (h2m_credit) begin
        credit_out++;
        stat_credits++;
        if (credit_out > credit_out_max) credit_out_max = credit_out;
        check(credit_out <= H2M_CREDITS, $sformatf("FTL model: %0d H2M credits outstanding", credit_out));
      end

      // start and count down random holds; an H2M hold stops the credits
      for (int k = 0; k < 3; k++) begin
        if (hold_left[k] > 0) begin
          hold_left[k]--;
        end else if (ftl_hold_rate[k] > 0 && $urandom_range(999) < ftl_hold_rate[k]) begin
          hold_left[k] = $urandom_range(ftl_hold_len[k], 1);
          stat_holds[k]++;
        end
      end

      // note how long each stream has waited
      if (h2m_tready || !h2m_tvalid) h2m_low_run = 0;
      else h2m_low_run++;
      if (m2h_tvalid) m2h_low_run = 0;
      else m2h_low_run++;
      m2h_first_now = 0;

      // take media commands; one offered no later than the abort request must still be taken
      if (cmd_valid && !cmd_waiting) cmd_first = cycle;
      cmd_waiting = cmd_valid && !cmd_ready;
      if (cmd_valid && cmd_ready) begin
        tb_cmd c;
        stat_cmds++;
        if (!live[cmd_tag]) begin
          live[cmd_tag] = 1;
          at_ftl++;
          if (at_ftl > at_ftl_max) at_ftl_max = at_ftl;
        end
        check(!(aborting && cmd_first > abort_seen), "media command offered after the abort request");
        c = ref_media_cmd(cmd_tag, cmd_opcode, cmd_nsid, cmd_slba, cmd_cdw12, cmd_cdw13, cmd_cdw14, cmd_cdw15, cmd_len);
        if (c != null && abort_dropped) begin
          tag_busy[cmd_tag] = 0;
          tag_cmd[cmd_tag] = null;
          live[cmd_tag] = 0;
          at_ftl--;
          cover_hit("abort_cmd_after_drop");
        end else if (c != null) begin
          failed_wr[cmd_tag] = 0;
          if (cmd_opcode == 8'h02) begin
            for (int k = 0; k < cmd_chunks(c); k++) rd_chunks[cmd_tag].push_back(k);
            rd_chunks[cmd_tag].shuffle();
            rd_tags.push_back(cmd_tag);
          end else if (cmd_opcode == 8'h01) begin
            if ($urandom_range(99) < ftl_early_write_done_pct || c.ftl_fail_early) begin
              failed_wr[cmd_tag] = 1;
              push_done(cmd_tag, ST_WRITE_FAULT);
              cover_hit("ftl_early_write_done");
            end
          end else begin
            push_done(cmd_tag, ($urandom_range(99) < ftl_err_pct) ? ST_WRITE_FAULT : ST_OK);
          end
        end
      end
      cmd_ready_q <= ($urandom_range(99) < bp_media_cmd) && (aborting || !(ftl_cmd_hold || hold_left[0] > 0));

      // stream read chunks
      if (m2h_tvalid && m2h_tready) begin
        m2h_beat++;
        if (m2h_beat == 1 && m2h_fault) begin
          // predict the event when the first beat is taken, which is when the block checks the packet
          fault_pkt_first = cycle;
          check(!aborting && !cc_en_cleared, $sformatf("fault packet on tag %0d taken around a controller reset, which logs no event", m2h_tag));
          exp_proto_q.push_back(m2h_tag);

          // a done of the tag taken in this cycle puts the tag away from the FTL first
          fault_pkt_at_ftl = live[m2h_tag] && !(done_valid && done_ready && !cur_done.fault && cur_done.tag == m2h_tag);
          if (fault_pkt_at_ftl) begin
            tb_cmd c;
            c = tag_cmd[m2h_tag];
            if (c != null && (c.opcode != 2 || m2h_chunk >= cmd_chunks(c))) c.data_err = 1;
            else fail($sformatf("FTL model: fault packet on tag %0d chunk %0d names a valid Read chunk", m2h_tag, m2h_chunk));
          end
        end
        if (m2h_tlast) begin
          tb_cmd c;
          m2h_active = 0;
          stat_m2h_pkts++;
          c = tag_cmd[m2h_tag];
          if (m2h_fault) begin
            m2h_fault = 0;
            fault_pkt_active = 0;
            fault_pkt_end = cycle;
            if (!(fault_done_req && fault_done_tag == m2h_tag)) fence_q[m2h_tag] <= 1'b0;
          end else if (c != null && rd_chunks[m2h_tag].size() == 0 && !aborting) begin
            push_done(m2h_tag, ($urandom_range(99) < ftl_err_pct) ? ST_READ_FAULT : ST_OK);
          end
        end
      end
      if (!m2h_tvalid || m2h_tready) begin
        if (!m2h_active && !aborting && !cc_en_cleared && fault_pkt_req && fault_pkt_ready()) begin
          // start an injected packet
          m2h_tag = fault_pkt_tag;
          m2h_chunk = fault_pkt_chunk;
          m2h_beats = fault_pkt_beats;
          m2h_send_beats = fault_pkt_beats;
          m2h_beat = 0;
          m2h_active = 1;
          m2h_fault = 1;
          fault_pkt_req = 0;
          fault_pkt_active = 1;
          fence_q[fault_pkt_tag] <= 1'b1;
          stat_fault_pkts++;
        end else if (!m2h_active && !aborting && !ftl_freeze && rd_tags.size() > 0 && $urandom_range(99) < bp_m2h) begin
          int i;
          tb_cmd c;
          i = $urandom_range(rd_tags.size() - 1);
          m2h_tag = rd_tags[i];
          m2h_chunk = rd_chunks[m2h_tag].pop_front();
          if (rd_chunks[m2h_tag].size() == 0) rd_tags.delete(i);
          c = tag_cmd[m2h_tag];
          m2h_beats = chunk_len(c, m2h_chunk) / 32;
          m2h_send_beats = m2h_beats;
          if ($urandom_range(99) < ftl_proto_err_pct) begin
            if (m2h_beats > 1 && $urandom_range(1)) m2h_send_beats = m2h_beats - 1;
            else m2h_send_beats = m2h_beats + 1;
            c.data_err = 1;
            cover_hit("ftl_packet_length_fault");
          end
          if (rd_tags.size() > 1) cover_hit("m2h_tags_interleaved");
          if (m2h_chunk == 0 && c.uoff != 0) cover_hit("m2h_short_first_chunk");
          if (m2h_chunk > 0 && m2h_chunk == cmd_chunks(c) - 1 && m2h_beats < 128) cover_hit("m2h_short_last_chunk");
          m2h_beat = 0;
          m2h_active = 1;
        end
        // after the first beat is taken, tvalid stays low for at most 16 cycles at a time
        m2h_send = $urandom_range(99) < bp_m2h;
        if (m2h_active && !m2h_send && m2h_beat > 0 && m2h_low_run >= STREAM_GAP_MAX) begin
          m2h_send = 1;
          cover_hit("m2h_gap_capped");
        end
        if (m2h_active && m2h_send) begin
          if (m2h_fault && m2h_beat == 0) begin
            m2h_first_now = 1;
            fault_first_offered = cycle;
          end
          m2h_tvalid <= 1'b1;
          m2h_tid <= m2h_tag[6:0];
          m2h_tuser <= m2h_chunk[5:0];
          m2h_tlast <= (m2h_beat == m2h_send_beats - 1);
          if (m2h_fault) m2h_tdata <= {8{32'hDEAD_0000 | (m2h_tag << 8) | m2h_beat[7:0]}};
          else m2h_tdata <= media_beat(tag_cmd[m2h_tag], m2h_chunk, m2h_beat);
        end else begin
          m2h_tvalid <= 1'b0;
        end
      end

      // watch a Write whose done is held
      if (!aborting && write_done_offered() && !done_ready) begin
        if (held_tag != cur_done.tag) begin
          held_tag = cur_done.tag;
          // H2M may already have chosen three more Writes when the done was held: one
          // started, one planned and one being walked
          held_spare = 3;
          held_since = cycle;
          stat_held_dones++;
          if (verbose > 0) $display("[%0d] FTL model: done of Write tag %0d held with chunk %0d next", cycle, held_tag,
                                    tag_cmd[held_tag].next_chunk);
        end
      end else begin
        held_tag = -1;
      end

      // receive write chunks
      if (h2m_tvalid && h2m_tready) begin
        tb_cmd c;
        if (!h2m_active) begin
          h2m_active = 1;
          h2m_tag = h2m_tid;
          h2m_chunk = h2m_tuser[5:0];
          h2m_beat = 0;
          h2m_mismatch = 0;
          h2m_start = cycle;

          // use the credit of this packet
          check(credit_out > 0, $sformatf("H2M packet of tag %0d chunk %0d arrived with no credit outstanding", h2m_tid, h2m_chunk));
          if (credit_out > 0) credit_out--;
          if (credit_out == 0) cover_hit("h2m_last_credit_used");

          if (verbose > 0) $display("[%0d] FTL model: H2M tag %0d chunk %0d starts, reads from %0d, held Write %0d, %0d others may start first",
                                    cycle, h2m_tid, h2m_tuser[5:0], (tag_cmd[h2m_tid] != null) ? tag_cmd[h2m_tid].h2m_start_cycle : 0,
                                    held_tag, held_spare);
          // the Write in progress is finished first, then the held Write is the next one started
          if (held_tag >= 0) begin
            if (h2m_tid == held_tag) cover_hit("h2m_held_write_next");
            else if (tag_cmd[h2m_tid] != null && tag_cmd[h2m_tid].opcode == 1 && tag_cmd[h2m_tid].next_chunk != 0)
              cover_hit("h2m_write_in_progress_before_held_write");
            else if (tag_cmd[h2m_tid] != null && tag_cmd[h2m_tid].h2m_start_cycle != 0 &&
                     tag_cmd[h2m_tid].h2m_start_cycle < held_since)
              cover_hit("h2m_started_before_hold");
            else if (held_spare > 0) begin
              cover_hit("h2m_owed_packet_before_held_write");
              held_spare--;
            end else fail($sformatf("Write tag %0d started while the done of Write tag %0d was held, that Write must be started next",
                                    h2m_tid, held_tag));
          end
          if (aborting) cover_hit("h2m_packet_during_abort");
          c = tag_cmd[h2m_tag];
          if (c == null || c.opcode != 1) begin
            if (!aborting && !cc_en_cleared) fail($sformatf("H2M packet for tag %0d, no Write outstanding on it", h2m_tid));
          end else begin
            check(h2m_chunk == c.next_chunk, $sformatf("H2M tag %0d chunk %0d, expected chunk %0d in order", h2m_tid, h2m_chunk, c.next_chunk));
            check(h2m_chunk < cmd_chunks(c), $sformatf("H2M tag %0d chunk %0d, the Write has %0d chunks", h2m_tid, h2m_chunk, cmd_chunks(c)));
          end
        end
        check(h2m_tid == h2m_tag && h2m_tuser[5:0] == h2m_chunk, "H2M tid or tuser changed inside a packet");
        c = tag_cmd[h2m_tag];
        if (c != null && c.opcode == 1) begin
          if (c.state == 2 || c.state == 3)
            fail($sformatf("H2M beat of tag %0d for SQ%0d CID %0d after its completion entry", h2m_tag, c.sqid, c.cid));
          c.h2m_last_cycle = cycle;
          c.h2m_beats++;
          for (int i = 0; i < 32; i++) begin
            int o;
            o = chunk_first(c, h2m_chunk) + h2m_beat * 32 + i;
            if (h2m_chunk < cmd_chunks(c) && o < chunk_end(c, h2m_chunk)) begin
              h2m_buf[h2m_beat * 32 + i] = h2m_tdata[8*i +: 8];
              if (h2m_tdata[8*i +: 8] != mem_rd8(cmd_addr(c, o))) h2m_mismatch++;
            end
          end
        end
        h2m_beat++;
        if (h2m_tlast) begin
          h2m_active = 0;
          stat_h2m_pkts++;
          if (h2m_tuser[6]) begin
            stat_flagged++;
            cover_hit("h2m_discard_flag");
          end
          if (c != null && c.opcode == 1) begin
            int nb;
            nb = chunk_len(c, h2m_chunk) / 32;
            check(h2m_beat == nb, $sformatf("H2M tag %0d chunk %0d has %0d beats, expected %0d", h2m_tag, h2m_chunk, h2m_beat, nb));
            if (chunk_first(c, h2m_chunk) == 0 && c.uoff != 0) cover_hit("h2m_short_first_chunk");
            if (h2m_chunk == cmd_chunks(c) - 1 && nb * 32 < 4096 && h2m_chunk > 0) cover_hit("h2m_short_last_chunk");
            if (!aborting) begin
              check(h2m_tuser[6] == chunk_has_rd_err(c, h2m_chunk),
                    $sformatf("H2M tag %0d chunk %0d discard flag %0d, host read error %0d", h2m_tag, h2m_chunk, h2m_tuser[6],
                              chunk_has_rd_err(c, h2m_chunk)));
            end
            if (!h2m_tuser[6]) begin
              check(h2m_mismatch == 0, $sformatf("H2M tag %0d chunk %0d: %0d bytes differ from the host buffer", h2m_tag, h2m_chunk, h2m_mismatch));
              if (!failed_wr[h2m_tag] && !aborting) begin
                for (int k = 0; k < nb * 32; k++) media_wr8(c.nsid, media_addr(c, chunk_first(c, h2m_chunk) + k), h2m_buf[k]);
              end
            end
            c.next_chunk = h2m_chunk + 1;
            if (c.next_chunk == cmd_chunks(c) && !failed_wr[h2m_tag] && !aborting) begin
              push_done(h2m_tag, ($urandom_range(99) < ftl_err_pct) ? ST_WRITE_FAULT : ST_OK);
            end
          end
        end
      end
      // take every offered beat within 16 cycles, inside and between packets
      if ($urandom_range(99) < bp_h2m) begin
        h2m_tready <= 1'b1;
      end else if (h2m_low_run >= STREAM_GAP_MAX) begin
        h2m_tready <= 1'b1;
        cover_hit("h2m_gap_capped");
      end else begin
        h2m_tready <= 1'b0;
      end

      // grant credits up to the limit. A Write whose done waits still gets credits, so that the rest of it can be sent.
      credit_stopped = ftl_credit_stop || ((ftl_h2m_hold || ftl_freeze || hold_left[1] > 0) && !write_done_offered());
      credit_now = 0;
      if (credit_grant_req > 0 && credit_out < H2M_CREDITS) begin
        credit_now = 1;
        credit_grant_req--;
      end else if (!credit_stopped && credit_out < ftl_credit_max && $urandom_range(99) < ftl_credit_pct) begin
        credit_now = 1;
      end
      h2m_credit <= credit_now;
      h2m_held = credit_stopped && credit_out == 0 && !h2m_active;

      // give dones in random order
      begin
        bit done_free;
        done_free = !done_valid;
        if (done_valid && done_ready) begin
          if (cur_done.fault) begin
            stat_fault_dones++;
            fault_done_taken = cycle;
            check(!aborting && !cc_en_cleared, $sformatf("fault done on tag %0d taken around a controller reset, which logs no event",
                                                         cur_done.tag));
            exp_proto_q.push_back(cur_done.tag);
            if (!((fault_pkt_req || fault_pkt_active) && fault_pkt_tag == cur_done.tag)) fence_q[cur_done.tag] <= 1'b0;
          end else begin
            stat_dones++;
            if (!aborting && tag_cmd[cur_done.tag] != null) begin
              tag_cmd[cur_done.tag].ftl_done = 1;
              tag_cmd[cur_done.tag].done_cycle = cycle;
              tag_busy[cur_done.tag] = 0;
            end
            if (live[cur_done.tag]) begin
              live[cur_done.tag] = 0;
              at_ftl--;
            end
            // name the tag just done once more, before the block can hand it out again
            if (fault_after_done != 0 && !aborting) begin
              fence_q[cur_done.tag] <= 1'b1;
              fault_after_tag = cur_done.tag;
              if (fault_after_done == 1) begin
                fault_done_req = 1;
                fault_done_tag = cur_done.tag;
                fault_done_status = ST_WRITE_FAULT;
              end else begin
                fault_pkt_req = 1;
                fault_pkt_tag = cur_done.tag;
                fault_pkt_chunk = 0;
                fault_pkt_beats = (tag_cmd[cur_done.tag] != null && tag_cmd[cur_done.tag].len > 0) ?
                                  chunk_len(tag_cmd[cur_done.tag], 0) / 32 : 8;
                fault_pkt_live = 0;
              end
              fault_after_done = 0;
            end
          end
          done_valid <= 1'b0;
          done_free = ftl_done_burst;
        end
        if (done_free && !aborting) begin
          if (fault_done_req && !live[fault_done_tag] && !cc_en_cleared) begin
            // offer an injected done
            cur_done.tag = fault_done_tag;
            cur_done.status = fault_done_status;
            cur_done.fault = 1;
            fault_done_req = 0;
            fence_q[fault_done_tag] <= 1'b1;
            done_valid <= 1'b1;
            done_tag <= fault_done_tag[6:0];
            done_status <= fault_done_status;
          end else if (((fault_pkt_with_done && m2h_beat > 0) || (fault_pkt_done_first && m2h_first_now)) && m2h_fault &&
                       own_done_index() >= 0) begin
            // the block must hold this done until the packet's last beat, unless it takes it before the first beat
            int i;
            i = own_done_index();
            cur_done = done_q[i];
            done_q.delete(i);
            fault_pkt_with_done = 0;
            fault_pkt_done_first = 0;
            fault_with_done_offered = cycle;
            done_valid <= 1'b1;
            done_tag <= cur_done.tag[6:0];
            done_status <= cur_done.status;
          end else if (!(ftl_done_hold || ftl_freeze || hold_left[2] > 0) && done_q.size() > 0) begin
            int cand[$];
            cand.delete();
            foreach (done_q[i]) if (done_q[i].due <= cycle && !done_blocked(done_q[i].tag)) cand.push_back(i);
            if (cand.size() > 0) begin
              int i;
              i = cand[$urandom_range(cand.size() - 1)];
              cur_done = done_q[i];
              done_q.delete(i);
              done_valid <= 1'b1;
              done_tag <= cur_done.tag[6:0];
              done_status <= cur_done.status;
            end
          end
        end
      end

      // abort: finish packets in progress, then drop every tag
      if (abort_req && !aborting) begin
        if (m2h_active) cover_hit("abort_during_m2h_packet");
        if (h2m_active) cover_hit("abort_during_h2m_packet");
        aborting = 1;
        abort_seen = cycle;
      end
      if (aborting && abort_req && !abort_ack) begin
        if (!m2h_active && !m2h_tvalid && !h2m_active && !done_valid) begin
          if (rd_tags.size() > 0 || done_q.size() > 0) cover_hit("abort_with_work_pending");
          drop_all();
          abort_dropped = 1;
          abort_ack <= 1'b1;
        end
      end
      if (aborting && !abort_req && abort_ack) begin
        abort_ack <= 1'b0;
        aborting = 0;
        abort_dropped = 0;
        // a credit already going out in this cycle moves the extra one to the next
        if (credit_at_abort_end && credit_out < H2M_CREDITS) begin
          if (credit_now) credit_grant_req++;
          h2m_credit <= 1'b1;
          h2m_tready <= 1'b1;
          credit_at_abort_end = 0;
          stat_abort_credits++;
          abort_end_credit_cycle = cycle;
        end
      end
      if (aborting && !abort_req && !abort_ack) begin
        check(0, "media_abort_req fell before the acknowledge");
        aborting = 0;
        abort_dropped = 0;
      end
    end
  end

endmodule
