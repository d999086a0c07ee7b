// FTL buffer banks and port arbitration
`include "rnv_ftl_defs.vh"

module rnv_ftl_buf_banks (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        fbw_valid,
    output wire                        fbw_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0]  fbw_slot,
    input  wire [`RNV_FTL_BEAT_W-1:0]  fbw_beat,
    input  wire [`RNV_FTL_DATA_W-1:0]  fbw_data,
    input  wire                        fbr_req_valid,
    output wire                        fbr_req_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0]  fbr_req_slot,
    input  wire [`RNV_FTL_BEAT_W-1:0]  fbr_req_beat,
    output wire                        fbr_rsp_valid,
    output wire [`RNV_FTL_DATA_W-1:0]  fbr_rsp_data,
    input  wire                        mbuf_req_valid,
    output wire                        mbuf_req_ready,
    input  wire                        mbuf_req_write,
    input  wire [`RNV_FTL_SLOT_W-1:0]  mbuf_req_slot,
    input  wire [`RNV_FTL_BEAT_W-1:0]  mbuf_req_beat,
    input  wire [`RNV_FTL_DATA_W-1:0]  mbuf_req_data,
    output wire                        mbuf_rsp_valid,
    output wire [`RNV_FTL_DATA_W-1:0]  mbuf_rsp_data,
    input  wire                        hbw_valid,
    output wire                        hbw_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0]  hbw_slot,
    input  wire [`RNV_FTL_BEAT_W-1:0]  hbw_beat,
    input  wire [`RNV_FTL_DATA_W-1:0]  hbw_data,
    input  wire                        hbr_req_valid,
    output wire                        hbr_req_ready,
    input  wire [`RNV_FTL_SLOT_W-1:0]  hbr_req_slot,
    input  wire [`RNV_FTL_BEAT_W-1:0]  hbr_req_beat,
    output wire                        hbr_rsp_valid,
    output wire [`RNV_FTL_DATA_W-1:0]  hbr_rsp_data
);

    localparam NUM_BANKS = `RNV_FTL_NUM_BANKS;
    localparam BANK_W = `RNV_FTL_BANK_W;
    localparam DATA_W = `RNV_FTL_DATA_W;
    localparam SLOT_W = `RNV_FTL_SLOT_W;
    localparam BEAT_W = `RNV_FTL_BEAT_W;
    localparam ADDR_W = BEAT_W + 1;

    // Ports, in arbitration order
    localparam PORT_FBW = 0;
    localparam PORT_HBW = 1;
    localparam PORT_FBR = 2;
    localparam PORT_HBR = 3;
    localparam PORT_MBUF = 4;
    localparam NUM_PORTS = 5;
    localparam PORT_W = 3;
    localparam PORT_ROWS = 1 << PORT_W;
    localparam [NUM_PORTS-1:0] PORT_ONE = {{(NUM_PORTS - 1) {1'b0}}, 1'b1};
    localparam [PORT_W:0] PORTS_WIDE = NUM_PORTS;
    localparam [PORT_W-1:0] LAST_PORT = NUM_PORTS - 1;

    // Read ports with a response register
    localparam RD_FBR = 0;
    localparam RD_HBR = 1;
    localparam RD_MBUF = 2;
    localparam NUM_RD = 3;

    reg live_reg;
    reg [PORT_W-1:0] first_reg;

    wire open = live_reg && !rst;

    // Rotate the first port in priority every cycle, the same for every bank, so a port
    // waits at most four cycles for its bank
    always @(posedge clk) begin
        if (rst || first_reg == LAST_PORT) begin
            first_reg <= {PORT_W{1'b0}};
        end else begin
            first_reg <= first_reg + 1'b1;
        end
    end

    // Open the ports once out of reset
    always @(posedge clk) begin
        live_reg <= !rst;
    end

    // Gather the port requests
    wire [NUM_PORTS-1:0] port_valid;
    // Indexed by a 3-bit port number, so the tables have eight rows and the spare ones read 0
    wire [PORT_ROWS-1:0] port_write;
    wire [SLOT_W-1:0] port_slot [0:PORT_ROWS-1];
    wire [BEAT_W-1:0] port_beat [0:PORT_ROWS-1];
    wire [DATA_W-1:0] port_data [0:PORT_ROWS-1];

    assign port_valid = {mbuf_req_valid, hbr_req_valid, fbr_req_valid, hbw_valid, fbw_valid} &
                        {NUM_PORTS{open}};
    assign port_write = {3'b000, mbuf_req_write, 1'b0, 1'b0, 1'b1, 1'b1};
    assign port_slot[PORT_FBW] = fbw_slot;
    assign port_slot[PORT_HBW] = hbw_slot;
    assign port_slot[PORT_FBR] = fbr_req_slot;
    assign port_slot[PORT_HBR] = hbr_req_slot;
    assign port_slot[PORT_MBUF] = mbuf_req_slot;
    assign port_beat[PORT_FBW] = fbw_beat;
    assign port_beat[PORT_HBW] = hbw_beat;
    assign port_beat[PORT_FBR] = fbr_req_beat;
    assign port_beat[PORT_HBR] = hbr_req_beat;
    assign port_beat[PORT_MBUF] = mbuf_req_beat;
    assign port_data[PORT_FBW] = fbw_data;
    assign port_data[PORT_HBW] = hbw_data;
    assign port_data[PORT_FBR] = {DATA_W{1'b0}};
    assign port_data[PORT_HBR] = {DATA_W{1'b0}};
    assign port_data[PORT_MBUF] = mbuf_req_data;

    genvar spare;
    generate
        for (spare = NUM_PORTS; spare < PORT_ROWS; spare = spare + 1) begin : g_spare
            assign port_slot[spare] = {SLOT_W{1'b0}};
            assign port_beat[spare] = {BEAT_W{1'b0}};
            assign port_data[spare] = {DATA_W{1'b0}};
        end
    endgenerate

    wire [NUM_BANKS*NUM_PORTS-1:0] bank_grant;
    wire [DATA_W-1:0] bank_rdata [0:NUM_BANKS-1];
    wire [NUM_PORTS-1:0] port_ready;

    genvar b;
    genvar p;

    // Arbitrate and drive each bank
    generate
        for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
            localparam [BANK_W-1:0] BANK = b;

            wire [NUM_PORTS-1:0] bank_req;
            wire [NUM_PORTS-1:0] grant;
            wire [PORT_W-1:0] grant_index;
            wire grant_any;

            for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_req
                assign bank_req[p] = port_valid[p] && (port_slot[p][BANK_W-1:0] == BANK);
            end

            // The upper half of the doubled vector only feeds the rotation
            /* verilator lint_off UNUSEDSIGNAL */
            wire [2*NUM_PORTS-1:0] doubled = {bank_req, bank_req} >> first_reg;
            /* verilator lint_on UNUSEDSIGNAL */
            wire rotated_found;
            wire [PORT_W-1:0] rotated_index;

            rnv_find #(
                .N    (8),
                .IDX_W(PORT_W)
            ) u_find (
                .bits ({3'b000, doubled[NUM_PORTS-1:0]}),
                .found(rotated_found),
                .index(rotated_index)
            );

            wire [PORT_W:0] index_sum = {1'b0, rotated_index} + {1'b0, first_reg};
            wire [PORT_W-1:0] index_fold = index_sum[PORT_W-1:0] - PORTS_WIDE[PORT_W-1:0];

            assign grant_any = rotated_found && open;
            assign grant_index = (index_sum >= PORTS_WIDE) ? index_fold : index_sum[PORT_W-1:0];
            assign grant = {NUM_PORTS{grant_any}} & (PORT_ONE << grant_index);

            assign bank_grant[b*NUM_PORTS+:NUM_PORTS] = grant;

            // Word address {slot[4], beat}
            wire [SLOT_W-1:0] win_slot = port_slot[grant_index];
            wire [BEAT_W-1:0] win_beat = port_beat[grant_index];

            rnv_ram_sp #(
                .DEPTH (1 << ADDR_W),
                .WIDTH (DATA_W),
                .ADDR_W(ADDR_W)
            ) u_ram (
                .clk  (clk),
                .ce   (grant_any),
                .we   (port_write[grant_index]),
                .addr ({win_slot[SLOT_W-1], win_beat}),
                .wdata(port_data[grant_index]),
                .rdata(bank_rdata[b])
            );
        end
    endgenerate

    // Each port addresses one bank, so at most one grant reaches it
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_ready
            wire [NUM_BANKS-1:0] grants;

            for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_gather
                assign grants[b] = bank_grant[b*NUM_PORTS+p];
            end

            assign port_ready[p] = |grants;
        end
    endgenerate

    assign fbw_ready = port_ready[PORT_FBW];
    assign hbw_ready = port_ready[PORT_HBW];
    assign fbr_req_ready = port_ready[PORT_FBR];
    assign hbr_req_ready = port_ready[PORT_HBR];
    assign mbuf_req_ready = port_ready[PORT_MBUF];

    // Capture read data one cycle after the access
    wire [NUM_RD-1:0] read_take;
    wire [BANK_W-1:0] read_bank [0:NUM_RD-1];

    assign read_take[RD_FBR] = fbr_req_valid && port_ready[PORT_FBR];
    assign read_take[RD_HBR] = hbr_req_valid && port_ready[PORT_HBR];
    assign read_take[RD_MBUF] = mbuf_req_valid && port_ready[PORT_MBUF] && !mbuf_req_write;
    assign read_bank[RD_FBR] = fbr_req_slot[BANK_W-1:0];
    assign read_bank[RD_HBR] = hbr_req_slot[BANK_W-1:0];
    assign read_bank[RD_MBUF] = mbuf_req_slot[BANK_W-1:0];

    reg [NUM_RD-1:0] access_reg;
    reg [BANK_W-1:0] access_bank_reg [0:NUM_RD-1];
    reg [NUM_RD-1:0] rsp_valid_reg;
    reg [DATA_W-1:0] rsp_data_reg [0:NUM_RD-1];

    integer r;
    always @(posedge clk) begin
        if (rst) begin
            access_reg    <= {NUM_RD{1'b0}};
            rsp_valid_reg <= {NUM_RD{1'b0}};
        end else begin
            access_reg    <= read_take;
            rsp_valid_reg <= access_reg;
        end
        for (r = 0; r < NUM_RD; r = r + 1) begin
            access_bank_reg[r] <= read_bank[r];
            if (access_reg[r]) begin
                rsp_data_reg[r] <= bank_rdata[access_bank_reg[r]];
            end
        end
    end

    assign fbr_rsp_valid = rsp_valid_reg[RD_FBR] && !rst;
    assign hbr_rsp_valid = rsp_valid_reg[RD_HBR] && !rst;
    assign mbuf_rsp_valid = rsp_valid_reg[RD_MBUF] && !rst;
    assign fbr_rsp_data = rsp_data_reg[RD_FBR];
    assign hbr_rsp_data = rsp_data_reg[RD_HBR];
    assign mbuf_rsp_data = rsp_data_reg[RD_MBUF];

endmodule
