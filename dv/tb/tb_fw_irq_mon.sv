// Firmware interrupt monitor
module tb_fw_irq_mon (
    input logic         clk,
    input logic         rst,
    input logic         fw_irq,
    input logic [11:0]  fw_awaddr,
    input logic         fw_awvalid,
    input logic         fw_awready,
    input logic [31:0]  fw_wdata,
    input logic [3:0]   fw_wstrb,
    input logic         fw_wvalid,
    input logic         fw_wready,
    input logic         fw_bvalid,
    input logic         fw_bready,
    input logic [11:0]  fw_araddr,
    input logic         fw_arvalid,
    input logic         fw_arready,
    input logic [31:0]  fw_rdata,
    input logic         fw_rvalid,
    input logic         fw_rready,
    input logic [13:0]  bar0_awaddr,
    input logic         bar0_awvalid,
    input logic         bar0_awready,
    input logic [31:0]  bar0_wdata,
    input logic [3:0]   bar0_wstrb,
    input logic         bar0_wvalid,
    input logic         bar0_wready,
    input logic         bar0_bvalid,
    input logic         bar0_bready,
    input logic [1:0]   axi_arid,
    input logic [63:0]  axi_araddr,
    input logic [7:0]   axi_arlen,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [1:0]   axi_rid,
    input logic [255:0] axi_rdata,
    input logic [1:0]   axi_rresp,
    input logic         axi_rlast,
    input logic         axi_rvalid,
    input logic         axi_rready
);
  import tb_pkg::*;

  // Testbench bounds on fw_irq after a CC.EN change and after a mailbox command is fetched.
  // The specification bounds neither. The second covers the command's way to the mailbox, so
  // it is a progress bound only, set below the host's 30,000-cycle stall limit.
  localparam int EVENT_RISE_LIMIT = 64;
  localparam int MAILBOX_RISE_LIMIT = 20000;
  // a write to the firmware slave has taken effect this many cycles after its response
  localparam int WRITE_SETTLE = 2;

  typedef struct {
    int bit_index;
    longint unsigned cause;
    bit was_high;
    string what;
  } rise_t;

  typedef struct {
    longint unsigned addr;
    int len;
    bit admin;
    bit mailbox;
    bit error;
  } fetch_t;

  // Comparisons made, by kind
  int n_read_high;
  int n_read_low;
  int n_read_masked;
  int n_enable_reads;
  int n_quiet;
  int n_rise;
  int n_rise_held;
  int n_rise_cancelled;
  int rise_worst[2];

  // Firmware interrupt enable as written
  bit [1:0] enable;
  bit enable_known;
  bit enable_moving;
  longint unsigned enable_settle;

  // Firmware write in progress
  bit fw_aw_seen;
  bit fw_w_seen;
  bit fw_wr_wait;
  bit [11:0] fw_wr_addr;
  bit [31:0] fw_wr_data;
  bit [3:0] fw_wr_strb;

  // Firmware read in progress
  bit rd_active;
  bit rd_window;
  bit [11:0] rd_addr;
  longint unsigned rd_ar_cycle;
  bit rd_seen_low;
  bit rd_seen_high;
  bit rd_enable_ok;
  bit rd_enable_known;
  bit rd_quiet_ok;
  longint unsigned rd_quiet_high;
  longint unsigned rd_quiet_start;

  // Interval over which fw_irq must stay low if the next status read shows nothing
  bit quiet_valid;
  longint unsigned quiet_start;
  longint unsigned quiet_high;

  // Host register writes
  bit bar0_aw_seen;
  bit bar0_w_seen;
  bit bar0_wr_wait;
  bit [13:0] bar0_wr_addr;
  bit [31:0] bar0_wr_data;
  bit [3:0] bar0_wr_strb;
  bit [31:0] cc;
  bit [31:0] aqa;
  bit [63:0] asq;
  bit [63:0] admin_base;
  int admin_entries;
  bit in_reset;
  bit rise_event_pending;
  string rise_event_what;

  // Fetches on read ID 0
  fetch_t fetch_q[$];
  int fetch_beat;

  rise_t rises[$];

  function automatic bit enable_stable();
    return enable_known && !enable_moving && cycle >= enable_settle;
  endfunction

  function automatic void expect_rise(int bit_index, string what);
    rise_t r;
    r.bit_index = bit_index;
    r.cause = cycle;
    r.was_high = fw_irq;
    r.what = what;
    rises.push_back(r);
  endfunction

  function automatic void cancel_rises(int bit_index);
    for (int i = rises.size() - 1; i >= 0; i--) begin
      if (bit_index < 0 || rises[i].bit_index == bit_index) begin
        rises.delete(i);
        n_rise_cancelled++;
      end
    end
  endfunction

  function automatic void quiet_restart(longint unsigned start, bit valid);
    quiet_start = start;
    quiet_high = 0;
    quiet_valid = valid;
  endfunction

  // Judge one completed read of the firmware slave
  function automatic void read_done(bit [31:0] data);
    bit expected;
    if (rd_addr == FW_IRQ_ENABLE[11:0] && rd_enable_known) begin
      n_enable_reads++;
      check(data[1:0] == enable, $sformatf("FW_IRQ_ENABLE reads 0x%0h, 0x%0h was written", data, enable));
    end
    if (rd_addr != FW_IRQ_STATUS[11:0]) return;
    if (!rd_enable_ok) return;
    expected = |(data[1:0] & enable);
    if (expected) n_read_high++;
    else if (data[1:0] != 0) n_read_masked++;
    else n_read_low++;
    check(expected ? rd_seen_high : rd_seen_low,
          $sformatf("FW_IRQ_STATUS 0x%0h with enable 0x%0h needs fw_irq %0d, never seen from the AR at %0d to R valid",
                    data, enable, expected, rd_ar_cycle));

    // nothing was pending since the last pop or empty read, so fw_irq must have stayed low
    if (!expected && rd_quiet_ok) begin
      n_quiet++;
      check(rd_quiet_high == 0,
            $sformatf("fw_irq high at cycle %0d although nothing was pending from cycle %0d to the FW_IRQ_STATUS read at %0d",
                      rd_quiet_high, rd_quiet_start, rd_ar_cycle));
    end
    quiet_restart(cycle + 1, !expected);
  endfunction

  // Firmware write taking effect at its response
  function automatic void fw_write_done();
    if (fw_wr_addr == FW_IRQ_ENABLE[11:0]) begin
      if (fw_wr_strb == 4'hF) enable = fw_wr_data[1:0];
      enable_moving = 0;
      enable_settle = cycle + WRITE_SETTLE;
      quiet_restart(cycle + WRITE_SETTLE, 1);
    end
    if (fw_wr_addr == FW_MBX_POP[11:0] || fw_wr_addr == FW_EVT_POP[11:0]) quiet_restart(cycle + WRITE_SETTLE, 1);
  endfunction

  // Host write accepted on BAR0
  function automatic void bar0_write_taken();
    if (bar0_wr_strb != 4'hF) return;
    case (bar0_wr_addr)
      REG_CC[13:0]: begin
        if (!cc[0] && bar0_wr_data[0]) begin
          rise_event_pending = 1;
          rise_event_what = "CC.EN set";
          admin_base = {asq[63:12], 12'h000};
          admin_entries = aqa[11:0] + 1;
          in_reset = 0;
        end
        if (cc[0] && !bar0_wr_data[0]) begin
          rise_event_pending = 1;
          rise_event_what = "CC.EN cleared";
          // a controller reset drops commands fetched but not yet offered
          cancel_rises(0);
          in_reset = 1;
        end
        cc = bar0_wr_data;
      end
      REG_AQA[13:0]: aqa = bar0_wr_data;
      REG_ASQ[13:0]: asq[31:0] = bar0_wr_data;
      REG_ASQ[13:0] + 14'd4: asq[63:32] = bar0_wr_data;
      default: ;
    endcase
  endfunction

  function automatic void clear_all();
    enable_known = 0;
    enable_moving = 0;
    fw_aw_seen = 0;
    fw_w_seen = 0;
    fw_wr_wait = 0;
    rd_active = 0;
    rd_window = 0;
    quiet_valid = 0;
    bar0_aw_seen = 0;
    bar0_w_seen = 0;
    bar0_wr_wait = 0;
    cc = 0;
    aqa = 0;
    asq = 0;
    admin_entries = 0;
    in_reset = 0;
    rise_event_pending = 0;
    fetch_q.delete();
    fetch_beat = 0;
    cancel_rises(-1);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      clear_all();
    end else begin
      // fw_irq against the rise expectations
      for (int i = rises.size() - 1; i >= 0; i--) begin
        if (!enable_stable() || !enable[rises[i].bit_index]) begin
          rises.delete(i);
          n_rise_cancelled++;
        end else if (fw_irq) begin
          int lat;
          lat = int'(cycle - rises[i].cause);
          if (lat > rise_worst[rises[i].bit_index]) rise_worst[rises[i].bit_index] = lat;
          if (rises[i].was_high) n_rise_held++;
          else n_rise++;
          rises.delete(i);
        end else if (cycle > rises[i].cause + (rises[i].bit_index ? EVENT_RISE_LIMIT : MAILBOX_RISE_LIMIT)) begin
          fail($sformatf("fw_irq still low %0d cycles after %s (cycle %0d) with FW_IRQ_ENABLE 0x%0h",
                         cycle - rises[i].cause, rises[i].what, rises[i].cause, enable));
          rises.delete(i);
        end
      end

      // fw_irq over the quiet interval and the read window
      if (in_reset) quiet_valid = 0;
      if (quiet_valid && fw_irq && cycle >= quiet_start && quiet_high == 0) quiet_high = cycle;
      if (rd_window) begin
        if (fw_irq) rd_seen_high = 1;
        else rd_seen_low = 1;
        if (!enable_known || enable_moving) rd_enable_ok = 0;
      end

      // firmware reads
      if (fw_arvalid && fw_arready) begin
        rd_active = 1;
        rd_window = 1;
        rd_addr = fw_araddr;
        rd_ar_cycle = cycle;
        rd_seen_high = fw_irq;
        rd_seen_low = !fw_irq;
        rd_enable_ok = enable_known && !enable_moving;
        rd_enable_known = enable_known && !enable_moving;
        rd_quiet_ok = quiet_valid && !in_reset;
        rd_quiet_high = (quiet_high != 0 && quiet_high <= cycle) ? quiet_high : 0;
        rd_quiet_start = quiet_start;
      end
      if (rd_window && fw_rvalid && cycle > rd_ar_cycle) rd_window = 0;
      if (rd_active && fw_rvalid && fw_rready) begin
        rd_active = 0;
        rd_window = 0;
        read_done(fw_rdata);
      end

      // firmware writes
      if (fw_awvalid && fw_awready) begin
        fw_aw_seen = 1;
        fw_wr_addr = fw_awaddr;
      end
      if (fw_wvalid && fw_wready) begin
        fw_w_seen = 1;
        fw_wr_data = fw_wdata;
        fw_wr_strb = fw_wstrb;
      end
      if (fw_aw_seen && fw_w_seen) begin
        fw_aw_seen = 0;
        fw_w_seen = 0;
        fw_wr_wait = 1;
        if (fw_wr_addr == FW_IRQ_ENABLE[11:0]) begin
          enable_moving = 1;
          if (fw_wr_strb == 4'hF) enable_known = 1;
        end
        // a pop or enable change that lands inside a read leaves that read unjudged for quiet
        if (fw_wr_addr == FW_IRQ_ENABLE[11:0] || fw_wr_addr == FW_MBX_POP[11:0] || fw_wr_addr == FW_EVT_POP[11:0]) begin
          rd_quiet_ok = 0;
          quiet_valid = 0;
        end
      end
      if (fw_wr_wait && fw_bvalid && fw_bready) begin
        fw_wr_wait = 0;
        fw_write_done();
      end

      // host register writes
      if (bar0_awvalid && bar0_awready) begin
        bar0_aw_seen = 1;
        bar0_wr_addr = bar0_awaddr;
      end
      if (bar0_wvalid && bar0_wready) begin
        bar0_w_seen = 1;
        bar0_wr_data = bar0_wdata;
        bar0_wr_strb = bar0_wstrb;
      end
      if (bar0_aw_seen && bar0_w_seen) begin
        bar0_aw_seen = 0;
        bar0_w_seen = 0;
        bar0_wr_wait = 1;
        bar0_write_taken();
      end
      if (bar0_wr_wait && bar0_bvalid && bar0_bready) begin
        bar0_wr_wait = 0;
        // a change of CC.EN always logs an event
        if (rise_event_pending) begin
          rise_event_pending = 0;
          expect_rise(1, rise_event_what);
        end
      end

      // SQ fetches: every admin entry and every I/O entry that is not Read, Write or Flush goes to the mailbox
      if (axi_arvalid && axi_arready && axi_arid == 2'd0) begin
        fetch_t f;
        f.addr = axi_araddr;
        f.len = axi_arlen;
        f.admin = admin_entries > 0 && axi_araddr >= admin_base && axi_araddr < admin_base + 64 * admin_entries;
        f.mailbox = 0;
        f.error = 0;
        fetch_q.push_back(f);
      end
      if (axi_rvalid && axi_rready && axi_rid == 2'd0 && fetch_q.size() > 0) begin
        if (axi_rresp != 2'b00) fetch_q[0].error = 1;
        if (fetch_beat % 2 == 0 && (fetch_q[0].admin || axi_rdata[7:0] > 8'h02)) fetch_q[0].mailbox = 1;
        fetch_beat++;
        if (axi_rlast) begin
          if (fetch_q[0].mailbox && !fetch_q[0].error && !in_reset)
            expect_rise(0, $sformatf("a mailbox command fetched from 0x%0h", fetch_q[0].addr));
          void'(fetch_q.pop_front());
          fetch_beat = 0;
        end
      end
    end
  end

  // Summary, and the checks that the monitor compared anything at all
  function automatic void final_report();
    $display("fw_irq monitor: %0d status reads expecting fw_irq high, %0d low with nothing pending, %0d low with pending bits masked",
             n_read_high, n_read_low, n_read_masked);
    $display("fw_irq monitor: %0d quiet intervals, %0d enable read-backs, %0d rises, %0d already high, %0d cancelled",
             n_quiet, n_enable_reads, n_rise, n_rise_held, n_rise_cancelled);
    $display("fw_irq monitor: worst rise %0d cycles after a CC.EN change, %0d cycles after a mailbox command fetch",
             rise_worst[1], rise_worst[0]);
    check(n_read_high + n_read_low + n_read_masked > 0, "fw_irq was never compared with an FW_IRQ_STATUS read");
    check(n_read_high > 0, "no FW_IRQ_STATUS read expected fw_irq high");
    check(n_rise > 0, "fw_irq never rose after a cause the monitor saw");
  endfunction

endmodule
