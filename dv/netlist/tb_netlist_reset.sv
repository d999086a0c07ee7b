// Netlist reset check
`timescale 1ns / 1ps
`include "rnv_defs.vh"

module tb_netlist_reset;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 200;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int READ_TIMEOUT = 50;
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;
  localparam logic [`RNV_BAR0_ADDR_W-1:0] VS_OFFSET = 'h8;

  logic clk = 1'b0;
  logic rst;

  logic [`RNV_BAR0_ADDR_W-1:0] s_bar0_awaddr;
  logic s_bar0_awvalid;
  wire s_bar0_awready;
  logic [`RNV_REG_DATA_W-1:0] s_bar0_wdata;
  logic [`RNV_REG_DATA_W/8-1:0] s_bar0_wstrb;
  logic s_bar0_wvalid;
  wire s_bar0_wready;
  wire [1:0] s_bar0_bresp;
  wire s_bar0_bvalid;
  logic s_bar0_bready;
  logic [`RNV_BAR0_ADDR_W-1:0] s_bar0_araddr;
  logic s_bar0_arvalid;
  wire s_bar0_arready;
  wire [`RNV_REG_DATA_W-1:0] s_bar0_rdata;
  wire [1:0] s_bar0_rresp;
  wire s_bar0_rvalid;
  logic s_bar0_rready;

  logic [`RNV_FW_ADDR_W-1:0] s_fw_awaddr;
  logic s_fw_awvalid;
  wire s_fw_awready;
  logic [`RNV_REG_DATA_W-1:0] s_fw_wdata;
  logic [`RNV_REG_DATA_W/8-1:0] s_fw_wstrb;
  logic s_fw_wvalid;
  wire s_fw_wready;
  wire [1:0] s_fw_bresp;
  wire s_fw_bvalid;
  logic s_fw_bready;
  logic [`RNV_FW_ADDR_W-1:0] s_fw_araddr;
  logic s_fw_arvalid;
  wire s_fw_arready;
  wire [`RNV_REG_DATA_W-1:0] s_fw_rdata;
  wire [1:0] s_fw_rresp;
  wire s_fw_rvalid;
  logic s_fw_rready;
  wire fw_irq;

  wire [`RNV_AXI_ID_W-1:0] m_axi_awid;
  wire [`RNV_ADDR_W-1:0] m_axi_awaddr;
  wire [`RNV_AXI_LEN_W-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [`RNV_DATA_W-1:0] m_axi_wdata;
  wire [`RNV_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready;
  logic [`RNV_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  wire m_axi_bready;
  wire [`RNV_AXI_ID_W-1:0] m_axi_arid;
  wire [`RNV_ADDR_W-1:0] m_axi_araddr;
  wire [`RNV_AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  logic m_axi_arready;
  logic [`RNV_AXI_ID_W-1:0] m_axi_rid;
  logic [`RNV_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  wire m_axi_rready;

  wire m_media_cmd_valid;
  logic m_media_cmd_ready;
  wire [`RNV_TAG_W-1:0] m_media_cmd_tag;
  wire [`RNV_OPC_W-1:0] m_media_cmd_opcode;
  wire [31:0] m_media_cmd_nsid;
  wire [63:0] m_media_cmd_slba;
  wire [31:0] m_media_cmd_cdw12;
  wire [31:0] m_media_cmd_cdw13;
  wire [31:0] m_media_cmd_cdw14;
  wire [31:0] m_media_cmd_cdw15;
  wire [`RNV_LEN_W-1:0] m_media_cmd_len;

  wire m_axis_h2m_tvalid;
  logic m_axis_h2m_tready;
  wire [`RNV_DATA_W-1:0] m_axis_h2m_tdata;
  wire [`RNV_TAG_W-1:0] m_axis_h2m_tid;
  wire [`RNV_CHUNK_W:0] m_axis_h2m_tuser;
  wire m_axis_h2m_tlast;

  logic s_axis_m2h_tvalid;
  wire s_axis_m2h_tready;
  logic [`RNV_DATA_W-1:0] s_axis_m2h_tdata;
  logic [`RNV_TAG_W-1:0] s_axis_m2h_tid;
  logic [`RNV_CHUNK_W-1:0] s_axis_m2h_tuser;
  logic s_axis_m2h_tlast;

  logic s_media_done_valid;
  wire s_media_done_ready;
  logic [`RNV_TAG_W-1:0] s_media_done_tag;
  logic [`RNV_STATUS_W-1:0] s_media_done_status;

  wire media_abort_req;
  logic media_abort_ack;

  logic msix_enable;
  logic msix_function_mask;
  logic bus_master_enable;

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  rnv_top dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_bar0_awaddr       (s_bar0_awaddr),
      .s_bar0_awvalid      (s_bar0_awvalid),
      .s_bar0_awready      (s_bar0_awready),
      .s_bar0_wdata        (s_bar0_wdata),
      .s_bar0_wstrb        (s_bar0_wstrb),
      .s_bar0_wvalid       (s_bar0_wvalid),
      .s_bar0_wready       (s_bar0_wready),
      .s_bar0_bresp        (s_bar0_bresp),
      .s_bar0_bvalid       (s_bar0_bvalid),
      .s_bar0_bready       (s_bar0_bready),
      .s_bar0_araddr       (s_bar0_araddr),
      .s_bar0_arvalid      (s_bar0_arvalid),
      .s_bar0_arready      (s_bar0_arready),
      .s_bar0_rdata        (s_bar0_rdata),
      .s_bar0_rresp        (s_bar0_rresp),
      .s_bar0_rvalid       (s_bar0_rvalid),
      .s_bar0_rready       (s_bar0_rready),
      .s_fw_awaddr         (s_fw_awaddr),
      .s_fw_awvalid        (s_fw_awvalid),
      .s_fw_awready        (s_fw_awready),
      .s_fw_wdata          (s_fw_wdata),
      .s_fw_wstrb          (s_fw_wstrb),
      .s_fw_wvalid         (s_fw_wvalid),
      .s_fw_wready         (s_fw_wready),
      .s_fw_bresp          (s_fw_bresp),
      .s_fw_bvalid         (s_fw_bvalid),
      .s_fw_bready         (s_fw_bready),
      .s_fw_araddr         (s_fw_araddr),
      .s_fw_arvalid        (s_fw_arvalid),
      .s_fw_arready        (s_fw_arready),
      .s_fw_rdata          (s_fw_rdata),
      .s_fw_rresp          (s_fw_rresp),
      .s_fw_rvalid         (s_fw_rvalid),
      .s_fw_rready         (s_fw_rready),
      .fw_irq              (fw_irq),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_media_cmd_valid   (m_media_cmd_valid),
      .m_media_cmd_ready   (m_media_cmd_ready),
      .m_media_cmd_tag     (m_media_cmd_tag),
      .m_media_cmd_opcode  (m_media_cmd_opcode),
      .m_media_cmd_nsid    (m_media_cmd_nsid),
      .m_media_cmd_slba    (m_media_cmd_slba),
      .m_media_cmd_cdw12   (m_media_cmd_cdw12),
      .m_media_cmd_cdw13   (m_media_cmd_cdw13),
      .m_media_cmd_cdw14   (m_media_cmd_cdw14),
      .m_media_cmd_cdw15   (m_media_cmd_cdw15),
      .m_media_cmd_len     (m_media_cmd_len),
      .m_axis_h2m_tvalid   (m_axis_h2m_tvalid),
      .m_axis_h2m_tready   (m_axis_h2m_tready),
      .m_axis_h2m_tdata    (m_axis_h2m_tdata),
      .m_axis_h2m_tid      (m_axis_h2m_tid),
      .m_axis_h2m_tuser    (m_axis_h2m_tuser),
      .m_axis_h2m_tlast    (m_axis_h2m_tlast),
      .s_axis_m2h_tvalid   (s_axis_m2h_tvalid),
      .s_axis_m2h_tready   (s_axis_m2h_tready),
      .s_axis_m2h_tdata    (s_axis_m2h_tdata),
      .s_axis_m2h_tid      (s_axis_m2h_tid),
      .s_axis_m2h_tuser    (s_axis_m2h_tuser),
      .s_axis_m2h_tlast    (s_axis_m2h_tlast),
      .s_media_done_valid  (s_media_done_valid),
      .s_media_done_ready  (s_media_done_ready),
      .s_media_done_tag    (s_media_done_tag),
      .s_media_done_status (s_media_done_status),
      .media_abort_req     (media_abort_req),
      .media_abort_ack     (media_abort_ack),
      .msix_enable         (msix_enable),
      .msix_function_mask  (msix_function_mask),
      .bus_master_enable   (bus_master_enable)
  );

  // Control outputs, one bit each
  wire [19:0] control = {
    s_bar0_awready, s_bar0_wready, s_bar0_bvalid, s_bar0_arready, s_bar0_rvalid,
    s_fw_awready, s_fw_wready, s_fw_bvalid, s_fw_arready, s_fw_rvalid,
    fw_irq, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
    m_axi_rready, m_media_cmd_valid, m_axis_h2m_tvalid, s_axis_m2h_tready,
    s_media_done_ready
  };
  wire [18:0] handshake_outputs = {
    s_bar0_awready, s_bar0_wready, s_bar0_bvalid, s_bar0_arready, s_bar0_rvalid,
    s_fw_awready, s_fw_wready, s_fw_bvalid, s_fw_arready, s_fw_rvalid,
    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
    m_axi_rready, m_media_cmd_valid, m_axis_h2m_tvalid, s_axis_m2h_tready,
    s_media_done_ready
  };
  wire abort_known = !$isunknown(media_abort_req);

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Drive every input idle
  task automatic drive_idle();
    s_bar0_awaddr = '0;
    s_bar0_awvalid = 1'b0;
    s_bar0_wdata = '0;
    s_bar0_wstrb = '0;
    s_bar0_wvalid = 1'b0;
    s_bar0_bready = 1'b1;
    s_bar0_araddr = '0;
    s_bar0_arvalid = 1'b0;
    s_bar0_rready = 1'b1;
    s_fw_awaddr = '0;
    s_fw_awvalid = 1'b0;
    s_fw_wdata = '0;
    s_fw_wstrb = '0;
    s_fw_wvalid = 1'b0;
    s_fw_bready = 1'b1;
    s_fw_araddr = '0;
    s_fw_arvalid = 1'b0;
    s_fw_rready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b1;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_media_cmd_ready = 1'b1;
    m_axis_h2m_tready = 1'b1;
    s_axis_m2h_tvalid = 1'b0;
    s_axis_m2h_tdata = '0;
    s_axis_m2h_tid = '0;
    s_axis_m2h_tuser = '0;
    s_axis_m2h_tlast = 1'b0;
    s_media_done_valid = 1'b0;
    s_media_done_tag = '0;
    s_media_done_status = '0;
    media_abort_ack = 1'b0;
    msix_enable = 1'b0;
    msix_function_mask = 1'b0;
    bus_master_enable = 1'b1;
  endtask

  initial begin
    drive_idle();
    rst = 1'b1;

    // Hold reset from unknown state
    $display("netlist: reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    check(!$isunknown(control), $sformatf("control outputs unknown in reset: %b", control));
    check(handshake_outputs == '0, $sformatf("valid or ready high in reset: %b", handshake_outputs));
    check(abort_known, "media_abort_req unknown in reset");

    // Release reset and stay idle
    @(negedge clk);
    rst = 1'b0;
    $display("netlist: reset released, %0d idle cycles", IDLE_CYCLES);
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #0.5;
      check(!$isunknown(control), $sformatf("control outputs unknown after reset: %b", control));
      check(abort_known, "media_abort_req unknown after reset");
    end

    // Read the version register
    $display("netlist: reading VS");
    @(negedge clk);
    s_bar0_araddr = VS_OFFSET;
    s_bar0_arvalid = 1'b1;
    begin : read_address
      for (int wait_cycles = 0; wait_cycles < READ_TIMEOUT; wait_cycles++) begin
        @(posedge clk);
        if (s_bar0_arready) begin
          disable read_address;
        end
      end
      check(1'b0, "VS read address not accepted");
    end
    @(negedge clk);
    s_bar0_arvalid = 1'b0;
    begin : read_data
      for (int wait_cycles = 0; wait_cycles < READ_TIMEOUT; wait_cycles++) begin
        if (s_bar0_rvalid) begin
          check(s_bar0_rresp == 2'b00, $sformatf("VS read response %b", s_bar0_rresp));
          check(s_bar0_rdata === VS_VALUE, $sformatf("VS read %h, expected %h", s_bar0_rdata, VS_VALUE));
          disable read_data;
        end
        @(negedge clk);
      end
      check(1'b0, "VS read data never arrived");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "netlist reset check failed");
    end
    $finish;
  end

endmodule
