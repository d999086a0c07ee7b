// FTL testbench shared state and reference model
`include "rnv_ftl_defs.vh"

package tb_ftl_pkg;

  // -------------------------------------------------------------------
  // Scoreboard
  // -------------------------------------------------------------------
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_fail_printed;
  longint unsigned cycle;
  int verbose;
  int fail_print_limit = 60;

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail_printed < fail_print_limit) begin
        $display("[%0d] CHECK FAILED: %s", cycle, what);
        n_fail_printed++;
      end
    end
  endfunction

  function automatic void fail(string what);
    check(0, what);
  endfunction

  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  // Measured figures, printed at the end of a test with their verdicts
  string figure_lines[$];

  function automatic void figure(string name, real value, real limit, bit upper, string unit);
    bit ok;
    ok = upper ? (value <= limit) : (value >= limit);
    check(ok, $sformatf("%s is %0.2f %s, target %s %0.2f", name, value, unit, upper ? "at most" : "at least", limit));
    figure_lines.push_back($sformatf("%s: %0.2f %s, target %s %0.2f, %s", name, value, unit,
                                     upper ? "<=" : ">=", limit, ok ? "met" : "MISSED"));
  endfunction

  function automatic void figure_info(string name, real value, string unit);
    figure_lines.push_back($sformatf("%s: %0.2f %s", name, value, unit));
  endfunction

  // -------------------------------------------------------------------
  // Status codes, {DNR, M, CRD, SCT, SC}
  // -------------------------------------------------------------------
  localparam bit [14:0] ST_OK          = `RNV_FTL_ST_SUCCESS;
  localparam bit [14:0] ST_INTERNAL    = `RNV_FTL_ST_INTERNAL;
  localparam bit [14:0] ST_BAD_NS      = `RNV_FTL_ST_INVALID_NS;
  localparam bit [14:0] ST_LBA_RANGE   = `RNV_FTL_ST_LBA_RANGE;
  localparam bit [14:0] ST_WRITE_FAULT = `RNV_FTL_ST_WRITE_FAULT;
  localparam bit [14:0] ST_READ_ERR    = `RNV_FTL_ST_UNRECOVERED;

  localparam bit [14:0] ST_BAD_OPCODE  = 15'h4001;

  // Firmware registers
  localparam int REG_CTRL        = 'h000;
  localparam int REG_STATUS      = 'h004;
  localparam int REG_IRQ_STATUS  = 'h008;
  localparam int REG_IRQ_ENABLE  = 'h00C;
  localparam int REG_NS_CFG      = 'h010;
  localparam int REG_CAPACITY    = 'h014;
  localparam int REG_GEOMETRY    = 'h018;
  localparam int REG_GC_WM0      = 'h01C;
  localparam int REG_GC_WM1      = 'h020;
  localparam int REG_GC_CFG      = 'h024;
  localparam int REG_IDLE_TIME   = 'h028;
  localparam int REG_DIR_BASE    = 'h030;
  localparam int REG_FTAB_BASE   = 'h038;
  localparam int REG_FRAME_BASE  = 'h040;
  localparam int REG_FRAMES      = 'h048;
  localparam int REG_SEQ         = 'h050;
  localparam int REG_SB_SEL      = 'h060;
  localparam int REG_SB_ENTRY_LO = 'h064;
  localparam int REG_SB_ENTRY_HI = 'h068;
  localparam int REG_FREE_PUSH   = 'h06C;
  localparam int REG_FREE_COUNT  = 'h070;
  localparam int REG_GCOP_TARGET = 'h0A8;
  localparam int REG_GCOP_CMD    = 'h0B4;
  localparam int REG_GCOP_STATUS = 'h0B8;
  localparam int REG_FLUSH_ALL   = 'h0C8;
  localparam int REG_CNT_HOST_RD = 'h100;
  localparam int REG_CNT_HOST_WR = 'h108;
  localparam int REG_CNT_GC      = 'h110;
  localparam int REG_CNT_MAP     = 'h118;
  localparam int REG_CNT_ERASES  = 'h120;
  localparam int REG_EVT_HEAD    = 'h180;
  localparam int REG_EVT_VALUE   = 'h184;
  localparam int REG_EVT_POP     = 'h188;

  localparam bit [31:0] STATUS_ENABLED    = 32'h01;
  localparam bit [31:0] STATUS_PAUSED     = 32'h02;
  localparam bit [31:0] STATUS_IDLE       = 32'h04;
  localparam bit [31:0] STATUS_FATAL      = 32'h08;
  localparam bit [31:0] STATUS_READ_ONLY  = 32'h10;
  localparam bit [31:0] STATUS_GC_ACTIVE  = 32'h20;
  localparam bit [31:0] STATUS_FLUSH_BUSY = 32'h40;

  localparam int SBST_FREE = 0;
  localparam int SBST_OPEN = 1;
  localparam int SBST_CLOSED = 2;
  localparam int SBST_VICTIM = 3;
  localparam int SBST_PARKED = 4;
  localparam int SBST_FIRMWARE = 5;
  localparam int SBST_RETIRED = 6;

  localparam int GCOP_RELOCATE = 1;

  localparam int OPC_FLUSH = 8'h00;
  localparam int OPC_WRITE = 8'h01;
  localparam int OPC_READ  = 8'h02;

  // -------------------------------------------------------------------
  // Geometry and configuration, set by each test before bring-up
  // -------------------------------------------------------------------
  localparam int UNITS_PER_PAGE = 4;
  localparam int UNIT_BYTES = 4096;
  localparam int BEATS_PER_UNIT = 128;
  localparam int MAP_ENTRIES_PER_SEGMENT = 1024;

  int cfg_lbads = 9;
  int cfg_dies = 8;
  int cfg_superblocks = 32;
  int cfg_pages = 8;
  // logical units the host may address
  int cfg_capacity_units = 2048;
  int cfg_frames = 8;
  int cfg_wm_start = 6;
  int cfg_wm_stop = 8;
  int cfg_wm_urgent = 4;
  // one superblock for a victim's relocation, one held for the map stream, one spare
  int cfg_wm_reserve = 3;
  int cfg_bucket_shift = 3;
  int cfg_idle_timer = 2000;
  longint unsigned cfg_seq_start = 1;
  // superblocks firmware keeps for itself and never hands to the FTL
  int cfg_fw_superblocks = 0;
  // superblocks loaded as map superblocks at bring-up
  int cfg_map_superblocks = 2;
  bit factory_bad[int];

  // Map memory placement chosen by the firmware model
  longint unsigned cfg_dir_base = 64'h0000_0000_0010_0000;
  longint unsigned cfg_frame_base = 64'h0000_0000_0100_0000;
  longint unsigned cfg_ftab_base = 64'h0000_0000_0020_0000;
  longint unsigned cfg_raw_base = 64'h0000_0000_0080_0000;

  function automatic int sectors_per_unit();
    return 1 << (12 - cfg_lbads);
  endfunction

  function automatic longint unsigned capacity_lbas();
    return longint'(cfg_capacity_units) << (12 - cfg_lbads);
  endfunction

  function automatic bit die_bad(int die, int sb);
    return factory_bad.exists((sb << 4) | die);
  endfunction

  function automatic int good_dies(int sb);
    int n;
    n = 0;
    for (int d = 0; d < cfg_dies; d++) if (!die_bad(d, sb)) n++;
    return n;
  endfunction

  function automatic int sb_capacity_units(int sb);
    return good_dies(sb) * cfg_pages * UNITS_PER_PAGE;
  endfunction

  // -------------------------------------------------------------------
  // Traffic knobs, percent of cycles ready or valid
  // -------------------------------------------------------------------
  int bp_m2h_ready = 80;
  int bp_done_ready = 70;
  int bp_h2m_valid = 85;
  int bp_cmd_valid = 70;
  int bp_map_ar = 80;
  int bp_map_aw = 80;
  int bp_map_w = 85;
  int bp_map_r = 85;
  int bp_fcmd_ready = 80;
  int bp_fprog_ready = 85;
  int bp_fread_valid = 90;
  int bp_fdone_valid = 90;
  int map_lat_min = 20;
  int map_lat_max = 120;
  int map_wr_lat_max = 60;
  // a read may take its data before an earlier write of another ID lands
  bit map_read_early = 1;
  // a read may take its data before any earlier write that has no B response yet
  bit map_read_any_id = 0;
  // B responses of different IDs may pass each other
  bit map_b_any_order = 0;
  int flash_t_read_min = 60;
  int flash_t_read_max = 200;
  int flash_t_prog_min = 300;
  int flash_t_prog_max = 900;
  int flash_t_erase_min = 800;
  int flash_t_erase_max = 2000;
  // Longest run of low cycles inside a stream packet: tvalid on M2H, tready on H2M
  localparam int STREAM_GAP_MAX = 16;

  // -------------------------------------------------------------------
  // Data pattern: every 512-byte sector is written with a token, and its
  // bytes follow from the token and the sector number. Token 0 is zeros.
  // -------------------------------------------------------------------
  int unsigned next_token = 1;

  function automatic bit [63:0] pattern_word(int unsigned token, longint unsigned sector, int word);
    bit [63:0] x;
    if (token == 0) return 64'h0;
    x = {token, 32'h0} ^ (sector * 64'h9E37_79B9_7F4A_7C15) ^ (longint'(word) << 52) ^ 64'h2545_F491_4F6C_DD1D;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  // Beat b of a 512-byte sector holds words 4b to 4b + 3
  function automatic bit [255:0] pattern_beat(int unsigned token, longint unsigned sector, int beat);
    bit [255:0] v;
    for (int w = 0; w < 4; w++) v[64*w +: 64] = pattern_word(token, sector, 4 * beat + w);
    return v;
  endfunction

  // -------------------------------------------------------------------
  // Logical disk: per 512-byte sector, the Writes that a Read may still
  // return. Events number every command acceptance and done.
  // -------------------------------------------------------------------
  typedef struct {
    int unsigned token;
    longint unsigned start_ev;
    longint unsigned end_ev;
    bit ok;
  } wr_hist_t;

  localparam longint unsigned EV_OPEN = 64'hFFFF_FFFF_FFFF_FFFF;

  longint unsigned ev_now = 1;
  wr_hist_t disk[longint unsigned][$];
  // start events of the Reads in flight, by serial
  longint unsigned reads_open[int];

  function automatic longint unsigned next_event();
    ev_now++;
    return ev_now;
  endfunction

  function automatic void disk_touch(longint unsigned sector);
    wr_hist_t h;
    if (disk.exists(sector)) return;
    h.token = 0;
    h.start_ev = 0;
    h.end_ev = 0;
    h.ok = 1;
    disk[sector].push_back(h);
  endfunction

  function automatic longint unsigned oldest_read_start();
    longint unsigned oldest;
    oldest = ev_now;
    foreach (reads_open[k]) if (reads_open[k] < oldest) oldest = reads_open[k];
    return oldest;
  endfunction

  function automatic void disk_write_start(longint unsigned sector, int unsigned token, longint unsigned ev);
    wr_hist_t h;
    disk_touch(sector);
    h.token = token;
    h.start_ev = ev;
    h.end_ev = EV_OPEN;
    h.ok = 1;
    disk[sector].push_back(h);
  endfunction

  // Close a Write on one sector and drop entries no open Read can still see
  function automatic void disk_write_end(longint unsigned sector, int unsigned token, longint unsigned ev, bit ok,
                                         longint unsigned horizon);
    int n;
    if (!disk.exists(sector)) return;
    n = disk[sector].size();
    for (int i = 0; i < n; i++) begin
      if (disk[sector][i].token == token && disk[sector][i].end_ev == EV_OPEN) begin
        disk[sector][i].end_ev = ev;
        disk[sector][i].ok = ok;
      end
    end
    for (int i = disk[sector].size() - 1; i >= 0; i--) begin
      if (entry_superseded(sector, i, horizon)) disk[sector].delete(i);
    end
  endfunction

  // An entry is dead for a Read that started at or after ev when a good Write
  // started after the entry ended and finished before ev
  function automatic bit entry_superseded(longint unsigned sector, int i, longint unsigned ev);
    wr_hist_t e;
    e = disk[sector][i];
    if (e.end_ev == EV_OPEN) return 0;
    for (int j = 0; j < disk[sector].size(); j++) begin
      if (j != i && disk[sector][j].ok && disk[sector][j].start_ev > e.end_ev && disk[sector][j].end_ev < ev)
        return 1;
    end
    return 0;
  endfunction

  // Tokens a Read that started at read_ev may return for the sector now
  function automatic void disk_allowed(longint unsigned sector, longint unsigned read_ev, ref int unsigned tokens[$]);
    tokens.delete();
    if (!disk.exists(sector)) begin
      tokens.push_back(0);
      return;
    end
    for (int i = 0; i < disk[sector].size(); i++) begin
      if (!entry_superseded(sector, i, read_ev)) tokens.push_back(disk[sector][i].token);
    end
  endfunction

  function automatic bit disk_has(longint unsigned sector, int unsigned token);
    if (!disk.exists(sector)) return token == 0;
    for (int i = 0; i < disk[sector].size(); i++) if (disk[sector][i].token == token) return 1;
    return 0;
  endfunction

  // Settle a sector to the one token seen at a quiesce point
  function automatic void disk_settle(longint unsigned sector, int unsigned token);
    wr_hist_t h;
    disk[sector].delete();
    h.token = token;
    h.start_ev = 0;
    h.end_ev = 0;
    h.ok = 1;
    disk[sector].push_back(h);
  endfunction

  // Match one 512-byte sector against the tokens allowed for it
  function automatic bit sector_matches(bit [255:0] beats[16], longint unsigned sector, int unsigned tokens[$],
                                        output int unsigned found);
    found = 0;
    foreach (tokens[t]) begin
      bit same;
      same = 1;
      for (int b = 0; b < 16 && same; b++) if (beats[b] != pattern_beat(tokens[t], sector, b)) same = 0;
      if (same) begin
        found = tokens[t];
        return 1;
      end
    end
    return 0;
  endfunction

  // Name the token whose pattern a beat carries, for failure messages
  function automatic string token_guess(bit [255:0] beat, longint unsigned sector, int beat_index);
    if (beat == '0) return "zeros";
    for (int unsigned t = next_token; t > 0 && t + 400 > next_token; t--)
      if (beat == pattern_beat(t, sector, beat_index)) return $sformatf("token %0d", t);
    return "an unknown pattern";
  endfunction

  // -------------------------------------------------------------------
  // Media commands
  // -------------------------------------------------------------------
  class ftl_cmd;
    int serial;
    int tag;
    int opcode;
    int unsigned nsid;
    longint unsigned slba;
    int nlb;
    bit fua;
    int len;
    int unsigned token;
    // 0 queued, 1 offered, 2 at the FTL, 3 done
    int state;
    bit [14:0] exp_status;
    bit [14:0] status;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;
    longint unsigned start_ev;
    int nchunks;
    int next_chunk;
    bit chunk_seen[64];
    int chunks_seen;
    longint unsigned first_m2h_cycle;
    longint unsigned last_m2h_cycle;
    // Writes completed before a Flush was accepted, whose data it must make durable
    ftl_cmd flush_covers[$];
    bit checked_durable;
  endclass

  ftl_cmd cmd_log[int];
  int next_serial = 1;
  int n_submitted;
  int n_done;
  int n_bad_done;
  longint unsigned stat_host_units_written;

  function automatic longint unsigned first_unit(ftl_cmd c);
    return c.slba >> (12 - cfg_lbads);
  endfunction

  function automatic int chunk_count(ftl_cmd c);
    longint unsigned last_lba;
    if (c.opcode == OPC_FLUSH || c.len == 0) return 0;
    last_lba = c.slba + c.nlb;
    return int'((last_lba >> (12 - cfg_lbads)) - (c.slba >> (12 - cfg_lbads))) + 1;
  endfunction

  // Length of chunk k
  function automatic int chunk_bytes(ftl_cmd c, int k);
    int start;
    int stop;
    int off0;
    off0 = int'(c.slba % sectors_per_unit()) << cfg_lbads;
    start = (k == 0) ? 0 : k * UNIT_BYTES - off0;
    stop = (k + 1) * UNIT_BYTES - off0;
    if (stop > c.len) stop = c.len;
    return stop - start;
  endfunction

  // 512-byte sector that beat b of chunk k carries
  function automatic longint unsigned chunk_sector(ftl_cmd c, int k, int beat);
    longint unsigned unit_byte;
    unit_byte = (k == 0) ? ((c.slba % sectors_per_unit()) << cfg_lbads) : 0;
    return ((first_unit(c) + k) << 3) + ((unit_byte + beat * 32) >> 9);
  endfunction

  function automatic longint unsigned cmd_first_sector(ftl_cmd c);
    return c.slba << (cfg_lbads - 9);
  endfunction

  function automatic int cmd_sectors(ftl_cmd c);
    return c.len >> 9;
  endfunction

  // -------------------------------------------------------------------
  // Flash contents, kept by the NAND model and read by the audits
  // -------------------------------------------------------------------
  localparam int PPN_UNIT_LSB = `RNV_FTL_PPN_UNIT_LSB;
  localparam int PPN_DIE_LSB = `RNV_FTL_PPN_DIE_LSB;
  localparam int PPN_PAGE_LSB = `RNV_FTL_PPN_PAGE_LSB;
  localparam int PPN_SB_LSB = `RNV_FTL_PPN_SB_LSB;
  localparam bit [31:0] ENTRY_UNMAPPED = `RNV_FTL_UNMAPPED;
  localparam bit [31:0] ENTRY_UNCORR = `RNV_FTL_UNCORRECTABLE;
  localparam bit [31:0] DIR_NEVER = `RNV_FTL_NEVER_WRITTEN;
  localparam bit [15:0] KIND_DATA = `RNV_FTL_KIND_DATA;
  localparam bit [15:0] KIND_MAP = `RNV_FTL_KIND_MAP;
  localparam bit [15:0] KIND_PAD = `RNV_FTL_KIND_PAD;
  localparam bit [15:0] KIND_RAW = `RNV_FTL_KIND_RAW;

  typedef bit [255:0] unit_data_t[BEATS_PER_UNIT];

  unit_data_t nand_data[longint unsigned];
  bit [95:0] nand_meta[longint unsigned];
  longint unsigned nand_prog_cycle[longint unsigned];
  // next page to program and erase count, by block {superblock, die}
  int nand_next_page[int];
  int nand_erase_count[int];
  longint unsigned nand_erase_cycle[int];
  // programmed copies by LPN, pruned lazily after erases
  longint unsigned lpn_copies[int][$];
  longint unsigned stat_units_host;
  longint unsigned stat_units_gc;
  longint unsigned stat_units_map;
  longint unsigned stat_units_pad;
  longint unsigned stat_units_programmed;
  longint unsigned stat_erases;

  function automatic longint unsigned make_ppn(int sb, int page, int die, int unit);
    return (longint'(sb) << PPN_SB_LSB) | (longint'(page) << PPN_PAGE_LSB) | (longint'(die) << PPN_DIE_LSB) |
           (longint'(unit) << PPN_UNIT_LSB);
  endfunction

  function automatic int ppn_sb(longint unsigned ppn);
    return int'(ppn >> PPN_SB_LSB) & ((1 << `RNV_FTL_SB_W) - 1);
  endfunction

  function automatic int ppn_page(longint unsigned ppn);
    return int'(ppn >> PPN_PAGE_LSB) & ((1 << `RNV_FTL_PAGE_W) - 1);
  endfunction

  function automatic int ppn_die(longint unsigned ppn);
    return int'(ppn >> PPN_DIE_LSB) & ((1 << `RNV_FTL_DIE_W) - 1);
  endfunction

  function automatic int block_key(int sb, int die);
    return (sb << 4) | die;
  endfunction

  function automatic bit unit_programmed(longint unsigned ppn);
    return nand_meta.exists(ppn);
  endfunction

  function automatic bit [31:0] meta_name(bit [95:0] m);
    return m[31:0];
  endfunction

  function automatic bit [47:0] meta_seq(bit [95:0] m);
    return m[79:32];
  endfunction

  function automatic bit [15:0] meta_kind(bit [95:0] m);
    return m[95:80];
  endfunction

  // Whether a programmed data copy of the LPN holds, in each of the given sectors, data that a Read
  // starting at event ev may return
  function automatic bit lpn_durable(int lpn, longint unsigned first_sector, int nsect, longint unsigned ev);
    if (!lpn_copies.exists(lpn)) return 0;
    for (int i = 0; i < lpn_copies[lpn].size(); i++) begin
      longint unsigned ppn;
      bit all;
      ppn = lpn_copies[lpn][i];
      if (!unit_programmed(ppn) || meta_name(nand_meta[ppn]) != lpn || meta_kind(nand_meta[ppn]) != KIND_DATA) continue;
      all = 1;
      for (int s = 0; s < nsect && all; s++) begin
        longint unsigned sector;
        int in_unit;
        bit [255:0] sec[16];
        int unsigned tokens[$];
        int unsigned found;
        sector = first_sector + s;
        in_unit = int'(sector & 7);
        for (int b = 0; b < 16; b++) sec[b] = nand_data[ppn][in_unit * 16 + b];
        disk_allowed(sector, ev, tokens);
        if (!sector_matches(sec, sector, tokens, found)) all = 0;
      end
      if (all) return 1;
    end
    return 0;
  endfunction

  // Whether every sector a Write covered is on flash
  function automatic bit write_durable(ftl_cmd c, longint unsigned ev, output int bad_lpn);
    longint unsigned s0;
    int n;
    s0 = cmd_first_sector(c);
    n = cmd_sectors(c);
    bad_lpn = -1;
    while (n > 0) begin
      int lpn;
      int take;
      lpn = int'(s0 >> 3);
      take = 8 - int'(s0 & 7);
      if (take > n) take = n;
      if (!lpn_durable(lpn, s0, take, ev)) begin
        bad_lpn = lpn;
        return 0;
      end
      s0 += take;
      n -= take;
    end
    return 1;
  endfunction

  // -------------------------------------------------------------------
  // Map memory layout as the firmware registers hold it
  // -------------------------------------------------------------------
  longint unsigned layout_dir_base;
  longint unsigned layout_ftab_base;
  longint unsigned layout_frame_base;
  int layout_frames = 1;
  int layout_capacity;
  // every raw buffer address firmware has set since reset
  longint unsigned layout_raw_bases[$];

  function automatic void layout_reset();
    layout_dir_base = 0;
    layout_ftab_base = 0;
    layout_frame_base = 0;
    layout_frames = 1;
    layout_capacity = 0;
    layout_raw_bases.delete();
    layout_raw_bases.push_back(0);
  endfunction

  function automatic int layout_segments();
    return (layout_capacity == 0) ? 0 : (layout_capacity - 1) / MAP_ENTRIES_PER_SEGMENT + 1;
  endfunction

  // -------------------------------------------------------------------
  // Flush durability audit
  // -------------------------------------------------------------------
  localparam int unsigned TOKEN_UNKNOWN = 32'hFFFF_FFFF;

  // erases accepted by the back end and not yet carried out, by block
  int nand_erase_pending[int];
  // token of each sector of a programmed data unit, and the program it was read from
  int unsigned copy_tokens[longint unsigned][8];
  longint unsigned copy_tokens_cycle[longint unsigned];

  int unsigned stat_flush_audits;
  longint unsigned stat_flush_lpns;
  int unsigned stat_flush_overtaken;
  int unsigned stat_flush_lost;

  // Name the token each sector of a data copy holds, once per program
  function automatic void decode_copy(longint unsigned ppn, int lpn);
    if (copy_tokens_cycle.exists(ppn) && copy_tokens_cycle[ppn] == nand_prog_cycle[ppn]) return;
    for (int s = 0; s < 8; s++) begin
      longint unsigned sector;
      bit [255:0] sec[16];
      int unsigned tokens[$];
      int unsigned found;
      sector = longint'(lpn) * 8 + s;
      for (int b = 0; b < 16; b++) sec[b] = nand_data[ppn][s * 16 + b];
      tokens.push_back(0);
      if (disk.exists(sector)) for (int i = 0; i < disk[sector].size(); i++) tokens.push_back(disk[sector][i].token);
      copy_tokens[ppn][s] = sector_matches(sec, sector, tokens, found) ? found : TOKEN_UNKNOWN;
    end
    copy_tokens_cycle[ppn] = nand_prog_cycle[ppn];
  endfunction

  // Whether a unit is programmed as data of the LPN, with no erase of its block under way
  function automatic bit copy_standing(longint unsigned ppn, int lpn);
    int bk;
    if (!unit_programmed(ppn) || meta_kind(nand_meta[ppn]) != KIND_DATA || meta_name(nand_meta[ppn]) != lpn) return 0;
    bk = block_key(ppn_sb(ppn), ppn_die(ppn));
    return !(nand_erase_pending.exists(bk) && nand_erase_pending[bk] > 0);
  endfunction

  // The last few copies of an LPN, for failure messages
  function automatic string copy_history(int lpn);
    string text;
    int first;
    text = "";
    if (!lpn_copies.exists(lpn)) return "no copy was ever programmed";
    first = lpn_copies[lpn].size() > 3 ? lpn_copies[lpn].size() - 3 : 0;
    for (int i = first; i < lpn_copies[lpn].size(); i++) begin
      longint unsigned ppn;
      int bk;
      ppn = lpn_copies[lpn][i];
      bk = block_key(ppn_sb(ppn), ppn_die(ppn));
      text = {text, $sformatf("%s0x%0h (superblock %0d die %0d page %0d) ", i == first ? "" : ", ", ppn, ppn_sb(ppn),
                              ppn_die(ppn), ppn_page(ppn))};
      if (copy_standing(ppn, lpn)) text = {text, "standing"};
      else if (unit_programmed(ppn) && meta_name(nand_meta[ppn]) == lpn) text = {text, "under erase"};
      else if (nand_erase_cycle.exists(bk)) text = {text, $sformatf("erased at %0d", nand_erase_cycle[bk])};
      else text = {text, "gone"};
    end
    return text;
  endfunction

  // Whether a Read that started at ev may still return a token for a sector
  function automatic bit token_allowed(longint unsigned sector, int unsigned token, longint unsigned ev);
    if (!disk.exists(sector)) return token == 0;
    for (int i = 0; i < disk[sector].size(); i++)
      if (disk[sector][i].token == token) return !entry_superseded(sector, i, ev);
    return 0;
  endfunction

  // At a Flush done, each LPN written by a Write done before the Flush was accepted must have a
  // programmed copy of that data or newer. A copy whose block has an erase under way counts as lost.
  function automatic void flush_durable_check(ftl_cmd f);
    stat_flush_audits++;
    cover_hit("flush_audited");
    for (int lpn = 0; lpn < cfg_capacity_units; lpn++) begin
      bit [7:0] covered;
      bit overtaken;
      bit found;
      covered = 8'h00;
      overtaken = 0;

      // Mark the sectors of Writes done before the Flush was accepted
      for (int s = 0; s < 8; s++) begin
        longint unsigned sector;
        sector = longint'(lpn) * 8 + s;
        if (!disk.exists(sector)) continue;
        for (int i = 0; i < disk[sector].size(); i++) begin
          if (disk[sector][i].token != 0 && disk[sector][i].ok && disk[sector][i].end_ev < f.start_ev) covered[s] = 1'b1;
          if (disk[sector][i].start_ev > f.start_ev && disk[sector][i].end_ev != EV_OPEN) overtaken = 1;
        end
      end
      if (covered == 8'h00) continue;

      // Find one standing copy, newest first, whose covered sectors hold allowed data
      found = 0;
      if (lpn_copies.exists(lpn)) begin
        for (int i = lpn_copies[lpn].size() - 1; i >= 0 && !found; i--) begin
          longint unsigned ppn;
          bit all;
          ppn = lpn_copies[lpn][i];
          if (!copy_standing(ppn, lpn)) continue;
          decode_copy(ppn, lpn);
          all = 1;
          for (int s = 0; s < 8 && all; s++)
            if (covered[s] && !token_allowed(longint'(lpn) * 8 + s, copy_tokens[ppn][s], f.start_ev)) all = 0;
          found = all;
        end
      end
      stat_flush_lpns++;
      if (overtaken) begin
        stat_flush_overtaken++;
        cover_hit("flush_lpn_overtaken");
      end
      if (!found) begin
        stat_flush_lost++;
        fail($sformatf("Flush tag %0d accepted at %0d done with no programmed copy of LPN %0d holding data it covers (sectors 0x%02h, %s); copies %s",
                       f.tag, f.accept_cycle, lpn, covered,
                       overtaken ? "a later Write to it is done" : "no later Write to it is done", copy_history(lpn)));
      end
    end
  endfunction

endpackage
