// Quiesce points and audits, included in the testbench top

  localparam bit [1:0] DIR_KIND_FLASH = 2'b00;
  localparam bit [1:0] DIR_KIND_FRAME = 2'b01;
  localparam bit [31:0] DIR_SEG_LOST = `RNV_FTL_SEG_LOST;

  int audits_run;

  function automatic longint unsigned dir_addr(int seg);
    return cfg_dir_base + longint'(seg) * 4;
  endfunction

  function automatic longint unsigned frame_addr(int frame);
    return cfg_frame_base + longint'(frame) * 4096;
  endfunction

  function automatic longint unsigned ftab_addr(int frame);
    return cfg_ftab_base + longint'(frame) * 8;
  endfunction

  function automatic bit ppn_in_geometry(longint unsigned ppn);
    return ppn_sb(ppn) < cfg_superblocks && ppn_page(ppn) < cfg_pages && ppn_die(ppn) < cfg_dies &&
           !die_bad(ppn_die(ppn), ppn_sb(ppn));
  endfunction

  // Map memory address of an LPN's entry while its segment sits in a frame, else 0
  function automatic longint unsigned entry_address(int lpn);
    bit [31:0] d;
    d = u_map.peek32(dir_addr(lpn >> 10));
    if (d[31:30] != DIR_KIND_FRAME) return 0;
    return frame_addr(int'(d[11:0])) + longint'(lpn & 1023) * 4;
  endfunction

  // Entry of an LPN as the map holds it, following the directory to a frame or a flash copy
  function automatic bit [31:0] current_entry(int lpn);
    bit [31:0] d;
    longint unsigned ppn;
    int idx;
    idx = lpn & 1023;
    d = u_map.peek32(dir_addr(lpn >> 10));
    if (d == DIR_NEVER) return ENTRY_UNMAPPED;
    if (d == DIR_SEG_LOST) return ENTRY_UNCORR;
    if (d[31:30] == DIR_KIND_FRAME) return u_map.peek32(frame_addr(int'(d[11:0])) + idx * 4);
    ppn = d[27:0];
    if (!unit_programmed(ppn)) return 32'hBAD0_0000;
    return nand_data[ppn][idx / 8][32 * (idx % 8) +: 32];
  endfunction

  function automatic void count_map_unit(ref int valid[int], input int sb);
    valid[sb] = valid.exists(sb) ? valid[sb] + 1 : 1;
    audit_map_units[sb] = audit_map_units.exists(sb) ? audit_map_units[sb] + 1 : 1;
  endfunction

  // Check the directory, frames and frame table; count map units as valid
  function automatic void audit_directory(ref int valid[int], output int errors);
    int frame_seg[int];
    int segments;
    errors = 0;
    audit_map_units.delete();
    segments = (cfg_capacity_units + MAP_ENTRIES_PER_SEGMENT - 1) / MAP_ENTRIES_PER_SEGMENT;
    for (int s = 0; s < segments; s++) begin
      bit [31:0] d;
      d = u_map.peek32(dir_addr(s));
      if (d == DIR_NEVER) continue;
      if (d == DIR_SEG_LOST) begin
        fail($sformatf("audit: segment %0d is SEG_LOST", s));
        errors++;
      end else if (d[31:30] == DIR_KIND_FRAME) begin
        int f;
        bit [63:0] t;
        f = d[11:0];
        t = u_map.peek64(ftab_addr(f));
        if (f >= cfg_frames || frame_seg.exists(f) || t[31:0] != s) begin
          fail($sformatf("audit: segment %0d in frame %0d of %0d, frame table names segment 0x%0h%s", s, f, cfg_frames,
                         t[31:0], frame_seg.exists(f) ? ", frame already used" : ""));
          errors++;
        end
        frame_seg[f] = s;
        if (t[63:32] != DIR_NEVER) begin
          longint unsigned clean;
          clean = t[59:32];
          if (t[63:62] != DIR_KIND_FLASH || !ppn_in_geometry(clean) || !unit_programmed(clean) ||
              meta_kind(nand_meta[clean]) != KIND_MAP || meta_name(nand_meta[clean]) != s) begin
            fail($sformatf("audit: clean copy 0x%0h of cached segment %0d is not a programmed map unit of it", t[63:32], s));
            errors++;
          end else begin
            count_map_unit(valid, ppn_sb(clean));
          end
        end
      end else if (d[31:30] == DIR_KIND_FLASH) begin
        longint unsigned ppn;
        ppn = d[27:0];
        if (!ppn_in_geometry(ppn) || !unit_programmed(ppn) || meta_kind(nand_meta[ppn]) != KIND_MAP ||
            meta_name(nand_meta[ppn]) != s) begin
          fail($sformatf("audit: directory entry 0x%0h of segment %0d is not a programmed map unit of it", d, s));
          errors++;
        end else begin
          count_map_unit(valid, ppn_sb(ppn));
        end
      end else begin
        fail($sformatf("audit: directory entry 0x%0h of segment %0d has a reserved kind", d, s));
        errors++;
      end
    end
  endfunction

  // Check every LPN's entry and flash copy against the logical disk, then settle the disk
  function automatic void audit_entries(ref int valid[int], output int errors);
    bit used[longint unsigned];
    errors = 0;
    for (int lpn = 0; lpn < cfg_capacity_units; lpn++) begin
      bit [31:0] e;
      e = current_entry(lpn);
      if (e == ENTRY_UNMAPPED) begin
        for (int s = 0; s < 8; s++) begin
          int unsigned tokens[$];
          disk_allowed(longint'(lpn) * 8 + s, ev_now, tokens);
          if (!(0 inside {tokens})) begin
            if (errors < 8) fail($sformatf("audit: LPN %0d is UNMAPPED, sector %0d was written (tokens %p)", lpn, s, tokens));
            errors++;
            break;
          end
          disk_settle(longint'(lpn) * 8 + s, 0);
        end
      end else if (e[31:30] != 2'b00) begin
        if (errors < 8) fail($sformatf("audit: LPN %0d has entry 0x%0h", lpn, e));
        errors++;
      end else begin
        longint unsigned ppn;
        ppn = e[27:0];
        if (!ppn_in_geometry(ppn) || used.exists(ppn) || !unit_programmed(ppn) ||
            meta_kind(nand_meta[ppn]) != KIND_DATA || meta_name(nand_meta[ppn]) != lpn) begin
          if (errors < 8)
            fail($sformatf("audit: LPN %0d maps to 0x%0h, which %s", lpn, ppn,
                           !ppn_in_geometry(ppn) ? "is outside the geometry" :
                           used.exists(ppn) ? "another LPN maps to as well" :
                           !unit_programmed(ppn) ? "is not programmed" :
                           $sformatf("holds kind %0d name %0d", meta_kind(nand_meta[ppn]), meta_name(nand_meta[ppn]))));
          errors++;
        end else begin
          used[ppn] = 1;
          valid[ppn_sb(ppn)] = valid.exists(ppn_sb(ppn)) ? valid[ppn_sb(ppn)] + 1 : 1;
          for (int s = 0; s < 8; s++) begin
            bit [255:0] sec[16];
            int unsigned tokens[$];
            int unsigned found;
            longint unsigned sector;
            sector = longint'(lpn) * 8 + s;
            for (int b = 0; b < 16; b++) sec[b] = nand_data[ppn][s * 16 + b];
            disk_allowed(sector, ev_now, tokens);
            if (!sector_matches(sec, sector, tokens, found)) begin
              if (errors < 8)
                fail($sformatf("audit: LPN %0d sector %0d at 0x%0h holds %s, allowed tokens %p", lpn, s, ppn,
                               token_guess(sec[0], sector, 0), tokens));
              errors++;
            end else begin
              disk_settle(sector, found);
            end
          end
        end
      end
    end
  endfunction

  // Quiesce: every command done, the FTL paused and idle, every stream and dirty frame on flash
  task automatic quiesce();
    bit ok;
    wait_idle();
    fw_pause(1, ok);
    check(ok, "FTL did not reach paused and idle");
    fw_flush_all(ok);
    check(ok, "flush-all did not finish");
    fw_pause(0, ok);
  endtask

  task automatic quiesce_and_audit(input string where);
    int valid[int];
    int errors_dir;
    int errors_map;
    int errors_sb;
    bit ok;
    wait_idle();
    fw_pause(1, ok);
    check(ok, $sformatf("FTL did not reach paused and idle %s", where));
    fw_flush_all(ok);
    check(ok, $sformatf("flush-all did not finish %s", where));
    audit_directory(valid, errors_dir);
    audit_entries(valid, errors_map);
    audit_superblocks(valid, errors_sb);
    audits_run++;
    $display("[%0d] audit %s: directory %0d, entries %0d, superblocks %0d errors", cycle, where, errors_dir, errors_map,
             errors_sb);
    check(errors_dir + errors_map + errors_sb == 0, $sformatf("audit %s found %0d errors", where,
                                                              errors_dir + errors_map + errors_sb));
    fw_pause(0, ok);
  endtask

  // Raw buffer address register
  localparam int LAYOUT_REG_GCOP_ADDR = 'h0A0;

  // Firmware register writes and reads in flight on the slave
  int layout_aw_q[$];
  bit [35:0] layout_w_q[$];
  int layout_ar_q[$];
  // set while the FTL may be enabled, so that a write to an RW* register is ignored
  bit layout_locked;
  bit layout_enable;

  function automatic void layout_write(int addr, bit [31:0] data);
    case (addr)
      REG_CTRL: begin
        layout_enable = data[0];
        if (data[0]) layout_locked = 1;
      end
      LAYOUT_REG_GCOP_ADDR: layout_raw_bases.push_back({layout_raw_bases[$][63:32], data[31:12], 12'h000});
      LAYOUT_REG_GCOP_ADDR + 4: layout_raw_bases.push_back({data, layout_raw_bases[$][31:0]});
      default: ;
    endcase
    if (layout_locked) return;
    case (addr)
      REG_CAPACITY: layout_capacity = data[28:0];
      REG_DIR_BASE: layout_dir_base[31:0] = {data[31:12], 12'h000};
      REG_DIR_BASE + 4: layout_dir_base[63:32] = data;
      REG_FTAB_BASE: layout_ftab_base[31:0] = {data[31:12], 12'h000};
      REG_FTAB_BASE + 4: layout_ftab_base[63:32] = data;
      REG_FRAME_BASE: layout_frame_base[31:0] = {data[31:12], 12'h000};
      REG_FRAME_BASE + 4: layout_frame_base[63:32] = data;
      REG_FRAMES: if (data[12:0] >= 1 && data[12:0] <= 4096) layout_frames = data[12:0];
      default: ;
    endcase
  endfunction

  // Follow the layout registers from the firmware slave
  always @(posedge clk) begin
    if (rst) begin
      layout_aw_q.delete();
      layout_w_q.delete();
      layout_ar_q.delete();
      layout_locked = 0;
      layout_enable = 0;
      layout_reset();
    end else begin
      if (fw_awvalid && fw_awready) layout_aw_q.push_back(fw_awaddr);
      if (fw_wvalid && fw_wready) layout_w_q.push_back({fw_wstrb, fw_wdata});
      while (layout_aw_q.size() > 0 && layout_w_q.size() > 0) begin
        int addr;
        bit [35:0] w;
        addr = layout_aw_q.pop_front();
        w = layout_w_q.pop_front();
        if (w[35:32] == 4'hF) layout_write(addr, w[31:0]);
      end

      // Release the lock once ENABLE is clear and FTL_STATUS reads disabled
      if (fw_arvalid && fw_arready) layout_ar_q.push_back(fw_araddr);
      if (fw_rvalid && fw_rready && layout_ar_q.size() > 0) begin
        if (layout_ar_q.pop_front() == REG_STATUS && !layout_enable && !fw_rdata[0]) layout_locked = 0;
      end
    end
  end

  // Flush in flight on each tag, or null
  ftl_cmd flush_on_tag[128];

  // Audit durability at every good Flush done
  always @(posedge clk) begin
    if (rst) begin
      foreach (flush_on_tag[t]) flush_on_tag[t] = null;
    end else begin
      if (media_done_valid && media_done_ready && flush_on_tag[media_done_tag] != null) begin
        if (media_done_status == ST_OK) flush_durable_check(flush_on_tag[media_done_tag]);
        flush_on_tag[media_done_tag] = null;
      end
      if (media_cmd_valid && media_cmd_ready)
        flush_on_tag[media_cmd_tag] = (media_cmd_opcode == OPC_FLUSH) ? u_media.tag_cmd[media_cmd_tag] : null;
    end
  end
