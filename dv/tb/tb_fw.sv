// Firmware model on the firmware register slave
module tb_fw (
    input  logic        clk,
    input  logic        rst,
    output logic [11:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [3:0]  wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [1:0]  bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [1:0]  rresp,
    input  logic        rvalid,
    output logic        rready,
    input  logic        fw_irq
);
  import tb_pkg::*;

  typedef struct {
    int tag;
    int sqid;
    bit [31:0] dw[16];
    longint unsigned due;
  } fw_cmd_t;

  fw_cmd_t pending[$];
  int aer_tags[$];
  int retry_tags[$];
  bit [31:0] retry_dw0[$];
  longint unsigned retry_due;
  int del_tag[NUM_Q];
  bit [31:0] feat[int];
  bit shutdown_pending;
  bit running;
  bit init_done;
  bit paused;
  bit busy_query;
  int busy_value;
  bit reconfig_req;
  int stat_mbx;
  int stat_posts;
  int stat_events;
  int fw_epoch;
  // percent of non-empty status reads followed by a look with some interrupt bits disabled
  int irq_mask_pct = 10;
  // cycles an idle firmware waits for fw_irq before it polls again
  int idle_wait = 1024;

  function automatic bit dead();
    return rst || (rst_epoch != fw_epoch);
  endfunction

  // Register access
  task automatic reg_write(input int addr, input bit [31:0] data);
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    aw_delay = $urandom_range(2);
    w_delay = $urandom_range(2);
    aw_done = 0;
    w_done = 0;
    while (!(aw_done && w_done) && !dead()) begin
      if (!aw_done) begin
        if (aw_delay == 0) begin
          awaddr <= addr[11:0];
          awvalid <= 1'b1;
        end else begin
          aw_delay--;
        end
      end
      if (!w_done) begin
        if (w_delay == 0) begin
          wdata <= data;
          wstrb <= 4'hF;
          wvalid <= 1'b1;
        end else begin
          w_delay--;
        end
      end
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
    end
    bready <= 1'b1;
    @(posedge clk);
    while (!(bvalid && bready) && !dead()) @(posedge clk);
    if (!dead()) check(bresp == 2'b00, $sformatf("firmware write 0x%0h BRESP %0d", addr, bresp));
    bready <= 1'b0;
  endtask

  task automatic reg_read(input int addr, output bit [31:0] data);
    araddr <= addr[11:0];
    arvalid <= 1'b1;
    @(posedge clk);
    while (!(arvalid && arready) && !dead()) @(posedge clk);
    arvalid <= 1'b0;
    rready <= 1'b1;
    @(posedge clk);
    while (!(rvalid && rready) && !dead()) @(posedge clk);
    data = rdata;
    if (!dead()) check(rresp == 2'b00, $sformatf("firmware read 0x%0h RRESP %0d", addr, rresp));
    rready <= 1'b0;
  endtask

  task automatic idle_bus();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b0;
    awaddr <= '0;
    wdata <= '0;
    wstrb <= '0;
    araddr <= '0;
  endtask

  function automatic void clear_state();
    pending.delete();
    aer_tags.delete();
    retry_tags.delete();
    retry_dw0.delete();
    for (int q = 0; q < NUM_Q; q++) del_tag[q] = -1;
    shutdown_pending = 0;
  endfunction

  task automatic configure();
    bit [31:0] r;
    reg_write(FW_IRQ_ENABLE, 32'h3);
    // read back for the interrupt monitor
    reg_read(FW_IRQ_ENABLE, r);
    // Write LBADS only with no Read or Write outstanding, because the block may fail those with Invalid Field
    check(lbads_change_ok || io_rw_outstanding() == 0,
          $sformatf("NS_CFG.LBADS written with %0d Reads or Writes outstanding", io_rw_outstanding()));
    reg_write(FW_NS_CFG, cfg_lbads);
    reg_write(FW_NN, cfg_nn);
    reg_write(FW_ARB_CFG, cfg_ab);
    reg_write(FW_COAL_CFG, (cfg_time << 8) | cfg_thr);
    reg_write(FW_TICK_DIV, cfg_tick_div);
    reg_write(FW_COAL_DIS0, cfg_coal_dis0);
    reg_write(FW_COAL_DIS1, cfg_coal_dis1);
  endtask

  // Queue operation through the registers
  task automatic qop(input int opcode, input int qid, input longint unsigned base, input bit [31:0] arg,
                     output int result);
    bit [31:0] r;
    int polls;
    reg_write(FW_QOP_BLO, base[31:0]);
    reg_write(FW_QOP_BHI, base[63:32]);
    reg_write(FW_QOP_ARG, arg);
    reg_write(FW_QOP_CMD, (qid << 8) | opcode);
    polls = 0;
    do begin
      reg_read(FW_QOP_RES, r);
      polls++;
    end while (r[31] && !dead() && polls < 2000);
    check(!r[31] || dead(), $sformatf("queue operation %0d on queue %0d never finished", opcode, qid));
    result = r[3:0];
  endtask

  // Post a completion, returns 1 when a deferred post found the CQ full
  task automatic post(input int tag, input bit deferred, input bit [14:0] status, input bit [31:0] dw0, output bit full);
    bit [31:0] r;
    int polls;
    reg_write(FW_POST_TAG, (deferred << 8) | tag);
    reg_write(FW_POST_STAT, status);
    reg_write(FW_POST_DW0, dw0);
    reg_write(FW_POST_GO, 32'h1);
    polls = 0;
    do begin
      reg_read(FW_POST_RES, r);
      polls++;
    end while (r[0] && !dead() && polls < 2000);
    check(!r[0] || dead(), $sformatf("post of tag %0d never finished", tag));
    full = r[1];
    if (!deferred) check(!r[1], $sformatf("post of tag %0d reported CQ full", tag));
    stat_posts++;
  endtask

  function automatic bit [14:0] qres_status(int opcode, int res);
    case (res)
      0: return ST_OK;
      1, 5, 6: return ST_BAD_QID;
      7: return ST_BAD_QSIZE;
      8: return ST_CQ_INVALID;
      9: return ST_BAD_QDELETE;
      default: begin
        fail($sformatf("queue operation %0d returned result %0d", opcode, res));
        return ST_BAD_FIELD;
      end
    endcase
  endfunction

  // Execute one admin or I/O command taken from the mailbox
  task automatic execute(fw_cmd_t m);
    int opcode;
    int qid;
    int res;
    bit full;
    bit [14:0] st;
    bit [31:0] dw0;
    longint unsigned prp1;
    longint unsigned prp2;
    opcode = m.dw[0][7:0];
    qid = m.dw[10][15:0];
    prp1 = {m.dw[7], m.dw[6]};
    prp2 = {m.dw[9], m.dw[8]};
    st = ST_OK;
    dw0 = 0;
    if (m.sqid != 0) begin
      st = ST_BAD_OPCODE;
    end else begin
      case (opcode)
        OPC_CRT_CQ: begin
          if (!m.dw[11][0]) st = ST_BAD_FIELD;
          else if (m.dw[11][31:16] > 32) st = ST_BAD_VECTOR;
          else if (qid > 63) st = ST_BAD_QID;
          else begin
            qop(2, qid, prp1, {7'd0, m.dw[11][1], 2'd0, m.dw[11][21:16], m.dw[10][31:16]}, res);
            st = qres_status(2, res);
          end
        end
        OPC_CRT_SQ: begin
          if (!m.dw[11][0]) st = ST_BAD_FIELD;
          else if (qid > 63) st = ST_BAD_QID;
          else if (m.dw[11][31:16] == 0 || m.dw[11][31:16] > 63) st = ST_CQ_INVALID;
          else begin
            qop(1, qid, prp1, {10'd0, m.dw[11][21:16], m.dw[10][31:16]}, res);
            st = qres_status(1, res);
          end
        end
        OPC_DEL_SQ: begin
          if (qid == 0 || qid > 63) st = ST_BAD_QID;
          else begin
            qop(3, qid, 0, 0, res);
            st = qres_status(3, res);
            if (res == 0) begin
              // completion waits for the SQ_DELETED event
              del_tag[qid] = m.tag;
              return;
            end
          end
        end
        OPC_DEL_CQ: begin
          if (qid == 0 || qid > 63) st = ST_BAD_QID;
          else begin
            qop(4, qid, 0, 0, res);
            st = qres_status(4, res);
          end
        end
        OPC_IDENTIFY: begin
          for (int k = 0; k < 4096; k++) begin
            longint unsigned a;
            a = (prp1[11:0] + k < 4096) ? prp1 + k : prp2 + (prp1[11:0] + k - 4096);
            mem_wr8(a, identify_byte(m.dw[10][7:0], m.dw[1], k));
          end
        end
        OPC_SET_FEAT: begin
          case (m.dw[10][7:0])
            'h07: dw0 = 32'h001F_001F;
            'h08, 'h0B: feat[m.dw[10][7:0]] = m.dw[11];
            default: st = ST_BAD_FIELD;
          endcase
        end
        OPC_GET_FEAT: begin
          case (m.dw[10][7:0])
            'h07: dw0 = 32'h001F_001F;
            'h08, 'h0B: dw0 = feat.exists(m.dw[10][7:0]) ? feat[m.dw[10][7:0]] : 32'h0;
            default: st = ST_BAD_FIELD;
          endcase
        end
        OPC_AER: begin
          qop(5, 0, 0, 0, res);
          check(res == 0, $sformatf("defer of the AER returned %0d", res));
          aer_tags.push_back(m.tag);
          return;
        end
        default: st = ST_BAD_OPCODE;
      endcase
    end
    post(m.tag, 0, st, dw0, full);
  endtask

  // Stay busy before RESET_ACK, sampling state and busy tags
  task automatic reset_ack_late();
    longint unsigned t0;
    bit [31:0] s;
    bit [31:0] b;
    t0 = cycle;
    fw_probe_status.delete();
    fw_probe_busy.delete();
    fw_probe_cycle.delete();
    while (cycle < t0 + fw_reset_ack_delay && !dead()) begin
      reg_read(FW_STATUS, s);
      reg_read(FW_BUSY_TAGS, b);
      fw_probe_status.push_back(s);
      fw_probe_busy.push_back(b);
      fw_probe_cycle.push_back(cycle);
      repeat (50) @(posedge clk);
    end
  endtask

  task automatic handle_event(bit [31:0] e);
    int typ;
    int qid;
    bit full;
    typ = e[27:24];
    qid = e[21:16];
    stat_events++;
    if (e[30]) evt_overflow_count++;
    if (verbose) $display("[%0d] firmware event type %0d qid %0d value 0x%0h", cycle, typ, qid, e[15:0]);
    case (typ)
      1: begin
        evt_bad_db_q.push_back(e);
        if (aer_tags.size() > 0) begin
          int t;
          bit [31:0] d;
          t = aer_tags.pop_front();
          d = {8'h00, 8'h01, (e[23:22] == 0) ? 8'h00 : 8'h01, 8'h00};
          post(t, 1, ST_OK, d, full);
          if (full) begin
            cover_hit("deferred_post_cq_full");
            retry_tags.push_back(t);
            retry_dw0.push_back(d);
            retry_due = cycle + 200;
          end
        end
      end
      2: begin
        evt_sq_deleted_q.push_back(qid);
        if (del_tag[qid] >= 0) begin
          post(del_tag[qid], 0, ST_OK, 0, full);
          del_tag[qid] = -1;
        end else begin
          fail($sformatf("SQ_DELETED event for SQ%0d with no delete pending", qid));
        end
      end
      3: reg_write(FW_CTRL, 32'h1);
      4: shutdown_pending = 1;
      5: begin
        clear_state();
        if (fw_reset_ack_delay > 0) reset_ack_late();
        fw_reset_ack_start = cycle;
        reg_write(FW_CTRL, 32'h4);
        fw_reset_ack_cycle = cycle;
      end
      6: evt_fatal_q.push_back(e[15:0]);
      7: evt_ftl_proto_q.push_back(e[15:0]);
      default: fail($sformatf("event of unknown type %0d", typ));
    endcase
  endtask

  task automatic take_mailbox();
    bit [31:0] h;
    fw_cmd_t m;
    int key;
    reg_read(FW_MBX_HEAD, h);
    if (!h[31]) return;
    m.tag = h[6:0];
    m.sqid = h[21:16];
    reg_write(FW_CMD_SEL, m.tag);
    for (int i = 0; i < 16; i++) reg_read(FW_CMD_DW + 4 * i, m.dw[i]);
    reg_write(FW_MBX_POP, 32'h1);
    stat_mbx++;
    m.due = cycle + $urandom_range(fw_delay_max, 0);
    key = key_of(m.sqid, m.dw[0][31:16]);
    if (!key_out.exists(key)) begin
      fail($sformatf("mailbox tag %0d holds SQ%0d CID %0d, not outstanding", m.tag, m.sqid, m.dw[0][31:16]));
    end else begin
      tb_cmd c;
      bit same;
      c = cmds[key_out[key]];
      same = 1;
      for (int i = 0; i < 16; i++) if (m.dw[i] != c.dw[i]) same = 0;
      check(same, $sformatf("mailbox dwords of SQ%0d CID %0d differ from the SQ entry", m.sqid, c.cid));
      check(!c.media, $sformatf("media command SQ%0d CID %0d reached the mailbox", m.sqid, c.cid));
      check(!c.fw_seen, $sformatf("SQ%0d CID %0d offered twice by the mailbox", m.sqid, c.cid));
      c.fw_seen = 1;
    end
    pending.push_back(m);
  endtask

  // Disable some pending interrupt bits for a moment, then restore both
  task automatic irq_mask_look(input bit [1:0] set_bits);
    bit [1:0] mask;
    bit [31:0] st;
    case ($urandom_range(2))
      0: mask = 2'b00;
      1: mask = ~set_bits;
      default: mask = set_bits[0] ? 2'b10 : 2'b01;
    endcase
    reg_write(FW_IRQ_ENABLE, mask);
    reg_read(FW_IRQ_STATUS, st);
    repeat ($urandom_range(20)) @(posedge clk);
    reg_read(FW_IRQ_STATUS, st);
    reg_write(FW_IRQ_ENABLE, 32'h3);
  endtask

  // Main loop
  task automatic run();
    bit [31:0] st;
    bit [31:0] e;
    bit full;
    forever begin
      if (dead() || !running || !init_done) begin
        idle_bus();
        clear_state();
        init_done = 0;
        @(posedge clk);
        while (rst || !running) @(posedge clk);
        fw_epoch = rst_epoch;
        configure();
        init_done = 1;
      end
      while (paused && !dead()) @(posedge clk);
      if (busy_query) begin
        bit [31:0] b;
        reg_read(FW_BUSY_TAGS, b);
        busy_value = b;
        busy_query = 0;
      end
      if (reconfig_req) begin
        configure();
        reconfig_req = 0;
      end
      reg_read(FW_IRQ_STATUS, st);
      if (dead()) continue;
      if (st[1:0] != 0 && $urandom_range(99) < irq_mask_pct) irq_mask_look(st[1:0]);
      if (dead()) continue;
      if (st[1]) begin
        reg_read(FW_EVT_HEAD, e);
        if (e[31]) begin
          handle_event(e);
          reg_write(FW_EVT_POP, 32'h1);
        end
      end
      if (st[0]) take_mailbox();
      if (pending.size() > 0) begin
        int cand[$];
        foreach (pending[i]) if (pending[i].due <= cycle) cand.push_back(i);
        if (cand.size() > 0) begin
          int i;
          fw_cmd_t m;
          i = cand[$urandom_range(cand.size() - 1)];
          m = pending[i];
          pending.delete(i);
          execute(m);
        end
      end
      if (retry_tags.size() > 0 && cycle >= retry_due) begin
        post(retry_tags[0], 1, ST_OK, retry_dw0[0], full);
        if (!full) begin
          void'(retry_tags.pop_front());
          void'(retry_dw0.pop_front());
        end else begin
          retry_due = cycle + 200;
        end
      end
      if (shutdown_pending && pending.size() == 0) begin
        bit [31:0] busy;
        reg_read(FW_BUSY_TAGS, busy);
        if (busy <= aer_tags.size()) begin
          shutdown_pending = 0;
          reg_write(FW_CTRL, 32'h2);
        end
      end
      // Sleep on fw_irq, polling sooner only for work that raises no interrupt
      if (st[1:0] == 0 && pending.size() == 0) begin
        int n;
        int limit;
        limit = (shutdown_pending || retry_tags.size() > 0) ? 64 : idle_wait;
        n = 0;
        while (!fw_irq && n < limit && !busy_query && !reconfig_req && !dead()) begin
          @(posedge clk);
          n++;
        end
      end
    end
  endtask

  initial begin
    idle_bus();
    running = 0;
    clear_state();
  end

endmodule
