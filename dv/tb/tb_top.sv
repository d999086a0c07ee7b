// Top-level testbench
`include "rnv_defs.vh"

module tb_top;
  import tb_pkg::*;

  logic clk;
  logic rst;

  logic [13:0]  s_bar0_awaddr;
  logic         s_bar0_awvalid;
  logic         s_bar0_awready;
  logic [31:0]  s_bar0_wdata;
  logic [3:0]   s_bar0_wstrb;
  logic         s_bar0_wvalid;
  logic         s_bar0_wready;
  logic [1:0]   s_bar0_bresp;
  logic         s_bar0_bvalid;
  logic         s_bar0_bready;
  logic [13:0]  s_bar0_araddr;
  logic         s_bar0_arvalid;
  logic         s_bar0_arready;
  logic [31:0]  s_bar0_rdata;
  logic [1:0]   s_bar0_rresp;
  logic         s_bar0_rvalid;
  logic         s_bar0_rready;

  logic [11:0]  s_fw_awaddr;
  logic         s_fw_awvalid;
  logic         s_fw_awready;
  logic [31:0]  s_fw_wdata;
  logic [3:0]   s_fw_wstrb;
  logic         s_fw_wvalid;
  logic         s_fw_wready;
  logic [1:0]   s_fw_bresp;
  logic         s_fw_bvalid;
  logic         s_fw_bready;
  logic [11:0]  s_fw_araddr;
  logic         s_fw_arvalid;
  logic         s_fw_arready;
  logic [31:0]  s_fw_rdata;
  logic [1:0]   s_fw_rresp;
  logic         s_fw_rvalid;
  logic         s_fw_rready;
  logic         fw_irq;

  logic [1:0]   m_axi_awid;
  logic [63:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [1:0]   m_axi_bid;
  logic [1:0]   m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [1:0]   m_axi_arid;
  logic [63:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [1:0]   m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic         m_media_cmd_valid;
  logic         m_media_cmd_ready;
  logic [6:0]   m_media_cmd_tag;
  logic [7:0]   m_media_cmd_opcode;
  logic [31:0]  m_media_cmd_nsid;
  logic [63:0]  m_media_cmd_slba;
  logic [31:0]  m_media_cmd_cdw12;
  logic [31:0]  m_media_cmd_cdw13;
  logic [31:0]  m_media_cmd_cdw14;
  logic [31:0]  m_media_cmd_cdw15;
  logic [17:0]  m_media_cmd_len;

  logic         m_axis_h2m_tvalid;
  logic         m_axis_h2m_tready;
  logic [255:0] m_axis_h2m_tdata;
  logic [6:0]   m_axis_h2m_tid;
  logic [6:0]   m_axis_h2m_tuser;
  logic         m_axis_h2m_tlast;
  logic         h2m_credit;

  logic         s_axis_m2h_tvalid;
  logic         s_axis_m2h_tready;
  logic [255:0] s_axis_m2h_tdata;
  logic [6:0]   s_axis_m2h_tid;
  logic [5:0]   s_axis_m2h_tuser;
  logic         s_axis_m2h_tlast;

  logic         s_media_done_valid;
  logic         s_media_done_ready;
  logic [6:0]   s_media_done_tag;
  logic [14:0]  s_media_done_status;

  logic         media_abort_req;
  logic         media_abort_ack;

  logic         msix_enable;
  logic         msix_function_mask;
  logic         bus_master_enable;

  string test_name;

  // Clock and cycle count
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rnv_top u_dut (
      .clk                (clk),
      .rst                (rst),
      .s_bar0_awaddr      (s_bar0_awaddr),
      .s_bar0_awvalid     (s_bar0_awvalid),
      .s_bar0_awready     (s_bar0_awready),
      .s_bar0_wdata       (s_bar0_wdata),
      .s_bar0_wstrb       (s_bar0_wstrb),
      .s_bar0_wvalid      (s_bar0_wvalid),
      .s_bar0_wready      (s_bar0_wready),
      .s_bar0_bresp       (s_bar0_bresp),
      .s_bar0_bvalid      (s_bar0_bvalid),
      .s_bar0_bready      (s_bar0_bready),
      .s_bar0_araddr      (s_bar0_araddr),
      .s_bar0_arvalid     (s_bar0_arvalid),
      .s_bar0_arready     (s_bar0_arready),
      .s_bar0_rdata       (s_bar0_rdata),
      .s_bar0_rresp       (s_bar0_rresp),
      .s_bar0_rvalid      (s_bar0_rvalid),
      .s_bar0_rready      (s_bar0_rready),
      .s_fw_awaddr        (s_fw_awaddr),
      .s_fw_awvalid       (s_fw_awvalid),
      .s_fw_awready       (s_fw_awready),
      .s_fw_wdata         (s_fw_wdata),
      .s_fw_wstrb         (s_fw_wstrb),
      .s_fw_wvalid        (s_fw_wvalid),
      .s_fw_wready        (s_fw_wready),
      .s_fw_bresp         (s_fw_bresp),
      .s_fw_bvalid        (s_fw_bvalid),
      .s_fw_bready        (s_fw_bready),
      .s_fw_araddr        (s_fw_araddr),
      .s_fw_arvalid       (s_fw_arvalid),
      .s_fw_arready       (s_fw_arready),
      .s_fw_rdata         (s_fw_rdata),
      .s_fw_rresp         (s_fw_rresp),
      .s_fw_rvalid        (s_fw_rvalid),
      .s_fw_rready        (s_fw_rready),
      .fw_irq             (fw_irq),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_media_cmd_valid  (m_media_cmd_valid),
      .m_media_cmd_ready  (m_media_cmd_ready),
      .m_media_cmd_tag    (m_media_cmd_tag),
      .m_media_cmd_opcode (m_media_cmd_opcode),
      .m_media_cmd_nsid   (m_media_cmd_nsid),
      .m_media_cmd_slba   (m_media_cmd_slba),
      .m_media_cmd_cdw12  (m_media_cmd_cdw12),
      .m_media_cmd_cdw13  (m_media_cmd_cdw13),
      .m_media_cmd_cdw14  (m_media_cmd_cdw14),
      .m_media_cmd_cdw15  (m_media_cmd_cdw15),
      .m_media_cmd_len    (m_media_cmd_len),
      .m_axis_h2m_tvalid  (m_axis_h2m_tvalid),
      .m_axis_h2m_tready  (m_axis_h2m_tready),
      .m_axis_h2m_tdata   (m_axis_h2m_tdata),
      .m_axis_h2m_tid     (m_axis_h2m_tid),
      .m_axis_h2m_tuser   (m_axis_h2m_tuser),
      .m_axis_h2m_tlast   (m_axis_h2m_tlast),
      .h2m_credit         (h2m_credit),
      .s_axis_m2h_tvalid  (s_axis_m2h_tvalid),
      .s_axis_m2h_tready  (s_axis_m2h_tready),
      .s_axis_m2h_tdata   (s_axis_m2h_tdata),
      .s_axis_m2h_tid     (s_axis_m2h_tid),
      .s_axis_m2h_tuser   (s_axis_m2h_tuser),
      .s_axis_m2h_tlast   (s_axis_m2h_tlast),
      .s_media_done_valid (s_media_done_valid),
      .s_media_done_ready (s_media_done_ready),
      .s_media_done_tag   (s_media_done_tag),
      .s_media_done_status(s_media_done_status),
      .media_abort_req    (media_abort_req),
      .media_abort_ack    (media_abort_ack),
      .msix_enable        (msix_enable),
      .msix_function_mask (msix_function_mask),
      .bus_master_enable  (bus_master_enable)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst    (rst),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  tb_ftl u_ftl (
      .clk        (clk),
      .rst        (rst),
      .cmd_valid  (m_media_cmd_valid),
      .cmd_ready  (m_media_cmd_ready),
      .cmd_tag    (m_media_cmd_tag),
      .cmd_opcode (m_media_cmd_opcode),
      .cmd_nsid   (m_media_cmd_nsid),
      .cmd_slba   (m_media_cmd_slba),
      .cmd_cdw12  (m_media_cmd_cdw12),
      .cmd_cdw13  (m_media_cmd_cdw13),
      .cmd_cdw14  (m_media_cmd_cdw14),
      .cmd_cdw15  (m_media_cmd_cdw15),
      .cmd_len    (m_media_cmd_len),
      .h2m_tvalid (m_axis_h2m_tvalid),
      .h2m_tready (m_axis_h2m_tready),
      .h2m_tdata  (m_axis_h2m_tdata),
      .h2m_tid    (m_axis_h2m_tid),
      .h2m_tuser  (m_axis_h2m_tuser),
      .h2m_tlast  (m_axis_h2m_tlast),
      .h2m_credit (h2m_credit),
      .m2h_tvalid (s_axis_m2h_tvalid),
      .m2h_tready (s_axis_m2h_tready),
      .m2h_tdata  (s_axis_m2h_tdata),
      .m2h_tid    (s_axis_m2h_tid),
      .m2h_tuser  (s_axis_m2h_tuser),
      .m2h_tlast  (s_axis_m2h_tlast),
      .done_valid (s_media_done_valid),
      .done_ready (s_media_done_ready),
      .done_tag   (s_media_done_tag),
      .done_status(s_media_done_status),
      .abort_req  (media_abort_req),
      .abort_ack  (media_abort_ack)
  );

  tb_fw u_fw (
      .clk    (clk),
      .rst    (rst),
      .awaddr (s_fw_awaddr),
      .awvalid(s_fw_awvalid),
      .awready(s_fw_awready),
      .wdata  (s_fw_wdata),
      .wstrb  (s_fw_wstrb),
      .wvalid (s_fw_wvalid),
      .wready (s_fw_wready),
      .bresp  (s_fw_bresp),
      .bvalid (s_fw_bvalid),
      .bready (s_fw_bready),
      .araddr (s_fw_araddr),
      .arvalid(s_fw_arvalid),
      .arready(s_fw_arready),
      .rdata  (s_fw_rdata),
      .rresp  (s_fw_rresp),
      .rvalid (s_fw_rvalid),
      .rready (s_fw_rready),
      .fw_irq (fw_irq)
  );

  tb_fw_irq_mon u_irq_mon (
      .clk         (clk),
      .rst         (rst),
      .fw_irq      (fw_irq),
      .fw_awaddr   (s_fw_awaddr),
      .fw_awvalid  (s_fw_awvalid),
      .fw_awready  (s_fw_awready),
      .fw_wdata    (s_fw_wdata),
      .fw_wstrb    (s_fw_wstrb),
      .fw_wvalid   (s_fw_wvalid),
      .fw_wready   (s_fw_wready),
      .fw_bvalid   (s_fw_bvalid),
      .fw_bready   (s_fw_bready),
      .fw_araddr   (s_fw_araddr),
      .fw_arvalid  (s_fw_arvalid),
      .fw_arready  (s_fw_arready),
      .fw_rdata    (s_fw_rdata),
      .fw_rvalid   (s_fw_rvalid),
      .fw_rready   (s_fw_rready),
      .bar0_awaddr (s_bar0_awaddr),
      .bar0_awvalid(s_bar0_awvalid),
      .bar0_awready(s_bar0_awready),
      .bar0_wdata  (s_bar0_wdata),
      .bar0_wstrb  (s_bar0_wstrb),
      .bar0_wvalid (s_bar0_wvalid),
      .bar0_wready (s_bar0_wready),
      .bar0_bvalid (s_bar0_bvalid),
      .bar0_bready (s_bar0_bready),
      .axi_arid    (m_axi_arid),
      .axi_araddr  (m_axi_araddr),
      .axi_arlen   (m_axi_arlen),
      .axi_arvalid (m_axi_arvalid),
      .axi_arready (m_axi_arready),
      .axi_rid     (m_axi_rid),
      .axi_rdata   (m_axi_rdata),
      .axi_rresp   (m_axi_rresp),
      .axi_rlast   (m_axi_rlast),
      .axi_rvalid  (m_axi_rvalid),
      .axi_rready  (m_axi_rready)
  );

  tb_h2m_mon u_h2m_mon (
      .clk         (clk),
      .rst         (rst),
      .cmd_valid   (m_media_cmd_valid),
      .cmd_ready   (m_media_cmd_ready),
      .cmd_tag     (m_media_cmd_tag),
      .cmd_opcode  (m_media_cmd_opcode),
      .cmd_cdw14   (m_media_cmd_cdw14),
      .axi_arid    (m_axi_arid),
      .axi_araddr  (m_axi_araddr),
      .axi_arlen   (m_axi_arlen),
      .axi_arvalid (m_axi_arvalid),
      .axi_arready (m_axi_arready),
      .axi_rid     (m_axi_rid),
      .axi_rresp   (m_axi_rresp),
      .axi_rlast   (m_axi_rlast),
      .axi_rvalid  (m_axi_rvalid),
      .axi_rready  (m_axi_rready),
      .h2m_tvalid  (m_axis_h2m_tvalid),
      .h2m_tready  (m_axis_h2m_tready),
      .h2m_tdata   (m_axis_h2m_tdata),
      .h2m_tid     (m_axis_h2m_tid),
      .h2m_tuser   (m_axis_h2m_tuser),
      .h2m_tlast   (m_axis_h2m_tlast),
      .h2m_credit  (h2m_credit),
      .bar0_awaddr (s_bar0_awaddr),
      .bar0_awvalid(s_bar0_awvalid),
      .bar0_awready(s_bar0_awready),
      .bar0_wdata  (s_bar0_wdata),
      .bar0_wstrb  (s_bar0_wstrb),
      .bar0_wvalid (s_bar0_wvalid),
      .bar0_wready (s_bar0_wready)
  );

`include "tb_host.svh"
`include "tb_tests.svh"
`include "tb_tests_review.svh"
`include "tb_tests_modes.svh"
`include "tb_tests_media.svh"
`include "tb_tests_dispatch.svh"
`include "tb_tests_shutdown.svh"

  // Final report, exactly one result line
  task automatic report();
    u_irq_mon.final_report();
    u_h2m_mon.final_report();
    $display("[%0d] reads %0d writes %0d media commands %0d mailbox %0d posts %0d completed %0d dropped %0d",
             cycle, u_mem.stat_ar, u_mem.stat_aw, u_ftl.stat_cmds, u_fw.stat_mbx, u_fw.stat_posts, n_completed, n_dropped);
    foreach (cover_count[name]) $display("  cover %-28s %0d", name, cover_count[name]);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $error("test %s failed", test_name);
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    longint unsigned limit;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random_rw";
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = (name == "perf") ? 8000000 : 2000000;
    if (!$value$plusargs("LAT_B_FLOOR=%d", lat_b_floor)) lat_b_floor = 0;
    wait (cycle >= limit);
    fail($sformatf("watchdog: test ran past %0d cycles", limit));
    dump_outstanding();
    report();
  end

  initial begin
    rst = 1'b1;
    msix_enable = 1'b1;
    msix_function_mask = 1'b0;
    bus_master_enable = 1'b1;
    bar0_idle();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_rw";
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 0;
    // scarce H2M credits for any test
    if ($value$plusargs("CREDIT_MAX=%d", ftl_credit_max)) $display("FTL model: at most %0d credits outstanding", ftl_credit_max);
    if ($value$plusargs("CREDIT_PCT=%d", ftl_credit_pct)) $display("FTL model: a credit in %0d%% of cycles", ftl_credit_pct);
    $display("test %s", test_name);
    init_pools();
    host_clear();
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    fork
      u_fw.run();
    join_none
    run_test(test_name);
    report();
  end

endmodule
