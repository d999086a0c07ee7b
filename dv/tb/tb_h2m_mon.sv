// Write data stream monitor
module tb_h2m_mon (
    input logic         clk,
    input logic         rst,
    input logic         cmd_valid,
    input logic         cmd_ready,
    input logic [6:0]   cmd_tag,
    input logic [7:0]   cmd_opcode,
    input logic [31:0]  cmd_cdw14,
    input logic [1:0]   axi_arid,
    input logic [63:0]  axi_araddr,
    input logic [7:0]   axi_arlen,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [1:0]   axi_rid,
    input logic [1:0]   axi_rresp,
    input logic         axi_rlast,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic         h2m_tvalid,
    input logic         h2m_tready,
    input logic [255:0] h2m_tdata,
    input logic [6:0]   h2m_tid,
    input logic [6:0]   h2m_tuser,
    input logic         h2m_tlast,
    input logic         h2m_credit,
    input logic [13:0]  bar0_awaddr,
    input logic         bar0_awvalid,
    input logic         bar0_awready,
    input logic [31:0]  bar0_wdata,
    input logic [3:0]   bar0_wstrb,
    input logic         bar0_wvalid,
    input logic         bar0_wready
);
  import tb_pkg::*;

  typedef struct {
    int serial;
    longint unsigned addr;
    int len;
    int beat;
  } data_read_t;

  // set by a test that must see filler
  bit require_filler;

  // Host reads seen on ID 2, by command serial and 32-byte host address
  bit issued[int][longint unsigned];
  bit read_error[int][longint unsigned];
  data_read_t read_q[$];

  int tag_serial[128];

  // Chunk starts on ID 2, the highest chunk started per Write, and the credits granted since rst
  int started_chunk[int];
  int n_chunk_starts;
  longint unsigned n_credits;
  longint unsigned n_starts_since_rst;

  // Packet in progress
  bit active;
  int pkt_tag;
  int pkt_chunk;
  int pkt_beat;
  int pkt_serial;
  int pkt_host;
  int pkt_filler;
  int pkt_filler_early;
  int pkt_error;
  int pkt_bad_host;
  int pkt_bad_filler;
  int pkt_orphan;

  // Controller reset seen on BAR0
  bit bar0_aw_seen;
  bit bar0_w_seen;
  bit [13:0] bar0_addr;
  bit [31:0] bar0_data;
  bit [3:0] bar0_strb;
  bit cc_en;
  bit in_reset;

  int n_packets;
  int n_flagged;
  int n_filler_packets;
  longint unsigned n_host_bytes;
  longint unsigned n_filler_bytes;
  longint unsigned n_error_bytes;

  function automatic void clear_all();
    issued.delete();
    read_error.delete();
    read_q.delete();
    for (int t = 0; t < 128; t++) tag_serial[t] = -1;
    started_chunk.delete();
    n_credits = 0;
    n_starts_since_rst = 0;
    active = 0;
    bar0_aw_seen = 0;
    bar0_w_seen = 0;
    cc_en = 0;
    in_reset = 0;
    cc_en_cleared = 0;
  endfunction

  // Check a chunk start against the credits granted before this cycle. A start is seen at its first beat of its
  // own, which can be a read after its first, so the count of starts can lag but never lead.
  function automatic void chunk_start(int serial, int chunk);
    tb_cmd c;
    c = cmds[serial];
    n_chunk_starts++;
    n_starts_since_rst++;
    check(n_starts_since_rst <= n_credits,
          $sformatf("H2M host reads of SQ%0d CID %0d chunk %0d started with %0d chunks started and %0d credits granted since rst",
                    c.sqid, c.cid, chunk, n_starts_since_rst, n_credits));
    started_chunk[serial] = chunk;
    if (c.h2m_start_cycle == 0) c.h2m_start_cycle = cycle;
  endfunction

  // Find chunk starts. A beat holding bytes of two chunks names neither, so a chunk starts at its first beat of its own.
  function automatic void find_chunk_starts(int serial, longint unsigned addr, int len);
    tb_cmd c;
    int page;
    if (serial < 0 || !cmds.exists(serial)) return;
    c = cmds[serial];
    page = -1;
    for (int i = 0; i < c.pages.size(); i++) if ((c.pages[i] >> 12) == (addr >> 12)) page = i;
    if (page < 0) return;
    for (int b = 0; b <= len; b++) begin
      int lo;
      int hi;
      lo = page * 4096 + int'((addr + 32 * b) & 4095) - c.off;
      hi = lo + 31;
      if (lo < 0) lo = 0;
      if (hi > c.len - 1) hi = c.len - 1;
      if (lo <= hi && chunk_of_byte(c, lo) == chunk_of_byte(c, hi) &&
          (!started_chunk.exists(serial) || chunk_of_byte(c, lo) > started_chunk[serial]))
        chunk_start(serial, chunk_of_byte(c, lo));
    end
  endfunction

  // Mark every host beat of a data read against the Write that owns its page
  function automatic void read_issued(longint unsigned addr, int len);
    data_read_t r;
    longint unsigned pg;
    pg = addr >> 12;
    r.serial = read_owner.exists(pg) ? read_owner[pg] : -1;
    r.addr = {addr[63:5], 5'd0};
    r.len = len;
    r.beat = 0;
    read_q.push_back(r);
    if (r.serial >= 0) for (int b = 0; b <= len; b++) issued[r.serial][r.addr + 32 * b] = 1;
    find_chunk_starts(r.serial, r.addr, len);
  endfunction

  function automatic void read_beat(bit [1:0] resp, bit last);
    if (read_q.size() == 0) return;
    if (resp != 2'b00 && read_q[0].serial >= 0) read_error[read_q[0].serial][read_q[0].addr + 32 * read_q[0].beat] = 1;
    read_q[0].beat++;
    if (last) void'(read_q.pop_front());
  endfunction

  // Compare one H2M beat with host memory and the reads issued so far
  function automatic void check_beat(bit [255:0] data);
    tb_cmd c;
    if (pkt_serial < 0 || !cmds.exists(pkt_serial)) begin
      pkt_orphan++;
      return;
    end
    c = cmds[pkt_serial];
    if (c.pages.size() == 0) begin
      pkt_orphan++;
      return;
    end
    for (int i = 0; i < 32; i++) begin
      int o;
      longint unsigned a;
      longint unsigned beat_addr;
      byte unsigned b;
      o = chunk_first(c, pkt_chunk) + pkt_beat * 32 + i;
      if (pkt_chunk >= cmd_chunks(c) || o >= chunk_end(c, pkt_chunk)) continue;
      a = cmd_addr(c, o);
      beat_addr = {a[63:5], 5'd0};
      b = data[8*i +: 8];
      if (!(issued.exists(pkt_serial) && issued[pkt_serial].exists(beat_addr))) begin
        pkt_filler++;
        if (!in_reset) pkt_filler_early++;
        if (b != 0) pkt_bad_filler++;
      end else if (read_error.exists(pkt_serial) && read_error[pkt_serial].exists(beat_addr)) begin
        pkt_error++;
      end else begin
        pkt_host++;
        if (b != mem_rd8(a)) pkt_bad_host++;
      end
    end
  endfunction

  function automatic void packet_end(bit flag);
    string name;
    name = $sformatf("H2M tag %0d chunk %0d", pkt_tag, pkt_chunk);
    n_packets++;
    n_host_bytes += pkt_host;
    n_filler_bytes += pkt_filler;
    n_error_bytes += pkt_error;
    if (flag) n_flagged++;
    if (pkt_filler > 0) n_filler_packets++;
    check(pkt_orphan == 0, $sformatf("%s: %0d beats name no Write the host has outstanding", name, pkt_orphan));
    check(pkt_filler_early == 0,
          $sformatf("%s: %0d bytes sent with no host read issued, outside a controller reset", name, pkt_filler_early));
    check(pkt_filler == 0 || flag, $sformatf("%s: %0d filler bytes but tuser[6] clear", name, pkt_filler));
    check(pkt_bad_filler == 0, $sformatf("%s: %0d of %0d bytes with no host read issued are not zero", name, pkt_bad_filler, pkt_filler));
    // a chunk flagged only for a read error carries no byte rule besides the flag
    if (pkt_error == 0 || pkt_filler > 0)
      check(pkt_bad_host == 0, $sformatf("%s: %0d of %0d bytes read from the host differ from host memory%s", name, pkt_bad_host,
                                         pkt_host, flag ? " (flagged chunk)" : ""));
    if (pkt_filler > 0) cover_hit("h2m_filler_chunk");
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
    end else begin
      // media commands name the command behind each tag
      if (cmd_valid && cmd_ready) tag_serial[cmd_tag] = (cmd_opcode == 8'h01) ? int'(cmd_cdw14) : -1;

      // data reads and their responses; a start may use only credits granted before this cycle
      if (axi_arvalid && axi_arready && axi_arid == 2'd2) read_issued(axi_araddr, axi_arlen);
      if (axi_rvalid && axi_rready && axi_rid == 2'd2) read_beat(axi_rresp, axi_rlast);
      if (h2m_credit) n_credits++;

      // CC.EN writes bound the controller reset
      if (bar0_awvalid && bar0_awready) begin
        bar0_aw_seen = 1;
        bar0_addr = bar0_awaddr;
      end
      if (bar0_wvalid && bar0_wready) begin
        bar0_w_seen = 1;
        bar0_data = bar0_wdata;
        bar0_strb = bar0_wstrb;
      end
      if (bar0_aw_seen && bar0_w_seen) begin
        bar0_aw_seen = 0;
        bar0_w_seen = 0;
        if (bar0_addr == REG_CC[13:0] && bar0_strb == 4'hF) begin
          if (cc_en && !bar0_data[0]) in_reset = 1;
          if (!cc_en && bar0_data[0]) in_reset = 0;
          cc_en = bar0_data[0];
          cc_en_cleared = in_reset;
        end
      end

      // write data packets
      if (h2m_tvalid && h2m_tready) begin
        if (!active) begin
          active = 1;
          pkt_tag = h2m_tid;
          pkt_chunk = h2m_tuser[5:0];
          pkt_beat = 0;
          pkt_serial = tag_serial[h2m_tid];
          pkt_host = 0;
          pkt_filler = 0;
          pkt_filler_early = 0;
          pkt_error = 0;
          pkt_bad_host = 0;
          pkt_bad_filler = 0;
          pkt_orphan = 0;
        end
        check_beat(h2m_tdata);
        pkt_beat++;
        if (h2m_tlast) begin
          packet_end(h2m_tuser[6]);
          active = 0;
        end
      end
    end
  end

  function automatic void final_report();
    $display("H2M monitor: %0d packets, %0d flagged, %0d with filler; %0d host bytes, %0d filler bytes, %0d bytes of failed reads; %0d chunk starts, %0d credits since rst",
             n_packets, n_flagged, n_filler_packets, n_host_bytes, n_filler_bytes, n_error_bytes, n_chunk_starts, n_credits);
    if (require_filler) check(n_filler_bytes > 0, "no H2M chunk was finished with filler in this test");
  endfunction

endmodule
