// Map memory model with an AXI4 slave
module tb_ftl_map_mem #(
    parameter int ID_W = 4
) (
    input  logic            clk,
    input  logic            rst,
    input  logic [ID_W-1:0] awid,
    input  logic [63:0]     awaddr,
    input  logic [7:0]      awlen,
    input  logic [2:0]      awsize,
    input  logic [1:0]      awburst,
    input  logic            awvalid,
    output logic            awready,
    input  logic [63:0]     wdata,
    input  logic [7:0]      wstrb,
    input  logic            wlast,
    input  logic            wvalid,
    output logic            wready,
    output logic [ID_W-1:0] bid,
    output logic [1:0]      bresp,
    output logic            bvalid,
    input  logic            bready,
    input  logic [ID_W-1:0] arid,
    input  logic [63:0]     araddr,
    input  logic [7:0]      arlen,
    input  logic [2:0]      arsize,
    input  logic [1:0]      arburst,
    input  logic            arvalid,
    output logic            arready,
    output logic [ID_W-1:0] rid,
    output logic [63:0]     rdata,
    output logic [1:0]      rresp,
    output logic            rlast,
    output logic            rvalid,
    input  logic            rready
);
  import tb_ftl_pkg::*;

  localparam int NUM_ID = 1 << ID_W;
  localparam bit [63:0] POISON = 64'hDEAD_BEEF_0BAD_F00D;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned snap_due;
    longint unsigned due;
    longint unsigned after_write;
    longint unsigned any_before;
    bit snapped;
    bit [63:0] data[$];
    bit err;
  } rd_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    longint unsigned serial;
  } aw_t;

  typedef struct {
    int id;
    longint unsigned addr;
    bit [63:0] data[$];
    bit [7:0] strb[$];
    longint unsigned due;
    longint unsigned serial;
    bit applied;
    bit err;
  } wr_t;

  bit [63:0] mem[longint unsigned];
  rd_t rd_q[NUM_ID][$];
  aw_t aw_q[$];
  wr_t wr_pending[$];
  bit [63:0] w_data_q[$];
  bit [7:0] w_strb_q[$];
  bit w_last_q[$];
  int b_q[NUM_ID][$];
  int b_err_q[NUM_ID][$];
  longint unsigned aw_serial;
  int r_id;

  // Cycle each watched word was last returned on R
  bit watch_word[longint unsigned];
  longint unsigned watch_return[longint unsigned];

  longint unsigned stat_ar;
  longint unsigned stat_aw;
  longint unsigned stat_rbeats;
  longint unsigned stat_wbeats;
  longint unsigned stat_poison;
  longint unsigned stat_early;
  int rd_outstanding;
  int rd_outstanding_max;
  int wr_outstanding;
  int wr_outstanding_max;

  // AR and AW stability
  bit ar_offered;
  bit [ID_W+71:0] ar_last;
  bit aw_offered;
  bit [ID_W+71:0] aw_last;
  bit w_offered;
  bit [72:0] w_last;

  function automatic bit [63:0] mem_rd(longint unsigned addr);
    longint unsigned w;
    w = addr >> 3;
    if (mem.exists(w)) return mem[w];
    stat_poison++;
    return POISON;
  endfunction

  function automatic void mem_wr(longint unsigned addr, bit [63:0] data, bit [7:0] strb);
    longint unsigned w;
    bit [63:0] old;
    w = addr >> 3;
    old = mem.exists(w) ? mem[w] : POISON;
    for (int i = 0; i < 8; i++) if (strb[i]) old[8*i +: 8] = data[8*i +: 8];
    mem[w] = old;
  endfunction

  // Backdoor access for firmware set-up and audits
  function automatic bit [63:0] peek64(longint unsigned addr);
    longint unsigned w;
    w = addr >> 3;
    return mem.exists(w) ? mem[w] : POISON;
  endfunction

  function automatic bit [31:0] peek32(longint unsigned addr);
    bit [63:0] v;
    v = peek64(addr);
    return addr[2] ? v[63:32] : v[31:0];
  endfunction

  function automatic void poke64(longint unsigned addr, bit [63:0] data);
    mem[addr >> 3] = data;
  endfunction

  function automatic void poke32(longint unsigned addr, bit [31:0] data);
    bit [63:0] v;
    v = peek64(addr);
    if (addr[2]) v[63:32] = data;
    else v[31:0] = data;
    mem[addr >> 3] = v;
  endfunction

  function automatic bit crosses_4k(longint unsigned addr, int len);
    return ((addr + (len + 1) * 8 - 1) >> 12) != (addr >> 12);
  endfunction

  // Regions of the layout the firmware registers set
  localparam int REGION_NONE = 0;
  localparam int REGION_DIR = 1;
  localparam int REGION_FTAB = 2;
  localparam int REGION_FRAMES = 3;
  localparam int REGION_RAW = 4;

  function automatic int region_of(longint unsigned addr);
    if (addr >= layout_dir_base && addr < layout_dir_base + 4 * layout_segments()) return REGION_DIR;
    if (addr >= layout_ftab_base && addr < layout_ftab_base + 8 * layout_frames) return REGION_FTAB;
    if (addr >= layout_frame_base && addr < layout_frame_base + 4096 * layout_frames) return REGION_FRAMES;
    foreach (layout_raw_bases[i])
      if (addr >= layout_raw_bases[i] && addr < layout_raw_bases[i] + 4 * 4096) return REGION_RAW;
    return REGION_NONE;
  endfunction

  function automatic string layout_text();
    return $sformatf("directory 0x%0h (%0d segments), frame table 0x%0h, frames 0x%0h (%0d)", layout_dir_base,
                     layout_segments(), layout_ftab_base, layout_frame_base, layout_frames);
  endfunction

  // Single beats on ID 0 reach the directory, the frame table and the frames, and 4 KiB moves on ID 1
  // the frames and the raw buffer
  function automatic void check_region(string what, int id, longint unsigned addr);
    int region;
    region = region_of(addr);
    if (id == 0)
      check(region == REGION_DIR || region == REGION_FTAB || region == REGION_FRAMES,
            $sformatf("map %s ID 0 at 0x%0h, outside the directory, frame table and frames (%s)", what, addr,
                      layout_text()));
    else
      check(region == REGION_FRAMES || region == REGION_RAW,
            $sformatf("map %s ID %0d at 0x%0h, outside the frames and the raw buffer (%s)", what, id, addr,
                      layout_text()));
  endfunction

  // An entry write names its own four bytes, a frame-table write the whole word
  function automatic void check_entry_strobe(longint unsigned addr, bit [7:0] strb);
    int region;
    region = region_of(addr);
    if (region == REGION_FTAB) begin
      check(strb == 8'hFF, $sformatf("map write of the frame-table entry at 0x%0h with strobe 0x%02h, not 0xFF", addr,
                                     strb));
    end else if (region == REGION_DIR || region == REGION_FRAMES) begin
      check(strb == 8'h0F || strb == 8'hF0,
            $sformatf("map write of the %s entry at 0x%0h with strobe 0x%02h, not 0x0F or 0xF0",
                      region == REGION_DIR ? "directory" : "map", addr, strb));
      if (region == REGION_DIR && strb == 8'hF0)
        check((addr - layout_dir_base) / 4 + 1 < layout_segments(),
              $sformatf("map write of directory entry %0d, past the last segment %0d", (addr - layout_dir_base) / 4 + 1,
                        layout_segments() - 1));
    end
  endfunction

  // Serial of the newest write accepted so far, of one ID or of any
  function automatic longint unsigned newest_write(int id, bit any_id);
    longint unsigned s;
    s = 0;
    foreach (wr_pending[i]) if ((any_id || wr_pending[i].id == id) && !wr_pending[i].applied && wr_pending[i].serial > s)
      s = wr_pending[i].serial;
    foreach (aw_q[i]) if ((any_id || aw_q[i].id == id) && aw_q[i].serial > s) s = aw_q[i].serial;
    return s;
  endfunction

  function automatic bit writes_landed(longint unsigned serial, int id, bit any_id);
    foreach (wr_pending[i]) if ((any_id || wr_pending[i].id == id) && !wr_pending[i].applied && wr_pending[i].serial <= serial)
      return 0;
    foreach (aw_q[i]) if ((any_id || aw_q[i].id == id) && aw_q[i].serial <= serial) return 0;
    return 1;
  endfunction

  function automatic void dump();
    foreach (rd_q[i, j])
        $display("  map read ID %0d at 0x%0h, %0d beats, beat %0d, %0s, due %0d, waits for write %0d", i, rd_q[i][j].addr,
                 rd_q[i][j].len + 1, rd_q[i][j].beat, rd_q[i][j].snapped ? "data taken" : "no data yet", rd_q[i][j].due,
                 rd_q[i][j].after_write);
    foreach (aw_q[i]) $display("  map write %0d ID %0d at 0x%0h waits for its data (%0d beats held)", aw_q[i].serial,
                               aw_q[i].id, aw_q[i].addr, w_data_q.size());
    foreach (wr_pending[i]) $display("  map write %0d ID %0d at 0x%0h lands at %0d", wr_pending[i].serial, wr_pending[i].id,
                                     wr_pending[i].addr, wr_pending[i].due);
    for (int i = 0; i < NUM_ID; i++) if (b_q[i].size() > 0) $display("  map B of ID %0d waiting: %0d", i, b_q[i].size());
  endfunction

  // Whether a write accepted earlier to an overlapping address has not landed
  function automatic bit overlaps_pending(longint unsigned addr, int len, longint unsigned serial);
    longint unsigned last;
    last = addr + len * 8;
    foreach (wr_pending[i])
      if (!wr_pending[i].applied && wr_pending[i].serial <= serial && wr_pending[i].addr <= last && wr_pending[i].addr + (wr_pending[i].data.size() - 1) * 8 >= addr)
        return 1;
    foreach (aw_q[i]) if (aw_q[i].serial <= serial && aw_q[i].addr <= last && aw_q[i].addr + aw_q[i].len * 8 >= addr) return 1;
    return 0;
  endfunction

  function automatic int pick_r_id();
    int cand[$];
    for (int i = 0; i < NUM_ID; i++)
      if (rd_q[i].size() > 0 && rd_q[i][0].snapped && rd_q[i][0].due <= cycle) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NUM_ID; i++) begin
        rd_q[i].delete();
        b_q[i].delete();
        b_err_q[i].delete();
      end
      aw_q.delete();
      wr_pending.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      rd_outstanding = 0;
      wr_outstanding = 0;
      ar_offered = 0;
      aw_offered = 0;
      w_offered = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
    end else begin
      // Check address stability
      if (ar_offered) check(arvalid && {arid, araddr, arlen} == ar_last, "map AR withdrawn or changed while offered");
      ar_offered = arvalid && !arready;
      ar_last = {arid, araddr, arlen};
      if (aw_offered) check(awvalid && {awid, awaddr, awlen} == aw_last, "map AW withdrawn or changed while offered");
      aw_offered = awvalid && !awready;
      aw_last = {awid, awaddr, awlen};
      if (w_offered) check(wvalid && {wdata, wstrb, wlast} == w_last, "map W beat withdrawn or changed while offered");
      w_offered = wvalid && !wready;
      w_last = {wdata, wstrb, wlast};

      // Accept a read
      if (arvalid && arready) begin
        automatic rd_t r;
        automatic int id;
        id = arid;
        stat_ar++;
        check(arburst == 2'b01, $sformatf("map AR burst type %0d is not INCR", arburst));
        check(arsize == 3'd3, $sformatf("map AR size %0d is not 8 bytes", arsize));
        check(araddr[2:0] == 0, $sformatf("map AR address 0x%0h not 8-byte aligned", araddr));
        check(!crosses_4k(araddr, arlen), $sformatf("map AR 0x%0h len %0d crosses 4 KiB", araddr, arlen));
        check((arid == 0 && arlen == 0) || (arid == 1 && arlen == 63 && araddr[8:0] == 0),
              $sformatf("map AR ID %0d address 0x%0h with %0d beats", arid, araddr, arlen + 1));
        check_region("read", id, araddr);
        r.addr = araddr;
        r.len = arlen;
        r.beat = 0;
        r.snapped = 0;
        r.err = 0;
        r.any_before = newest_write(id, 1);
        r.after_write = map_read_any_id ? 0 : map_read_early ? newest_write(id, 0) : newest_write(id, 1);
        r.snap_due = cycle + $urandom_range(4, 0);
        r.due = cycle + $urandom_range(map_lat_max, map_lat_min);
        if (rd_q[id].size() > 0 && r.due < rd_q[id][$].due) r.due = rd_q[id][$].due;
        rd_q[id].push_back(r);
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
      end
      arready <= ($urandom_range(99) < bp_map_ar);

      // Take each read's data once the writes it must see have landed
      foreach (rd_q[i, j]) begin
        if (!rd_q[i][j].snapped && rd_q[i][j].snap_due <= cycle &&
            writes_landed(rd_q[i][j].after_write, i, !map_read_early)) begin
          rd_q[i][j].snapped = 1;
          for (int b = 0; b <= rd_q[i][j].len; b++) begin
            automatic longint unsigned a;
            a = rd_q[i][j].addr + b * 8;
            rd_q[i][j].data.push_back(mem_rd(a));
          end
          if (overlaps_pending(rd_q[i][j].addr, rd_q[i][j].len, rd_q[i][j].any_before)) begin
            stat_early++;
            cover_hit("map_read_ahead_of_write");
          end
        end
      end

      // Return read data, IDs interleaved at beat level
      if (rvalid && rready) begin
        stat_rbeats++;
        if (watch_word.exists(rd_q[r_id][0].addr / 8 + rd_q[r_id][0].beat))
          watch_return[rd_q[r_id][0].addr / 8 + rd_q[r_id][0].beat] = cycle;
        rd_q[r_id][0].beat++;
        if (rd_q[r_id][0].beat > rd_q[r_id][0].len) begin
          void'(rd_q[r_id].pop_front());
          rd_outstanding--;
        end
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        automatic int id;
        id = ($urandom_range(99) < bp_map_r) ? pick_r_id() : -1;
        if (id >= 0) begin
          automatic rd_t r;
          r = rd_q[id][0];
          r_id = id;
          rvalid <= 1'b1;
          rid <= id[ID_W-1:0];
          rdata <= r.data[r.beat];
          rresp <= r.err ? 2'b10 : 2'b00;
          rlast <= (r.beat == r.len);
        end
      end

      // Accept write addresses and data
      if (awvalid && awready) begin
        automatic aw_t a;
        stat_aw++;
        check(awburst == 2'b01, $sformatf("map AW burst type %0d is not INCR", awburst));
        check(awsize == 3'd3, $sformatf("map AW size %0d is not 8 bytes", awsize));
        check(awaddr[2:0] == 0, $sformatf("map AW address 0x%0h not 8-byte aligned", awaddr));
        check(!crosses_4k(awaddr, awlen), $sformatf("map AW 0x%0h len %0d crosses 4 KiB", awaddr, awlen));
        check((awid == 0 && awlen == 0) || (awid == 1 && awlen == 63 && awaddr[8:0] == 0),
              $sformatf("map AW ID %0d address 0x%0h with %0d beats", awid, awaddr, awlen + 1));
        check_region("write", awid, awaddr);
        a.id = awid;
        a.addr = awaddr;
        a.len = awlen;
        a.serial = ++aw_serial;
        aw_q.push_back(a);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
      end
      awready <= ($urandom_range(99) < bp_map_aw);
      if (wvalid && wready) begin
        w_data_q.push_back(wdata);
        w_strb_q.push_back(wstrb);
        w_last_q.push_back(wlast);
        stat_wbeats++;
      end
      wready <= ($urandom_range(99) < bp_map_w);

      // Gather whole bursts
      while (aw_q.size() > 0 && w_data_q.size() > aw_q[0].len) begin
        automatic wr_t w;
        automatic aw_t a;
        a = aw_q.pop_front();
        w.id = a.id;
        w.addr = a.addr;
        w.serial = a.serial;
        w.applied = 0;
        w.err = 0;
        for (int b = 0; b <= a.len; b++) begin
          automatic bit last;
          w.data.push_back(w_data_q.pop_front());
          w.strb.push_back(w_strb_q.pop_front());
          last = w_last_q.pop_front();
          check(last == (b == a.len), $sformatf("map WLAST %0d on beat %0d of a %0d-beat burst", last, b, a.len + 1));
          if (a.id == 0) check_entry_strobe(a.addr, w.strb[b]);
          else check(w.strb[b] == 8'hFF, $sformatf("map write ID %0d to 0x%0h with strobe 0x%0h", a.id, a.addr, w.strb[b]));
        end
        w.due = cycle + $urandom_range(map_wr_lat_max, 1);
        foreach (wr_pending[i])
          if ((map_b_any_order == 0 || wr_pending[i].id == w.id) && wr_pending[i].due > w.due) w.due = wr_pending[i].due;
        wr_pending.push_back(w);
      end

      // Land writes when due, each ID in order
      foreach (wr_pending[i]) begin
        if (!wr_pending[i].applied && wr_pending[i].due <= cycle) begin
          if (!wr_pending[i].err)
            for (int b = 0; b < wr_pending[i].data.size(); b++)
              mem_wr(wr_pending[i].addr + b * 8, wr_pending[i].data[b], wr_pending[i].strb[b]);
          wr_pending[i].applied = 1;
          b_q[wr_pending[i].id].push_back(int'(wr_pending[i].serial));
          b_err_q[wr_pending[i].id].push_back(wr_pending[i].err);
        end
      end
      for (int i = wr_pending.size() - 1; i >= 0; i--) if (wr_pending[i].applied) wr_pending.delete(i);

      // Return write responses
      if (bvalid && bready) begin
        void'(b_q[bid].pop_front());
        void'(b_err_q[bid].pop_front());
        wr_outstanding--;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        automatic int cand[$];
        for (int i = 0; i < NUM_ID; i++) if (b_q[i].size() > 0) cand.push_back(i);
        // Without reordering, B follows the order the writes landed in
        if (!map_b_any_order && cand.size() > 1) begin
          automatic int first;
          first = cand[0];
          foreach (cand[i]) if (b_q[cand[i]][0] < b_q[first][0]) first = cand[i];
          cand.delete();
          cand.push_back(first);
        end
        if (cand.size() > 0 && $urandom_range(99) < bp_map_aw) begin
          automatic int id;
          id = cand[$urandom_range(cand.size() - 1)];
          bvalid <= 1'b1;
          bid <= id[ID_W-1:0];
          bresp <= b_err_q[id][0] ? 2'b10 : 2'b00;
        end
      end
    end
  end

endmodule
