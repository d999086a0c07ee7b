// Firmware model on the FTL register slave
`include "rnv_ftl_defs.vh"

module tb_ftl_fw (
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
  import tb_ftl_pkg::*;

  // One register access at a time, tasks called from several threads take turns
  bit bus_busy;
  int stat_writes;
  int stat_reads;
  int timeout = 20000;
  // Set by the first access that got no response; later accesses fail at once
  bit broken;

  task automatic lock_bus();
    while (bus_busy) @(posedge clk);
    bus_busy = 1;
  endtask

  task automatic reg_write(input int addr, input bit [31:0] data);
    longint unsigned t0;
    bit aw_done;
    bit w_done;
    if (broken) begin
      fail($sformatf("firmware write of 0x%0h to 0x%03h skipped, the register slave stopped answering", data, addr));
      return;
    end
    lock_bus();
    t0 = cycle;
    aw_done = 0;
    w_done = 0;
    awaddr <= addr[11:0];
    awvalid <= 1'b1;
    wdata <= data;
    wstrb <= 4'hF;
    wvalid <= 1'b1;
    while (!(aw_done && w_done) && !rst && cycle < t0 + timeout) begin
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
    while (!(bvalid && bready) && !rst && cycle < t0 + timeout) @(posedge clk);
    check(cycle < t0 + timeout, $sformatf("firmware write of 0x%0h to 0x%03h took no response", data, addr));
    if (cycle >= t0 + timeout) broken = 1;
    if (!rst) check(bresp == 2'b00, $sformatf("firmware write 0x%03h BRESP %0d", addr, bresp));
    bready <= 1'b0;
    stat_writes++;
    bus_busy = 0;
  endtask

  task automatic reg_read(input int addr, output bit [31:0] data);
    longint unsigned t0;
    data = 0;
    if (broken) begin
      fail($sformatf("firmware read of 0x%03h skipped, the register slave stopped answering", addr));
      return;
    end
    lock_bus();
    t0 = cycle;
    araddr <= addr[11:0];
    arvalid <= 1'b1;
    @(posedge clk);
    while (!(arvalid && arready) && !rst && cycle < t0 + timeout) @(posedge clk);
    arvalid <= 1'b0;
    rready <= 1'b1;
    @(posedge clk);
    while (!(rvalid && rready) && !rst && cycle < t0 + timeout) @(posedge clk);
    data = rdata;
    check(cycle < t0 + timeout, $sformatf("firmware read of 0x%03h took no response", addr));
    if (cycle >= t0 + timeout) broken = 1;
    if (!rst) check(rresp == 2'b00, $sformatf("firmware read 0x%03h RRESP %0d", addr, rresp));
    rready <= 1'b0;
    stat_reads++;
    bus_busy = 0;
  endtask

  task automatic reg_write64(input int addr, input bit [63:0] data);
    reg_write(addr, data[31:0]);
    reg_write(addr + 4, data[63:32]);
  endtask

  task automatic reg_read64(input int addr, output bit [63:0] data);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(addr, lo);
    reg_read(addr + 4, hi);
    data = {hi, lo};
  endtask

  // Poll a register until its masked value matches
  task automatic reg_wait(input int addr, input bit [31:0] mask, input bit [31:0] value, input int limit, output bit ok);
    bit [31:0] v;
    longint unsigned t0;
    t0 = cycle;
    ok = 0;
    while (!ok && cycle < t0 + limit && !rst && !broken) begin
      reg_read(addr, v);
      if ((v & mask) == value) ok = 1;
      else repeat (8) @(posedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      bus_busy = 0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      arvalid <= 1'b0;
      rready <= 1'b0;
      awaddr <= '0;
      wdata <= '0;
      wstrb <= '0;
      araddr <= '0;
    end
  end

endmodule
