// Map engine unit test
`include "rnv_ftl_defs.vh"

module tb_map;

    localparam WATCHDOG   = 3000000;
    localparam NSEG       = 6;
    localparam NFRAMES    = 4;
    localparam NIDX       = 8;
    localparam RANDOM_OPS = 3000;
    localparam [51:0] DIR_PAGE   = 52'h100;
    localparam [51:0] FTAB_PAGE  = 52'h200;
    localparam [51:0] FRAME_PAGE = 52'h1000;
    localparam [47:0] SEQ_START  = 48'h0000_1234_0000;
    localparam [31:0] UNMAPPED   = `RNV_FTL_UNMAPPED;
    localparam [31:0] UNCORR     = `RNV_FTL_UNCORRECTABLE;

    localparam [2:0] LOOKUP      = `RNV_FTL_MOP_LOOKUP;
    localparam [2:0] LOOKUP_LOCK = `RNV_FTL_MOP_LOOKUP_LOCK;
    localparam [2:0] EXCHANGE    = `RNV_FTL_MOP_EXCHANGE;
    localparam [2:0] XCHG_HELD   = `RNV_FTL_MOP_XCHG_HELD;
    localparam [2:0] CAS         = `RNV_FTL_MOP_CAS;
    localparam [2:0] UNLOCK      = `RNV_FTL_MOP_UNLOCK;

    typedef struct {
        bit [2:0]  op;
        bit [27:0] lpn;
        bit [31:0] new_entry;
        bit [31:0] cmp;
        bit [7:0]  id;
    } mreq_t;

    typedef struct {
        bit [63:0] addr;
        int        len;
        int        beat;
        longint    due;
        bit        err;
        bit [1:0]  id;
    } burst_t;

    // Clock and reset
    reg clk = 1'b0;
    reg rst = 1'b1;
    always #1 clk = ~clk;
    longint cycle = 0;
    always @(posedge clk) cycle <= cycle + 1;

    // Map memory master
    wire [1:0]  m_map_awid;
    wire [63:0] m_map_awaddr;
    wire [7:0]  m_map_awlen;
    wire [2:0]  m_map_awsize;
    wire [1:0]  m_map_awburst;
    wire        m_map_awvalid;
    reg         m_map_awready = 1'b0;
    wire [63:0] m_map_wdata;
    wire [7:0]  m_map_wstrb;
    wire        m_map_wlast;
    wire        m_map_wvalid;
    reg         m_map_wready = 1'b0;
    reg  [1:0]  m_map_bid = 2'd0;
    reg  [1:0]  m_map_bresp = 2'd0;
    reg         m_map_bvalid = 1'b0;
    wire        m_map_bready;
    wire [1:0]  m_map_arid;
    wire [63:0] m_map_araddr;
    wire [7:0]  m_map_arlen;
    wire [2:0]  m_map_arsize;
    wire [1:0]  m_map_arburst;
    wire        m_map_arvalid;
    reg         m_map_arready = 1'b0;
    reg  [1:0]  m_map_rid = 2'd0;
    reg  [63:0] m_map_rdata = 64'd0;
    reg  [1:0]  m_map_rresp = 2'd0;
    reg         m_map_rlast = 1'b0;
    reg         m_map_rvalid = 1'b0;
    wire        m_map_rready;

    // Configuration and status
    reg  [51:0] cfg_dir_base = DIR_PAGE;
    reg  [51:0] cfg_ftab_base = FTAB_PAGE;
    reg  [51:0] cfg_frame_base = FRAME_PAGE;
    reg         cfg_seq_load = 1'b0;
    reg  [47:0] cfg_seq_value = 48'd0;
    wire        map_idle;
    wire [47:0] map_seq;
    wire        map_fatal;
    wire        map_evt_valid;
    wire [3:0]  map_evt_type;
    wire [31:0] map_evt_value;

    // Map operation ports
    reg         hm_req_valid = 1'b0;
    wire        hm_req_ready;
    reg  [2:0]  hm_req_op = 3'd0;
    reg  [27:0] hm_req_lpn = 28'd0;
    reg  [31:0] hm_req_new = 32'd0;
    reg  [7:0]  hm_req_id = 8'd0;
    wire        hm_rsp_valid;
    wire [7:0]  hm_rsp_id;
    wire [31:0] hm_rsp_old;
    wire [47:0] hm_rsp_seq;
    reg         gm_req_valid = 1'b0;
    wire        gm_req_ready;
    reg  [2:0]  gm_req_op = 3'd0;
    reg  [27:0] gm_req_lpn = 28'd0;
    reg  [31:0] gm_req_new = 32'd0;
    reg  [31:0] gm_req_cmp = 32'd0;
    reg  [7:0]  gm_req_id = 8'd0;
    wire        gm_rsp_valid;
    wire [7:0]  gm_rsp_id;
    wire [31:0] gm_rsp_old;
    wire        gm_rsp_ok;
    wire [47:0] gm_rsp_seq;
    reg         am_req_valid = 1'b0;
    wire        am_req_ready;
    reg  [2:0]  am_req_op = 3'd0;
    reg  [27:0] am_req_lpn = 28'd0;
    reg  [31:0] am_req_new = 32'd0;
    reg  [31:0] am_req_cmp = 32'd0;
    reg  [7:0]  am_req_id = 8'd0;
    wire        am_rsp_valid;
    wire [7:0]  am_rsp_id;
    wire [31:0] am_rsp_old;
    wire        am_rsp_ok;
    wire [47:0] am_rsp_seq;

    // VPC, raw moves, buffer and map cache ports
    wire        vpc_valid;
    reg         vpc_ready = 1'b0;
    wire        vpc_inc;
    wire [9:0]  vpc_inc_sb;
    wire        vpc_dec;
    wire [9:0]  vpc_dec_sb;
    reg         rmove_req_valid = 1'b0;
    wire        rmove_req_ready;
    reg  [1:0]  rmove_req_dir = 2'd0;
    reg  [4:0]  rmove_req_slot = 5'd0;
    reg  [51:0] rmove_req_addr = 52'd0;
    wire        rmove_done_valid;
    wire        rmove_done_err;
    wire        mbuf_req_valid;
    reg         mbuf_req_ready = 1'b0;
    wire        mbuf_req_write;
    wire [4:0]  mbuf_req_slot;
    wire [6:0]  mbuf_req_beat;
    wire [255:0] mbuf_req_data;
    reg         mbuf_rsp_valid = 1'b0;
    reg  [255:0] mbuf_rsp_data = 256'd0;
    wire        miss_valid;
    reg         tb_miss_ready = 1'b0;
    wire        miss_ready;
    wire [17:0] miss_seg;
    reg  [1:0]  tb_slock_valid = 2'b00;
    reg  [35:0] tb_slock_seg = 36'd0;
    wire [1:0]  slock_valid;
    wire [35:0] slock_seg;
    wire [1:0]  slock_busy;
    wire        dirty_valid;
    wire [11:0] dirty_frame;
    reg         tb_seq_take = 1'b0;
    wire        seq_take;
    reg         tb_mcm_req_valid = 1'b0;
    reg  [2:0]  tb_mcm_req_cmd = 3'd0;
    reg  [63:0] tb_mcm_req_addr = 64'd0;
    reg  [63:0] tb_mcm_req_data = 64'd0;
    reg  [4:0]  tb_mcm_req_slot = 5'd0;
    wire        mcm_req_valid;
    wire        mcm_req_ready;
    wire [2:0]  mcm_req_cmd;
    wire [63:0] mcm_req_addr;
    wire [63:0] mcm_req_data;
    wire [4:0]  mcm_req_slot;
    wire        mcm_rsp_valid;
    wire [63:0] mcm_rsp_data;
    reg         tb_vpcm_valid = 1'b0;
    reg         tb_vpcm_inc = 1'b0;
    reg  [9:0]  tb_vpcm_inc_sb = 10'd0;
    reg         tb_vpcm_dec = 1'b0;
    reg  [9:0]  tb_vpcm_dec_sb = 10'd0;
    wire        vpcm_valid;
    wire        vpcm_ready;
    wire        vpcm_inc;
    wire [9:0]  vpcm_inc_sb;
    wire        vpcm_dec;
    wire [9:0]  vpcm_dec_sb;

    rnv_ftl_map dut (
        .clk              (clk),
        .rst              (rst),
        .m_map_awid       (m_map_awid),
        .m_map_awaddr     (m_map_awaddr),
        .m_map_awlen      (m_map_awlen),
        .m_map_awsize     (m_map_awsize),
        .m_map_awburst    (m_map_awburst),
        .m_map_awvalid    (m_map_awvalid),
        .m_map_awready    (m_map_awready),
        .m_map_wdata      (m_map_wdata),
        .m_map_wstrb      (m_map_wstrb),
        .m_map_wlast      (m_map_wlast),
        .m_map_wvalid     (m_map_wvalid),
        .m_map_wready     (m_map_wready),
        .m_map_bid        (m_map_bid),
        .m_map_bresp      (m_map_bresp),
        .m_map_bvalid     (m_map_bvalid),
        .m_map_bready     (m_map_bready),
        .m_map_arid       (m_map_arid),
        .m_map_araddr     (m_map_araddr),
        .m_map_arlen      (m_map_arlen),
        .m_map_arsize     (m_map_arsize),
        .m_map_arburst    (m_map_arburst),
        .m_map_arvalid    (m_map_arvalid),
        .m_map_arready    (m_map_arready),
        .m_map_rid        (m_map_rid),
        .m_map_rdata      (m_map_rdata),
        .m_map_rresp      (m_map_rresp),
        .m_map_rlast      (m_map_rlast),
        .m_map_rvalid     (m_map_rvalid),
        .m_map_rready     (m_map_rready),
        .cfg_dir_base     (cfg_dir_base),
        .cfg_ftab_base    (cfg_ftab_base),
        .cfg_frame_base   (cfg_frame_base),
        .cfg_seq_load     (cfg_seq_load),
        .cfg_seq_value    (cfg_seq_value),
        .map_idle         (map_idle),
        .map_seq          (map_seq),
        .map_fatal        (map_fatal),
        .map_evt_valid    (map_evt_valid),
        .map_evt_type     (map_evt_type),
        .map_evt_value    (map_evt_value),
        .hm_req_valid     (hm_req_valid),
        .hm_req_ready     (hm_req_ready),
        .hm_req_op        (hm_req_op),
        .hm_req_lpn       (hm_req_lpn),
        .hm_req_new       (hm_req_new),
        .hm_req_id        (hm_req_id),
        .hm_rsp_valid     (hm_rsp_valid),
        .hm_rsp_id        (hm_rsp_id),
        .hm_rsp_old       (hm_rsp_old),
        .hm_rsp_seq       (hm_rsp_seq),
        .gm_req_valid     (gm_req_valid),
        .gm_req_ready     (gm_req_ready),
        .gm_req_op        (gm_req_op),
        .gm_req_lpn       (gm_req_lpn),
        .gm_req_new       (gm_req_new),
        .gm_req_cmp       (gm_req_cmp),
        .gm_req_id        (gm_req_id),
        .gm_rsp_valid     (gm_rsp_valid),
        .gm_rsp_id        (gm_rsp_id),
        .gm_rsp_old       (gm_rsp_old),
        .gm_rsp_ok        (gm_rsp_ok),
        .gm_rsp_seq       (gm_rsp_seq),
        .am_req_valid     (am_req_valid),
        .am_req_ready     (am_req_ready),
        .am_req_op        (am_req_op),
        .am_req_lpn       (am_req_lpn),
        .am_req_new       (am_req_new),
        .am_req_cmp       (am_req_cmp),
        .am_req_id        (am_req_id),
        .am_rsp_valid     (am_rsp_valid),
        .am_rsp_id        (am_rsp_id),
        .am_rsp_old       (am_rsp_old),
        .am_rsp_ok        (am_rsp_ok),
        .am_rsp_seq       (am_rsp_seq),
        .vpc_valid        (vpc_valid),
        .vpc_ready        (vpc_ready),
        .vpc_inc          (vpc_inc),
        .vpc_inc_sb       (vpc_inc_sb),
        .vpc_dec          (vpc_dec),
        .vpc_dec_sb       (vpc_dec_sb),
        .rmove_req_valid  (rmove_req_valid),
        .rmove_req_ready  (rmove_req_ready),
        .rmove_req_dir    (rmove_req_dir),
        .rmove_req_slot   (rmove_req_slot),
        .rmove_req_addr   (rmove_req_addr),
        .rmove_done_valid (rmove_done_valid),
        .rmove_done_err   (rmove_done_err),
        .mbuf_req_valid   (mbuf_req_valid),
        .mbuf_req_ready   (mbuf_req_ready),
        .mbuf_req_write   (mbuf_req_write),
        .mbuf_req_slot    (mbuf_req_slot),
        .mbuf_req_beat    (mbuf_req_beat),
        .mbuf_req_data    (mbuf_req_data),
        .mbuf_rsp_valid   (mbuf_rsp_valid),
        .mbuf_rsp_data    (mbuf_rsp_data),
        .miss_valid       (miss_valid),
        .miss_ready       (miss_ready),
        .miss_seg         (miss_seg),
        .slock_valid      (slock_valid),
        .slock_seg        (slock_seg),
        .slock_busy       (slock_busy),
        .dirty_valid      (dirty_valid),
        .dirty_frame      (dirty_frame),
        .seq_take         (seq_take),
        .mcm_req_valid    (mcm_req_valid),
        .mcm_req_ready    (mcm_req_ready),
        .mcm_req_cmd      (mcm_req_cmd),
        .mcm_req_addr     (mcm_req_addr),
        .mcm_req_data     (mcm_req_data),
        .mcm_req_slot     (mcm_req_slot),
        .mcm_rsp_valid    (mcm_rsp_valid),
        .mcm_rsp_data     (mcm_rsp_data),
        .vpcm_valid       (vpcm_valid),
        .vpcm_ready       (vpcm_ready),
        .vpcm_inc         (vpcm_inc),
        .vpcm_inc_sb      (vpcm_inc_sb),
        .vpcm_dec         (vpcm_dec),
        .vpcm_dec_sb      (vpcm_dec_sb)
    );

    // The map cache itself, in place of the testbench's cache model, with +MCACHE
    bit use_mcache = 0;

    localparam MAP_SB   = 30;
    localparam COPY_SB  = 20;

    wire        mc_mcache_idle;
    wire        mc_evt_valid;
    wire [3:0]  mc_evt_type;
    wire [31:0] mc_evt_value;
    reg         fall_req_valid = 1'b0;
    wire        fall_req_ready;
    wire        fall_done_valid;
    reg         gseg_req_valid = 1'b0;
    wire        gseg_req_ready;
    reg  [4:0]  gseg_req_slot = 5'd0;
    reg  [17:0] gseg_req_seg = 18'd0;
    reg  [27:0] gseg_req_ppn = 28'd0;
    reg         gseg_req_lost = 1'b0;
    wire        gseg_rsp_valid;
    wire [4:0]  gseg_rsp_slot;
    wire        gseg_rsp_taken;
    reg         mrp_req_valid = 1'b0;
    wire        mrp_req_ready;
    reg  [17:0] mrp_req_seg = 18'd0;
    reg  [27:0] mrp_req_old = 28'd0;
    reg  [27:0] mrp_req_new = 28'd0;
    wire        mrp_rsp_valid;
    wire        mrp_rsp_ok;
    wire        mp_req_valid;
    reg         mp_req_ready = 1'b0;
    wire [4:0]  mp_req_slot;
    wire [31:0] mp_req_name;
    reg         mp_rsp_valid = 1'b0;
    reg  [4:0]  mp_rsp_slot = 5'd0;
    reg  [27:0] mp_rsp_ppn = 28'd0;
    wire        mp_pos_valid;
    wire [4:0]  mp_pos_slot;
    wire        mp_pos_pad;
    wire [47:0] mp_pos_seq;
    wire        mfl_req_valid;
    reg         mfl_req_ready = 1'b0;
    wire [2:0]  mfl_req_streams;
    reg         mfl_done_valid = 1'b0;
    wire        mrd_req_valid;
    reg         mrd_req_ready = 1'b0;
    wire [27:0] mrd_req_ppn;
    wire [4:0]  mrd_req_slot;
    reg         mrd_rsp_valid = 1'b0;
    reg  [4:0]  mrd_rsp_slot = 5'd0;
    reg  [1:0]  mrd_rsp_dstat = 2'd0;
    reg  [1:0]  mrd_rsp_mstat = 2'd0;
    reg  [95:0] mrd_rsp_meta = 96'd0;
    wire        msl_req_valid;
    reg         msl_req_ready = 1'b0;
    reg         msl_rsp_valid = 1'b0;
    reg  [4:0]  msl_rsp_slot = 5'd0;
    wire        mrel_valid;
    wire [4:0]  mrel_slot;
    wire        mc_miss_ready;
    wire [1:0]  mc_slock_valid;
    wire [35:0] mc_slock_seg;
    wire        mc_seq_take;
    wire        mc_mcm_req_valid;
    wire [2:0]  mc_mcm_req_cmd;
    wire [63:0] mc_mcm_req_addr;
    wire [63:0] mc_mcm_req_data;
    wire [4:0]  mc_mcm_req_slot;
    wire        mc_vpcm_valid;
    wire        mc_vpcm_inc;
    wire [9:0]  mc_vpcm_inc_sb;
    wire        mc_vpcm_dec;
    wire [9:0]  mc_vpcm_dec_sb;

    assign miss_ready    = use_mcache ? mc_miss_ready : tb_miss_ready;
    assign slock_valid   = use_mcache ? mc_slock_valid : tb_slock_valid;
    assign slock_seg     = use_mcache ? mc_slock_seg : tb_slock_seg;
    assign seq_take      = use_mcache ? mc_seq_take : tb_seq_take;
    assign mcm_req_valid = use_mcache ? mc_mcm_req_valid : tb_mcm_req_valid;
    assign mcm_req_cmd   = use_mcache ? mc_mcm_req_cmd : tb_mcm_req_cmd;
    assign mcm_req_addr  = use_mcache ? mc_mcm_req_addr : tb_mcm_req_addr;
    assign mcm_req_data  = use_mcache ? mc_mcm_req_data : tb_mcm_req_data;
    assign mcm_req_slot  = use_mcache ? mc_mcm_req_slot : tb_mcm_req_slot;
    assign vpcm_valid    = use_mcache ? mc_vpcm_valid : tb_vpcm_valid;
    assign vpcm_inc      = use_mcache ? mc_vpcm_inc : tb_vpcm_inc;
    assign vpcm_inc_sb   = use_mcache ? mc_vpcm_inc_sb : tb_vpcm_inc_sb;
    assign vpcm_dec      = use_mcache ? mc_vpcm_dec : tb_vpcm_dec;
    assign vpcm_dec_sb   = use_mcache ? mc_vpcm_dec_sb : tb_vpcm_dec_sb;

    rnv_ftl_mcache u_mcache (
        .clk              (clk),
        .rst              (rst || !use_mcache),
        .cfg_enable       (1'b1),
        .cfg_frames       (13'(NFRAMES)),
        .mcache_idle      (mc_mcache_idle),
        .map_fatal        (map_fatal),
        .map_seq          (map_seq),
        .mcache_evt_valid (mc_evt_valid),
        .mcache_evt_type  (mc_evt_type),
        .mcache_evt_value (mc_evt_value),
        .fall_req_valid   (fall_req_valid),
        .fall_req_ready   (fall_req_ready),
        .fall_done_valid  (fall_done_valid),
        .gseg_req_valid   (gseg_req_valid),
        .gseg_req_ready   (gseg_req_ready),
        .gseg_req_slot    (gseg_req_slot),
        .gseg_req_seg     (gseg_req_seg),
        .gseg_req_ppn     (gseg_req_ppn),
        .gseg_req_lost    (gseg_req_lost),
        .gseg_rsp_valid   (gseg_rsp_valid),
        .gseg_rsp_slot    (gseg_rsp_slot),
        .gseg_rsp_taken   (gseg_rsp_taken),
        .mrp_req_valid    (mrp_req_valid),
        .mrp_req_ready    (mrp_req_ready),
        .mrp_req_seg      (mrp_req_seg),
        .mrp_req_old      (mrp_req_old),
        .mrp_req_new      (mrp_req_new),
        .mrp_rsp_valid    (mrp_rsp_valid),
        .mrp_rsp_ok       (mrp_rsp_ok),
        .mp_req_valid     (mp_req_valid),
        .mp_req_ready     (mp_req_ready),
        .mp_req_slot      (mp_req_slot),
        .mp_req_name      (mp_req_name),
        .mp_rsp_valid     (mp_rsp_valid),
        .mp_rsp_slot      (mp_rsp_slot),
        .mp_rsp_ppn       (mp_rsp_ppn),
        .mp_pos_valid     (mp_pos_valid),
        .mp_pos_slot      (mp_pos_slot),
        .mp_pos_pad       (mp_pos_pad),
        .mp_pos_seq       (mp_pos_seq),
        .mfl_req_valid    (mfl_req_valid),
        .mfl_req_ready    (mfl_req_ready),
        .mfl_req_streams  (mfl_req_streams),
        .mfl_done_valid   (mfl_done_valid),
        .mrd_req_valid    (mrd_req_valid),
        .mrd_req_ready    (mrd_req_ready),
        .mrd_req_ppn      (mrd_req_ppn),
        .mrd_req_slot     (mrd_req_slot),
        .mrd_rsp_valid    (mrd_rsp_valid),
        .mrd_rsp_slot     (mrd_rsp_slot),
        .mrd_rsp_dstat    (mrd_rsp_dstat),
        .mrd_rsp_mstat    (mrd_rsp_mstat),
        .mrd_rsp_meta     (mrd_rsp_meta),
        .msl_req_valid    (msl_req_valid),
        .msl_req_ready    (msl_req_ready),
        .msl_rsp_valid    (msl_rsp_valid),
        .msl_rsp_slot     (msl_rsp_slot),
        .mrel_valid       (mrel_valid),
        .mrel_slot        (mrel_slot),
        .miss_valid       (miss_valid),
        .miss_ready       (mc_miss_ready),
        .miss_seg         (miss_seg),
        .slock_valid      (mc_slock_valid),
        .slock_seg        (mc_slock_seg),
        .slock_busy       (slock_busy),
        .dirty_valid      (dirty_valid),
        .dirty_frame      (dirty_frame),
        .seq_take         (mc_seq_take),
        .mcm_req_valid    (mc_mcm_req_valid),
        .mcm_req_ready    (mcm_req_ready),
        .mcm_req_cmd      (mc_mcm_req_cmd),
        .mcm_req_addr     (mc_mcm_req_addr),
        .mcm_req_data     (mc_mcm_req_data),
        .mcm_req_slot     (mc_mcm_req_slot),
        .mcm_rsp_valid    (mcm_rsp_valid),
        .mcm_rsp_data     (mcm_rsp_data),
        .vpcm_valid       (mc_vpcm_valid),
        .vpcm_ready       (vpcm_ready),
        .vpcm_inc         (mc_vpcm_inc),
        .vpcm_inc_sb      (mc_vpcm_inc_sb),
        .vpcm_dec         (mc_vpcm_dec),
        .vpcm_dec_sb      (mc_vpcm_dec_sb)
    );

    // Scoreboard counts
    integer passed = 0;
    integer failed = 0;

    task automatic check(input bit ok, input string what);
        if (ok) begin
            passed++;
        end else begin
            failed++;
            $error("cycle %0d: %s", cycle, what);
        end
    endtask

    // Traffic knobs
    int ar_pct = 70;
    int w_pct = 70;
    int r_pct = 60;
    int b_pct = 70;
    int lat_min = 20;
    int lat_max = 400;
    int vpc_pct = 60;
    int mbuf_pct = 70;
    bit inject_rerr = 0;
    bit stop_traffic = 0;

    // ------------------------------------------------------------------
    // Map memory model, in order on one ID and in any order across IDs
    // ------------------------------------------------------------------

    bit [63:0] mem [bit [60:0]];
    burst_t    rq0 [$];
    burst_t    rq1 [$];
    burst_t    aq [$];
    burst_t    bq0 [$];
    burst_t    bq1 [$];
    int        r_from = -1;
    int        b_from = -1;
    int        ar_after_fatal = 0;
    int        aw_after_fatal = 0;

    function automatic bit [63:0] mem_read(input bit [63:0] addr);
        if (mem.exists(addr[63:3])) return mem[addr[63:3]];
        return 64'hFFFF_FFFF_FFFF_FFFF;
    endfunction

    task automatic mem_write(input bit [63:0] addr, input bit [63:0] data, input bit [7:0] strb);
        bit [63:0] word = mem_read(addr);
        for (int b = 0; b < 8; b++) begin
            if (strb[b]) word[8*b+:8] = data[8*b+:8];
        end
        mem[addr[63:3]] = word;
    endtask

    function automatic int latency();
        return $urandom_range(lat_min, lat_max);
    endfunction

    // Frame of an address, or -1 when it is not in a frame
    function automatic int frame_of(input bit [63:0] addr);
        bit [63:0] base = {FRAME_PAGE, 12'd0};
        if (addr < base || addr >= base + 64'd4096 * NFRAMES) return -1;
        return int'((addr - base) >> 12);
    endfunction

    bit quiet_frame [0:NFRAMES-1];

    always @(posedge clk) begin
        if (rst) begin
            rq0.delete();
            rq1.delete();
            aq.delete();
            bq0.delete();
            bq1.delete();
            m_map_arready <= 1'b0;
            m_map_awready <= 1'b0;
            m_map_wready  <= 1'b0;
            m_map_rvalid  <= 1'b0;
            m_map_bvalid  <= 1'b0;
            r_from = -1;
            b_from = -1;
        end else begin
            // Read addresses
            if (m_map_arvalid && m_map_arready) begin
                burst_t a;
                a.addr = m_map_araddr;
                a.len  = m_map_arlen + 1;
                a.beat = 0;
                a.due  = cycle + latency();
                a.err  = inject_rerr;
                inject_rerr = 0;
                check(m_map_arsize == 3'd3 && m_map_arburst == 2'b01 && m_map_araddr[2:0] == 3'd0,
                      "AR size, burst or alignment");
                check((m_map_arid == 2'd0 && m_map_arlen == 8'd0)
                      || (m_map_arid == 2'd1 && m_map_arlen == 8'd63 && m_map_araddr[8:0] == 9'd0),
                      "AR length for its ID");
                if (m_map_arid == 2'd0) begin
                    int f;
                    f = frame_of(m_map_araddr);
                    check(f < 0 || !quiet_frame[f], "entry read of a locked and quiet frame");
                    rq0.push_back(a);
                end else begin
                    rq1.push_back(a);
                end
                if (map_fatal) ar_after_fatal++;
            end
            m_map_arready <= ($urandom_range(0, 99) < ar_pct);

            // Read data
            if (m_map_rvalid && m_map_rready) begin
                if (r_from == 0) begin
                    rq0[0].beat++;
                    if (rq0[0].beat == rq0[0].len) void'(rq0.pop_front());
                end else begin
                    rq1[0].beat++;
                    if (rq1[0].beat == rq1[0].len) void'(rq1.pop_front());
                end
                m_map_rvalid <= 1'b0;
                r_from = -1;
            end
            if (r_from < 0 && $urandom_range(0, 99) < r_pct) begin
                bit ok0;
                bit ok1;
                ok0 = rq0.size() > 0 && rq0[0].due <= cycle;
                ok1 = rq1.size() > 0 && rq1[0].due <= cycle;
                if (ok0 && ok1) begin
                    if ($urandom_range(0, 1)) ok0 = 0;
                    else ok1 = 0;
                end
                if (ok0 || ok1) begin
                    burst_t h;
                    h = ok0 ? rq0[0] : rq1[0];
                    r_from = ok0 ? 0 : 1;
                    m_map_rvalid <= 1'b1;
                    m_map_rid    <= ok0 ? 2'd0 : 2'd1;
                    m_map_rdata  <= mem_read(h.addr + 64'(8 * h.beat));
                    m_map_rresp  <= h.err ? 2'b10 : 2'b00;
                    m_map_rlast  <= (h.beat == h.len - 1);
                end
            end

            // Take write addresses, and data only for an address already seen
            if (m_map_awvalid && m_map_awready) begin
                burst_t a;
                a.addr = m_map_awaddr;
                a.len  = m_map_awlen + 1;
                a.beat = 0;
                a.due  = 0;
                a.err  = 1'b0;
                check(m_map_awsize == 3'd3 && m_map_awburst == 2'b01 && m_map_awaddr[2:0] == 3'd0,
                      "AW size, burst or alignment");
                check((m_map_awid == 2'd0 && m_map_awlen == 8'd0)
                      || (m_map_awid == 2'd1 && m_map_awlen == 8'd63 && m_map_awaddr[8:0] == 9'd0),
                      "AW length for its ID");
                if (m_map_awid == 2'd0) begin
                    int f;
                    f = frame_of(m_map_awaddr);
                    check(f < 0 || !quiet_frame[f], "entry write to a locked and quiet frame");
                end
                a.id = m_map_awid;
                aq.push_back(a);
                if (map_fatal) aw_after_fatal++;
            end
            if (m_map_wvalid && m_map_wready) begin
                int i;
                i = 0;
                while (aq[i].beat == aq[i].len) i++;
                mem_write(aq[i].addr + 64'(8 * aq[i].beat), m_map_wdata, m_map_wstrb);
                aq[i].beat++;
                check(m_map_wlast == (aq[i].beat == aq[i].len), "W last flag");
                if (aq[i].beat == aq[i].len) begin
                    burst_t d;
                    d = aq[i];
                    d.due = cycle + latency();
                    if (d.id == 2'd1) bq1.push_back(d);
                    else bq0.push_back(d);
                    aq.delete(i);
                end
            end
            m_map_awready <= ($urandom_range(0, 99) < w_pct);
            begin
                bit pending;
                pending = 0;
                foreach (aq[i]) if (aq[i].beat < aq[i].len) pending = 1;
                if (m_map_awvalid && m_map_awready) pending = 1;
                m_map_wready <= pending && ($urandom_range(0, 99) < w_pct);
            end

            // Write responses
            if (m_map_bvalid && m_map_bready) begin
                if (b_from == 0) void'(bq0.pop_front());
                else void'(bq1.pop_front());
                m_map_bvalid <= 1'b0;
                b_from = -1;
            end
            if (b_from < 0 && $urandom_range(0, 99) < b_pct) begin
                bit ok0;
                bit ok1;
                ok0 = bq0.size() > 0 && bq0[0].due <= cycle;
                ok1 = bq1.size() > 0 && bq1[0].due <= cycle;
                if (ok0 && ok1) begin
                    if ($urandom_range(0, 1)) ok0 = 0;
                    else ok1 = 0;
                end
                if (ok0 || ok1) begin
                    b_from = ok0 ? 0 : 1;
                    m_map_bvalid <= 1'b1;
                    m_map_bid    <= ok0 ? 2'd0 : 2'd1;
                    m_map_bresp  <= 2'b00;
                end
            end
        end
    end

    // ------------------------------------------------------------------
    // Buffer model, each read answered exactly two cycles after its request
    // ------------------------------------------------------------------

    bit [255:0] slot_mem [0:31][0:127];
    bit         rd_pipe_valid [0:1];
    bit [255:0] rd_pipe_data [0:1];

    always @(posedge clk) begin
        if (rst) begin
            mbuf_req_ready   <= 1'b0;
            mbuf_rsp_valid   <= 1'b0;
            rd_pipe_valid[0] = 0;
            rd_pipe_valid[1] = 0;
        end else begin
            mbuf_rsp_valid   <= rd_pipe_valid[1];
            mbuf_rsp_data    <= rd_pipe_data[1];
            rd_pipe_valid[1] = rd_pipe_valid[0];
            rd_pipe_data[1]  = rd_pipe_data[0];
            rd_pipe_valid[0] = 0;
            if (mbuf_req_valid && mbuf_req_ready) begin
                if (mbuf_req_write) begin
                    slot_mem[mbuf_req_slot][mbuf_req_beat] = mbuf_req_data;
                end else begin
                    rd_pipe_valid[0] = 1;
                    rd_pipe_data[0]  = slot_mem[mbuf_req_slot][mbuf_req_beat];
                end
            end
            mbuf_req_ready <= ($urandom_range(0, 99) < mbuf_pct);
        end
    end

    // ------------------------------------------------------------------
    // Flash, map stream and slot models around the map cache (+MCACHE)
    // ------------------------------------------------------------------

    bit [27:0]  bad_ppn = 28'hFFF_FFFF;
    bit         seg_uncorr [0:NSEG-1];
    int         mc_events = 0;
    int         mc_event_seg = -1;

    always @(posedge clk) begin
        if (!rst && mc_evt_valid) begin
            mc_events++;
            mc_event_seg = int'(mc_evt_value);
            check(mc_evt_type == `RNV_FTL_EVT_SEG_UNCORR, "map cache event type");
        end
    end

    typedef bit [31:0] seg_image_t [0:1023];
    seg_image_t flash_store [bit [27:0]];
    bit [17:0]  flash_name [bit [27:0]];
    bit         page_done [bit [25:0]];
    bit [27:0]  slot_ppn [0:31];
    bit [17:0]  slot_name [0:31];
    int         slot_owner [0:31];
    bit         slot_cache [0:31];
    int         map_next = 0;
    int         undecided = 0;
    int         flush_wait = -1;
    bit         flushing = 0;
    int         mc_positions = 0;
    int         mc_reads = 0;
    typedef struct {
        longint    due;
        bit [27:0] ppn;
        bit [4:0]  slot;
    } mrd_t;
    mrd_t       mrd_q [$];

    localparam OWN_FREE  = 0;
    localparam OWN_CACHE = 1;
    localparam OWN_ALLOC = 2;
    localparam OWN_TB    = 3;

    function automatic bit [31:0] slot_entry(input int slot, input int e);
        return slot_mem[slot][e / 8][32 * (e % 8)+:32];
    endfunction

    task automatic image_to_slot(input bit [27:0] ppn, input int slot);
        for (int e = 0; e < 1024; e++) slot_mem[slot][e / 8][32 * (e % 8)+:32] = flash_store[ppn][e];
    endtask

    function automatic int free_slot();
        for (int i = 0; i < 32; i++) if (slot_owner[i] == OWN_FREE) return i;
        return -1;
    endfunction

    // Free the slots of every programmed page
    task automatic release_programmed();
        for (int i = 0; i < 32; i++) begin
            if (slot_owner[i] == OWN_ALLOC && page_done.exists(slot_ppn[i][27:2])) begin
                slot_owner[i] = OWN_FREE;
                slot_cache[i] = 0;
            end
        end
    endtask

    always @(posedge clk) begin
        if (rst || !use_mcache) begin
            mrd_q.delete();
            flushing = 0;
            mp_req_ready   <= 1'b0;
            mp_rsp_valid   <= 1'b0;
            mfl_req_ready  <= 1'b0;
            mfl_done_valid <= 1'b0;
            mrd_req_ready  <= 1'b0;
            mrd_rsp_valid  <= 1'b0;
            msl_req_ready  <= 1'b0;
            msl_rsp_valid  <= 1'b0;
        end else begin
            // Give map-stream PPNs in order, a page programmed once its four positions are decided
            mp_rsp_valid <= 1'b0;
            if (mp_req_valid && mp_req_ready) begin
                bit [27:0] ppn;
                ppn = {10'(MAP_SB), 18'(map_next)};
                map_next++;
                undecided++;
                check(slot_owner[mp_req_slot] == OWN_CACHE || slot_owner[mp_req_slot] == OWN_TB,
                      "map-stream position on a slot the requester does not hold");
                slot_owner[mp_req_slot] = OWN_ALLOC;
                slot_ppn[mp_req_slot]  = ppn;
                slot_name[mp_req_slot] = mp_req_name[17:0];
                mp_rsp_valid <= 1'b1;
                mp_rsp_slot  <= mp_req_slot;
                mp_rsp_ppn   <= ppn;
            end
            mp_req_ready <= !flushing && ($urandom_range(0, 99) < 60);
            if (mp_pos_valid) begin
                bit [27:0] ppn;
                ppn = slot_ppn[mp_pos_slot];
                check(!mp_pos_pad, "map cache padded a position");
                for (int e = 0; e < 1024; e++) flash_store[ppn][e] = slot_entry(mp_pos_slot, e);
                flash_name[ppn] = slot_name[mp_pos_slot];
                undecided--;
                mc_positions++;
                if (ppn[1:0] == 2'd3) page_done[ppn[27:2]] = 1;
                release_programmed();
            end

            // Pad the open page once every granted position is decided
            mfl_done_valid <= 1'b0;
            if (mfl_req_valid && mfl_req_ready) begin
                flushing = 1;
                flush_wait = $urandom_range(5, 40);
            end
            if (flushing && undecided == 0) begin
                if (flush_wait > 0) begin
                    flush_wait--;
                end else begin
                    if (map_next % 4 != 0) begin
                        page_done[28'(MAP_SB * (1 << 18) + map_next) >> 2] = 1;
                        map_next = (map_next / 4 + 1) * 4;
                    end
                    release_programmed();
                    flushing = 0;
                    mfl_done_valid <= 1'b1;
                end
            end
            mfl_req_ready <= !flushing && ($urandom_range(0, 99) < 50);

            // Read segments, only from a programmed page
            mrd_rsp_valid <= 1'b0;
            if (mrd_req_valid && mrd_req_ready) begin
                mrd_t r;
                check(page_done.exists(mrd_req_ppn[27:2]), $sformatf("segment read of %0h from a page not programmed",
                                                                     mrd_req_ppn));
                check(flash_store.exists(mrd_req_ppn), "segment read of a PPN never written");
                check(slot_owner[mrd_req_slot] == OWN_CACHE, "segment read into a slot the cache does not hold");
                r.due  = cycle + $urandom_range(20, 120);
                r.ppn  = mrd_req_ppn;
                r.slot = mrd_req_slot;
                mrd_q.push_back(r);
                mc_reads++;
            end
            if (mrd_q.size() > 0 && mrd_q[0].due <= cycle) begin
                mrd_t r;
                r = mrd_q.pop_front();
                image_to_slot(r.ppn, r.slot);
                mrd_rsp_valid <= 1'b1;
                mrd_rsp_slot  <= r.slot;
                mrd_rsp_dstat <= (r.ppn == bad_ppn) ? `RNV_FTL_RST_UNCORR : `RNV_FTL_RST_CLEAN;
                if (r.ppn == bad_ppn) lose_segment(int'(flash_name[r.ppn]));
                mrd_rsp_mstat <= `RNV_FTL_RST_CLEAN;
                mrd_rsp_meta  <= {`RNV_FTL_KIND_MAP, 48'd0, 14'd0, flash_name[r.ppn]};
            end
            mrd_req_ready <= ($urandom_range(0, 99) < 50);

            // Slots of the GC and map class
            msl_rsp_valid <= 1'b0;
            if (msl_req_valid && msl_req_ready) begin
                int f;
                int held;
                f = free_slot();
                check(f >= 0, "no free slot for the map cache");
                slot_owner[f] = OWN_CACHE;
                slot_cache[f] = 1;
                held = 0;
                for (int i = 0; i < 32; i++) if (slot_cache[i] && slot_owner[i] != OWN_FREE) held++;
                check(held <= `RNV_FTL_MCACHE_SLOTS, $sformatf("map cache holds %0d slots", held));
                msl_rsp_valid <= 1'b1;
                msl_rsp_slot  <= 5'(f);
            end
            msl_req_ready <= (free_slot() >= 0) && ($urandom_range(0, 99) < 50);
            if (mrel_valid) begin
                check(slot_owner[mrel_slot] == OWN_CACHE, "map cache released a slot it does not hold");
                slot_owner[mrel_slot] = OWN_FREE;
                slot_cache[mrel_slot] = 0;
            end
        end
    end

    // ------------------------------------------------------------------
    // Reference map and the map cache's part, played by the testbench
    // ------------------------------------------------------------------

    bit [31:0] flash_img [0:NSEG-1][0:1023];
    int        seg_frame [0:NSEG-1];
    int        frame_seg [0:NFRAMES-1];
    bit [31:0] cur [bit [27:0]];
    bit [31:0] seen_vals [bit [27:0]][$];
    bit [47:0] last_seq [bit [27:0]];
    bit        seq_used [bit [47:0]];
    int        seq_count = 0;
    bit [47:0] seq_base = SEQ_START;
    int        vpc_expect [0:1023];
    int        vpc_actual [0:1023];
    int        map_units [0:1023];
    int        vpc_needed = 0;
    int        vpc_seen = 0;
    int        vpcm_seen = 0;
    int        writes_ok = 0;
    int        dirty_count = 0;
    int        misses = 0;
    int        loads = 0;
    int        evictions = 0;

    function automatic bit [63:0] dir_addr(input int seg);
        return {DIR_PAGE, 12'd0} + 64'(4 * seg);
    endfunction

    function automatic bit [63:0] entry_addr(input int frame, input int index);
        return {FRAME_PAGE, 12'd0} + 64'(4096 * frame) + 64'(4 * index);
    endfunction

    function automatic bit [31:0] mem_read32(input bit [63:0] addr);
        bit [63:0] w = mem_read(addr);
        return addr[2] ? w[63:32] : w[31:0];
    endfunction

    task automatic mem_write32(input bit [63:0] addr, input bit [31:0] value);
        mem_write({addr[63:3], 3'd0}, {value, value}, addr[2] ? 8'hF0 : 8'h0F);
    endtask

    // Entry as the design would see it now
    function automatic bit [31:0] entry_now(input bit [27:0] lpn);
        int s = lpn[27:10];
        bit [31:0] d;
        if (!use_mcache) begin
            if (seg_frame[s] >= 0) return mem_read32(entry_addr(seg_frame[s], lpn[9:0]));
            return flash_img[s][lpn[9:0]];
        end
        d = mem_read32(dir_addr(s));
        if (d[31:30] == `RNV_FTL_DIR_FRAME) return mem_read32(entry_addr(d[11:0], lpn[9:0]));
        if (d == `RNV_FTL_NEVER_WRITTEN) return UNMAPPED;
        if (d[31:30] != `RNV_FTL_DIR_FLASH || !flash_store.exists(d[27:0])) return UNCORR;
        return flash_store[d[27:0]][lpn[9:0]];
    endfunction

    // Flash copy of a segment, the directory's PPN or the clean copy of its frame
    function automatic bit [31:0] live_copy(input int seg);
        bit [31:0] d = mem_read32(dir_addr(seg));
        if (d[31:30] == `RNV_FTL_DIR_FRAME) return mem_read({FTAB_PAGE, 12'd0} + 64'(8 * d[11:0])) >> 32;
        return d;
    endfunction

    function automatic bit is_ppn(input bit [31:0] e);
        return e[31:30] == 2'b00;
    endfunction

    function automatic bit [27:0] pick_lpn();
        int s = $urandom_range(0, NSEG - 1);
        int idx [NIDX] = '{0, 1, 2, 3, 510, 511, 512, 1023};
        return {10'(s), 10'(idx[$urandom_range(0, NIDX - 1)])};
    endfunction

    function automatic bit [31:0] pick_new();
        int r = $urandom_range(0, 99);
        if (r < 5) return UNMAPPED;
        if (r < 10) return UNCORR;
        return {4'd0, 10'($urandom_range(0, 15)), 18'($urandom)};
    endfunction

    task automatic note_value(input bit [27:0] lpn, input bit [31:0] v);
        seen_vals[lpn].push_back(v);
    endtask

    // Every entry of a segment whose only copy is lost reads UNCORRECTABLE from now on
    task automatic lose_segment(input int seg);
        seg_uncorr[seg] = 1;
        foreach (cur[l]) begin
            if (l[27:10] == seg) begin
                cur[l] = UNCORR;
                note_value(l, UNCORR);
            end
        end
    endtask

    // Start tracking an LPN at the value the set-up gave it
    task automatic track(input bit [27:0] lpn);
        if (!cur.exists(lpn)) begin
            bit [31:0] v = (lpn[27:10] == NSEG - 1) ? UNMAPPED : {4'd0, 10'(lpn[27:10]), 18'(lpn[9:0])};
            if (lpn[27:10] < NSEG && seg_uncorr[lpn[27:10]]) v = UNCORR;
            cur[lpn] = v;
            note_value(lpn, v);
        end
    endtask

    // Set up segments, the first NFRAMES cached and the rest on flash or never written
    task automatic init_map();
        mem.delete();
        cur.delete();
        seen_vals.delete();
        last_seq.delete();
        for (int i = 0; i < NSEG; i++) seg_uncorr[i] = 0;
        for (int f = 0; f < NFRAMES; f++) begin
            frame_seg[f] = -1;
            quiet_frame[f] = 0;
        end
        for (int s = 0; s < NSEG; s++) begin
            seg_frame[s] = -1;
            for (int i = 0; i < 1024; i++) flash_img[s][i] = (s == NSEG - 1) ? UNMAPPED : {4'd0, 10'(s), 18'(i)};
        end
        if (use_mcache) begin
            flash_store.delete();
            flash_name.delete();
            page_done.delete();
            for (int i = 0; i < 32; i++) begin
                slot_owner[i] = OWN_FREE;
                slot_cache[i] = 0;
            end
            map_next = 0;
            undecided = 0;
        end
        for (int s = 0; s < NSEG; s++) begin
            if (use_mcache) begin
                if (s < NSEG - 1) begin
                    bit [27:0] ppn = {10'(COPY_SB), 18'(4 * s)};
                    for (int i = 0; i < 1024; i++) flash_store[ppn][i] = flash_img[s][i];
                    flash_name[ppn] = 18'(s);
                    page_done[ppn[27:2]] = 1;
                    mem_write32(dir_addr(s), {4'd0, ppn});
                end else begin
                    mem_write32(dir_addr(s), `RNV_FTL_NEVER_WRITTEN);
                end
            end else if (s < NFRAMES) begin
                seg_frame[s] = s;
                frame_seg[s] = s;
                for (int i = 0; i < 1024; i++) mem_write32(entry_addr(s, i), flash_img[s][i]);
                mem_write32(dir_addr(s), {2'b01, 18'd0, 12'(s)});
            end else begin
                mem_write32(dir_addr(s), (s == NSEG - 1) ? `RNV_FTL_NEVER_WRITTEN : {4'd0, 28'(1000 + s)});
            end
        end
        for (int s = 0; s < NSEG; s++) begin
            for (int i = 0; i < 1024; i++) begin
                if (i < 4 || (i >= 510 && i <= 512) || i == 1023) begin
                    cur[{10'(s), 10'(i)}] = flash_img[s][i];
                    note_value({10'(s), 10'(i)}, flash_img[s][i]);
                end
            end
        end
    endtask

    // Lock a segment for the cache and wait until the engine has nothing in flight on it
    task automatic cache_lock(input int n, input int seg);
        @(negedge clk);
        tb_slock_seg[18*n+:18] = 18'(seg);
        tb_slock_valid[n] = 1'b1;
        repeat (2) @(negedge clk);
        while (slock_busy[n]) @(negedge clk);
        if (seg_frame[seg] >= 0) quiet_frame[seg_frame[seg]] = 1;
    endtask

    task automatic cache_unlock(input int n, input int seg);
        if (seg_frame[seg] >= 0) quiet_frame[seg_frame[seg]] = 0;
        @(negedge clk);
        tb_slock_valid[n] = 1'b0;
    endtask

    // Evict a cached segment by backdoor, frame to flash image and directory to flash
    task automatic evict(input int seg);
        int f = seg_frame[seg];
        cache_lock(1, seg);
        for (int i = 0; i < 1024; i++) flash_img[seg][i] = mem_read32(entry_addr(f, i));
        mem_write32(dir_addr(seg), {4'd0, 28'(2000 + seg)});
        quiet_frame[f] = 0;
        seg_frame[seg] = -1;
        frame_seg[f] = -1;
        evictions++;
        cache_unlock(1, seg);
    endtask

    // Load a segment into a frame, evicting the oldest when none is free
    int fifo_next = 0;
    task automatic load(input int seg);
        int f = -1;
        if (seg_frame[seg] >= 0) begin
            cache_lock(0, seg);
            cache_unlock(0, seg);
            return;
        end
        for (int i = 0; i < NFRAMES; i++) if (frame_seg[i] < 0 && f < 0) f = i;
        if (f < 0) begin
            f = fifo_next;
            fifo_next = (fifo_next + 1) % NFRAMES;
            evict(frame_seg[f]);
        end
        cache_lock(0, seg);
        for (int i = 0; i < 1024; i++) mem_write32(entry_addr(f, i), flash_img[seg][i]);
        mem_write32(dir_addr(seg), {2'b01, 18'd0, 12'(f)});
        seg_frame[seg] = f;
        frame_seg[f] = seg;
        loads++;
        cache_unlock(0, seg);
    endtask

    int miss_q [$];
    bit cache_on = 1;
    bit cache_busy = 0;
    int evict_req = -1;

    always @(posedge clk) begin
        if (rst) begin
            tb_miss_ready <= 1'b0;
        end else begin
            if (miss_valid && miss_ready && !use_mcache) begin
                miss_q.push_back(int'(miss_seg));
                misses++;
                check(miss_seg < NSEG, "miss names a segment that was never used");
            end
            tb_miss_ready <= cache_on && !use_mcache && ($urandom_range(0, 3) == 0);
        end
    end

    initial begin : cache_model
        forever begin
            @(negedge clk);
            if (miss_q.size() > 0 && cache_on && !cache_busy && !rst) begin
                int s;
                s = miss_q.pop_front();
                cache_busy = 1;
                repeat ($urandom_range(0, 50)) @(negedge clk);
                load(s);
                cache_busy = 0;
            end else if (evict_req >= 0 && cache_on && !cache_busy && !rst) begin
                // Evict now and then, whatever the misses, as a cache under pressure would
                cache_busy = 1;
                if (seg_frame[evict_req] >= 0) evict(evict_req);
                evict_req = -1;
                cache_busy = 0;
            end
        end
    end

    // ------------------------------------------------------------------
    // Requesters
    // ------------------------------------------------------------------

    mreq_t hm_q [$];
    mreq_t hm_held_q [$];
    bit    hm_from_held = 0;
    mreq_t gm_q [$];
    mreq_t am_q [$];
    mreq_t open_ops [0:2][bit [7:0]];
    int    hm_locking = 0;
    bit [27:0] held_lpns [$];
    int    responses = 0;
    int    issued = 0;
    int    req_pct = 80;

    always @(posedge clk) begin
        if (rst) begin
            hm_req_valid <= 1'b0;
            gm_req_valid <= 1'b0;
            am_req_valid <= 1'b0;
        end else begin
            if (hm_req_valid && hm_req_ready) begin
                if (hm_from_held) void'(hm_held_q.pop_front());
                else void'(hm_q.pop_front());
            end
            if (gm_req_valid && gm_req_ready) void'(gm_q.pop_front());
            if (am_req_valid && am_req_ready) void'(am_q.pop_front());
            // Held-lock operations go first, as the command front end must send them
            if (!(hm_req_valid && !hm_req_ready)) begin
                mreq_t h;
                hm_from_held = hm_held_q.size() > 0;
                hm_req_valid <= (hm_held_q.size() + hm_q.size() > 0) && ($urandom_range(0, 99) < req_pct);
                if (hm_held_q.size() + hm_q.size() > 0) begin
                    h = hm_from_held ? hm_held_q[0] : hm_q[0];
                    hm_req_op  <= h.op;
                    hm_req_lpn <= h.lpn;
                    hm_req_new <= h.new_entry;
                    hm_req_id  <= h.id;
                end
            end
            if (!(gm_req_valid && !gm_req_ready)) begin
                gm_req_valid <= gm_q.size() > 0 && ($urandom_range(0, 99) < req_pct);
                if (gm_q.size() > 0) begin
                    gm_req_op  <= gm_q[0].op;
                    gm_req_lpn <= gm_q[0].lpn;
                    gm_req_new <= gm_q[0].new_entry;
                    gm_req_cmp <= gm_q[0].cmp;
                    gm_req_id  <= gm_q[0].id;
                end
            end
            if (!(am_req_valid && !am_req_ready)) begin
                am_req_valid <= am_q.size() > 0 && ($urandom_range(0, 99) < req_pct);
                if (am_q.size() > 0) begin
                    am_req_op  <= am_q[0].op;
                    am_req_lpn <= am_q[0].lpn;
                    am_req_new <= am_q[0].new_entry;
                    am_req_cmp <= am_q[0].cmp;
                    am_req_id  <= am_q[0].id;
                end
            end
        end
    end

    // Queue one operation on a port with a label not in use
    task automatic send(input int port, input bit [2:0] op, input bit [27:0] lpn, input bit [31:0] new_entry,
                        input bit [31:0] cmp);
        mreq_t r;
        bit [7:0] id;
        do id = 8'($urandom); while (open_ops[port].exists(id));
        track(lpn);
        // A lookup may see a write that has landed but not yet answered
        if (op == EXCHANGE || op == XCHG_HELD || op == CAS) note_value(lpn, new_entry);
        r.op = op;
        r.lpn = lpn;
        r.new_entry = new_entry;
        r.cmp = cmp;
        r.id = id;
        open_ops[port][id] = r;
        issued++;
        if (port == 0 && (op == EXCHANGE || op == LOOKUP_LOCK)) hm_locking++;
        if (port == 0 && (op == XCHG_HELD || op == UNLOCK)) hm_held_q.push_back(r);
        else if (port == 0) hm_q.push_back(r);
        else if (port == 1) gm_q.push_back(r);
        else am_q.push_back(r);
    endtask

    // Judge one response against the reference map
    bit fatal_mode = 0;
    task automatic judge(input int port, input bit [7:0] id, input bit [31:0] old, input bit ok,
                         input bit [47:0] seq);
        mreq_t r;
        bit writes;
        responses++;
        if (!open_ops[port].exists(id)) begin
            check(0, $sformatf("port %0d answered label %0d that is not outstanding", port, id));
            return;
        end
        r = open_ops[port][id];
        open_ops[port].delete(id);
        if (port == 0 && (r.op == EXCHANGE || r.op == XCHG_HELD || r.op == UNLOCK)) hm_locking--;
        if (r.op == LOOKUP_LOCK) held_lpns.push_back(r.lpn);
        if (fatal_mode) return;
        writes = (r.op == EXCHANGE) || (r.op == XCHG_HELD) || (r.op == CAS && ok);
        if (r.op == LOOKUP) begin
            bit found = 0;
            for (int i = 0; i < seen_vals[r.lpn].size(); i++) if (seen_vals[r.lpn][i] == old) found = 1;
            check(found, $sformatf("LOOKUP of %0h returned %0h, never a value of the entry", r.lpn, old));
            check(seq == 0, "LOOKUP returned a sequence number");
        end else if (r.op == UNLOCK) begin
            check(seq == 0, "UNLOCK returned a sequence number");
        end else begin
            check(old == cur[r.lpn], $sformatf("%0d on %0h returned %0h, expected %0h", r.op, r.lpn, old,
                                               cur[r.lpn]));
        end
        if (r.op == CAS) begin
            check(ok == (old == r.cmp), "CAS ok does not follow the comparison");
        end
        if (writes) begin
            cur[r.lpn] = r.new_entry;
            note_value(r.lpn, r.new_entry);
            writes_ok++;
            if (is_ppn(old)) vpc_expect[old[27:18]]--;
            if (is_ppn(r.new_entry)) vpc_expect[r.new_entry[27:18]]++;
            if (is_ppn(old) || is_ppn(r.new_entry)) begin
                vpc_needed++;
                check(vpc_seen - vpcm_seen >= vpc_needed, "response came before its VPC transfer");
            end
            if (is_ppn(r.new_entry)) begin
                check(!seq_used.exists(seq), $sformatf("sequence %0h given twice", seq));
                seq_used[seq] = 1;
                seq_count++;
                if (last_seq.exists(r.lpn)) check(seq > last_seq[r.lpn], "sequence did not rise for one LPN");
                last_seq[r.lpn] = seq;
            end else begin
                check(seq == 0, "a reserved value took a sequence number");
            end
        end else if (r.op != UNLOCK && r.op != LOOKUP) begin
            check(seq == 0, "no write but a sequence number");
        end
    endtask

    always @(posedge clk) begin
        if (!rst) begin
            if (hm_rsp_valid) judge(0, hm_rsp_id, hm_rsp_old, 1'b1, hm_rsp_seq);
            if (gm_rsp_valid) judge(1, gm_rsp_id, gm_rsp_old, gm_rsp_ok, gm_rsp_seq);
            if (am_rsp_valid) judge(2, am_rsp_id, am_rsp_old, am_rsp_ok, am_rsp_seq);
        end
    end

    // VPC sink, dirty frames and sequence takes
    always @(posedge clk) begin
        if (rst) begin
            vpc_ready <= 1'b0;
        end else begin
            if (vpc_valid && vpc_ready) begin
                vpc_seen++;
                if (vpc_inc) vpc_actual[vpc_inc_sb]++;
                if (vpc_dec) vpc_actual[vpc_dec_sb]--;
            end
            if (vpcm_valid && vpcm_ready) vpcm_seen++;
            vpc_ready <= ($urandom_range(0, 99) < vpc_pct);
            if (dirty_valid) begin
                dirty_count++;
                check(dirty_frame < NFRAMES && (use_mcache || frame_seg[dirty_frame] >= 0),
                      "dirty pulse for a frame not in use");
            end
            if (seq_take) begin
                check(!seq_used.exists(map_seq), "sequence taken twice");
                seq_used[map_seq] = 1;
                seq_count++;
            end
        end
    end

    // ------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------

    task automatic wait_quiet();
        int guard = 0;
        while ((hm_q.size() + hm_held_q.size() + gm_q.size() + am_q.size() > 0 || open_ops[0].size() + open_ops[1].size()
                + open_ops[2].size() > 0 || !map_idle || miss_q.size() > 0 || held_lpns.size() > 0
                || (use_mcache && !mc_mcache_idle))
               && guard < 400000) begin
            release_held();
            @(negedge clk);
            guard++;
        end
        check(guard < 400000, "map engine did not drain");
    endtask

    task automatic release_held();
        while (held_lpns.size() > 0) begin
            bit [27:0] l = held_lpns.pop_front();
            if ($urandom_range(0, 2) == 0) send(0, UNLOCK, l, 0, 0);
            else send(0, XCHG_HELD, l, pick_new(), 0);
        end
    endtask

    task automatic random_traffic(input int count);
        int sent = 0;
        while (sent < count) begin
            @(negedge clk);
            if (held_lpns.size() > 0 && $urandom_range(0, 3) == 0) begin
                bit [27:0] l = held_lpns.pop_front();
                if ($urandom_range(0, 3) == 0) send(0, UNLOCK, l, 0, 0);
                else send(0, XCHG_HELD, l, pick_new(), 0);
                sent++;
            end
            // The command front end keeps at most 12 operations on hm, held locks included
            if (hm_q.size() < 3 && open_ops[0].size() + held_lpns.size() < 12 && $urandom_range(0, 2) == 0) begin
                int r = $urandom_range(0, 99);
                bit [27:0] l = pick_lpn();
                if (r < 45) send(0, LOOKUP, l, 0, 0);
                else if (hm_locking < 8 && r < 80) send(0, EXCHANGE, l, pick_new(), 0);
                else if (hm_locking < 8) send(0, LOOKUP_LOCK, l, 0, 0);
                sent++;
            end
            if (gm_q.size() < 2 && $urandom_range(0, 5) == 0) begin
                bit [27:0] l = pick_lpn();
                if ($urandom_range(0, 3) == 0) send(1, LOOKUP, l, 0, 0);
                else send(1, CAS, l, pick_new(), ($urandom_range(0, 1) ? cur[l] : pick_new()));
                sent++;
            end
            if (am_q.size() < 2 && $urandom_range(0, 7) == 0) begin
                bit [27:0] l = pick_lpn();
                int r = $urandom_range(0, 9);
                if (r < 6) send(2, CAS, l, pick_new(), ($urandom_range(0, 1) ? cur[l] : pick_new()));
                else if (r < 8) send(2, EXCHANGE, l, pick_new(), 0);
                else send(2, LOOKUP, l, 0, 0);
                sent++;
            end
            if ($urandom_range(0, 499) == 0) begin
                if (!use_mcache && evict_req < 0) evict_req = $urandom_range(0, NSEG - 1);
            end
            if ($urandom_range(0, 299) == 0 && !use_mcache) begin
                vpcm_send(1'b1, 10'($urandom_range(0, 15)), 1'b1, 10'($urandom_range(0, 15)));
            end
            if ($urandom_range(0, 199) == 0 && !use_mcache) begin
                @(negedge clk);
                tb_seq_take = 1'b1;
                @(negedge clk);
                tb_seq_take = 1'b0;
            end
        end
        release_held();
    endtask

    bit [21:0] vpcm_q [$];
    task automatic vpcm_send(input bit inc, input bit [9:0] inc_sb, input bit dec, input bit [9:0] dec_sb);
        vpcm_q.push_back({inc, inc_sb, dec, dec_sb});
        if (inc) vpc_expect[inc_sb]++;
        if (dec) vpc_expect[dec_sb]--;
    endtask

    always @(posedge clk) begin
        if (rst) begin
            tb_vpcm_valid <= 1'b0;
        end else if (!use_mcache) begin
            if (tb_vpcm_valid && vpcm_ready) void'(vpcm_q.pop_front());
            if (!(tb_vpcm_valid && !vpcm_ready)) begin
                tb_vpcm_valid <= vpcm_q.size() > 0;
                if (vpcm_q.size() > 0) {tb_vpcm_inc, tb_vpcm_inc_sb, tb_vpcm_dec, tb_vpcm_dec_sb} <= vpcm_q[0];
            end
        end
    end

    // Audit every entry and every count against the reference
    task automatic audit(input string phase);
        int bad = 0;
        foreach (cur[l]) if (entry_now(l) != cur[l]) bad++;
        check(bad == 0, $sformatf("%s: %0d entries differ from the reference", phase, bad));
        bad = 0;
        for (int sb = 0; sb < 1024; sb++) map_units[sb] = 0;
        if (use_mcache) begin
            for (int sg = 0; sg < NSEG; sg++) begin
                bit [31:0] c = live_copy(sg);
                if (c[31:30] == `RNV_FTL_ENTRY_PPN) map_units[c[27:18]]++;
            end
            map_units[COPY_SB] -= NSEG - 1;
        end
        for (int sb = 0; sb < 1024; sb++) if (vpc_expect[sb] + map_units[sb] != vpc_actual[sb]) bad++;
        check(bad == 0, $sformatf("%s: VPC changes differ on %0d superblocks", phase, bad));
        check(dirty_count == writes_ok, $sformatf("%s: %0d dirty pulses for %0d writes", phase, dirty_count,
                                                  writes_ok));
        check(seq_count == int'(map_seq - seq_base), $sformatf("%s: %0d numbers used, counter moved %0d", phase,
                                                               seq_count, map_seq - seq_base));
    endtask

    // Issue one mcm request and wait for its answer
    bit [63:0] mcm_last;
    task automatic mcm(input bit [2:0] cmd, input bit [63:0] addr, input bit [63:0] data, input bit [4:0] slot);
        @(negedge clk);
        tb_mcm_req_valid = 1'b1;
        tb_mcm_req_cmd = cmd;
        tb_mcm_req_addr = addr;
        tb_mcm_req_data = data;
        tb_mcm_req_slot = slot;
        @(posedge clk);
        while (!mcm_req_ready) @(posedge clk);
        @(negedge clk);
        tb_mcm_req_valid = 1'b0;
        @(posedge clk);
        while (!mcm_rsp_valid) @(posedge clk);
        mcm_last = mcm_rsp_data;
    endtask

    task automatic rmove(input bit [1:0] dir, input bit [4:0] slot, input bit [51:0] page);
        @(negedge clk);
        rmove_req_valid = 1'b1;
        rmove_req_dir = dir;
        rmove_req_slot = slot;
        rmove_req_addr = page;
        @(posedge clk);
        while (!rmove_req_ready) @(posedge clk);
        @(negedge clk);
        rmove_req_valid = 1'b0;
        @(posedge clk);
        while (!rmove_done_valid) @(posedge clk);
        check(!rmove_done_err, "raw move reported an error");
    endtask

    // Region-tagged map cache addresses
    function automatic bit [63:0] mcm_addr(input int region, input int offset);
        return {2'(region), 38'd0, 24'(offset)};
    endfunction

    task automatic mcm_phase();
        bit [63:0] w;
        int bad = 0;
        $display("tb_map: map cache work and raw moves");
        // Word read and write in the frame table
        mcm(`RNV_FTL_MCM_WRITE, mcm_addr(1, 8 * 3), 64'h0123_4567_89AB_CDEF, 0);
        check(mem_read({FTAB_PAGE, 12'd0} + 64'd24) == 64'h0123_4567_89AB_CDEF, "mcm write word landed");
        mcm(`RNV_FTL_MCM_READ, mcm_addr(1, 8 * 3), 0, 0);
        check(mcm_last == 64'h0123_4567_89AB_CDEF, "mcm read word");
        mcm(`RNV_FTL_MCM_READ, mcm_addr(0, 8), 0, 0);
        check(mcm_last == mem_read({DIR_PAGE, 12'd0} + 64'd8), "mcm read of a directory word");
        // Frame to slot
        mcm(`RNV_FTL_MCM_TO_SLOT, mcm_addr(2, 4096 * 1), 0, 5'd7);
        for (int b = 0; b < 128; b++) begin
            for (int q = 0; q < 4; q++) begin
                if (slot_mem[7][b][64*q+:64] != mem_read({FRAME_PAGE, 12'd0} + 64'(4096 + 32 * b + 8 * q))) bad++;
            end
        end
        check(bad == 0, $sformatf("frame to slot: %0d words differ", bad));
        // Slot to a spare frame
        for (int b = 0; b < 128; b++) slot_mem[9][b] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                                         $urandom, $urandom};
        mcm(`RNV_FTL_MCM_TO_FRAME, mcm_addr(2, 4096 * 8), 0, 5'd9);
        bad = 0;
        for (int b = 0; b < 128; b++) begin
            for (int q = 0; q < 4; q++) begin
                if (slot_mem[9][b][64*q+:64] != mem_read({FRAME_PAGE, 12'd0} + 64'(4096 * 8 + 32 * b + 8 * q))) bad++;
            end
        end
        check(bad == 0, $sformatf("slot to frame: %0d words differ", bad));
        // Fill a spare frame
        mcm(`RNV_FTL_MCM_FILL, mcm_addr(2, 4096 * 9), {2{UNCORR}}, 0);
        bad = 0;
        for (int i = 0; i < 512; i++) if (mem_read({FRAME_PAGE, 12'd0} + 64'(4096 * 9 + 8 * i)) != {2{UNCORR}}) bad++;
        check(bad == 0, $sformatf("fill: %0d words differ", bad));
        // Raw moves both ways
        for (int b = 0; b < 128; b++) slot_mem[3][b] = {8{$urandom}};
        rmove(`RNV_FTL_MOVE_TO_MEM, 5'd3, 52'h8000);
        rmove(`RNV_FTL_MOVE_TO_SLOT, 5'd4, 52'h8000);
        bad = 0;
        for (int b = 0; b < 128; b++) if (slot_mem[4][b] != slot_mem[3][b]) bad++;
        check(bad == 0, $sformatf("raw move round trip: %0d beats differ", bad));
    endtask

    // Lookups and exchanges with every segment resident and 300 cycles of latency
    function automatic bit [27:0] resident_lpn(input int index);
        int s;
        do s = $urandom_range(0, NSEG - 1); while (seg_frame[s] < 0);
        return {10'(s), 10'(index)};
    endfunction

    task automatic rate_phase();
        longint t0;
        int n = 240;
        real per_lookup;
        real per_xchg;
        lat_min = 300;
        lat_max = 300;
        ar_pct = 100;
        w_pct = 100;
        r_pct = 100;
        b_pct = 100;
        req_pct = 100;
        vpc_pct = 100;
        t0 = cycle;
        for (int i = 0; i < n; i++) begin
            send(0, LOOKUP, resident_lpn($urandom_range(0, 1023)), 0, 0);
            while (open_ops[0].size() >= 12) @(negedge clk);
        end
        wait_quiet();
        per_lookup = real'(cycle - t0) / n;
        t0 = cycle;
        for (int i = 0; i < n / 2; i++) begin
            while (hm_locking >= 8) @(negedge clk);
            send(0, EXCHANGE, resident_lpn(i), pick_new(), 0);
        end
        wait_quiet();
        per_xchg = real'(cycle - t0) / (n / 2);
        $display("tb_map: 300-cycle map memory: %0.1f cycles per lookup, %0.1f per exchange (8 locks)",
                 per_lookup, per_xchg);
        check(per_lookup <= 100.0, "lookups slower than one per 100 cycles at 300 cycles of latency");
        check(per_xchg <= 200.0, "exchanges slower than one per 200 cycles at 300 cycles of latency");
        lat_min = 20;
        lat_max = 400;
        ar_pct = 70;
        w_pct = 70;
        r_pct = 60;
        b_pct = 70;
        req_pct = 80;
        vpc_pct = 60;
    endtask

    // A held lock keeps an exchange on the same LPN waiting, and the engine takes the
    // held-lock operation with every entry in use
    task automatic lock_phase();
        bit [27:0] l = {10'd1, 10'd2};
        $display("tb_map: lock order and held locks with a full table");
        send(0, LOOKUP_LOCK, l, 0, 0);
        wait (held_lpns.size() == 1);
        void'(held_lpns.pop_front());
        send(1, CAS, l, 32'h0000_1111, cur[l]);
        send(2, EXCHANGE, l, 32'h0000_2222, 0);
        for (int i = 0; i < 10; i++) send(0, LOOKUP, {10'(NSEG - 2), 10'(i)}, 0, 0);
        repeat (2000) @(negedge clk);
        check(cur[l] == flash_img[1][2], "an exchange passed a held lock");
        send(0, XCHG_HELD, l, 32'h0000_3333, 0);
        wait_quiet();
        check(cur[l] == 32'h0000_2222, "the waiting exchange did not follow the held one");
        check(entry_now(l) == cur[l], "entry after the held exchange");
    endtask

    // A segment lock with an exchange in flight holds slock_busy until it finishes
    task automatic busy_phase();
        bit [27:0] l = {10'd2, 10'd511};
        $display("tb_map: segment lock waits for operations in flight");
        send(0, LOOKUP, l, 0, 0);
        wait_quiet();
        cache_on = 0;
        while (cache_busy) @(negedge clk);
        check(seg_frame[2] >= 0, "segment 2 resident before the lock test");
        lat_min = 300;
        lat_max = 300;
        send(0, EXCHANGE, l, 32'h0000_4444, 0);
        repeat (40) @(negedge clk);
        tb_slock_seg[17:0] = 18'd2;
        tb_slock_valid[0] = 1'b1;
        repeat (3) @(negedge clk);
        check(slock_busy[0], "busy low with an exchange in flight");
        while (slock_busy[0]) @(negedge clk);
        check(open_ops[0].size() == 0, "busy fell before the exchange answered");
        send(0, LOOKUP, l, 0, 0);
        repeat (1000) @(negedge clk);
        check(open_ops[0].size() == 1, "an operation started on a locked segment");
        tb_slock_valid[0] = 1'b0;
        wait_quiet();
        cache_on = 1;
        lat_min = 20;
        lat_max = 400;
    endtask

    // Sequence counter loaded near the top of its range, with takes in the same cycles
    task automatic seq_phase();
        bit low = 0;
        $display("tb_map: sequence counter loaded near the top");
        wait_quiet();
        check(map_seq == seq_base + 48'(seq_count), "counter before the reload");
        @(negedge clk);
        seq_base = 48'hFFFF_FFFF_FE00;
        cfg_seq_value = seq_base;
        cfg_seq_load = 1'b1;
        @(negedge clk);
        cfg_seq_load = 1'b0;
        seq_used.delete();
        seq_count = 0;
        last_seq.delete();
        for (int i = 0; i < 60; i++) begin
            send(0, EXCHANGE, resident_lpn(i), {4'd0, 28'($urandom)}, 0);
            while (hm_locking >= 8) @(negedge clk);
            if (i % 3 == 0) begin
                tb_seq_take = 1'b1;
                @(negedge clk);
                tb_seq_take = 1'b0;
            end
        end
        wait_quiet();
        foreach (seq_used[v]) if (v < seq_base) low = 1;
        check(!low, "a sequence number below the loaded value");
        check(seq_count == int'(map_seq - seq_base), "every number from the loaded value used once");
    endtask

    // A read error makes the engine fatal, and every operation is still answered
    task automatic fatal_phase();
        int fatal_base;
        $display("tb_map: map memory error");
        fatal_mode = 1;
        for (int i = 0; i < 6; i++) send(0, EXCHANGE, pick_lpn(), pick_new(), 0);
        repeat (30) @(negedge clk);
        inject_rerr = 1;
        for (int i = 0; i < 6; i++) send(1, CAS, pick_lpn(), pick_new(), 0);
        wait (map_fatal);
        fatal_base = ar_after_fatal + aw_after_fatal;
        for (int i = 0; i < 6; i++) send(2, LOOKUP, pick_lpn(), 0, 0);
        mcm(`RNV_FTL_MCM_READ, mcm_addr(1, 0), 0, 0);
        release_held();
        wait_quiet();
        release_held();
        wait_quiet();
        check(ar_after_fatal + aw_after_fatal <= fatal_base + 2, "transactions issued after the fatal error");
    endtask

    // Relocate a map unit through gseg and expect it taken or not
    task automatic relocate(input int seg, input bit [27:0] ppn, input bit lost, input bit expect_taken);
        int f = free_slot();
        slot_owner[f] = OWN_TB;
        image_to_slot(ppn, f);
        @(negedge clk);
        gseg_req_valid = 1'b1;
        gseg_req_slot  = 5'(f);
        gseg_req_seg   = 18'(seg);
        gseg_req_ppn   = ppn;
        gseg_req_lost  = lost;
        @(posedge clk);
        while (!gseg_req_ready) @(posedge clk);
        @(negedge clk);
        gseg_req_valid = 1'b0;
        @(posedge clk);
        while (!gseg_rsp_valid) @(posedge clk);
        check(gseg_rsp_slot == 5'(f), "gseg answered another slot");
        check(gseg_rsp_taken == expect_taken, $sformatf("gseg of segment %0d at %0h taken %0d", seg, ppn,
                                                        gseg_rsp_taken));
        if (!gseg_rsp_taken) slot_owner[f] = OWN_FREE;
    endtask

    task automatic replace(input int seg, input bit [27:0] old_ppn, input bit [27:0] new_ppn, input bit expect_ok);
        @(negedge clk);
        mrp_req_valid = 1'b1;
        mrp_req_seg   = 18'(seg);
        mrp_req_old   = old_ppn;
        mrp_req_new   = new_ppn;
        @(posedge clk);
        while (!mrp_req_ready) @(posedge clk);
        @(negedge clk);
        mrp_req_valid = 1'b0;
        @(posedge clk);
        while (!mrp_rsp_valid) @(posedge clk);
        check(mrp_rsp_ok == expect_ok, $sformatf("mrp of segment %0d ok %0d", seg, mrp_rsp_ok));
    endtask

    task automatic map_unit_phase();
        int moved = 0;
        $display("tb_map: map units relocated and re-placed");
        for (int sg = 0; sg < NSEG - 1; sg++) begin
            bit [31:0] c = live_copy(sg);
            if (c[31:30] == `RNV_FTL_ENTRY_PPN && page_done.exists(c[27:2])) begin
                relocate(sg, c[27:0], 1'b0, 1'b1);
                check(live_copy(sg) != c, "relocated unit is still the segment's copy");
                relocate(sg, c[27:0], 1'b0, 1'b0);
                moved++;
            end
        end
        check(moved > 0, "no map unit could be relocated");
        wait_quiet();
        for (int sg = 0; sg < NSEG - 1; sg++) begin
            bit [31:0] c = live_copy(sg);
            if (c[31:30] == `RNV_FTL_ENTRY_PPN && page_done.exists(c[27:2])) begin
                bit [27:0] n = {10'(MAP_SB + 1), 18'(4 * sg)};
                flash_store[n] = flash_store[c[27:0]];
                flash_name[n] = 18'(sg);
                page_done[n[27:2]] = 1;
                replace(sg, c[27:0], n, 1'b1);
                check(live_copy(sg) == {4'd0, n}, "re-placed unit is not the segment's copy");
                replace(sg, c[27:0], {10'(MAP_SB + 1), 18'(4 * sg + 1)}, 1'b0);
                break;
            end
        end
    endtask

    // Count map flushes and map-stream grants
    int mc_flushes = 0;
    int mc_grants = 0;

    always @(posedge clk) begin
        if (!rst && use_mcache) begin
            if (mfl_req_valid && mfl_req_ready) mc_flushes++;
            if (mp_req_valid && mp_req_ready) mc_grants++;
        end
    end

    // Miss on every segment after a flush-all, with no map-stream page left open.
    // Sweep three times, because with four frames in FIFO order two sweeps over six
    // segments can miss only five times, depending on the frames held at the start.
    task automatic clean_miss_phase();
        int flushes = mc_flushes;
        int grants = mc_grants;
        int reads = mc_reads;
        $display("tb_map: misses with every map-stream page programmed");
        for (int pass = 0; pass < 3; pass++) begin
            for (int sg = 0; sg < NSEG; sg++) begin
                send(0, LOOKUP, {10'(sg), 10'd0}, 0, 0);
                wait_quiet();
            end
        end
        check(mc_reads >= reads + NSEG, $sformatf("only %0d segment reads in the miss sweep", mc_reads - reads));
        check(mc_grants == grants, "lookups took map-stream positions");

        // Check that no miss raised a flush, since no map-stream page holds an unprogrammed copy
        check(mc_flushes == flushes, $sformatf("%0d map flushes with nothing written since the flush-all",
                                               mc_flushes - flushes));
    endtask

    // Find a segment on flash whose copy sits in a programmed page
    function automatic int flash_segment(input int skip);
        for (int sg = 0; sg < NSEG - 1; sg++) begin
            bit [31:0] c = live_copy(sg);
            bit [31:0] d = mem_read32(dir_addr(sg));
            if (sg != skip && d[31:30] == `RNV_FTL_DIR_FLASH && page_done.exists(c[27:2])) return sg;
        end
        return -1;
    endfunction

    // An uncorrectable segment copy, and a map unit lost in GC, cached or not
    task automatic lost_phase();
        int sg;
        int events;
        bit [27:0] l;
        $display("tb_map: lost and uncorrectable segment copies");
        sg = flash_segment(-1);
        check(sg >= 0, "no segment on flash for the uncorrectable load");
        if (sg >= 0) begin
            events = mc_events;
            bad_ppn = live_copy(sg);
            l = {10'(sg), 10'd3};
            send(0, LOOKUP, l, 0, 0);
            wait_quiet();
            check(entry_now(l) == UNCORR, "entry of an uncorrectable segment");
            check(mc_events == events + 1 && mc_event_seg == sg, "no SEG_UNCORR event for the uncorrectable load");
            send(0, EXCHANGE, l, 32'h0000_7777, 0);
            wait_quiet();
        end
        sg = flash_segment(sg);
        if (sg >= 0) begin
            bit [31:0] c = live_copy(sg);
            events = mc_events;
            relocate(sg, c[27:0], 1'b1, 1'b0);
            check(mem_read32(dir_addr(sg)) == `RNV_FTL_SEG_LOST, "lost map unit did not mark its segment lost");
            check(mc_events == events + 1 && mc_event_seg == sg, "no SEG_UNCORR event for the lost unit");
            lose_segment(sg);
            send(0, LOOKUP, {10'(sg), 10'd1}, 0, 0);
            wait_quiet();
        end
        for (int i = 0; i < NSEG - 1; i++) begin
            bit [31:0] d = mem_read32(dir_addr(i));
            if (d[31:30] == `RNV_FTL_DIR_FRAME) begin
                bit [31:0] c = live_copy(i);
                if (c[31:30] == `RNV_FTL_ENTRY_PPN && page_done.exists(c[27:2])) begin
                    relocate(i, c[27:0], 1'b1, 1'b0);
                    check(live_copy(i) == `RNV_FTL_SEG_LOST, "a cached segment kept a lost clean copy");
                    break;
                end
            end
        end
    endtask

    // After a flush-all every frame equals its clean copy on flash
    task automatic flush_all_phase();
        int bad = 0;
        $display("tb_map: flush-all");
        @(negedge clk);
        fall_req_valid = 1'b1;
        @(posedge clk);
        while (!fall_req_ready) @(posedge clk);
        @(negedge clk);
        fall_req_valid = 1'b0;
        @(posedge clk);
        while (!fall_done_valid) @(posedge clk);
        check(undecided == 0, "flush-all ended with positions undecided");
        for (int sg = 0; sg < NSEG; sg++) begin
            bit [31:0] d = mem_read32(dir_addr(sg));
            if (d[31:30] == `RNV_FTL_DIR_FRAME) begin
                bit [31:0] c = live_copy(sg);
                if (c == `RNV_FTL_NEVER_WRITTEN) begin
                    for (int i = 0; i < 1024; i++) if (mem_read32(entry_addr(d[11:0], i)) != UNMAPPED) bad++;
                end else if (!flash_store.exists(c[27:0]) || !page_done.exists(c[27:2])) begin
                    bad++;
                end else begin
                    for (int i = 0; i < 1024; i++) if (mem_read32(entry_addr(d[11:0], i)) != flash_store[c[27:0]][i]) bad++;
                end
            end
        end
        check(bad == 0, $sformatf("after flush-all %0d entries of cached frames are not on flash", bad));
    endtask

    bit evt_seen = 0;
    always @(posedge clk) begin
        if (!rst && map_evt_valid) begin
            evt_seen = 1;
            check(map_evt_type == `RNV_FTL_EVT_MAP_ERROR && map_evt_value == 0, "map error event");
        end
    end

    // Reset in mid-traffic, then an operation in the first cycle after it
    task automatic reset_phase();
        $display("tb_map: reset in mid-traffic");
        for (int i = 0; i < 8; i++) send(0, LOOKUP, pick_lpn(), 0, 0);
        repeat (200) @(negedge clk);
        cache_on = 0;
        while (cache_busy) @(negedge clk);
        rst = 1'b1;
        @(negedge clk);
        @(negedge clk);
        check(!hm_req_ready && !gm_req_ready && !am_req_ready && !mcm_req_ready && !rmove_req_ready
              && !m_map_arvalid && !m_map_awvalid && !m_map_wvalid && !m_map_rready && !m_map_bready
              && !hm_rsp_valid && !vpc_valid && !miss_valid && !mbuf_req_valid && !vpcm_ready,
              "ports quiet in reset");
        check(!use_mcache || (!mcm_req_valid && !mp_req_valid && !mfl_req_valid && !mrd_req_valid && !msl_req_valid
              && (slock_valid == 2'b00) && !miss_ready && !gseg_req_ready && !mrp_req_ready && !fall_req_ready
              && !vpcm_valid), "map cache ports quiet in reset");
        hm_q.delete();
        hm_held_q.delete();
        gm_q.delete();
        am_q.delete();
        for (int p = 0; p < 3; p++) open_ops[p].delete();
        held_lpns.delete();
        hm_locking = 0;
        miss_q.delete();
        tb_slock_valid = 2'b00;
        fatal_mode = 0;
        for (int sb = 0; sb < 1024; sb++) begin
            vpc_expect[sb] = 0;
            vpc_actual[sb] = 0;
        end
        vpc_needed = 0;
        vpc_seen = 0;
        vpcm_seen = 0;
        writes_ok = 0;
        dirty_count = 0;
        seq_used.delete();
        seq_count = 0;
        init_map();
        seq_base = SEQ_START;
        cfg_seq_load = 1'b1;
        cfg_seq_value = SEQ_START;
        cache_on = 1;
        rst = 1'b0;
        send(0, EXCHANGE, {10'd0, 10'd0}, 32'h0000_5555, 0);
        @(negedge clk);
        cfg_seq_load = 1'b0;
        wait_quiet();
        check(entry_now({10'd0, 10'd0}) == 32'h0000_5555, "exchange right after reset");
    endtask

    initial begin : watchdog
        repeat (WATCHDOG) @(posedge clk);
        $error("watchdog: testbench did not finish");
        $display("tb_map: queued %0d %0d %0d, open %0d %0d %0d, held %0d, misses queued %0d, idle %0d, fatal %0d",
                 hm_q.size(), gm_q.size(), am_q.size(), open_ops[0].size(), open_ops[1].size(), open_ops[2].size(),
                 held_lpns.size(), miss_q.size(), map_idle, map_fatal);
        $display("tb_map: cache on %0d busy %0d, locks %b on %0h, busy %b", cache_on, cache_busy, slock_valid,
                 slock_seg, slock_busy);
        for (int i = 0; i < 16; i++) $display("tb_map: operation %0d state %0d port %0d kind %0d lpn %0h", i,
                                              dut.state_reg[i], dut.port_reg[i], dut.kind_reg[i], dut.lpn_reg[i]);
        for (int id = 0; id < 256; id++) begin
            if (open_ops[0].exists(8'(id))) $display("tb_map: hm label %0d op %0d lpn %0h", id,
                                                     open_ops[0][8'(id)].op, open_ops[0][8'(id)].lpn);
        end
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
    end

    initial begin : main
        use_mcache = $test$plusargs("MCACHE");
        for (int sb = 0; sb < 1024; sb++) begin
            vpc_expect[sb] = 0;
            vpc_actual[sb] = 0;
        end
        init_map();
        repeat (5) @(negedge clk);
        cfg_seq_load = 1'b1;
        cfg_seq_value = SEQ_START;
        @(negedge clk);
        rst = 1'b0;
        @(negedge clk);
        cfg_seq_load = 1'b0;

        $display("tb_map: directed lookups, exchanges and a miss");
        send(0, LOOKUP, {10'd0, 10'd1}, 0, 0);
        send(0, EXCHANGE, {10'd0, 10'd1}, 32'h0001_0001, 0);
        send(1, CAS, {10'd0, 10'd2}, 32'h0001_0002, flash_img[0][2]);
        send(2, CAS, {10'd0, 10'd3}, 32'h0001_0003, 32'h1234);
        send(0, LOOKUP, {10'(NSEG - 1), 10'd3}, 0, 0);
        send(0, EXCHANGE, {10'(NSEG - 2), 10'd1}, UNMAPPED, 0);
        wait_quiet();
        if (use_mcache) check(mc_reads >= 1, "no segment was read from flash");
        else check(misses >= 2 && loads >= 2, "misses on uncached segments were not raised");
        audit("directed");

        if (use_mcache) begin
            lock_phase();
            audit("locks");
            $display("tb_map: random traffic through the map cache, %0d operations", RANDOM_OPS);
            random_traffic(RANDOM_OPS);
            wait_quiet();
            $display("tb_map: %0d responses, %0d writes, %0d segment reads, %0d map-stream positions", responses,
                     writes_ok, mc_reads, mc_positions);
            audit("random");
            map_unit_phase();
            wait_quiet();
            audit("map units");
            flush_all_phase();
            audit("first flush-all");
            clean_miss_phase();
            audit("misses after flush-all");
            lost_phase();
            wait_quiet();
            audit("lost copies");
            flush_all_phase();
            audit("flush-all");
            reset_phase();
            random_traffic(300);
            wait_quiet();
            audit("after reset");
            $display("%0d passed, %0d failed", passed, failed);
            $finish;
        end

        lock_phase();
        busy_phase();
        audit("locks");

        $display("tb_map: random traffic, %0d operations", RANDOM_OPS);
        random_traffic(RANDOM_OPS);
        wait_quiet();
        $display("tb_map: %0d responses, %0d writes, %0d misses, %0d loads, %0d evictions", responses, writes_ok,
                 misses, loads, evictions);
        audit("random");

        mcm_phase();
        rate_phase();
        seq_phase();
        audit("rate");

        fatal_phase();
        check(evt_seen, "no map error event");
        check(map_fatal, "map_fatal fell");

        reset_phase();
        random_traffic(300);
        wait_quiet();
        audit("after reset");

        $display("%0d passed, %0d failed", passed, failed);
        $finish;
    end

endmodule
