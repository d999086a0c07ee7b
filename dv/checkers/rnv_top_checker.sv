// Top-level port protocol checker
`include "rnv_defs.vh"

module rnv_top_checker (
    input wire                          clk,
    input wire                          rst,
    input wire [`RNV_BAR0_ADDR_W-1:0]   s_bar0_awaddr,
    input wire                          s_bar0_awvalid,
    input wire                          s_bar0_awready,
    input wire [`RNV_REG_DATA_W-1:0]    s_bar0_wdata,
    input wire [`RNV_REG_DATA_W/8-1:0]  s_bar0_wstrb,
    input wire                          s_bar0_wvalid,
    input wire                          s_bar0_wready,
    input wire [1:0]                    s_bar0_bresp,
    input wire                          s_bar0_bvalid,
    input wire                          s_bar0_bready,
    input wire [`RNV_BAR0_ADDR_W-1:0]   s_bar0_araddr,
    input wire                          s_bar0_arvalid,
    input wire                          s_bar0_arready,
    input wire [`RNV_REG_DATA_W-1:0]    s_bar0_rdata,
    input wire [1:0]                    s_bar0_rresp,
    input wire                          s_bar0_rvalid,
    input wire                          s_bar0_rready,
    input wire [`RNV_FW_ADDR_W-1:0]     s_fw_awaddr,
    input wire                          s_fw_awvalid,
    input wire                          s_fw_awready,
    input wire [`RNV_REG_DATA_W-1:0]    s_fw_wdata,
    input wire [`RNV_REG_DATA_W/8-1:0]  s_fw_wstrb,
    input wire                          s_fw_wvalid,
    input wire                          s_fw_wready,
    input wire [1:0]                    s_fw_bresp,
    input wire                          s_fw_bvalid,
    input wire                          s_fw_bready,
    input wire [`RNV_FW_ADDR_W-1:0]     s_fw_araddr,
    input wire                          s_fw_arvalid,
    input wire                          s_fw_arready,
    input wire [`RNV_REG_DATA_W-1:0]    s_fw_rdata,
    input wire [1:0]                    s_fw_rresp,
    input wire                          s_fw_rvalid,
    input wire                          s_fw_rready,
    input wire                          fw_irq,
    input wire [`RNV_AXI_ID_W-1:0]      m_axi_awid,
    input wire [`RNV_ADDR_W-1:0]        m_axi_awaddr,
    input wire [`RNV_AXI_LEN_W-1:0]     m_axi_awlen,
    input wire [2:0]                    m_axi_awsize,
    input wire [1:0]                    m_axi_awburst,
    input wire                          m_axi_awvalid,
    input wire                          m_axi_awready,
    input wire [`RNV_DATA_W-1:0]        m_axi_wdata,
    input wire [`RNV_STRB_W-1:0]        m_axi_wstrb,
    input wire                          m_axi_wlast,
    input wire                          m_axi_wvalid,
    input wire                          m_axi_wready,
    input wire [`RNV_AXI_ID_W-1:0]      m_axi_bid,
    input wire [1:0]                    m_axi_bresp,
    input wire                          m_axi_bvalid,
    input wire                          m_axi_bready,
    input wire [`RNV_AXI_ID_W-1:0]      m_axi_arid,
    input wire [`RNV_ADDR_W-1:0]        m_axi_araddr,
    input wire [`RNV_AXI_LEN_W-1:0]     m_axi_arlen,
    input wire [2:0]                    m_axi_arsize,
    input wire [1:0]                    m_axi_arburst,
    input wire                          m_axi_arvalid,
    input wire                          m_axi_arready,
    input wire [`RNV_AXI_ID_W-1:0]      m_axi_rid,
    input wire [`RNV_DATA_W-1:0]        m_axi_rdata,
    input wire [1:0]                    m_axi_rresp,
    input wire                          m_axi_rlast,
    input wire                          m_axi_rvalid,
    input wire                          m_axi_rready,
    input wire                          m_media_cmd_valid,
    input wire                          m_media_cmd_ready,
    input wire [`RNV_TAG_W-1:0]         m_media_cmd_tag,
    input wire [`RNV_OPC_W-1:0]         m_media_cmd_opcode,
    input wire [31:0]                   m_media_cmd_nsid,
    input wire [63:0]                   m_media_cmd_slba,
    input wire [31:0]                   m_media_cmd_cdw12,
    input wire [31:0]                   m_media_cmd_cdw13,
    input wire [31:0]                   m_media_cmd_cdw14,
    input wire [31:0]                   m_media_cmd_cdw15,
    input wire [`RNV_LEN_W-1:0]         m_media_cmd_len,
    input wire                          m_axis_h2m_tvalid,
    input wire                          m_axis_h2m_tready,
    input wire [`RNV_DATA_W-1:0]        m_axis_h2m_tdata,
    input wire [`RNV_TAG_W-1:0]         m_axis_h2m_tid,
    input wire [`RNV_CHUNK_W:0]         m_axis_h2m_tuser,
    input wire                          m_axis_h2m_tlast,
    input wire                          s_axis_m2h_tvalid,
    input wire                          s_axis_m2h_tready,
    input wire [`RNV_DATA_W-1:0]        s_axis_m2h_tdata,
    input wire [`RNV_TAG_W-1:0]         s_axis_m2h_tid,
    input wire [`RNV_CHUNK_W-1:0]       s_axis_m2h_tuser,
    input wire                          s_axis_m2h_tlast,
    input wire                          s_media_done_valid,
    input wire                          s_media_done_ready,
    input wire [`RNV_TAG_W-1:0]         s_media_done_tag,
    input wire [`RNV_STATUS_W-1:0]      s_media_done_status,
    input wire                          media_abort_req,
    input wire                          media_abort_ack,
    input wire                          msix_enable,
    input wire                          msix_function_mask,
    input wire                          bus_master_enable
);

  localparam [13:0] CSTS_ADDR = 14'h001C;
  localparam [13:0] CC_ADDR = 14'h0014;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // Outputs idle in reset
  property p_idle_in_reset;
    @(posedge clk) (rst && $past(rst)) |->
        !(s_bar0_awready || s_bar0_wready || s_bar0_bvalid || s_bar0_arready || s_bar0_rvalid ||
          s_fw_awready || s_fw_wready || s_fw_bvalid || s_fw_arready || s_fw_rvalid ||
          m_axi_awvalid || m_axi_wvalid || m_axi_bready || m_axi_arvalid || m_axi_rready ||
          m_media_cmd_valid || m_axis_h2m_tvalid || s_axis_m2h_tready || s_media_done_ready || media_abort_req);
  endproperty
  a_idle_in_reset: assert property (p_idle_in_reset) else $error("valid or ready output high in reset");

  // Handshake stability, block outputs
  a_aw_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axi_awvalid && !m_axi_awready) |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
    else $error("AW changed before its handshake");
  a_w_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axi_wvalid && !m_axi_wready) |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
    else $error("W changed before its handshake");
  a_ar_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axi_arvalid && !m_axi_arready) |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}))
    else $error("AR changed before its handshake");
  a_cmd_stable: assert property (@(posedge clk) disable iff (rst)
      (m_media_cmd_valid && !m_media_cmd_ready) |=> m_media_cmd_valid && $stable({m_media_cmd_tag, m_media_cmd_opcode, m_media_cmd_nsid,
          m_media_cmd_slba, m_media_cmd_cdw12, m_media_cmd_cdw13, m_media_cmd_cdw14, m_media_cmd_cdw15, m_media_cmd_len}))
    else $error("media command changed before its handshake");
  a_h2m_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axis_h2m_tvalid && !m_axis_h2m_tready) |=> m_axis_h2m_tvalid && $stable({m_axis_h2m_tdata, m_axis_h2m_tid, m_axis_h2m_tuser, m_axis_h2m_tlast}))
    else $error("H2M beat changed before its handshake");
  a_bar0_b_stable: assert property (@(posedge clk) disable iff (rst)
      (s_bar0_bvalid && !s_bar0_bready) |=> s_bar0_bvalid && $stable(s_bar0_bresp))
    else $error("BAR0 B changed before its handshake");
  a_bar0_r_stable: assert property (@(posedge clk) disable iff (rst)
      (s_bar0_rvalid && !s_bar0_rready) |=> s_bar0_rvalid && $stable({s_bar0_rdata, s_bar0_rresp}))
    else $error("BAR0 R changed before its handshake");
  a_fw_b_stable: assert property (@(posedge clk) disable iff (rst)
      (s_fw_bvalid && !s_fw_bready) |=> s_fw_bvalid && $stable(s_fw_bresp))
    else $error("firmware B changed before its handshake");
  a_fw_r_stable: assert property (@(posedge clk) disable iff (rst)
      (s_fw_rvalid && !s_fw_rready) |=> s_fw_rvalid && $stable({s_fw_rdata, s_fw_rresp}))
    else $error("firmware R changed before its handshake");

  // Handshake stability, testbench side
  a_r_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axi_rvalid && !m_axi_rready) |=> m_axi_rvalid && $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
    else $error("R changed before its handshake");
  a_b_stable: assert property (@(posedge clk) disable iff (rst)
      (m_axi_bvalid && !m_axi_bready) |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}))
    else $error("B changed before its handshake");
  a_m2h_stable: assert property (@(posedge clk) disable iff (rst)
      (s_axis_m2h_tvalid && !s_axis_m2h_tready) |=> s_axis_m2h_tvalid && $stable({s_axis_m2h_tdata, s_axis_m2h_tid, s_axis_m2h_tuser, s_axis_m2h_tlast}))
    else $error("M2H beat changed before its handshake");
  a_done_stable: assert property (@(posedge clk) disable iff (rst)
      (s_media_done_valid && !s_media_done_ready) |=> s_media_done_valid && $stable({s_media_done_tag, s_media_done_status}))
    else $error("media done changed before its handshake");

  // Burst rules
  a_aw_burst: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awburst == 2'b01 && m_axi_awsize == 3'd5 && m_axi_awid == `RNV_WID)
    else $error("AW is not an INCR burst of 32-byte beats on ID 0");
  a_ar_burst: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arburst == 2'b01 && m_axi_arsize == 3'd5 && m_axi_arid <= 2'd2)
    else $error("AR is not an INCR burst of 32-byte beats on ID 0 to 2");
  a_ar_short: assert property (@(posedge clk) disable iff (rst)
      (m_axi_arvalid && m_axi_arid != `RNV_RID_DATA) |-> m_axi_arlen <= 8'd7)
    else $error("SQ or list read longer than 8 beats");
  a_aw_4k: assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen}) <= 9'd127)
    else $error("AW crosses a 4 KiB boundary");
  a_ar_4k: assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen}) <= 9'd127)
    else $error("AR crosses a 4 KiB boundary");

  // WLAST on exactly the last beat of each burst
  int aw_lens[$];
  int w_lens[$];
  int w_count;
  int wr_out;
  int rd_data_out;
  int rd_out;
  bit wlast_bad;
  bit h2m_in_packet;
  bit [`RNV_TAG_W-1:0] h2m_tid_reg;
  bit [`RNV_CHUNK_W-1:0] h2m_chunk_reg;
  bit h2m_switch;
  bit rdy_low;
  bit [13:0] bar0_rd_addr;
  bit [13:0] bar0_wr_addr;
  bit [31:0] bar0_wr_data;
  bit bar0_rd_csts;

  always @(posedge clk) begin
    if (rst) begin
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
      wr_out = 0;
      rd_out = 0;
      rd_data_out = 0;
      wlast_bad = 0;
      h2m_in_packet = 0;
      h2m_switch = 0;
      rdy_low = 1;
    end else begin
      wlast_bad = 0;
      h2m_switch = 0;
      if (aw_fire) aw_lens.push_back(m_axi_awlen);
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end else begin
          w_count++;
          if (w_count > 255) wlast_bad = 1;
        end
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) wlast_bad = 1;
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (aw_lens.size() > 0 && w_count > aw_lens[0]) wlast_bad = 1;
      wr_out = wr_out + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
      rd_out = rd_out + (ar_fire ? 1 : 0) - ((r_fire && m_axi_rlast) ? 1 : 0);
      rd_data_out = rd_data_out + ((ar_fire && m_axi_arid == `RNV_RID_DATA) ? 1 : 0)
                  - ((r_fire && m_axi_rlast && m_axi_rid == `RNV_RID_DATA) ? 1 : 0);

      // packets do not interleave inside a packet
      if (m_axis_h2m_tvalid && m_axis_h2m_tready) begin
        if (h2m_in_packet && (m_axis_h2m_tid != h2m_tid_reg || m_axis_h2m_tuser[`RNV_CHUNK_W-1:0] != h2m_chunk_reg)) h2m_switch = 1;
        h2m_in_packet = !m_axis_h2m_tlast;
        h2m_tid_reg = m_axis_h2m_tid;
        h2m_chunk_reg = m_axis_h2m_tuser[`RNV_CHUNK_W-1:0];
      end

      // last CSTS.RDY seen by the host
      if (s_bar0_arvalid && s_bar0_arready) bar0_rd_addr = s_bar0_araddr;
      if (s_bar0_rvalid && s_bar0_rready && bar0_rd_addr == CSTS_ADDR) rdy_low = !s_bar0_rdata[0];
    end
  end

  a_wlast: assert property (@(posedge clk) disable iff (rst) !wlast_bad)
    else $error("WLAST does not match the AW length");
  a_wr_out: assert property (@(posedge clk) disable iff (rst) wr_out <= 16)
    else $error("more than 16 writes unacknowledged");
  a_rd_data_out: assert property (@(posedge clk) disable iff (rst) rd_data_out <= 16)
    else $error("more than 16 data reads outstanding");
  a_h2m_packet: assert property (@(posedge clk) disable iff (rst) !h2m_switch)
    else $error("H2M packets interleave inside a packet");

  // No host access once CSTS.RDY is seen low
  a_no_write_not_ready: assert property (@(posedge clk) disable iff (rst)
      rdy_low |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && wr_out == 0 && rd_out == 0)
    else $error("host access while CSTS.RDY reads 0");

  // Bus master enable holds new requests
  a_bme_ar: assert property (@(posedge clk) disable iff (rst)
      (!bus_master_enable && $past(!bus_master_enable) && !$past(m_axi_arvalid)) |-> !m_axi_arvalid)
    else $error("new AR while bus_master_enable is low");
  a_bme_aw: assert property (@(posedge clk) disable iff (rst)
      (!bus_master_enable && $past(!bus_master_enable) && !$past(m_axi_awvalid)) |-> !m_axi_awvalid)
    else $error("new AW while bus_master_enable is low");

  // Media command fields
  a_cmd_opcode: assert property (@(posedge clk) disable iff (rst)
      m_media_cmd_valid |-> (m_media_cmd_opcode <= `RNV_OPC_READ) &&
                            (m_media_cmd_len <= `RNV_MDTS_BYTES) &&
                            ((m_media_cmd_opcode == `RNV_OPC_FLUSH) == (m_media_cmd_len == 0)))
    else $error("media command with a bad opcode or length");

  // Abort handshake
  a_abort_hold: assert property (@(posedge clk) disable iff (rst)
      (media_abort_req && !media_abort_ack) |=> media_abort_req)
    else $error("media_abort_req fell before the acknowledge");
  a_abort_ack_hold: assert property (@(posedge clk) disable iff (rst)
      (media_abort_ack && media_abort_req) |=> media_abort_ack)
    else $error("media_abort_ack fell before the request");

  // Cover points
  c_abort: cover property (@(posedge clk) media_abort_req && media_abort_ack);
  c_bme_low: cover property (@(posedge clk) !bus_master_enable && m_axi_rvalid);
  c_wr_full: cover property (@(posedge clk) wr_out == 16);
  // H2M keeps one chunk of at most two reads in flight, so the limit of 16 is never
  // reached; the cover shows the largest number it reaches
  c_rd_data_chunk: cover property (@(posedge clk) rd_data_out == 2);
  c_h2m_flag: cover property (@(posedge clk) m_axis_h2m_tvalid && m_axis_h2m_tready && m_axis_h2m_tlast && m_axis_h2m_tuser[`RNV_CHUNK_W]);

endmodule

bind rnv_top rnv_top_checker u_checker (.*);
