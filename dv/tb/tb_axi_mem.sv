// Host memory model with an AXI4 slave
module tb_axi_mem (
    input  logic         clk,
    input  logic         rst,
    input  logic [1:0]   awid,
    input  logic [63:0]  awaddr,
    input  logic [7:0]   awlen,
    input  logic [2:0]   awsize,
    input  logic [1:0]   awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [31:0]  wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [1:0]   bid,
    output logic [1:0]   bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [1:0]   arid,
    input  logic [63:0]  araddr,
    input  logic [7:0]   arlen,
    input  logic [2:0]   arsize,
    input  logic [1:0]   arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [1:0]   rid,
    output logic [255:0] rdata,
    output logic [1:0]   rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import tb_pkg::*;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned due;
    bit err;
  } rd_req_t;

  typedef struct {
    longint unsigned addr;
    int len;
    longint unsigned first;
    bit err;
  } aw_req_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } w_beat_t;

  rd_req_t rd_q0[$];
  rd_req_t rd_q1[$];
  rd_req_t rd_q2[$];
  aw_req_t aw_q[$];
  w_beat_t w_q[$];
  int aw_beat;
  bit aw_err_acc;
  longint unsigned b_due[$];
  bit b_err[$];
  longint unsigned b_addr[$];
  int r_cur;
  longint unsigned aw_wait_since;
  bit aw_waiting;
  int outstanding_wr;
  int outstanding_rd2;

  // PCIe-like host: read latency floor, and percent of cycles a due write response is offered
  int lat_rd_floor = 0;
  int bp_bvalid = 100;

  int stat_ar;
  int stat_aw;
  int stat_rbeats;
  int stat_wbeats;

  function automatic bit crosses_4k(longint unsigned addr, int len);
    longint unsigned last;
    last = {addr[63:5], 5'd0} + (len + 1) * 32 - 1;
    return (last >> 12) != (addr >> 12);
  endfunction

  function automatic bit rd_err_range(longint unsigned addr, int len);
    return rd_err_page.exists(addr >> 12);
  endfunction

  function automatic int pick_rd_id();
    int cand[$];
    if (rd_q0.size() > 0 && rd_q0[0].due <= cycle) cand.push_back(0);
    if (rd_q1.size() > 0 && rd_q1[0].due <= cycle) cand.push_back(1);
    if (rd_q2.size() > 0 && rd_q2[0].due <= cycle) cand.push_back(2);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  function automatic void load_beat(int id);
    rd_req_t r;
    if (id == 0) r = rd_q0[0];
    else if (id == 1) r = rd_q1[0];
    else r = rd_q2[0];
    rid <= id[1:0];
    rdata <= mem_rd_beat({r.addr[63:5], 5'd0} + r.beat * 32);
    rresp <= (r.err || rd_err_beat.exists({r.addr[63:5], 5'd0} + r.beat * 32)) ? 2'b10 : 2'b00;
    rlast <= (r.beat == r.len);
    rvalid <= 1'b1;
  endfunction

  function automatic void advance_beat(int id);
    if (id == 0) begin
      rd_q0[0].beat++;
      if (rd_q0[0].beat > rd_q0[0].len) void'(rd_q0.pop_front());
    end else if (id == 1) begin
      rd_q1[0].beat++;
      if (rd_q1[0].beat > rd_q1[0].len) void'(rd_q1.pop_front());
    end else begin
      rd_q2[0].beat++;
      if (rd_q2[0].beat > rd_q2[0].len) begin
        void'(rd_q2.pop_front());
        outstanding_rd2--;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rd_q0.delete();
      rd_q1.delete();
      rd_q2.delete();
      aw_q.delete();
      w_q.delete();
      b_due.delete();
      b_err.delete();
      b_addr.delete();
      aw_beat = 0;
      aw_err_acc = 0;
      aw_waiting = 0;
      outstanding_wr = 0;
      outstanding_rd2 = 0;
      r_cur = -1;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= 2'd0;
      rresp <= 2'd0;
      rdata <= '0;
      bid <= 2'd0;
      bresp <= 2'd0;
    end else begin
      // accept read requests
      if (arvalid && arid == 2'd0 && ar0_armed) begin
        ar0_armed = 0;
        ar0_first_valid = cycle;
      end
      if (arvalid && arready) begin
        rd_req_t r;
        stat_ar++;
        check(arburst == 2'b01, $sformatf("AR burst type %0d is not INCR", arburst));
        check(arsize == 3'd5, $sformatf("AR size %0d is not 32 bytes", arsize));
        check(!crosses_4k(araddr, arlen), $sformatf("AR 0x%0h len %0d crosses 4 KiB", araddr, arlen));
        check(arid <= 2, $sformatf("AR ID %0d unused by the specification", arid));
        if (arid == 0 || arid == 1) check(arlen <= 7, $sformatf("AR ID %0d burst of %0d beats", arid, arlen + 1));
        mon_read(arid, araddr, arlen);
        r.addr = araddr;
        r.len = arlen;
        r.beat = 0;
        r.due = cycle + lat_rd_floor + $urandom_range(lat_rd_max, 1);
        r.err = rd_err_range(araddr, arlen);
        if (arid == 0) rd_q0.push_back(r);
        else if (arid == 1) rd_q1.push_back(r);
        else begin
          rd_q2.push_back(r);
          outstanding_rd2++;
          check(outstanding_rd2 <= 16, "more than 16 data reads outstanding on ID 2");
        end
      end
      arready <= ($urandom_range(99) < bp_arready) && !mem_ar_hold;

      // return read data, any ID order, each ID in order
      if (rvalid && rready) begin
        stat_rbeats++;
        advance_beat(r_cur);
        r_cur = -1;
      end
      if (!rvalid || rready) begin
        int id;
        id = ($urandom_range(99) < bp_rvalid) ? pick_rd_id() : -1;
        if (id >= 0) begin
          r_cur = id;
          load_beat(id);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // accept write addresses
      if (awvalid && !awready && !aw_waiting) begin
        aw_waiting = 1;
        aw_wait_since = cycle;
      end
      if (awvalid && awready) begin
        aw_req_t a;
        stat_aw++;
        check(awid == 2'd0, $sformatf("AW ID %0d, all writes use ID 0", awid));
        check(awburst == 2'b01, "AW burst type is not INCR");
        check(awsize == 3'd5, "AW size is not 32 bytes");
        check(!crosses_4k(awaddr, awlen), $sformatf("AW 0x%0h len %0d crosses 4 KiB", awaddr, awlen));
        a.addr = awaddr;
        a.len = awlen;
        a.first = aw_waiting ? aw_wait_since : cycle;
        a.err = wr_err_page.exists(awaddr >> 12);
        aw_q.push_back(a);
        aw_waiting = 0;
        outstanding_wr++;
        check(outstanding_wr <= 16, "more than 16 writes unacknowledged");
      end
      awready <= ($urandom_range(99) < bp_awready);

      // accept write data
      if (wvalid && wready) begin
        w_beat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        w_q.push_back(w);
        stat_wbeats++;
      end
      wready <= ($urandom_range(99) < bp_wready);

      // apply write beats in order
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        aw_req_t a;
        w_beat_t w;
        longint unsigned ba;
        a = aw_q[0];
        w = w_q.pop_front();
        ba = {a.addr[63:5], 5'd0} + aw_beat * 32;
        if (aw_beat == 0) check((w.strb & ((32'h1 << a.addr[4:0]) - 1)) == 0, "write strobe below the burst start address");
        check(w.last == (aw_beat == a.len), $sformatf("WLAST %0d on beat %0d of a %0d-beat burst", w.last, aw_beat, a.len + 1));
        mon_write_beat(aw_beat == 0 ? a.addr : ba, a.len, w.data, w.strb, a.first);
        if (!a.err) begin
          for (int i = 0; i < 32; i++) if (w.strb[i]) mem_wr8(ba + i, w.data[8*i +: 8]);
        end
        if (aw_beat == a.len) begin
          void'(aw_q.pop_front());
          aw_beat = 0;
          b_due.push_back(cycle + lat_b_floor + $urandom_range(lat_b_max, 1));
          b_err.push_back(a.err);
          b_addr.push_back(a.addr);
        end else begin
          aw_beat++;
        end
      end

      // return write responses in order
      if (bvalid && bready) begin
        longint unsigned pg;
        pg = b_addr.pop_front() >> 12;
        if (page_owner.exists(pg)) cmds[page_owner[pg]].last_b_cycle = cycle;
        void'(b_due.pop_front());
        void'(b_err.pop_front());
        outstanding_wr--;
        bvalid <= 1'b0;
        if (b_due.size() > 0 && b_due[0] <= cycle && $urandom_range(1) && (bp_bvalid >= 100 || $urandom_range(99) < bp_bvalid)) begin
          bvalid <= 1'b1;
          bresp <= b_err[0] ? 2'b10 : 2'b00;
        end
      end else if (!bvalid && b_due.size() > 0 && b_due[0] <= cycle && (bp_bvalid >= 100 || $urandom_range(99) < bp_bvalid)) begin
        bvalid <= 1'b1;
        bid <= 2'd0;
        bresp <= b_err[0] ? 2'b10 : 2'b00;
      end
    end
  end

endmodule
