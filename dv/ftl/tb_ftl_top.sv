// FTL testbench top
`include "rnv_ftl_defs.vh"

module tb_ftl_top;
  import tb_ftl_pkg::*;

  logic clk;
  logic rst;

  logic                              media_cmd_valid;
  logic                              media_cmd_ready;
  logic [6:0]                        media_cmd_tag;
  logic [7:0]                        media_cmd_opcode;
  logic [31:0]                       media_cmd_nsid;
  logic [63:0]                       media_cmd_slba;
  logic [31:0]                       media_cmd_cdw12;
  logic [31:0]                       media_cmd_cdw13;
  logic [31:0]                       media_cmd_cdw14;
  logic [31:0]                       media_cmd_cdw15;
  logic [17:0]                       media_cmd_len;
  logic                              h2m_tvalid;
  logic                              h2m_tready;
  logic [255:0]                      h2m_tdata;
  logic [6:0]                        h2m_tid;
  logic [6:0]                        h2m_tuser;
  logic                              h2m_tlast;
  logic                              h2m_credit;
  logic                              m2h_tvalid;
  logic                              m2h_tready;
  logic [255:0]                      m2h_tdata;
  logic [6:0]                        m2h_tid;
  logic [5:0]                        m2h_tuser;
  logic                              m2h_tlast;
  logic                              media_done_valid;
  logic                              media_done_ready;
  logic [6:0]                        media_done_tag;
  logic [14:0]                       media_done_status;
  logic                              media_abort_req;
  logic                              media_abort_ack;

  logic [`RNV_FTL_MAP_ID_W-1:0]      map_awid;
  logic [63:0]                       map_awaddr;
  logic [7:0]                        map_awlen;
  logic [2:0]                        map_awsize;
  logic [1:0]                        map_awburst;
  logic                              map_awvalid;
  logic                              map_awready;
  logic [63:0]                       map_wdata;
  logic [7:0]                        map_wstrb;
  logic                              map_wlast;
  logic                              map_wvalid;
  logic                              map_wready;
  logic [`RNV_FTL_MAP_ID_W-1:0]      map_bid;
  logic [1:0]                        map_bresp;
  logic                              map_bvalid;
  logic                              map_bready;
  logic [`RNV_FTL_MAP_ID_W-1:0]      map_arid;
  logic [63:0]                       map_araddr;
  logic [7:0]                        map_arlen;
  logic [2:0]                        map_arsize;
  logic [1:0]                        map_arburst;
  logic                              map_arvalid;
  logic                              map_arready;
  logic [`RNV_FTL_MAP_ID_W-1:0]      map_rid;
  logic [63:0]                       map_rdata;
  logic [1:0]                        map_rresp;
  logic                              map_rlast;
  logic                              map_rvalid;
  logic                              map_rready;

  logic                              flash_cmd_valid;
  logic                              flash_cmd_ready;
  logic [`RNV_FTL_OP_ID_W-1:0]       flash_cmd_id;
  logic [`RNV_FTL_FOP_W-1:0]         flash_cmd_op;
  logic [`RNV_FTL_DIE_W-1:0]         flash_cmd_die;
  logic [`RNV_FTL_SB_W-1:0]          flash_cmd_block;
  logic [`RNV_FTL_PAGE_W-1:0]        flash_cmd_page;
  logic [3:0]                        flash_cmd_units;
  logic                              fprog_tvalid;
  logic                              fprog_tready;
  logic [255:0]                      fprog_tdata;
  logic [`RNV_FTL_OP_ID_W-1:0]       fprog_tid;
  logic [`RNV_FTL_UNIT_W-1:0]        fprog_tdest;
  logic [`RNV_FTL_FPROG_USER_W-1:0]  fprog_tuser;
  logic                              fprog_tlast;
  logic                              fread_tvalid;
  logic                              fread_tready;
  logic [255:0]                      fread_tdata;
  logic [`RNV_FTL_OP_ID_W-1:0]       fread_tid;
  logic [`RNV_FTL_UNIT_W-1:0]        fread_tdest;
  logic [`RNV_FTL_FREAD_USER_W-1:0]  fread_tuser;
  logic                              fread_tlast;
  logic                              flash_done_valid;
  logic                              flash_done_ready;
  logic [`RNV_FTL_OP_ID_W-1:0]       flash_done_id;
  logic [`RNV_FTL_FST_W-1:0]         flash_done_status;

  logic [11:0]                       fw_awaddr;
  logic                              fw_awvalid;
  logic                              fw_awready;
  logic [31:0]                       fw_wdata;
  logic [3:0]                        fw_wstrb;
  logic                              fw_wvalid;
  logic                              fw_wready;
  logic [1:0]                        fw_bresp;
  logic                              fw_bvalid;
  logic                              fw_bready;
  logic [11:0]                       fw_araddr;
  logic                              fw_arvalid;
  logic                              fw_arready;
  logic [31:0]                       fw_rdata;
  logic [1:0]                        fw_rresp;
  logic                              fw_rvalid;
  logic                              fw_rready;
  logic                              fw_irq;

  string test_name;
  longint unsigned watchdog_limit;

  // Clock and cycle count
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rnv_ftl_top u_dut (
      .clk                (clk),
      .rst                (rst),
      .s_media_cmd_valid  (media_cmd_valid),
      .s_media_cmd_ready  (media_cmd_ready),
      .s_media_cmd_tag    (media_cmd_tag),
      .s_media_cmd_opcode (media_cmd_opcode),
      .s_media_cmd_nsid   (media_cmd_nsid),
      .s_media_cmd_slba   (media_cmd_slba),
      .s_media_cmd_cdw12  (media_cmd_cdw12),
      .s_media_cmd_cdw13  (media_cmd_cdw13),
      .s_media_cmd_cdw14  (media_cmd_cdw14),
      .s_media_cmd_cdw15  (media_cmd_cdw15),
      .s_media_cmd_len    (media_cmd_len),
      .s_axis_h2m_tvalid  (h2m_tvalid),
      .s_axis_h2m_tready  (h2m_tready),
      .s_axis_h2m_tdata   (h2m_tdata),
      .s_axis_h2m_tid     (h2m_tid),
      .s_axis_h2m_tuser   (h2m_tuser),
      .s_axis_h2m_tlast   (h2m_tlast),
      .h2m_credit         (h2m_credit),
      .m_axis_m2h_tvalid  (m2h_tvalid),
      .m_axis_m2h_tready  (m2h_tready),
      .m_axis_m2h_tdata   (m2h_tdata),
      .m_axis_m2h_tid     (m2h_tid),
      .m_axis_m2h_tuser   (m2h_tuser),
      .m_axis_m2h_tlast   (m2h_tlast),
      .m_media_done_valid (media_done_valid),
      .m_media_done_ready (media_done_ready),
      .m_media_done_tag   (media_done_tag),
      .m_media_done_status(media_done_status),
      .media_abort_req    (media_abort_req),
      .media_abort_ack    (media_abort_ack),
      .m_map_awid         (map_awid),
      .m_map_awaddr       (map_awaddr),
      .m_map_awlen        (map_awlen),
      .m_map_awsize       (map_awsize),
      .m_map_awburst      (map_awburst),
      .m_map_awvalid      (map_awvalid),
      .m_map_awready      (map_awready),
      .m_map_wdata        (map_wdata),
      .m_map_wstrb        (map_wstrb),
      .m_map_wlast        (map_wlast),
      .m_map_wvalid       (map_wvalid),
      .m_map_wready       (map_wready),
      .m_map_bid          (map_bid),
      .m_map_bresp        (map_bresp),
      .m_map_bvalid       (map_bvalid),
      .m_map_bready       (map_bready),
      .m_map_arid         (map_arid),
      .m_map_araddr       (map_araddr),
      .m_map_arlen        (map_arlen),
      .m_map_arsize       (map_arsize),
      .m_map_arburst      (map_arburst),
      .m_map_arvalid      (map_arvalid),
      .m_map_arready      (map_arready),
      .m_map_rid          (map_rid),
      .m_map_rdata        (map_rdata),
      .m_map_rresp        (map_rresp),
      .m_map_rlast        (map_rlast),
      .m_map_rvalid       (map_rvalid),
      .m_map_rready       (map_rready),
      .m_flash_cmd_valid  (flash_cmd_valid),
      .m_flash_cmd_ready  (flash_cmd_ready),
      .m_flash_cmd_id     (flash_cmd_id),
      .m_flash_cmd_op     (flash_cmd_op),
      .m_flash_cmd_die    (flash_cmd_die),
      .m_flash_cmd_block  (flash_cmd_block),
      .m_flash_cmd_page   (flash_cmd_page),
      .m_flash_cmd_units  (flash_cmd_units),
      .m_axis_fprog_tvalid(fprog_tvalid),
      .m_axis_fprog_tready(fprog_tready),
      .m_axis_fprog_tdata (fprog_tdata),
      .m_axis_fprog_tid   (fprog_tid),
      .m_axis_fprog_tdest (fprog_tdest),
      .m_axis_fprog_tuser (fprog_tuser),
      .m_axis_fprog_tlast (fprog_tlast),
      .s_axis_fread_tvalid(fread_tvalid),
      .s_axis_fread_tready(fread_tready),
      .s_axis_fread_tdata (fread_tdata),
      .s_axis_fread_tid   (fread_tid),
      .s_axis_fread_tdest (fread_tdest),
      .s_axis_fread_tuser (fread_tuser),
      .s_axis_fread_tlast (fread_tlast),
      .s_flash_done_valid (flash_done_valid),
      .s_flash_done_ready (flash_done_ready),
      .s_flash_done_id    (flash_done_id),
      .s_flash_done_status(flash_done_status),
      .s_fw_awaddr        (fw_awaddr),
      .s_fw_awvalid       (fw_awvalid),
      .s_fw_awready       (fw_awready),
      .s_fw_wdata         (fw_wdata),
      .s_fw_wstrb         (fw_wstrb),
      .s_fw_wvalid        (fw_wvalid),
      .s_fw_wready        (fw_wready),
      .s_fw_bresp         (fw_bresp),
      .s_fw_bvalid        (fw_bvalid),
      .s_fw_bready        (fw_bready),
      .s_fw_araddr        (fw_araddr),
      .s_fw_arvalid       (fw_arvalid),
      .s_fw_arready       (fw_arready),
      .s_fw_rdata         (fw_rdata),
      .s_fw_rresp         (fw_rresp),
      .s_fw_rvalid        (fw_rvalid),
      .s_fw_rready        (fw_rready),
      .fw_irq             (fw_irq)
  );

  tb_ftl_media u_media (
      .clk        (clk),
      .rst        (rst),
      .cmd_valid  (media_cmd_valid),
      .cmd_ready  (media_cmd_ready),
      .cmd_tag    (media_cmd_tag),
      .cmd_opcode (media_cmd_opcode),
      .cmd_nsid   (media_cmd_nsid),
      .cmd_slba   (media_cmd_slba),
      .cmd_cdw12  (media_cmd_cdw12),
      .cmd_cdw13  (media_cmd_cdw13),
      .cmd_cdw14  (media_cmd_cdw14),
      .cmd_cdw15  (media_cmd_cdw15),
      .cmd_len    (media_cmd_len),
      .h2m_tvalid (h2m_tvalid),
      .h2m_tready (h2m_tready),
      .h2m_tdata  (h2m_tdata),
      .h2m_tid    (h2m_tid),
      .h2m_tuser  (h2m_tuser),
      .h2m_tlast  (h2m_tlast),
      .h2m_credit (h2m_credit),
      .m2h_tvalid (m2h_tvalid),
      .m2h_tready (m2h_tready),
      .m2h_tdata  (m2h_tdata),
      .m2h_tid    (m2h_tid),
      .m2h_tuser  (m2h_tuser),
      .m2h_tlast  (m2h_tlast),
      .done_valid (media_done_valid),
      .done_ready (media_done_ready),
      .done_tag   (media_done_tag),
      .done_status(media_done_status),
      .abort_req  (media_abort_req),
      .abort_ack  (media_abort_ack)
  );

  tb_ftl_map_mem #(
      .ID_W(`RNV_FTL_MAP_ID_W)
  ) u_map (
      .clk    (clk),
      .rst    (rst),
      .awid   (map_awid),
      .awaddr (map_awaddr),
      .awlen  (map_awlen),
      .awsize (map_awsize),
      .awburst(map_awburst),
      .awvalid(map_awvalid),
      .awready(map_awready),
      .wdata  (map_wdata),
      .wstrb  (map_wstrb),
      .wlast  (map_wlast),
      .wvalid (map_wvalid),
      .wready (map_wready),
      .bid    (map_bid),
      .bresp  (map_bresp),
      .bvalid (map_bvalid),
      .bready (map_bready),
      .arid   (map_arid),
      .araddr (map_araddr),
      .arlen  (map_arlen),
      .arsize (map_arsize),
      .arburst(map_arburst),
      .arvalid(map_arvalid),
      .arready(map_arready),
      .rid    (map_rid),
      .rdata  (map_rdata),
      .rresp  (map_rresp),
      .rlast  (map_rlast),
      .rvalid (map_rvalid),
      .rready (map_rready)
  );

  tb_ftl_nand u_nand (
      .clk        (clk),
      .rst        (rst),
      .cmd_valid  (flash_cmd_valid),
      .cmd_ready  (flash_cmd_ready),
      .cmd_id     (flash_cmd_id),
      .cmd_op     (flash_cmd_op),
      .cmd_die    (flash_cmd_die),
      .cmd_block  (flash_cmd_block),
      .cmd_page   (flash_cmd_page),
      .cmd_mask   (flash_cmd_units),
      .prog_tvalid(fprog_tvalid),
      .prog_tready(fprog_tready),
      .prog_tdata (fprog_tdata),
      .prog_tid   (fprog_tid),
      .prog_tdest (fprog_tdest),
      .prog_tlast (fprog_tlast),
      .prog_tuser (fprog_tuser),
      .read_tvalid(fread_tvalid),
      .read_tready(fread_tready),
      .read_tdata (fread_tdata),
      .read_tlast (fread_tlast),
      .read_tid   (fread_tid),
      .read_tdest (fread_tdest),
      .read_tuser (fread_tuser),
      .done_valid (flash_done_valid),
      .done_ready (flash_done_ready),
      .done_id    (flash_done_id),
      .done_status(flash_done_status)
  );

  tb_ftl_fw u_fw (
      .clk    (clk),
      .rst    (rst),
      .awaddr (fw_awaddr),
      .awvalid(fw_awvalid),
      .awready(fw_awready),
      .wdata  (fw_wdata),
      .wstrb  (fw_wstrb),
      .wvalid (fw_wvalid),
      .wready (fw_wready),
      .bresp  (fw_bresp),
      .bvalid (fw_bvalid),
      .bready (fw_bready),
      .araddr (fw_araddr),
      .arvalid(fw_arvalid),
      .arready(fw_arready),
      .rdata  (fw_rdata),
      .rresp  (fw_rresp),
      .rvalid (fw_rvalid),
      .rready (fw_rready),
      .fw_irq (fw_irq)
  );

  // No transfer is offered or accepted in reset
  always @(posedge clk) begin
    if (rst && cycle > 2) begin
      check(!media_cmd_ready && !h2m_tready && !h2m_credit && !m2h_tvalid && !media_done_valid && !media_abort_ack,
            "media port active in reset");
      check(!map_awvalid && !map_wvalid && !map_arvalid && !flash_cmd_valid && !fprog_tvalid,
            "map or flash port active in reset");
    end
  end

`include "tb_ftl_helpers.svh"
`include "tb_ftl_bringup.svh"
`include "tb_ftl_audit.svh"
`include "tb_ftl_tests.svh"
`include "tb_ftl_perf.svh"
`include "tb_ftl_tests_repair.svh"
`include "tb_ftl_tests_store.svh"
`include "tb_ftl_tests_ops.svh"
`include "tb_ftl_tests_pick.svh"
`include "tb_ftl_tests_abort_random.svh"
`include "tb_ftl_tests_abort.svh"

  // Final report, one result line
  task automatic report();
    $display("[%0d] commands %0d done %0d (%0d with an error status), H2M beats %0d, M2H beats %0d", cycle,
             n_submitted, n_done, n_bad_done, u_media.stat_h2m_beats, u_media.stat_m2h_beats);
    $display("[%0d] flash: reads %0d programs %0d erases %0d, units programmed %0d (map %0d pad %0d)", cycle,
             u_nand.stat_reads, u_nand.stat_programs, u_nand.stat_erase_ops, stat_units_programmed, stat_units_map,
             stat_units_pad);
    $display("[%0d] map memory: reads %0d writes %0d, most reads outstanding %0d, reads served ahead of a write %0d",
             cycle, u_map.stat_ar, u_map.stat_aw, u_map.rd_outstanding_max, u_map.stat_early);
    foreach (figure_lines[i]) $display("  figure %s", figure_lines[i]);
    foreach (cover_count[name]) $display("  cover %s %0d", name, cover_count[name]);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $error("test %s failed", test_name);
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", watchdog_limit)) watchdog_limit = 3000000;
    wait (cycle >= watchdog_limit);
    fail($sformatf("watchdog: test ran past %0d cycles", watchdog_limit));
    dump_state();
    report();
  end

  initial begin
    rst = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 0;
    if (!$value$plusargs("FAIL_PRINT=%d", fail_print_limit)) fail_print_limit = 60;
    $display("test %s", test_name);
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    run_test(test_name);
    report();
  end

endmodule
