// Testbench shared state and reference model
package tb_pkg;

  // Register map
  localparam int REG_CAP    = 'h0000;
  localparam int REG_VS     = 'h0008;
  localparam int REG_CC     = 'h0014;
  localparam int REG_CSTS   = 'h001C;
  localparam int REG_AQA    = 'h0024;
  localparam int REG_ASQ    = 'h0028;
  localparam int REG_ACQ    = 'h0030;
  localparam int REG_DB     = 'h1000;
  localparam int REG_MSIX   = 'h2000;
  localparam int REG_PBA    = 'h3000;

  localparam int FW_CTRL       = 'h000;
  localparam int FW_STATUS     = 'h004;
  localparam int FW_IRQ_STATUS = 'h008;
  localparam int FW_IRQ_ENABLE = 'h00C;
  localparam int FW_NS_CFG     = 'h010;
  localparam int FW_NN         = 'h014;
  localparam int FW_ARB_CFG    = 'h018;
  localparam int FW_COAL_CFG   = 'h01C;
  localparam int FW_TICK_DIV   = 'h020;
  localparam int FW_COAL_DIS0  = 'h024;
  localparam int FW_COAL_DIS1  = 'h028;
  localparam int FW_BUSY_TAGS  = 'h02C;
  localparam int FW_MBX_HEAD   = 'h040;
  localparam int FW_MBX_POP    = 'h044;
  localparam int FW_CMD_SEL    = 'h048;
  localparam int FW_CMD_DW     = 'h080;
  localparam int FW_POST_TAG   = 'h100;
  localparam int FW_POST_STAT  = 'h104;
  localparam int FW_POST_DW0   = 'h108;
  localparam int FW_POST_GO    = 'h10C;
  localparam int FW_POST_RES   = 'h110;
  localparam int FW_QOP_BLO    = 'h140;
  localparam int FW_QOP_BHI    = 'h144;
  localparam int FW_QOP_ARG    = 'h148;
  localparam int FW_QOP_CMD    = 'h14C;
  localparam int FW_QOP_RES    = 'h150;
  localparam int FW_EVT_HEAD   = 'h180;
  localparam int FW_EVT_POP    = 'h184;

  // Status codes {DNR, M, CRD, SCT, SC}
  localparam bit [14:0] ST_OK          = 15'h0000;
  localparam bit [14:0] ST_BAD_OPCODE  = 15'h4001;
  localparam bit [14:0] ST_BAD_FIELD   = 15'h4002;
  localparam bit [14:0] ST_XFER_ERR    = 15'h0004;
  localparam bit [14:0] ST_BAD_NS      = 15'h400B;
  localparam bit [14:0] ST_PRP_OFFSET  = 15'h4013;
  localparam bit [14:0] ST_CQ_INVALID  = 15'h4100;
  localparam bit [14:0] ST_BAD_QID     = 15'h4101;
  localparam bit [14:0] ST_BAD_QSIZE   = 15'h4102;
  localparam bit [14:0] ST_BAD_VECTOR  = 15'h4108;
  localparam bit [14:0] ST_BAD_QDELETE = 15'h410C;
  localparam bit [14:0] ST_READ_FAULT  = 15'h4281;
  localparam bit [14:0] ST_WRITE_FAULT = 15'h0280;

  // Admin opcodes
  localparam int OPC_DEL_SQ   = 'h00;
  localparam int OPC_CRT_SQ   = 'h01;
  localparam int OPC_DEL_CQ   = 'h04;
  localparam int OPC_CRT_CQ   = 'h05;
  localparam int OPC_IDENTIFY = 'h06;
  localparam int OPC_SET_FEAT = 'h09;
  localparam int OPC_GET_FEAT = 'h0A;
  localparam int OPC_AER      = 'h0C;

  // Host address map
  localparam longint unsigned MSIX_BASE  = 64'h0000_0000_FEE0_0000;
  localparam longint unsigned RING_BASE  = 64'h0000_0001_0000_0000;
  localparam longint unsigned DATA_BASE  = 64'h0000_00A0_0000_0000;
  localparam longint unsigned LIST_BASE  = 64'h0000_00B0_0000_0000;
  localparam longint unsigned ADMIN_BUF  = 64'h0000_00C0_0000_0000;
  localparam int DATA_PAGES = 8192;
  localparam int LIST_PAGES = 1024;

  localparam int NUM_Q = 33;

  // Scoreboard counters
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_fail_printed;
  longint unsigned cycle;
  int rst_epoch;
  int verbose;
  int data_check_every = 1;
  longint unsigned ar0_first_valid;
  bit ar0_armed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail_printed < 60) begin
        $display("[%0d] CHECK FAILED: %s", cycle, what);
        n_fail_printed++;
      end
    end
  endfunction

  // Cover points, counted and printed at the end of a test
  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function automatic void fail(string what);
    check(0, what);
  endfunction

  // -------------------------------------------------------------------
  // Host memory
  // -------------------------------------------------------------------
  typedef byte unsigned page_t[4096];
  page_t mem_pages[longint unsigned];
  bit rd_err_page[longint unsigned];
  bit wr_err_page[longint unsigned];
  // single read beats, by 32-byte address, that answer SLVERR
  bit rd_err_beat[longint unsigned];

  function automatic byte unsigned fill_byte(longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ x[23:16];
  endfunction

  // Fill a new page in place. Verilator clears a local page on every call, which
  // costs 4 KiB of stores per byte accessed.
  function automatic void mem_touch(longint unsigned page);
    /*verilator no_inline_task*/
    if (!mem_pages.exists(page)) begin
      for (int i = 0; i < 4096; i++) mem_pages[page][i] = fill_byte({page, 12'h000} + i);
    end
  endfunction

  function automatic byte unsigned mem_rd8(longint unsigned addr);
    /*verilator no_inline_task*/
    mem_touch(addr >> 12);
    return mem_pages[addr >> 12][addr[11:0]];
  endfunction

  function automatic void mem_wr8(longint unsigned addr, byte unsigned value);
    /*verilator no_inline_task*/
    mem_touch(addr >> 12);
    mem_pages[addr >> 12][addr[11:0]] = value;
  endfunction

  function automatic bit [31:0] mem_rd32(longint unsigned addr);
    bit [31:0] v;
    for (int i = 0; i < 4; i++) v[8*i +: 8] = mem_rd8(addr + i);
    return v;
  endfunction

  function automatic void mem_wr32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) mem_wr8(addr + i, value[8*i +: 8]);
  endfunction

  function automatic void mem_wr64(longint unsigned addr, bit [63:0] value);
    mem_wr32(addr, value[31:0]);
    mem_wr32(addr + 4, value[63:32]);
  endfunction

  function automatic bit [255:0] mem_rd_beat(longint unsigned addr);
    bit [255:0] v;
    longint unsigned a;
    a = {addr[63:5], 5'd0};
    for (int i = 0; i < 32; i++) v[8*i +: 8] = mem_rd8(a + i);
    return v;
  endfunction

  function automatic void mem_fill_random(longint unsigned addr, int bytes);
    for (int i = 0; i < bytes; i++) mem_wr8(addr + i, $urandom());
  endfunction

  function automatic void mem_zero(longint unsigned addr, int bytes);
    for (int i = 0; i < bytes; i++) mem_wr8(addr + i, 8'h00);
  endfunction

  // -------------------------------------------------------------------
  // Media store, one byte space per namespace
  // -------------------------------------------------------------------
  page_t media_pages[longint unsigned];

  function automatic byte unsigned media_fill(int nsid, longint unsigned addr);
    return fill_byte(addr ^ (longint'(nsid) << 44) ^ 64'h5A5A_0000_0000);
  endfunction

  function automatic byte unsigned media_rd8(int nsid, longint unsigned addr);
    longint unsigned key;
    key = (longint'(nsid & 'hFF) << 52) | (addr >> 12);
    if (media_pages.exists(key)) return media_pages[key][addr[11:0]];
    return media_fill(nsid, addr);
  endfunction

  function automatic void media_wr8(int nsid, longint unsigned addr, byte unsigned value);
    longint unsigned key;
    key = (longint'(nsid & 'hFF) << 52) | (addr >> 12);
    if (!media_pages.exists(key)) begin
      for (int i = 0; i < 4096; i++) media_pages[key][i] = media_fill(nsid, {addr[63:12], 12'h000} + i);
    end
    media_pages[key][addr[11:0]] = value;
  endfunction

  // -------------------------------------------------------------------
  // Configuration shared by host, firmware and FTL models
  // -------------------------------------------------------------------
  int cfg_lbads = 9;
  int cfg_nn = 1;
  int cfg_ab = 0;
  int cfg_thr = 0;
  int cfg_time = 0;
  int cfg_tick_div = 33299;
  int cfg_coal_dis0 = 0;
  int cfg_coal_dis1 = 0;
  // Backpressure knobs, in percent of cycles ready
  int bp_arready = 70;
  int bp_awready = 70;
  int bp_wready = 80;
  int bp_rvalid = 80;
  int bp_media_cmd = 60;
  int bp_h2m = 70;
  int bp_m2h = 80;
  int lat_rd_max = 40;
  int lat_b_max = 40;
  int lat_b_floor = 0;
  int ftl_done_lat_max = 60;
  int ftl_err_pct = 0;
  int ftl_early_write_done_pct = 0;
  int ftl_proto_err_pct = 0;
  int fw_delay_max = 40;
  // host memory holds every AR while set
  bit mem_ar_hold = 0;
  // FTL holds: the command channel, H2M, dones, or every accepted command
  bit ftl_cmd_hold = 0;
  bit ftl_h2m_hold = 0;
  bit ftl_done_hold = 0;
  bit ftl_freeze = 0;
  // offer the next done in the cycle after a done is taken
  bit ftl_done_burst = 0;
  // random holds per 1,000 cycles and their longest length: command, H2M, done
  int ftl_hold_rate[3] = '{0, 0, 0};
  int ftl_hold_len[3] = '{0, 0, 0};
  // H2M credits: percent of cycles a credit is granted while fewer than ftl_credit_max are outstanding
  int ftl_credit_pct = 50;
  int ftl_credit_max = 32;
  bit ftl_credit_stop = 0;
  localparam int H2M_CREDITS = 32;
  // Longest run of low cycles: tready on H2M with a beat offered, tvalid inside an M2H packet
  localparam int STREAM_GAP_MAX = 16;
  // CC.EN cleared by the host and not yet set again
  bit cc_en_cleared = 0;
  // a test that writes NS_CFG.LBADS with Reads or Writes outstanding sets this
  bit lbads_change_ok = 0;
  // compare every Read data byte written to the host with the media
  bit mon_read_content = 0;
  // keep the data of every Read and Write when its completion is consumed
  bit keep_seen_data = 0;
  // firmware answers CTRL_RESET this many cycles late, probing its registers meanwhile
  int fw_reset_ack_delay = 0;
  longint unsigned fw_reset_ack_start;
  longint unsigned fw_reset_ack_cycle;
  bit [31:0] fw_probe_status[$];
  bit [31:0] fw_probe_busy[$];
  longint unsigned fw_probe_cycle[$];

  // -------------------------------------------------------------------
  // Host view of queues
  // -------------------------------------------------------------------
  bit               cq_live[NUM_Q];
  longint unsigned  cq_base[NUM_Q];
  int               cq_size[NUM_Q];
  int               cq_vec[NUM_Q];
  bit               cq_ien[NUM_Q];
  longint unsigned  cq_head[NUM_Q];
  longint unsigned  cq_rel[NUM_Q];
  longint unsigned  cq_wr[NUM_Q];

  bit               sq_live[NUM_Q];
  longint unsigned  sq_base[NUM_Q];
  int               sq_size[NUM_Q];
  int               sq_cqid[NUM_Q];
  longint unsigned  sq_tail[NUM_Q];
  longint unsigned  sq_db[NUM_Q];
  longint unsigned  sq_head[NUM_Q];
  int               sq_cid_next[NUM_Q];

  int ring_page_cq[longint unsigned];

  // Host writes are forbidden while CSTS.RDY is known to be 0
  bit host_wr_forbidden = 1;

  // MSI-X host view
  longint unsigned msix_addr[33];
  bit [31:0]       msix_data[33];
  bit              msix_masked[33];
  longint unsigned msix_mask_time[33];
  int              msix_entries_since[33];
  int              msix_count[33];
  // an entry counted after a fire may ride on that fire's message and fire once more
  bit              msix_may_repeat[33];
  bit              msix_func_mask;
  bit              msix_en = 1;
  longint unsigned msix_block_time;

  // -------------------------------------------------------------------
  // Commands
  // -------------------------------------------------------------------
  class tb_cmd;
    int serial;
    int sqid;
    int cid;
    int opcode;
    bit io;
    longint unsigned sq_abs;
    bit [31:0] dw[16];
    int state;
    bit media;
    bit pre_fail;
    bit [14:0] pre_status;
    bit [14:0] fw_status;
    bit [31:0] exp_dw0;
    bit check_dw0;
    bit status_any;
    int nsid;
    longint unsigned slba;
    int len;
    int off;
    // LBADS at submission and the byte offset of the first block in its 4 KiB unit
    int lbads;
    int uoff;
    longint unsigned pages[$];
    longint unsigned list_pages[$];
    int region;
    bit data_err;
    bit ftl_seen;
    int tag;
    bit ftl_done;
    bit [14:0] ftl_status;
    int next_chunk;
    bit fw_seen;
    bit [31:0] seen_dw3;
    bit [31:0] seen_dw0;
    // identify buffer check
    bit check_identify;
    longint unsigned id_addr;
    // timing marks
    longint unsigned done_cycle;
    longint unsigned last_b_cycle;
    longint unsigned cq_aw_cycle;
    // FTL fails this Write at once with an early done
    bit ftl_fail_early;
    longint unsigned h2m_last_cycle;
    int h2m_beats;
    // cycle of the first ID 2 read seen for one of its chunks, 0 before
    longint unsigned h2m_start_cycle;
    // data bytes in the host buffer when the completion was consumed, kept when a test asks
    byte unsigned seen_data[$];
    // a second status the specification leaves open
    bit alt_ok;
    bit [14:0] alt_status;
  endclass

  tb_cmd cmds[int];
  int key_out[int];
  int next_serial = 1;
  int n_outstanding;
  int n_completed;
  int n_dropped;
  tb_cmd tag_cmd[128];
  bit    tag_busy[128];

  int page_owner[longint unsigned];
  int read_owner[longint unsigned];
  int data_free[$];
  int list_free[$];
  bit region_busy[int];

  // Reference model state of queues and features
  bit ref_sq[NUM_Q];
  bit ref_cq[NUM_Q];
  int ref_sq_cq[NUM_Q];
  bit [31:0] ref_feat[int];

  // Firmware observations shared with the tests
  int  evt_bad_db_q[$];
  int  evt_fatal_q[$];
  int  evt_ftl_proto_q[$];
  int  evt_sq_deleted_q[$];
  int  evt_overflow_count;
  // FTL_PROTOCOL tags predicted for injected FTL faults
  int  exp_proto_q[$];
  int  fw_aer_pending;
  int  aer_serials[$];

  function automatic int key_of(int sqid, int cid);
    return (sqid << 16) | (cid & 'hFFFF);
  endfunction

  // Count the I/O Reads and Writes submitted and not yet consumed
  function automatic int io_rw_outstanding();
    int n;
    n = 0;
    foreach (key_out[k]) begin
      tb_cmd c;
      c = cmds[key_out[k]];
      if (c.io && (c.opcode == 1 || c.opcode == 2)) n++;
    end
    return n;
  endfunction

  function automatic void init_pools();
    data_free.delete();
    list_free.delete();
    for (int i = 0; i < DATA_PAGES; i++) data_free.push_back(i);
    for (int i = 0; i < LIST_PAGES; i++) list_free.push_back(i);
    data_free.shuffle();
    list_free.shuffle();
  endfunction

  function automatic longint unsigned cmd_addr(tb_cmd c, int offset);
    int o;
    o = c.off + offset;
    return c.pages[o >> 12] + (o & 4095);
  endfunction

  function automatic int blk_bytes();
    return 1 << cfg_lbads;
  endfunction

  // Chunks on 4 KiB units: chunk k holds the command bytes that fall in unit u0 + k
  function automatic int cmd_chunks(tb_cmd c);
    if (c.len <= 0) return 0;
    return ((c.uoff + c.len - 1) >> 12) + 1;
  endfunction

  function automatic int chunk_first(tb_cmd c, int k);
    return (k == 0) ? 0 : (k << 12) - c.uoff;
  endfunction

  function automatic int chunk_end(tb_cmd c, int k);
    int e;
    e = ((k + 1) << 12) - c.uoff;
    return (e > c.len) ? c.len : e;
  endfunction

  function automatic int chunk_len(tb_cmd c, int k);
    return chunk_end(c, k) - chunk_first(c, k);
  endfunction

  function automatic int chunk_of_byte(tb_cmd c, int o);
    return (o + c.uoff) >> 12;
  endfunction

  // Classify a queue-admin completion prediction
  function automatic bit [14:0] ref_admin_predict(tb_cmd c);
    int qid;
    int qsize;
    int fid;
    qid = c.dw[10][15:0];
    qsize = c.dw[10][31:16];
    c.exp_dw0 = 0;
    c.check_dw0 = 1;
    case (c.opcode)
      OPC_CRT_CQ: begin
        if (!c.dw[11][0]) return ST_BAD_FIELD;
        if (c.dw[11][31:16] > 32) return ST_BAD_VECTOR;
        if (qid == 0 || qid > 32 || ref_cq[qid]) return ST_BAD_QID;
        if (qsize == 0 || qsize > 1023) return ST_BAD_QSIZE;
        ref_cq[qid] = 1;
        return ST_OK;
      end
      OPC_CRT_SQ: begin
        if (!c.dw[11][0]) return ST_BAD_FIELD;
        if (qid == 0 || qid > 32 || ref_sq[qid]) return ST_BAD_QID;
        if (qsize == 0 || qsize > 1023) return ST_BAD_QSIZE;
        if (c.dw[11][31:16] == 0 || c.dw[11][31:16] > 32 || !ref_cq[c.dw[11][31:16]]) return ST_CQ_INVALID;
        ref_sq[qid] = 1;
        ref_sq_cq[qid] = c.dw[11][31:16];
        return ST_OK;
      end
      OPC_DEL_SQ: begin
        if (qid == 0 || qid > 32 || !ref_sq[qid]) return ST_BAD_QID;
        ref_sq[qid] = 0;
        return ST_OK;
      end
      OPC_DEL_CQ: begin
        if (qid == 0 || qid > 32 || !ref_cq[qid]) return ST_BAD_QID;
        for (int s = 1; s < NUM_Q; s++) if (ref_sq[s] && ref_sq_cq[s] == qid) return ST_BAD_QDELETE;
        ref_cq[qid] = 0;
        return ST_OK;
      end
      OPC_IDENTIFY: begin
        c.check_identify = 1;
        c.id_addr = {c.dw[7], c.dw[6]};
        return ST_OK;
      end
      OPC_SET_FEAT: begin
        fid = c.dw[10][7:0];
        if (fid == 'h07) begin
          c.exp_dw0 = 32'h001F_001F;
          return ST_OK;
        end
        if (fid == 'h08 || fid == 'h0B) begin
          ref_feat[fid] = c.dw[11];
          return ST_OK;
        end
        return ST_BAD_FIELD;
      end
      OPC_GET_FEAT: begin
        fid = c.dw[10][7:0];
        if (fid == 'h07) begin
          c.exp_dw0 = 32'h001F_001F;
          return ST_OK;
        end
        if (fid == 'h08 || fid == 'h0B) begin
          c.exp_dw0 = ref_feat.exists(fid) ? ref_feat[fid] : 32'h0;
          return ST_OK;
        end
        return ST_BAD_FIELD;
      end
      OPC_AER: begin
        c.check_dw0 = 0;
        return ST_OK;
      end
      default: return ST_BAD_OPCODE;
    endcase
  endfunction

  // Identify data pattern written by the firmware model
  function automatic byte unsigned identify_byte(int cns, int nsid, int k);
    return (cns * 37 + nsid * 11 + k * 7 + (k >> 8)) & 'hFF;
  endfunction

  // Check-table prediction of a media command
  function automatic void ref_media_predict(tb_cmd c);
    /*verilator no_inline_task*/
    int fuse;
    int psdt;
    int nlb;
    longint unsigned prp1;
    longint unsigned prp2;
    int npages;
    fuse = c.dw[0][9:8];
    psdt = c.dw[0][15:14];
    c.nsid = c.dw[1];
    prp1 = {c.dw[7], c.dw[6]};
    prp2 = {c.dw[9], c.dw[8]};
    c.slba = {c.dw[11], c.dw[10]};
    nlb = c.dw[12][15:0];
    c.pre_fail = 0;
    c.exp_dw0 = 0;
    c.check_dw0 = 1;
    if (c.opcode == 'h00) c.len = 0;
    else c.len = (nlb + 1) << cfg_lbads;
    c.lbads = cfg_lbads;
    c.uoff = int'(c.slba & ((64'd1 << (12 - cfg_lbads)) - 1)) << cfg_lbads;
    if (fuse != 0 || psdt != 0) begin
      c.pre_fail = 1;
      c.pre_status = ST_BAD_FIELD;
    end else if (!((c.nsid >= 1 && c.nsid <= cfg_nn) || (c.opcode == 'h00 && c.nsid == 32'hFFFF_FFFF))) begin
      c.pre_fail = 1;
      c.pre_status = ST_BAD_NS;
    end else if (c.opcode != 'h00) begin
      npages = (int'(prp1[11:0]) + c.len + 4095) >> 12;
      if (c.len > 131072) begin
        c.pre_fail = 1;
        c.pre_status = ST_BAD_FIELD;
      end else if (prp1[1:0] != 0) begin
        c.pre_fail = 1;
        c.pre_status = ST_PRP_OFFSET;
      end else if (npages == 2 && prp2[11:0] != 0) begin
        c.pre_fail = 1;
        c.pre_status = ST_PRP_OFFSET;
      end else if (npages > 2 && prp2[2:0] != 0) begin
        c.pre_fail = 1;
        c.pre_status = ST_PRP_OFFSET;
      end else if (npages > 2) begin
        // walk the list as the host wrote it
        int remaining;
        longint unsigned ptr;
        longint unsigned entry;
        bit bad;
        bit lerr;
        bad = 0;
        lerr = 0;
        remaining = npages - 1;
        ptr = prp2;
        while (remaining > 0) begin
          if (rd_err_page.exists(ptr >> 12)) lerr = 1;
          entry = {mem_rd32(ptr + 4), mem_rd32(ptr)};
          if (ptr[11:0] == 12'hFF8 && remaining > 1) begin
            ptr = entry;
            cover_hit("prp_list_chained");
          end else begin
            if (ptr[11:0] == 12'hFF8) cover_hit("prp_list_last_slot_is_data");
            if (entry[11:0] != 0) bad = 1;
            remaining--;
            ptr = ptr + 8;
          end
        end
        if (bad) begin
          c.pre_fail = 1;
          c.pre_status = ST_PRP_OFFSET;
        end else if (lerr) begin
          c.pre_fail = 1;
          c.pre_status = ST_XFER_ERR;
        end
      end
    end
    c.media = !c.pre_fail;
    if (c.pre_fail) cover_hit($sformatf("reject_status_%0h", c.pre_status));
    if (c.media && c.opcode != 'h00 && prp1[11:0] != 0) cover_hit("prp1_offset");
    if (c.media && c.len == 131072) cover_hit("length_128k");
    if (c.media && c.opcode != 'h00 && c.uoff != 0) cover_hit("chunk_unit_offset");
    if (c.media && c.opcode != 'h00 && cmd_chunks(c) == 33) cover_hit("chunks_33");
    // data error from injected host errors
    c.data_err = 0;
    if (c.media && c.opcode != 'h00) begin
      for (int i = 0; i < c.pages.size(); i++) begin
        if (c.opcode == 'h01 && rd_err_page.exists(c.pages[i] >> 12)) c.data_err = 1;
        if (c.opcode == 'h02 && wr_err_page.exists(c.pages[i] >> 12)) c.data_err = 1;
      end
    end
  endfunction

  // Register a submitted command with the reference model
  function automatic void ref_submit(tb_cmd c);
    c.state = 1;
    cmds[c.serial] = c;
    key_out[key_of(c.sqid, c.cid)] = c.serial;
    n_outstanding++;
    if (c.media && c.opcode != 'h00 && c.opcode != 'h01) begin
      for (int i = 0; i < c.pages.size(); i++) page_owner[c.pages[i] >> 12] = c.serial;
    end
    if (c.media && c.opcode == 'h01) begin
      for (int i = 0; i < c.pages.size(); i++) read_owner[c.pages[i] >> 12] = c.serial;
    end
  endfunction

  // Free the host resources of a finished command
  function automatic void ref_release(tb_cmd c);
    for (int i = 0; i < c.pages.size(); i++) begin
      longint unsigned pg;
      pg = c.pages[i] >> 12;
      if (page_owner.exists(pg) && page_owner[pg] == c.serial) page_owner.delete(pg);
      if (read_owner.exists(pg) && read_owner[pg] == c.serial) read_owner.delete(pg);
      if (pg >= (DATA_BASE >> 12) && pg < (DATA_BASE >> 12) + DATA_PAGES) data_free.push_back(int'(pg - (DATA_BASE >> 12)));
    end
    for (int i = 0; i < c.list_pages.size(); i++) list_free.push_back(int'((c.list_pages[i] >> 12) - (LIST_BASE >> 12)));
    if (c.region >= 0 && region_busy.exists(c.region)) region_busy.delete(c.region);
    c.pages.delete();
    c.list_pages.delete();
  endfunction

  // -------------------------------------------------------------------
  // Write monitor: every host write beat lands here in arrival order
  // -------------------------------------------------------------------
  function automatic void mon_cq_entry(int qid, longint unsigned addr, bit [127:0] entry, longint unsigned first_cycle);
    int slot;
    int exp_slot;
    bit exp_p;
    int sqid;
    int cid;
    int key;
    tb_cmd c;
    slot = int'((addr - cq_base[qid]) >> 4);
    exp_slot = int'(cq_wr[qid] % cq_size[qid]);
    exp_p = ((cq_wr[qid] / cq_size[qid]) % 2) == 0;
    check(slot == exp_slot, $sformatf("CQ%0d entry written to slot %0d, expected next slot %0d", qid, slot, exp_slot));
    check(cq_wr[qid] + 1 - cq_rel[qid] <= cq_size[qid] - 1,
          $sformatf("CQ%0d write to a slot the host has not released (written %0d, released %0d, size %0d)",
                    qid, cq_wr[qid], cq_rel[qid], cq_size[qid]));
    check(entry[112] == exp_p, $sformatf("CQ%0d slot %0d phase %0d, pass parity needs %0d", qid, slot, entry[112], exp_p));
    check(entry[63:32] == 0, $sformatf("CQ%0d slot %0d DW1 not zero", qid, slot));
    sqid = entry[95:80];
    cid = entry[111:96];
    key = key_of(sqid, cid);
    if (!key_out.exists(key)) begin
      fail($sformatf("CQ%0d completion for SQ%0d CID %0d that is not outstanding", qid, sqid, cid));
    end else begin
      c = cmds[key_out[key]];
      check(c.state == 1, $sformatf("CQ%0d second completion for SQ%0d CID %0d", qid, sqid, cid));
      check(sq_cqid[sqid] == qid, $sformatf("completion of SQ%0d on CQ%0d, SQ maps to CQ%0d", sqid, qid, sq_cqid[sqid]));
      // Place SQHD after the host's known head, which is never a full ring behind the doorbell, because the
      // command's own slot may already have been refilled
      if (sq_size[sqid] > 0) begin
        int n;
        longint unsigned head;
        n = sq_size[sqid];
        head = sq_head[sqid] + (int'(entry[79:64]) + n - int'(sq_head[sqid] % n)) % n;
        check(head <= sq_db[sqid] && head > c.sq_abs,
              $sformatf("CQ%0d entry of SQ%0d CID %0d at slot %0d carries SQHD %0d, which does not cover it (doorbell %0d)",
                        qid, sqid, cid, c.sq_abs % n, entry[79:64], sq_db[sqid] % n));
      end
      c.state = 2;
      c.cq_aw_cycle = first_cycle;
    end
    if (cq_wr[qid] + 1 - cq_rel[qid] == cq_size[qid] - 1) cover_hit("cq_filled");
    if (cq_wr[qid] > 0 && slot == 0) cover_hit("cq_wrap");
    if (cq_wr[qid] / cq_size[qid] >= 2) cover_hit("cq_third_pass");
    cq_wr[qid]++;
    if (cq_ien[qid]) msix_entries_since[cq_vec[qid]]++;
  endfunction

  function automatic void mon_msix(longint unsigned addr, bit [31:0] data, longint unsigned first_cycle);
    int v;
    v = -1;
    for (int i = 0; i < 33; i++) if (msix_addr[i] == {addr[63:2], 2'b00}) v = i;
    if (v < 0) begin
      fail($sformatf("MSI-X write to 0x%0h matches no vector", addr));
      return;
    end
    msix_count[v]++;
    cover_hit("msix_message");
    if (msix_entries_since[v] > 1) cover_hit("msix_covers_several");
    check(data == msix_data[v], $sformatf("MSI-X vector %0d data 0x%0h, table holds 0x%0h", v, data, msix_data[v]));
    check(!(msix_masked[v] && first_cycle > msix_mask_time[v]), $sformatf("MSI-X vector %0d sent while masked", v));
    check(!((msix_func_mask || !msix_en) && first_cycle > msix_block_time + 2),
          $sformatf("MSI-X vector %0d sent while function masked or disabled", v));
    check(msix_entries_since[v] > 0 || msix_may_repeat[v],
          $sformatf("MSI-X vector %0d message with no entry written since its last two messages", v));
    msix_may_repeat[v] = msix_entries_since[v] > 0;
    msix_entries_since[v] = 0;
  endfunction

  function automatic void mon_data(longint unsigned addr, int nbytes);
    longint unsigned pg;
    tb_cmd c;
    int o;
    bit in_range;
    pg = addr >> 12;
    if (!page_owner.exists(pg)) begin
      fail($sformatf("host data write to 0x%0h, a page owned by no Read", addr));
      return;
    end
    c = cmds[page_owner[pg]];
    check(c.state == 1, $sformatf("data write to 0x%0h for SQ%0d CID %0d after its completion entry", addr, c.sqid, c.cid));
    // byte must lie inside the command's own range of that page
    in_range = 0;
    for (int i = 0; i < c.pages.size(); i++) begin
      if ((c.pages[i] >> 12) == pg) begin
        int lo;
        int hi;
        lo = (i == 0) ? c.off : 0;
        hi = ((c.off + c.len) - (i << 12));
        if (hi > 4096) hi = 4096;
        o = int'(addr & 4095);
        if (o >= lo && o + nbytes <= hi) in_range = 1;
      end
    end
    check(in_range, $sformatf("data write 0x%0h+%0d outside the PRP range of SQ%0d CID %0d", addr, nbytes, c.sqid, c.cid));
  endfunction

  // Every Read byte written must be the media byte at its offset in the command
  function automatic void mon_data_content(longint unsigned addr, int nbytes, bit [255:0] data);
    longint unsigned pg;
    tb_cmd c;
    int bad;
    pg = addr >> 12;
    if (!page_owner.exists(pg)) return;
    c = cmds[page_owner[pg]];
    bad = 0;
    for (int i = 0; i < c.pages.size(); i++) begin
      if ((c.pages[i] >> 12) == pg) begin
        for (int k = 0; k < nbytes; k++) begin
          int o;
          o = (i << 12) + int'((addr + k) & 4095) - c.off;
          if (o >= 0 && o < c.len && data[8 * ((addr + k) & 31) +: 8] != media_rd8(c.nsid, c.slba * blk_bytes() + o)) bad++;
        end
      end
    end
    check(bad == 0, $sformatf("data write 0x%0h+%0d for SQ%0d CID %0d: %0d bytes differ from the media", addr, nbytes,
                              c.sqid, c.cid, bad));
  endfunction

  function automatic void mon_write_beat(longint unsigned addr, int len, bit [255:0] data, bit [31:0] strb,
                                         longint unsigned first_cycle);
    longint unsigned pg;
    pg = addr >> 12;
    if (host_wr_forbidden) fail($sformatf("host write to 0x%0h while CSTS.RDY is 0", addr));
    if (ring_page_cq.exists(pg)) begin
      int q;
      q = ring_page_cq[pg];
      check(len == 0, $sformatf("CQ write burst of %0d beats", len + 1));
      check(addr[3:0] == 0, "CQ entry address not 16-byte aligned");
      check(strb == (addr[4] ? 32'hFFFF_0000 : 32'h0000_FFFF), $sformatf("CQ entry strobe 0x%0h at 0x%0h", strb, addr));
      if (!cq_live[q]) fail($sformatf("CQ entry written to deleted CQ%0d", q));
      else mon_cq_entry(q, addr, addr[4] ? data[255:128] : data[127:0], first_cycle);
    end else if ((addr >> 12) == (MSIX_BASE >> 12)) begin
      check(len == 0, "MSI-X burst longer than one beat");
      check(strb == (32'hF << (4 * addr[4:2])), $sformatf("MSI-X strobe 0x%0h at 0x%0h", strb, addr));
      mon_msix(addr, data[32 * addr[4:2] +: 32], first_cycle);
    end else begin
      // walk strobed runs
      int i;
      i = 0;
      while (i < 32) begin
        if (strb[i]) begin
          int j;
          j = i;
          while (j < 32 && strb[j]) j++;
          mon_data({addr[63:5], 5'd0} + i, j - i);
          if (mon_read_content) mon_data_content({addr[63:5], 5'd0} + i, j - i, data);
          i = j;
        end else begin
          i++;
        end
      end
    end
  endfunction

  // Every host read must stay inside what the host handed over
  function automatic void mon_read(int id, longint unsigned addr, int len);
    longint unsigned first;
    longint unsigned last;
    bit ok;
    first = addr;
    last = {addr[63:5], 5'd0} + (len + 1) * 32 - 1;
    ok = 0;
    if (id == 0) begin
      for (int q = 0; q < NUM_Q; q++) begin
        if (sq_size[q] > 0 && first >= sq_base[q] && last < sq_base[q] + sq_size[q] * 64 && (first - sq_base[q]) % 64 == 0) begin
          int slot;
          bit in_window;
          ok = 1;
          // every slot read must be doorbelled and not yet reported consumed
          slot = int'((first - sq_base[q]) >> 6);
          in_window = 1;
          for (int k = 0; k < (len + 1) / 2; k++) begin
            longint unsigned r;
            r = (slot + k) % sq_size[q];
            if (((r + sq_size[q] - (sq_head[q] % sq_size[q])) % sq_size[q]) >= sq_db[q] - sq_head[q]) in_window = 0;
          end
          check(in_window, $sformatf("SQ%0d fetch of slots %0d..%0d outside the doorbelled range (head %0d, doorbell %0d)",
                                  q, slot, slot + (len + 1) / 2 - 1, sq_head[q], sq_db[q]));
        end
      end
      check(ok, $sformatf("SQ fetch read 0x%0h of %0d beats outside every SQ ring", addr, len + 1));
    end else if (id == 1) begin
      ok = first >= LIST_BASE && last < LIST_BASE + longint'(LIST_PAGES) * 4096;
      check(ok, $sformatf("PRP list read 0x%0h outside the list pages", addr));
    end else if (id == 2) begin
      longint unsigned pg;
      pg = first >> 12;
      if (!read_owner.exists(pg)) begin
        fail($sformatf("data read 0x%0h from a page of no outstanding Write", addr));
      end else begin
        tb_cmd c;
        c = cmds[read_owner[pg]];
        check(c.state == 1, $sformatf("data read 0x%0h for SQ%0d CID %0d after its completion entry", addr, c.sqid, c.cid));
        for (int i = 0; i < c.pages.size(); i++) begin
          if ((c.pages[i] >> 12) == pg) begin
            int lo;
            int hi;
            lo = (i == 0) ? c.off : 0;
            hi = (c.off + c.len) - (i << 12);
            if (hi > 4096) hi = 4096;
            // whole beats may be read around the range
            if (int'(first & 4095) >= (lo & ~31) && int'(last & 4095) < ((hi + 31) & ~31)) ok = 1;
          end
        end
        check(ok, $sformatf("data read 0x%0h of %0d beats outside the PRP range of SQ%0d CID %0d", addr, len + 1, c.sqid, c.cid));
      end
    end
  endfunction

  // -------------------------------------------------------------------
  // FTL observations
  // -------------------------------------------------------------------
  function automatic tb_cmd ref_media_cmd(int tag, int opcode, int nsid, longint unsigned slba, bit [31:0] cdw12,
                                          bit [31:0] cdw13, bit [31:0] cdw14, bit [31:0] cdw15, int len);
    tb_cmd c;
    if (!cmds.exists(int'(cdw14))) begin
      fail($sformatf("media command tag %0d carries CDW14 0x%0h, no such command", tag, cdw14));
      return null;
    end
    c = cmds[int'(cdw14)];
    check(c.media && c.io, $sformatf("media command for SQ%0d CID %0d that must not reach the FTL", c.sqid, c.cid));
    check(!c.ftl_seen, $sformatf("second media command for SQ%0d CID %0d", c.sqid, c.cid));
    check(c.state == 1, $sformatf("media command for SQ%0d CID %0d not outstanding", c.sqid, c.cid));
    check(opcode == c.opcode, $sformatf("media opcode %0h, host wrote %0h", opcode, c.opcode));
    check(nsid == c.nsid, $sformatf("media NSID %0d, host wrote %0d", nsid, c.nsid));
    check(slba == c.slba, "media SLBA differs from CDW10/11");
    check(cdw12 == c.dw[12] && cdw13 == c.dw[13] && cdw15 == c.dw[15], "media CDW12/13/15 differ");
    check(len == c.len, $sformatf("media length %0d, expected %0d", len, c.len));
    check(!tag_busy[tag], $sformatf("media tag %0d reused while busy", tag));
    tag_busy[tag] = 1;
    tag_cmd[tag] = c;
    c.ftl_seen = 1;
    c.tag = tag;
    c.next_chunk = 0;
    return c;
  endfunction

endpackage
