// NAND back-end model
`include "rnv_ftl_defs.vh"

module tb_ftl_nand (
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             cmd_valid,
    output logic                             cmd_ready,
    input  logic [`RNV_FTL_OP_ID_W-1:0]      cmd_id,
    input  logic [`RNV_FTL_FOP_W-1:0]        cmd_op,
    input  logic [`RNV_FTL_DIE_W-1:0]        cmd_die,
    input  logic [`RNV_FTL_SB_W-1:0]         cmd_block,
    input  logic [`RNV_FTL_PAGE_W-1:0]       cmd_page,
    input  logic [3:0]                       cmd_mask,
    input  logic                             prog_tvalid,
    output logic                             prog_tready,
    input  logic [255:0]                     prog_tdata,
    input  logic [`RNV_FTL_OP_ID_W-1:0]      prog_tid,
    input  logic [`RNV_FTL_UNIT_W-1:0]       prog_tdest,
    input  logic                             prog_tlast,
    input  logic [`RNV_FTL_FPROG_USER_W-1:0] prog_tuser,
    output logic                             read_tvalid,
    input  logic                             read_tready,
    output logic [255:0]                     read_tdata,
    output logic                             read_tlast,
    output logic [`RNV_FTL_OP_ID_W-1:0]      read_tid,
    output logic [`RNV_FTL_UNIT_W-1:0]       read_tdest,
    output logic [`RNV_FTL_FREAD_USER_W-1:0] read_tuser,
    output logic                             done_valid,
    input  logic                             done_ready,
    output logic [`RNV_FTL_OP_ID_W-1:0]      done_id,
    output logic [`RNV_FTL_FST_W-1:0]        done_status
);
  import tb_ftl_pkg::*;

  localparam int NUM_OPS = `RNV_FTL_NUM_OPS;

  typedef struct {
    int id;
    int op;
    int die;
    int sb;
    int page;
    bit [3:0] mask;
    longint unsigned accept_cycle;
    int units_needed;
    int units_got;
    bit started;
    longint unsigned due;
    bit executed;
    int status;
  } op_t;

  typedef struct {
    int id;
    int unit;
    bit [255:0] data[BEATS_PER_UNIT];
    bit [95:0] meta;
    int dstat;
    int mstat;
  } rd_pkt_t;

  op_t ops[NUM_OPS];
  bit op_busy[NUM_OPS];
  int die_q[16][$];
  // program operations waiting for data, in acceptance order
  int prog_q[$];
  // units of program data received, by operation
  unit_data_t prog_data[NUM_OPS][4];
  bit [95:0] prog_meta[NUM_OPS][4];
  int prog_beat;
  bit [255:0] prog_buf[BEATS_PER_UNIT];

  rd_pkt_t rd_q[$];
  bit rd_active;
  rd_pkt_t rd_cur;
  int rd_beat;
  int done_q[$];
  // read operations whose packets are queued, by id: packets left before the done
  int rd_left[NUM_OPS];

  int die_max_seen;
  longint unsigned stat_reads;
  longint unsigned stat_programs;
  longint unsigned stat_erase_ops;
  longint unsigned stat_unit_reads;
  longint unsigned stat_map_unit_reads;
  longint unsigned stat_map_block_erases;
  // Accepted reads by {sb, page, die} with their cycle, for latency figures
  longint unsigned read_issue_cycle[longint unsigned];
  longint unsigned read_unit_last_beat[longint unsigned];

  // Stability of the command
  bit cmd_offered;
  bit [63:0] cmd_last;
  bit prog_offered;
  bit [383:0] prog_last;

  function automatic bit [63:0] cmd_word();
    return {cmd_id, cmd_op, cmd_die, cmd_block, cmd_page, cmd_mask};
  endfunction

  function automatic int popcount4(bit [3:0] m);
    return m[0] + m[1] + m[2] + m[3];
  endfunction

  function automatic void accept_cmd();
    op_t o;
    o.id = cmd_id;
    o.op = cmd_op;
    o.die = cmd_die;
    o.sb = cmd_block;
    o.page = cmd_page;
    o.mask = cmd_mask;
    o.accept_cycle = cycle;
    o.units_needed = (cmd_op == `RNV_FTL_FOP_PROGRAM) ? popcount4(cmd_mask) : 0;
    o.units_got = 0;
    o.started = 0;
    o.executed = 0;
    o.status = `RNV_FTL_FST_DONE;
    check(!op_busy[o.id], $sformatf("flash operation id %0d reused while in flight", o.id));
    check(o.op == `RNV_FTL_FOP_READ || o.op == `RNV_FTL_FOP_PROGRAM || o.op == `RNV_FTL_FOP_ERASE,
          $sformatf("flash operation %0d unknown", o.op));
    check(o.die < cfg_dies, $sformatf("flash operation on die %0d of %0d", o.die, cfg_dies));
    check(o.sb < cfg_superblocks, $sformatf("flash operation on block %0d of %0d", o.sb, cfg_superblocks));
    check(o.op == `RNV_FTL_FOP_ERASE || o.page < cfg_pages, $sformatf("flash operation on page %0d of %0d", o.page, cfg_pages));
    check(!die_bad(o.die, o.sb), $sformatf("flash operation %0d on factory-bad block %0d of die %0d", o.op, o.sb, o.die));
    check(o.op != `RNV_FTL_FOP_READ || o.mask != 0, "flash read with no unit named");
    check(o.op != `RNV_FTL_FOP_PROGRAM || o.mask == 4'hF, $sformatf("flash program with units 0x%0h", o.mask));
    check(o.op != `RNV_FTL_FOP_ERASE || (o.mask == 0 && o.page == 0),
          $sformatf("flash erase with units 0x%0h page %0d", o.mask, o.page));
    if (o.op == `RNV_FTL_FOP_ERASE)
      for (int i = 0; i < NUM_OPS; i++)
        if (op_busy[i] && ops[i].die == o.die && ops[i].sb == o.sb)
          fail($sformatf("erase of block %0d die %0d while operation %0d names it", o.sb, o.die, i));
    begin
      int in_use;
      in_use = 0;
      for (int i = 0; i < NUM_OPS; i++) if (op_busy[i] && ops[i].die == o.die) in_use++;
      check(in_use < `RNV_FTL_DIE_OPS, $sformatf("third operation in use on die %0d", o.die));
      if (in_use + 1 > die_max_seen) die_max_seen = in_use + 1;
    end
    if (o.op == `RNV_FTL_FOP_READ && o.die < cfg_dies) begin
      int bk;
      bk = block_key(o.sb, o.die);
      check(nand_next_page.exists(bk) && nand_next_page[bk] > o.page,
            $sformatf("read of page %0d in block %0d die %0d, which is not programmed", o.page, o.sb, o.die));
    end
    ops[o.id] = o;
    op_busy[o.id] = 1;
    die_q[o.die].push_back(o.id);
    if (o.op == `RNV_FTL_FOP_PROGRAM) begin
      prog_q.push_back(o.id);
      stat_programs++;
    end else if (o.op == `RNV_FTL_FOP_READ) begin
      stat_reads++;
      read_issue_cycle[make_ppn(o.sb, o.page, o.die, 0)] = cycle;
    end else begin
      stat_erase_ops++;
      erase_pending_add(block_key(o.sb, o.die), 1);
    end
  endfunction

  // Count erases under way on a block, whose units count as lost from the erase command on
  function automatic void erase_pending_add(int bk, int n);
    nand_erase_pending[bk] = (nand_erase_pending.exists(bk) ? nand_erase_pending[bk] : 0) + n;
  endfunction

  function automatic bit unit_is_zero(ref unit_data_t d);
    for (int b = 0; b < BEATS_PER_UNIT; b++) if (d[b] != '0) return 0;
    return 1;
  endfunction

  function automatic void dump();
    for (int i = 0; i < NUM_OPS; i++)
      if (op_busy[i])
        $display("  flash op %0d: %0s die %0d block %0d page %0d units 0x%0h, data units %0d of %0d, %0s", i,
                 ops[i].op == `RNV_FTL_FOP_READ ? "read" : ops[i].op == `RNV_FTL_FOP_PROGRAM ? "program" : "erase",
                 ops[i].die, ops[i].sb, ops[i].page, ops[i].mask, ops[i].units_got, ops[i].units_needed,
                 ops[i].executed ? "executed" : ops[i].started ? "started" : "queued");
    $display("  flash: %0d read packets queued, %0d dones queued", rd_q.size(), done_q.size());
  endfunction

  // Unit index of the n-th set bit of a mask
  function automatic int unit_of(bit [3:0] mask, int n);
    int seen;
    seen = 0;
    for (int k = 0; k < 4; k++) begin
      if (mask[k]) begin
        if (seen == n) return k;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int latency(int op);
    if (op == `RNV_FTL_FOP_READ) return $urandom_range(flash_t_read_max, flash_t_read_min);
    if (op == `RNV_FTL_FOP_PROGRAM) return $urandom_range(flash_t_prog_max, flash_t_prog_min);
    return $urandom_range(flash_t_erase_max, flash_t_erase_min);
  endfunction

  // Carry out an operation at the end of its array time
  function automatic void execute(int id);
    op_t o;
    int bk;
    o = ops[id];
    bk = block_key(o.sb, o.die);
    if (o.op == `RNV_FTL_FOP_PROGRAM) begin
      int expect_page;
      int u;
      expect_page = nand_next_page.exists(bk) ? nand_next_page[bk] : 0;
      check(o.page == expect_page, $sformatf("program of page %0d in block %0d die %0d, next erased page is %0d",
                                             o.page, o.sb, o.die, expect_page));
      u = 0;
      for (int k = 0; k < 4; k++) begin
        if (o.mask[k]) begin
          longint unsigned ppn;
          bit [95:0] m;
          ppn = make_ppn(o.sb, o.page, o.die, k);
          check(!unit_programmed(ppn), $sformatf("program of unit 0x%0h, which is not erased", ppn));
          m = prog_meta[id][u];
          nand_data[ppn] = prog_data[id][u];
          nand_meta[ppn] = m;
          nand_prog_cycle[ppn] = cycle;
          stat_units_programmed++;
          case (meta_kind(m))
            KIND_DATA: begin
              lpn_copies[int'(meta_name(m))].push_back(ppn);
              check(meta_name(m) < cfg_capacity_units, $sformatf("unit 0x%0h programmed for LPN %0d past the capacity", ppn, meta_name(m)));
              check(meta_seq(m) >= cfg_seq_start, $sformatf("unit 0x%0h sequence 0x%0h below the start 0x%0h", ppn, meta_seq(m), cfg_seq_start));
            end
            KIND_MAP: stat_units_map++;
            KIND_PAD: begin
              stat_units_pad++;
              check(m == {KIND_PAD, 80'd0} && unit_is_zero(prog_data[id][u]),
                    $sformatf("pad unit 0x%0h with metadata 0x%0h or data that is not zero", ppn, m));
            end
            KIND_RAW: ;
            default: fail($sformatf("unit 0x%0h programmed with metadata kind 0x%0h", ppn, meta_kind(m)));
          endcase
          u++;
        end
      end
      if (o.page + 1 > expect_page) nand_next_page[bk] = o.page + 1;
      done_q.push_back(id);
    end else if (o.op == `RNV_FTL_FOP_ERASE) begin
      if (nand_meta.exists(make_ppn(o.sb, 0, o.die, 0)) && meta_kind(nand_meta[make_ppn(o.sb, 0, o.die, 0)]) == KIND_MAP)
        stat_map_block_erases++;
      for (int p = 0; p < cfg_pages; p++) begin
        for (int k = 0; k < 4; k++) begin
          longint unsigned ppn;
          ppn = make_ppn(o.sb, p, o.die, k);
          if (nand_meta.exists(ppn)) begin
            nand_meta.delete(ppn);
            nand_data.delete(ppn);
            nand_prog_cycle.delete(ppn);
          end
        end
      end
      nand_next_page[bk] = 0;
      nand_erase_cycle[bk] = cycle;
      erase_pending_add(bk, -1);
      if (nand_erase_count.exists(bk)) nand_erase_count[bk]++;
      else nand_erase_count[bk] = 1;
      stat_erases++;
      done_q.push_back(id);
    end else begin
      int n;
      n = 0;
      for (int k = 0; k < 4; k++) begin
        if (o.mask[k]) begin
          rd_pkt_t p;
          longint unsigned ppn;
          ppn = make_ppn(o.sb, o.page, o.die, k);
          p.id = id;
          p.unit = k;
          if (unit_programmed(ppn)) begin
            p.data = nand_data[ppn];
            p.meta = nand_meta[ppn];
            p.dstat = `RNV_FTL_RST_CLEAN;
            p.mstat = `RNV_FTL_RST_CLEAN;
            if (meta_kind(p.meta) == KIND_MAP) stat_map_unit_reads++;
          end else begin
            for (int b = 0; b < BEATS_PER_UNIT; b++) p.data[b] = '1;
            p.meta = '1;
            p.dstat = `RNV_FTL_RST_ERASED;
            p.mstat = `RNV_FTL_RST_ERASED;
          end
          rd_q.push_back(p);
          stat_unit_reads++;
          n++;
        end
      end
      rd_left[id] = n;
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NUM_OPS; i++) begin
        op_busy[i] = 0;
        rd_left[i] = 0;
      end
      for (int d = 0; d < 16; d++) die_q[d].delete();
      nand_erase_pending.delete();
      prog_q.delete();
      rd_q.delete();
      done_q.delete();
      rd_active = 0;
      prog_beat = 0;
      cmd_offered = 0;
      prog_offered = 0;
      cmd_ready <= 1'b0;
      prog_tready <= 1'b0;
      read_tvalid <= 1'b0;
      read_tdata <= '0;
      read_tlast <= 1'b0;
      read_tid <= '0;
      read_tdest <= '0;
      read_tuser <= '0;
      done_valid <= 1'b0;
      done_id <= '0;
      done_status <= '0;
    end else begin
      // Take a command
      if (cmd_offered) check(cmd_valid && cmd_word() == cmd_last, "flash command withdrawn or changed while offered");
      cmd_offered = cmd_valid && !cmd_ready;
      cmd_last = cmd_word();
      if (cmd_valid && cmd_ready) accept_cmd();
      cmd_ready <= ($urandom_range(99) < bp_fcmd_ready);

      // Take program data, one packet per unit in the order programs were accepted
      if (prog_offered)
        check(prog_tvalid && {prog_tdata, prog_tid, prog_tdest, prog_tuser, prog_tlast} == prog_last,
              "program data beat withdrawn or changed while offered");
      prog_offered = prog_tvalid && !prog_tready;
      prog_last = {prog_tdata, prog_tid, prog_tdest, prog_tuser, prog_tlast};
      if (prog_tvalid && prog_tready) begin
        if (prog_q.size() == 0) begin
          fail("program data beat with no program operation waiting for data");
        end else begin
          automatic int id;
          automatic int unit;
          id = prog_q[0];
          unit = unit_of(ops[id].mask, ops[id].units_got);
          if (prog_beat == 0)
            check(prog_tid == id && prog_tdest == unit,
                  $sformatf("program data for operation %0d unit %0d, expected operation %0d unit %0d", prog_tid, prog_tdest, id, unit));
          if (prog_beat < BEATS_PER_UNIT) prog_buf[prog_beat] = prog_tdata;
          prog_beat++;
          if (prog_tlast) begin
            check(prog_beat == BEATS_PER_UNIT, $sformatf("program data packet of %0d beats", prog_beat));
            prog_data[id][ops[id].units_got] = prog_buf;
            prog_meta[id][ops[id].units_got] = prog_tuser[95:0];
            ops[id].units_got++;
            prog_beat = 0;
            if (ops[id].units_got == ops[id].units_needed) void'(prog_q.pop_front());
          end else begin
            check(prog_beat < BEATS_PER_UNIT, "program data packet past 128 beats without tlast");
          end
        end
      end
      prog_tready <= ($urandom_range(99) < bp_fprog_ready);

      // Run each die's operations in order
      for (int d = 0; d < cfg_dies; d++) begin
        if (die_q[d].size() > 0) begin
          automatic int id;
          id = die_q[d][0];
          if (!ops[id].started && ops[id].units_got >= ops[id].units_needed) begin
            ops[id].started = 1;
            ops[id].due = cycle + latency(ops[id].op);
          end
          if (ops[id].started && !ops[id].executed && ops[id].due <= cycle) begin
            ops[id].executed = 1;
            execute(id);
            void'(die_q[d].pop_front());
          end
        end
      end

      // Send read data, whole packets
      if (read_tvalid && read_tready) begin
        if (read_tlast) begin
          rd_active = 0;
          read_unit_last_beat[make_ppn(ops[rd_cur.id].sb, ops[rd_cur.id].page, ops[rd_cur.id].die, rd_cur.unit)] = cycle;
          rd_left[rd_cur.id]--;
          if (rd_left[rd_cur.id] == 0) done_q.push_back(rd_cur.id);
        end
        rd_beat++;
        read_tvalid <= 1'b0;
      end
      if (!rd_active && rd_q.size() > 0) begin
        rd_cur = rd_q.pop_front();
        rd_active = 1;
        rd_beat = 0;
      end
      if (rd_active && (!read_tvalid || read_tready) && rd_beat < BEATS_PER_UNIT) begin
        if ($urandom_range(99) < bp_fread_valid) begin
          read_tvalid <= 1'b1;
          read_tdata <= rd_cur.data[rd_beat];
          read_tlast <= (rd_beat == BEATS_PER_UNIT - 1);
          read_tid <= rd_cur.id[`RNV_FTL_OP_ID_W-1:0];
          read_tdest <= rd_cur.unit[1:0];
          read_tuser <= (rd_beat == BEATS_PER_UNIT - 1) ?
                        {rd_cur.mstat[1:0], rd_cur.dstat[1:0], rd_cur.meta} : '0;
        end
      end

      // Report done
      if (done_valid && done_ready) begin
        op_busy[done_id] = 0;
        done_valid <= 1'b0;
      end
      if ((!done_valid || done_ready) && done_q.size() > 0 && $urandom_range(99) < bp_fdone_valid) begin
        automatic int id;
        id = done_q.pop_front();
        done_valid <= 1'b1;
        done_id <= id[`RNV_FTL_OP_ID_W-1:0];
        done_status <= ops[id].status[`RNV_FTL_FST_W-1:0];
      end
    end
  end

endmodule
